#include <stdlib.h>
#include <string.h>

#include "hbf_model_core.h"

#define RATE_LIMIT_KHZ 40984
#define ROW ((int64_t)1 << 14)
#define GUARD ((int64_t)1 << 8)
#define LAG_START_ROWS 16
#define LAG_RING_LEAD 24
#define SHALLOW_POINTS 32

/* elements that hold lanes */
static int lane_elements(const struct hbf_fixed_event *fixed)
{
  return fixed->elements_capped < fixed->channels ? fixed->elements_capped : fixed->channels;
}

static int64_t lane_squared(const struct hbf_fixed_event *fixed, const struct hbf_fixed_line *line, int64_t n, int e)
{
  struct hbf_track track;

  hbf_track_at(line, n, fixed->ex[e], fixed->ez[e], fixed->nx[e], fixed->nz[e], &track);
  return track.squared;
}

static int lane_direction_ok(const struct hbf_fixed_event *fixed, const struct hbf_fixed_line *line, int64_t n, int e)
{
  struct hbf_track track;

  hbf_track_at(line, n, fixed->ex[e], fixed->ez[e], fixed->nx[e], fixed->nz[e], &track);
  return hbf_direction_ok(fixed, &track);
}

static __int128 cross(int64_t ax, int64_t az, int64_t bx, int64_t bz)
{
  return (__int128)ax * bz - (__int128)az * bx;
}

static int sign(__int128 x)
{
  return (x > 0) - (x < 0);
}

/* the sample point lies on the side of element m towards higher indices,
 * about the centre of curvature on a convex probe because the chord gives
 * the wrong side once the point lies well outside the circle */
static int element_after(const struct hbf_fixed_event *fixed, const struct hbf_fixed_line *line, int64_t n, int m,
                         int elements)
{
  int next = m + 1 < elements ? m + 1 : m;
  int previous = m + 1 < elements ? m : m - 1;
  int64_t px = hbf_point_x(line, n);
  int64_t pz = hbf_point_z(line, n);
  __int128 along;

  if (previous < 0 || next == previous)
    return 0;
  if (fixed->kind == HBF_KIND_CONVEX) {
    int side = sign(cross(fixed->ex[m], fixed->ez[m] - fixed->cz, px, pz - fixed->cz));
    int order =
        sign(cross(fixed->ex[previous], fixed->ez[previous] - fixed->cz, fixed->ex[next], fixed->ez[next] - fixed->cz));

    return side * order > 0;
  }
  along = (__int128)(px - fixed->ex[m]) * (fixed->ex[next] - fixed->ex[previous]) +
          (__int128)(pz - fixed->ez[m]) * (fixed->ez[next] - fixed->ez[previous]);
  return along > 0;
}

/* elements that pass the lanes' directivity test, by bisection from the
 * element of least tracked squared distance */
static void direction_range(const struct hbf_fixed_event *fixed, const struct hbf_fixed_line *line, int64_t n,
                            int64_t *nearest, int64_t *first, int64_t *last)
{
  int elements = lane_elements(fixed);
  int low = 0;
  int high = elements - 1;
  int pivot = -1;
  int candidate;

  *nearest = 0;
  *first = 0;
  *last = -1;
  if (elements <= 0)
    return;
  while (low < high) {
    int middle = (low + high) / 2;

    if (lane_squared(fixed, line, n, middle + 1) < lane_squared(fixed, line, n, middle))
      low = middle + 1;
    else
      high = middle;
  }
  *nearest = low;

  /* the least squared distance can sit one element off after rounding */
  for (candidate = low; candidate <= low + 1 && pivot < 0; candidate++)
    if (candidate < elements && lane_direction_ok(fixed, line, n, candidate))
      pivot = candidate;
  if (pivot < 0 && low > 0 && lane_direction_ok(fixed, line, n, low - 1))
    pivot = low - 1;
  /* an empty range keeps its place on the array as [g, g - 1] */
  if (pivot < 0) {
    *first = low + element_after(fixed, line, n, low, elements);
    *last = *first - 1;
    return;
  }

  /* upper end */
  low = pivot;
  high = elements - 1;
  if (lane_direction_ok(fixed, line, n, high)) {
    low = high;
  } else {
    while (high - low > 1) {
      int middle = (low + high) / 2;

      if (lane_direction_ok(fixed, line, n, middle))
        low = middle;
      else
        high = middle;
    }
  }
  *last = low;

  /* lower end */
  low = 0;
  high = pivot;
  if (lane_direction_ok(fixed, line, n, low)) {
    high = low;
  } else {
    while (high - low > 1) {
      int middle = (low + high) / 2;

      if (lane_direction_ok(fixed, line, n, middle))
        high = middle;
      else
        low = middle;
    }
  }
  *first = high;
}

static int on_array(const struct hbf_fixed_event *fixed, const struct hbf_check_station *station)
{
  return station->aperture_high >= 0 && station->aperture_low <= lane_elements(fixed) - 1;
}

static void station_at(const struct hbf_fixed_event *fixed, const struct hbf_fixed_line *line, int64_t n,
                       struct hbf_check_station *station)
{
  int64_t elements = fixed->elements_capped;
  int64_t centre = line->ap_center0 * 256 + n * line->ap_center_step;
  int64_t half = n * line->ap_half_step;
  int64_t base = hbf_hypot_wide(fixed->sx - fixed->tx, fixed->sz);

  station->px = hbf_point_x(line, n);
  station->pz = hbf_point_z(line, n);
  station->source = hbf_hypot_wide(station->px - fixed->sx, station->pz - fixed->sz);
  if (fixed->tx_mode == HBF_TX_PLANE)
    station->transmit = (int64_t)(((__int128)(station->px - fixed->tx) * fixed->ts + (__int128)station->pz * fixed->tc +
                                   ((int64_t)1 << 23)) >> 24);
  else if (fixed->tx_mode == HBF_TX_DIVERGING)
    station->transmit = station->source - base;
  else if (n < line->focal_sample)
    station->transmit = base - station->source;
  else
    station->transmit = base + station->source;

  if (half > elements * ((int64_t)1 << 23))
    half = elements * ((int64_t)1 << 23);
  if (half < ((int64_t)1 << 23))
    half = (int64_t)1 << 23;
  station->aperture_low = -((half - centre) >> 24);
  station->aperture_high = (centre + half) >> 24;

  direction_range(fixed, line, n, &station->nearest, &station->direction_low, &station->direction_high);
}

/* the ray from the circle's centre through the sample point meets the arc
 * of elements first to last */
static int convex_between(const struct hbf_fixed_event *fixed, int64_t px, int64_t pz, int64_t first, int64_t last)
{
  __int128 arc = cross(fixed->ex[first], fixed->ez[first] - fixed->cz, fixed->ex[last], fixed->ez[last] - fixed->cz);
  __int128 to_first = cross(fixed->ex[first], fixed->ez[first] - fixed->cz, px, pz - fixed->cz);
  __int128 to_last = cross(px, pz - fixed->cz, fixed->ex[last], fixed->ez[last] - fixed->cz);

  if (arc >= 0)
    return to_first >= 0 && to_last >= 0;
  return to_first <= 0 && to_last <= 0;
}

/* largest and least receive distance over elements first to last */
static void receive_extremes(const struct hbf_fixed_event *fixed, int64_t px, int64_t pz, int64_t first, int64_t last,
                             int64_t *largest, int64_t *least)
{
  int64_t r_first = hbf_hypot_wide(px - fixed->ex[first], pz - fixed->ez[first]);
  int64_t r_last = hbf_hypot_wide(px - fixed->ex[last], pz - fixed->ez[last]);
  int64_t near;

  if (fixed->kind == HBF_KIND_CONVEX && convex_between(fixed, px, pz, first, last))
    near = hbf_hypot_wide(px, pz - fixed->cz) + fixed->cz;
  else if (fixed->kind != HBF_KIND_CONVEX &&
           ((fixed->ex[first] <= px && px <= fixed->ex[last]) || (fixed->ex[last] <= px && px <= fixed->ex[first])))
    near = pz - fixed->ez[0];
  else
    near = r_first < r_last ? r_first : r_last;
  if (near < 0)
    near = 0;
  *largest = r_first > r_last ? r_first : r_last;
  *least = r_first < r_last ? r_first : r_last;
  if (near < *least)
    *least = near;
}

/* least distance from (x, z) to the sample points between two checkpoints,
 * 0 when the nearest point lies strictly inside */
static int64_t segment_distance(const struct hbf_fixed_line *line, const struct hbf_check_station *first,
                                const struct hbf_check_station *last, int64_t x, int64_t z, int64_t first_distance,
                                int64_t last_distance)
{
  __int128 along_first = (__int128)(first->px - x) * line->dx + (__int128)(first->pz - z) * line->dz;
  __int128 along_last = (__int128)(last->px - x) * line->dx + (__int128)(last->pz - z) * line->dz;

  if (along_first >= 0)
    return first_distance;
  if (along_last <= 0)
    return last_distance;
  return 0;
}

/* how far a distance from a fixed point can fall below its chord over h
 * samples, as a power of two no less than v^2 h^2 / (8 rho), at most v h / 2 */
static int64_t chord_sag(const struct hbf_fixed_line *line, int64_t h, int64_t rho)
{
  int64_t speed2 = (line->n2 >> 22) + 1;
  int64_t cap = (h * (hbf_isqrt_wide(speed2) + 1) + 1) / 2;
  __int128 need = (__int128)speed2 * h * h;
  int64_t sag = 1;

  if (h <= 1)
    return 0;
  if (rho <= 0)
    return cap;
  while ((__int128)8 * rho * sag < need && sag < cap)
    sag *= 2;
  return sag < cap ? sag : cap;
}

static int compare_depth(const void *a, const void *b)
{
  int64_t x = *(const int64_t *)a;
  int64_t y = *(const int64_t *)b;

  return (x > y) - (x < y);
}

static void add_point(int64_t *points, int *count, int64_t n, int64_t samples)
{
  if (n >= 0 && n < samples)
    points[(*count)++] = n;
}

/* checkpoints of an entry, sorted, each once */
static int checkpoints(const struct hbf_fixed_event *fixed, int64_t samples, int64_t *points)
{
  int64_t elements = fixed->elements_capped;
  int64_t half_step = fixed->lines > 0 ? fixed->line[0].ap_half_step : 0;
  int lines = fixed->lines < HBF_MAX_LINES ? fixed->lines : HBF_MAX_LINES;
  int count = 0;
  int unique = 0;
  int64_t n;
  int k;
  int l;
  int i;

  for (n = 0; n < samples; n += 256)
    add_point(points, &count, n, samples);
  add_point(points, &count, samples - 1, samples);
  for (k = 1; k <= SHALLOW_POINTS; k++)
    add_point(points, &count, 4 * (int64_t)k * k, samples);
  if (half_step > 0) {
    n = hbf_ceil_divide((int64_t)1 << 23, half_step);
    add_point(points, &count, n - 1, samples);
    add_point(points, &count, n, samples);
    n = hbf_ceil_divide(elements << 23, half_step);
    add_point(points, &count, n - 1, samples);
    add_point(points, &count, n, samples);
  }

  for (l = 0; l < lines; l++) {
    const struct hbf_fixed_line *line = &fixed->line[l];

    if (fixed->tx_mode == HBF_TX_FOCUSED && line->focal_sample > 0 && line->focal_sample < samples) {
      add_point(points, &count, line->focal_sample - 1, samples);
      add_point(points, &count, line->focal_sample, samples);
    }
  }

  qsort(points, (size_t)count, sizeof(*points), compare_depth);
  for (i = 0; i < count; i++)
    if (unique == 0 || points[i] != points[unique - 1])
      points[unique++] = points[i];
  return unique;
}

static void hull(int64_t low0, int64_t high0, int64_t low1, int64_t high1, int64_t *low, int64_t *high)
{
  if (low0 > high0) {
    *low = low1;
    *high = high1;
  } else if (low1 > high1) {
    *low = low0;
    *high = high0;
  } else {
    *low = low0 < low1 ? low0 : low1;
    *high = high0 > high1 ? high0 : high1;
  }
}

/* element sets, sags and end values of one line over one interval */
static void line_interval(const struct hbf_fixed_event *fixed, const struct hbf_fixed_line *line,
                          const struct hbf_check_station *const *ends, const int64_t *depth,
                          struct hbf_check_line_interval *out)
{
  int64_t h = depth[1] - depth[0];
  int64_t direction_low;
  int64_t direction_high;
  int64_t rho;
  int side;

  memset(out, 0, sizeof(*out));

  /* the unclamped aperture ends are affine between checkpoints */
  hull(ends[0]->aperture_low, ends[0]->aperture_high, ends[1]->aperture_low, ends[1]->aperture_high,
       &out->counted_low, &out->counted_high);
  if (out->counted_low < 0)
    out->counted_low = 0;
  if (out->counted_high > lane_elements(fixed) - 1)
    out->counted_high = lane_elements(fixed) - 1;
  out->counted = out->counted_low <= out->counted_high;

  /* an empty range at one end still bounds the cone by its place, and
   * one element either side covers a cutoff that rounding moves */
  direction_low = ends[0]->direction_low < ends[1]->direction_low ? ends[0]->direction_low : ends[1]->direction_low;
  direction_high = ends[0]->direction_high > ends[1]->direction_high ? ends[0]->direction_high : ends[1]->direction_high;
  if (direction_low <= direction_high) {
    direction_low--;
    direction_high++;
  }
  out->weighted_low = out->counted_low > direction_low ? out->counted_low : direction_low;
  out->weighted_high = out->counted_high < direction_high ? out->counted_high : direction_high;
  out->weighted = out->counted && out->weighted_low <= out->weighted_high;
  if (!out->counted)
    return;

  /* receive distances are convex in depth */
  if (fixed->kind == HBF_KIND_CONVEX) {
    int64_t first = hbf_hypot_wide(ends[0]->px, ends[0]->pz - fixed->cz) + fixed->cz;
    int64_t second = hbf_hypot_wide(ends[1]->px, ends[1]->pz - fixed->cz) + fixed->cz;

    rho = segment_distance(line, ends[0], ends[1], 0, fixed->cz, first, second);
  } else {
    rho = (ends[0]->pz < ends[1]->pz ? ends[0]->pz : ends[1]->pz) - fixed->ez[0];
  }
  out->sag_receive = chord_sag(line, h, rho);

  /* transmit: convex after the focus and diverging, concave before */
  if (fixed->tx_mode != HBF_TX_PLANE) {
    rho = segment_distance(line, ends[0], ends[1], fixed->sx, fixed->sz, ends[0]->source, ends[1]->source);
    if (fixed->tx_mode == HBF_TX_FOCUSED && depth[1] < line->focal_sample)
      out->sag_transmit = chord_sag(line, h, rho);
    else
      out->sag_source = chord_sag(line, h, rho);
  }

  for (side = 0; side < 2; side++) {
    const struct hbf_check_station *s = ends[side];
    int64_t largest;
    int64_t least;
    int64_t counted;

    receive_extremes(fixed, s->px, s->pz, out->counted_low, out->counted_high, &counted, &least);
    out->counted_delay_high[side] = s->transmit + counted + GUARD + out->sag_transmit;
    if (out->weighted) {
      receive_extremes(fixed, s->px, s->pz, out->weighted_low, out->weighted_high, &largest, &least);
      out->weighted_delay_high[side] = s->transmit + largest + GUARD + out->sag_transmit;
      out->weighted_delay_low[side] = s->transmit + least - GUARD - out->sag_receive - out->sag_source;
    }
  }
}

/* end-of-interval values, 2^-10 u before the delay offset */
struct extremes {
  int weighted;
  int counted;
  int idle;
  int64_t weighted_high;
  int64_t weighted_low;
  int64_t counted_high;
  int64_t idle_high;
};

static void engine_wait(int64_t *engine, const struct extremes *x)
{
  if (x->counted && (int64_t)RATE_LIMIT_KHZ * x->counted_high > *engine)
    *engine = (int64_t)RATE_LIMIT_KHZ * x->counted_high;
  if (x->idle && (int64_t)RATE_LIMIT_KHZ * x->idle_high > *engine)
    *engine = (int64_t)RATE_LIMIT_KHZ * x->idle_high;
}

static int64_t reference_jump(const struct hbf_fixed_event *fixed, const struct hbf_fixed_line *line, int64_t from,
                              int64_t n)
{
  int64_t first_bound;
  int64_t focal_jump;
  int64_t entry_step;

  if (fixed->tx_mode != HBF_TX_FOCUSED || line->focal_sample <= from || line->focal_sample > n)
    return 0;
  hbf_setup_bounds(fixed, (int)(line - fixed->line), &first_bound, &focal_jump, &entry_step);
  return focal_jump;
}

static void extremes_keep(struct extremes *x, int weighted, int64_t high, int64_t low, int64_t counted_high)
{
  if (weighted) {
    if (!x->weighted || high > x->weighted_high)
      x->weighted_high = high;
    if (!x->weighted || low < x->weighted_low)
      x->weighted_low = low;
    x->weighted = 1;
  }
  if (!x->counted || counted_high > x->counted_high)
    x->counted_high = counted_high;
  x->counted = 1;
}

/* readiness bound of a line without lanes at both ends of an interval */
static void idle_keep(const struct hbf_fixed_event *fixed, const struct hbf_fixed_line *line, struct extremes *at,
                      const int64_t *depth, int64_t reference, int64_t reference_depth)
{
  int side;

  for (side = 0; side < 2; side++) {
    int64_t idle = reference + (depth[side] + reference_jump(fixed, line, reference_depth, depth[side])) * ROW;

    if (!at[side].idle || idle > at[side].idle_high)
      at[side].idle_high = idle;
    at[side].idle = 1;
  }
}

static int64_t lag_rows(int64_t engine, int64_t low)
{
  return hbf_ceil_divide(engine - (int64_t)RATE_LIMIT_KHZ * low, (int64_t)RATE_LIMIT_KHZ * ROW) + 9;
}

/* readiness lead of the line setup and the store's margins */
static int64_t ring_lead(const struct hbf_fixed_event *fixed)
{
  int64_t pitch = (fixed->pitch * fixed->scale + ((int64_t)1 << 23)) >> 24;

  return ((pitch >> 14) + 2 < 255 ? (pitch >> 14) + 2 : 255) + LAG_RING_LEAD;
}

static void lag_keep(struct hbf_check_result *result, int64_t lag, int64_t n)
{
  if (lag > result->lag) {
    result->lag = lag;
    result->lag_depth = n;
  }
}

void hbf_check_event(const hbf_event_t *event, struct hbf_check_result *result)
{
  struct hbf_fixed_event *fixed = calloc(1, sizeof(*fixed));
  int64_t samples = event->samples > 0 ? event->samples : 1;
  int lines = event->lines < HBF_MAX_LINES ? (int)event->lines : HBF_MAX_LINES;
  int64_t *points = malloc((size_t)(samples / 256 + 64 + HBF_MAX_LINES * 2) * sizeof(*points));
  struct hbf_check_station *stations;
  int64_t reference[HBF_MAX_LINES];
  int64_t reference_depth[HBF_MAX_LINES];
  int64_t per_engine = (event->lines + hbf.engines - 1) / hbf.engines;
  int64_t engine_step = per_engine * event->fs_khz * ROW;
  int64_t engine;
  int count;
  int k;
  int l;

  if (!fixed || !points)
    abort();
  memset(result, 0, sizeof(*result));
  result->span = -1;
  result->lag = -1;
  hbf_fixed_setup(fixed, event, hbf.probe, hbf.apod_elements, hbf.element, hbf.channels);
  count = checkpoints(fixed, samples, points);
  result->checkpoints = count;
  stations = malloc((size_t)count * (size_t)(lines > 0 ? lines : 1) * sizeof(*stations));
  if (!stations)
    abort();
  for (k = 0; k < count; k++)
    for (l = 0; l < lines; l++)
      station_at(fixed, &fixed->line[l], points[k], &stations[k * lines + l]);

  /* a line without a counted lane holds the engine to its last reference */
  for (l = 0; l < lines; l++) {
    int64_t first_bound;
    int64_t focal_jump;
    int64_t entry_step;

    hbf_setup_bounds(fixed, l, &first_bound, &focal_jump, &entry_step);
    reference[l] = (first_bound - 5) * ROW - fixed->delay_offset * 1024;
    reference_depth[l] = 0;
  }

  /* the engine starts at most LAG_START_ROWS rows after the trigger */
  engine = (int64_t)RATE_LIMIT_KHZ * (LAG_START_ROWS * ROW - fixed->delay_offset * 1024);
  result->engine_start = engine;

  for (k = 0; k < (count > 1 ? count - 1 : 1); k++) {
    int last = count > 1 ? k + 1 : k;
    int64_t depth[2] = {points[k], points[last]};
    int64_t h = depth[1] - depth[0];
    struct extremes at[2];
    int side;

    memset(at, 0, sizeof(at));
    for (l = 0; l < lines; l++) {
      const struct hbf_fixed_line *line = &fixed->line[l];
      const struct hbf_check_station *ends[2] = {&stations[k * lines + l], &stations[last * lines + l]};
      struct hbf_check_line_interval values;
      int64_t latest = 0;

      line_interval(fixed, line, ends, depth, &values);
      if (!values.counted) {
        idle_keep(fixed, line, at, depth, reference[l], reference_depth[l]);
        continue;
      }
      for (side = 0; side < 2; side++) {
        extremes_keep(&at[side], values.weighted, values.weighted_delay_high[side], values.weighted_delay_low[side],
                      values.counted_delay_high[side]);
        if (side == 0 || values.counted_delay_high[side] - depth[side] * ROW > latest)
          latest = values.counted_delay_high[side] - depth[side] * ROW;
      }

      /* the aperture reaches or leaves the array inside the interval, so the
       * line can be without lanes there under either reference */
      if (!on_array(fixed, ends[0]) || !on_array(fixed, ends[1])) {
        idle_keep(fixed, line, at, depth, reference[l], reference_depth[l]);
        idle_keep(fixed, line, at, depth, latest, depth[0]);
      }
      reference[l] = latest;
      reference_depth[l] = depth[0];
    }

    /* span: affine between the two ends once the sag is added */
    for (side = 0; side < 2; side++) {
      if (at[side].weighted) {
        int64_t span = ((at[side].weighted_high - at[side].weighted_low) >> 14) + 9;

        if (span > result->span) {
          result->span = span;
          result->span_depth = depth[side];
        }
      }
    }

    /* engine at full rate from its start, reset by each wait */
    engine_wait(&engine, &at[0]);
    if (at[0].weighted)
      lag_keep(result, lag_rows(engine, at[0].weighted_low), depth[0]);
    engine += h * engine_step;
    engine_wait(&engine, &at[1]);
    if (at[1].weighted)
      lag_keep(result, lag_rows(engine, at[1].weighted_low), depth[1]);
  }

  result->lead = ring_lead(fixed);
  result->ring_depth = 16 * (hbf.bank_words - 1);

  result->engine_end = engine;

  if (result->span > (int64_t)HBF_SPAN_LIMIT)
    result->reason = HBF_REASON_SPAN;
  else if (result->lag >= 0 && result->lag + result->lead > result->ring_depth)
    result->reason = HBF_CHECK_REASON_LAG;
  free(stations);
  free(points);
  free(fixed);
}

void hbf_check_station(const hbf_event_t *event, int line, int64_t n, struct hbf_check_station *out)
{
  struct hbf_fixed_event *fixed = calloc(1, sizeof(*fixed));

  if (!fixed)
    abort();
  hbf_fixed_setup(fixed, event, hbf.probe, hbf.apod_elements, hbf.element, hbf.channels);
  station_at(fixed, &fixed->line[line], n, out);
  free(fixed);
}

int hbf_check_points(const hbf_event_t *event, int64_t *points)
{
  struct hbf_fixed_event *fixed = calloc(1, sizeof(*fixed));
  int64_t samples = event->samples > 0 ? event->samples : 1;
  int count;

  if (!fixed || samples > 16384)
    abort();
  hbf_fixed_setup(fixed, event, hbf.probe, hbf.apod_elements, hbf.element, hbf.channels);
  count = checkpoints(fixed, samples, points);
  free(fixed);
  return count;
}

void hbf_check_interval(const hbf_event_t *event, int64_t n0, int64_t n1, struct hbf_check_interval *out)
{
  struct hbf_fixed_event *fixed = calloc(1, sizeof(*fixed));
  int lines = event->lines < HBF_MAX_LINES ? (int)event->lines : HBF_MAX_LINES;
  int64_t depth[2] = {n0, n1};
  int64_t high[2];
  int64_t low[2];
  int side;
  int l;

  if (!fixed)
    abort();
  memset(out, 0, sizeof(*out));
  hbf_fixed_setup(fixed, event, hbf.probe, hbf.apod_elements, hbf.element, hbf.channels);
  out->span[0] = -1;
  out->span[1] = -1;
  for (l = 0; l < lines; l++) {
    struct hbf_check_station stations[2];
    const struct hbf_check_station *ends[2] = {&stations[0], &stations[1]};
    struct hbf_check_line_interval *values = &out->line[l];

    station_at(fixed, &fixed->line[l], n0, &stations[0]);
    station_at(fixed, &fixed->line[l], n1, &stations[1]);
    line_interval(fixed, &fixed->line[l], ends, depth, values);
    if (!values->weighted)
      continue;
    for (side = 0; side < 2; side++) {
      if (out->span[side] < 0 || values->weighted_delay_high[side] > high[side])
        high[side] = values->weighted_delay_high[side];
      if (out->span[side] < 0 || values->weighted_delay_low[side] < low[side])
        low[side] = values->weighted_delay_low[side];
      out->span[side] = 0;
    }
  }
  for (side = 0; side < 2; side++)
    if (out->span[side] == 0)
      out->span[side] = ((high[side] - low[side]) >> 14) + 9;
  free(fixed);
}

/* elements that the rule takes as inside the cutoff over [n0, n1] */
void hbf_check_cone(const hbf_event_t *event, int line, int64_t n0, int64_t n1, int64_t *low, int64_t *high)
{
  struct hbf_fixed_event *fixed = calloc(1, sizeof(*fixed));
  struct hbf_check_station ends[2];

  if (!fixed)
    abort();
  hbf_fixed_setup(fixed, event, hbf.probe, hbf.apod_elements, hbf.element, hbf.channels);
  station_at(fixed, &fixed->line[line], n0, &ends[0]);
  station_at(fixed, &fixed->line[line], n1, &ends[1]);
  *low = ends[0].direction_low < ends[1].direction_low ? ends[0].direction_low : ends[1].direction_low;
  *high = ends[0].direction_high > ends[1].direction_high ? ends[0].direction_high : ends[1].direction_high;
  if (*low <= *high) {
    (*low)--;
    (*high)++;
  }
  free(fixed);
}

/* the same figures from every lane at every depth */
void hbf_check_exact(const hbf_event_t *event, struct hbf_check_result *result)
{
  struct hbf_fixed_event *fixed = calloc(1, sizeof(*fixed));
  int64_t samples = event->samples > 0 ? event->samples : 1;
  int lines = event->lines < HBF_MAX_LINES ? (int)event->lines : HBF_MAX_LINES;
  int64_t *weighted_high = malloc((size_t)samples * sizeof(int64_t));
  int64_t *weighted_low = malloc((size_t)samples * sizeof(int64_t));
  int64_t *counted_high = malloc((size_t)samples * sizeof(int64_t));
  int64_t *idle_high = malloc((size_t)samples * sizeof(int64_t));
  static struct hbf_track track[HBF_MAX_CHANNELS];
  struct hbf_track source;
  int64_t per_engine = (event->lines + hbf.engines - 1) / hbf.engines;
  int64_t engine_step = per_engine * event->fs_khz;
  int64_t engine;
  int64_t lag;
  int64_t n;
  int channels;
  int l;
  int e;

  if (!fixed || !weighted_high || !weighted_low || !counted_high || !idle_high)
    abort();
  memset(result, 0, sizeof(*result));
  result->span = -1;
  result->lag = -1;
  hbf_fixed_setup(fixed, event, hbf.probe, hbf.apod_elements, hbf.element, hbf.channels);
  channels = hbf.channels < fixed->element_count ? hbf.channels : fixed->element_count;
  for (n = 0; n < samples; n++) {
    weighted_high[n] = INT64_MIN;
    weighted_low[n] = INT64_MAX;
    counted_high[n] = INT64_MIN;
    idle_high[n] = INT64_MIN;
  }

  for (l = 0; l < lines; l++) {
    const struct hbf_fixed_line *line = &fixed->line[l];
    int64_t first_bound;
    int64_t focal_jump;
    int64_t entry_step;
    int64_t reference;
    int64_t reference_depth = 0;

    /* readiness bound at its least latency, less the lead that the ring
     * budget already holds, while no lane lies inside the aperture */
    hbf_setup_bounds(fixed, l, &first_bound, &focal_jump, &entry_step);
    reference = first_bound - 5;

    for (n = 0; n < samples; n++) {
      struct hbf_aperture aperture;
      int64_t transmit;
      int64_t line_high = INT64_MIN;

      if (n % 256 == 0) {
        hbf_seed(line, n, fixed->sx, fixed->sz, 0, 0, &source);
        for (e = 0; e < channels; e++)
          hbf_seed(line, n, fixed->ex[e], fixed->ez[e], fixed->nx[e], fixed->nz[e], &track[e]);
      } else {
        hbf_advance(line, &source);
        for (e = 0; e < channels; e++)
          hbf_advance_state(line, &track[e]);
      }
      transmit = hbf_transmit(fixed, line, n, &source);
      hbf_aperture_at(fixed, line, n, &aperture);
      /* every lane inside the aperture counts toward readiness, and only
       * weighted lanes read a window */
      for (e = 0; e < channels; e++) {
        int64_t row;

        if (!hbf_aperture_inside(&aperture, e))
          continue;
        track[e].distance = hbf_distance_root(track[e].squared);
        row = hbf_applied_delay(fixed, transmit, track[e].distance) >> HBF_FRAC_BITS;
        if (row > counted_high[n])
          counted_high[n] = row;
        if (row > line_high)
          line_high = row;
        if (!hbf_aperture_weight(&aperture, hbf.window, e, 1) || !hbf_direction_ok(fixed, &track[e]))
          continue;
        if (row > weighted_high[n])
          weighted_high[n] = row;
        if (row < weighted_low[n])
          weighted_low[n] = row;
      }

      if (line_high != INT64_MIN) {
        reference = line_high;
        reference_depth = n;
      } else {
        int64_t idle = reference + n - reference_depth;

        if (reference_depth < line->focal_sample && line->focal_sample <= n)
          idle += focal_jump;
        if (idle > idle_high[n])
          idle_high[n] = idle;
      }
    }
  }

  /* rows scaled by the rate limit, so that the engine step is exact */
  result->lead = ring_lead(fixed);
  result->ring_depth = 16 * (hbf.bank_words - 1);
  result->overwritten = -1;
  engine = (int64_t)RATE_LIMIT_KHZ * LAG_START_ROWS - engine_step;
  for (n = 0; n < samples; n++) {
    engine += engine_step;
    if (counted_high[n] != INT64_MIN && (int64_t)RATE_LIMIT_KHZ * counted_high[n] > engine)
      engine = (int64_t)RATE_LIMIT_KHZ * counted_high[n];
    if (idle_high[n] != INT64_MIN && (int64_t)RATE_LIMIT_KHZ * idle_high[n] > engine)
      engine = (int64_t)RATE_LIMIT_KHZ * idle_high[n];
    if (weighted_high[n] < weighted_low[n])
      continue;
    if (weighted_high[n] + 5 > result->reach)
      result->reach = weighted_high[n] + 5;
    if (weighted_high[n] - weighted_low[n] + 8 > result->span) {
      result->span = weighted_high[n] - weighted_low[n] + 8;
      result->span_depth = n;
    }
    lag = hbf_ceil_divide(engine - (int64_t)RATE_LIMIT_KHZ * weighted_low[n], RATE_LIMIT_KHZ) + 8;
    lag_keep(result, lag, n);
    if (result->overwritten < 0 && lag + result->lead > result->ring_depth)
      result->overwritten = n;
  }
  free(weighted_high);
  free(weighted_low);
  free(counted_high);
  free(idle_high);
  free(fixed);
}

/* hold-off figures of the register manual, exact in integers */
void hbf_check_figures(const hbf_event_t *event, const struct hbf_check_result *result, struct hbf_figures *out)
{
  int64_t fs_khz = event->fs_khz > 0 ? event->fs_khz : 1;
  int64_t lag = result->lag > 9 ? result->lag : 9;
  int64_t rows = result->ring_depth - result->lead - lag;

  out->spacing_periods = 17 + hbf_ceil_divide(result->engine_end - result->engine_start, (int64_t)RATE_LIMIT_KHZ * ROW);
  out->reach = out->spacing_periods + 4;
  if (out->reach > HBF_REACH_NONE)
    out->reach = HBF_REACH_NONE;
  out->engine = hbf_ceil_divide((out->spacing_periods + 16) * HBF_CORE_KHZ, fs_khz);
  if (out->engine > HBF_FIGURE_MAX)
    out->engine = HBF_FIGURE_MAX;
  out->change = hbf_ceil_divide(16 * (int64_t)HBF_CORE_KHZ, fs_khz);
  out->prep = 283 + 71 * ((int64_t)event->lines - 1);
  out->headroom = rows * (int64_t)HBF_CORE_KHZ / fs_khz;
  if (rows < 0)
    out->headroom = -hbf_ceil_divide(-rows * (int64_t)HBF_CORE_KHZ, fs_khz);
  if (out->headroom > HBF_FIGURE_MAX)
    out->headroom = HBF_FIGURE_MAX;
}
