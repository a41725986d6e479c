#include <stdlib.h>
#include <string.h>

#include "hbf_model_core.h"

struct hbf_state hbf;

static const uint32_t rate_limit_khz = 40984;

#define SPAN_SATURATE 65535

static void release_trigger(struct hbf_trigger *trigger)
{
  hbf_event_trim(trigger);
  memset(trigger, 0, sizeof(*trigger));
  trigger->number = -1;
}

struct hbf_trigger *hbf_trigger_find(int number)
{
  struct hbf_trigger *trigger;

  if (number < 0)
    return NULL;
  trigger = &hbf.history[number % HBF_TRIGGER_HISTORY];
  return trigger->number == number ? trigger : NULL;
}

static struct hbf_trigger *trigger_create(int number)
{
  struct hbf_trigger *trigger = &hbf.history[number % HBF_TRIGGER_HISTORY];
  int port;

  release_trigger(trigger);
  trigger->number = number;
  trigger->data_end = -1;
  trigger->latency[0] = 0;
  trigger->latency[1] = 0;
  for (port = 0; port < 8; port++)
    trigger->lost_row[port] = -1;
  return trigger;
}

static uint32_t bits(uint32_t word, int high, int low)
{
  return (word >> low) & ((2u << (high - low)) - 1);
}

/* event entry fields at the positions of the event table */
void hbf_event_decode(const uint32_t *word, hbf_event_t *event)
{
  event->lines = bits(word[0], 5, 0);
  event->probe = bits(word[0], 9, 8);
  event->tx_mode = bits(word[0], 13, 12);
  event->frame_first = bits(word[0], 16, 16);
  event->frame_last = bits(word[0], 17, 17);
  event->out_iq = bits(word[0], 18, 18);
  event->loss_cycles = bits(word[0], 31, 24);
  event->samples = bits(word[1], 14, 0);
  event->fs_khz = bits(word[1], 31, 16);
  event->fnum = bits(word[2], 7, 0);
  event->decim = bits(word[2], 12, 8);
  event->iq_taps = bits(word[2], 22, 16);
  event->iq_set = bits(word[2], 25, 24);
  event->interp_set = bits(word[2], 26, 26);
  event->sound_mps = bits(word[3], 11, 0);
  event->dir_cos = bits(word[3], 31, 16);
  event->line_pos0 = (int32_t)hbf_sign_extend(bits(word[4], 15, 0), 16);
  event->line_pos_step = (int32_t)hbf_sign_extend(bits(word[4], 31, 16), 16);
  event->steer0 = (int32_t)hbf_sign_extend(bits(word[5], 15, 0), 16);
  event->steer_step = (int32_t)hbf_sign_extend(bits(word[5], 31, 16), 16);
  event->tx_origin_x = (int32_t)hbf_sign_extend(bits(word[6], 23, 0), 24);
  event->tx_source_x = (int32_t)hbf_sign_extend(bits(word[7], 23, 0), 24);
  event->tx_source_z = (int32_t)hbf_sign_extend(bits(word[8], 23, 0), 24);
  event->tx_angle = (int32_t)hbf_sign_extend(bits(word[9], 15, 0), 16);
  event->delay_offset = (int32_t)hbf_sign_extend(bits(word[9], 31, 16), 16);
  event->nco_step = word[10];
  event->rf_shift = bits(word[11], 4, 0);
  event->iq_shift = bits(word[11], 12, 8);
  event->angle = bits(word[12], 4, 0);
  event->angles = bits(word[12], 13, 8);
  event->line_base = bits(word[12], 25, 16);
}

/* delay-span rule */

/* span(n) over the lines whose aperture holds an element, -1 if none does */
static int64_t span_at(const struct hbf_fixed_event *fixed, int64_t n)
{
  int64_t elements = fixed->elements_capped;
  int64_t base = hbf_hypot_wide(fixed->sx - fixed->tx, fixed->sz);
  int64_t offset = fixed->delay_offset * 1024;
  int64_t high = 0;
  int64_t low = 0;
  int found = 0;
  int l;

  for (l = 0; l < fixed->lines && l < HBF_MAX_LINES; l++) {
    const struct hbf_fixed_line *line = &fixed->line[l];
    int64_t px = hbf_point_x(line, n);
    int64_t pz = hbf_point_z(line, n);
    int64_t centre = line->ap_center0 * 256 + n * line->ap_center_step;
    int64_t half = n * line->ap_half_step;
    int64_t first;
    int64_t last;
    int64_t r_first;
    int64_t r_last;
    int64_t near;
    int64_t r_max;
    int64_t r_min;
    int64_t transmit;
    int64_t source;
    int64_t i_high;
    int64_t i_low;

    if (half > elements * ((int64_t)1 << 23))
      half = elements * ((int64_t)1 << 23);
    if (half < ((int64_t)1 << 23))
      half = (int64_t)1 << 23;
    first = -((half - centre) >> 24);
    if (first < 0)
      first = 0;
    last = (centre + half) >> 24;
    if (last > elements - 1)
      last = elements - 1;
    if (first > last)
      continue;

    r_first = hbf_hypot_wide(px - fixed->ex[first], pz - fixed->ez[first]);
    r_last = hbf_hypot_wide(px - fixed->ex[last], pz - fixed->ez[last]);
    if (fixed->kind == HBF_KIND_CONVEX)
      near = hbf_hypot_wide(px, pz - fixed->cz) + fixed->cz;
    else if ((fixed->ex[first] <= px && px <= fixed->ex[last]) || (fixed->ex[last] <= px && px <= fixed->ex[first]))
      near = pz - fixed->ez[0];
    else
      near = r_first;
    if (near < 0)
      near = 0;
    r_max = r_first > r_last ? r_first : r_last;
    r_min = r_first < r_last ? r_first : r_last;
    if (near < r_min)
      r_min = near;

    source = hbf_hypot_wide(px - fixed->sx, pz - fixed->sz);
    if (fixed->tx_mode == HBF_TX_PLANE)
      transmit = (int64_t)(((__int128)(px - fixed->tx) * fixed->ts + (__int128)pz * fixed->tc + ((int64_t)1 << 23)) >> 24);
    else if (fixed->tx_mode == HBF_TX_DIVERGING)
      transmit = source - base;
    else if (n < line->focal_sample)
      transmit = base - source;
    else
      transmit = base + source;

    i_high = (transmit + r_max + offset + 256) >> 14;
    i_low = (transmit + r_min + offset - 256) >> 14;
    if (!found || i_high > high)
      high = i_high;
    if (!found || i_low < low)
      low = i_low;
    found = 1;
  }
  return found ? high - low + 8 : -1;
}

static void span_keep(int64_t span, int64_t *largest)
{
  if (span > *largest)
    *largest = span;
}

/* largest span over the checkpoints of one entry, -1 if no checkpoint has a
 * weighted line */
int64_t hbf_span_rule(const hbf_event_t *event)
{
  struct hbf_fixed_event *fixed = calloc(1, sizeof(*fixed));
  int64_t samples = event->samples;
  int64_t largest = -1;
  int64_t n;
  int l;

  if (!fixed)
    abort();
  hbf_fixed_setup(fixed, event, hbf.probe, hbf.apod_elements, hbf.element, hbf.channels);

  for (n = 0; n < samples; n += 256)
    span_keep(span_at(fixed, n), &largest);
  if (samples > 0)
    span_keep(span_at(fixed, samples - 1), &largest);
  if (fixed->lines > 0 && fixed->line[0].ap_half_step > 0) {
    n = hbf_ceil_divide((int64_t)fixed->elements_capped << 23, fixed->line[0].ap_half_step);
    if (n < samples)
      span_keep(span_at(fixed, n), &largest);
  }

  for (l = 0; l < fixed->lines && l < HBF_MAX_LINES; l++) {
    const struct hbf_fixed_line *line = &fixed->line[l];
    int64_t top = (int64_t)(fixed->elements_capped - 1) * ((int64_t)1 << 24);
    int64_t limit = (int64_t)fixed->elements_capped * ((int64_t)1 << 23);
    int64_t intercept[4];
    int64_t slope[4];
    int end;

    /* ends of the growing aperture, then of the limited one */
    intercept[0] = line->ap_center0 * 256;
    intercept[1] = intercept[0];
    intercept[2] = intercept[0] - limit;
    intercept[3] = intercept[0] + limit;
    slope[0] = line->ap_center_step - line->ap_half_step;
    slope[1] = line->ap_center_step + line->ap_half_step;
    slope[2] = line->ap_center_step;
    slope[3] = line->ap_center_step;
    for (end = 0; end < 8; end++) {
      int64_t distance = (end % 2 ? top : 0) - intercept[end / 2];
      int64_t rate = slope[end / 2];

      if (distance == 0 || rate == 0 || (distance > 0) != (rate > 0))
        continue;
      n = llabs(distance) / llabs(rate);
      if (n < samples)
        span_keep(span_at(fixed, n), &largest);
    }
    if (fixed->tx_mode == HBF_TX_FOCUSED && line->focal_sample > 0 && line->focal_sample < samples) {
      span_keep(span_at(fixed, line->focal_sample - 1), &largest);
      span_keep(span_at(fixed, line->focal_sample), &largest);
    }
  }
  free(fixed);
  return largest;
}

int64_t hbf_span_exact(const hbf_event_t *event)
{
  struct hbf_fixed_event *fixed = calloc(1, sizeof(*fixed));
  int64_t span;

  if (!fixed)
    abort();
  hbf_fixed_setup(fixed, event, hbf.probe, hbf.apod_elements, hbf.element, hbf.channels);
  span = hbf_exact_span(fixed, hbf.window, hbf.channels);
  free(fixed);
  return span;
}

int hbf_model_event_span(int entry)
{
  hbf_event_t event;
  struct hbf_check_result result;

  hbf_event_decode(hbf.event_bank[hbf.active_bank ^ 1][entry & (HBF_EVENTS - 1)], &event);
  hbf_check_event(&event, &result);
  return (int)result.span;
}

int hbf_model_event_check(int entry, int *lag, int *room)
{
  hbf_event_t event;
  struct hbf_check_result result;

  hbf_event_decode(hbf.event_bank[hbf.active_bank ^ 1][entry & (HBF_EVENTS - 1)], &event);
  hbf_check_event(&event, &result);
  *lag = (int)result.lag;
  *room = (int)(result.ring_depth - result.lead);
  return (int)result.reason;
}

/* The span and lag rules of one entry as the second walk applies them. The
 * intervals up to a checkpoint n are exactly those of the entry cut to n + 1
 * samples, so the interval at which the walk stops is found by bisection over
 * the checkpoints. stop gets the figures up to and including that interval,
 * and its depth, or the whole entry's when no interval breaks a rule. */
void hbf_check_walk(const hbf_event_t *event, struct hbf_check_result *full, struct hbf_check_result *stop,
                    int64_t *stop_depth)
{
  int64_t points[HBF_CHECK_MAX_POINTS];
  int count;
  int low = 1;
  int high;

  hbf_check_event(event, full);
  *stop = *full;
  *stop_depth = -1;
  if (full->reason == HBF_REASON_NONE)
    return;
  count = hbf_check_points(event, points);
  if (count != full->checkpoints)
    abort();
  high = count - 1;
  if (count <= 1) {
    *stop_depth = 0;
    return;
  }
  while (low < high) {
    int middle = (low + high) / 2;
    hbf_event_t cut = *event;

    cut.samples = (uint32_t)(points[middle] + 1);
    hbf_check_event(&cut, stop);
    if (stop->reason != HBF_REASON_NONE)
      high = middle;
    else
      low = middle + 1;
  }
  {
    hbf_event_t cut = *event;

    cut.samples = (uint32_t)(points[low] + 1);
    hbf_check_event(&cut, stop);
  }
  if (stop->reason == HBF_REASON_NONE)
    abort();
  *stop_depth = points[low];
}

/* checker rules in order of precedence */
static uint32_t check_event(const hbf_event_t *event)
{
  uint32_t per_engine = (event->lines + hbf.engines - 1) / hbf.engines;

  if (event->lines == 0 || event->lines > (uint32_t)(hbf.engines * HBF_SLOTS))
    return HBF_REASON_LINES;
  if (per_engine * event->fs_khz > rate_limit_khz)
    return HBF_REASON_RATE;
  if (event->samples < 1 || event->samples > 16384)
    return HBF_REASON_SAMPLES;
  if (event->fs_khz < 10000 || event->fs_khz > 40000)
    return HBF_REASON_FS;
  if (event->fnum < 16 || event->fnum > 128)
    return HBF_REASON_FNUM;
  if (event->decim < 1 || event->decim > 16)
    return HBF_REASON_DECIM;
  if (event->iq_taps < 1 || event->iq_taps > 64)
    return HBF_REASON_TAPS;
  if (event->tx_mode == 3)
    return HBF_REASON_TX_MODE;
  return HBF_REASON_NONE;
}

/* allocation of the next event, as soon as the block allows it */
static void try_allocate(void)
{
  int new_table = 0;

  if (!hbf.enable || hbf.waiting)
    return;

  /* pending swap at a frame start */
  if (hbf.pending) {
    int at_frame_start = 0;

    if (hbf.table_valid && hbf.active_len > 0)
      at_frame_start = (hbf.event_bank[hbf.active_bank][hbf.pointer][HBF_EVW_FLAGS] & HBF_EV0_FRAME_FIRST) != 0;
    if (!hbf.table_valid || at_frame_start) {
      hbf.active_bank ^= 1;
      hbf.active_len = hbf.pending_len;
      hbf.table_valid = 1;
      hbf.pending = 0;
      hbf.pointer = 0;
      new_table = 1;
    }
  }
  if (!hbf.table_valid || hbf.active_len == 0)
    return;

  hbf_event_decode(hbf.event_bank[hbf.active_bank][hbf.pointer], &hbf.waiting_event);
  hbf.waiting_figures = hbf.figures[hbf.active_bank][hbf.pointer];
  hbf.waiting_seq_index = (int)hbf.pointer;
  hbf.waiting_new_table = new_table;
  hbf.waiting = 1;
  hbf.pointer = (hbf.pointer + 1) % hbf.active_len;
}

static void request_swap(void)
{
  uint32_t length = hbf.seq_len;
  uint32_t entry;

  if (hbf.pending)
    return;

  hbf.swap_index = 0;
  hbf.swap_reason = HBF_REASON_NONE;
  hbf.check_span = 0;
  hbf.check_span_entry = 0;
  hbf.check_span_known = 1;
  if (length == 0 || length > HBF_EVENTS) {
    hbf.swap_reason = HBF_REASON_SEQ_LEN;
  } else {
    uint32_t walked = length;

    for (entry = 0; entry < length; entry++) {
      hbf_event_t event;

      hbf_event_decode(hbf.event_bank[hbf.active_bank ^ 1][entry], &event);
      hbf.swap_reason = check_event(&event);
      if (hbf.swap_reason != HBF_REASON_NONE) {
        hbf.swap_index = entry;
        walked = entry;
        break;
      }
    }

    /* second walk over the entries the first one passed, up to the first
     * interval that breaks the span or lag rule */
    for (entry = 0; entry < walked; entry++) {
      hbf_event_t event;
      struct hbf_check_result full;
      struct hbf_check_result stop;
      int64_t stop_depth;

      hbf_event_decode(hbf.event_bank[hbf.active_bank ^ 1][entry], &event);
      hbf_check_walk(&event, &full, &stop, &stop_depth);
      if (stop.span > (int64_t)hbf.check_span) {
        hbf.check_span = (uint32_t)stop.span;
        hbf.check_span_entry = entry;
      }
      if (full.reason != HBF_REASON_NONE) {
        hbf.swap_reason = full.reason;
        hbf.swap_index = entry;
        break;
      }
      hbf_check_figures(&event, &full, &hbf.figures[hbf.active_bank ^ 1][entry]);
    }
  }

  /* the figures of a refused request are not relied on */
  if (hbf.swap_reason != HBF_REASON_NONE) {
    for (entry = 0; entry < HBF_EVENTS; entry++)
      hbf.figures_valid[hbf.active_bank ^ 1][entry] = 0;
  } else {
    for (entry = 0; entry < length; entry++)
      hbf.figures_valid[hbf.active_bank ^ 1][entry] = 1;
  }

  if (hbf.swap_reason != HBF_REASON_NONE) {
    hbf.swap_result = HBF_SWAP_RESULT_REFUSED;
    hbf.status |= HBF_ST_SWAP_REFUSED;
    return;
  }
  hbf.swap_result = HBF_SWAP_RESULT_ACCEPTED;
  hbf.swap_index = 0;
  hbf.pending = 1;
  hbf.pending_len = length;
  hbf.swap_trigger = -1;
  try_allocate();
}

void hbf_control_reset(void)
{
  int i;

  hbf.enable = 0;
  hbf.status = 0;
  hbf.irq_mask = 0;
  hbf.pattern = 0;
  hbf.timing = HBF_TIMING_RESET;
  hbf.fb_base_lo = 0;
  hbf.fb_base_hi = 0;
  hbf.fb_slot_stride = 0;
  hbf.fb_line_stride = 0;
  hbf.fb_slots = 0;
  hbf.desc_base_lo = 0;
  hbf.desc_base_hi = 0;
  hbf.desc_read_index = 0;
  hbf.seq_len = 0;
  memset(hbf.chan_mask, 0, sizeof(hbf.chan_mask));
  memset(hbf.pattern_chan, 0, sizeof(hbf.pattern_chan));

  /* the copies of the tables that reset, element table and window RAMs keep */
  memset(hbf.offset, 0, sizeof(hbf.offset));
  memset(hbf.interp, 0, sizeof(hbf.interp));
  for (i = 0; i < HBF_PROBES; i++) {
    hbf.probe[i * 4 + HBF_PROBE_KIND] = HBF_KIND_LINEAR;
    hbf.probe[i * 4 + HBF_PROBE_ELEMENTS] = 2;
    hbf.probe[i * 4 + HBF_PROBE_PITCH] = 1;
    hbf.probe[i * 4 + HBF_PROBE_RADIUS] = 0;
    hbf.apod_elements[i] = 0;
  }

  hbf.table_valid = 0;
  hbf.active_bank = 0;
  hbf.active_len = 0;
  hbf.pointer = 0;
  hbf.waiting = 0;
  hbf.pending = 0;
  hbf.swap_result = HBF_SWAP_RESULT_NONE;
  hbf.swap_index = 0;
  hbf.swap_reason = 0;
  hbf.swap_trigger = -1;
  hbf.check_span = 0;
  hbf.check_span_entry = 0;
  hbf.check_span_known = 1;
  hbf.trigger_count = 0;
  hbf.skip_count = 0;

  /* the figure table is undefined after reset, and triggers so far leave
   * the hold-off */
  memset(hbf.figures_valid, 0, sizeof(hbf.figures_valid));
  hbf.figure_index = 0;
  hbf.figure_engine = 0;
  hbf.figure_headroom = 0;
  hbf.figure_terms = 0;
  hbf.figure_reach = 0;
  hbf.figure_known = 1;
  memset(hbf.holdoff, 0, sizeof(hbf.holdoff));
  hbf.holdoff_reported = hbf.last_started;

  hbf.desc_write_index = 0;
  hbf.frame_number = 0;
  hbf.drop_count = 0;
  hbf.frame_count = 0;
  hbf.frame_open = 0;

  for (i = 0; i < HBF_TRIGGER_HISTORY; i++)
    if (hbf.history[i].number >= 0 && hbf.history[i].started && !hbf.history[i].reported)
      hbf.history[i].has_event = 0;
}

/* a trigger edge: bind the waiting event, then allocate the next */
void hbf_control_start(struct hbf_trigger *trigger)
{
  trigger->started = 1;
  trigger->scene = hbf_scene_snapshot();
  trigger->epoch = hbf.epoch;
  trigger->count = hbf.trigger_count++;
  memcpy(trigger->chan_mask, hbf.chan_mask, sizeof(trigger->chan_mask));
  trigger->read_index = hbf.desc_read_index;

  if (!hbf.waiting)
    try_allocate();
  if (!hbf.waiting) {
    trigger->has_event = 0;
    trigger->skipped = 1;
    hbf.skip_count++;
    hbf.status |= HBF_ST_SKIPPED;
    return;
  }

  trigger->has_event = 1;
  trigger->event = hbf.waiting_event;
  trigger->figures = hbf.waiting_figures;
  trigger->seq_index = hbf.waiting_seq_index;
  trigger->new_table = hbf.waiting_new_table;
  hbf.waiting = 0;
  hbf_event_prepare(trigger);
  if (trigger->new_table) {
    hbf.swap_trigger = (int)trigger->count;
    hbf.status |= HBF_ST_SWAP_DONE;
  }
  try_allocate();
}

void hbf_model_trigger_start(int trigger_number)
{
  struct hbf_trigger *trigger = hbf_trigger_find(trigger_number);
  int number;

  if (trigger && trigger->started)
    return;
  for (number = hbf.last_started + 1; number <= trigger_number; number++)
    hbf_control_start(trigger_create(number));
  if (trigger_number > hbf.last_started)
    hbf.last_started = trigger_number;
}

/* figures of the selected entry and copy, from the bank that holds it now */
static void figure_load(void)
{
  int bank = hbf.active_bank ^ ((hbf.figure_index & HBF_FIGURE_INDEX_SHADOW) ? 1 : 0);
  int entry = (int)(hbf.figure_index & HBF_FIGURE_INDEX_ENTRY_MASK);
  const struct hbf_figures *figures = &hbf.figures[bank][entry];

  hbf.figure_known = hbf.figures_valid[bank][entry];
  hbf.figure_engine = (uint32_t)figures->engine & HBF_FIGURE_MAX;
  hbf.figure_headroom = (uint32_t)figures->headroom & HBF_FIGURE_MAX;
  hbf.figure_terms = ((uint32_t)figures->prep << HBF_FIGURE_PREP_SHIFT & HBF_FIGURE_PREP_MASK) |
                     ((uint32_t)figures->change << HBF_FIGURE_CHANGE_SHIFT & HBF_FIGURE_CHANGE_MASK);
  hbf.figure_reach = (uint32_t)figures->reach & HBF_FIGURE_REACH_MASK;
}

/* trigger hold-off */

#define HOLDOFF_GAP_MAX (((int64_t)1 << 26) - 1)
#define HOLDOFF_SKIP_MAX ((int64_t)1 << 25)
#define HOLDOFF_ALLOC 18
#define HOLDOFF_SKIP_PREP 35
#define HOLDOFF_SKIP_FOUND 31

enum holdoff_class { HOLDOFF_NONE, HOLDOFF_BOUND, HOLDOFF_SKIPPED };

static int64_t later(int64_t a, int64_t b)
{
  return a > b ? a : b;
}

static int64_t sooner(int64_t a, int64_t b)
{
  return a < b ? a : b;
}

static int64_t holdoff_gap(const struct hbf_holdoff *state, const struct hbf_trigger *trigger)
{
  int64_t gap;

  if (!state->bound || !trigger->time_known)
    return HOLDOFF_GAP_MAX;
  gap = trigger->time - state->last_time;
  return gap > HOLDOFF_GAP_MAX ? HOLDOFF_GAP_MAX : gap;
}

/* the test of a trigger: 1 if it is skipped, with the delay that binding
 * it would give */
static int holdoff_test(const struct hbf_holdoff *state, const struct hbf_trigger *trigger, int64_t *delay)
{
  int64_t gap = holdoff_gap(state, trigger);
  int64_t engine_rule = state->free_last - gap;
  int64_t prep_rule = later(state->free_before, state->prep_done) + trigger->figures.prep - gap;

  *delay = later(0, later(engine_rule, prep_rule));
  return *delay > trigger->figures.headroom || gap < state->latest_start;
}

/* side 0 takes the least start latency of the trigger, side 1 the most */
static void holdoff_apply(struct hbf_holdoff *state, const struct hbf_trigger *trigger, enum holdoff_class kind,
                          int side)
{
  int64_t gap = holdoff_gap(state, trigger);
  int64_t latency = trigger->latency[side];
  const struct hbf_figures *figures = &trigger->figures;
  struct hbf_holdoff before = *state;
  int64_t delay;

  /* a trigger without a cycle, as in the model's own checks, starts the
   * hold-off afresh */
  if (kind != HOLDOFF_NONE && !trigger->time_known) {
    memset(state, 0, sizeof(*state));
    return;
  }
  if (kind == HOLDOFF_BOUND) {
    holdoff_test(&before, trigger, &delay);
    state->delay = delay;
    state->free_last = delay + figures->engine;
    state->free_before = before.free_last - gap;
    state->prep_done = later(later(before.free_before, before.prep_done) + figures->prep - gap,
                             latency + HOLDOFF_ALLOC);
    state->latest_start = delay + figures->change;
    state->bound = 1;
    state->last_time = trigger->time;
  } else if (kind == HOLDOFF_SKIPPED) {
    int64_t start = sooner(gap + figures->change, HOLDOFF_SKIP_MAX);
    int64_t prep_start = later(before.free_before, before.prep_done);
    int64_t found = gap + latency - HOLDOFF_SKIP_FOUND;
    int64_t prep_end;

    if (prep_start <= found)
      prep_end = prep_start + figures->prep;
    else
      prep_end = later(found + figures->prep, prep_start + HOLDOFF_SKIP_PREP);
    state->free_before = before.free_last;
    state->free_last = later(before.free_last, start);
    state->prep_done = sooner(later(prep_end, gap + latency + HOLDOFF_ALLOC), HOLDOFF_SKIP_MAX);
    state->latest_start = state->free_last;
  }
}

/* Both sides of a trigger whose start latency is known only as a range.
 * The test and the updates never fall as the latency grows, so a skip on
 * the side of the least latency is a skip on both, and a bind on the side
 * of the most is a bind on both. Anything between is open (2), and the
 * design's outcome then decides both sides. */
static void holdoff_class_of(const struct hbf_holdoff state[2], struct hbf_trigger *trigger,
                             enum holdoff_class kind[2])
{
  int64_t delay[2];
  int skip[2];
  int side;

  if (!trigger->has_event) {
    kind[0] = kind[1] = HOLDOFF_NONE;
    return;
  }
  for (side = 0; side < 2; side++)
    skip[side] = trigger->time_known && holdoff_test(&state[side], trigger, &delay[side]);
  if (!trigger->time_known)
    delay[0] = delay[1] = 0;
  trigger->holdoff_skip = skip[0] == skip[1] ? skip[0] : 2;
  trigger->holdoff_delay = skip[1] ? -1 : delay[1];

  /* a trigger with no context is tested alike and always skipped */
  for (side = 0; side < 2; side++) {
    if (trigger->seen && (trigger->seen_flags & (HBF_TRIG_SKIPPED | HBF_TRIG_NO_CONTEXT)))
      kind[side] = HOLDOFF_SKIPPED;
    else if (trigger->seen && trigger->holdoff_skip == 2)
      kind[side] = HOLDOFF_BOUND;
    else
      kind[side] = skip[side] ? HOLDOFF_SKIPPED : HOLDOFF_BOUND;
  }
}

static void holdoff_step(struct hbf_holdoff state[2], struct hbf_trigger *trigger)
{
  enum holdoff_class kind[2];
  int side;

  holdoff_class_of(state, trigger, kind);
  for (side = 0; side < 2; side++)
    holdoff_apply(&state[side], trigger, kind[side], side);
}

/* state before trigger_number, from the reported state through the
 * triggers after it; 0 if a trigger in between has no time yet */
static int holdoff_before(int trigger_number, struct hbf_holdoff state[2])
{
  int number;

  state[0] = hbf.holdoff[0];
  state[1] = hbf.holdoff[1];
  for (number = hbf.holdoff_reported + 1; number < trigger_number; number++) {
    struct hbf_trigger *trigger = hbf_trigger_find(number);

    if (!trigger || !trigger->started || !trigger->time_known)
      return 0;
    holdoff_step(state, trigger);
  }
  return 1;
}

/* predicted skip of a trigger whose time is known: 1 skipped by the
 * hold-off, 0 bound, 2 open within the latency range, -1 if it has no
 * event or is not yet known */
static int holdoff_predict(int trigger_number)
{
  struct hbf_trigger *trigger = hbf_trigger_find(trigger_number);
  struct hbf_holdoff state[2];
  enum holdoff_class kind[2];

  if (trigger_number <= hbf.holdoff_reported)
    return trigger && trigger->has_event ? trigger->holdoff_skip : -1;
  if (!trigger || !trigger->started || !trigger->has_event || !trigger->time_known ||
      !holdoff_before(trigger_number, state))
    return -1;
  holdoff_class_of(state, trigger, kind);
  return trigger->holdoff_skip;
}

/* fold a reported trigger, and any before it, into the reported state */
void hbf_holdoff_report(int trigger_number)
{
  int number;

  for (number = hbf.holdoff_reported + 1; number <= trigger_number; number++) {
    struct hbf_trigger *trigger = hbf_trigger_find(number);

    if (trigger && trigger->started)
      holdoff_step(hbf.holdoff, trigger);
    hbf.holdoff_reported = number;
  }
}

/* D after every trigger whose time is known; known is cleared when the
 * two sides of the latency range give different values */
int64_t hbf_holdoff_delay(int *known)
{
  struct hbf_holdoff state[2];
  int number;

  state[0] = hbf.holdoff[0];
  state[1] = hbf.holdoff[1];
  for (number = hbf.holdoff_reported + 1; number <= hbf.last_started; number++) {
    struct hbf_trigger *trigger = hbf_trigger_find(number);

    if (!trigger || !trigger->started || !trigger->time_known)
      break;
    holdoff_step(state, trigger);
  }
  *known = state[0].delay == state[1].delay;
  return state[1].delay;
}

int hbf_model_trigger_time(int trigger_number, long long cycle)
{
  struct hbf_trigger *trigger;

  hbf_model_trigger_start(trigger_number);
  trigger = hbf_trigger_find(trigger_number);
  if (!trigger || trigger_number <= hbf.holdoff_reported)
    return -1;
  trigger->time = cycle;
  trigger->time_known = 1;
  return holdoff_predict(trigger_number);
}

int hbf_model_trigger_latency(int trigger_number, int least, int most)
{
  struct hbf_trigger *trigger;

  hbf_model_trigger_start(trigger_number);
  trigger = hbf_trigger_find(trigger_number);
  if (!trigger || trigger_number <= hbf.holdoff_reported)
    return -1;
  trigger->latency[0] = least;
  trigger->latency[1] = most > least ? most : least;
  return holdoff_predict(trigger_number);
}

int hbf_model_trigger_seen(int trigger_number, unsigned flags)
{
  struct hbf_trigger *trigger = hbf_trigger_find(trigger_number);

  if (!trigger || !trigger->started)
    return -1;
  if (trigger_number > hbf.holdoff_reported) {
    trigger->seen = 1;
    trigger->seen_flags = flags;
  }
  return holdoff_predict(trigger_number);
}

int hbf_model_trigger_holdoff(int trigger_number)
{
  return holdoff_predict(trigger_number);
}

long long hbf_model_trigger_delay(int trigger_number)
{
  struct hbf_trigger *trigger = hbf_trigger_find(trigger_number);

  if (holdoff_predict(trigger_number) != 0)
    return -1;
  return trigger->holdoff_delay;
}

/* least time of a trigger that the hold-off surely binds, with no delay
 * for HOLDOFF_READY and at its headroom for HOLDOFF_LIMIT, and the latest
 * time at which it is surely skipped for HOLDOFF_SKIP; -1 if any time
 * will do */
enum { HOLDOFF_READY, HOLDOFF_LIMIT, HOLDOFF_SKIP };

static long long holdoff_least(int trigger_number, int kind)
{
  struct hbf_trigger *trigger;
  struct hbf_holdoff state[2];
  const struct hbf_holdoff *side;
  int64_t rules;

  hbf_model_trigger_start(trigger_number);
  trigger = hbf_trigger_find(trigger_number);
  if (!trigger || !trigger->has_event || !holdoff_before(trigger_number, state) || !state[1].bound)
    return -1;
  side = &state[kind == HOLDOFF_SKIP ? 0 : 1];
  rules = later(side->free_last, later(side->free_before, side->prep_done) + trigger->figures.prep);
  if (kind == HOLDOFF_READY)
    return side->last_time + later(0, rules);
  if (kind == HOLDOFF_LIMIT)
    return side->last_time + later(side->latest_start, rules - trigger->figures.headroom);
  return side->last_time + later(side->latest_start, rules - trigger->figures.headroom) - 1;
}

long long hbf_model_trigger_ready(int trigger_number)
{
  return holdoff_least(trigger_number, HOLDOFF_READY);
}

long long hbf_model_trigger_limit(int trigger_number)
{
  return holdoff_least(trigger_number, HOLDOFF_LIMIT);
}

long long hbf_model_trigger_skip_cycle(int trigger_number)
{
  return holdoff_least(trigger_number, HOLDOFF_SKIP);
}

int hbf_model_event_figures(int trigger_number, int *engine, int *headroom, int *prep, int *change)
{
  struct hbf_trigger *trigger = hbf_trigger_find(trigger_number);

  *engine = 0;
  *headroom = 0;
  *prep = 0;
  *change = 0;
  if (!trigger || !trigger->started || !trigger->has_event)
    return 0;
  *engine = (int)trigger->figures.engine;
  *headroom = (int)trigger->figures.headroom;
  *prep = (int)trigger->figures.prep;
  *change = (int)trigger->figures.change;
  return 1;
}

int hbf_model_event_reach(int trigger_number)
{
  struct hbf_trigger *trigger = hbf_trigger_find(trigger_number);

  if (!trigger || !trigger->started || !trigger->has_event)
    return -1;
  return (int)trigger->figures.reach;
}

/* register map */
static int table_word(unsigned addr, unsigned base, unsigned words, unsigned *index)
{
  if (addr < base || addr >= base + 4 * words)
    return 0;
  *index = (addr - base) / 4;
  return 1;
}

/* two interpolator sets of 136 words at a stride of 256 words */
static int interp_word(unsigned addr, unsigned *index)
{
  if (!table_word(addr, HBF_TBL_INTERP_BASE, HBF_TBL_INTERP_SETS * HBF_TBL_INTERP_SET_STRIDE, index))
    return 0;
  return *index % HBF_TBL_INTERP_SET_STRIDE < HBF_TBL_INTERP_SET_WORDS;
}

static int event_window(unsigned addr)
{
  return addr >= HBF_EVT_BASE && addr < HBF_EVT_BASE + 4 * HBF_EVT_ENTRIES * HBF_EVT_WORDS;
}

static uint32_t channel_bits(int word)
{
  int channels = hbf.channels - 32 * word;

  if (channels >= 32)
    return 0xffffffffu;
  if (channels <= 0)
    return 0;
  return (1u << channels) - 1;
}

static int register_mapped(unsigned addr)
{
  unsigned index;

  switch (addr) {
  case HBF_ID: case HBF_VERSION: case HBF_CONFIG: case HBF_CTRL: case HBF_STATUS:
  case HBF_IRQ_MASK: case HBF_PATTERN: case HBF_TIMING: case HBF_FB_BASE_LO:
  case HBF_FB_BASE_HI: case HBF_FB_SLOT_STRIDE: case HBF_FB_LINE_STRIDE: case HBF_FB_SLOTS:
  case HBF_DESC_BASE_LO: case HBF_DESC_BASE_HI: case HBF_DESC_READ_INDEX:
  case HBF_DESC_WRITE_INDEX: case HBF_SEQ_LEN: case HBF_SEQ_STATUS: case HBF_SWAP_STATUS:
  case HBF_SWAP_TRIGGER: case HBF_TRIGGER_COUNT: case HBF_SKIP_COUNT: case HBF_DROP_COUNT:
  case HBF_FRAME_COUNT: case HBF_CTX_STATE: case HBF_ENGINE_STATE: case HBF_CHECK_SPAN:
  case HBF_HOLD_DELAY: case HBF_FIGURE_INDEX: case HBF_FIGURE_ENGINE: case HBF_FIGURE_HEADROOM:
  case HBF_FIGURE_TERMS: case HBF_FIGURE_REACH:
    return 1;
  default:
    break;
  }
  if (addr >= HBF_CHAN_MASK(0) && addr < HBF_CHAN_MASK(4))
    return 1;
  if (addr >= HBF_PATTERN_CHAN(0) && addr < HBF_PATTERN_CHAN(4))
    return 1;
  if (interp_word(addr, &index) ||
      table_word(addr, HBF_TBL_WINDOW_BASE, HBF_TBL_WINDOW_WORDS, &index) ||
      table_word(addr, HBF_TBL_OFFSET_BASE, hbf.channels, &index) ||
      table_word(addr, HBF_TBL_PROBE_BASE, HBF_TBL_PROBE_WORDS, &index) ||
      table_word(addr, HBF_TBL_IQ_BASE, HBF_TBL_IQ_WORDS, &index) ||
      table_word(addr, HBF_TBL_ELEMENT_BASE, HBF_TBL_ELEMENT_WORDS, &index))
    return 1;
  return event_window(addr);
}

int hbf_model_reg_okay(unsigned addr, int is_write)
{
  (void)is_write;
  addr &= 0xfffcu;
  if (!register_mapped(addr))
    return 0;
  if (event_window(addr) && hbf.pending)
    return 0;
  return 1;
}

void hbf_model_reg_write(unsigned addr, unsigned data)
{
  unsigned index;

  addr &= 0xfffcu;
  if (!hbf_model_reg_okay(addr, 1))
    return;

  if (event_window(addr)) {
    index = (addr - HBF_EVT_BASE) / 4;
    hbf.event_bank[hbf.active_bank ^ 1][index / HBF_EVT_WORDS][index % HBF_EVT_WORDS] = data;
    return;
  }
  if (interp_word(addr, &index)) {
    hbf.interp[index / HBF_TBL_INTERP_SET_STRIDE][index % HBF_TBL_INTERP_SET_STRIDE / HBF_TAPS][index % HBF_TAPS] =
        (int16_t)(data & 0xffffu);
    return;
  }
  if (table_word(addr, HBF_TBL_WINDOW_BASE, HBF_TBL_WINDOW_WORDS, &index)) {
    hbf.window[index] = (uint16_t)(data & 0xffffu);
    return;
  }
  if (table_word(addr, HBF_TBL_OFFSET_BASE, hbf.channels, &index)) {
    hbf.offset[index] = (int16_t)hbf_sign_extend(data, HBF_SAMPLE_BITS);
    return;
  }
  if (table_word(addr, HBF_TBL_PROBE_BASE, HBF_TBL_PROBE_WORDS, &index)) {
    hbf.probe[index] = data;
    if (index % 4 == HBF_PROBE_ELEMENTS)
      hbf.apod_elements[index / 4] = data;
    return;
  }
  if (table_word(addr, HBF_TBL_IQ_BASE, HBF_TBL_IQ_WORDS, &index)) {
    hbf.iq[index] = (int16_t)(data & 0xffffu);
    return;
  }
  if (table_word(addr, HBF_TBL_ELEMENT_BASE, HBF_TBL_ELEMENT_WORDS, &index)) {
    hbf.element[index] = data;
    return;
  }
  if (addr >= HBF_CHAN_MASK(0) && addr < HBF_CHAN_MASK(4)) {
    index = (addr - HBF_CHAN_MASK(0)) / 4;
    hbf.chan_mask[index] = data & channel_bits((int)index);
    return;
  }
  if (addr >= HBF_PATTERN_CHAN(0) && addr < HBF_PATTERN_CHAN(4)) {
    hbf.pattern_chan[(addr - HBF_PATTERN_CHAN(0)) / 4] &= ~data;
    return;
  }

  switch (addr) {
  case HBF_CTRL:
    hbf.enable = data & HBF_CTRL_ENABLE;
    if (data & HBF_CTRL_SWAP)
      request_swap();
    try_allocate();
    break;
  case HBF_STATUS:
    hbf.status &= ~data;
    break;
  case HBF_IRQ_MASK:
    hbf.irq_mask = data & HBF_ST_ALL;
    break;
  case HBF_PATTERN:
    hbf.pattern = data & (HBF_PATTERN_MODE_MASK | HBF_PATTERN_WORD_MASK);
    break;
  case HBF_TIMING:
    hbf.timing = data & (HBF_TIMING_GATHER_MASK | HBF_TIMING_LOSS_MASK);
    break;
  case HBF_FB_BASE_LO:
    hbf.fb_base_lo = data;
    break;
  case HBF_FB_BASE_HI:
    hbf.fb_base_hi = data & HBF_ADDR_HI_MASK;
    break;
  case HBF_FB_SLOT_STRIDE:
    hbf.fb_slot_stride = data;
    break;
  case HBF_FB_LINE_STRIDE:
    hbf.fb_line_stride = data & HBF_FB_LINE_STRIDE_MASK;
    break;
  case HBF_FB_SLOTS:
    hbf.fb_slots = data & HBF_FB_SLOTS_MASK;
    break;
  case HBF_DESC_BASE_LO:
    hbf.desc_base_lo = data;
    break;
  case HBF_DESC_BASE_HI:
    hbf.desc_base_hi = data & HBF_ADDR_HI_MASK;
    break;
  case HBF_DESC_READ_INDEX:
    hbf.desc_read_index = data & HBF_DESC_INDEX_MASK;
    break;
  case HBF_SEQ_LEN:
    hbf.seq_len = data & HBF_SEQ_LEN_MASK;
    break;
  case HBF_FIGURE_INDEX:
    hbf.figure_index = data & (HBF_FIGURE_INDEX_ENTRY_MASK | HBF_FIGURE_INDEX_SHADOW);
    figure_load();
    break;
  default:
    break;
  }
}

void hbf_model_reg_read(unsigned addr, unsigned *data, unsigned *mask)
{
  unsigned index;
  int known;

  addr &= 0xfffcu;
  *data = 0;
  *mask = 0xffffffffu;
  if (!hbf_model_reg_okay(addr, 0)) {
    if (event_window(addr))
      *mask = 0;
    return;
  }

  if (event_window(addr)) {
    index = (addr - HBF_EVT_BASE) / 4;
    *data = hbf.event_bank[hbf.active_bank ^ 1][index / HBF_EVT_WORDS][index % HBF_EVT_WORDS];
    return;
  }
  if (addr >= HBF_CHAN_MASK(0) && addr < HBF_CHAN_MASK(4)) {
    *data = hbf.chan_mask[(addr - HBF_CHAN_MASK(0)) / 4];
    return;
  }
  if (addr >= HBF_PATTERN_CHAN(0) && addr < HBF_PATTERN_CHAN(4)) {
    *data = hbf.pattern_chan[(addr - HBF_PATTERN_CHAN(0)) / 4];
    *mask = 0;
    return;
  }
  if (addr >= HBF_TBL_INTERP_BASE)
    return;

  /* timing-dependent state is left out of the mask */
  switch (addr) {
  case HBF_ID:
    *data = HBF_ID_VALUE;
    break;
  case HBF_VERSION:
    *data = HBF_VERSION_VALUE;
    break;
  case HBF_CONFIG:
    *data = (uint32_t)hbf.groups | (uint32_t)hbf.engines << 8 | HBF_SLOTS << 16 | HBF_CONTEXTS << 24;
    break;
  case HBF_CTRL:
    *data = hbf.enable;
    break;
  case HBF_STATUS:
    *data = hbf.status;
    *mask = HBF_ST_ALL & ~HBF_ST_PATTERN_ERROR;
    break;
  case HBF_IRQ_MASK:
    *data = hbf.irq_mask;
    break;
  case HBF_PATTERN:
    *data = hbf.pattern;
    break;
  case HBF_TIMING:
    *data = hbf.timing;
    break;
  case HBF_FB_BASE_LO:
    *data = hbf.fb_base_lo;
    break;
  case HBF_FB_BASE_HI:
    *data = hbf.fb_base_hi;
    break;
  case HBF_FB_SLOT_STRIDE:
    *data = hbf.fb_slot_stride;
    break;
  case HBF_FB_LINE_STRIDE:
    *data = hbf.fb_line_stride;
    break;
  case HBF_FB_SLOTS:
    *data = hbf.fb_slots;
    break;
  case HBF_DESC_BASE_LO:
    *data = hbf.desc_base_lo;
    break;
  case HBF_DESC_BASE_HI:
    *data = hbf.desc_base_hi;
    break;
  case HBF_DESC_READ_INDEX:
    *data = hbf.desc_read_index;
    break;
  case HBF_DESC_WRITE_INDEX:
    *data = hbf.desc_write_index;
    break;
  case HBF_SEQ_LEN:
    *data = hbf.seq_len;
    break;
  case HBF_SEQ_STATUS:
    *data = hbf.active_len | hbf.pointer << HBF_SEQ_ST_PTR_SHIFT |
            (hbf.table_valid ? HBF_SEQ_ST_VALID : 0) | (hbf.active_bank ? HBF_SEQ_ST_BANK : 0);
    *mask = ~HBF_SEQ_ST_STAGED;
    break;
  case HBF_SWAP_STATUS:
    *data = (hbf.pending ? HBF_SWAP_ST_PENDING : 0) | (uint32_t)hbf.swap_result << HBF_SWAP_ST_RESULT_SHIFT |
            hbf.swap_index << HBF_SWAP_ST_INDEX_SHIFT | hbf.swap_reason << HBF_SWAP_ST_REASON_SHIFT;
    /* checking lasts for the walk and pending until an allocation that waits
     * for a free context, so both follow the block's timing */
    *mask = ~(HBF_SWAP_ST_CHECKING | HBF_SWAP_ST_PENDING);
    break;
  case HBF_SWAP_TRIGGER:
    *data = hbf.swap_trigger < 0 ? 0 : (uint32_t)hbf.swap_trigger;
    if (hbf.swap_trigger < 0)
      *mask = 0;
    break;
  case HBF_CHECK_SPAN:
    *data = (hbf.check_span > SPAN_SATURATE ? SPAN_SATURATE : hbf.check_span) | hbf.check_span_entry << 16;
    if (!hbf.check_span_known)
      *mask = 0;
    break;
  case HBF_TRIGGER_COUNT:
    *data = hbf.trigger_count;
    break;
  case HBF_SKIP_COUNT:
    *data = hbf.skip_count;
    break;
  case HBF_DROP_COUNT:
    *data = hbf.drop_count;
    break;
  case HBF_FRAME_COUNT:
    *data = hbf.frame_count;
    break;
  case HBF_HOLD_DELAY:
    *data = (uint32_t)hbf_holdoff_delay(&known) & HBF_HOLD_DELAY_MASK;
    if (!known)
      *mask = 0;
    break;
  case HBF_FIGURE_INDEX:
    *data = hbf.figure_index;
    break;
  case HBF_FIGURE_ENGINE:
    *data = hbf.figure_engine;
    if (!hbf.figure_known)
      *mask = 0;
    break;
  case HBF_FIGURE_HEADROOM:
    *data = hbf.figure_headroom;
    if (!hbf.figure_known)
      *mask = 0;
    break;
  case HBF_FIGURE_TERMS:
    *data = hbf.figure_terms;
    if (!hbf.figure_known)
      *mask = 0;
    break;
  case HBF_FIGURE_REACH:
    *data = hbf.figure_reach;
    if (!hbf.figure_known)
      *mask = 0;
    break;
  default:
    *mask = 0;
    break;
  }
}

int hbf_model_swap_result(unsigned *event_index, unsigned *reason)
{
  *event_index = hbf.swap_index;
  *reason = hbf.swap_reason;
  if (hbf.swap_result == HBF_SWAP_RESULT_NONE)
    return -1;
  return hbf.swap_result == HBF_SWAP_RESULT_ACCEPTED;
}

int hbf_model_swap_trigger(void)
{
  return hbf.swap_trigger;
}

int hbf_model_swap_applied(int trigger_number)
{
  return hbf.swap_trigger >= 0 && (uint32_t)trigger_number == (uint32_t)hbf.swap_trigger;
}

int hbf_model_irq(void)
{
  return (hbf.status & hbf.irq_mask) != 0;
}
