#include <math.h>
#include <stdio.h>
#include <stdlib.h>
#include <string.h>

#include "hbf_model_core.h"

static int checks;
static int failures;

static void expect(int condition, const char *what, double got, double want)
{
  checks++;
  if (!condition) {
    failures++;
    if (failures <= 20)
      printf("FAIL %s: got %.6f want %.6f\n", what, got, want);
  }
}

static uint32_t random_state = 12345;

static uint32_t next_random(void)
{
  random_state ^= random_state << 13;
  random_state ^= random_state >> 17;
  random_state ^= random_state << 5;
  return random_state;
}

static void check_rounding(void)
{
  int64_t value;
  int shift;

  expect(hbf_round_half_even(24, 4) == 2, "half even 1.5", hbf_round_half_even(24, 4), 2);
  expect(hbf_round_half_even(40, 4) == 2, "half even 2.5", hbf_round_half_even(40, 4), 2);
  expect(hbf_round_half_even(-24, 4) == -2, "half even -1.5", hbf_round_half_even(-24, 4), -2);
  expect(hbf_round_half_up(-24, 4) == -1, "half up -1.5", hbf_round_half_up(-24, 4), -1);
  expect(hbf_saturate(1 << 20, 14) == 8191, "saturate high", hbf_saturate(1 << 20, 14), 8191);
  expect(hbf_saturate(-(1 << 20), 14) == -8192, "saturate low", hbf_saturate(-(1 << 20), 14), -8192);

  /* both roundings against floating point */
  for (value = -5000; value <= 5000; value++) {
    for (shift = 1; shift <= 6; shift++) {
      double exact = (double)value / (1 << shift);
      double even = nearbyint(exact);
      double up = floor(exact + 0.5);

      expect(hbf_round_half_even(value, shift) == (int64_t)even, "half even sweep",
             hbf_round_half_even(value, shift), even);
      expect(hbf_round_half_up(value, shift) == (int64_t)up, "half up sweep",
             hbf_round_half_up(value, shift), up);
    }
  }
}

static void check_isqrt(void)
{
  int i;

  for (i = 0; i < 100000; i++) {
    uint64_t value = ((uint64_t)next_random() << 16) ^ next_random();
    uint64_t wide = (((uint64_t)next_random() << 32) ^ next_random()) >> (next_random() % 40);
    uint64_t root = hbf_isqrt(value);

    expect(root * root <= value && (root + 1) * (root + 1) > value, "isqrt", (double)root, sqrt((double)value));
    expect(hbf_isqrt(wide) == hbf_isqrt_bitwise(wide), "isqrt wide", (double)hbf_isqrt(wide), (double)hbf_isqrt_bitwise(wide));
  }
}

static void check_cosine(void)
{
  int k;

  for (k = 0; k < 4096; k++) {
    long direct = lround(65536.0 * cos(2.0 * HBF_PI * k / 4096.0));

    expect(hbf_cosine(k) == direct, "cosine table", hbf_cosine(k), direct);
  }
}

/* decimating filter against a direct upfirdn of the mixed line */
static void check_iq(void)
{
  struct hbf_iq_setup setup;
  int32_t rf[600];
  int32_t mixed_i[600];
  int32_t mixed_q[600];
  int32_t i_out[600];
  int32_t q_out[600];
  int trial;

  for (trial = 0; trial < 40; trial++) {
    int length = 1 + next_random() % 600;
    int outputs;
    int n;
    int m;
    int t;

    setup.decim = next_random() % 17;
    setup.taps = 1 + next_random() % 70;
    setup.shift = next_random() % 20;
    setup.nco_step = next_random();
    for (t = 0; t < HBF_IQ_TAPS; t++)
      setup.coef[t] = (int16_t)(next_random() & 0xffff);
    for (n = 0; n < length; n++) {
      rf[n] = (int32_t)hbf_sign_extend(next_random(), 24);
      if (trial == 0)
        rf[n] = -(1 << 23);
    }

    outputs = hbf_iq_line(rf, length, &setup, i_out, q_out);
    for (n = 0; n < length; n++) {
      double phase = 2.0 * HBF_PI * (double)(((uint32_t)n * setup.nco_step) >> 20) / 4096.0;
      double i_exact = rf[n] * round(65536.0 * cos(phase)) / 4194304.0;
      double q_exact = rf[n] * round(65536.0 * -sin(phase)) / 4194304.0;

      mixed_i[n] = (int32_t)fmin(fmax(floor(i_exact + 0.5), -131072), 131071);
      mixed_q[n] = (int32_t)fmin(fmax(floor(q_exact + 0.5), -131072), 131071);
    }
    {
      int decimation = setup.decim ? setup.decim : 1;
      int taps = setup.taps > 64 ? 64 : setup.taps;

      expect(outputs == (length + decimation - 1) / decimation, "iq output count", outputs, 0);
      for (m = 0; m < outputs; m++) {
        double sum_i = 0.0;
        double sum_q = 0.0;
        double want_i;
        double want_q;

        for (t = 0; t < taps; t++) {
          if (m * decimation - t >= 0) {
            sum_i += (double)setup.coef[t] * mixed_i[m * decimation - t];
            sum_q += (double)setup.coef[t] * mixed_q[m * decimation - t];
          }
        }
        want_i = fmin(fmax(floor(sum_i / ldexp(1.0, setup.shift) + 0.5), -32768), 32767);
        want_q = fmin(fmax(floor(sum_q / ldexp(1.0, setup.shift) + 0.5), -32768), 32767);
        expect(i_out[m] == want_i, "iq filter i", i_out[m], want_i);
        expect(q_out[m] == want_q, "iq filter q", q_out[m], want_q);
      }
    }
  }
}

/* block setup through the register map */
static void write_register(unsigned addr, unsigned data)
{
  hbf_model_reg_write(addr, data);
}

static int position_code(double metres)
{
  return (int)lround(metres / 0.125e-6);
}

static void load_probe(int probe, int kind, int elements, double pitch, double radius)
{
  int e;

  write_register(HBF_TBL_PROBE(probe, HBF_PROBE_KIND), (unsigned)kind);
  write_register(HBF_TBL_PROBE(probe, HBF_PROBE_ELEMENTS), (unsigned)elements);
  write_register(HBF_TBL_PROBE(probe, HBF_PROBE_PITCH), (unsigned)position_code(pitch));
  write_register(HBF_TBL_PROBE(probe, HBF_PROBE_RADIUS), (unsigned)position_code(radius));
  for (e = 0; e < 128; e++) {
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
    write_register(HBF_TBL_ELEMENT(probe, e, HBF_ELEMENT_X), (unsigned)position_code(x));
    write_register(HBF_TBL_ELEMENT(probe, e, HBF_ELEMENT_Z), (unsigned)position_code(z));
    write_register(HBF_TBL_ELEMENT(probe, e, HBF_ELEMENT_NORMAL_X), (unsigned)lround(fmin(nx * 32768.0, 32767.0)) & 0xffffu);
    write_register(HBF_TBL_ELEMENT(probe, e, HBF_ELEMENT_NORMAL_Z), (unsigned)lround(fmin(nz * 32768.0, 32767.0)) & 0xffffu);
  }
}

static double sinc(double x)
{
  return fabs(x) < 1e-12 ? 1.0 : sin(HBF_PI * x) / (HBF_PI * x);
}

static int16_t interp_table[2][17][8];

/* windowed-sinc fractional delays, unit gain, Q1.14, with a narrower window
 * in set 1 so that the sets differ. the 17th row, the delay of one sample,
 * is an impulse in tap 4, which is also its reset value, so a setup that
 * writes 16 rows relies on the reset */
static void load_tables(int rows)
{
  int set;
  int phase;
  int tap;
  int i;

  for (set = 0; set < 2; set++) {
    for (phase = 0; phase < 17; phase++) {
      double taps[8];
      double sum = 0.0;

      for (tap = 0; tap < 8; tap++) {
        double x = tap - 3 - phase / 16.0;
        double window = 0.5 * (1.0 + cos(HBF_PI * x / (set ? 3.5 : 4.5)));

        taps[tap] = sinc(x) * window;
        sum += taps[tap];
      }
      for (tap = 0; tap < 8; tap++) {
        interp_table[set][phase][tap] = (int16_t)lround(16384.0 * taps[tap] / sum);
        if (phase < rows)
          write_register(HBF_TBL_INTERP(set, phase, tap), (unsigned)interp_table[set][phase][tap] & 0xffffu);
      }
    }
  }
  for (i = 0; i < 256; i++)
    write_register(HBF_TBL_WINDOW(i), (unsigned)lround(32768.0 * 0.5 * (1.0 + cos(HBF_PI * (i - 128) / 128.0))));
}

static void load_iq_set(int set, int taps, double cutoff)
{
  int tap;

  for (tap = 0; tap < 64; tap++) {
    double value = 0.0;

    if (tap < taps) {
      double x = tap - (taps - 1) / 2.0;

      value = 2.0 * cutoff * sinc(2.0 * cutoff * x) * (0.54 + 0.46 * cos(2.0 * HBF_PI * x / taps));
    }
    write_register(HBF_TBL_IQ(set, tap), (unsigned)lround(32767.0 * value) & 0xffffu);
  }
}

static hbf_event_t base_event(void)
{
  hbf_event_t event;

  memset(&event, 0, sizeof(event));
  event.lines = 8;
  event.samples = 2048;
  event.fs_khz = 40000;
  event.sound_mps = 1540;
  event.fnum = 48;
  event.decim = 1;
  event.iq_taps = 1;
  event.dir_cos = 16384;
  event.line_pos0 = 60 * 256;
  event.line_pos_step = 256;
  event.tx_mode = HBF_TX_FOCUSED;
  event.tx_origin_x = 0;
  event.tx_source_x = 0;
  event.tx_source_z = position_code(30e-3);
  event.rf_shift = 8;
  event.frame_first = 1;
  event.frame_last = 1;
  event.angles = 1;
  return event;
}

static void write_event(int entry, const hbf_event_t *event)
{
  uint32_t words[HBF_EVT_WORDS];
  int word;

  hbf_event_pack(event, words);
  for (word = 0; word < (int)HBF_EVT_WORDS; word++)
    write_register(HBF_EVT_WORD(entry, word), words[word]);
}

/* The reach of every event run since the last initialisation against the
 * end of its furthest window, so the check has to run before the model
 * forgets the triggers. */
static struct {
  int events;
  int64_t least;
  int64_t most;
  int64_t spacing_least;
} reach_tally = {0, INT64_MAX, INT64_MIN, INT64_MAX};

static void check_reach_history(void)
{
  int i;

  for (i = 0; i < HBF_TRIGGER_HISTORY; i++) {
    struct hbf_trigger *trigger = &hbf.history[i];
    int64_t rows;
    int64_t margin;
    char label[200];

    if (trigger->number < 0 || !trigger->started || !trigger->has_event)
      continue;
    rows = hbf_event_rows(trigger);
    margin = trigger->figures.reach - rows;
    snprintf(label, sizeof(label),
             "reach of trigger %d: probe %u mode %u, %u lines, %u samples, %u kHz, delay offset %d, Z %lld, rows %lld",
             trigger->number, trigger->event.probe, trigger->event.tx_mode, trigger->event.lines,
             trigger->event.samples, trigger->event.fs_khz, (int)trigger->event.delay_offset,
             (long long)trigger->figures.reach, (long long)rows);
    expect(margin >= 0, label, (double)trigger->figures.reach, (double)rows);
    expect(trigger->figures.reach <= trigger->figures.spacing_periods + 4, label, (double)trigger->figures.reach,
           (double)(trigger->figures.spacing_periods + 4));
    if (margin < reach_tally.least)
      reach_tally.least = margin;
    if (margin > reach_tally.most)
      reach_tally.most = margin;
    if (trigger->figures.spacing_periods + 4 - trigger->figures.reach < reach_tally.spacing_least)
      reach_tally.spacing_least = trigger->figures.spacing_periods + 4 - trigger->figures.reach;
    reach_tally.events++;
  }
}

static void model_init(int groups, int engines, int bank_words)
{
  check_reach_history();
  hbf_model_init(groups, engines, bank_words);
}

static void reach_report(void)
{
  check_reach_history();
  expect(reach_tally.events > 0, "reach: no event compared", 0, 1);
  if (reach_tally.events > 0)
    printf("reach: %d events, Z above the furthest window end by %lld to %lld rows, at least %lld rows below F + 4\n",
           reach_tally.events, (long long)reach_tally.least, (long long)reach_tally.most,
           (long long)reach_tally.spacing_least);
}

static void setup_block(int slots)
{
  model_init(8, 8, 256);
  load_tables(17);
  load_probe(0, HBF_KIND_LINEAR, 128, 300e-6, 0.0);
  load_probe(1, HBF_KIND_CONVEX, 128, 400e-6, 50e-3);
  load_probe(2, HBF_KIND_PHASED, 64, 200e-6, 0.0);
  load_iq_set(0, 32, 0.1);
  write_register(HBF_FB_BASE_LO, 0x10000000u);
  write_register(HBF_FB_SLOT_STRIDE, 0x00400000u);
  write_register(HBF_FB_LINE_STRIDE, 0x00010000u);
  write_register(HBF_FB_SLOTS, (unsigned)slots);
  write_register(HBF_DESC_BASE_LO, 0x20000000u);
}

static int run_sequence(const hbf_event_t *events, int count)
{
  unsigned index;
  unsigned reason;
  int entry;

  for (entry = 0; entry < count; entry++)
    write_event(entry, &events[entry]);
  write_register(HBF_SEQ_LEN, (unsigned)count);
  write_register(HBF_CTRL, HBF_CTRL_ENABLE | HBF_CTRL_SWAP);
  return hbf_model_swap_result(&index, &reason);
}

/* event table fields through the software header and back */
static void check_event_fields(void)
{
  int trial;

  for (trial = 0; trial < 2000; trial++) {
    hbf_event_t event;
    hbf_event_t decoded;
    uint32_t words[HBF_EVT_WORDS];

    event.probe = next_random() % 4;
    event.tx_mode = next_random() % 4;
    event.lines = next_random() % 64;
    event.samples = next_random() % 32768;
    event.fs_khz = next_random() % 65536;
    event.sound_mps = next_random() % 4096;
    event.line_pos0 = (int32_t)hbf_sign_extend(next_random(), 16);
    event.line_pos_step = (int32_t)hbf_sign_extend(next_random(), 16);
    event.steer0 = (int32_t)hbf_sign_extend(next_random(), 16);
    event.steer_step = (int32_t)hbf_sign_extend(next_random(), 16);
    event.tx_origin_x = (int32_t)hbf_sign_extend(next_random(), 24);
    event.tx_source_x = (int32_t)hbf_sign_extend(next_random(), 24);
    event.tx_source_z = (int32_t)hbf_sign_extend(next_random(), 24);
    event.tx_angle = (int32_t)hbf_sign_extend(next_random(), 16);
    event.delay_offset = (int32_t)hbf_sign_extend(next_random(), 16);
    event.fnum = next_random() % 256;
    event.dir_cos = next_random() % 65536;
    event.out_iq = next_random() % 2;
    event.rf_shift = next_random() % 32;
    event.decim = next_random() % 32;
    event.iq_taps = next_random() % 128;
    event.iq_set = next_random() % 4;
    event.interp_set = next_random() % 2;
    event.nco_step = next_random();
    event.iq_shift = next_random() % 32;
    event.angle = next_random() % 32;
    event.angles = next_random() % 64;
    event.line_base = next_random() % 1024;
    event.frame_first = next_random() % 2;
    event.frame_last = next_random() % 2;
    event.loss_cycles = next_random() % 256;
    hbf_event_pack(&event, words);
    hbf_event_decode(words, &decoded);
    expect(memcmp(&event, &decoded, sizeof(event)) == 0, "event table fields", trial, 0);
  }
}

/* cordic constants and accuracy */
static void check_cordic(void)
{
  int i;

  for (i = 0; i < 28; i++) {
    double want = round(ldexp(atan(ldexp(1.0, -i)), 29));

    expect(hbf_cordic_angle(i) == (int64_t)want, "cordic constant", (double)hbf_cordic_angle(i), want);
  }
  for (i = -3000; i <= 3000; i++) {
    double angle = i * 1.5e-3;
    int64_t sine;
    int64_t cosine;
    int64_t vector;

    hbf_rotate((int64_t)llround(ldexp(angle, 29)), &sine, &cosine);
    expect(fabs(ldexp((double)sine, -24) - sin(angle)) < ldexp(1.0, -22), "cordic sine", ldexp((double)sine, -24), sin(angle));
    expect(fabs(ldexp((double)cosine, -24) - cos(angle)) < ldexp(1.0, -22), "cordic cosine", ldexp((double)cosine, -24), cos(angle));
    if (fabs(angle) < 1.5) {
      vector = hbf_vector((int64_t)llround(cos(angle) * ldexp(1.0, 40)), (int64_t)llround(sin(angle) * ldexp(1.0, 40)));
      expect(fabs(ldexp((double)vector, -29) - angle) < ldexp(1.0, -24), "cordic vector", ldexp((double)vector, -29), angle);
    }
  }
}

/* register map */
static void check_registers(void)
{
  unsigned data;
  unsigned mask;

  setup_block(4);
  hbf_model_reg_read(HBF_ID, &data, &mask);
  expect(data == HBF_ID_VALUE && mask == 0xffffffffu, "id", data, HBF_ID_VALUE);
  hbf_model_reg_read(HBF_CONFIG, &data, &mask);
  expect(data == 0x04040808u, "config", data, 0x04040808u);
  hbf_model_reg_read(HBF_TIMING, &data, &mask);
  expect(data == 0x3010u, "timing reset", data, 0x3010u);
  expect(hbf_model_reg_okay(0x000c, 0) == 0 && hbf_model_reg_okay(0x0fff, 1) == 0, "unmapped", 0, 0);
  expect(hbf_model_reg_okay(HBF_TBL_OFFSET(127), 1) == 1 && hbf_model_reg_okay(HBF_TBL_OFFSET(128), 1) == 0, "offset table size", 0, 0);
  expect(hbf_model_reg_okay(HBF_TBL_ELEMENT(3, 127, 3), 1) == 1 && hbf_model_reg_okay(0x8000 + 4096, 0) == 0, "table ends", 0, 0);
  hbf_model_reg_read(HBF_TBL_WINDOW(5), &data, &mask);
  expect(data == 0 && mask == 0xffffffffu, "tables read as zero", data, 0);
  write_register(HBF_EVT_WORD(7, 15), 0xdeadbeefu);
  hbf_model_reg_read(HBF_EVT_WORD(7, 15), &data, &mask);
  expect(data == 0xdeadbeefu, "event word read back", data, 0xdeadbeefu);
  write_register(HBF_FB_LINE_STRIDE, 0xffffffffu);
  hbf_model_reg_read(HBF_FB_LINE_STRIDE, &data, &mask);
  expect(data == 0x00ffffffu, "line stride width", data, 0x00ffffffu);
  write_register(HBF_CTRL, HBF_CTRL_ENABLE | HBF_CTRL_SWAP);
  hbf_model_reg_read(HBF_CTRL, &data, &mask);
  expect(data == HBF_CTRL_ENABLE, "swap bit reads zero", data, 1);
  hbf_model_reg_read(HBF_STATUS, &data, &mask);
  expect((data & HBF_ST_SWAP_REFUSED) != 0, "refusal in status", data, HBF_ST_SWAP_REFUSED);
  write_register(HBF_IRQ_MASK, HBF_ST_SWAP_REFUSED);
  expect(hbf_model_irq() == 1, "irq raised", hbf_model_irq(), 1);
  write_register(HBF_STATUS, HBF_ST_SWAP_REFUSED);
  hbf_model_reg_read(HBF_STATUS, &data, &mask);
  expect((data & HBF_ST_SWAP_REFUSED) == 0 && hbf_model_irq() == 0, "status cleared", data, 0);
}

/* configuration checker */
static void check_swap(void)
{
  hbf_event_t events[3];
  unsigned index;
  unsigned reason;
  int result;

  setup_block(4);
  write_register(HBF_SEQ_LEN, 0);
  write_register(HBF_CTRL, HBF_CTRL_SWAP);
  result = hbf_model_swap_result(&index, &reason);
  expect(result == 0 && reason == HBF_REASON_SEQ_LEN && index == 0, "swap refused for length", reason, HBF_REASON_SEQ_LEN);

  events[0] = base_event();
  events[1] = base_event();
  events[2] = base_event();
  events[1].fnum = 8;
  events[2].lines = 20;
  events[2].fs_khz = 40000;
  result = run_sequence(events, 3);
  expect(result == 0 && index == 0, "swap refused", result, 0);
  hbf_model_swap_result(&index, &reason);
  expect(index == 1 && reason == HBF_REASON_FNUM, "refusal index and reason", index * 16 + reason, 16 + HBF_REASON_FNUM);

  events[1].fnum = 32;
  result = run_sequence(events, 3);
  hbf_model_swap_result(&index, &reason);
  expect(result == 0 && index == 2 && reason == HBF_REASON_RATE, "rate refusal", index * 16 + reason, 32 + HBF_REASON_RATE);

  events[2].fs_khz = 20000;
  events[2].lines = 16;
  result = run_sequence(events, 3);
  expect(result == 1, "swap accepted", result, 1);
  expect(hbf_model_event_index(0) == 0 && hbf_model_event_index(1) == 1 && hbf_model_event_index(3) == 0,
         "sequence order", hbf_model_event_index(3), 0);
  expect(hbf_model_swap_trigger() == 0, "first trigger of the table", hbf_model_swap_trigger(), 0);
}

struct sweep_case {
  const char *name;
  int probe;
  int tx_mode;
  int lines;
  int line_pos0;
  int line_pos_step;
  int steer0;
  int steer_step;
  int fs_khz;
};

/* states walked by the hardware's residual search that differ from the
 * closed form of the page, for every channel_step-th channel and the
 * virtual source of one line */
static int walk_mismatches(int trigger, int line, int channel_step, int depth_count)
{
  const struct hbf_fixed_event *fixed = &hbf_trigger_find(trigger)->fixed;
  const struct hbf_fixed_line *setup = &fixed->line[line];
  int mismatch = 0;
  int channel;
  int depth;

  for (channel = 0; channel < 128 + channel_step; channel += channel_step) {
    int source = channel >= 128;
    int64_t x = source ? fixed->sx : fixed->ex[channel];
    int64_t z = source ? fixed->sz : fixed->ez[channel];
    int64_t nx = source ? 0 : fixed->nx[channel];
    int64_t nz = source ? 0 : fixed->nz[channel];
    struct hbf_track walk;
    struct hbf_track direct;

    for (depth = 0; depth < depth_count; depth++) {
      if (depth % 256 == 0)
        hbf_seed(setup, depth, x, z, nx, nz, &walk);
      else
        hbf_advance(setup, &walk);
      hbf_track_at(setup, depth, x, z, nx, nz, &direct);
      if (walk.squared != direct.squared || walk.distance != direct.distance || walk.residual != direct.residual ||
          walk.projection != direct.projection)
        mismatch++;
    }
  }
  return mismatch;
}

/* applied delays against the double-precision round trip */
static void check_delay_sweep(void)
{
  static const struct sweep_case cases[] = {
      {"linear focused", 0, HBF_TX_FOCUSED, 4, 10 * 256, 30 * 256, 0, 0, 40000},
      {"linear steered plane", 0, HBF_TX_PLANE, 4, 20 * 256, 25 * 256, -4000, 2600, 40000},
      {"linear diverging", 0, HBF_TX_DIVERGING, 4, 5 * 256 + 77, 37 * 256, 1500, -900, 20000},
      {"convex focused", 1, HBF_TX_FOCUSED, 4, 40 * 256, 12 * 256, -2000, 1300, 32000},
      {"convex diverging", 1, HBF_TX_DIVERGING, 4, 64 * 256, 20 * 256, 0, 0, 10000},
      {"phased plane", 2, HBF_TX_PLANE, 4, 31 * 256 + 128, 0, -6000, 4000, 40000},
      {"phased focused", 2, HBF_TX_FOCUSED, 4, 31 * 256 + 128, 0, -6000, 4000, 25000},
  };
  static const char *const mode_names[3] = {"focused", "plane", "diverging"};
  double mode_bias[3] = {0.0, 0.0, 0.0};
  long mode_count[3] = {0, 0, 0};
  unsigned c;
  int mode;

  for (c = 0; c < sizeof(cases) / sizeof(cases[0]); c++) {
    hbf_event_t event = base_event();
    double worst = 0.0;
    double bias = 0.0;
    long count = 0;
    int trigger;
    int line;
    int depth;
    int channel;

    setup_block(4);
    event.probe = (uint32_t)cases[c].probe;
    event.tx_mode = (uint32_t)cases[c].tx_mode;
    event.lines = (uint32_t)cases[c].lines;
    event.line_pos0 = cases[c].line_pos0;
    event.line_pos_step = cases[c].line_pos_step;
    event.steer0 = cases[c].steer0;
    event.steer_step = cases[c].steer_step;
    event.fs_khz = (uint32_t)cases[c].fs_khz;
    event.samples = 16384;
    event.fnum = 16;
    event.dir_cos = 0;
    event.tx_angle = -3000;
    event.tx_source_x = position_code(-5e-3);
    event.tx_source_z = position_code(cases[c].tx_mode == HBF_TX_DIVERGING ? -20e-3 : 40e-3);
    event.delay_offset = -37;
    expect(run_sequence(&event, 1) == 1, "sweep event accepted", c, 0);
    trigger = 0;
    hbf_model_trigger_start(trigger);

    worst = hbf_model_delay_error_max(trigger);
    expect(worst >= 0.0 && worst <= 1.0, cases[c].name, worst, 1.0);

    /* tracker walk by the residual search against the closed form */
    expect(walk_mismatches(trigger, cases[c].lines - 1, 21, 16384) == 0, "tracker walk against closed form", 0, 0);

    /* sampled delays and the mean error */
    for (line = 0; line < cases[c].lines; line++) {
      for (depth = 0; depth < 16384; depth += 97) {
        for (channel = 0; channel < 128; channel += 5) {
          double fixed = hbf_model_delay_fixed(trigger, line, channel, depth) / 8.0;
          double exact = 16.0 * hbf_model_delay_exact(trigger, line, channel, depth);

          if (!hbf_model_weight(trigger, line, channel, depth))
            continue;
          bias += fixed - exact;
          count++;
          expect(fabs(fixed - exact) <= 1.0, "sampled delay error", fixed - exact, 0.0);
        }
      }
    }
    printf("delay sweep %-22s worst %.3f/16 sample, mean %+.4f/16 over %ld samples\n", cases[c].name, worst,
           count ? bias / count : 0.0, count);
    expect(count > 0, "sweep has weighted lanes", count, 1);
    mode_bias[cases[c].tx_mode] += bias;
    mode_count[cases[c].tx_mode] += count;
  }

  /* mean error per transmit mode */
  for (mode = 0; mode < 3; mode++) {
    double mean = mode_count[mode] ? mode_bias[mode] / mode_count[mode] : 0.0;

    printf("delay sweep mean error %-9s %+.4f/16 sample over %ld samples\n", mode_names[mode], mean, mode_count[mode]);
    expect(mode_count[mode] > 0, "sweep covers the transmit mode", mode_count[mode], 1);

    /* the base fraction biases point-source modes by up to 1/64 u, and a
     * line near the virtual source by up to 1/64 u more */
    expect(fabs(mean) <= 2.0 / 64.0, "mean delay error of the transmit mode", mean, 0.0);
  }
}

/* an image point on an element: zero distance, a one-element aperture */
static void check_point_on_element(void)
{
  hbf_event_t event = base_event();
  int channel;

  setup_block(4);
  event.lines = 1;
  event.line_pos0 = 37 * 256;
  event.line_pos_step = 0;
  event.dir_cos = 32000;
  event.tx_mode = HBF_TX_PLANE;
  event.tx_origin_x = position_code((37 - 63.5) * 300e-6);
  expect(run_sequence(&event, 1) == 1, "element event accepted", 0, 1);
  hbf_model_trigger_start(0);
  for (channel = 0; channel < 128; channel++) {
    int weight = hbf_model_weight(0, 0, channel, 0);

    expect(weight == (channel == 37 ? 32768 : 0), "one-element aperture", weight, channel == 37 ? 32768 : 0);
  }
  expect(hbf_model_delay_fixed(0, 0, 37, 0) == 8 * event.delay_offset, "zero distance delay", hbf_model_delay_fixed(0, 0, 37, 0),
         8 * event.delay_offset);
  expect(fabs(hbf_model_delay_exact(0, 0, 37, 0)) < 1e-9, "zero exact delay", hbf_model_delay_exact(0, 0, 37, 0), 0.0);
  expect(walk_mismatches(0, 0, 1, 2048) == 0, "tracker walk from zero distance", 0, 0);
}

/* largest applied delay at depth 0 over a range of channels, in samples */
static int largest_start(int trigger, int line, int first, int last)
{
  int largest = INT32_MIN;
  int channel;

  for (channel = first; channel <= last; channel++)
    if (hbf_model_delay_fixed(trigger, line, channel, 0) > largest)
      largest = hbf_model_delay_fixed(trigger, line, channel, 0);
  return largest >> 7;
}

/* the first bound takes the elements within 1.5 of the aperture centre,
 * clamped to the array, so a line off the array counts its two end elements */
static void check_first_bound_outside(void)
{
  hbf_event_t event = base_event();
  int bound;
  int inside;
  int centre;

  setup_block(4);
  event.lines = 2;
  event.line_pos0 = -20 * 256;
  event.line_pos_step = 80 * 256;
  event.tx_mode = HBF_TX_PLANE;
  event.tx_angle = 0;
  event.tx_origin_x = 0;
  event.delay_offset = 37;
  expect(run_sequence(&event, 1) == 1, "outside event accepted", 0, 1);
  hbf_model_trigger_start(0);

  bound = hbf_model_line_setup(0, 0, HBF_SETUP_FIRST_BOUND);
  expect(bound == largest_start(0, 0, 0, 1) + 5, "first bound of a line off the array", bound, largest_start(0, 0, 0, 1) + 5);

  /* a line inside the array counts its farthest aperture element */
  inside = hbf_model_line_setup(0, 1, HBF_SETUP_FIRST_BOUND);
  expect(inside > 7 && inside == largest_start(0, 1, 59, 61) + 5, "first bound inside the array", inside,
         largest_start(0, 1, 59, 61) + 5);

  /* reduced size, convex probe, diverging wave, one line whose centre lies
   * more than four elements before element 0 */
  model_init(2, 2, 64);
  load_tables(17);
  load_probe(1, HBF_KIND_CONVEX, 128, 400e-6, 50e-3);
  event = base_event();
  event.probe = 1;
  event.lines = 1;
  event.samples = 512;
  event.line_pos0 = -1066;
  event.line_pos_step = 0;
  event.tx_mode = HBF_TX_DIVERGING;
  event.tx_source_z = position_code(-5e-3);
  expect(run_sequence(&event, 1) == 1, "convex event off the array accepted", 0, 1);
  hbf_model_trigger_start(0);
  centre = hbf_model_line_setup(0, 0, HBF_SETUP_AP_CENTER0);
  expect(centre < -4 * 65536, "aperture centre before element 0", centre, -4 * 65536);
  bound = hbf_model_line_setup(0, 0, HBF_SETUP_FIRST_BOUND);
  expect(bound == largest_start(0, 0, 0, 1) + 5, "first bound of a convex line off the array", bound,
         largest_start(0, 0, 0, 1) + 5);
}

static const uint64_t fb_base = 0x10000000u;
static const uint64_t slot_stride = 0x00400000u;
static const uint64_t line_stride = 0x00010000u;
static const uint64_t desc_base = 0x20000000u;

static uint32_t memory_word(uint64_t addr)
{
  return hbf_model_mem_read(addr);
}

/* one output sample recomputed from the model's delays, weights and ADC
 * data. previous_rows -1 means the trigger is the first after a reset */
static int direct_rf(int trigger, int line, int depth, int shift, int previous_rows, int set)
{
  double accumulator = 0.0;
  int channel;

  for (channel = 0; channel < 128; channel++) {
    int weight = hbf_model_weight(trigger, line, channel, depth);
    int delay = hbf_model_delay_fixed(trigger, line, channel, depth);
    int index = delay >> 7;
    int phase = (delay >> 3) & 15;
    int subphase = delay & 7;
    double sum = 0.0;
    double value;
    int tap;

    if (!weight)
      continue;
    for (tap = 0; tap < 8; tap++) {
      int row = index - 3 + tap;
      int sample;

      if (row >= 0)
        sample = hbf_model_adc(trigger, channel, row);
      else if (previous_rows < 0)
        sample = 0;
      else
        sample = hbf_model_adc(trigger - 1, channel, row + previous_rows);
      sum += (interp_table[set][phase][tap] * (8.0 - subphase) + interp_table[set][phase + 1][tap] * (double)subphase) * sample;
    }
    value = floor((sum + 32768.0) / 65536.0);
    value = fmin(fmax(value, -32768.0), 32767.0);
    accumulator += value * weight;
  }
  return (int)fmin(fmax(floor((accumulator + ldexp(1.0, shift - 1)) / ldexp(1.0, shift)), -8388608.0), 8388607.0);
}

static void check_output(void)
{
  hbf_event_t event = base_event();
  int rows;
  int line;
  int depth;
  int mismatches = 0;
  int compared = 0;

  setup_block(4);
  event.rf_shift = 10;
  expect(run_sequence(&event, 1) == 1, "output event accepted", 0, 1);
  hbf_model_scene_level(2000, 0);
  hbf_model_scene_pulse(0, 60);
  hbf_model_scene(HBF_SCENE_POINTS, 7);
  hbf_model_trigger_start(0);
  rows = hbf_model_event_rows(0);
  expect(rows > 2048 && rows < 4000, "event rows", rows, 3000);

  /* first event after reset, rows before its base read as zero */
  hbf_model_trigger(0, rows + 50, 0, 0);
  {
    int straddling = 0;
    int before = 0;

    for (line = 0; line < 8; line++) {
      int channel;

      expect(hbf_model_line_flags(0, line) == 0, "first event not flagged", hbf_model_line_flags(0, line), 0);
      expect(hbf_model_line_length(0, line) == 2048, "first event line length", hbf_model_line_length(0, line), 2048);
      for (depth = 0; depth < 2048; depth++) {
        for (channel = 0; channel < 128; channel++) {
          int start = (hbf_model_delay_fixed(0, line, channel, depth) >> 7) - 3;

          if (!hbf_model_weight(0, line, channel, depth) || start >= 0)
            continue;
          if (start + 7 >= 0)
            straddling++;
          else
            before++;
        }
      }
      for (depth = 0; depth < 2048; depth += 7) {
        int i_value;
        int q_value;
        int want = direct_rf(0, line, depth, 10, -1, 0);

        hbf_model_line_sample(0, line, depth, &i_value, &q_value);
        expect(i_value == want, "first event sample against direct sum", i_value, want);
      }
    }
    printf("first event: %d windows before the base, %d across it\n", before, straddling);
    expect(straddling > 0, "windows across the first base", straddling, 1);
  }
  hbf_model_expect_clear();
  hbf_model_trigger_start(1);
  hbf_model_trigger(1, rows + 50, 0, 0);

  /* rendered ADC samples against the exact echo */
  {
    struct hbf_trigger *record = hbf_trigger_find(1);
    int sample_before;
    int channel;
    int row;

    for (channel = 0; channel < 128; channel += 9) {
      for (row = 0; row < rows; row += 3) {
        double exact = hbf_echo_exact(&record->echo, channel, row);
        int sample = hbf_model_adc(1, channel, row);

        expect(fabs(sample - exact) <= 0.5 + 1e-6, "rendered echo", sample, exact);
      }
    }

    /* a later scene leaves the samples of a started trigger alone */
    sample_before = hbf_model_adc(1, 40, 900);
    hbf_model_scene(HBF_SCENE_SPECKLE, 99);
    expect(hbf_model_adc(1, 40, 900) == sample_before, "scene fixed at the trigger", hbf_model_adc(1, 40, 900), sample_before);
  }

  /* line setup: the first bound covers every weighted window at depth 0 */
  for (line = 0; line < 8; line++) {
    int largest = 0;
    int channel;

    for (channel = 0; channel < 128; channel++)
      if (hbf_model_weight(1, line, channel, 0) && (hbf_model_delay_fixed(1, line, channel, 0) >> 7) + 5 > largest)
        largest = (hbf_model_delay_fixed(1, line, channel, 0) >> 7) + 5;
    expect(hbf_model_line_setup(1, line, HBF_SETUP_FIRST_BOUND) >= largest, "first bound", hbf_model_line_setup(1, line, HBF_SETUP_FIRST_BOUND), largest);
    expect(hbf_model_line_setup(1, line, HBF_SETUP_ENTRY_STEP) == 9, "entry step", hbf_model_line_setup(1, line, HBF_SETUP_ENTRY_STEP), 9);
    expect(hbf_model_line_setup(1, line, HBF_SETUP_AP_CENTER0) == (60 + line) * 65536, "aperture centre", hbf_model_line_setup(1, line, HBF_SETUP_AP_CENTER0),
           (60 + line) * 65536);

    /* the focal jump bounds the step of every window at the crossing */
    {
      int focal = hbf_model_line_setup(1, line, HBF_SETUP_FOCAL_SAMPLE);
      int jump = hbf_model_line_setup(1, line, HBF_SETUP_FOCAL_JUMP);

      expect(focal > 0 && focal < 2048 && jump > 0, "focal crossing inside the line", focal, 1000);
      for (channel = 0; channel < 128; channel++) {
        int step = (hbf_model_delay_fixed(1, line, channel, focal) >> 7) - (hbf_model_delay_fixed(1, line, channel, focal - 1) >> 7);

        expect(step <= jump + 2, "step at the focal crossing", step, jump + 2);
      }
    }
  }

  /* samples against the direct sum */
  for (line = 0; line < 8; line++) {
    uint64_t header = fb_base + slot_stride + line * line_stride;

    expect(hbf_model_line_length(1, line) == 2048, "line length", hbf_model_line_length(1, line), 2048);
    expect(hbf_model_line_flags(1, line) == 0, "line flags", hbf_model_line_flags(1, line), 0);
    for (depth = 0; depth < 2048; depth += 13) {
      int i_value;
      int q_value;
      int want = direct_rf(1, line, depth, 10, rows + 50, 0);
      uint64_t addr = fb_base + slot_stride + line * line_stride + 64 * (uint64_t)(depth / 16 + 1) + 4 * (uint64_t)(depth % 16);

      hbf_model_line_sample(1, line, depth, &i_value, &q_value);
      compared++;
      if (i_value != want)
        mismatches++;
      expect(i_value == want, "rf sample against direct sum", i_value, want);
      expect(memory_word(addr) == ((uint32_t)i_value), "rf word in memory", memory_word(addr), i_value);
    }
    expect(memory_word(header) == ((uint32_t)line | 1u << 16), "header line and frame", memory_word(header), line | 1 << 16);
    expect(memory_word(header + 4) == (2048u | 1u << 24), "header samples", memory_word(header + 4), 2048);
    expect(memory_word(header + 8) == 1u, "header angle mask", memory_word(header + 8), 1);
    expect(memory_word(header + 12) == 0, "header flags", memory_word(header + 12), 0);
    expect(memory_word(header + 16) == 1u, "header trigger", memory_word(header + 16), 1);
  }
  printf("output: %d samples compared with the direct sum, %d mismatches\n", compared, mismatches);

  /* descriptor */
  expect(memory_word(desc_base + 64) == 1, "descriptor frame", memory_word(desc_base + 64), 1);
  expect(memory_word(desc_base + 68) == (1u | 1u << 8 | 8u << 16), "descriptor slot, events, span", memory_word(desc_base + 68), 1 | 1 << 8 | 8 << 16);
  expect(memory_word(desc_base + 72) == 0, "descriptor flags", memory_word(desc_base + 72), 0);
  expect(memory_word(desc_base + 80) == 1u && memory_word(desc_base + 84) == 1u, "descriptor triggers", memory_word(desc_base + 80), 1);
  expect(hbf_model_descriptors_written() == 2, "descriptors written", hbf_model_descriptors_written(), 2);
  expect(hbf_model_expect_count() == 8 * (1 + 128) * 16 + 16, "expected words", hbf_model_expect_count(), 8 * 129 * 16 + 16);

  /* a gap reported as -1 leaves the rows before the next base unknown */
  {
    int unknown = 0;
    int i;

    hbf_model_trigger_start(2);
    hbf_model_trigger(2, -1, 0, 0);
    hbf_model_expect_clear();
    write_register(HBF_DESC_READ_INDEX, 3);
    hbf_model_trigger_start(3);
    hbf_model_trigger(3, rows + 50, 0, 0);
    for (i = 0; i < hbf_model_expect_count(); i++) {
      unsigned long long addr;
      unsigned data;
      unsigned mask;

      hbf_model_expect_get(i, &addr, &data, &mask);
      if (mask == 0)
        unknown++;
    }
    expect(unknown > 0 && unknown < 200, "words after an unknown gap", unknown, 1);
    for (line = 0; line < 8; line++)
      expect(hbf_model_line_flags(3, line) == 0, "no overrun after an unknown gap", hbf_model_line_flags(3, line), 0);
  }
}

/* a data end inside the event ends lines where a weighted window reaches it */
static void check_data_end(void)
{
  hbf_event_t event = base_event();
  int line;

  setup_block(4);
  expect(run_sequence(&event, 1) == 1, "data end event accepted", 0, 1);
  hbf_model_scene_level(1000, 2);
  hbf_model_scene(HBF_SCENE_SPECKLE, 3);
  hbf_model_trigger_start(0);
  hbf_model_trigger(0, 4000, 0, 0);
  hbf_model_trigger_start(1);
  hbf_model_trigger(1, 1500, 0, 0);
  for (line = 0; line < 8; line++) {
    int want = 2048;
    int depth;
    int channel;
    uint64_t header = fb_base + slot_stride + line * line_stride;

    for (depth = 0; depth < 2048 && want == 2048; depth++)
      for (channel = 0; channel < 128; channel++)
        if (hbf_model_weight(1, line, channel, depth) && (hbf_model_delay_fixed(1, line, channel, depth) >> 7) + 4 >= 1500)
          want = depth;
    expect(hbf_model_line_length(1, line) == want, "length at the data end", hbf_model_line_length(1, line), want);
    expect(hbf_model_line_flags(1, line) == (HBF_FLAG_ENDED_EARLY | HBF_FLAG_INVALID), "data end flags", hbf_model_line_flags(1, line), 3);
    expect((memory_word(header + 4) & 0x7fffu) == (uint32_t)want, "header real length", memory_word(header + 4) & 0x7fff, want);
    expect(memory_word(header + 12) == 3u, "header flags", memory_word(header + 12), 3);
    expect(memory_word(header + 64 * (uint64_t)((want + 15) / 16) + 60) == 0 || want % 16 == 0, "partial block padded", 0, 0);
  }
  expect(memory_word(desc_base + 72) == 4u && memory_word(desc_base + 76) == 8u, "descriptor invalid lines",
         memory_word(desc_base + 76), 8);
}

/* two angles merged by saturating adds, header merged */
static void check_compounding(void)
{
  hbf_event_t events[2];
  int line;
  int depth;
  int saturated = 0;

  setup_block(4);
  events[0] = base_event();
  events[0].samples = 512;
  events[0].rf_shift = 2;
  events[0].frame_last = 0;
  events[0].angles = 2;
  events[1] = events[0];
  events[1].frame_first = 0;
  events[1].frame_last = 1;
  events[1].angle = 1;
  events[1].steer0 = 600;
  events[1].samples = 400;
  expect(run_sequence(events, 2) == 1, "compound events accepted", 0, 1);
  hbf_model_scene_level(6000, 0);
  hbf_model_scene(HBF_SCENE_POINTS, 9);
  hbf_model_trigger_start(0);
  hbf_model_trigger_start(1);
  hbf_model_trigger(0, 2000, 0, 0);
  hbf_model_trigger(1, 2000, 0, 0);

  for (line = 0; line < 8; line++) {
    uint64_t header = fb_base + line * line_stride;

    for (depth = 0; depth < 512; depth++) {
      int first;
      int second = 0;
      int unused;
      int64_t sum;
      uint64_t addr = header + 64 * (uint64_t)(depth / 16 + 1) + 4 * (uint64_t)(depth % 16);

      hbf_model_line_sample(0, line, depth, &first, &unused);
      if (depth < hbf_model_line_length(1, line))
        hbf_model_line_sample(1, line, depth, &second, &unused);
      sum = (int64_t)first + second;
      if (sum > 8388607 || sum < -8388608)
        saturated++;
      sum = sum > 8388607 ? 8388607 : (sum < -8388608 ? -8388608 : sum);
      expect(memory_word(addr) == (uint32_t)sum, "compounded word", (int32_t)memory_word(addr), (double)sum);
    }
    expect((memory_word(header + 4) & 0x7fffu) == 512, "merged length", memory_word(header + 4) & 0x7fff, 512);
    expect(memory_word(header + 8) == 3u, "merged angle mask", memory_word(header + 8), 3);
    expect(memory_word(header + 16) == (1u | 1u << 16 | 1u << 24), "merged trigger and angle", memory_word(header + 16), 0);
  }
  expect(saturated > 0, "compounding saturates somewhere", saturated, 1);
  expect(memory_word(desc_base + 4) == (2u << 8 | 8u << 16), "two events in the frame", memory_word(desc_base + 4), 0);
}

/* descriptor ring full: frames dropped until software frees entries */
static void check_frame_drop(void)
{
  hbf_event_t event = base_event();
  int trigger;

  setup_block(3);
  event.samples = 64;
  expect(run_sequence(&event, 1) == 1, "drop event accepted", 0, 1);
  hbf_model_scene(HBF_SCENE_NOISE, 1);
  for (trigger = 0; trigger < 4; trigger++) {
    hbf_model_trigger_start(trigger);
    hbf_model_trigger(trigger, 400, 0, 0);
  }
  expect(hbf_model_frames_dropped() == 2, "frames dropped", hbf_model_frames_dropped(), 2);
  expect(hbf_model_descriptors_written() == 2, "descriptors with a full ring", hbf_model_descriptors_written(), 2);
  write_register(HBF_DESC_READ_INDEX, 2);
  hbf_model_trigger_start(4);
  hbf_model_trigger(4, 400, 0, 0);
  expect(hbf_model_descriptors_written() == 3, "descriptor after freeing", hbf_model_descriptors_written(), 3);
  expect(memory_word(desc_base + 128) == 4u && memory_word(desc_base + 132) == (2u | 1u << 8 | 8u << 16), "frame 4 in entry 2",
         memory_word(desc_base + 128), 4);
}

/* frame rules, skips, AXI errors and a lost port */
static void check_errors(void)
{
  hbf_event_t events[3];
  uint64_t read_block = fb_base + slot_stride + 2 * line_stride + 64 * 3;
  uint64_t write_block = fb_base + slot_stride + 5 * line_stride + 64 * 2;
  int line;
  int uncertain = 0;

  setup_block(8);
  events[0] = base_event();
  events[0].samples = 256;
  events[0].frame_last = 0;
  events[0].angles = 2;
  events[1] = events[0];
  events[1].frame_first = 0;
  events[1].frame_last = 1;
  events[1].angle = 1;
  events[2] = events[1];
  expect(run_sequence(events, 3) == 1, "error events accepted", 0, 1);
  hbf_model_scene_level(1000, 2);
  hbf_model_scene(HBF_SCENE_SPECKLE, 31);

  /* frame 0: entries 0 and 1, entry 2 arrives with no frame open and is discarded */
  hbf_model_trigger_start(0);
  hbf_model_trigger(0, 1000, 0, 0);
  hbf_model_trigger_start(1);
  hbf_model_trigger(1, 1000, 0, 0);
  hbf_model_trigger_start(2);
  hbf_model_trigger(2, 1000, 0, 0);
  expect(hbf_model_descriptors_written() == 1, "discarded event writes no descriptor", hbf_model_descriptors_written(), 1);
  expect(memory_word(desc_base + 4) == (2u << 8 | 8u << 16), "two events in frame 0", memory_word(desc_base + 4), 0);

  /* frame 1: read and write errors, a port lost in its second event */
  hbf_model_trigger_start(3);
  hbf_model_axi_error(4, 0, read_block);
  hbf_model_axi_error(4, 1, write_block);
  hbf_model_port_lost(4, 3, 200);
  hbf_model_trigger(3, 1000, 0, 0);
  hbf_model_trigger_start(4);
  hbf_model_trigger(4, 1000, 0, 0);
  expect((memory_word(fb_base + slot_stride + 2 * line_stride + 12) & HBF_FLAG_READ_ERROR) != 0, "read error flag", 0, 1);
  expect(memory_word(desc_base + 64 + 8) & 1u, "write error in descriptor", memory_word(desc_base + 72), 1);
  for (line = 0; line < 8; line++) {
    unsigned flags = hbf_model_line_flags(4, line);

    expect((flags & ~HBF_FLAG_INVALID) == 0, "lost port flags", flags, 1);
    if (!(flags & HBF_FLAG_INVALID))
      uncertain++;
  }
  expect(uncertain < 8, "a line that needs rows after the loss is invalid", uncertain, 0);

  /* read error: the merge is made against zero */
  {
    int n;
    int value;
    int unused;

    for (n = 32; n < 48; n++) {
      hbf_model_line_sample(4, 2, n, &value, &unused);
      expect(memory_word(read_block + 4 * (uint64_t)(n - 32)) == (uint32_t)value, "merge against zero",
             (int32_t)memory_word(read_block + 4 * (uint64_t)(n - 32)), value);
    }
  }

  /* frame 2: skipped first event drops the frame, its later events are discarded */
  hbf_model_trigger_start(5);
  hbf_model_trigger(5, 1000, 0, 0);
  hbf_model_trigger_start(6);
  hbf_model_trigger(6, 1000, 0, HBF_TRIG_SKIPPED);
  hbf_model_trigger_start(7);
  hbf_model_trigger(7, 1000, 0, 0);
  hbf_model_trigger_start(8);
  hbf_model_trigger(8, 1000, 0, 0);
  expect(hbf_model_frames_dropped() == 1 && hbf_model_descriptors_written() == 2, "skipped frame start drops the frame",
         hbf_model_frames_dropped(), 1);

  /* frame 3: a skipped later event marks the frame incomplete */
  hbf_model_trigger_start(9);
  hbf_model_trigger(9, 1000, 0, 0);
  hbf_model_trigger_start(10);
  hbf_model_trigger(10, 1000, 0, HBF_TRIG_SKIPPED);
  expect(hbf_model_descriptors_written() == 3, "incomplete frame still has a descriptor", hbf_model_descriptors_written(), 3);
  expect(memory_word(desc_base + 128) == 3u && (memory_word(desc_base + 136) & 2u), "incomplete flag and frame number",
         memory_word(desc_base + 136), 2);

  /* frame 4: an event consumed with no context never reaches the output, so
   * the next event of entry 2 ends the frame, which is not incomplete */
  hbf_model_trigger_start(11);
  hbf_model_trigger(11, 1000, 0, 0);
  hbf_model_trigger_start(12);
  hbf_model_trigger(12, 1000, 0, 0);
  hbf_model_trigger_start(13);
  hbf_model_trigger(13, 1000, 0, HBF_TRIG_NO_CONTEXT);
  hbf_model_trigger_start(14);
  hbf_model_trigger(14, 1000, 0, 0);
  expect(hbf_model_descriptors_written() == 4, "frame with a consumed event has a descriptor", hbf_model_descriptors_written(), 4);
  expect(memory_word(desc_base + 192) == 4u && memory_word(desc_base + 196) == (3u | 2u << 8 | 8u << 16),
         "consumed event not counted", memory_word(desc_base + 196), 3u | 2u << 8 | 8u << 16);
  expect((memory_word(desc_base + 200) & 2u) == 0, "consumed event leaves the frame complete", memory_word(desc_base + 200), 0);
  expect(memory_word(desc_base + 212) == (14u | 2u << 16), "last event of the frame", memory_word(desc_base + 212), 14u | 2u << 16);
  {
    unsigned value;
    unsigned mask;

    hbf_model_reg_read(HBF_SKIP_COUNT, &value, &mask);
    expect(value == 3, "skips counted with and without a context", (int)value, 3);
  }
}

/* reduced build: 32 channels, two engines, short rings */
static void check_reduced(void)
{
  hbf_event_t event = base_event();
  unsigned mask_bits;
  unsigned mask_valid;
  int line;
  int depth;

  model_init(2, 2, 64);
  load_tables(16);
  expect(interp_table[1][16][4] == 16384 && interp_table[1][16][0] == 0 && interp_table[1][16][7] == 0, "last row is the reset impulse",
         interp_table[1][16][4], 16384);
  expect(interp_table[1][5][3] != interp_table[0][5][3], "the two sets differ", interp_table[1][5][3], interp_table[0][5][3]);
  load_probe(0, HBF_KIND_LINEAR, 32, 300e-6, 0.0);
  write_register(HBF_FB_BASE_LO, (unsigned)fb_base);
  write_register(HBF_FB_SLOT_STRIDE, (unsigned)slot_stride);
  write_register(HBF_FB_LINE_STRIDE, (unsigned)line_stride);
  write_register(HBF_FB_SLOTS, 4);
  write_register(HBF_DESC_BASE_LO, (unsigned)desc_base);
  write_register(HBF_CHAN_MASK(1), 0xffffffffu);
  event.lines = 9;
  event.fs_khz = 10000;
  expect(run_sequence(&event, 1) == 0, "nine lines refused on two engines", 0, 0);
  event.lines = 8;
  event.interp_set = 1;
  event.samples = 600;
  event.line_pos0 = 4 * 256;
  event.line_pos_step = 3 * 256;
  event.tx_source_z = position_code(15e-3);
  expect(run_sequence(&event, 1) == 1, "reduced event accepted", 0, 1);
  hbf_model_reg_read(HBF_CHAN_MASK(1), &mask_bits, &mask_valid);
  expect(mask_bits == 0 && mask_valid == 0xffffffffu, "mask bits above the last channel", mask_bits, 0);
  hbf_model_scene_level(1500, 3);
  hbf_model_scene(HBF_SCENE_SPECKLE, 21);
  hbf_model_trigger_start(0);
  hbf_model_trigger(0, 1200, 0, 0);
  hbf_model_trigger_start(1);
  hbf_model_trigger(1, 1200, 0, 0);
  for (line = 0; line < 8; line++) {
    expect(hbf_model_line_length(1, line) == 600, "reduced line length", hbf_model_line_length(1, line), 600);
    for (depth = 0; depth < 600; depth += 7) {
      int i_value;
      int q_value;

      hbf_model_line_sample(1, line, depth, &i_value, &q_value);
      expect(i_value == direct_rf(1, line, depth, 8, 1200, 1), "reduced sample against direct sum with set 1", i_value,
             direct_rf(1, line, depth, 8, 1200, 1));
    }
  }
}

/* I/Q lines: baseband of the RF line, compounded per 16-bit half */
static void check_iq_output(void)
{
  hbf_event_t events[2];
  int line;
  int n;

  setup_block(4);
  events[0] = base_event();
  events[0].samples = 700;
  events[0].out_iq = 1;
  events[0].decim = 3;
  events[0].iq_taps = 32;
  events[0].iq_shift = 9;
  events[0].nco_step = 0x20000000u;
  events[0].rf_shift = 4;
  events[0].frame_last = 0;
  events[0].angles = 2;
  events[1] = events[0];
  events[1].frame_first = 0;
  events[1].frame_last = 1;
  events[1].angle = 1;
  expect(run_sequence(events, 2) == 1, "iq events accepted", 0, 1);
  hbf_model_scene_level(3000, 2);
  hbf_model_scene(HBF_SCENE_POINTS, 5);
  hbf_model_trigger_start(0);
  hbf_model_trigger_start(1);
  hbf_model_trigger(0, 2000, 0, 0);
  hbf_model_trigger(1, 2000, 0, 0);
  for (line = 0; line < 8; line++) {
    uint64_t header = fb_base + line * line_stride;

    expect(hbf_model_line_length(0, line) == 234, "iq length", hbf_model_line_length(0, line), 234);
    expect(memory_word(header + 4) == (234u | 1u << 16 | 2u << 24), "iq header", memory_word(header + 4), 234);
    for (n = 0; n < 234; n++) {
      int i0;
      int q0;
      int i1;
      int q1;
      uint32_t word = memory_word(header + 64 * (uint64_t)(n / 16 + 1) + 4 * (uint64_t)(n % 16));
      int want_i;
      int want_q;

      hbf_model_line_sample(0, line, n, &i0, &q0);
      hbf_model_line_sample(1, line, n, &i1, &q1);
      want_i = i0 + i1 > 32767 ? 32767 : (i0 + i1 < -32768 ? -32768 : i0 + i1);
      want_q = q0 + q1 > 32767 ? 32767 : (q0 + q1 < -32768 ? -32768 : q0 + q1);
      expect((int16_t)(word & 0xffff) == want_i && (int16_t)(word >> 16) == want_q, "compounded iq word", (int16_t)(word & 0xffff), want_i);
    }
  }
}

/* output error against the double-precision beamformer, per depth band,
 * for the cases and scenes of the top-level accuracy test at seed 1 */
/* a band whose rms is 30 dB below that of all depths holds no echo to
 * speak of, and its figure is reported but not checked */
#define ACCURACY_WEAK_BAND 0.0316

struct accuracy_case {
  const char *name;
  int probe;
  int tx_mode;
  int fs_khz;
  int samples;
  int lead;
};

static hbf_event_t accuracy_event(const struct accuracy_case *setup, int lines)
{
  hbf_event_t event = base_event();

  event.probe = (uint32_t)setup->probe;
  event.tx_mode = (uint32_t)setup->tx_mode;
  event.fs_khz = (uint32_t)setup->fs_khz;
  event.samples = (uint32_t)setup->samples;
  event.lines = (uint32_t)lines;
  event.fnum = 48;
  event.rf_shift = 13;
  event.dir_cos = 16384;
  event.delay_offset = 16 * setup->lead;
  event.tx_source_x = 0;
  event.tx_source_z = position_code(setup->probe == 0 ? 20e-3 : 30e-3);
  event.tx_angle = setup->probe == 0 ? 6 * 286 : 0;
  if (setup->probe == 2) {
    event.line_pos0 = 8064;
    event.steer0 = -30 * 286;
    event.steer_step = 60 * 286 / (lines - 1);
  } else {
    event.line_pos0 = 40 * 256;
    event.line_pos_step = 48 * 256 / (lines - 1);
  }
  return event;
}

/* the design's default interpolator table and the window, as the top-level
 * tests load them */
static int load_default_table(void)
{
  FILE *file = fopen(HBF_INTERP_COEFS, "r");
  char text[128];
  int count = 0;

  if (!file)
    return 0;
  for (count = 0; count < 256; count++)
    write_register(HBF_TBL_WINDOW(count), (unsigned)lround(32768.0 * (0.5 + 0.5 * cos(HBF_PI * (count - 128) / 128.0))));
  count = 0;
  while (count < 2 * 17 * 8 && fgets(text, sizeof(text), file)) {
    long value;

    if (text[0] != '#' && sscanf(text, "%ld", &value) == 1) {
      write_register(HBF_TBL_INTERP(count / 136, count % 136 / 8, count % 8), (unsigned)value & 0xffffu);
      count++;
    }
  }
  fclose(file);
  return count == 2 * 17 * 8;
}

/* earliest firing of the whole array before the wave leaves the transmit
 * origin, in samples */
static double transmit_lead(const struct hbf_trigger *trigger)
{
  const struct hbf_geometry *geometry = &trigger->geometry;
  double lead = 0.0;
  int e;

  for (e = 0; e < trigger->fixed.element_count; e++) {
    double x = geometry->element_x[e];
    double z = geometry->element_z[e];
    double advance;

    if (geometry->tx_mode == HBF_TX_PLANE)
      advance = -((x - geometry->tx_origin_x) * sin(geometry->tx_angle) + z * cos(geometry->tx_angle));
    else
      advance = hypot(x - geometry->source_x, z - geometry->source_z) - geometry->source_distance;
    if (advance > lead)
      lead = advance;
  }
  return lead * geometry->fs / geometry->sound;
}

static void check_accuracy(int long_run)
{
  /* the delay offset, in whole samples, is the transmit lead of the array
   * and 4 more, so that every window, which starts 3 rows before its
   * rounded delay, stays after the trigger */
  static const struct accuracy_case cases[] = {
      {"linear focused", 0, HBF_TX_FOCUSED, 40000, 512, 202},  {"linear plane", 0, HBF_TX_PLANE, 10000, 256, 17},
      {"convex focused", 1, HBF_TX_FOCUSED, 10000, 256, 94},   {"convex plane", 1, HBF_TX_PLANE, 40000, 512, 169},
      {"phased focused", 2, HBF_TX_FOCUSED, 40000, 512, 21},   {"phased plane", 2, HBF_TX_PLANE, 10000, 256, 4},
      {"linear focused", 0, HBF_TX_FOCUSED, 10000, 1024, 54},  {"linear plane", 0, HBF_TX_PLANE, 40000, 2048, 56},
      {"convex focused", 1, HBF_TX_FOCUSED, 40000, 2048, 361}, {"convex plane", 1, HBF_TX_PLANE, 10000, 1024, 46},
      {"phased focused", 2, HBF_TX_FOCUSED, 10000, 1024, 9},   {"phased plane", 2, HBF_TX_PLANE, 40000, 2048, 4},
  };
  static const char *const scene_names[2] = {"points", "speckle"};
  int case_count = long_run ? 12 : 6;
  int lines = long_run ? 8 : 4;
  int missed = 0;
  int bands = 0;
  int c;
  int combination;

  for (c = 0; c < case_count; c++) {
    hbf_event_t event = accuracy_event(&cases[c], lines);

    for (combination = 0; combination < 4; combination++) {
      int scene = combination / 2;
      int divisor = combination % 2 ? 4 : 8;
      double target = divisor == 8 ? 50.0 : 40.0;
      double whole[6];
      int band;

      /* software takes set 1 for centres above 3 fs/16 */
      event.interp_set = divisor == 4;
      setup_block(4);
      expect(load_default_table(), "default interpolator tables read", 0, 1);
      expect(run_sequence(&event, 1) == 1, "accuracy event accepted", c, 1);
      hbf_model_scene_level(scene ? 1200 : 1000, 0);
      hbf_model_scene_peak_limit(6000);
      hbf_model_scene_pulse(cases[c].fs_khz / divisor, 60);
      hbf_model_scene(scene ? HBF_SCENE_SPECKLE : HBF_SCENE_LINE_POINTS, (unsigned)(1 + combination * case_count + c));
      hbf_model_trigger_start(0);
      hbf_model_trigger(0, hbf_model_event_rows(0) + 16, 0, 0);
      expect(transmit_lead(hbf_trigger_find(0)) + 4.0 <= cases[c].lead, "trigger lead of the case", cases[c].lead,
             transmit_lead(hbf_trigger_find(0)) + 4.0);
      expect(hbf_model_accuracy_early(0) == 0, "no window before the trigger", hbf_model_accuracy_early(0), 0);
      expect(hbf_model_accuracy_parts(0, 0, cases[c].samples, &whole[5], &whole[4], &whole[0], &whole[1], &whole[2], &whole[3]), "accuracy of the case", c,
             1);
      expect(whole[5] < 8191.5, "echo within the ADC range", whole[5], 8191.5);
      printf("accuracy %-14s %2d MS/s %-7s fs/%d  all depths: %5.1f dB (delay step %5.1f, interpolator %5.1f, fixed point %5.1f)\n",
             cases[c].name, cases[c].fs_khz / 1000, scene_names[scene], divisor, whole[0], whole[1], whole[2], whole[3]);
      for (band = 0; band < cases[c].samples; band += 256) {
        double parts[6];
        double delay[7];
        int weak;

        if (!hbf_model_accuracy_parts(0, band, 256, &parts[5], &parts[4], &parts[0], &parts[1], &parts[2], &parts[3]))
          continue;
        weak = parts[4] < whole[4] * ACCURACY_WEAK_BAND;
        if (!weak) {
          bands++;
          if (parts[0] < target)
            missed++;
        }
        printf("accuracy %-14s %2d MS/s %-7s fs/%d depth %5d: %5.1f dB (delay step %5.1f, interpolator %5.1f, fixed point %5.1f)%s\n",
               cases[c].name, cases[c].fs_khz / 1000, scene_names[scene], divisor, band, parts[0], parts[1], parts[2], parts[3],
               weak ? " no signal" : (parts[0] < target ? " MISSED" : ""));
        if (!weak && parts[0] < target && hbf_model_delay_parts(0, band, 256, delay)) {
          printf("accuracy %-14s %2d MS/s %-7s fs/%d depth %5d: delay step of the rounding alone %5.1f dB, channel power %+.1f dB\n",
                 cases[c].name, cases[c].fs_khz / 1000, scene_names[scene], divisor, band, delay[0], delay[6]);
          printf("accuracy %-14s %2d MS/s %-7s fs/%d depth %5d: delay error mean %.5f, rms %.5f (rounding alone %.5f), "
                 "channel mean rms %.5f (rounding alone %.5f)\n",
                 cases[c].name, cases[c].fs_khz / 1000, scene_names[scene], divisor, band, delay[1], delay[2], delay[3], delay[4],
                 delay[5]);
        }
      }
    }
  }
  printf("accuracy: %d of %d bands below the target\n", missed, bands);
  expect(bands > 0, "accuracy bands measured", bands, 1);
  expect(missed == 0, "accuracy targets", missed, 0);
}

/* rendered samples of a deep event against the exact echo, both scenes */
static void check_deep_echo(void)
{
  int kind;

  for (kind = HBF_SCENE_POINTS; kind <= HBF_SCENE_SPECKLE; kind++) {
    hbf_event_t event = base_event();
    struct hbf_trigger *record;
    int rows;
    int channel;
    int row;
    int last_echo = 0;

    setup_block(4);
    event.samples = 16384;
    event.rf_shift = 12;
    expect(run_sequence(&event, 1) == 1, "deep event accepted", 0, 1);
    hbf_model_scene_level(2000, 0);
    hbf_model_scene_pulse(0, 60);
    hbf_model_scene(kind, 5);
    hbf_model_trigger_start(0);
    rows = hbf_model_event_rows(0);
    record = hbf_trigger_find(0);
    expect(rows > 16384, "deep event rows", rows, 16384);

    /* the first sample prepares the echo */
    for (channel = 0; channel < 128; channel += 7) {
      for (row = 0; row < rows; row += 3) {
        int sample = hbf_model_adc(0, channel, row);
        double exact = fmin(fmax(hbf_echo_exact(&record->echo, channel, row), -8192.0), 8191.0);

        expect(fabs(sample - exact) <= 0.5 + 1e-6, "deep rendered echo", sample, exact);
        if (sample != 0 && row > last_echo)
          last_echo = row;
      }
    }
    printf("deep %s event: %d rows, last echo at row %d\n", kind == HBF_SCENE_POINTS ? "point" : "speckle", rows, last_echo);
    expect(last_echo > (kind == HBF_SCENE_POINTS ? 7000 : 5000), "echo at depth", last_echo, 7000);
  }
}

struct rule_tally {
  int intervals;
  int events;
  int64_t span_excess;
  int64_t lag_excess;
  int64_t checkpoints;
  int span_refused;
  int lag_refused;
  int overwritten;
  int span_count;
  int lag_count;
  int64_t span_excesses[1024];
  int64_t lag_excesses[1024];
  int reach_count;
  int64_t reach_least;
  int64_t reach_most;
};

static int compare_excess(const void *a, const void *b)
{
  int64_t x = *(const int64_t *)a;
  int64_t y = *(const int64_t *)b;

  return (x > y) - (x < y);
}

/* the span of the rule again from its checkpoints and intervals */
static void check_intervals(const hbf_event_t *event, const char *what, const struct hbf_check_result *rule)
{
  static struct hbf_check_interval interval;
  int64_t points[HBF_CHECK_MAX_POINTS];
  int64_t span = -1;
  char label[160];
  int count = hbf_check_points(event, points);
  int k;

  for (k = 0; k < (count > 1 ? count - 1 : 1); k++) {
    int side;

    hbf_check_interval(event, points[k], points[count > 1 ? k + 1 : k], &interval);
    for (side = 0; side < 2; side++)
      if (interval.span[side] > span)
        span = interval.span[side];
  }
  snprintf(label, sizeof(label), "%s, span over the intervals", what);
  expect(span == rule->span && count == rule->checkpoints, label, (double)span, (double)rule->span);
}

/* the checker rules against every lane at every depth */
static void check_rules(const hbf_event_t *event, const char *what, struct rule_tally *tally,
                        struct hbf_check_result *rule, struct hbf_check_result *exact)
{
  char label[160];

  hbf_check_event(event, rule);
  hbf_check_exact(event, exact);
  if (tally->intervals)
    check_intervals(event, what, rule);
  printf("%s: span rule %lld exact %lld, lag rule %lld exact %lld, reason %u\n", what, (long long)rule->span,
         (long long)exact->span, (long long)rule->lag, (long long)exact->lag, rule->reason);
  snprintf(label, sizeof(label), "%s, span", what);
  expect(rule->span >= exact->span, label, (double)rule->span, (double)exact->span);
  snprintf(label, sizeof(label), "%s, lag", what);
  expect(rule->lag >= exact->lag, label, (double)rule->lag, (double)exact->lag);
  snprintf(label, sizeof(label), "%s, overwritten window accepted", what);
  expect(rule->reason != HBF_REASON_NONE || exact->overwritten < 0, label, (double)exact->overwritten, -1);
  if (exact->span >= 0 && tally->span_count < 1024)
    tally->span_excesses[tally->span_count++] = rule->span - exact->span;
  if (exact->lag >= 0 && tally->lag_count < 1024)
    tally->lag_excesses[tally->lag_count++] = rule->lag - exact->lag;
  if (exact->span >= 0 && rule->span - exact->span > tally->span_excess)
    tally->span_excess = rule->span - exact->span;
  if (exact->lag >= 0 && rule->lag - exact->lag > tally->lag_excess)
    tally->lag_excess = rule->lag - exact->lag;
  if (rule->reason == HBF_REASON_NONE) {
    struct hbf_figures figures;

    hbf_check_figures(event, rule, &figures);
    snprintf(label, sizeof(label), "%s, reach", what);
    expect(figures.reach >= exact->reach, label, (double)figures.reach, (double)exact->reach);
    snprintf(label, sizeof(label), "%s, reach within F + 4", what);
    expect(figures.reach <= figures.spacing_periods + 4, label, (double)figures.reach,
           (double)(figures.spacing_periods + 4));
    if (tally->reach_count == 0 || figures.reach - exact->reach < tally->reach_least)
      tally->reach_least = figures.reach - exact->reach;
    if (tally->reach_count == 0 || figures.reach - exact->reach > tally->reach_most)
      tally->reach_most = figures.reach - exact->reach;
    tally->reach_count++;
  }
  tally->span_refused += rule->reason == HBF_REASON_SPAN;
  tally->lag_refused += rule->reason == HBF_CHECK_REASON_LAG;
  tally->overwritten += exact->overwritten >= 0;
  if (rule->checkpoints > tally->checkpoints)
    tally->checkpoints = rule->checkpoints;
  tally->events++;
}

static void tally_report(const char *what, struct rule_tally *tally)
{
  qsort(tally->span_excesses, (size_t)tally->span_count, sizeof(int64_t), compare_excess);
  qsort(tally->lag_excesses, (size_t)tally->lag_count, sizeof(int64_t), compare_excess);
  if (tally->span_count > 0 && tally->lag_count > 0)
    printf("%s: rows above the exact span, median %lld, 95th percentile %lld; above the exact lag, median %lld, 95th "
           "percentile %lld\n",
           what, (long long)tally->span_excesses[tally->span_count / 2],
           (long long)tally->span_excesses[tally->span_count * 95 / 100], (long long)tally->lag_excesses[tally->lag_count / 2],
           (long long)tally->lag_excesses[tally->lag_count * 95 / 100]);
  printf("%s: %d events, span rule at most %lld rows above the exact span, lag rule at most %lld rows above the "
         "exact lag, at most %lld checkpoints, %d refused for the span, %d for the lag, %d with exact windows "
         "overwritten\n",
         what, tally->events, (long long)tally->span_excess, (long long)tally->lag_excess, (long long)tally->checkpoints,
         tally->span_refused, tally->lag_refused, tally->overwritten);
  if (tally->reach_count > 0)
    printf("%s: reach of %d accepted events %lld to %lld rows above the furthest window end\n", what,
           tally->reach_count, (long long)tally->reach_least, (long long)tally->reach_most);
}

/* the events of the top-level geometry sweep at both rates, both line
 * counts and both depths, with the phased lines steered 15 and 39 degrees */
static void check_span_sweep(void)
{
  static const int source_x[3][3] = {{-5 * 8000, 0, 0}, {0, 0, 4 * 8000}, {8 * 8000, 0, 0}};
  static const int source_z[3][3] = {{30 * 8000, 0, -20 * 8000}, {40 * 8000, 0, -25 * 8000}, {40 * 8000, 0, -10 * 8000}};
  static const int tx_angle[3] = {-10, 8, 15};
  static const int probe[3] = {0, 1, 3};
  static const int centre[3] = {64, 64, 31};
  static const int first[3] = {31, 31, 31};
  const int steer_per_degree = 286;
  const int64_t span_margin = 128;
  struct rule_tally tally;
  int variant;

  memset(&tally, 0, sizeof(tally));
  tally.intervals = 1;
  setup_block(16);
  load_probe(3, HBF_KIND_PHASED, 63, 200e-6, 0.0);
  for (variant = 0; variant < 16; variant++) {
    int lines = variant & 1 ? 7 : 3;
    int fs_khz = variant & 2 ? 10000 : 40000;
    int samples = variant & 4 ? 16384 : 512;
    int wide = variant & 8;
    int kind;

    for (kind = 0; kind < 3; kind++) {
      int steer = (kind == 0 ? 21 : kind == 1 ? 9 : wide ? 39 : 15) * steer_per_degree;
      int half = (lines - 1) / 2;
      int mode;

      if (wide && kind != 2)
        continue;
      for (mode = 0; mode < 3; mode++) {
        hbf_event_t event = base_event();
        struct hbf_check_result rule;
        struct hbf_check_result exact;
        int64_t walker_span;
        char what[112];

        event.probe = probe[kind];
        event.tx_mode = mode;
        event.lines = lines;
        event.fs_khz = fs_khz;
        event.samples = samples;
        event.line_pos0 = first[kind] * 256;
        event.line_pos_step = (centre[kind] - first[kind]) * 256 / half;
        event.steer0 = -steer;
        event.steer_step = steer / half;
        event.tx_source_x = source_x[kind][mode];
        event.tx_source_z = source_z[kind][mode];
        event.tx_angle = tx_angle[kind] * steer_per_degree;
        snprintf(what, sizeof(what), "sweep, probe %d mode %d, %d lines, %d kHz, %d samples, steer %d",
                 (int)event.probe, mode, lines, fs_khz, samples, steer);
        check_rules(&event, what, &tally, &rule, &exact);
        walker_span = hbf_span_exact(&event);
        expect(exact.span == walker_span, "exact span of both walkers", (double)exact.span, (double)walker_span);
        expect(rule.span <= exact.span + span_margin, what, (double)rule.span, (double)exact.span);
        if (kind == 2 && exact.span <= 2048)
          expect(rule.span <= 2048, what, (double)rule.span, (double)exact.span);
      }
    }
  }
  tally_report("geometry sweep", &tally);
}

static int random_between(int low, int high)
{
  return low + (int)(next_random() % (uint32_t)(high - low + 1));
}

/* random events of one to eight lines on every probe kind and transmit mode */
static void check_span_random(int reduced, int count)
{
  static const int cutoff[4] = {0, 16384, 23170, 28378};
  const int steer_per_degree = 286;
  struct rule_tally tally;
  int engines = reduced ? 2 : 8;
  int elements = reduced ? 32 : 128;
  int i;

  memset(&tally, 0, sizeof(tally));
  if (reduced) {
    model_init(2, 2, 64);
    load_tables(17);
  } else {
    setup_block(16);
  }
  load_probe(0, HBF_KIND_LINEAR, elements, 300e-6, 0.0);
  load_probe(1, HBF_KIND_CONVEX, elements, 400e-6, 50e-3);
  load_probe(2, HBF_KIND_PHASED, reduced ? 32 : 64, 200e-6, 0.0);
  for (i = 0; i < count; i++) {
    hbf_event_t event = base_event();
    struct hbf_check_result rule;
    struct hbf_check_result exact;
    char what[160];
    int probe = random_between(0, 2);
    int lines = i % 2 ? random_between(2, 8) : 1;
    int steer_limit = probe == 2 ? 45 : 20;
    int last = probe == 2 ? (reduced ? 31 : 63) : elements - 1;

    event.probe = probe;
    event.tx_mode = random_between(0, 2);
    event.lines = lines;
    event.fs_khz = random_between(10000, 40984 / ((lines + engines - 1) / engines) < 40000 ? 40984 / ((lines + engines - 1) / engines) : 40000);
    event.samples = random_between(16, i % 8 == 0 ? 16384 : 4096);
    event.fnum = random_between(16, 128);
    event.dir_cos = cutoff[random_between(0, 3)];
    event.line_pos0 = random_between(0, last * 256);
    event.line_pos_step = lines > 1 ? random_between(-last * 256, last * 256) / (lines - 1) : 0;
    event.steer0 = random_between(-steer_limit, steer_limit) * steer_per_degree + random_between(-200, 200);
    event.steer_step = lines > 1 ? (random_between(-steer_limit, steer_limit) * steer_per_degree - event.steer0) / (lines - 1) : 0;
    event.tx_source_x = random_between(-80000, 80000);
    event.tx_source_z = event.tx_mode == HBF_TX_DIVERGING ? -random_between(20000, 320000) : random_between(40000, 640000);
    event.tx_angle = random_between(-20, 20) * steer_per_degree;
    event.delay_offset = random_between(0, 3) == 0 ? random_between(-64, 256) : 0;
    snprintf(what, sizeof(what), "%s random %d, probe %d mode %d, %d lines, %d kHz, %d samples", reduced ? "reduced" : "full",
             i, probe, (int)event.tx_mode, lines, (int)event.fs_khz, (int)event.samples);
    tally.intervals = i % 8 == 0;
    check_rules(&event, what, &tally, &rule, &exact);
  }
  tally_report(reduced ? "random events, reduced size" : "random events, full size", &tally);
}

static hbf_event_t moving_event(int fs_khz)
{
  hbf_event_t event = base_event();

  event.probe = 3;
  event.lines = 3;
  event.samples = 16384;
  event.fs_khz = fs_khz;
  event.fnum = 29;
  event.tx_mode = HBF_TX_PLANE;
  event.tx_angle = -14901;
  event.line_pos0 = 10954;
  event.line_pos_step = -3718;
  event.steer0 = 3185;
  event.steer_step = -3665;
  return event;
}

static void print_rules(const char *what, const struct hbf_check_result *rule, const struct hbf_check_result *exact)
{
  printf("%s: span rule %lld at %lld, exact %lld at %lld; lag rule %lld at %lld, exact %lld at %lld; lead %lld, ring "
         "%lld, %d checkpoints, reason %u\n",
         what, (long long)rule->span, (long long)rule->span_depth, (long long)exact->span, (long long)exact->span_depth,
         (long long)rule->lag, (long long)rule->lag_depth, (long long)exact->lag, (long long)exact->lag_depth,
         (long long)rule->lead, (long long)rule->ring_depth, rule->checkpoints, rule->reason);
}

/* the events that broke the rules at their checkpoints */
static void check_span_cases(void)
{
  struct rule_tally tally;
  struct hbf_check_result rule;
  struct hbf_check_result exact;
  hbf_event_t event;
  int low = 38000;
  int high = 39727;

  memset(&tally, 0, sizeof(tally));
  tally.intervals = 1;
  setup_block(16);

  event = base_event();
  event.probe = 1;
  event.tx_mode = HBF_TX_PLANE;
  event.lines = 1;
  event.fs_khz = 38578;
  event.samples = 4276;
  event.steer0 = -2692;
  event.line_pos0 = 16353;
  event.fnum = 30;
  check_rules(&event, "convex plane wave", &tally, &rule, &exact);
  print_rules("convex plane wave", &rule, &exact);
  printf("convex plane wave: the rule at its checkpoints gives %lld\n", (long long)hbf_span_rule(&event));

  event = base_event();
  event.probe = 0;
  event.lines = 7;
  event.tx_source_x = 128000;
  event.tx_source_z = 367750;
  event.samples = 3636;
  event.line_pos0 = 12544;
  event.steer0 = -8280;
  event.steer_step = 2760;
  event.fnum = 26;
  check_rules(&event, "linear focused", &tally, &rule, &exact);
  print_rules("linear focused", &rule, &exact);
  printf("linear focused: the rule at its checkpoints gives %lld\n", (long long)hbf_span_rule(&event));
  expect(rule.reason == HBF_REASON_SPAN, "linear focused above 2,048 rows refused", rule.reason, HBF_REASON_SPAN);

  /* phased lines steered past the cutoff, where most of the aperture is cut */
  load_probe(3, HBF_KIND_PHASED, 128, 500e-6, 0.0);
  event = base_event();
  event.probe = 3;
  event.tx_mode = HBF_TX_PLANE;
  event.lines = 2;
  event.samples = 4096;
  event.sound_mps = 1100;
  event.fnum = 16;
  event.steer0 = -70 * 286;
  event.steer_step = 140 * 286;
  event.dir_cos = 28378;
  check_rules(&event, "phased past the cutoff", &tally, &rule, &exact);
  print_rules("phased past the cutoff", &rule, &exact);
  printf("phased past the cutoff: the rule at its checkpoints gives %lld\n", (long long)hbf_span_rule(&event));
  expect(hbf_span_rule(&event) > 2048 && rule.reason == HBF_REASON_NONE, "phased past the cutoff accepted",
         (double)rule.span, 2048);

  /* the moving-aperture event of the top-level test */
  load_probe(3, HBF_KIND_LINEAR, 128, 600e-6, 0.0);
  event = moving_event(39727);
  check_rules(&event, "span_moving", &tally, &rule, &exact);
  print_rules("span_moving at 39,727 kHz", &rule, &exact);
  expect(rule.reason == HBF_REASON_SPAN, "span_moving refused", rule.reason, HBF_REASON_SPAN);
  expect(rule.lag + rule.lead > rule.ring_depth, "span_moving beyond the ring", (double)(rule.lag + rule.lead),
         (double)rule.ring_depth);
  while (high - low > 1) {
    int middle = (low + high) / 2;

    event = moving_event(middle);
    hbf_check_event(&event, &rule);
    if (rule.reason == HBF_REASON_NONE)
      low = middle;
    else
      high = middle;
  }
  event = moving_event(low);
  check_rules(&event, "span_moving accepted", &tally, &rule, &exact);
  print_rules("span_moving, highest rate accepted", &rule, &exact);
  if (rule.reason == HBF_REASON_NONE)
    printf("span_moving: highest rate accepted %d kHz\n", low);
  else
    printf("span_moving: refused at every rate from %d kHz\n", low);
  event = moving_event(39727);
  hbf_check_exact(&event, &exact);
  printf("span_moving at 39,727 kHz: windows overwritten from depth %lld\n", (long long)exact.overwritten);
  event = moving_event(high);
  check_rules(&event, "span_moving refused", &tally, &rule, &exact);
  print_rules("span_moving, lowest rate refused", &rule, &exact);

  /* the lead and the lag both change with the rate, so lower rates can be refused */
  event = moving_event(35000);
  check_rules(&event, "span_moving at 35,000 kHz", &tally, &rule, &exact);
  print_rules("span_moving at 35,000 kHz", &rule, &exact);
  printf("span_moving at 35,000 kHz: windows overwritten from depth %lld\n", (long long)exact.overwritten);
  tally_report("quoted cases", &tally);
}

static void load_falling_probe(int probe, int elements, double pitch)
{
  int e;

  load_probe(probe, HBF_KIND_LINEAR, elements, pitch, 0.0);
  for (e = 0; e < 128; e++)
    write_register(HBF_TBL_ELEMENT(probe, e, HBF_ELEMENT_X), (unsigned)position_code(((elements - 1) / 2.0 - e) * pitch));
}

static hbf_event_t review_event(int probe, int lines, int samples, int fnum, int dir_cos)
{
  hbf_event_t event = base_event();

  event.probe = probe;
  event.tx_mode = HBF_TX_PLANE;
  event.lines = lines;
  event.samples = samples;
  event.fnum = fnum;
  event.dir_cos = dir_cos;
  event.line_pos0 = 0;
  event.line_pos_step = 0;
  return event;
}

static void expect_refused(const char *what, const struct hbf_check_result *rule, unsigned reason)
{
  char label[160];

  snprintf(label, sizeof(label), "%s refused", what);
  expect(rule->reason == reason, label, rule->reason, reason);
}

/* every element that the lanes pass between two checkpoints lies in the
 * rule's cone set */
static void check_cone(const char *what, const hbf_event_t *event, int64_t n0, int64_t n1)
{
  struct hbf_fixed_event *fixed = calloc(1, sizeof(*fixed));
  int64_t low;
  int64_t high;
  int64_t passed = 0;
  int64_t outside = 0;
  int64_t n;
  int e;

  if (!fixed)
    abort();
  hbf_fixed_setup(fixed, event, hbf.probe, hbf.apod_elements, hbf.element, hbf.channels);
  hbf_check_cone(event, 0, n0, n1, &low, &high);
  for (n = n0; n <= n1; n++)
    for (e = 0; e < fixed->elements_capped && e < fixed->channels; e++) {
      struct hbf_track track;

      hbf_track_at(&fixed->line[0], n, fixed->ex[e], fixed->ez[e], fixed->nx[e], fixed->nz[e], &track);
      if (!hbf_direction_ok(fixed, &track))
        continue;
      passed++;
      if (e < low || e > high) {
        outside++;
        printf("%s: element %d passes at depth %lld outside %lld to %lld\n", what, e, (long long)n, (long long)low,
               (long long)high);
      }
    }
  printf("%s: %lld passes between depths %lld and %lld, cone set %lld to %lld\n", what, (long long)passed, (long long)n0,
         (long long)n1, (long long)low, (long long)high);
  expect(passed > 0, what, (double)passed, 1);
  expect(outside == 0, what, (double)outside, 0);
  free(fixed);
}

/* the stations of one line against the lanes' own aperture and directivity
 * tests at every depth from n0 to n1 */
static void check_stations(const char *what, const hbf_event_t *event, int line, int64_t n0, int64_t n1)
{
  struct hbf_fixed_event *fixed = calloc(1, sizeof(*fixed));
  struct hbf_check_station station;
  struct hbf_aperture aperture;
  int64_t wrong = 0;
  int64_t empty = 0;
  int64_t n;
  int elements;
  int e;

  if (!fixed)
    abort();
  hbf_fixed_setup(fixed, event, hbf.probe, hbf.apod_elements, hbf.element, hbf.channels);
  elements = fixed->elements_capped < fixed->channels ? fixed->elements_capped : fixed->channels;
  for (n = n0; n <= n1; n++) {
    int first = -1;
    int last = -2;
    int runs = 0;
    int bad = 0;

    hbf_check_station(event, line, n, &station);
    hbf_aperture_at(fixed, &fixed->line[line], n, &aperture);
    for (e = 0; e < elements; e++) {
      struct hbf_track track;

      if (hbf_aperture_inside(&aperture, e) != (station.aperture_low <= e && e <= station.aperture_high))
        bad = 1;
      hbf_track_at(&fixed->line[line], n, fixed->ex[e], fixed->ez[e], fixed->nx[e], fixed->nz[e], &track);
      if (!hbf_direction_ok(fixed, &track))
        continue;
      if (last != e - 1)
        runs++;
      if (first < 0)
        first = e;
      last = e;
    }

    /* one run of passing elements, or an empty range placed on the array */
    if (first < 0) {
      empty++;
      bad |= station.direction_high != station.direction_low - 1 || station.direction_low < 0 ||
             station.direction_low > elements;
    } else {
      bad |= runs != 1 || station.direction_low != first || station.direction_high != last;
    }
    if (bad && wrong < 5)
      printf("%s: depth %lld, station %lld to %lld, aperture %lld to %lld, lanes pass %d to %d in %d runs\n", what,
             (long long)n, (long long)station.direction_low, (long long)station.direction_high,
             (long long)station.aperture_low, (long long)station.aperture_high, first, last, runs);
    wrong += bad;
  }
  printf("%s: stations of depths %lld to %lld, %lld with an empty range, %lld wrong\n", what, (long long)n0,
         (long long)n1, (long long)empty, (long long)wrong);
  expect(wrong == 0, what, (double)wrong, 0);
  free(fixed);
}

/* the failing cases of the review of the span and lag rules */
static void check_review_cases(void)
{
  struct rule_tally tally;
  struct hbf_check_result rule;
  struct hbf_check_result exact;
  struct hbf_check_station station;
  hbf_event_t event;
  int64_t low;
  int64_t high;

  memset(&tally, 0, sizeof(tally));
  tally.intervals = 1;
  setup_block(16);

  /* lines that reach the array from beside it */
  load_probe(3, HBF_KIND_LINEAR, 2, 1e-3, 0.0);
  event = review_event(3, 1, 4500, 16, 0);
  event.line_pos0 = -19558;
  event.steer0 = 20016;
  check_rules(&event, "lag_beside_two_elements", &tally, &rule, &exact);
  print_rules("lag_beside_two_elements", &rule, &exact);
  expect(exact.overwritten >= 0, "lag_beside_two_elements overwritten", (double)exact.overwritten, 0);
  expect_refused("lag_beside_two_elements", &rule, HBF_CHECK_REASON_LAG);

  load_probe(3, HBF_KIND_LINEAR, 128, 300e-6, 0.0);
  event = review_event(3, 1, 8000, 128, 0);
  event.line_pos0 = -32000;
  event.steer0 = 20016;
  check_rules(&event, "lag_beside_linear", &tally, &rule, &exact);
  print_rules("lag_beside_linear", &rule, &exact);

  load_probe(3, HBF_KIND_LINEAR, 64, 300e-6, 0.0);
  event = review_event(3, 9, 16384, 48, 16384);
  event.fs_khz = 10000;
  event.tx_angle = 17157;
  event.line_pos0 = 2560;
  event.line_pos_step = 3072;
  check_rules(&event, "lag_shared_line", &tally, &rule, &exact);
  print_rules("lag_shared_line", &rule, &exact);
  expect(exact.overwritten >= 0, "lag_shared_line overwritten", (double)exact.overwritten, 0);
  expect_refused("lag_shared_line", &rule, HBF_CHECK_REASON_LAG);

  /* directivity cones that cross the array between checkpoints */
  load_probe(3, HBF_KIND_LINEAR, 2, 1e-3, 0.0);
  event = review_event(3, 2, 4600, 16, 32760);
  event.line_pos0 = -18022;
  event.line_pos_step = 18150;
  event.steer0 = 17157;
  event.steer_step = -17157;
  check_rules(&event, "cone_across_linear", &tally, &rule, &exact);
  print_rules("cone_across_linear", &rule, &exact);
  expect(exact.span > 2048, "cone_across_linear above 2,048 rows", (double)exact.span, 2048);
  expect_refused("cone_across_linear", &rule, HBF_REASON_SPAN);
  check_stations("cone_across_linear stations", &event, 0, 4096, 4352);

  event = review_event(1, 1, 2048, 16, 28378);
  event.line_pos0 = 27606;
  event.steer0 = 20673;
  check_cone("cone_across_convex", &event, 16, 36);
  check_stations("cone_across_convex stations", &event, 0, 0, 256);

  /* a convex cone that has passed element 11 and not yet reached 12, with
   * the sample point well outside the circle */
  load_probe(3, HBF_KIND_CONVEX, 38, 500e-6, 13e-3);
  event = review_event(3, 1, 4096, 116, 32764);
  event.line_pos0 = 300;
  event.steer0 = 11058;
  check_cone("cone_place_convex", &event, 784, 900);
  hbf_check_cone(&event, 0, 784, 900, &low, &high);
  expect(low <= 11 && 11 <= high, "cone_place_convex holds element 11", (double)low, 11);
  hbf_check_station(&event, 0, 900, &station);
  printf("cone_place_convex: range at depth 900 is %lld to %lld\n", (long long)station.direction_low,
         (long long)station.direction_high);
  expect(station.direction_low == 12 && station.direction_high == 11, "cone_place_convex place at depth 900",
         (double)station.direction_low, 12);
  check_stations("cone_place_convex stations", &event, 0, 700, 1100);
  check_rules(&event, "cone_place_convex", &tally, &rule, &exact);
  print_rules("cone_place_convex", &rule, &exact);

  /* near distance on a table whose x falls with the index */
  load_falling_probe(3, 128, 600e-6);
  event = review_event(3, 2, 3300, 16, 0);
  event.sound_mps = 1100;
  event.tx_angle = -14870;
  event.line_pos0 = 27648;
  event.line_pos_step = -22528;
  check_rules(&event, "span_falling_table", &tally, &rule, &exact);
  print_rules("span_falling_table", &rule, &exact);
  expect(exact.span > 2048, "span_falling_table above 2,048 rows", (double)exact.span, 2048);
  expect_refused("span_falling_table", &rule, HBF_REASON_SPAN);

  /* lines whose lanes inside the aperture have zero window entries, with
   * entry 255 cleared as well as entry 0 */
  write_register(HBF_TBL_WINDOW(255), 0);
  load_probe(3, HBF_KIND_LINEAR, 128, 1e-3, 0.0);
  event = review_event(3, 2, 16384, 16, 0);
  event.fs_khz = 20000;
  event.tx_angle = 40 * 286;
  event.line_pos0 = 64 * 256;
  event.line_pos_step = -128 * 256;
  check_rules(&event, "lag_zero_entries_full", &tally, &rule, &exact);
  print_rules("lag_zero_entries_full", &rule, &exact);
  write_register(HBF_TBL_WINDOW(255), (unsigned)lround(32768.0 * 0.5 * (1.0 + cos(HBF_PI * 127 / 128.0))));

  /* elements without lanes at the reduced size */
  model_init(2, 2, 64);
  load_tables(17);
  load_probe(0, HBF_KIND_LINEAR, 128, 500e-6, 0.0);
  event = review_event(0, 2, 2000, 16, 0);
  event.tx_angle = 12868;
  event.line_pos0 = 2560;
  event.line_pos_step = 28160;
  event.delay_offset = 9456;
  check_rules(&event, "span_reduced_lanes", &tally, &rule, &exact);
  print_rules("span_reduced_lanes", &rule, &exact);
  expect(rule.span <= exact.span + 128, "span_reduced_lanes within 128 rows", (double)rule.span, (double)exact.span);

  /* line 1 keeps only element 31, whose window entry is 0, from depth 1,250 */
  event = review_event(0, 2, 16384, 16, 0);
  event.fs_khz = 30000;
  event.tx_angle = -8580;
  event.line_pos0 = 4096;
  event.line_pos_step = 20224;
  check_rules(&event, "lag_zero_entries", &tally, &rule, &exact);
  print_rules("lag_zero_entries", &rule, &exact);

  event.fs_khz = 40000;
  event.tx_angle = -20 * 286;
  check_rules(&event, "lag_zero_entries_40", &tally, &rule, &exact);
  print_rules("lag_zero_entries_40", &rule, &exact);
  tally_report("review cases", &tally);
}

int main(int argc, char **argv)
{
  if (argc > 1 && strcmp(argv[1], "accuracy") == 0) {
    check_accuracy(argc > 2 && strcmp(argv[2], "long") == 0);
  } else if (argc > 1 && strcmp(argv[1], "span") == 0) {
    int count = argc > 2 ? atoi(argv[2]) : 800;

    check_span_cases();
    check_review_cases();
    check_span_sweep();
    check_span_random(0, count);
    check_span_random(1, count);
  } else {
    check_rounding();
    check_isqrt();
    check_cosine();
    check_iq();
    check_event_fields();
    check_cordic();
    check_registers();
    check_swap();
    check_delay_sweep();
    check_point_on_element();
    check_first_bound_outside();
    check_output();
    check_deep_echo();
    check_data_end();
    check_compounding();
    check_frame_drop();
    check_errors();
    check_reduced();
    check_iq_output();
    reach_report();
  }

  printf("%d checks, %d failures\n", checks, failures);
  if (checks > 0 && failures == 0) {
    printf("TEST PASSED\n");
    return 0;
  }
  printf("TEST FAILED\n");
  return 1;
}
