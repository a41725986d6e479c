#include <math.h>
#include <stddef.h>
#include <stdint.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "../../sw/hbf_regs.h"

/* Verilator compiles this file as C++, and the DPI names must not be mangled */
#ifdef __cplusplus
extern "C" {
#endif

#define MAX_WRITES 32768
#define INTERP_VALUES (HBF_TBL_INTERP_SETS * HBF_TBL_INTERP_SET_WORDS)
#define PI 3.14159265358979323846
#define UNITS_PER_MM 8000.0

struct probe_setup {
  int used;
  int kind;
  int elements;
  double pitch_mm;
  double radius_mm;
};

static uint32_t write_addr[MAX_WRITES];
static uint32_t write_data[MAX_WRITES];
static int write_count;
static hbf_event_t event;
static struct probe_setup probes[4];

static void put(uint32_t addr, uint32_t data)
{
  if (write_count < MAX_WRITES) {
    write_addr[write_count] = addr;
    write_data[write_count] = data;
    write_count++;
  }
}

void hbf_tb_sw_clear(void)
{
  write_count = 0;
}

int hbf_tb_sw_count(void)
{
  return write_count;
}

void hbf_tb_sw_get(int i, unsigned *addr, unsigned *data)
{
  *addr = write_addr[i];
  *data = write_data[i];
}

/* events */

void hbf_tb_sw_event_default(void)
{
  memset(&event, 0, sizeof(event));
  event.probe = 0;
  event.tx_mode = HBF_TX_FOCUSED;
  event.lines = 1;
  event.samples = 1024;
  event.fs_khz = 40000;
  event.sound_mps = 1540;
  event.line_pos0 = 16256;
  event.tx_origin_x = 0;
  event.tx_source_z = 160000;
  event.fnum = 64;
  event.dir_cos = 16384;
  event.rf_shift = 12;
  event.decim = 1;
  event.iq_taps = 1;
  event.angles = 1;
  event.frame_first = 1;
  event.frame_last = 1;
  event.loss_cycles = 0;
}

int hbf_tb_sw_event_set(const char *field, int value)
{
  static const struct {
    const char *name;
    size_t offset;
  } fields[] = {
      {"probe", offsetof(hbf_event_t, probe)},
      {"tx_mode", offsetof(hbf_event_t, tx_mode)},
      {"lines", offsetof(hbf_event_t, lines)},
      {"samples", offsetof(hbf_event_t, samples)},
      {"fs_khz", offsetof(hbf_event_t, fs_khz)},
      {"sound_mps", offsetof(hbf_event_t, sound_mps)},
      {"line_pos0", offsetof(hbf_event_t, line_pos0)},
      {"line_pos_step", offsetof(hbf_event_t, line_pos_step)},
      {"steer0", offsetof(hbf_event_t, steer0)},
      {"steer_step", offsetof(hbf_event_t, steer_step)},
      {"tx_origin_x", offsetof(hbf_event_t, tx_origin_x)},
      {"tx_source_x", offsetof(hbf_event_t, tx_source_x)},
      {"tx_source_z", offsetof(hbf_event_t, tx_source_z)},
      {"tx_angle", offsetof(hbf_event_t, tx_angle)},
      {"delay_offset", offsetof(hbf_event_t, delay_offset)},
      {"fnum", offsetof(hbf_event_t, fnum)},
      {"dir_cos", offsetof(hbf_event_t, dir_cos)},
      {"out_iq", offsetof(hbf_event_t, out_iq)},
      {"rf_shift", offsetof(hbf_event_t, rf_shift)},
      {"decim", offsetof(hbf_event_t, decim)},
      {"iq_taps", offsetof(hbf_event_t, iq_taps)},
      {"iq_set", offsetof(hbf_event_t, iq_set)},
      {"interp_set", offsetof(hbf_event_t, interp_set)},
      {"nco_step", offsetof(hbf_event_t, nco_step)},
      {"iq_shift", offsetof(hbf_event_t, iq_shift)},
      {"angle", offsetof(hbf_event_t, angle)},
      {"angles", offsetof(hbf_event_t, angles)},
      {"line_base", offsetof(hbf_event_t, line_base)},
      {"frame_first", offsetof(hbf_event_t, frame_first)},
      {"frame_last", offsetof(hbf_event_t, frame_last)},
      {"loss_cycles", offsetof(hbf_event_t, loss_cycles)},
  };
  size_t i;

  for (i = 0; i < sizeof(fields) / sizeof(fields[0]); i++) {
    if (strcmp(field, fields[i].name) == 0) {
      memcpy((char *)&event + fields[i].offset, &value, sizeof(value));
      return 1;
    }
  }
  return 0;
}

/* A loss timeout of zero would turn loss detection off, so an event that
 * sets none gets five sample periods, inside the limits of one period plus
 * the synchronizer and eight periods. */
void hbf_tb_sw_event_write(int entry)
{
  uint32_t words[HBF_EVT_WORDS];
  hbf_event_t packed = event;
  unsigned w;

  if (packed.loss_cycles == 0u && packed.fs_khz > 0u) {
    packed.loss_cycles = 5u * 333333u / packed.fs_khz;
    if (packed.loss_cycles > 255u) {
      packed.loss_cycles = 255u;
    }
  }
  hbf_event_pack(&packed, words);
  for (w = 0; w < HBF_EVT_WORDS; w++) {
    put(HBF_EVT_WORD(entry, w), words[w]);
  }
}

/* probes and tables */

void hbf_tb_sw_probe(int probe, int kind, int elements, double pitch_mm, double radius_mm)
{
  probes[probe].used = 1;
  probes[probe].kind = kind;
  probes[probe].elements = elements;
  probes[probe].pitch_mm = pitch_mm;
  probes[probe].radius_mm = radius_mm;
}

static uint32_t position(double mm)
{
  return (uint32_t)lround(mm * UNITS_PER_MM) & 0x00FFFFFFu;
}

static uint32_t unit_q15(double value)
{
  long q = lround(value * 32768.0);

  if (q > 32767) {
    q = 32767;
  }
  return (uint32_t)q & 0xFFFFu;
}

static void write_probe(int probe)
{
  const struct probe_setup *setup = &probes[probe];
  int element;

  put(HBF_TBL_PROBE(probe, HBF_PROBE_KIND), (uint32_t)setup->kind);
  put(HBF_TBL_PROBE(probe, HBF_PROBE_ELEMENTS), (uint32_t)setup->elements);
  put(HBF_TBL_PROBE(probe, HBF_PROBE_PITCH), (uint32_t)lround(setup->pitch_mm * UNITS_PER_MM));
  put(HBF_TBL_PROBE(probe, HBF_PROBE_RADIUS), (uint32_t)lround(setup->radius_mm * UNITS_PER_MM));

  for (element = 0; element < setup->elements; element++) {
    double along = ((double)element - 0.5 * (setup->elements - 1)) * setup->pitch_mm;
    double x = along;
    double z = 0.0;
    double normal_x = 0.0;
    double normal_z = 1.0;

    if (setup->kind == HBF_KIND_CONVEX && setup->radius_mm > 0.0) {
      double theta = along / setup->radius_mm;
      x = setup->radius_mm * sin(theta);
      z = setup->radius_mm * (cos(theta) - 1.0);
      normal_x = sin(theta);
      normal_z = cos(theta);
    }
    /* positions are sign-extended to the full word */
    put(HBF_TBL_ELEMENT(probe, element, HBF_ELEMENT_X), (uint32_t)hbf_sext(position(x), 24));
    put(HBF_TBL_ELEMENT(probe, element, HBF_ELEMENT_Z), (uint32_t)hbf_sext(position(z), 24));
    put(HBF_TBL_ELEMENT(probe, element, HBF_ELEMENT_NORMAL_X), unit_q15(normal_x));
    put(HBF_TBL_ELEMENT(probe, element, HBF_ELEMENT_NORMAL_Z), unit_q15(normal_z));
  }
}

/* The default table of the design sits beside the test inputs. The path
 * is taken from this file's own name, because the simulation runs in the
 * build folder. A missing file, or one whose value count differs from the
 * table, stops the run, so that no test runs on a stand-in or stale table. */
static void load_interp(long values[INTERP_VALUES])
{
  char path[1024];
  const char *suffix = "dv/tb/hbf_tb_sw.c";
  size_t length = strlen(__FILE__);
  size_t prefix;
  char line[128];
  FILE *file = NULL;
  long value;
  int count = 0;

  if (length >= strlen(suffix) && strcmp(__FILE__ + length - strlen(suffix), suffix) == 0) {
    prefix = length - strlen(suffix);
    if (prefix + 64 <= sizeof(path)) {
      memcpy(path, __FILE__, prefix);
      strcpy(path + prefix, "dv/tests/cases/interp_coefs.txt");
      file = fopen(path, "r");
    }
  }
  if (!file) {
    fprintf(stderr, "interpolator table dv/tests/cases/interp_coefs.txt not found from %s\n", __FILE__);
    exit(1);
  }
  while (fgets(line, sizeof(line), file)) {
    if (line[0] != '#' && sscanf(line, "%ld", &value) == 1) {
      if (count < (int)INTERP_VALUES) {
        values[count] = value;
      }
      count++;
    }
  }
  fclose(file);
  if (count != (int)INTERP_VALUES) {
    fprintf(stderr, "%s: %d values, the interpolator table has %u\n", path, count,
            (unsigned)INTERP_VALUES);
    exit(1);
  }
}

/* the file holds set 0 and then set 1, each row by row */
static void write_interp(void)
{
  unsigned set;
  unsigned word;
  long values[INTERP_VALUES];

  load_interp(values);
  for (set = 0; set < HBF_TBL_INTERP_SETS; set++) {
    for (word = 0; word < HBF_TBL_INTERP_SET_WORDS; word++) {
      put(HBF_TBL_INTERP(set, word / 8, word % 8),
          (uint32_t)values[HBF_TBL_INTERP_SET_WORDS * set + word] & 0xFFFFu);
    }
  }
}

/* Hann window centred on entry 128, where the aperture centre maps */
static void write_window(void)
{
  int i;

  for (i = 0; i < 256; i++) {
    double value = 0.5 + 0.5 * cos(PI * (i - 128) / 128.0);
    put(HBF_TBL_WINDOW(i), (uint32_t)lround(32768.0 * value));
  }
}

/* low-pass sets for the decimating filter, cutoffs of fs/4 to fs/32 */
static void write_iq(void)
{
  int set;
  int tap;

  for (set = 0; set < 4; set++) {
    double cutoff = 0.25 / (1 << set);
    double centre = 31.5;

    for (tap = 0; tap < 64; tap++) {
      double t = tap - centre;
      double sinc = 2.0 * cutoff * (t == 0.0 ? 1.0 : sin(2.0 * PI * cutoff * t) / (2.0 * PI * cutoff * t));
      double window = 0.54 - 0.46 * cos(2.0 * PI * tap / 63.0);
      put(HBF_TBL_IQ(set, tap), (uint32_t)lround(32768.0 * sinc * window) & 0xFFFFu);
    }
  }
}

void hbf_tb_sw_tables(int probe_count)
{
  int probe;
  int channel;

  write_interp();
  write_window();
  for (channel = 0; channel < 128; channel++) {
    put(HBF_TBL_OFFSET(channel), 0u);
  }
  for (probe = 0; probe < probe_count; probe++) {
    if (probes[probe].used) {
      write_probe(probe);
    }
  }
  write_iq();
}

/* frame buffers and descriptor ring */
void hbf_tb_sw_frames(unsigned long long fb_base, unsigned slot_stride, unsigned line_stride, int slots,
                      unsigned long long desc_base)
{
  put(HBF_FB_BASE_LO, (uint32_t)fb_base);
  put(HBF_FB_BASE_HI, (uint32_t)(fb_base >> 32) & HBF_ADDR_HI_MASK);
  put(HBF_FB_SLOT_STRIDE, slot_stride);
  put(HBF_FB_LINE_STRIDE, line_stride & HBF_FB_LINE_STRIDE_MASK);
  put(HBF_FB_SLOTS, (uint32_t)slots & HBF_FB_SLOTS_MASK);
  put(HBF_DESC_BASE_LO, (uint32_t)desc_base);
  put(HBF_DESC_BASE_HI, (uint32_t)(desc_base >> 32) & HBF_ADDR_HI_MASK);
}

/* sequence length, swap request and enable */
void hbf_tb_sw_swap(int sequence_length)
{
  put(HBF_SEQ_LEN, (uint32_t)sequence_length & HBF_SEQ_LEN_MASK);
  put(HBF_CTRL, HBF_CTRL_ENABLE | HBF_CTRL_SWAP);
}

static int gather_setting = HBF_TIMING_RESET >> HBF_TIMING_GATHER_SHIFT & (HBF_TIMING_GATHER_MASK >> HBF_TIMING_GATHER_SHIFT);

int hbf_tb_sw_gather(void)
{
  return gather_setting;
}

void hbf_tb_sw_timing(int gather_cycles, int loss_cycles)
{
  gather_setting = gather_cycles;
  put(HBF_TIMING, hbf_field((uint32_t)gather_cycles, HBF_TIMING_GATHER_SHIFT, HBF_TIMING_GATHER_MASK) |
                      hbf_field((uint32_t)loss_cycles, HBF_TIMING_LOSS_SHIFT, HBF_TIMING_LOSS_MASK));
}

/* a gather window of 8 cycles is the most a 40 MS/s sample period allows */
void hbf_tb_sw_start(int sequence_length, unsigned irq_mask)
{
  hbf_tb_sw_timing(8, 64);
  put(HBF_IRQ_MASK, irq_mask);
  put(HBF_DESC_READ_INDEX, 0u);
  hbf_tb_sw_swap(sequence_length);
}

/* register offsets that tests read by name */
unsigned hbf_tb_sw_addr(const char *name)
{
  static const struct {
    const char *name;
    uint32_t addr;
  } registers[] = {
      {"ID", HBF_ID},
      {"VERSION", HBF_VERSION},
      {"CONFIG", HBF_CONFIG},
      {"CTRL", HBF_CTRL},
      {"PATTERN", HBF_PATTERN},
      {"TIMING", HBF_TIMING},
      {"SEQ_LEN", HBF_SEQ_LEN},
      {"CTX_STATE", HBF_CTX_STATE},
      {"ENGINE_STATE", HBF_ENGINE_STATE},
      {"STATUS", HBF_STATUS},
      {"IRQ_MASK", HBF_IRQ_MASK},
      {"DESC_READ_INDEX", HBF_DESC_READ_INDEX},
      {"DESC_WRITE_INDEX", HBF_DESC_WRITE_INDEX},
      {"SEQ_STATUS", HBF_SEQ_STATUS},
      {"SWAP_STATUS", HBF_SWAP_STATUS},
      {"SWAP_TRIGGER", HBF_SWAP_TRIGGER},
      {"TRIGGER_COUNT", HBF_TRIGGER_COUNT},
      {"SKIP_COUNT", HBF_SKIP_COUNT},
      {"DROP_COUNT", HBF_DROP_COUNT},
      {"FRAME_COUNT", HBF_FRAME_COUNT},
      {"HOLD_DELAY", HBF_HOLD_DELAY},
      {"FIGURE_INDEX", HBF_FIGURE_INDEX},
      {"FIGURE_ENGINE", HBF_FIGURE_ENGINE},
      {"FIGURE_HEADROOM", HBF_FIGURE_HEADROOM},
      {"FIGURE_TERMS", HBF_FIGURE_TERMS},
      {"FIGURE_REACH", HBF_FIGURE_REACH},
  };
  size_t i;

  for (i = 0; i < sizeof(registers) / sizeof(registers[0]); i++) {
    if (strcmp(name, registers[i].name) == 0) {
      return registers[i].addr;
    }
  }
  return 0xFFFFu;
}

#ifdef __cplusplus
}
#endif
