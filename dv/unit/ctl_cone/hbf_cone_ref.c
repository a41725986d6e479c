// Events, tables, checkpoints and expected directivity ranges for the
// directivity-range testbench. The checkpoints and the ranges come from the
// checker prototype of the C model, which the testbench links.

#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#ifdef __cplusplus
extern "C" {
#endif

#include "hbf_model_core.h"

#define TABLE_ELEMENT 3
#define TABLE_PROBE 4
#define MAX_WORDS (4 + 4 * HBF_MAX_ELEMENTS)

static const int cutoff[4] = {0, 16384, 23170, 28378};
static const int steer_per_degree = 286;

static uint32_t random_state = 1;
static hbf_event_t event;
static struct hbf_fixed_event fixed;
static int words;
static int word_id[MAX_WORDS];
static int word_index[MAX_WORDS];
static uint32_t word_data[MAX_WORDS];
static int points;
static int64_t point[HBF_CHECK_MAX_POINTS];

static uint32_t next_random(void)
{
  random_state ^= random_state << 13;
  random_state ^= random_state >> 17;
  random_state ^= random_state << 5;
  return random_state;
}

static int random_between(int low, int high)
{
  return low + (int)(next_random() % (uint32_t)(high - low + 1));
}

static int position_code(double metres)
{
  return (int)lround(metres / 0.125e-6);
}

// a table write to the model and to the testbench's list
static void table_write(int id, int index, uint32_t data)
{
  if (id == TABLE_PROBE)
    hbf_model_reg_write(HBF_TBL_PROBE_BASE + 4u * (uint32_t)index, data);
  else
    hbf_model_reg_write(HBF_TBL_ELEMENT_BASE + 4u * (uint32_t)index, data);
  word_id[words] = id;
  word_index[words] = index;
  word_data[words] = data;
  words++;
}

// elements centred on x = 0, on the circle of a convex probe, in falling x
// order when asked
static void load_probe(int probe, int kind, int elements, double pitch, double radius, int falling)
{
  int e;

  words = 0;
  table_write(TABLE_PROBE, probe * 4 + HBF_PROBE_KIND, (uint32_t)kind);
  table_write(TABLE_PROBE, probe * 4 + HBF_PROBE_ELEMENTS, (uint32_t)elements);
  table_write(TABLE_PROBE, probe * 4 + HBF_PROBE_PITCH, (uint32_t)position_code(pitch));
  table_write(TABLE_PROBE, probe * 4 + HBF_PROBE_RADIUS, (uint32_t)position_code(radius));
  for (e = 0; e < HBF_MAX_ELEMENTS; e++) {
    double offset = (e - (elements - 1) / 2.0) * pitch * (falling ? -1.0 : 1.0);
    double x = offset;
    double z = 0.0;
    double nx = 0.0;
    double nz = 1.0;
    int base = probe * 512 + e * 4;

    if (kind == HBF_KIND_CONVEX) {
      double angle = offset / radius;

      x = radius * sin(angle);
      z = radius * cos(angle) - radius;
      nx = sin(angle);
      nz = cos(angle);
    }
    table_write(TABLE_ELEMENT, base + HBF_ELEMENT_X, (uint32_t)position_code(x) & 0xffffffu);
    table_write(TABLE_ELEMENT, base + HBF_ELEMENT_Z, (uint32_t)position_code(z) & 0xffffffu);
    table_write(TABLE_ELEMENT, base + HBF_ELEMENT_NORMAL_X, (uint32_t)lround(fmin(nx * 32768.0, 32767.0)) & 0xffffu);
    table_write(TABLE_ELEMENT, base + HBF_ELEMENT_NORMAL_Z, (uint32_t)lround(fmin(nz * 32768.0, 32767.0)) & 0xffffu);
  }
}

static void base_event(void)
{
  memset(&event, 0, sizeof(event));
  event.lines = 1;
  event.samples = 4096;
  event.fs_khz = 40000;
  event.sound_mps = 1540;
  event.fnum = 16;
  event.decim = 1;
  event.iq_taps = 1;
  event.tx_mode = HBF_TX_PLANE;
}

// directed cases of the design review: the cone crossing the array between
// checkpoints on a linear and a convex probe (S7), and the place of an empty
// range on a small convex probe (S10)
static int directed_event(int index)
{
  base_event();
  switch (index) {
    case 0:
      load_probe(0, HBF_KIND_LINEAR, 2, 1e-3, 0.0, 0);
      event.probe = 0;
      event.lines = 2;
      event.samples = 4600;
      event.dir_cos = 32760;
      event.line_pos0 = -18022;
      event.line_pos_step = 18150;
      event.steer0 = 17157;
      event.steer_step = -17157;
      return 1;
    case 1:
      load_probe(1, HBF_KIND_CONVEX, 128, 0.4e-3, 50e-3, 0);
      event.probe = 1;
      event.samples = 512;
      event.dir_cos = 28378;
      event.line_pos0 = 27606;
      event.steer0 = 20673;
      return 1;
    case 2:
      load_probe(2, HBF_KIND_CONVEX, 38, 0.5e-3, 13e-3, 0);
      event.probe = 2;
      event.fnum = 116;
      event.dir_cos = 32764;
      event.line_pos0 = 300;
      event.steer0 = 11058;
      return 1;
    default:
      return 0;
  }
}

// random events of every probe kind, transmit mode and cutoff
static void random_event(int index, int channels)
{
  int falling = index % 16 == 5;
  int kind = random_between(0, falling ? 1 : 2) * (falling ? 2 : 1);
  int probe = index % 4;
  int elements = kind == HBF_KIND_PHASED ? random_between(16, 96) : random_between(2, 128);
  double pitch = random_between(150, 600) * 1e-6;
  double radius = random_between(13, 70) * 1e-3;
  int lanes = elements < channels ? elements : channels;
  int lines = index % 2 ? random_between(2, channels == 128 ? 32 : 8) : 1;
  int steer_limit = kind == HBF_KIND_PHASED ? 45 : 20;
  int last = lanes - 1;

  if (kind == HBF_KIND_CONVEX && elements * pitch > 2.5 * radius)
    radius = elements * pitch / 2.5;
  load_probe(probe, kind, elements, pitch, kind == HBF_KIND_CONVEX ? radius : 0.0, falling);
  base_event();
  event.probe = (uint32_t)probe;
  event.tx_mode = (uint32_t)random_between(0, 2);
  event.lines = (uint32_t)lines;
  event.fs_khz = (uint32_t)random_between(10000, 40000);
  event.sound_mps = (uint32_t)random_between(1100, 1600);
  event.samples = (uint32_t)random_between(16, index % 8 == 0 ? 16384 : 4096);
  event.fnum = (uint32_t)random_between(16, 128);
  event.dir_cos = (uint32_t)cutoff[random_between(0, 3)];
  event.line_pos0 = random_between(-256, last * 256 + 256);
  event.line_pos_step = lines > 1 ? random_between(-last * 256, last * 256) / (lines - 1) : 0;
  event.steer0 = random_between(-steer_limit, steer_limit) * steer_per_degree + random_between(-200, 200);
  event.steer_step =
      lines > 1 ? (random_between(-steer_limit, steer_limit) * steer_per_degree - event.steer0) / (lines - 1) : 0;
  event.tx_origin_x = random_between(-8000, 8000);
  event.tx_source_x = random_between(-80000, 80000);
  event.tx_source_z = event.tx_mode == HBF_TX_DIVERGING ? -random_between(20000, 320000) : random_between(40000, 640000);
  event.tx_angle = random_between(-20, 20) * steer_per_degree;
  event.delay_offset = random_between(0, 3) == 0 ? random_between(-64, 256) : 0;
}

// event number index at 32 or 128 channels; returns its line count
int hbf_cone_event(int seed, int index, int channels)
{
  int groups = channels / HBF_LANES;

  hbf_model_init(groups, groups == 8 ? 8 : 2, groups == 8 ? 264 : 64);
  random_state = (uint32_t)seed * 2654435761u + (uint32_t)index * 40503u + 1u;
  if (!random_state)
    random_state = 1;
  if (!directed_event(index))
    random_event(index, channels);
  hbf_fixed_setup(&fixed, &event, hbf.probe, hbf.apod_elements, hbf.element, hbf.channels);
  points = hbf_check_points(&event, point);
  return (int)event.lines;
}

int hbf_cone_directed(void)
{
  int count = 0;

  while (directed_event(count))
    count++;
  return count;
}

int hbf_cone_table_words(void)
{
  return words;
}

void hbf_cone_table_word(int i, int *id, int *index, int *data)
{
  *id = word_id[i];
  *index = word_index[i];
  *data = (int)word_data[i];
}

void hbf_cone_constants(int *probe, int *tx_mode, long long *scale, int *dir_cos, long long *center_z)
{
  *probe = (int)event.probe;
  *tx_mode = (int)event.tx_mode;
  *scale = fixed.scale;
  *dir_cos = (int)event.dir_cos;
  *center_z = fixed.cz;
}

void hbf_cone_line(int l, long long *origin_x, long long *origin_z, long long *dir_x, long long *dir_z, long long *s2,
                   int *focal_sample, int *center0, int *center_step)
{
  const struct hbf_fixed_line *line = &fixed.line[l];

  *origin_x = line->ox;
  *origin_z = line->oz;
  *dir_x = line->dx;
  *dir_z = line->dz;
  *s2 = line->s2;
  *focal_sample = (int)line->focal_sample;
  *center0 = (int)line->ap_center0;
  *center_step = (int)line->ap_center_step;
}

int hbf_cone_points(void)
{
  return points;
}

int hbf_cone_point(int k)
{
  return (int)point[k];
}

void hbf_cone_expect(int line, int n, int *low, int *high)
{
  struct hbf_check_station station;

  hbf_check_station(&event, line, n, &station);
  *low = (int)station.direction_low;
  *high = (int)station.direction_high;
}

#ifdef __cplusplus
}
#endif
