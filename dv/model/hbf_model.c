#include <stdlib.h>
#include <string.h>

#include "hbf_model_core.h"

static int reset_epoch;

/* the last row of both interpolator sets resets to the one-sample delay, an
 * impulse in tap 4, and rows 0 to 15 to zero */
static void interp_reset(void)
{
  int set;

  for (set = 0; set < HBF_INTERP_SETS; set++)
    hbf.interp[set][HBF_PHASES][HBF_WINDOW_PRE + 1] = 16384;
}

void hbf_model_init(int groups, int engines, int bank_words)
{
  int i;

  for (i = 0; i < HBF_TRIGGER_HISTORY; i++)
    hbf_event_trim(&hbf.history[i]);
  memset(&hbf, 0, sizeof(hbf));
  for (i = 0; i < HBF_TRIGGER_HISTORY; i++)
    hbf.history[i].number = -1;
  hbf.groups = groups > 0 && groups <= 8 ? groups : 8;
  hbf.engines = engines > 0 && engines <= hbf.groups ? engines : hbf.groups;
  hbf.bank_words = bank_words > 0 ? bank_words : 256;
  hbf.channels = hbf.groups * HBF_LANES;
  hbf.last_started = -1;
  hbf_control_reset();
  interp_reset();
  hbf_memory_reset();
  hbf_scene_release();
  hbf_scene_state.kind = HBF_SCENE_NONE;
  hbf_scene_state.amplitude = 2000;
  hbf_scene_state.noise_rms = 0;
  hbf_scene_state.centre_khz = 0;
  hbf_scene_state.bandwidth_percent = 60;
  hbf_scene_state.peak_limit = 0;
  reset_epoch++;
  hbf.epoch = reset_epoch;
}

void hbf_model_core_reset(void)
{
  hbf_control_reset();
  interp_reset();
  reset_epoch++;
  hbf.epoch = reset_epoch;
}

void hbf_model_scene(int kind, unsigned seed)
{
  hbf_scene_build(kind, seed);
}

void hbf_model_scene_level(int amplitude, int noise_rms)
{
  hbf_scene_state.amplitude = amplitude;
  hbf_scene_state.noise_rms = noise_rms;
  hbf_scene_state.generation++;
}

void hbf_model_scene_peak_limit(int codes)
{
  hbf_scene_state.peak_limit = codes;
  hbf_scene_state.generation++;
}

void hbf_model_scene_pulse(int centre_khz, int bandwidth_percent)
{
  hbf_scene_state.centre_khz = centre_khz;
  hbf_scene_state.bandwidth_percent = bandwidth_percent;
  hbf_scene_state.generation++;
}

static struct hbf_trigger *started(int trigger_number)
{
  struct hbf_trigger *trigger = hbf_trigger_find(trigger_number);

  if (!trigger && trigger_number > hbf.last_started) {
    hbf_model_trigger_start(trigger_number);
    trigger = hbf_trigger_find(trigger_number);
  }
  return trigger;
}

int hbf_model_adc(int trigger_number, int channel, int k)
{
  struct hbf_trigger *trigger;

  if (channel < 0 || channel >= hbf.channels)
    return 0;

  /* samples before an edge that has not come yet start nothing */
  trigger = hbf_trigger_find(trigger_number);
  if (!trigger && k < 0)
    return hbf_noise_sample(hbf_scene_snapshot(), trigger_number, channel, k);

  trigger = started(trigger_number);
  return trigger ? hbf_adc_sample(trigger, channel, k) : 0;
}

int hbf_model_event_index(int trigger_number)
{
  struct hbf_trigger *trigger = started(trigger_number);

  return trigger && trigger->has_event ? trigger->seq_index : -1;
}

int hbf_model_event_fs_khz(int trigger_number)
{
  struct hbf_trigger *trigger = started(trigger_number);

  return trigger && trigger->has_event ? (int)trigger->event.fs_khz : 0;
}

int hbf_model_event_rows(int trigger_number)
{
  struct hbf_trigger *trigger = started(trigger_number);

  return trigger ? hbf_event_rows(trigger) : 0;
}

int hbf_model_event_spacing(int trigger_number)
{
  struct hbf_trigger *trigger = started(trigger_number);
  int rows;
  int engine;

  if (!trigger || !trigger->has_event)
    return 0;
  rows = hbf_event_rows(trigger);
  engine = (int)trigger->figures.spacing_periods + HBF_EVENT_CHANGE_PERIODS;
  return rows > engine ? rows : engine;
}

int hbf_model_event_lines(int trigger_number)
{
  struct hbf_trigger *trigger = started(trigger_number);

  return trigger && trigger->has_event ? (int)trigger->event.lines : 0;
}

/* Channels from the probe's element count up are seeded from element-table
   words that no test writes, so their delays are not predicted. */
int hbf_model_event_elements(int trigger_number)
{
  struct hbf_trigger *trigger = started(trigger_number);
  int elements;

  if (!trigger || !trigger->has_event)
    return 0;
  elements = trigger->fixed.element_count;
  return elements < trigger->geometry.elements ? elements : trigger->geometry.elements;
}

void hbf_model_port_lost(int trigger_number, int port, int row)
{
  struct hbf_trigger *trigger = started(trigger_number);

  if (!trigger || port < 0 || port >= 8)
    return;
  if (row < 0) {
    trigger->samples_unknown = 1;
    row = 0;
  }
  if (trigger->lost_row[port] < 0 || row < trigger->lost_row[port])
    trigger->lost_row[port] = row;
}

void hbf_model_axi_error(int trigger_number, int is_write, unsigned long long addr)
{
  if (hbf.error_count >= HBF_MAX_AXI_ERRORS)
    return;
  hbf.error_from[hbf.error_count] = trigger_number;
  hbf.error_write[hbf.error_count] = is_write != 0;
  hbf.error_addr[hbf.error_count] = addr & ~(unsigned long long)63;
  hbf.error_count++;
}

void hbf_model_axi_error_clear(void)
{
  hbf.error_count = 0;
}

void hbf_model_trigger(int trigger_number, int data_end_rows, unsigned missing_ports, unsigned flags)
{
  struct hbf_trigger *trigger = started(trigger_number);
  struct hbf_trigger *old;
  int port;

  if (!trigger || trigger->reported)
    return;
  trigger->reported = 1;
  trigger->data_end = data_end_rows;
  trigger->missing_ports = missing_ports;

  /* the hold-off decides its own skips, the design's outcome the others */
  trigger->seen = 1;
  trigger->seen_flags = flags;
  hbf_holdoff_report(trigger_number);
  if (trigger->has_event && trigger->holdoff_skip == 1 && !(flags & HBF_TRIG_NO_CONTEXT))
    flags |= HBF_TRIG_SKIPPED;

  /* status causes of the trigger */
  if (flags & HBF_TRIG_NO_CONTEXT)
    flags |= HBF_TRIG_SKIPPED;
  trigger->flags = flags;
  if (flags & HBF_TRIG_SKIPPED) {
    if (!trigger->skipped) {
      hbf.skip_count++;
      trigger->skipped = 1;
    }
    hbf.status |= HBF_ST_SKIPPED;
  }
  if (flags & HBF_TRIG_REALIGNED)
    hbf.status |= HBF_ST_REALIGNED;
  for (port = 0; port < hbf.groups; port++) {
    if (trigger->lost_row[port] >= 0)
      hbf.status |= HBF_ST_PORT_LOST;
    if ((missing_ports & (1u << port)) && ((trigger->chan_mask[port / 2] >> (16 * (port % 2))) & 0xffffu) != 0xffffu)
      hbf.status |= HBF_ST_PORT_MISSING;
  }

  if (trigger->has_event) {
    hbf_event_run(trigger);
    if (!(flags & HBF_TRIG_NO_CONTEXT))
      hbf_output_event(trigger);
  }

  old = hbf_trigger_find(trigger_number - HBF_TRIGGER_KEEP);
  if (old)
    hbf_event_trim(old);
}

void hbf_model_mem_write(unsigned long long addr, unsigned data)
{
  hbf_memory_preload(addr, data);
}

unsigned hbf_model_mem_read(unsigned long long addr)
{
  return hbf_memory_read(addr);
}

int hbf_model_expect_count(void)
{
  return hbf_memory_expect_count();
}

void hbf_model_expect_get(int i, unsigned long long *addr, unsigned *data, unsigned *mask)
{
  uint64_t word_addr;
  uint32_t word_data;
  uint32_t word_mask;

  hbf_memory_expect_get(i, &word_addr, &word_data, &word_mask);
  *addr = word_addr;
  *data = word_data;
  *mask = word_mask;
}

void hbf_model_expect_clear(void)
{
  hbf_memory_expect_clear();
}

int hbf_model_frames_dropped(void)
{
  return (int)hbf.drop_count;
}

int hbf_model_descriptors_written(void)
{
  return (int)hbf.frame_count;
}

static struct hbf_trigger *computed(int trigger_number, int line)
{
  struct hbf_trigger *trigger = hbf_trigger_find(trigger_number);

  if (!trigger || !trigger->computed || line < 0 || line >= trigger->lines)
    return NULL;
  return trigger;
}

int hbf_model_line_length(int trigger_number, int line)
{
  struct hbf_trigger *trigger = computed(trigger_number, line);

  return trigger ? trigger->length[line] : 0;
}

unsigned hbf_model_line_flags(int trigger_number, int line)
{
  struct hbf_trigger *trigger = computed(trigger_number, line);

  return trigger ? trigger->line_flags[line] : 0;
}

unsigned hbf_model_line_flags_open(int trigger_number, int line)
{
  struct hbf_trigger *trigger = computed(trigger_number, line);

  return trigger ? trigger->line_flag_uncertain[line] : 0;
}

int hbf_model_line_sample(int trigger_number, int line, int sample, int *i_value, int *q_value)
{
  struct hbf_trigger *trigger = computed(trigger_number, line);

  *i_value = 0;
  *q_value = 0;
  if (!trigger || sample < 0 || sample >= trigger->length[line])
    return 0;
  if (trigger->event.out_iq) {
    *i_value = trigger->out_i[line][sample];
    *q_value = trigger->out_q[line][sample];
  } else {
    *i_value = trigger->rf[line][sample];
  }
  return 1;
}

static struct hbf_trigger *with_event(int trigger_number, int line, int channel)
{
  struct hbf_trigger *trigger = started(trigger_number);

  if (!trigger || !trigger->has_event || line < 0 || line >= HBF_MAX_LINES || channel < 0 || channel >= hbf.channels)
    return NULL;
  return trigger;
}

int hbf_model_delay_fixed(int trigger_number, int line, int channel, int depth)
{
  struct hbf_trigger *trigger = with_event(trigger_number, line, channel);
  const struct hbf_fixed_event *fixed;
  const struct hbf_fixed_line *setup;
  struct hbf_track source;
  struct hbf_track track;

  if (!trigger)
    return 0;
  fixed = &trigger->fixed;
  setup = &fixed->line[line];
  hbf_track_at(setup, depth, fixed->sx, fixed->sz, 0, 0, &source);
  hbf_track_at(setup, depth, fixed->ex[channel], fixed->ez[channel], fixed->nx[channel], fixed->nz[channel], &track);
  return (int)hbf_applied_delay(fixed, hbf_transmit(fixed, setup, depth, &source), track.distance);
}

int hbf_model_line_setup(int trigger_number, int line, int field)
{
  struct hbf_trigger *trigger = with_event(trigger_number, line, 0);
  const struct hbf_fixed_line *setup;
  int64_t first_bound;
  int64_t focal_jump;
  int64_t entry_step;

  if (!trigger)
    return 0;
  setup = &trigger->fixed.line[line];
  hbf_setup_bounds(&trigger->fixed, line, &first_bound, &focal_jump, &entry_step);
  switch (field) {
  case HBF_SETUP_DIFF2:
    return (int)setup->diff2;
  case HBF_SETUP_FIRST_BOUND:
    return (int)first_bound;
  case HBF_SETUP_FOCAL_SAMPLE:
    return (int)setup->focal_sample;
  case HBF_SETUP_FOCAL_JUMP:
    return (int)focal_jump;
  case HBF_SETUP_ENTRY_STEP:
    return (int)entry_step;
  case HBF_SETUP_AP_CENTER0:
    return (int)setup->ap_center0;
  case HBF_SETUP_AP_CENTER_STEP:
    return (int)setup->ap_center_step;
  case HBF_SETUP_AP_HALF_STEP:
    return (int)setup->ap_half_step;
  default:
    return 0;
  }
}

double hbf_model_delay_exact(int trigger_number, int line, int channel, int depth)
{
  struct hbf_trigger *trigger = with_event(trigger_number, line, channel);

  return trigger ? hbf_geometry_line_delay(&trigger->geometry, line, depth, channel) : 0.0;
}

int hbf_model_weight(int trigger_number, int line, int channel, int depth)
{
  struct hbf_trigger *trigger = with_event(trigger_number, line, channel);
  const struct hbf_fixed_event *fixed;
  struct hbf_track track;

  if (!trigger)
    return 0;
  fixed = &trigger->fixed;
  hbf_track_at(&fixed->line[line], depth, fixed->ex[channel], fixed->ez[channel], fixed->nx[channel], fixed->nz[channel], &track);
  return hbf_weight(fixed, &fixed->line[line], trigger->window, depth, channel, hbf_direction_ok(fixed, &track));
}

double hbf_model_accuracy_db(int trigger_number, int first_depth, int depth_count)
{
  struct hbf_trigger *trigger = hbf_trigger_find(trigger_number);

  return trigger ? hbf_event_accuracy(trigger, first_depth, depth_count) : -1.0;
}

int hbf_model_accuracy_parts(int trigger_number, int first_depth, int depth_count, double *peak, double *rms,
                             double *total, double *delay_step, double *interpolator, double *fixed_point)
{
  struct hbf_trigger *trigger = hbf_trigger_find(trigger_number);
  double parts[6] = {-1.0, -1.0, -1.0, -1.0, 0.0, 0.0};
  int found = trigger ? hbf_event_accuracy_parts(trigger, first_depth, depth_count, parts) : 0;

  *peak = parts[5];
  *rms = parts[4];
  *total = parts[0];
  *delay_step = parts[1];
  *interpolator = parts[2];
  *fixed_point = parts[3];
  return found;
}

int hbf_model_delay_parts(int trigger_number, int first_depth, int depth_count, double *figures)
{
  struct hbf_trigger *trigger = hbf_trigger_find(trigger_number);

  return trigger ? hbf_event_delay_parts(trigger, first_depth, depth_count, figures) : 0;
}

int hbf_model_accuracy_early(int trigger_number)
{
  struct hbf_trigger *trigger = hbf_trigger_find(trigger_number);

  return trigger && trigger->computed ? trigger->early_samples : -1;
}

double hbf_model_delay_error_max(int trigger_number)
{
  struct hbf_trigger *trigger = started(trigger_number);

  return trigger ? hbf_event_delay_error(trigger) : -1.0;
}
