#include <math.h>
#include <stdint.h>
#include <stdlib.h>
#include <string.h>

#include "hbf_model_core.h"

/* tables and geometry an event takes when it is bound */
void hbf_event_prepare(struct hbf_trigger *trigger)
{
  const hbf_event_t *event = &trigger->event;
  int tap;

  memcpy(trigger->interp, hbf.interp[event->interp_set & 1], sizeof(trigger->interp));
  memcpy(trigger->window, hbf.window, sizeof(trigger->window));
  memcpy(trigger->offset, hbf.offset, sizeof(trigger->offset));
  trigger->iq.decim = (int)event->decim;
  trigger->iq.taps = (int)event->iq_taps;
  trigger->iq.shift = (int)event->iq_shift;
  trigger->iq.nco_step = event->nco_step;
  for (tap = 0; tap < HBF_IQ_TAPS; tap++)
    trigger->iq.coef[tap] = hbf.iq[(event->iq_set & 3) * HBF_IQ_TAPS + tap];

  hbf_fixed_setup(&trigger->fixed, event, hbf.probe, hbf.apod_elements, hbf.element, hbf.channels);
  hbf_geometry_setup(&trigger->geometry, event, hbf.probe, hbf.element, hbf.channels);
  trigger->rows_needed = -1;
}

static double centre_frequency(const struct hbf_trigger *trigger)
{
  const hbf_event_t *event = &trigger->event;

  if (trigger->scene->centre_khz > 0)
    return trigger->scene->centre_khz * 1e3;
  if (event->out_iq)
    return event->nco_step * ldexp(1.0, -32) * event->fs_khz * 1e3;
  return event->fs_khz * 1e3 / 8.0;
}

static void exact_rows_ready(struct hbf_trigger *trigger);

static void echo_ready(struct hbf_trigger *trigger)
{
  int limit = trigger->scene->peak_limit;

  if (trigger->echo_ready)
    return;
  trigger->geometry.centre_hz = centre_frequency(trigger);
  hbf_echo_prepare(&trigger->echo, &trigger->geometry, trigger->scene);
  trigger->echo_ready = 1;

  /* the echo is linear in its scale, so the rendered rows scale with it */
  if (limit > 0 && trigger->has_event) {
    exact_rows_ready(trigger);
    if (trigger->exact_peak > limit) {
      double factor = limit / trigger->exact_peak;
      size_t k;

      trigger->echo.scale *= factor;
      for (k = 0; k < (size_t)trigger->exact_count * hbf.channels; k++)
        trigger->exact_rows[k] *= factor;
      trigger->exact_peak *= factor;
    }
  }
}

int hbf_noise_sample(const struct hbf_scene *scene, int trigger, int channel, int k)
{
  double noise = scene->noise_rms ? scene->noise_rms * hbf_noise(scene->seed, trigger, channel, k) : 0.0;

  return (int)hbf_saturate(lround(noise), HBF_SAMPLE_BITS);
}

/* rendered samples of every channel over the rows that carry echoes */
static void adc_ready(struct hbf_trigger *trigger)
{
  const struct hbf_echo *echo;
  double first = 0.0;
  double last = 0.0;
  int channel;
  int i;

  if (trigger->adc || trigger->adc_rows < 0)
    return;
  trigger->adc_rows = -1;
  if (!trigger->has_event || !hbf_scene_has_echo(trigger->scene))
    return;

  echo_ready(trigger);
  echo = &trigger->echo;
  for (channel = 0; channel < trigger->geometry.elements; channel++) {
    for (i = 0; i < echo->count; i++) {
      double arrival = echo->arrival[channel][2 * i];

      if (arrival - echo->support < first)
        first = arrival - echo->support;
      if (arrival + echo->support > last)
        last = arrival + echo->support;
    }
  }
  if (first < -8192)
    first = -8192;
  if (last > hbf_event_rows(trigger) + 64)
    last = hbf_event_rows(trigger) + 64;
  if (last < first)
    last = first;
  trigger->adc_first = (int)floor(first);
  trigger->adc_rows = (int)ceil(last) + 1 - trigger->adc_first;
  trigger->adc = malloc((size_t)trigger->adc_rows * trigger->geometry.elements * sizeof(int16_t));
  hbf_echo_render(echo, trigger->number, trigger->adc_first, trigger->adc_rows, trigger->adc);
}

/* rows outside the rendered span are evaluated one by one */
int hbf_adc_sample(struct hbf_trigger *trigger, int channel, int k)
{
  const struct hbf_scene *scene = trigger->scene;
  double value;

  adc_ready(trigger);
  if (trigger->adc && k >= trigger->adc_first && k < trigger->adc_first + trigger->adc_rows)
    return trigger->adc[channel * trigger->adc_rows + (k - trigger->adc_first)];
  if (!trigger->has_event || !hbf_scene_has_echo(scene))
    return hbf_noise_sample(scene, trigger->number, channel, k);

  echo_ready(trigger);
  value = hbf_echo_exact(&trigger->echo, channel, k);
  if (scene->noise_rms)
    value += scene->noise_rms * hbf_noise(scene->seed, trigger->number, channel, k);
  return (int)hbf_saturate(lround(value), HBF_SAMPLE_BITS);
}

/* where a row before a trigger's base comes from: 1 known, 0 not known
 * because an earlier gap was not reported, -1 never written since reset
 * (reads as zero) */
static int row_source(const struct hbf_trigger *trigger, int row)
{
  while (row < 0) {
    const struct hbf_trigger *previous = hbf_trigger_find(trigger->number - 1);

    if (trigger->count == 0 || (previous && previous->epoch != trigger->epoch))
      return -1;

    /* a trigger that has left the history also leaves its rows unknown */
    if (!previous || previous->data_end < 0)
      return 0;
    row += previous->data_end;
    trigger = previous;
  }
  return 1;
}

/* ring content after the ingress, rows before the trigger from earlier events */
int hbf_ring_sample(struct hbf_trigger *trigger, int channel, int row)
{
  int port = channel / HBF_LANES;

  while (row < 0) {
    struct hbf_trigger *previous = hbf_trigger_find(trigger->number - 1);

    if (!previous || previous->epoch != trigger->epoch || previous->data_end < 0)
      return 0;
    row += previous->data_end;
    trigger = previous;
  }
  if (trigger->missing_ports & (1u << port))
    return 0;
  if (trigger->lost_row[port] >= 0 && row >= trigger->lost_row[port])
    return 0;
  if (trigger->chan_mask[channel / 32] & (1u << (channel % 32)))
    return 0;
  return (int)hbf_saturate(hbf_adc_sample(trigger, channel, row) - trigger->offset[channel], HBF_SAMPLE_BITS);
}

static int channel_enabled(const struct hbf_trigger *trigger, int channel)
{
  if (trigger->missing_ports & (1u << (channel / HBF_LANES)))
    return 0;
  return !(trigger->chan_mask[channel / 32] & (1u << (channel % 32)));
}

/* delays and weights of one line, depth by depth */
struct line_walker {
  const struct hbf_fixed_event *fixed;
  const struct hbf_fixed_line *line;
  const uint16_t *window;
  int channels;
  struct hbf_track source;
  struct hbf_track track[HBF_MAX_CHANNELS];
  int64_t delay[HBF_MAX_CHANNELS];
  int weight[HBF_MAX_CHANNELS];
};

static void walker_start(struct line_walker *walker, const struct hbf_trigger *trigger, int line)
{
  walker->fixed = &trigger->fixed;
  walker->line = &trigger->fixed.line[line];
  walker->window = trigger->window;
  walker->channels = hbf.channels;
}

static void walker_step(struct line_walker *walker, int64_t n)
{
  const struct hbf_fixed_event *fixed = walker->fixed;
  const struct hbf_fixed_line *line = walker->line;
  struct hbf_aperture aperture;
  int64_t transmit;
  int e;

  if (n % 256 == 0) {
    hbf_seed(line, n, fixed->sx, fixed->sz, 0, 0, &walker->source);
    for (e = 0; e < walker->channels; e++)
      hbf_seed(line, n, fixed->ex[e], fixed->ez[e], fixed->nx[e], fixed->nz[e], &walker->track[e]);
  } else {
    hbf_advance(line, &walker->source);
    for (e = 0; e < walker->channels; e++)
      hbf_advance_state(line, &walker->track[e]);
  }

  transmit = hbf_transmit(fixed, line, n, &walker->source);
  hbf_aperture_at(fixed, line, n, &aperture);
  for (e = 0; e < walker->channels; e++) {
    walker->weight[e] = 0;
    walker->delay[e] = 0;
    if (!hbf_aperture_inside(&aperture, e))
      continue;
    walker->track[e].distance = hbf_distance_root(walker->track[e].squared);
    walker->weight[e] = hbf_aperture_weight(&aperture, walker->window, e, hbf_direction_ok(fixed, &walker->track[e]));
    if (walker->weight[e])
      walker->delay[e] = hbf_applied_delay(fixed, transmit, walker->track[e].distance);
  }
}

static int event_depth(const struct hbf_trigger *trigger)
{
  return trigger->event.samples > 0 ? (int)trigger->event.samples : 1;
}

static int event_lines(const struct hbf_trigger *trigger)
{
  int lines = (int)trigger->event.lines;

  return lines > HBF_MAX_LINES ? HBF_MAX_LINES : lines;
}

/* end of the furthest window the event can read, relative to the trigger */
int hbf_event_rows(struct hbf_trigger *trigger)
{
  static struct line_walker walker;
  int line;
  int64_t n;
  int e;

  if (!trigger->has_event)
    return 0;
  if (trigger->rows_needed >= 0)
    return trigger->rows_needed;
  trigger->rows_needed = 0;
  for (line = 0; line < event_lines(trigger); line++) {
    walker_start(&walker, trigger, line);
    for (n = 0; n < event_depth(trigger); n++) {
      walker_step(&walker, n);
      for (e = 0; e < walker.channels; e++)
        if (walker.weight[e] && (walker.delay[e] >> HBF_FRAC_BITS) + 5 > trigger->rows_needed)
          trigger->rows_needed = (int)((walker.delay[e] >> HBF_FRAC_BITS) + 5);
    }
  }
  return trigger->rows_needed;
}

/* largest delay span over the weighted lanes of every line at one depth,
 * over all depths, or -1 when no lane is ever weighted */
int64_t hbf_exact_span(const struct hbf_fixed_event *fixed, const uint16_t *window, int channels)
{
  static struct line_walker walker;
  int64_t samples = fixed->samples > 0 ? fixed->samples : 1;
  int64_t *high = malloc((size_t)samples * sizeof(*high));
  int64_t *low = malloc((size_t)samples * sizeof(*low));
  int64_t largest = -1;
  int64_t n;
  int line;
  int e;

  if (!high || !low)
    abort();
  for (n = 0; n < samples; n++) {
    high[n] = INT64_MIN;
    low[n] = INT64_MAX;
  }
  for (line = 0; line < fixed->lines && line < HBF_MAX_LINES; line++) {
    walker.fixed = fixed;
    walker.line = &fixed->line[line];
    walker.window = window;
    walker.channels = channels < fixed->element_count ? channels : fixed->element_count;
    for (n = 0; n < samples; n++) {
      walker_step(&walker, n);
      for (e = 0; e < walker.channels; e++) {
        int64_t row;

        if (!walker.weight[e])
          continue;
        row = walker.delay[e] >> HBF_FRAC_BITS;
        if (row > high[n])
          high[n] = row;
        if (row < low[n])
          low[n] = row;
      }
    }
  }
  for (n = 0; n < samples; n++)
    if (high[n] >= low[n] && high[n] - low[n] + 8 > largest)
      largest = high[n] - low[n] + 8;
  free(high);
  free(low);
  return largest;
}

static int port_has_active_channel(const struct hbf_trigger *trigger, int port)
{
  int channel;

  for (channel = port * HBF_LANES; channel < (port + 1) * HBF_LANES && channel < hbf.channels; channel++)
    if (!(trigger->chan_mask[channel / 32] & (1u << (channel % 32))))
      return 1;
  return 0;
}

static void free_line(struct hbf_trigger *trigger, int line)
{
  free(trigger->rf[line]);
  free(trigger->rf_unknown[line]);
  free(trigger->out_i[line]);
  free(trigger->out_q[line]);
  trigger->rf[line] = NULL;
  trigger->rf_unknown[line] = NULL;
  trigger->out_i[line] = NULL;
  trigger->out_q[line] = NULL;
}

/* ingress output of every channel over the rows an event can read */
struct ring_view {
  int first;
  int rows;
  int16_t *sample;
};

static void view_build(struct ring_view *view, struct hbf_trigger *trigger, int first, int end)
{
  int channel;
  int row;

  view->first = first;
  view->rows = end > first ? end - first : 0;
  view->sample = malloc((size_t)view->rows * hbf.channels * sizeof(int16_t) + 1);
  for (channel = 0; channel < hbf.channels; channel++)
    for (row = 0; row < view->rows; row++)
      view->sample[(size_t)channel * view->rows + row] = (int16_t)hbf_ring_sample(trigger, channel, first + row);
}

static int view_sample(const struct ring_view *view, struct hbf_trigger *trigger, int channel, int row)
{
  if (row >= view->first && row < view->first + view->rows)
    return view->sample[(size_t)channel * view->rows + (row - view->first)];
  return hbf_ring_sample(trigger, channel, row);
}

void hbf_event_run(struct hbf_trigger *trigger)
{
  static struct line_walker walker;
  struct ring_view view;
  int depth = event_depth(trigger);
  int ring_depth = 16 * (hbf.bank_words - 1);
  int invalid = 0;
  int port;
  int line;

  trigger->lines = trigger->skipped ? 0 : event_lines(trigger);
  trigger->computed = 1;
  trigger->early_samples = 0;
  {
    int end = hbf_event_rows(trigger) + HBF_TAPS;

    if (trigger->data_end >= 0 && trigger->data_end < end)
      end = trigger->data_end;
    view_build(&view, trigger, -ring_depth, end);
  }

  /* context invalid flag */
  if (trigger->flags & HBF_TRIG_REALIGNED)
    invalid = 1;
  for (port = 0; port < hbf.groups; port++)
    if ((trigger->missing_ports & (1u << port)) && port_has_active_channel(trigger, port))
      invalid = 1;

  for (line = 0; line < trigger->lines; line++) {
    unsigned flags = 0;
    unsigned uncertain = 0;
    int length = depth;
    int64_t line_end = INT64_MIN;
    int64_t n;
    int e;

    free_line(trigger, line);
    trigger->rf[line] = calloc((size_t)depth, sizeof(int32_t));
    trigger->rf_unknown[line] = calloc((size_t)depth, sizeof(uint8_t));
    walker_start(&walker, trigger, line);

    for (n = 0; n < depth; n++) {
      int64_t frame_end = INT64_MIN;
      int64_t accumulator = 0;
      int ended = 0;

      walker_step(&walker, n);

      /* data end of any weighted lane ends the line here */
      for (e = 0; e < walker.channels; e++) {
        if (!walker.weight[e])
          continue;
        if (trigger->data_end >= 0 && (walker.delay[e] >> HBF_FRAC_BITS) + 4 >= trigger->data_end)
          ended = 1;
        if ((walker.delay[e] >> HBF_FRAC_BITS) + 5 > frame_end)
          frame_end = (walker.delay[e] >> HBF_FRAC_BITS) + 5;
      }
      if (ended) {
        length = (int)n;
        flags |= HBF_FLAG_ENDED_EARLY | HBF_FLAG_INVALID;

        /* a tag-only frame can start before the ring reaches its bound, so
         * an overwritten lane there leaves the overrun flag open */
        for (e = 0; e < walker.channels; e++) {
          int64_t start = (walker.delay[e] >> HBF_FRAC_BITS) - HBF_WINDOW_PRE;

          if (walker.weight[e] && start + 7 < trigger->data_end && frame_end - start > ring_depth)
            uncertain |= HBF_FLAG_OVERRUN;
        }
        break;
      }
      if (frame_end > line_end)
        line_end = frame_end;

      /* windows that reach rows before the trigger */
      for (e = 0; e < walker.channels; e++) {
        if (walker.weight[e] && (walker.delay[e] >> HBF_FRAC_BITS) - HBF_WINDOW_PRE < 0) {
          trigger->early_samples++;
          break;
        }
      }

      /* windows, interpolation and weighting */
      for (e = 0; e < walker.channels; e++) {
        int64_t index;
        int64_t start;
        int fraction;
        int window[HBF_TAPS];
        int tap;

        if (!walker.weight[e])
          continue;
        index = walker.delay[e] >> HBF_FRAC_BITS;
        fraction = (int)(walker.delay[e] & ((1 << HBF_FRAC_BITS) - 1));
        start = index - HBF_WINDOW_PRE;
        if (frame_end - start > ring_depth) {
          flags |= HBF_FLAG_OVERRUN;
          continue;
        }
        if (start < 0 && row_source(trigger, (int)start) == 0) {
          trigger->rf_unknown[line][n] = 1;
          continue;
        }

        /* rows never written since reset read as zero tap by tap */
        for (tap = 0; tap < HBF_TAPS; tap++)
          window[tap] = view_sample(&view, trigger, e, (int)(start + tap));
        accumulator += hbf_interpolate(trigger->interp, fraction, window) * walker.weight[e];
      }
      trigger->rf[line][n] = hbf_rf_round(accumulator, (int)trigger->event.rf_shift);
    }

    /* line flags, with a loss whose timing decides the invalid flag */
    trigger->line_flag_uncertain[line] = uncertain & ~flags;
    if (invalid)
      flags |= HBF_FLAG_INVALID;
    for (port = 0; port < hbf.groups; port++) {
      int lost = trigger->lost_row[port];

      if (lost < 0 || !port_has_active_channel(trigger, port) || (flags & HBF_FLAG_INVALID))
        continue;
      if (line_end > lost && !trigger->samples_unknown)
        flags |= HBF_FLAG_INVALID;
      else
        trigger->line_flag_uncertain[line] |= HBF_FLAG_INVALID;
    }
    trigger->rf_length[line] = length;
    trigger->line_flags[line] = flags;
    trigger->stream_flags[line] = flags;

    /* baseband */
    if (trigger->event.out_iq) {
      trigger->out_i[line] = calloc((size_t)depth, sizeof(int32_t));
      trigger->out_q[line] = calloc((size_t)depth, sizeof(int32_t));
      trigger->length[line] = hbf_iq_line(trigger->rf[line], length, &trigger->iq, trigger->out_i[line], trigger->out_q[line]);
    } else {
      trigger->length[line] = length;
    }
  }
  free(view.sample);
}

/* release the bulky parts of a trigger that later events no longer read */
void hbf_event_trim(struct hbf_trigger *trigger)
{
  int line;

  free(trigger->adc);
  trigger->adc = NULL;
  free(trigger->exact_rows);
  trigger->exact_rows = NULL;
  hbf_echo_free(&trigger->echo);
  trigger->echo_ready = 0;
  for (line = 0; line < HBF_MAX_LINES; line++)
    free_line(trigger, line);
  trigger->computed = 0;
}

/* output accuracy against the double-precision delay-and-sum */
double hbf_event_accuracy(struct hbf_trigger *trigger, int first_depth, int depth_count)
{
  static struct line_walker walker;
  const hbf_event_t *event = &trigger->event;
  double signal = 0.0;
  double error = 0.0;
  double gain = 2.0 / ldexp(1.0, (int)event->rf_shift);
  int line;

  if (!trigger->computed || !trigger->has_event)
    return -1.0;
  echo_ready(trigger);

  for (line = 0; line < trigger->lines; line++) {
    int rf_length = trigger->rf_length[line];
    int decimation = event->decim ? (int)event->decim : 1;
    int begin = event->out_iq ? first_depth * decimation - HBF_IQ_TAPS : first_depth;
    int end = event->out_iq ? (first_depth + depth_count) * decimation : first_depth + depth_count;
    double *exact;
    int64_t n;
    int e;

    if (begin < 0)
      begin = 0;
    if (end > rf_length)
      end = rf_length;
    if (end <= begin)
      continue;
    exact = calloc((size_t)rf_length, sizeof(double));

    walker_start(&walker, trigger, line);
    for (n = 0; n < end; n++) {
      walker_step(&walker, n);
      if (n < begin)
        continue;
      for (e = 0; e < walker.channels; e++) {
        if (!walker.weight[e] || !channel_enabled(trigger, e))
          continue;
        exact[n] += walker.weight[e] * hbf_echo_exact(&trigger->echo, e, hbf_geometry_line_delay(&trigger->geometry, line, (int)n, e));
      }
      exact[n] *= gain;
    }

    if (!event->out_iq) {
      for (n = begin; n < end; n++) {
        double difference = trigger->rf[line][n] - exact[n];

        signal += exact[n] * exact[n];
        error += difference * difference;
      }
    } else {
      int m;

      for (m = first_depth; m < first_depth + depth_count && m < trigger->length[line]; m++) {
        double sum_i = 0.0;
        double sum_q = 0.0;
        int tap;

        for (tap = 0; tap < trigger->iq.taps && tap < HBF_IQ_TAPS; tap++) {
          int64_t k = (int64_t)m * decimation - tap;
          double phase;

          if (k < 0)
            break;
          phase = 2.0 * HBF_PI * (double)(uint32_t)((uint32_t)k * event->nco_step) * ldexp(1.0, -32);
          sum_i += trigger->iq.coef[tap] * exact[k] * cos(phase) / 64.0;
          sum_q -= trigger->iq.coef[tap] * exact[k] * sin(phase) / 64.0;
        }
        sum_i /= ldexp(1.0, trigger->iq.shift);
        sum_q /= ldexp(1.0, trigger->iq.shift);
        signal += sum_i * sum_i + sum_q * sum_q;
        error += (trigger->out_i[line][m] - sum_i) * (trigger->out_i[line][m] - sum_i) +
                 (trigger->out_q[line][m] - sum_q) * (trigger->out_q[line][m] - sum_q);
      }
    }
    free(exact);
  }
  if (signal <= 0.0)
    return -1.0;
  if (error <= 0.0)
    return 200.0;
  return 10.0 * log10(signal / error);
}

/* worst applied delay error against the double-precision delay, in 1/16 sample */
double hbf_event_delay_error(struct hbf_trigger *trigger)
{
  static struct line_walker walker;
  double worst = 0.0;
  int line;
  int64_t n;
  int e;

  if (!trigger->has_event)
    return -1.0;
  for (line = 0; line < event_lines(trigger); line++) {
    walker_start(&walker, trigger, line);
    for (n = 0; n < event_depth(trigger); n++) {
      walker_step(&walker, n);
      for (e = 0; e < walker.channels; e++) {
        double error;

        if (!walker.weight[e])
          continue;
        error = fabs(ldexp((double)walker.delay[e], 4 - HBF_FRAC_BITS) - 16.0 * hbf_geometry_line_delay(&trigger->geometry, line, (int)n, e));
        if (error > worst)
          worst = error;
      }
    }
  }
  return worst;
}

/* unrounded echo of every channel over the rows an event reads */
static void exact_rows_ready(struct hbf_trigger *trigger)
{
  int channel;

  if (trigger->exact_rows)
    return;
  echo_ready(trigger);
  trigger->exact_first = -HBF_TAPS;
  trigger->exact_count = hbf_event_rows(trigger) + 2 * HBF_TAPS;
  trigger->exact_rows = malloc((size_t)trigger->exact_count * hbf.channels * sizeof(double));
  trigger->exact_peak = 0.0;
  for (channel = 0; channel < hbf.channels; channel++) {
    double *rows = &trigger->exact_rows[(size_t)channel * trigger->exact_count];
    int row;

    hbf_echo_render_exact(&trigger->echo, channel, trigger->exact_first, trigger->exact_count, rows);
    for (row = 0; row < trigger->exact_count; row++)
      if (fabs(rows[row]) > trigger->exact_peak)
        trigger->exact_peak = fabs(rows[row]);
  }
}

static double exact_row(const struct hbf_trigger *trigger, int channel, int64_t row)
{
  int64_t offset = row - trigger->exact_first;

  if (offset < 0 || offset >= trigger->exact_count)
    return hbf_echo_exact(&trigger->echo, channel, (double)row);
  return trigger->exact_rows[(size_t)channel * trigger->exact_count + offset];
}

static double below_rms(double signal, double error)
{
  if (error <= 0.0)
    return 200.0;
  return 10.0 * log10(signal / error);
}

/* every known RF sample of every line in the depths measured, with the line
 * walker stepped to it; the walker steps through the skipped depths as well,
 * because it tracks by differences */
struct sample_walk {
  struct line_walker walker;
  const struct hbf_trigger *trigger;
  int first_depth;
  int depth_end;
  int line;
  int end;
  int64_t n;
};

static void sample_walk_start(struct sample_walk *walk, const struct hbf_trigger *trigger, int first_depth, int depth_count)
{
  walk->trigger = trigger;
  walk->first_depth = first_depth;
  walk->depth_end = first_depth + depth_count;
  walk->line = -1;
  walk->end = 0;
  walk->n = 0;
}

static int sample_walk_next(struct sample_walk *walk)
{
  const struct hbf_trigger *trigger = walk->trigger;

  for (;;) {
    walk->n++;
    while (walk->n >= walk->end) {
      if (++walk->line >= trigger->lines)
        return 0;
      walk->end = walk->depth_end < trigger->rf_length[walk->line] ? walk->depth_end : trigger->rf_length[walk->line];
      walk->n = 0;
      walker_start(&walk->walker, trigger, walk->line);
    }
    walker_step(&walk->walker, walk->n);
    if (walk->n >= walk->first_depth && !trigger->rf_unknown[walk->line][walk->n])
      return 1;
  }
}

static int lane_measured(const struct sample_walk *walk, int channel)
{
  return walk->walker.weight[channel] && channel_enabled(walk->trigger, channel);
}

/* The RF error against the double-precision delay-and-sum, split into
 * three parts that add up to it: the delay step (the exact echo at the
 * applied delays), the interpolator (the loaded table, with its rows mixed
 * exactly, on the unrounded echo) and the fixed point (the bit-true output
 * against that filter). Each is in dB below the output rms, parts[4] is
 * that rms and parts[5] the peak of the unrounded echo. */
int hbf_event_accuracy_parts(struct hbf_trigger *trigger, int first_depth, int depth_count, double *parts)
{
  static struct sample_walk walk;
  const struct line_walker *walker = &walk.walker;
  double gain = 2.0 / ldexp(1.0, (int)trigger->event.rf_shift);
  double scale = 1.0 / ldexp(1.0, (int)trigger->event.rf_shift);
  double signal = 0.0;
  double error[4] = {0.0, 0.0, 0.0, 0.0};
  long count = 0;
  int part;

  if (!trigger->computed || !trigger->has_event || trigger->event.out_iq)
    return 0;
  exact_rows_ready(trigger);
  sample_walk_start(&walk, trigger, first_depth, depth_count);
  while (sample_walk_next(&walk)) {
    int line = walk.line;
    int64_t n = walk.n;
    double exact = 0.0;
    double stepped = 0.0;
    double filtered = 0.0;
    double output;
    int e;

    for (e = 0; e < walker->channels; e++) {
      int64_t start = (walker->delay[e] >> HBF_FRAC_BITS) - HBF_WINDOW_PRE;
      double window[HBF_TAPS];
      int tap;

      if (!lane_measured(&walk, e))
        continue;
      exact += walker->weight[e] * hbf_echo_exact(&trigger->echo, e, hbf_geometry_line_delay(&trigger->geometry, line, (int)n, e));
      stepped += walker->weight[e] * hbf_echo_exact(&trigger->echo, e, ldexp((double)walker->delay[e], -HBF_FRAC_BITS));
      for (tap = 0; tap < HBF_TAPS; tap++)
        window[tap] = exact_row(trigger, e, start + tap);
      filtered += walker->weight[e] *
                  hbf_interpolate_exact(trigger->interp, (int)(walker->delay[e] & ((1 << HBF_FRAC_BITS) - 1)), window);
    }
    exact *= gain;
    stepped *= gain;
    filtered *= scale;
    output = trigger->rf[line][n];
    count++;
    signal += exact * exact;
    error[0] += (output - exact) * (output - exact);
    error[1] += (stepped - exact) * (stepped - exact);
    error[2] += (filtered - stepped) * (filtered - stepped);
    error[3] += (output - filtered) * (output - filtered);
  }
  if (signal <= 0.0)
    return 0;
  for (part = 0; part < 4; part++)
    parts[part] = below_rms(signal, error[part]);
  parts[4] = sqrt(signal / count);
  parts[5] = trigger->exact_peak;
  return 1;
}

/* The delay error of an RF event behind its delay-step part: figures[0] is
 * the delay-step part that the exact delays rounded to the nearest 1/128
 * sample would give, in dB below the output rms, figures[1] and [2] the
 * mean and rms of the applied less the exact delay in samples, figures[3]
 * the rms of that rounding alone, figures[4] and [5] the rms over output
 * samples of the weighted mean over the channels of the applied and of the
 * rounding alone error, and figures[6] the weighted sum of the channel
 * powers over the output power in dB */
int hbf_event_delay_parts(struct hbf_trigger *trigger, int first_depth, int depth_count, double *figures)
{
  static struct sample_walk walk;
  const struct line_walker *walker = &walk.walker;
  double gain = 2.0 / ldexp(1.0, (int)trigger->event.rf_shift);
  double signal = 0.0;
  double rounded_error = 0.0;
  double channel_power = 0.0;
  double sum[2] = {0.0, 0.0};
  double square[2] = {0.0, 0.0};
  double common[2] = {0.0, 0.0};
  long lanes = 0;
  long samples = 0;

  if (!trigger->computed || !trigger->has_event || trigger->event.out_iq)
    return 0;
  echo_ready(trigger);
  sample_walk_start(&walk, trigger, first_depth, depth_count);
  while (sample_walk_next(&walk)) {
    double exact = 0.0;
    double rounded = 0.0;
    double weights = 0.0;
    double mean[2] = {0.0, 0.0};
    int e;

    for (e = 0; e < walker->channels; e++) {
      double delay;
      double error[2];
      double echo;
      int kind;

      if (!lane_measured(&walk, e))
        continue;
      delay = hbf_geometry_line_delay(&trigger->geometry, walk.line, (int)walk.n, e);
      error[0] = ldexp((double)walker->delay[e], -HBF_FRAC_BITS) - delay;
      error[1] = nearbyint(delay * 128.0) / 128.0 - delay;
      echo = hbf_echo_exact(&trigger->echo, e, delay);
      exact += walker->weight[e] * echo;
      rounded += walker->weight[e] * hbf_echo_exact(&trigger->echo, e, delay + error[1]);
      channel_power += walker->weight[e] * walker->weight[e] * echo * echo * gain * gain;
      weights += walker->weight[e];
      for (kind = 0; kind < 2; kind++) {
        sum[kind] += error[kind];
        square[kind] += error[kind] * error[kind];
        mean[kind] += walker->weight[e] * error[kind];
      }
      lanes++;
    }
    if (weights > 0.0) {
      common[0] += (mean[0] / weights) * (mean[0] / weights);
      common[1] += (mean[1] / weights) * (mean[1] / weights);
      samples++;
    }
    signal += exact * exact * gain * gain;
    rounded_error += (rounded - exact) * (rounded - exact) * gain * gain;
  }
  if (signal <= 0.0 || lanes == 0)
    return 0;
  figures[0] = below_rms(signal, rounded_error);
  figures[1] = sum[0] / lanes;
  figures[2] = sqrt(square[0] / lanes);
  figures[3] = sqrt(square[1] / lanes);
  figures[4] = sqrt(common[0] / samples);
  figures[5] = sqrt(common[1] / samples);
  figures[6] = 10.0 * log10(channel_power / signal);
  return 1;
}
