#ifndef HBF_MODEL_CORE_H
#define HBF_MODEL_CORE_H

#include <stdint.h>

#include "hbf_model.h"
#include "hbf_regs.h"

#define HBF_LANES 16
#define HBF_MAX_CHANNELS 128
#define HBF_MAX_ELEMENTS 128
#define HBF_SLOTS 4
#define HBF_MAX_LINES 32
#define HBF_PROBES 4
#define HBF_EVENTS 64
#define HBF_CONTEXTS 4
#define HBF_TAPS 8
#define HBF_PHASES 16
#define HBF_ROWS 17
#define HBF_INTERP_SETS 2
#define HBF_SUBPHASE_BITS 3
#define HBF_FRAC_BITS 7
#define HBF_WINDOW_PRE 3
#define HBF_WINDOW_ENTRIES 256
#define HBF_IQ_TAPS 64
#define HBF_IQ_SETS 4
#define HBF_SAMPLE_BITS 14
#define HBF_PI 3.14159265358979323846

#define HBF_SCENE_NONE -1

/* fixed point */
int64_t hbf_saturate(int64_t value, int bits);
int64_t hbf_round_half_up(int64_t value, int shift);
int64_t hbf_round_half_even(int64_t value, int shift);
int64_t hbf_sign_extend(uint64_t value, int bits);
uint64_t hbf_isqrt(uint64_t value);
uint64_t hbf_isqrt_bitwise(uint64_t value);
int64_t hbf_isqrt_wide(__int128 value);
int64_t hbf_hypot_wide(int64_t x, int64_t z);
int64_t hbf_ceil_divide(int64_t numerator, int64_t denominator);

/* summation and baseband */
struct hbf_iq_setup {
  int decim;
  int taps;
  int shift;
  uint32_t nco_step;
  int16_t coef[HBF_IQ_TAPS];
};

int32_t hbf_rf_round(int64_t accumulator, int shift);
int64_t hbf_interpolate(const int16_t table[HBF_ROWS][HBF_TAPS], int fraction, const int *window);
double hbf_interpolate_exact(const int16_t table[HBF_ROWS][HBF_TAPS], int fraction, const double *window);
int32_t hbf_cosine(int index);
void hbf_mix(int32_t rf, int depth, uint32_t nco_step, int32_t *i_value, int32_t *q_value);
int hbf_iq_line(const int32_t *rf, int length, const struct hbf_iq_setup *setup,
                int32_t *i_out, int32_t *q_out);

/* fixed-point geometry of one event, in 2^-10 u unless noted */
struct hbf_fixed_line {
  int64_t pos;
  int64_t steer;
  int64_t ox;
  int64_t oz;
  int64_t dx;
  int64_t dz;
  int64_t n2;
  int64_t s2;
  int64_t diff2;
  int64_t focal_sample;
  int64_t ap_center0;
  int64_t ap_center_step;
  int64_t ap_half_step;
};

struct hbf_fixed_event {
  int kind;
  int element_count;
  int elements_capped;
  int tx_mode;
  int samples;
  int lines;
  int channels;
  int64_t scale;
  int64_t pitch;
  int64_t radius;
  int64_t cz;
  int64_t ex[HBF_MAX_ELEMENTS];
  int64_t ez[HBF_MAX_ELEMENTS];
  int64_t nx[HBF_MAX_ELEMENTS];
  int64_t nz[HBF_MAX_ELEMENTS];
  int64_t tx;
  int64_t sx;
  int64_t sz;
  int64_t base;
  int64_t ts;
  int64_t tc;
  int64_t delay_offset;
  int64_t dir_cos;
  struct hbf_fixed_line line[HBF_MAX_LINES];
};

struct hbf_track {
  int64_t squared;
  int64_t difference;
  int64_t projection;
  int64_t projection_step;
  int64_t distance;
  int64_t residual;
};

struct hbf_aperture {
  int64_t elements;
  int64_t centre;
  int64_t half;
  int64_t reciprocal;
  int shift;
};

int64_t hbf_cordic_angle(int i);
void hbf_advance_state(const struct hbf_fixed_line *line, struct hbf_track *track);
void hbf_aperture_at(const struct hbf_fixed_event *fixed, const struct hbf_fixed_line *line, int64_t n,
                     struct hbf_aperture *aperture);
int hbf_aperture_inside(const struct hbf_aperture *aperture, int element);
int hbf_aperture_weight(const struct hbf_aperture *aperture, const uint16_t *window, int element, int direction_ok);
void hbf_rotate(int64_t theta, int64_t *sine, int64_t *cosine);
int64_t hbf_vector(int64_t x, int64_t y);
int64_t hbf_distance_root(int64_t squared);
int64_t hbf_distance_residual(int64_t squared, int64_t distance);
void hbf_search_step(struct hbf_track *track, int64_t difference);
int64_t hbf_point_x(const struct hbf_fixed_line *line, int64_t n);
int64_t hbf_point_z(const struct hbf_fixed_line *line, int64_t n);
void hbf_fixed_setup(struct hbf_fixed_event *fixed, const hbf_event_t *event, const uint32_t *probe_table,
                     const uint32_t *apod_elements, const uint32_t *element_table, int channels);
void hbf_seed(const struct hbf_fixed_line *line, int64_t n0, int64_t x, int64_t z, int64_t nx, int64_t nz,
              struct hbf_track *track);
void hbf_advance(const struct hbf_fixed_line *line, struct hbf_track *track);
void hbf_track_at(const struct hbf_fixed_line *line, int64_t n, int64_t x, int64_t z, int64_t nx, int64_t nz,
                  struct hbf_track *track);
int64_t hbf_transmit(const struct hbf_fixed_event *fixed, const struct hbf_fixed_line *line, int64_t n,
                     const struct hbf_track *source);
int64_t hbf_applied_delay(const struct hbf_fixed_event *fixed, int64_t transmit, int64_t distance);
int hbf_direction_ok(const struct hbf_fixed_event *fixed, const struct hbf_track *track);
void hbf_setup_bounds(const struct hbf_fixed_event *fixed, int line_index, int64_t *first_bound, int64_t *focal_jump,
                      int64_t *entry_step);
int hbf_weight(const struct hbf_fixed_event *fixed, const struct hbf_fixed_line *line, const uint16_t *window,
               int64_t n, int element, int direction_ok);

/* double-precision geometry of one event, in metres and seconds */
struct hbf_geometry {
  double fs;
  double sound;
  int elements;
  int samples;
  double element_x[HBF_MAX_ELEMENTS];
  double element_z[HBF_MAX_ELEMENTS];
  int tx_mode;
  double tx_origin_x;
  double tx_origin_z;
  double source_x;
  double source_z;
  double source_distance;
  double axis_x;
  double axis_z;
  double tx_angle;
  double delay_offset;
  int lines;
  double line_x[HBF_MAX_LINES];
  double line_z[HBF_MAX_LINES];
  double line_dir_x[HBF_MAX_LINES];
  double line_dir_z[HBF_MAX_LINES];
  int focal_sample[HBF_MAX_LINES];
  double centre_hz;
};

void hbf_geometry_setup(struct hbf_geometry *geometry, const hbf_event_t *event, const uint32_t *probe_table,
                        const uint32_t *element_table, int channels);
double hbf_geometry_delay(const struct hbf_geometry *geometry, double x, double z, int element);
void hbf_geometry_point(const struct hbf_geometry *geometry, int line, int depth, double *x, double *z);
double hbf_geometry_line_delay(const struct hbf_geometry *geometry, int line, int depth, int element);

/* scene and echo data */
struct hbf_scene {
  unsigned generation;
  int kind;
  unsigned seed;
  int amplitude;
  int noise_rms;
  int centre_khz;
  int bandwidth_percent;
  int peak_limit;
  int count;
  double *x;
  double *z;
  double *strength;
};

/* arrivals of every scatterer per channel, sorted, in samples */
struct hbf_echo {
  const struct hbf_scene *scene;
  struct hbf_geometry geometry;
  double scale;
  double support;
  int count;
  double *arrival[HBF_MAX_ELEMENTS];
};

extern struct hbf_scene hbf_scene_state;

void hbf_scene_build(int kind, unsigned seed);
const struct hbf_scene *hbf_scene_snapshot(void);
void hbf_scene_release(void);
double hbf_scene_peak(const struct hbf_scene *scene);
int hbf_scene_has_echo(const struct hbf_scene *scene);
double hbf_pulse(double centre_hz, int bandwidth_percent, double time, double *support);
double hbf_noise(unsigned seed, int trigger, int channel, int k);
void hbf_echo_prepare(struct hbf_echo *echo, const struct hbf_geometry *geometry, const struct hbf_scene *scene);
void hbf_echo_free(struct hbf_echo *echo);
double hbf_echo_exact(const struct hbf_echo *echo, int channel, double sample_time);
void hbf_echo_render_exact(const struct hbf_echo *echo, int channel, int first_row, int rows, double *value);
void hbf_echo_render(const struct hbf_echo *echo, int trigger, int first_row, int rows, int16_t *samples);

/* sparse memory image of 32-bit words */
void hbf_memory_reset(void);
void hbf_memory_preload(uint64_t addr, uint32_t data);
uint32_t hbf_memory_read(uint64_t addr);
uint32_t hbf_memory_mask(uint64_t addr);
void hbf_memory_write(uint64_t addr, uint32_t data, uint32_t mask);
int hbf_memory_expect_count(void);
void hbf_memory_expect_get(int index, uint64_t *addr, uint32_t *data, uint32_t *mask);
void hbf_memory_expect_clear(void);

/* hold-off figures of an accepted entry, in core cycles, the engine time F
 * of the trigger spacing in sample periods, and the reach Z in rows */
struct hbf_figures {
  int64_t spacing_periods;
  int64_t engine;
  int64_t change;
  int64_t prep;
  int64_t headroom;
  int64_t reach;
};

/* predicted start delay and the times of the trigger hold-off, in core
 * cycles after the last bound trigger */
struct hbf_holdoff {
  int bound;
  int64_t last_time;
  int64_t delay;
  int64_t free_last;
  int64_t free_before;
  int64_t prep_done;
  int64_t latest_start;
};

/* one trigger: its event, what the pins showed and the results */
#define HBF_TRIGGER_HISTORY 64
#define HBF_TRIGGER_KEEP 16
#define HBF_MAX_AXI_ERRORS 64

struct hbf_trigger {
  int number;
  uint32_t count;
  int epoch;
  int started;
  int has_event;
  int skipped;
  int reported;
  int seq_index;
  int new_table;
  hbf_event_t event;
  struct hbf_figures figures;
  int64_t time;
  int time_known;
  int64_t latency[2];
  unsigned seen_flags;
  int seen;
  int holdoff_skip;
  int64_t holdoff_delay;
  uint32_t read_index;
  uint32_t chan_mask[4];

  int data_end;
  unsigned missing_ports;
  unsigned flags;
  int samples_unknown;
  int lost_row[8];

  int16_t interp[HBF_ROWS][HBF_TAPS];
  uint16_t window[HBF_WINDOW_ENTRIES];
  int16_t offset[HBF_MAX_CHANNELS];
  struct hbf_iq_setup iq;
  struct hbf_fixed_event fixed;
  struct hbf_geometry geometry;
  int rows_needed;

  const struct hbf_scene *scene;
  int adc_first;
  int adc_rows;
  int16_t *adc;
  int echo_ready;
  struct hbf_echo echo;
  int exact_first;
  int exact_count;
  double *exact_rows;
  double exact_peak;

  int computed;
  int lines;
  int early_samples;
  int rf_length[HBF_MAX_LINES];
  int length[HBF_MAX_LINES];
  unsigned line_flags[HBF_MAX_LINES];
  unsigned stream_flags[HBF_MAX_LINES];
  unsigned line_flag_uncertain[HBF_MAX_LINES];
  int32_t *rf[HBF_MAX_LINES];
  uint8_t *rf_unknown[HBF_MAX_LINES];
  int32_t *out_i[HBF_MAX_LINES];
  int32_t *out_q[HBF_MAX_LINES];
};

/* the model's view of the block */
struct hbf_state {
  int groups;
  int engines;
  int bank_words;
  int channels;

  /* registers */
  uint32_t enable;
  uint32_t status;
  uint32_t irq_mask;
  uint32_t pattern;
  uint32_t timing;
  uint32_t fb_base_lo;
  uint32_t fb_base_hi;
  uint32_t fb_slot_stride;
  uint32_t fb_line_stride;
  uint32_t fb_slots;
  uint32_t desc_base_lo;
  uint32_t desc_base_hi;
  uint32_t desc_read_index;
  uint32_t seq_len;
  uint32_t chan_mask[4];
  uint32_t pattern_chan[4];

  /* tables */
  int16_t interp[HBF_INTERP_SETS][HBF_ROWS][HBF_TAPS];
  uint16_t window[HBF_WINDOW_ENTRIES];
  int16_t offset[HBF_MAX_CHANNELS];
  uint32_t probe[HBF_PROBES * 4];
  uint32_t apod_elements[HBF_PROBES];
  uint32_t element[HBF_TBL_ELEMENT_WORDS];
  int16_t iq[HBF_IQ_SETS * HBF_IQ_TAPS];
  uint32_t event_bank[2][HBF_EVENTS][HBF_EVT_WORDS];

  /* sequencer and swap */
  int active_bank;
  int table_valid;
  uint32_t active_len;
  uint32_t pointer;
  int waiting;
  int waiting_seq_index;
  int waiting_new_table;
  hbf_event_t waiting_event;
  struct hbf_figures waiting_figures;
  int pending;
  uint32_t pending_len;
  int swap_result;
  uint32_t swap_index;
  uint32_t swap_reason;
  int swap_trigger;
  uint32_t check_span;
  uint32_t check_span_entry;
  int check_span_known;
  uint32_t trigger_count;
  uint32_t skip_count;
  int last_started;

  /* hold-off: figures per bank and entry, and the state after the last
   * reported trigger */
  struct hbf_figures figures[2][HBF_EVENTS];
  int figures_valid[2][HBF_EVENTS];
  uint32_t figure_index;
  uint32_t figure_engine;
  uint32_t figure_headroom;
  uint32_t figure_terms;
  uint32_t figure_reach;
  int figure_known;
  struct hbf_holdoff holdoff[2];
  int holdoff_reported;

  /* output */
  uint32_t desc_write_index;
  uint32_t frame_number;
  uint32_t drop_count;
  uint32_t frame_count;
  int frame_open;
  struct hbf_frame {
    uint32_t number;
    uint32_t entry;
    uint32_t events;
    uint32_t line_span;
    int write_error;
    int incomplete;
    int invalid_lines;
    int invalid_uncertain;
    uint32_t invalid_count;
    uint32_t first_trigger;
    uint32_t first_seq_index;
    uint32_t last_trigger;
    uint32_t last_seq_index;
  } frame;

  /* AXI error responses from a trigger on */
  int error_count;
  int error_from[HBF_MAX_AXI_ERRORS];
  int error_write[HBF_MAX_AXI_ERRORS];
  uint64_t error_addr[HBF_MAX_AXI_ERRORS];

  int epoch;
  struct hbf_trigger history[HBF_TRIGGER_HISTORY];
};

extern struct hbf_state hbf;

struct hbf_trigger *hbf_trigger_find(int number);
void hbf_control_reset(void);
void hbf_event_decode(const uint32_t *word, hbf_event_t *event);
void hbf_control_start(struct hbf_trigger *trigger);
void hbf_holdoff_report(int trigger_number);
int64_t hbf_holdoff_delay(int *known);
void hbf_output_event(struct hbf_trigger *trigger);
void hbf_event_prepare(struct hbf_trigger *trigger);
void hbf_event_run(struct hbf_trigger *trigger);
void hbf_event_trim(struct hbf_trigger *trigger);
int hbf_event_rows(struct hbf_trigger *trigger);
int64_t hbf_exact_span(const struct hbf_fixed_event *fixed, const uint16_t *window, int channels);
int64_t hbf_span_rule(const hbf_event_t *event);
int64_t hbf_span_exact(const hbf_event_t *event);

/* checker rules of the delay span and the engine lag, and the same figures
 * from every lane at every depth */
#define HBF_CHECK_REASON_LAG 11u

struct hbf_check_result {
  int64_t span;
  int64_t span_depth;
  int64_t lag;
  int64_t lag_depth;
  int64_t lead;
  int64_t ring_depth;
  int64_t overwritten;
  int64_t engine_start;
  int64_t engine_end;
  /* Z of the rule, or the exact end of the furthest weighted window */
  int64_t reach;
  int checkpoints;
  unsigned reason;
};

/* one line at one checkpoint, in 2^-10 u and elements; an empty directivity
 * range is [y, y - 1] */
struct hbf_check_station {
  int64_t px;
  int64_t pz;
  int64_t transmit;
  int64_t source;
  int64_t aperture_low;
  int64_t aperture_high;
  int64_t nearest;
  int64_t direction_low;
  int64_t direction_high;
};

/* one line over one interval: the counted set [A0, A1], the weighted set
 * [W0, W1], the sags, and H_w, L_w and H_a at both ends in 2^-10 u before the
 * delay offset, valid only where the line has the set */
struct hbf_check_line_interval {
  int counted;
  int weighted;
  int64_t counted_low;
  int64_t counted_high;
  int64_t weighted_low;
  int64_t weighted_high;
  int64_t sag_transmit;
  int64_t sag_receive;
  int64_t sag_source;
  int64_t weighted_delay_high[2];
  int64_t weighted_delay_low[2];
  int64_t counted_delay_high[2];
};

/* checkpoints of an entry of at most 16,384 samples */
#define HBF_CHECK_MAX_POINTS 165

/* span(n) at both ends, -1 at an end without a weighted line */
struct hbf_check_interval {
  int64_t span[2];
  struct hbf_check_line_interval line[HBF_MAX_LINES];
};

void hbf_check_event(const hbf_event_t *event, struct hbf_check_result *result);


void hbf_check_figures(const hbf_event_t *event, const struct hbf_check_result *result, struct hbf_figures *out);
void hbf_check_station(const hbf_event_t *event, int line, int64_t n, struct hbf_check_station *out);
int hbf_check_points(const hbf_event_t *event, int64_t *points);
void hbf_check_interval(const hbf_event_t *event, int64_t n0, int64_t n1, struct hbf_check_interval *out);
void hbf_check_exact(const hbf_event_t *event, struct hbf_check_result *result);
void hbf_check_cone(const hbf_event_t *event, int line, int64_t n0, int64_t n1, int64_t *low, int64_t *high);
void hbf_check_walk(const hbf_event_t *event, struct hbf_check_result *full, struct hbf_check_result *stop,
                    int64_t *stop_depth);
double hbf_event_accuracy(struct hbf_trigger *trigger, int first_depth, int depth_count);
double hbf_event_delay_error(struct hbf_trigger *trigger);
int hbf_event_accuracy_parts(struct hbf_trigger *trigger, int first_depth, int depth_count, double *parts);
int hbf_event_delay_parts(struct hbf_trigger *trigger, int first_depth, int depth_count, double *figures);
int hbf_adc_sample(struct hbf_trigger *trigger, int channel, int k);
int hbf_noise_sample(const struct hbf_scene *scene, int trigger, int channel, int k);
int hbf_ring_sample(struct hbf_trigger *trigger, int channel, int row);

#endif
