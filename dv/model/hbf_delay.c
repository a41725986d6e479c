#include <math.h>
#include <stdlib.h>
#include <string.h>

#include "hbf_model_core.h"

static const int64_t cordic_angle[28] = {
    421657428, 248918915, 131521918, 66762579, 33510843, 16771758, 8387925,
    4194219,   2097141,   1048575,   524288,   262144,   131072,   65536,
    32768,     16384,     8192,      4096,      2048,      1024,      512,
    256,       128,       64,        32,        16,        8,         4};

int64_t hbf_cordic_angle(int i)
{
  return cordic_angle[i];
}

void hbf_rotate(int64_t theta, int64_t *sine, int64_t *cosine)
{
  int64_t x = 652032874;
  int64_t y = 0;
  int64_t z;
  int flip = 0;
  int i;

  if (theta > 843314857) {
    theta -= 1686629713;
    flip = 1;
  }
  if (theta < -843314857) {
    theta += 1686629713;
    flip = 1;
  }
  z = theta;
  for (i = 0; i < 28; i++) {
    int64_t x_shift = x >> i;
    int64_t y_shift = y >> i;

    if (z >= 0) {
      x -= y_shift;
      y += x_shift;
      z -= cordic_angle[i];
    } else {
      x += y_shift;
      y -= x_shift;
      z += cordic_angle[i];
    }
  }
  if (flip) {
    x = -x;
    y = -y;
  }
  *sine = (y + 32) >> 6;
  *cosine = (x + 32) >> 6;
}

int64_t hbf_vector(int64_t x, int64_t y)
{
  int64_t z = 0;
  int i;

  for (i = 0; i < 28; i++) {
    int64_t x_shift = x >> i;
    int64_t y_shift = y >> i;

    if (y >= 0) {
      x += y_shift;
      y -= x_shift;
      z += cordic_angle[i];
    } else {
      x -= y_shift;
      y += x_shift;
      z -= cordic_angle[i];
    }
  }
  return z;
}

/* nearest root of a squared distance in 2^-5 u, ties up */
int64_t hbf_distance_root(int64_t squared)
{
  if (squared < 0)
    squared = 0;
  return ((int64_t)hbf_isqrt((uint64_t)squared >> 8) + 1) >> 1;
}

/* residual of a squared distance against a tracked distance */
int64_t hbf_distance_residual(int64_t squared, int64_t distance)
{
  return squared - 1024 * (distance * distance - distance) - 256;
}

/* the hardware's update: residual against the lowest candidate, then a
 * binary search of 10 steps over q - 512 .. q + 511 */
void hbf_search_step(struct hbf_track *track, int64_t difference)
{
  int64_t candidate = track->distance - 512;
  int64_t residual = track->residual + difference + 1024 * (1024 * track->distance - 262656);
  int j;

  for (j = 9; j >= 0; j--) {
    int64_t step = (int64_t)1 << j;
    int64_t trial = residual - 1024 * step * (2 * candidate + step - 1);

    if (trial >= 0 || candidate + step <= 0) {
      candidate += step;
      residual = trial;
    }
  }
  track->distance = candidate;
  track->residual = residual;
}

static int64_t scale_position(const struct hbf_fixed_event *fixed, int64_t value)
{
  __int128 product = (__int128)value * fixed->scale + ((__int128)1 << 23);

  return (int64_t)(product >> 24);
}

static int64_t floor_divide(__int128 numerator, __int128 denominator)
{
  __int128 quotient = numerator / denominator;

  if ((numerator % denominator != 0) && ((numerator < 0) != (denominator < 0)))
    quotient--;
  return (int64_t)quotient;
}

static int64_t sign_of(int64_t value)
{
  return (value > 0) - (value < 0);
}

int64_t hbf_point_x(const struct hbf_fixed_line *line, int64_t n)
{
  return line->ox + ((n * line->dx + 1024) >> 11);
}

int64_t hbf_point_z(const struct hbf_fixed_line *line, int64_t n)
{
  return line->oz + ((n * line->dz + 1024) >> 11);
}

/* event constants as hbf_geom fixes them at prep_start */
void hbf_fixed_setup(struct hbf_fixed_event *fixed, const hbf_event_t *event, const uint32_t *probe_table,
                     const uint32_t *apod_elements, const uint32_t *element_table, int channels)
{
  int probe = (int)event->probe & 3;
  int64_t pitch;
  int l;
  int e;

  memset(fixed, 0, sizeof(*fixed));
  fixed->tx_mode = (int)event->tx_mode;
  fixed->kind = (int)(probe_table[probe * 4 + HBF_PROBE_KIND] & 3);
  fixed->element_count = (int)(probe_table[probe * 4 + HBF_PROBE_ELEMENTS] & 0xff);
  fixed->elements_capped = (int)(apod_elements[probe] & 0xff) > 128 ? 128 : (int)(apod_elements[probe] & 0xff);
  fixed->pitch = probe_table[probe * 4 + HBF_PROBE_PITCH] & 0xffffff;
  fixed->radius = probe_table[probe * 4 + HBF_PROBE_RADIUS] & 0xffffff;
  fixed->samples = (int)event->samples;
  fixed->lines = (int)event->lines;
  fixed->delay_offset = event->delay_offset;
  fixed->dir_cos = event->dir_cos;
  fixed->channels = channels;
  fixed->scale = (event->sound_mps == 0) ? 0
                 : (int64_t)(((uint64_t)event->fs_khz << 32) / (125u * (uint64_t)event->sound_mps));
  pitch = fixed->pitch;

  /* scaled element positions */
  for (e = 0; e < HBF_MAX_ELEMENTS; e++) {
    const uint32_t *word = &element_table[probe * 512 + e * 4];

    fixed->ex[e] = scale_position(fixed, hbf_sign_extend(word[HBF_ELEMENT_X], 24));
    fixed->ez[e] = scale_position(fixed, hbf_sign_extend(word[HBF_ELEMENT_Z], 24));
    fixed->nx[e] = hbf_sign_extend(word[HBF_ELEMENT_NORMAL_X], 16);
    fixed->nz[e] = hbf_sign_extend(word[HBF_ELEMENT_NORMAL_Z], 16);
  }
  fixed->cz = scale_position(fixed, -fixed->radius);

  /* transmit */
  fixed->tx = scale_position(fixed, event->tx_origin_x);
  fixed->sx = scale_position(fixed, event->tx_source_x);
  fixed->sz = scale_position(fixed, event->tx_source_z);
  {
    int64_t delta_x = fixed->sx - fixed->tx;
    int64_t squared = delta_x * delta_x + fixed->sz * fixed->sz;
    int64_t root = ((int64_t)hbf_isqrt((uint64_t)(4 * squared)) + 1) >> 1;

    fixed->base = (fixed->tx_mode == HBF_TX_DIVERGING) ? -root * 4096 : root * 4096;
    hbf_rotate((int64_t)event->tx_angle * 32768, &fixed->ts, &fixed->tc);
  }

  /* lines */
  for (l = 0; l < HBF_MAX_LINES; l++) {
    struct hbf_fixed_line *line = &fixed->line[l];
    int64_t pos = (fixed->kind == HBF_KIND_PHASED) ? event->line_pos0
                                                    : event->line_pos0 + (int64_t)l * event->line_pos_step;
    int64_t steer = event->steer0 + (int64_t)l * event->steer_step;
    int64_t index = pos >> 8;
    int64_t fraction;
    int64_t theta;
    int64_t last = fixed->element_count - 2;

    if (index < 0)
      index = 0;
    if (index > last)
      index = last;
    if (index < 0)
      index = 0;
    if (index > HBF_MAX_ELEMENTS - 2)
      index = HBF_MAX_ELEMENTS - 2;
    fraction = pos - 256 * index;
    line->pos = pos;
    line->steer = steer;
    line->ox = fixed->ex[index] + ((fraction * (fixed->ex[index + 1] - fixed->ex[index]) + 128) >> 8);
    line->oz = fixed->ez[index] + ((fraction * (fixed->ez[index + 1] - fixed->ez[index]) + 128) >> 8);

    theta = steer * 32768;
    if (fixed->kind == HBF_KIND_CONVEX)
      theta += hbf_vector((line->oz - fixed->cz) * 65536, line->ox * 65536);
    hbf_rotate(theta, &line->dx, &line->dz);
    line->n2 = line->dx * line->dx + line->dz * line->dz;
    line->s2 = (line->n2 + ((int64_t)1 << 21)) >> 22;
    line->diff2 = 2 * line->s2;

    /* focal crossing */
    line->focal_sample = 0;
    if (fixed->tx_mode == HBF_TX_FOCUSED) {
      __int128 along = (__int128)(line->ox - fixed->sx) * line->dx + (__int128)(line->oz - fixed->sz) * line->dz;

      if (along < 0) {
        int64_t crossing = -floor_divide(along * 2048, line->n2);

        line->focal_sample = crossing < fixed->samples ? crossing : fixed->samples;
      }
    }

    /* aperture */
    if (fixed->kind == HBF_KIND_LINEAR) {
      line->ap_center0 = pos * 256;
      line->ap_center_step = (pitch && event->fs_khz)
                                 ? sign_of(line->dx) * floor_divide((__int128)4000 * event->sound_mps * llabs(line->dx),
                                                                    (__int128)pitch * event->fs_khz)
                                 : 0;
    } else if (fixed->kind == HBF_KIND_CONVEX) {
      line->ap_center0 = pos * 256 + (pitch ? sign_of(steer) * floor_divide((__int128)4 * llabs(steer) * fixed->radius, pitch) : 0);
      line->ap_center_step = 0;
    } else {
      line->ap_center0 = (int64_t)(fixed->element_count - 1) * 32768;
      line->ap_center_step = 0;
    }
    line->ap_center0 = hbf_saturate(line->ap_center0, 24);
    if (event->fnum && pitch && event->fs_khz) {
      int64_t step = floor_divide((__int128)64000 * event->sound_mps * ((__int128)1 << 24),
                                  (__int128)event->fnum * pitch * event->fs_khz);

      line->ap_half_step = step < ((int64_t)1 << 24) - 1 ? step : ((int64_t)1 << 24) - 1;
    }
  }
}

/* seed of a tracked distance from the depth-n0 sample point to (px, pz) */
void hbf_seed(const struct hbf_fixed_line *line, int64_t n0, int64_t x, int64_t z, int64_t nx, int64_t nz,
              struct hbf_track *track)
{
  int64_t vx = hbf_point_x(line, n0) - x;
  int64_t vz = hbf_point_z(line, n0) - z;

  track->squared = vx * vx + vz * vz;
  track->difference = 2 * ((vx * line->dx + vz * line->dz + 1024) >> 11) + line->s2;
  track->projection = (vx * nx + vz * nz + 1024) >> 11;
  track->projection_step = (line->dx * nx + line->dz * nz + ((int64_t)1 << 21)) >> 22;
  track->distance = hbf_distance_root(track->squared);
  track->residual = hbf_distance_residual(track->squared, track->distance);
}

void hbf_advance(const struct hbf_fixed_line *line, struct hbf_track *track)
{
  int64_t difference = track->difference;

  hbf_advance_state(line, track);
  hbf_search_step(track, difference);
}

/* the distance is left stale, for lanes outside the aperture */
void hbf_advance_state(const struct hbf_fixed_line *line, struct hbf_track *track)
{
  track->squared += track->difference;
  track->difference += line->diff2;
  track->projection += track->projection_step;
}

/* transmit distance of depth n in 2^-22 u, from a tracked source distance */
int64_t hbf_transmit(const struct hbf_fixed_event *fixed, const struct hbf_fixed_line *line, int64_t n,
                     const struct hbf_track *source)
{
  int64_t n0 = n - n % 256;

  if (fixed->tx_mode == HBF_TX_PLANE) {
    int64_t start = ((hbf_point_x(line, n0) - fixed->tx) * fixed->ts + hbf_point_z(line, n0) * fixed->tc + 2048) >> 12;
    int64_t step = (line->dx * fixed->ts + line->dz * fixed->tc + ((int64_t)1 << 22)) >> 23;

    return start + (n - n0) * step;
  }
  if (fixed->tx_mode == HBF_TX_FOCUSED && n < line->focal_sample)
    return fixed->base - source->distance * ((int64_t)1 << 17);
  return fixed->base + source->distance * ((int64_t)1 << 17);
}

/* applied delay in 1/128 sample */
int64_t hbf_applied_delay(const struct hbf_fixed_event *fixed, int64_t transmit, int64_t distance)
{
  int64_t sum = transmit + distance * ((int64_t)1 << 17);

  return hbf_round_half_even(sum, 19) + 8 * fixed->delay_offset;
}

int hbf_direction_ok(const struct hbf_fixed_event *fixed, const struct hbf_track *track)
{
  return track->distance == 0 || 64 * track->projection >= fixed->dir_cos * track->distance;
}

/* state of depth n by the closed form from its block seed */
void hbf_track_at(const struct hbf_fixed_line *line, int64_t n, int64_t x, int64_t z, int64_t nx, int64_t nz,
                  struct hbf_track *track)
{
  int64_t n0 = n - n % 256;
  int64_t k = n - n0;

  hbf_seed(line, n0, x, z, nx, nz, track);
  track->squared += k * track->difference + k * (k - 1) / 2 * line->diff2;
  track->difference += k * line->diff2;
  track->projection += k * track->projection_step;
  track->distance = hbf_distance_root(track->squared);
  track->residual = hbf_distance_residual(track->squared, track->distance);
}

/* aperture of a line at depth n, with the reciprocal of its half-width */
void hbf_aperture_at(const struct hbf_fixed_event *fixed, const struct hbf_fixed_line *line, int64_t n,
                     struct hbf_aperture *aperture)
{
  int64_t elements = fixed->elements_capped;
  int64_t half = n * line->ap_half_step;
  int64_t normalized;
  int64_t seed;
  int k;

  if (half > elements * ((int64_t)1 << 23))
    half = elements * ((int64_t)1 << 23);
  if (half < ((int64_t)1 << 23))
    half = (int64_t)1 << 23;
  aperture->elements = elements;
  aperture->centre = line->ap_center0 * 256 + n * line->ap_center_step;
  aperture->half = half;

  for (k = 0; ((int64_t)2 << k) <= half; k++)
    ;
  aperture->shift = k - 15;
  normalized = half >> aperture->shift;
  seed = ((int64_t)1 << 23) / (129 + 2 * ((normalized >> 9) % 64));
  aperture->reciprocal = (seed * (((int64_t)1 << 17) - ((normalized * seed) >> 15))) >> 16;
}

int hbf_aperture_inside(const struct hbf_aperture *aperture, int element)
{
  int64_t offset = (int64_t)element * ((int64_t)1 << 24) - aperture->centre;

  return element < aperture->elements && offset >= -aperture->half && offset <= aperture->half;
}

int hbf_aperture_weight(const struct hbf_aperture *aperture, const uint16_t *window, int element, int direction_ok)
{
  int64_t offset = (int64_t)element * ((int64_t)1 << 24) - aperture->centre;
  int64_t index;

  if (!direction_ok || !hbf_aperture_inside(aperture, element))
    return 0;
  index = (((offset >> aperture->shift) * aperture->reciprocal) >> 24) + 128;
  if (index < 0)
    index = 0;
  if (index > 255)
    index = 255;
  return window[index];
}

/* weight of element i at depth n */
int hbf_weight(const struct hbf_fixed_event *fixed, const struct hbf_fixed_line *line, const uint16_t *window,
               int64_t n, int element, int direction_ok)
{
  struct hbf_aperture aperture;

  hbf_aperture_at(fixed, line, n, &aperture);
  return hbf_aperture_weight(&aperture, window, element, direction_ok);
}

/* readiness fields of the line setup */
void hbf_setup_bounds(const struct hbf_fixed_event *fixed, int line_index, int64_t *first_bound, int64_t *focal_jump,
                      int64_t *entry_step)
{
  const struct hbf_fixed_line *line = &fixed->line[line_index];
  int64_t pitch = (fixed->pitch * fixed->scale + ((int64_t)1 << 23)) >> 24;
  int64_t largest = 0;
  int64_t centre = line->ap_center0;
  int elements = fixed->element_count;
  struct hbf_track source;
  int e;

  *entry_step = (pitch >> 14) + 2 < 255 ? (pitch >> 14) + 2 : 255;

  *focal_jump = 0;
  if (line->focal_sample > 0 && line->focal_sample < fixed->samples) {
    int64_t vx = hbf_point_x(line, line->focal_sample) - fixed->sx;
    int64_t vz = hbf_point_z(line, line->focal_sample) - fixed->sz;

    *focal_jump = (hbf_distance_root(vx * vx + vz * vz) >> 8) + 2;
  }

  /* largest receive distance at depth 0 over the elements that have a lane
   * within 1.5 elements of the aperture centre, clamped to the array, so
   * that a centre off the array still counts its nearest elements */
  if (elements > fixed->channels)
    elements = fixed->channels;
  if (elements > HBF_MAX_ELEMENTS)
    elements = HBF_MAX_ELEMENTS;
  if (centre > (int64_t)(elements - 1) * 65536)
    centre = (int64_t)(elements - 1) * 65536;
  if (centre < 0)
    centre = 0;
  for (e = 0; e < elements; e++) {
    int64_t offset = (int64_t)e * 65536 - centre;
    struct hbf_track track;

    if (offset < -3 * 32768 || offset > 3 * 32768)
      continue;
    hbf_seed(line, 0, fixed->ex[e], fixed->ez[e], fixed->nx[e], fixed->nz[e], &track);
    if (track.distance > largest)
      largest = track.distance;
  }

  /* transmit distance at depth 0 */
  hbf_seed(line, 0, fixed->sx, fixed->sz, 0, 0, &source);
  *first_bound = (hbf_applied_delay(fixed, hbf_transmit(fixed, line, 0, &source), largest) >> HBF_FRAC_BITS) + 5;
}
