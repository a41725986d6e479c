#include <math.h>
#include <stdlib.h>

#include "hbf_model_core.h"

struct hbf_scene hbf_scene_state = {1, HBF_SCENE_NONE, 1, 2000, 0, 0, 60, 0, 0, NULL, NULL, NULL};

/* every scene a trigger may still refer to, released only at init */
static struct hbf_scene **snapshots;
static int snapshot_count;
static double **arrays;
static int array_count;

static uint64_t mix64(uint64_t value)
{
  value += 0x9e3779b97f4a7c15ull;
  value = (value ^ (value >> 30)) * 0xbf58476d1ce4e5b9ull;
  value = (value ^ (value >> 27)) * 0x94d049bb133111ebull;
  return value ^ (value >> 31);
}

static double uniform(uint64_t *state)
{
  *state = mix64(*state);
  return ((*state >> 11) + 0.5) * (1.0 / 9007199254740992.0);
}

static double gaussian(uint64_t *state)
{
  double radius = sqrt(-2.0 * log(uniform(state)));

  return radius * cos(2.0 * HBF_PI * uniform(state));
}

static void add_scatterer(struct hbf_scene *scene, int *capacity, double x, double z, double strength)
{
  if (scene->count == *capacity) {
    *capacity = *capacity ? *capacity * 2 : 256;
    scene->x = realloc(scene->x, *capacity * sizeof(double));
    scene->z = realloc(scene->z, *capacity * sizeof(double));
    scene->strength = realloc(scene->strength, *capacity * sizeof(double));
  }
  scene->x[scene->count] = x;
  scene->z[scene->count] = z;
  scene->strength[scene->count] = strength;
  scene->count++;
}

void hbf_scene_build(int kind, unsigned seed)
{
  struct hbf_scene *scene = &hbf_scene_state;
  uint64_t state = mix64(seed ^ 0x5ce4e5ull);
  int capacity = 0;
  int i;

  scene->x = NULL;
  scene->z = NULL;
  scene->strength = NULL;
  scene->count = 0;
  scene->kind = kind;
  scene->generation++;
  scene->seed = seed;

  /* point grid, jittered by the seed */
  if (kind == HBF_SCENE_POINTS) {
    double jitter_x = (uniform(&state) - 0.5) * 1e-3;
    double jitter_z = (uniform(&state) - 0.5) * 1e-3;
    double x;
    double z;

    for (z = 5e-3; z < 150.1e-3; z += 5e-3)
      for (x = -15e-3; x < 15.1e-3; x += 5e-3)
        add_scatterer(scene, &capacity, x + jitter_x, z + jitter_z, 1.0);
  }

  /* speckle phantom */
  if (kind == HBF_SCENE_SPECKLE) {
    for (i = 0; i < 6000; i++) {
      double x = (uniform(&state) - 0.5) * 60e-3;
      double z = 2e-3 + uniform(&state) * 108e-3;

      add_scatterer(scene, &capacity, x, z, gaussian(&state));
    }
  }

  arrays = realloc(arrays, (array_count + 3) * sizeof(*arrays));
  arrays[array_count++] = scene->x;
  arrays[array_count++] = scene->z;
  arrays[array_count++] = scene->strength;
}

/* the scene as it stands, frozen for a trigger */
const struct hbf_scene *hbf_scene_snapshot(void)
{
  struct hbf_scene *copy;

  if (snapshot_count > 0 && snapshots[snapshot_count - 1]->generation == hbf_scene_state.generation)
    return snapshots[snapshot_count - 1];
  copy = malloc(sizeof(*copy));
  *copy = hbf_scene_state;
  snapshots = realloc(snapshots, (snapshot_count + 1) * sizeof(*snapshots));
  snapshots[snapshot_count++] = copy;
  return copy;
}

void hbf_scene_release(void)
{
  int i;

  for (i = 0; i < snapshot_count; i++)
    free(snapshots[i]);
  for (i = 0; i < array_count; i++)
    free(arrays[i]);
  free(snapshots);
  free(arrays);
  snapshots = NULL;
  arrays = NULL;
  snapshot_count = 0;
  array_count = 0;
  hbf_scene_state.x = NULL;
  hbf_scene_state.z = NULL;
  hbf_scene_state.strength = NULL;
  hbf_scene_state.count = 0;
  hbf_scene_state.generation++;
}

double hbf_noise(unsigned seed, int trigger, int channel, int k)
{
  uint64_t state = mix64(((uint64_t)seed << 32) ^ (uint64_t)(uint32_t)trigger);

  state = mix64(state ^ ((uint64_t)(uint32_t)channel << 40) ^ (uint64_t)(uint32_t)k);
  return gaussian(&state);
}

/* gaussian-modulated sine with its half length in seconds */
double hbf_pulse(double centre_hz, int bandwidth_percent, double time, double *support)
{
  double half_width = 0.5 * centre_hz * (bandwidth_percent > 0 ? bandwidth_percent : 60) / 100.0;
  double sigma = sqrt(2.0 * log(2.0)) / (2.0 * HBF_PI * half_width);

  if (support)
    *support = 5.0 * sigma;
  if (fabs(time) > 5.0 * sigma)
    return 0.0;
  return exp(-0.5 * time * time / (sigma * sigma)) * cos(2.0 * HBF_PI * centre_hz * time);
}

double hbf_scene_peak(const struct hbf_scene *scene)
{
  double peak = 0.0;
  int i;

  for (i = 0; i < scene->count; i++)
    if (fabs(scene->strength[i]) > peak)
      peak = fabs(scene->strength[i]);
  return peak > 0.0 ? peak : 1.0;
}

static const double *sort_key;

static int compare_arrival(const void *a, const void *b)
{
  double left = sort_key[*(const int *)a];
  double right = sort_key[*(const int *)b];

  return (left > right) - (left < right);
}

/* neighbouring channels see nearly the same order, so each channel starts
 * from the order of the one before and finishes with an insertion sort */
int hbf_scene_has_echo(const struct hbf_scene *scene)
{
  return scene->count > 0 || scene->kind == HBF_SCENE_LINE_POINTS;
}

/* point targets on the lines of one event */
static int line_points(const struct hbf_geometry *geometry, double **x, double **z, double **strength)
{
  int lines = geometry->lines < HBF_MAX_LINES ? geometry->lines : HBF_MAX_LINES;
  int per_line = geometry->samples > 64 ? (geometry->samples - 64 + 127) / 128 : 0;
  int count = 0;
  int line;
  int n;

  *x = malloc((lines * per_line + 1) * sizeof(double));
  *z = malloc((lines * per_line + 1) * sizeof(double));
  *strength = malloc((lines * per_line + 1) * sizeof(double));
  for (line = 0; line < lines; line++) {
    for (n = 64; n < geometry->samples; n += 128) {
      hbf_geometry_point(geometry, line, n, &(*x)[count], &(*z)[count]);
      (*strength)[count] = 1.0;
      count++;
    }
  }
  return count;
}

void hbf_echo_prepare(struct hbf_echo *echo, const struct hbf_geometry *geometry, const struct hbf_scene *scene)
{
  const double *scatterer_x = scene->x;
  const double *scatterer_z = scene->z;
  const double *strength = scene->strength;
  double *own_x = NULL;
  double *own_z = NULL;
  double *own_strength = NULL;
  int count = scene->count;
  int *order;
  double *time;
  int channel;
  int i;

  if (scene->kind == HBF_SCENE_LINE_POINTS) {
    count = line_points(geometry, &own_x, &own_z, &own_strength);
    scatterer_x = own_x;
    scatterer_z = own_z;
    strength = own_strength;
  }
  order = malloc((count + 1) * sizeof(int));
  time = malloc((count + 1) * sizeof(double));
  hbf_echo_free(echo);
  echo->scene = scene;
  echo->geometry = *geometry;
  echo->scale = scene->amplitude / (scene->kind == HBF_SCENE_LINE_POINTS ? 1.0 : hbf_scene_peak(scene));
  hbf_pulse(geometry->centre_hz, scene->bandwidth_percent, 0.0, &echo->support);
  echo->support *= geometry->fs;
  echo->count = count;
  for (i = 0; i < count; i++)
    order[i] = i;

  for (channel = 0; channel < geometry->elements; channel++) {
    double *arrival = malloc(2 * (count + 1) * sizeof(double));

    for (i = 0; i < count; i++)
      time[i] = hbf_geometry_delay(geometry, scatterer_x[i], scatterer_z[i], channel);
    if (channel == 0) {
      sort_key = time;
      qsort(order, count, sizeof(int), compare_arrival);
    } else {
      for (i = 1; i < count; i++) {
        int moving = order[i];
        int j = i;

        while (j > 0 && time[order[j - 1]] > time[moving]) {
          order[j] = order[j - 1];
          j--;
        }
        order[j] = moving;
      }
    }
    for (i = 0; i < count; i++) {
      arrival[2 * i] = time[order[i]];
      arrival[2 * i + 1] = strength[order[i]];
    }
    echo->arrival[channel] = arrival;
  }
  free(order);
  free(time);
  free(own_x);
  free(own_z);
  free(own_strength);
}

void hbf_echo_free(struct hbf_echo *echo)
{
  int channel;

  for (channel = 0; channel < HBF_MAX_ELEMENTS; channel++) {
    free(echo->arrival[channel]);
    echo->arrival[channel] = NULL;
  }
  echo->count = 0;
}

/* exact echo of a channel in ADC codes at a time in samples after the trigger */
double hbf_echo_exact(const struct hbf_echo *echo, int channel, double sample_time)
{
  const double *arrival = echo->arrival[channel];
  const struct hbf_geometry *geometry = &echo->geometry;
  int low = 0;
  int high = echo->count;
  double sum = 0.0;

  if (!arrival)
    return 0.0;
  while (low < high) {
    int middle = (low + high) / 2;

    if (arrival[2 * middle] < sample_time - echo->support)
      low = middle + 1;
    else
      high = middle;
  }
  for (; low < echo->count && arrival[2 * low] <= sample_time + echo->support; low++)
    sum += arrival[2 * low + 1] *
           hbf_pulse(geometry->centre_hz, echo->scene->bandwidth_percent,
                     (sample_time - arrival[2 * low]) / geometry->fs, NULL);
  return sum * echo->scale;
}

/* echo of one channel at consecutive rows, unrounded and without noise.
 * each pulse is stepped by recurrences of its carrier and envelope instead
 * of calling exp and cos per sample, which is ten times faster and stays
 * within 1e-12 of hbf_pulse */
void hbf_echo_render_exact(const struct hbf_echo *echo, int channel, int first_row, int rows, double *value)
{
  const struct hbf_geometry *geometry = &echo->geometry;
  const struct hbf_scene *scene = echo->scene;
  const double *arrival = echo->arrival[channel];
  double half_width = 0.5 * geometry->centre_hz * (scene->bandwidth_percent > 0 ? scene->bandwidth_percent : 60) / 100.0;
  double sigma = sqrt(2.0 * log(2.0)) / (2.0 * HBF_PI * half_width) * geometry->fs;
  double omega = 2.0 * HBF_PI * geometry->centre_hz / geometry->fs;
  double step_cos = cos(omega);
  double step_sin = sin(omega);
  double decay = exp(-1.0 / (sigma * sigma));
  int i;
  int k;

  for (k = 0; k < rows; k++)
    value[k] = 0.0;
  if (!arrival)
    return;
  for (i = 0; i < echo->count; i++) {
    int begin = (int)ceil(arrival[2 * i] - echo->support) - first_row;
    int end = (int)floor(arrival[2 * i] + echo->support) - first_row;
    double time;
    double envelope;
    double ratio;
    double carrier_cos;
    double carrier_sin;
    double amplitude = echo->scale * arrival[2 * i + 1];

    if (begin < 0)
      begin = 0;
    if (end >= rows)
      end = rows - 1;
    if (begin > end)
      continue;
    time = first_row + begin - arrival[2 * i];
    envelope = exp(-0.5 * time * time / (sigma * sigma));
    ratio = exp(-(2.0 * time + 1.0) / (2.0 * sigma * sigma));
    carrier_cos = cos(omega * time);
    carrier_sin = sin(omega * time);
    for (k = begin; k <= end; k++) {
      double next_cos = carrier_cos * step_cos - carrier_sin * step_sin;

      value[k] += amplitude * envelope * carrier_cos;
      carrier_sin = carrier_sin * step_cos + carrier_cos * step_sin;
      carrier_cos = next_cos;
      envelope *= ratio;
      ratio *= decay;
    }
  }
}

/* samples of every channel of one trigger with noise, rounded and
 * saturated to 14 bits */
void hbf_echo_render(const struct hbf_echo *echo, int trigger, int first_row, int rows, int16_t *samples)
{
  const struct hbf_scene *scene = echo->scene;
  double *value = malloc(rows * sizeof(double));
  int channel;
  int k;

  for (channel = 0; channel < echo->geometry.elements; channel++) {
    hbf_echo_render_exact(echo, channel, first_row, rows, value);
    for (k = 0; k < rows; k++) {
      double noise = scene->noise_rms ? scene->noise_rms * hbf_noise(scene->seed, trigger, channel, first_row + k) : 0.0;

      samples[channel * rows + k] = (int16_t)hbf_saturate(lround(noise + value[k]), HBF_SAMPLE_BITS);
    }
  }
  free(value);
}
