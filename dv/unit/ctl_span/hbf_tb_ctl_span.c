#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#include "hbf_model_core.h"

#define POSITION_STEP 0.125e-6
#define REGULAR_STEP 256
#define SHALLOW_POINTS 32
#define SPAN_TB_NAMED 1000000

static uint32_t state_random = 1;
static hbf_event_t event;
static struct hbf_fixed_event fixed;
static int64_t points[HBF_MAX_LINES * 2 + 16384 / REGULAR_STEP + 64];
static int point_count;
static int prototype_count;
static struct hbf_check_result prototype;
static struct hbf_check_station station_cache[HBF_MAX_LINES][256];
static unsigned char station_known[HBF_MAX_LINES][256];
static uint32_t probe_words[HBF_PROBES][4];
static uint32_t element_words[HBF_PROBES][HBF_MAX_ELEMENTS][4];

static uint32_t next_random(void)
{
  state_random ^= state_random << 13;
  state_random ^= state_random >> 17;
  state_random ^= state_random << 5;
  return state_random;
}

static int random_between(int low, int high)
{
  return low + (int)(next_random() % (uint32_t)(high - low + 1));
}

static int position_code(double metres)
{
  return (int)lround(metres / POSITION_STEP);
}

static void table_write(unsigned addr, uint32_t data)
{
  hbf_model_reg_write(addr, data);
}

static void load_probe(int probe, int kind, int elements, double pitch, double radius)
{
  int e;

  probe_words[probe][HBF_PROBE_KIND] = (uint32_t)kind;
  probe_words[probe][HBF_PROBE_ELEMENTS] = (uint32_t)elements;
  probe_words[probe][HBF_PROBE_PITCH] = (uint32_t)position_code(pitch);
  probe_words[probe][HBF_PROBE_RADIUS] = (uint32_t)position_code(radius);
  for (e = 0; e < HBF_MAX_ELEMENTS; e++) {
    double offset = (e - (elements - 1) / 2.0) * pitch;
    double x = offset;
    double z = 0.0;
    double nx = 0.0;
    double nz = 1.0;

    if (kind == HBF_KIND_CONVEX) {
      double angle = offset / radius;

      x = radius * sin(angle);
      z = radius * cos(angle) - radius;
      nx = sin(angle);
      nz = cos(angle);
    }
    element_words[probe][e][HBF_ELEMENT_X] = (uint32_t)position_code(x) & 0xffffffu;
    element_words[probe][e][HBF_ELEMENT_Z] = (uint32_t)position_code(z) & 0xffffffu;
    element_words[probe][e][HBF_ELEMENT_NORMAL_X] = (uint32_t)lround(fmin(nx * 32768.0, 32767.0)) & 0xffffu;
    element_words[probe][e][HBF_ELEMENT_NORMAL_Z] = (uint32_t)lround(fmin(nz * 32768.0, 32767.0)) & 0xffffu;
  }
}

static void publish_probes(void)
{
  int probe;
  int word;
  int e;

  for (probe = 0; probe < HBF_PROBES; probe++) {
    for (word = 0; word < 4; word++)
      table_write(HBF_TBL_PROBE(probe, word), probe_words[probe][word]);
    for (e = 0; e < HBF_MAX_ELEMENTS; e++)
      for (word = 0; word < 4; word++)
        table_write(HBF_TBL_ELEMENT(probe, e, word), element_words[probe][e][word]);
  }
}

void span_tb_init(int groups, int engines, int bank_words, int seed)
{
  int elements = groups * 16;

  state_random = 0x9e3779b9u ^ (uint32_t)seed * 2654435761u;
  if (state_random == 0)
    state_random = 1;
  hbf_model_init(groups, engines, bank_words);
  memset(probe_words, 0, sizeof(probe_words));
  memset(element_words, 0, sizeof(element_words));
  load_probe(0, HBF_KIND_LINEAR, elements, 300e-6, 0.0);
  load_probe(1, HBF_KIND_CONVEX, elements, 400e-6, 50e-3);
  load_probe(2, HBF_KIND_PHASED, elements / 2, 200e-6, 0.0);
  load_probe(3, HBF_KIND_PHASED, 128, 500e-6, 0.0);
  publish_probes();
}

/* table words for the testbench's own broadcast */
int span_tb_probe_word(int probe, int word)
{
  return (int)probe_words[probe][word];
}

int span_tb_element_word(int probe, int element, int word)
{
  return (int)element_words[probe][element][word];
}

static void event_defaults(void)
{
  memset(&event, 0, sizeof(event));
  event.lines = 1;
  event.samples = 2048;
  event.fs_khz = 40000;
  event.sound_mps = 1540;
  event.fnum = 48;
  event.decim = 1;
  event.iq_taps = 1;
  event.dir_cos = 16384;
  event.tx_mode = HBF_TX_FOCUSED;
  event.tx_source_z = position_code(30e-3);
  event.rf_shift = 8;
  event.frame_first = 1;
  event.frame_last = 1;
  event.angles = 1;
}

static void event_random(int index)
{
  static const int cutoff[4] = {0, 16384, 23170, 28378};
  const int steer_per_degree = 286;
  int engines = hbf.engines;
  int elements = hbf.channels;
  int probe = random_between(0, 2);
  int lines = index % 2 ? random_between(2, 8) : 1;
  int steer_limit = probe == 2 ? 45 : 20;
  int last = probe == 2 ? elements / 2 - 1 : elements - 1;
  int rate_top = 40984 / ((lines + engines - 1) / engines);

  event_defaults();
  if (index % 16 == 15)
    lines = random_between(1, engines * HBF_SLOTS);
  rate_top = 40984 / ((lines + engines - 1) / engines);
  event.probe = (uint32_t)probe;
  event.tx_mode = (uint32_t)random_between(0, 2);
  event.lines = (uint32_t)lines;
  event.fs_khz = (uint32_t)random_between(10000, rate_top < 40000 ? rate_top : 40000);
  event.samples = (uint32_t)random_between(1, index % 8 == 0 ? 16384 : 4096);
  event.fnum = (uint32_t)random_between(16, 128);
  event.dir_cos = (uint32_t)cutoff[random_between(0, 3)];
  event.line_pos0 = random_between(0, last * 256);
  event.line_pos_step = lines > 1 ? random_between(-last * 256, last * 256) / (lines - 1) : 0;
  event.steer0 = random_between(-steer_limit, steer_limit) * steer_per_degree + random_between(-200, 200);
  event.steer_step =
      lines > 1 ? (random_between(-steer_limit, steer_limit) * steer_per_degree - event.steer0) / (lines - 1) : 0;
  event.tx_source_x = random_between(-80000, 80000);
  event.tx_source_z =
      event.tx_mode == HBF_TX_DIVERGING ? -random_between(20000, 320000) : random_between(40000, 640000);
  event.tx_angle = random_between(-20, 20) * steer_per_degree;
  event.delay_offset = random_between(0, 3) == 0 ? random_between(-64, 256) : 0;
}

static int compare_depth(const void *a, const void *b)
{
  int64_t x = *(const int64_t *)a;
  int64_t y = *(const int64_t *)b;

  return (x > y) - (x < y);
}

static void add_point(int64_t n)
{
  if (n >= 0 && n < fixed.samples)
    points[point_count++] = n;
}

static int64_t ceil_quotient(int64_t numerator, int64_t denominator)
{
  return (numerator + denominator - 1) / denominator;
}

/* checkpoints of the register manual (Delay-span rule, Checkpoints) */
static void list_points(void)
{
  int64_t half_step = fixed.line[0].ap_half_step;
  int unique = 0;
  int64_t n;
  int k;
  int l;

  point_count = 0;
  for (n = 0; n < fixed.samples; n += REGULAR_STEP)
    add_point(n);
  add_point(fixed.samples - 1);
  for (k = 1; k <= SHALLOW_POINTS; k++)
    add_point(4 * (int64_t)k * k);
  if (half_step > 0) {
    n = ceil_quotient((int64_t)1 << 23, half_step);
    add_point(n - 1);
    add_point(n);
    n = ceil_quotient((int64_t)fixed.elements_capped << 23, half_step);
    add_point(n - 1);
    add_point(n);
  }
  for (l = 0; l < fixed.lines && fixed.tx_mode == HBF_TX_FOCUSED; l++) {
    n = fixed.line[l].focal_sample;
    if (n > 0 && n < fixed.samples) {
      add_point(n - 1);
      add_point(n);
    }
  }
  qsort(points, (size_t)point_count, sizeof(points[0]), compare_depth);
  for (k = 0; k < point_count; k++)
    if (unique == 0 || points[k] != points[unique - 1])
      points[unique++] = points[k];
  point_count = unique;
}

static void publish_probe(int probe)
{
  int word;
  int e;

  for (word = 0; word < 4; word++)
    table_write(HBF_TBL_PROBE(probe, word), probe_words[probe][word]);
  for (e = 0; e < HBF_MAX_ELEMENTS; e++)
    for (word = 0; word < 4; word++)
      table_write(HBF_TBL_ELEMENT(probe, e, word), element_words[probe][e][word]);
}

/* the quoted cases of the register manual (Margin), full size only */
static void event_named(int which)
{
  event_defaults();
  event.lines = 8;
  event.line_pos0 = 60 * 256;
  event.line_pos_step = 256;
  switch (which) {
  case 0:
    event.probe = 1;
    event.tx_mode = HBF_TX_PLANE;
    event.lines = 1;
    event.fs_khz = 38578;
    event.samples = 4276;
    event.steer0 = -2692;
    event.line_pos0 = 16353;
    event.fnum = 30;
    break;
  case 1:
    event.probe = 0;
    event.lines = 7;
    event.tx_source_x = 128000;
    event.tx_source_z = 367750;
    event.samples = 3636;
    event.line_pos0 = 12544;
    event.steer0 = -8280;
    event.steer_step = 2760;
    event.fnum = 26;
    break;
  case 2:
    load_probe(3, HBF_KIND_PHASED, 128, 500e-6, 0.0);
    publish_probe(3);
    event.probe = 3;
    event.tx_mode = HBF_TX_PLANE;
    event.lines = 2;
    event.samples = 4096;
    event.sound_mps = 1100;
    event.fnum = 16;
    event.steer0 = -70 * 286;
    event.steer_step = 140 * 286;
    event.dir_cos = 28378;
    break;
  default:
    load_probe(3, HBF_KIND_LINEAR, 128, 600e-6, 0.0);
    publish_probe(3);
    event.probe = 3;
    event.lines = 3;
    event.samples = 16384;
    event.fs_khz = which == 3 ? 39727 : which == 4 ? 38414 : 35000;
    event.fnum = 29;
    event.tx_mode = HBF_TX_PLANE;
    event.tx_angle = -14901;
    event.line_pos0 = 10954;
    event.line_pos_step = -3718;
    event.steer0 = 3185;
    event.steer_step = -3665;
    break;
  }
}

/* draws event index, or named case index - SPAN_TB_NAMED, and returns the
 * number of its checkpoints */
int span_tb_event(int index)
{
  if (index >= SPAN_TB_NAMED)
    event_named(index - SPAN_TB_NAMED);
  else
    event_random(index);
  memset(&fixed, 0, sizeof(fixed));
  hbf_fixed_setup(&fixed, &event, hbf.probe, hbf.apod_elements, hbf.element, hbf.channels);
  list_points();
  hbf_check_event(&event, &prototype);
  prototype_count = prototype.checkpoints;
  memset(station_known, 0, sizeof(station_known));
  return point_count;
}

/* the number of checkpoints that the prototype walked */
int span_tb_prototype_points(void)
{
  return prototype_count;
}

/* the event as the table holds it */
int span_tb_event_word(int word)
{
  uint32_t words[HBF_EVT_WORDS];

  hbf_event_pack(&event, words);
  return (int)words[word];
}

int span_tb_point(int k)
{
  return (int)points[k];
}

int span_tb_lines(void)
{
  return fixed.lines;
}

int span_tb_samples(void)
{
  return fixed.samples;
}

int span_tb_elements(void)
{
  return fixed.elements_capped;
}

int span_tb_tx_mode(void)
{
  return fixed.tx_mode;
}

int span_tb_half_step(void)
{
  return (int)fixed.line[0].ap_half_step;
}

int span_tb_focal(int line)
{
  return (int)fixed.line[line].focal_sample;
}

/* line constants as hbf_geom_line writes them (line_const_t) */
long long span_tb_line_field(int line, int field)
{
  const struct hbf_fixed_line *l = &fixed.line[line];

  switch (field) {
  case 0:
    return l->ox;
  case 1:
    return l->oz;
  case 2:
    return l->dx;
  case 3:
    return l->dz;
  case 4:
    return l->s2;
  case 5:
    return l->focal_sample;
  case 6:
    return l->ap_center0;
  default:
    return l->ap_center_step;
  }
}

/* scaled event constants */
long long span_tb_event_field(int field)
{
  switch (field) {
  case 0:
    return fixed.tx;
  case 1:
    return fixed.sx;
  case 2:
    return fixed.sz;
  case 3:
    return fixed.cz;
  case 4:
    return fixed.ts;
  default:
    return fixed.tc;
  }
}

/* the prototype's station, and the distance to the convex centre plus Cz */
static struct hbf_check_station expected;

void span_tb_station(int line, int n)
{
  hbf_check_station(&event, line, n, &expected);
}

long long span_tb_station_field(int field)
{
  switch (field) {
  case 0:
    return expected.px;
  case 1:
    return expected.pz;
  case 2:
    return expected.transmit;
  case 3:
    return expected.source;
  case 4:
    return expected.aperture_low;
  case 5:
    return expected.aperture_high;
  default:
    return hbf_hypot_wide(expected.px, expected.pz - fixed.cz) + fixed.cz;
  }
}

/* one line over interval [points[k], points[k + 1]]: the prototype's
 * stations at both ends and the sets and sags of the register manual (Span
 * over an interval) */
static struct hbf_check_station ends[2];
static int64_t interval_field[12];

static void station_of(int line, int k, struct hbf_check_station *out)
{
  if (!station_known[line][k]) {
    hbf_check_station(&event, line, points[k], &station_cache[line][k]);
    station_known[line][k] = 1;
  }
  *out = station_cache[line][k];
}

static int64_t lowest(int64_t a, int64_t b)
{
  return a < b ? a : b;
}

static int64_t highest(int64_t a, int64_t b)
{
  return a > b ? a : b;
}

static int64_t interval_sag(int64_t h, int64_t speed2, int64_t cap, int64_t x)
{
  __int128 need = (__int128)speed2 * h * h;
  int j = 0;

  if (h <= 1)
    return 0;
  if (x <= 0)
    return cap;
  while (need > ((__int128)x << (j + 3)))
    j++;
  return j >= 62 || cap < ((int64_t)1 << j) ? cap : (int64_t)1 << j;
}

static int64_t least_over(int64_t x, int64_t z, const int64_t *reach, const struct hbf_fixed_line *line)
{
  __int128 along_first = (__int128)(ends[0].px - x) * line->dx + (__int128)(ends[0].pz - z) * line->dz;
  __int128 along_last = (__int128)(ends[1].px - x) * line->dx + (__int128)(ends[1].pz - z) * line->dz;

  if (along_first >= 0)
    return reach[0];
  if (along_last <= 0)
    return reach[1];
  return 0;
}

int span_tb_interval(int line, int k)
{
  const struct hbf_fixed_line *l = &fixed.line[line];
  int last = k + 1 < point_count ? k + 1 : k;
  int64_t h = points[last] - points[k];
  int64_t lanes = lowest(fixed.elements_capped, fixed.channels);
  int64_t speed2 = (l->n2 >> 22) + 1;
  int64_t cap = (h * (hbf_isqrt_wide(speed2) + 1) + 1) >> 1;
  int64_t low;
  int64_t cone_low;
  int64_t cone_high;
  int64_t reach[2];
  int64_t receive_sag;
  int64_t source_sag;
  int side;

  station_of(line, k, &ends[0]);
  station_of(line, last, &ends[1]);

  low = highest(0, lowest(ends[0].aperture_low, ends[1].aperture_low));
  interval_field[0] = low;
  interval_field[1] = lowest(lanes - 1, highest(ends[0].aperture_high, ends[1].aperture_high));
  cone_low = lowest(ends[0].direction_low, ends[1].direction_low);
  cone_high = highest(ends[0].direction_high, ends[1].direction_high);
  interval_field[2] = highest(interval_field[0], cone_low <= cone_high ? cone_low - 1 : cone_low);
  interval_field[3] = lowest(interval_field[1], cone_low <= cone_high ? cone_high + 1 : cone_high);
  interval_field[4] = interval_field[0] <= interval_field[1];
  interval_field[5] = interval_field[4] && cone_low <= cone_high && interval_field[2] <= interval_field[3];
  for (side = 0; side < 2; side++)
    interval_field[6 + side] = ends[side].aperture_high >= 0 && ends[side].aperture_low <= lanes - 1;

  if (fixed.kind == HBF_KIND_CONVEX) {
    for (side = 0; side < 2; side++)
      reach[side] = hbf_hypot_wide(ends[side].px, ends[side].pz - fixed.cz) + fixed.cz;
    receive_sag = interval_sag(h, speed2, cap, least_over(0, fixed.cz, reach, l));
  } else {
    receive_sag = interval_sag(h, speed2, cap, lowest(ends[0].pz, ends[1].pz) - fixed.ez[0]);
  }
  for (side = 0; side < 2; side++)
    reach[side] = ends[side].source;
  source_sag = interval_sag(h, speed2, cap, least_over(fixed.sx, fixed.sz, reach, l));
  interval_field[8] = 0;
  interval_field[9] = receive_sag;
  if (fixed.tx_mode == HBF_TX_FOCUSED && points[last] < l->focal_sample)
    interval_field[8] = source_sag;
  else if (fixed.tx_mode != HBF_TX_PLANE)
    interval_field[9] += source_sag;

  /* inputs of the unit */
  interval_field[10] = speed2;
  interval_field[11] = hbf_isqrt_wide(speed2);
  return (int)h;
}

long long span_tb_interval_field(int field)
{
  return interval_field[field];
}

/* the stations at the interval ends, with the convex distance as the unit
 * takes it */
long long span_tb_end_field(int side, int field)
{
  const struct hbf_check_station *s = &ends[side];

  switch (field) {
  case 0:
    return s->px;
  case 1:
    return s->pz;
  case 2:
    return s->transmit;
  case 3:
    return s->source;
  case 4:
    return s->aperture_low;
  case 5:
    return s->aperture_high;
  case 6:
    return hbf_hypot_wide(s->px, s->pz - fixed.cz) + fixed.cz;
  case 7:
    return s->direction_low;
  default:
    return s->direction_high;
  }
}

/* H_a, H_w and L_w of one end of the last interval (Span over an
 * interval) */
static int64_t end_distance(int side, int64_t element)
{
  return hbf_hypot_wide(ends[side].px - fixed.ex[element], ends[side].pz - fixed.ez[element]);
}

static int convex_beside(int side, int64_t first, int64_t last)
{
  __int128 first_x = fixed.ex[first];
  __int128 first_z = fixed.ez[first] - fixed.cz;
  __int128 last_x = fixed.ex[last];
  __int128 last_z = fixed.ez[last] - fixed.cz;
  __int128 point_x = ends[side].px;
  __int128 point_z = ends[side].pz - fixed.cz;
  __int128 arc = first_x * last_z - first_z * last_x;
  __int128 to_first = first_x * point_z - first_z * point_x;
  __int128 to_last = point_x * last_z - point_z * last_x;

  if (arc >= 0)
    return to_first >= 0 && to_last >= 0;
  return to_first <= 0 && to_last <= 0;
}

long long span_tb_end_value(int side, int field)
{
  int64_t transmit = ends[side].transmit;
  int64_t guard = 256;
  int64_t first = interval_field[2];
  int64_t last = interval_field[3];
  int64_t near;
  int64_t r_first;
  int64_t r_last;

  if (field == 0)
    return transmit + highest(end_distance(side, interval_field[0]), end_distance(side, interval_field[1])) + guard +
           interval_field[8];
  r_first = end_distance(side, first);
  r_last = end_distance(side, last);
  if (field == 1)
    return transmit + highest(r_first, r_last) + guard + interval_field[8];
  if (fixed.kind == HBF_KIND_CONVEX && convex_beside(side, first, last))
    near = hbf_hypot_wide(ends[side].px, ends[side].pz - fixed.cz) + fixed.cz;
  else if (fixed.kind != HBF_KIND_CONVEX && ((fixed.ex[first] <= ends[side].px && ends[side].px <= fixed.ex[last]) ||
                                             (fixed.ex[last] <= ends[side].px && ends[side].px <= fixed.ex[first])))
    near = ends[side].pz - fixed.ez[0];
  else
    near = lowest(r_first, r_last);
  near = highest(near, 0);
  return transmit + lowest(lowest(r_first, r_last), near) - guard - interval_field[9];
}

/* the prototype's verdict: span, lag and reason */
long long span_tb_rule(int field)
{
  switch (field) {
  case 0:
    return prototype.span;
  case 1:
    return prototype.lag;
  default:
    return prototype.reason;
  }
}

/* first_bound, focal_jump and entry_step of a line's setup */
long long span_tb_setup(int line, int field)
{
  int64_t first_bound;
  int64_t focal_jump;
  int64_t entry_step;

  hbf_setup_bounds(&fixed, line, &first_bound, &focal_jump, &entry_step);
  return field == 0 ? first_bound : field == 1 ? focal_jump : entry_step;
}

/* v2 = (n2 >> 22) + 1 of a line and its square root (Span over an
 * interval) */
long long span_tb_speed(int line, int field)
{
  int64_t speed2 = (fixed.line[line].n2 >> 22) + 1;

  return field == 0 ? speed2 : hbf_isqrt_wide(speed2);
}

int span_tb_fs_khz(void)
{
  return (int)event.fs_khz;
}

int span_tb_delay_offset(void)
{
  return (int)event.delay_offset;
}

int span_tb_probe(void)
{
  return (int)event.probe;
}

long long span_tb_scale(void)
{
  return fixed.scale;
}

int span_tb_lane_elements(void)
{
  return (int)lowest(fixed.elements_capped, fixed.channels);
}

long long span_tb_surface(void)
{
  return fixed.ez[0];
}

int span_tb_kind(void)
{
  return fixed.kind;
}

#ifdef __cplusplus
}
#endif
