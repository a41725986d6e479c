#include <math.h>
#include <stdint.h>
#include <string.h>

#include "../common/hbf_cordic_ref.h"

#ifdef __cplusplus
extern "C" {
#endif

typedef __int128 i128;

enum { PROBE_LINEAR = 0, PROBE_CONVEX = 1, PROBE_PHASED = 2 };
enum { TX_FOCUSED = 0, TX_PLANE = 1, TX_DIVERGING = 2 };

#define MAX_LINES 32
#define ELEMENTS 128

static struct {
  int kind, count;
  int64_t pitch, radius;
  int64_t x[ELEMENTS], z[ELEMENTS], nx[ELEMENTS], nz[ELEMENTS];
} probe;

static struct {
  int tx_mode, lines, samples, fs_khz, sound_mps;
  int line_pos0, line_pos_step, steer0, steer_step;
  int64_t tx_origin_x, tx_source_x, tx_source_z;
  int tx_angle, delay_offset, fnum, dir_cos;
} cfg;

typedef struct {
  int64_t pos, steer, ox, oz, dx, dz, n2, s2;
  int64_t focal_sample, focal_jump, first_bound;
  int64_t ap_center0, ap_center_step;
} line_t;

static int64_t scale, ex[ELEMENTS], ez[ELEMENTS];
static int64_t tx_x, src_x, src_z, tx_s, tx_c, tx_base, ap_half_step, entry_step;
static line_t line[MAX_LINES];

static int64_t asr(int64_t v, int s) { return v >> s; }
static i128 asr128(i128 v, int s) { return v >> s; }

static uint64_t isqrt64(uint64_t v) {
  uint64_t r = (uint64_t)sqrt((double)v);
  while (r > 0 && (unsigned __int128)r * r > v) r--;
  while ((unsigned __int128)(r + 1) * (r + 1) <= v) r++;
  return r;
}

static int64_t scale_pos(int64_t v) { return (int64_t)asr128((i128)v * scale + (1 << 23), 24); }

// distances in 2^-5 u from squares in 2^-20 u^2
static int64_t round_dist(int64_t d2) { return (int64_t)((isqrt64((uint64_t)d2 >> 8) + 1) >> 1); }

static int64_t residual(int64_t d2, int64_t q) { return d2 - 1024 * (q * q - q) - 256; }

static int64_t rhe(i128 z, int shift) {
  i128 k = asr128(z, shift);
  i128 rem = z - (k << shift);
  i128 half = (i128)1 << (shift - 1);
  if (rem > half || (rem == half && (k & 1))) k++;
  return (int64_t)k;
}

static int64_t point_x(const line_t *ln, int64_t n) { return ln->ox + asr(n * ln->dx + 1024, 11); }
static int64_t point_z(const line_t *ln, int64_t n) { return ln->oz + asr(n * ln->dz + 1024, 11); }

static int64_t sgn(int64_t v) { return v < 0 ? -1 : 1; }

// seeds of one point at depth n0
static void seed_point(const line_t *ln, int64_t n0, int64_t px_el, int64_t pz_el, int64_t nx,
                       int64_t nz, int64_t *d2, int64_t *g, int64_t *proj, int64_t *pstep) {
  int64_t vx = point_x(ln, n0) - px_el;
  int64_t vz = point_z(ln, n0) - pz_el;
  *d2 = vx * vx + vz * vz;
  *g = 2 * (int64_t)asr128((i128)vx * ln->dx + (i128)vz * ln->dz + 1024, 11) + ln->s2;
  *proj = (int64_t)asr128((i128)vx * nx + (i128)vz * nz + 1024, 11);
  *pstep = asr(ln->dx * nx + ln->dz * nz + (1 << 21), 22);
}

// tracker state at depth n from the seeds of its block
static void track(const line_t *ln, int64_t n, int64_t px_el, int64_t pz_el, int64_t nx, int64_t nz,
                  int64_t *q, int64_t *proj) {
  int64_t n0 = n & ~(int64_t)255, k = n - n0;
  int64_t d2, g, p, ps;
  seed_point(ln, n0, px_el, pz_el, nx, nz, &d2, &g, &p, &ps);
  d2 += k * g + k * (k - 1) / 2 * (2 * ln->s2);
  *q = round_dist(d2);
  *proj = p + k * ps;
}

static i128 tx_term(const line_t *ln, int64_t n) {
  if (cfg.tx_mode == TX_PLANE) {
    int64_t n0 = n & ~(int64_t)255;
    int64_t t0 = (int64_t)asr128((i128)(point_x(ln, n0) - tx_x) * tx_s + (i128)point_z(ln, n0) * tx_c + 2048, 12);
    int64_t step = (int64_t)asr128((i128)ln->dx * tx_s + (i128)ln->dz * tx_c + (1 << 22), 23);
    return (i128)t0 + (i128)(n - n0) * step;
  }
  int64_t q, proj;
  track(ln, n, src_x, src_z, 0, 0, &q, &proj);
  int64_t sign = (cfg.tx_mode == TX_FOCUSED && n < ln->focal_sample) ? -1 : 1;
  return (i128)tx_base + ((i128)(sign * q) << 17);
}

// applied delay in 1/128 sample
static int64_t applied(const line_t *ln, int64_t n, int64_t q) {
  i128 z = tx_term(ln, n) + ((i128)q << 17);
  return rhe(z, 19) + 8 * (int64_t)cfg.delay_offset;
}

// channels that hold lanes, 128 unless the testbench runs a reduced build
static int channels = ELEMENTS;

void hbf_ref_channels(int count) { channels = count; }

void hbf_ref_probe(int kind, int count, int pitch, int radius) {
  probe.kind = kind;
  probe.count = count;
  probe.pitch = pitch;
  probe.radius = radius;
}

void hbf_ref_element(int e, int x, int z, int nx, int nz) {
  probe.x[e] = x;
  probe.z[e] = z;
  probe.nx[e] = nx;
  probe.nz[e] = nz;
}

void hbf_ref_event(int tx_mode, int lines, int samples, int fs_khz, int sound_mps, int line_pos0,
                   int line_pos_step, int steer0, int steer_step, int tx_origin_x, int tx_source_x,
                   int tx_source_z, int tx_angle, int delay_offset, int fnum, int dir_cos) {
  cfg.tx_mode = tx_mode;
  cfg.lines = lines;
  cfg.samples = samples;
  cfg.fs_khz = fs_khz;
  cfg.sound_mps = sound_mps;
  cfg.line_pos0 = line_pos0;
  cfg.line_pos_step = line_pos_step;
  cfg.steer0 = steer0;
  cfg.steer_step = steer_step;
  cfg.tx_origin_x = tx_origin_x;
  cfg.tx_source_x = tx_source_x;
  cfg.tx_source_z = tx_source_z;
  cfg.tx_angle = tx_angle;
  cfg.delay_offset = delay_offset;
  cfg.fnum = fnum;
  cfg.dir_cos = dir_cos;

  // event constants
  scale = (int64_t)(((i128)fs_khz << 32) / (125 * (int64_t)sound_mps));
  for (int e = 0; e < ELEMENTS; e++) {
    ex[e] = scale_pos(probe.x[e]);
    ez[e] = scale_pos(probe.z[e]);
  }
  tx_x = scale_pos(cfg.tx_origin_x);
  src_x = scale_pos(cfg.tx_source_x);
  src_z = scale_pos(cfg.tx_source_z);
  cordic_rotate((int64_t)cfg.tx_angle * 32768, &tx_s, &tx_c);
  int64_t dsx = src_x - tx_x;
  int64_t r8 = (int64_t)((isqrt64((uint64_t)(4 * (dsx * dsx + src_z * src_z))) + 1) >> 1);
  tx_base = (cfg.tx_mode == TX_FOCUSED) ? (r8 << 12) : (cfg.tx_mode == TX_DIVERGING) ? -(r8 << 12) : 0;
  int64_t half = (int64_t)(((i128)64000 * sound_mps << 24) / ((i128)fnum * probe.pitch * fs_khz));
  ap_half_step = half > 0xffffff ? 0xffffff : half;
  int64_t entry = (scale_pos(probe.pitch) >> 14) + 2;
  entry_step = entry > 255 ? 255 : entry;

  for (int l = 0; l < lines && l < MAX_LINES; l++) {
    line_t *ln = &line[l];
    ln->pos = (probe.kind == PROBE_PHASED) ? line_pos0 : (int64_t)line_pos0 + (int64_t)l * line_pos_step;
    ln->steer = (int64_t)steer0 + (int64_t)l * steer_step;
    int64_t i = ln->pos >> 8;
    if (i > probe.count - 2) i = probe.count - 2;
    if (i < 0) i = 0;
    int64_t f = ln->pos - 256 * i;
    ln->ox = ex[i] + asr(f * (ex[i + 1] - ex[i]) + 128, 8);
    ln->oz = ez[i] + asr(f * (ez[i + 1] - ez[i]) + 128, 8);
    int64_t theta = ln->steer * 32768;
    if (probe.kind == PROBE_CONVEX) {
      int64_t cz = scale_pos(-probe.radius);
      theta += cordic_vector((ln->oz - cz) * 65536, ln->ox * 65536);
    }
    cordic_rotate(theta, &ln->dx, &ln->dz);
    ln->n2 = ln->dx * ln->dx + ln->dz * ln->dz;
    ln->s2 = (ln->n2 + (1 << 21)) >> 22;

    // focal crossing
    ln->focal_sample = 0;
    ln->focal_jump = 0;
    if (tx_mode == TX_FOCUSED) {
      i128 a0 = (i128)(ln->ox - src_x) * ln->dx + (i128)(ln->oz - src_z) * ln->dz;
      if (a0 < 0) {
        i128 num = -(a0 * 2048);
        i128 nf = (num + ln->n2 - 1) / ln->n2;
        ln->focal_sample = nf < samples ? (int64_t)nf : samples;
      }
      if (ln->focal_sample > 0 && ln->focal_sample < samples) {
        int64_t vx = point_x(ln, ln->focal_sample) - src_x;
        int64_t vz = point_z(ln, ln->focal_sample) - src_z;
        ln->focal_jump = (round_dist(vx * vx + vz * vz) >> 8) + 2;
      }
    }

    // aperture
    if (probe.kind == PROBE_LINEAR) {
      ln->ap_center0 = ln->pos * 256;
      int64_t mag = (int64_t)(((i128)4000 * sound_mps * (ln->dx < 0 ? -ln->dx : ln->dx)) /
                              ((i128)probe.pitch * fs_khz));
      ln->ap_center_step = ln->dx < 0 ? -mag : mag;
    } else if (probe.kind == PROBE_CONVEX) {
      int64_t mag = (int64_t)(((i128)4 * (ln->steer < 0 ? -ln->steer : ln->steer) * probe.radius) / probe.pitch);
      ln->ap_center0 = ln->pos * 256 + (ln->steer < 0 ? -mag : mag);
      ln->ap_center_step = 0;
    } else {
      ln->ap_center0 = (int64_t)(probe.count - 1) * 32768;
      ln->ap_center_step = 0;
    }
    if (ln->ap_center0 > 0x7fffff) ln->ap_center0 = 0x7fffff;
    if (ln->ap_center0 < -0x800000) ln->ap_center0 = -0x800000;

    // first window end over the aperture at depth 0, taken over the elements
    // that hold lanes around the centre clamped to them
    int64_t limit = probe.count < channels ? probe.count : channels;
    int64_t centre = ln->ap_center0 < 0 ? 0 : ln->ap_center0;
    if (centre > (limit - 1) * 65536) centre = (limit - 1) * 65536;
    int64_t qmax = 0;
    for (int e = 0; e < limit; e++) {
      int64_t dist = (int64_t)e * 65536 - centre;
      if (dist < 0) dist = -dist;
      if (dist <= 3 * 32768) {
        int64_t q, proj;
        track(ln, 0, ex[e], ez[e], 0, 0, &q, &proj);
        if (q > qmax) qmax = q;
      }
    }
    ln->first_bound = asr(applied(ln, 0, qmax), 7) + 5;
  }
}

void hbf_ref_setup(int l, long long *diff2, int *first_bound, int *focal_sample, int *focal_jump,
                   int *entry, int *ap_center0, int *ap_center_step, int *ap_half) {
  const line_t *ln = &line[l];
  *diff2 = 2 * ln->s2;
  *first_bound = (int)ln->first_bound;
  *focal_sample = (int)ln->focal_sample;
  *focal_jump = (int)ln->focal_jump;
  *entry = (int)entry_step;
  *ap_center0 = (int)ln->ap_center0;
  *ap_center_step = (int)ln->ap_center_step;
  *ap_half = (int)ap_half_step;
}

void hbf_ref_rx_seed(int l, int block, int e, long long *resid, long long *diff1, int *distance,
                     long long *proj, int *pstep) {
  int64_t d2, g, p, ps;
  seed_point(&line[l], (int64_t)block * 256, ex[e], ez[e], probe.nx[e], probe.nz[e], &d2, &g, &p, &ps);
  int64_t q = round_dist(d2);
  *resid = residual(d2, q);
  *diff1 = g;
  *distance = (int)q;
  *proj = p;
  *pstep = (int)ps;
}

void hbf_ref_tx_seed(int l, int block, int *plane, long long *resid, long long *diff1, int *distance,
                     long long *base) {
  const line_t *ln = &line[l];
  int64_t n0 = (int64_t)block * 256;
  if (cfg.tx_mode == TX_PLANE) {
    *plane = 1;
    *resid = 0;
    *distance = 0;
    *base = (long long)tx_term(ln, n0);
    *diff1 = asr128((i128)ln->dx * tx_s + (i128)ln->dz * tx_c + (1 << 22), 23);
    return;
  }
  int64_t d2, g, p, ps;
  seed_point(ln, n0, src_x, src_z, 0, 0, &d2, &g, &p, &ps);
  int64_t q = round_dist(d2);
  *plane = 0;
  *resid = residual(d2, q);
  *diff1 = g;
  *distance = (int)q;
  *base = tx_base;
}

void hbf_ref_delay(int l, int n, int e, int *index, int *frac, int *dir_ok, int *distance) {
  const line_t *ln = &line[l];
  int64_t q, proj;
  track(ln, n, ex[e], ez[e], probe.nx[e], probe.nz[e], &q, &proj);
  int64_t d = applied(ln, n, q);
  *index = (int)asr(d, 7);
  *frac = (int)(d & 127);
  *dir_ok = (q == 0) || (64 * proj >= (int64_t)cfg.dir_cos * q);
  *distance = (int)q;
}

// round-trip delay of the configured geometry in double precision, in u;
// returns 0 when the focal side differs from the fixed-point one at n
int hbf_ref_true_delay(int l, int n, int e, double *delay) {
  const line_t *ln = &line[l];
  double um = 0.125e-6;
  double u = cfg.sound_mps / (16.0 * cfg.fs_khz * 1e3);
  double pos = (double)ln->pos / 256.0;
  int i = (int)floor(pos);
  if (i > probe.count - 2) i = probe.count - 2;
  if (i < 0) i = 0;
  double f = pos - i;
  double ox = um * (probe.x[i] + f * (probe.x[i + 1] - probe.x[i]));
  double oz = um * (probe.z[i] + f * (probe.z[i + 1] - probe.z[i]));
  double theta = ln->steer * pow(2.0, -14);
  if (probe.kind == PROBE_CONVEX) theta += atan2(ox, oz + um * probe.radius);
  double dx = sin(theta), dz = cos(theta);
  double r = 8.0 * n * u;
  double px = ox + r * dx, pz = oz + r * dz;
  double rx = hypot(px - um * probe.x[e], pz - um * probe.z[e]);
  double tx;
  double tox = um * cfg.tx_origin_x, sx = um * cfg.tx_source_x, sz = um * cfg.tx_source_z;
  int ok = 1;
  if (cfg.tx_mode == TX_PLANE) {
    double a = cfg.tx_angle * pow(2.0, -14);
    tx = (px - tox) * sin(a) + pz * cos(a);
  } else {
    double base = hypot(sx - tox, sz);
    double dist = hypot(px - sx, pz - sz);
    if (cfg.tx_mode == TX_DIVERGING) {
      tx = dist - base;
    } else {
      int after = ((px - sx) * dx + (pz - sz) * dz) >= 0.0;
      int fixed_after = n >= ln->focal_sample;
      if (after != fixed_after) ok = 0;
      tx = fixed_after ? base + dist : base - dist;
    }
  }
  *delay = (tx + rx) / u + cfg.delay_offset;
  return ok;
}

void hbf_ref_line(int l, long long *ox, long long *oz, long long *dx, long long *dz, long long *s2,
                  long long *scale_out) {
  const line_t *ln = &line[l];
  *ox = ln->ox;
  *oz = ln->oz;
  *dx = ln->dx;
  *dz = ln->dz;
  *s2 = ln->s2;
  *scale_out = scale;
}

// two event banks, one per seed buffer, so that an event can be prepared while
// the previous one runs
static struct {
  unsigned char probe[sizeof(probe)];
  unsigned char cfg[sizeof(cfg)];
  int64_t scale, ex[ELEMENTS], ez[ELEMENTS];
  int64_t tx_x, src_x, src_z, tx_s, tx_c, tx_base, ap_half_step, entry_step;
  line_t line[MAX_LINES];
} bank[2];
static int bank_current = 0;

static void bank_copy(int b, int save) {
#define BANK_MOVE(dst, src, size) memcpy(save ? (void *)(dst) : (void *)(src), save ? (const void *)(src) : (const void *)(dst), size)
  BANK_MOVE(bank[b].probe, &probe, sizeof(probe));
  BANK_MOVE(bank[b].cfg, &cfg, sizeof(cfg));
  BANK_MOVE(&bank[b].scale, &scale, sizeof(scale));
  BANK_MOVE(bank[b].ex, ex, sizeof(ex));
  BANK_MOVE(bank[b].ez, ez, sizeof(ez));
  BANK_MOVE(&bank[b].tx_x, &tx_x, sizeof(tx_x));
  BANK_MOVE(&bank[b].src_x, &src_x, sizeof(src_x));
  BANK_MOVE(&bank[b].src_z, &src_z, sizeof(src_z));
  BANK_MOVE(&bank[b].tx_s, &tx_s, sizeof(tx_s));
  BANK_MOVE(&bank[b].tx_c, &tx_c, sizeof(tx_c));
  BANK_MOVE(&bank[b].tx_base, &tx_base, sizeof(tx_base));
  BANK_MOVE(&bank[b].ap_half_step, &ap_half_step, sizeof(ap_half_step));
  BANK_MOVE(&bank[b].entry_step, &entry_step, sizeof(entry_step));
  BANK_MOVE(bank[b].line, line, sizeof(line));
#undef BANK_MOVE
}

void hbf_ref_select(int b) {
  if (b == bank_current) return;
  bank_copy(bank_current, 1);
  bank_copy(b, 0);
  bank_current = b;
}

#ifdef __cplusplus
}
#endif
