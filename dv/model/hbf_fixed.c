#include <math.h>

#include "hbf_model_core.h"

int64_t hbf_saturate(int64_t value, int bits)
{
  int64_t high = ((int64_t)1 << (bits - 1)) - 1;
  int64_t low = -high - 1;

  if (value > high)
    return high;
  if (value < low)
    return low;
  return value;
}

int64_t hbf_round_half_up(int64_t value, int shift)
{
  if (shift <= 0)
    return value;
  return (value + ((int64_t)1 << (shift - 1))) >> shift;
}

int64_t hbf_round_half_even(int64_t value, int shift)
{
  int64_t floor_value;
  int64_t remainder;
  int64_t half;

  if (shift <= 0)
    return value;
  floor_value = value >> shift;
  remainder = value - floor_value * ((int64_t)1 << shift);
  half = (int64_t)1 << (shift - 1);
  if (remainder > half || (remainder == half && (floor_value & 1)))
    floor_value++;
  return floor_value;
}

int64_t hbf_sign_extend(uint64_t value, int bits)
{
  uint64_t sign = (uint64_t)1 << (bits - 1);

  value &= (bits >= 64) ? ~(uint64_t)0 : ((sign << 1) - 1);
  return (int64_t)((value ^ sign) - sign);
}

uint64_t hbf_isqrt(uint64_t value)
{
  uint64_t root = (uint64_t)sqrt((double)value);

  /* the double estimate is off by at most a few units above 2^52 */
  while (root > 0 && (root > 0xffffffffu || root * root > value))
    root--;
  while (root < 0xffffffffu && (root + 1) * (root + 1) <= value)
    root++;
  return root;
}

uint64_t hbf_isqrt_bitwise(uint64_t value)
{
  uint64_t root = 0;
  uint64_t bit = (uint64_t)1 << 62;

  while (bit > value)
    bit >>= 2;
  while (bit) {
    if (value >= root + bit) {
      value -= root + bit;
      root = (root >> 1) + bit;
    } else {
      root >>= 1;
    }
    bit >>= 2;
  }
  return root;
}

/* lane interpolator: the coefficients of the phase and the next row are
 * mixed by the sub-phase, then the 8-tap sum is rounded to 16 bits */
int64_t hbf_interpolate(const int16_t table[HBF_ROWS][HBF_TAPS], int fraction, const int *window)
{
  int phase = fraction >> HBF_SUBPHASE_BITS;
  int subphase = fraction & ((1 << HBF_SUBPHASE_BITS) - 1);
  int64_t sum = 0;
  int tap;

  for (tap = 0; tap < HBF_TAPS; tap++) {
    int64_t coefficient = (int64_t)table[phase][tap] * (8 - subphase) + (int64_t)table[phase + 1][tap] * subphase;

    sum += coefficient * window[tap];
  }
  return hbf_saturate(hbf_round_half_up(sum, 16), 16);
}

/* the same filter in double precision with the coefficients mixed exactly,
 * on the output scale of hbf_interpolate */
double hbf_interpolate_exact(const int16_t table[HBF_ROWS][HBF_TAPS], int fraction, const double *window)
{
  int phase = fraction >> HBF_SUBPHASE_BITS;
  double weight = (fraction & ((1 << HBF_SUBPHASE_BITS) - 1)) / 8.0;
  double sum = 0.0;
  int tap;

  for (tap = 0; tap < HBF_TAPS; tap++)
    sum += (table[phase][tap] + weight * (table[phase + 1][tap] - table[phase][tap])) * window[tap];
  return sum / 8192.0;
}

int64_t hbf_isqrt_wide(__int128 value)
{
  unsigned __int128 rest = value < 0 ? 0 : (unsigned __int128)value;
  unsigned __int128 root = 0;
  unsigned __int128 bit = (unsigned __int128)1 << 124;

  while (bit > rest)
    bit >>= 2;
  while (bit) {
    if (rest >= root + bit) {
      rest -= root + bit;
      root = (root >> 1) + bit;
    } else {
      root >>= 1;
    }
    bit >>= 2;
  }
  return (int64_t)root;
}

int64_t hbf_hypot_wide(int64_t x, int64_t z)
{
  return hbf_isqrt_wide((__int128)x * x + (__int128)z * z);
}

int64_t hbf_ceil_divide(int64_t numerator, int64_t denominator)
{
  if (numerator >= 0)
    return (numerator + denominator - 1) / denominator;
  return -((-numerator) / denominator);
}
