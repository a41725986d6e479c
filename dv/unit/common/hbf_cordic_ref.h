// fixed-point cordic of the delay specification, shared by the unit references;
// angles in 2^-29 rad, sine and cosine in 2^-24

static const int64_t cordic_angle[28] = {
    421657428, 248918915, 131521918, 66762579, 33510843, 16771758, 8387925,
    4194219,   2097141,   1048575,   524288,   262144,   131072,   65536,
    32768,     16384,     8192,      4096,     2048,     1024,     512,
    256,       128,       64,        32,       16,       8,        4};

static void cordic_rotate(int64_t theta, int64_t *sine, int64_t *cosine) {
  int flip = 0;
  if (theta > 843314857) {
    theta -= 1686629713;
    flip = 1;
  } else if (theta < -843314857) {
    theta += 1686629713;
    flip = 1;
  }
  int64_t x = 652032874, y = 0, z = theta;
  for (int i = 0; i < 28; i++) {
    int64_t xs = x >> i, ys = y >> i;
    if (z >= 0) {
      x -= ys;
      y += xs;
      z -= cordic_angle[i];
    } else {
      x += ys;
      y -= xs;
      z += cordic_angle[i];
    }
  }
  if (flip) {
    x = -x;
    y = -y;
  }
  *sine = (y + 32) >> 6;
  *cosine = (x + 32) >> 6;
}

static int64_t cordic_vector(int64_t x, int64_t y) {
  int64_t z = 0;
  for (int i = 0; i < 28; i++) {
    int64_t xs = x >> i, ys = y >> i;
    if (y >= 0) {
      x += ys;
      y -= xs;
      z += cordic_angle[i];
    } else {
      x -= ys;
      y += xs;
      z -= cordic_angle[i];
    }
  }
  return z;
}
