#include <math.h>
#include <string.h>

#include "hbf_model_core.h"

static const double metres_per_unit = 0.125e-6;

/* configured geometry of an event in double precision */
void hbf_geometry_setup(struct hbf_geometry *geometry, const hbf_event_t *event, const uint32_t *probe_table,
                        const uint32_t *element_table, int channels)
{
  int probe = (int)event->probe & 3;
  int kind = (int)(probe_table[probe * 4 + HBF_PROBE_KIND] & 3);
  int element_count = (int)(probe_table[probe * 4 + HBF_PROBE_ELEMENTS] & 0xff);
  double radius = (probe_table[probe * 4 + HBF_PROBE_RADIUS] & 0xffffff) * metres_per_unit;
  double step;
  double source_distance;
  int l;
  int e;

  memset(geometry, 0, sizeof(*geometry));
  geometry->fs = event->fs_khz * 1e3;
  geometry->sound = event->sound_mps;
  geometry->elements = channels;
  geometry->samples = (int)event->samples;
  for (e = 0; e < HBF_MAX_ELEMENTS; e++) {
    const uint32_t *word = &element_table[probe * 512 + e * 4];

    geometry->element_x[e] = hbf_sign_extend(word[HBF_ELEMENT_X], 24) * metres_per_unit;
    geometry->element_z[e] = hbf_sign_extend(word[HBF_ELEMENT_Z], 24) * metres_per_unit;
  }

  geometry->tx_mode = (int)event->tx_mode;
  geometry->tx_origin_x = event->tx_origin_x * metres_per_unit;
  geometry->tx_origin_z = 0.0;
  geometry->source_x = event->tx_source_x * metres_per_unit;
  geometry->source_z = event->tx_source_z * metres_per_unit;
  geometry->tx_angle = event->tx_angle * ldexp(1.0, -14);
  geometry->delay_offset = event->delay_offset / 16.0;
  source_distance = hypot(geometry->source_x - geometry->tx_origin_x, geometry->source_z);
  geometry->source_distance = source_distance;
  geometry->axis_x = source_distance > 0 ? (geometry->source_x - geometry->tx_origin_x) / source_distance : 0.0;
  geometry->axis_z = source_distance > 0 ? geometry->source_z / source_distance : 1.0;

  geometry->lines = (int)event->lines;
  step = 0.5 * geometry->sound / geometry->fs;
  for (l = 0; l < HBF_MAX_LINES; l++) {
    double pos = (kind == HBF_KIND_PHASED ? event->line_pos0 : event->line_pos0 + (double)l * event->line_pos_step) / 256.0;
    double steer = (event->steer0 + (double)l * event->steer_step) * ldexp(1.0, -14);
    int index = (int)floor(pos);
    double fraction;
    double theta = steer;
    double along;

    if (index > element_count - 2)
      index = element_count - 2;
    if (index < 0)
      index = 0;
    if (index > HBF_MAX_ELEMENTS - 2)
      index = HBF_MAX_ELEMENTS - 2;
    fraction = pos - index;
    geometry->line_x[l] = geometry->element_x[index] + fraction * (geometry->element_x[index + 1] - geometry->element_x[index]);
    geometry->line_z[l] = geometry->element_z[index] + fraction * (geometry->element_z[index + 1] - geometry->element_z[index]);
    if (kind == HBF_KIND_CONVEX)
      theta += atan2(geometry->line_x[l], geometry->line_z[l] + radius);
    geometry->line_dir_x[l] = sin(theta);
    geometry->line_dir_z[l] = cos(theta);

    /* focal crossing: first sample at or past the plane through the source */
    geometry->focal_sample[l] = 0;
    along = (geometry->line_x[l] - geometry->source_x) * geometry->line_dir_x[l] +
            (geometry->line_z[l] - geometry->source_z) * geometry->line_dir_z[l];
    if (geometry->tx_mode == HBF_TX_FOCUSED && along < 0) {
      double crossing = ceil(-along / step);

      geometry->focal_sample[l] = crossing < geometry->samples ? (int)crossing : geometry->samples;
    }
  }
}

/* transmit distance in metres, converging before the focus */
static double transmit_distance(const struct hbf_geometry *geometry, double x, double z, int before_focus)
{
  double point_to_source;

  if (geometry->tx_mode == HBF_TX_PLANE)
    return (x - geometry->tx_origin_x) * sin(geometry->tx_angle) + z * cos(geometry->tx_angle);
  point_to_source = hypot(x - geometry->source_x, z - geometry->source_z);
  if (geometry->tx_mode == HBF_TX_DIVERGING)
    return point_to_source - geometry->source_distance;
  return before_focus ? geometry->source_distance - point_to_source : geometry->source_distance + point_to_source;
}

/* echo arrival of a scatterer in samples, delay offset included */
double hbf_geometry_delay(const struct hbf_geometry *geometry, double x, double z, int element)
{
  double receive = hypot(x - geometry->element_x[element], z - geometry->element_z[element]);
  int before = (x - geometry->source_x) * geometry->axis_x + (z - geometry->source_z) * geometry->axis_z < 0;
  double transmit = transmit_distance(geometry, x, z, before);

  return (transmit + receive) * geometry->fs / geometry->sound + geometry->delay_offset;
}

void hbf_geometry_point(const struct hbf_geometry *geometry, int line, int depth, double *x, double *z)
{
  double step = 0.5 * geometry->sound / geometry->fs;

  *x = geometry->line_x[line] + depth * step * geometry->line_dir_x[line];
  *z = geometry->line_z[line] + depth * step * geometry->line_dir_z[line];
}

/* round-trip delay in samples that the beamformer should apply */
double hbf_geometry_line_delay(const struct hbf_geometry *geometry, int line, int depth, int element)
{
  double x;
  double z;
  double receive;
  double transmit;

  hbf_geometry_point(geometry, line, depth, &x, &z);
  receive = hypot(x - geometry->element_x[element], z - geometry->element_z[element]);
  transmit = transmit_distance(geometry, x, z, depth < geometry->focal_sample[line]);
  return (transmit + receive) * geometry->fs / geometry->sound + geometry->delay_offset;
}
