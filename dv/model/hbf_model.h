#ifndef HBF_MODEL_H
#define HBF_MODEL_H

#ifdef __cplusplus
extern "C" {
#endif

/* scene kinds */
#define HBF_SCENE_POINTS 0
#define HBF_SCENE_SPECKLE 1
#define HBF_SCENE_NOISE 2
#define HBF_SCENE_LINE_POINTS 3

/* hbf_model_trigger flags */
#define HBF_TRIG_SKIPPED 0x1u
#define HBF_TRIG_REALIGNED 0x2u
#define HBF_TRIG_NO_CONTEXT 0x4u

/* hbf_model_line_setup fields, as in line_setup_t */
#define HBF_SETUP_DIFF2 0
#define HBF_SETUP_FIRST_BOUND 1
#define HBF_SETUP_FOCAL_SAMPLE 2
#define HBF_SETUP_FOCAL_JUMP 3
#define HBF_SETUP_ENTRY_STEP 4
#define HBF_SETUP_AP_CENTER0 5
#define HBF_SETUP_AP_CENTER_STEP 6
#define HBF_SETUP_AP_HALF_STEP 7

/* line header flags, as in line_flags_t */
#define HBF_FLAG_INVALID 0x01u
#define HBF_FLAG_ENDED_EARLY 0x02u
#define HBF_FLAG_OVERRUN 0x04u
#define HBF_FLAG_UNWRITTEN 0x08u
#define HBF_FLAG_READ_ERROR 0x10u

/* set up and reset */

/* build size as in hbf_pkg (8, 8 and 264 at full size, 2, 2 and 72
 * reduced). clears registers, tables, memory image and expectations */
void hbf_model_init(int groups, int engines, int bank_words);

/* core reset: registers, sequencer, output state and the row count return
 * to reset values. offsets and rows 0 to 15 of both interpolator sets
 * clear, row 16 of both returns to the one-sample delay, the probe
 * table returns to its reset entries, and the element, window and I/Q
 * tables and the memory image are kept. trigger numbers of this interface
 * keep counting while TRIGGER_COUNT restarts */
void hbf_model_core_reset(void);

/* registers */

/* every AXI4-Lite write the testbench makes, in bus order and with every
 * byte strobe set, including table, event-table and swap writes and those
 * answered SLVERR (the model drops the ones it expects to fail) */
void hbf_model_reg_write(unsigned addr, unsigned data);

/* expected response of an access: 1 for OKAY, 0 for SLVERR */
int hbf_model_reg_okay(unsigned addr, int is_write);

/* expected read data once the block has drained every reported event.
 * *mask has the bits that must match, 0 where the value depends on timing
 * (context and engine state, pattern errors, the staged bit, the swap
 * checking and pending bits) */
void hbf_model_reg_read(unsigned addr, unsigned *data, unsigned *mask);

/* outcome of the last swap request: 1 accepted, 0 refused, -1 none yet.
 * on refusal *event_index and *reason are as in the status register */
int hbf_model_swap_result(unsigned *event_index, unsigned *reason);

/* trigger whose event was the first from the last accepted table (the
 * expected SWAP_TRIGGER), or -1 while the swap is pending. the model runs
 * the checker at the CTRL.swap write, so the testbench must wait for
 * SWAP_STATUS.checking to clear before its next event-table access */
int hbf_model_swap_trigger(void);

/* largest span(n) of the delay-span rule over shadow entry, in rows, or -1
 * if no interval has a weighted line. tables as written so far */
int hbf_model_event_span(int entry);

/* reason code of the delay-span and engine-lag rules for shadow entry (0,
 * HBF_REASON_SPAN or HBF_REASON_LAG), with the largest lag(n) and the
 * largest lag that the ring test allows, in rows */
int hbf_model_event_check(int entry, int *lag, int *room);

/* 1 if trigger_number (SWAP_TRIGGER as read) is the trigger the model
 * expects for the last accepted swap, 0 otherwise */
int hbf_model_swap_applied(int trigger_number);

/* echo data */

/* scatterer set of every later trigger: points on a grid, speckle, silence
 * with noise, or line points (one point every 128 depth samples on every
 * line of the trigger's own event, starting at depth 64). the same seed gives
 * the same samples */
void hbf_model_scene(int kind, unsigned seed);

/* peak ADC code of the strongest echo (2000 after init) and rms of the
 * added noise in codes (0 after init). accuracy runs need noise 0 */
void hbf_model_scene_level(int amplitude, int noise_rms);

/* largest echo of every later trigger in ADC codes, 0 for no limit. a
 * trigger whose unrounded echo over the rows its event reads would exceed
 * it has its whole echo scaled down to that peak, so that no case clips
 * the ADC whatever its scatterers add up to */
void hbf_model_scene_peak_limit(int codes);

/* transmit pulse: gaussian-modulated sine of centre_khz with a -6 dB
 * bandwidth of bandwidth_percent of the centre. centre_khz 0 takes the
 * event's NCO frequency for an I/Q event and fs/8 for an RF event */
void hbf_model_scene_pulse(int centre_khz, int bandwidth_percent);

/* 14-bit two's complement ADC sample that channel sees k samples after the
 * trigger edge of trigger_number (triggers count from 0 after init). drive
 * every sample from the latest trigger whose edge has passed, with k >= 0;
 * before the first trigger use trigger 0 and k < 0, which starts nothing.
 * a call with k >= 0 starts the trigger as hbf_model_trigger_start does.
 * the echo follows the geometry of the event bound to that trigger and the
 * scene set before its start, and the value depends only on those and the
 * arguments */
int hbf_model_adc(int trigger_number, int channel, int k);

/* facts of the event that runs at a trigger, taken from the sequence table:
 * its table index (-1 if none), sample rate in kHz, and the rows after the
 * trigger that it reads, so that a next trigger at or after that row ends
 * no line early */
int hbf_model_event_index(int trigger_number);
int hbf_model_event_fs_khz(int trigger_number);
int hbf_model_event_rows(int trigger_number);
int hbf_model_event_lines(int trigger_number);
int hbf_model_event_elements(int trigger_number);

/* the spacing in sample periods of the event from this trigger to the next
 * that the register manual gives (Trigger spacing): the rows the event
 * reads, R, and its engine time F + 16, whichever is larger. the triggers
 * must also keep the engine and preparation rules in core cycles, which
 * hbf_model_trigger_ready gives */
int hbf_model_event_spacing(int trigger_number);

/* hold-off figures of the entry that runs at a trigger, in core cycles:
 * engine time E, headroom H, preparation term Q and change time W. returns
 * 0 if the trigger has no event */
int hbf_model_event_figures(int trigger_number, int *engine, int *headroom, int *prep, int *change);

/* reach Z of the entry that runs at a trigger, in rows from its base (the
 * loss timeout switches once a port has delivered row Z - 1), or -1 if the
 * trigger has no event */
int hbf_model_event_reach(int trigger_number);

/* events */

/* a trigger edge while CTRL.enable is set, numbered like TRIGGER_COUNT.
 * the model binds the waiting event to it, takes the scene and
 * DESC_READ_INDEX as they are, and allocates the next event at once, so a
 * swap accepted after this call takes effect at trigger_number + 2 at the
 * earliest. every query about a trigger that has not started yet (adc with
 * k >= 0, event facts, delays, weights) starts it and all triggers before
 * it, so call it or the first query no earlier than the edge before it */
void hbf_model_trigger_start(int trigger_number);

/* a port was lost during trigger_number after delivering row samples since
 * the trigger (its clock stopped), so its channels read zero from that row
 * on. row -1 means the row is not known (a reset of the AFE domain), and
 * the event's sample words are then left out of the compare. call before
 * hbf_model_trigger of that trigger */
void hbf_model_port_lost(int trigger_number, int port, int row);

/* the testbench memory answers every access to the 64-byte block at addr
 * with an error, from the event of trigger_number on until
 * hbf_model_axi_error_clear (is_write 0: compounding reads, 1: block,
 * header and descriptor writes). the memory must not store a write that it
 * answers with an error. call before hbf_model_trigger of that trigger */
void hbf_model_axi_error(int trigger_number, int is_write, unsigned long long addr);
void hbf_model_axi_error_clear(void);

/* trigger hold-off. a trigger's time is the core cycle in which the block
 * takes it, counted by the testbench from its own clocks: the index of the
 * first rising clk edge that samples tx_trigger high, an edge at the same
 * instant as the change sampling the old level. only differences are used.
 * give every trigger its time in trigger order, before its report. returns
 * the prediction: 1 skipped by the hold-off, 0 bound, 2 open within the
 * start latency, -1 if the trigger has no event or an earlier trigger has
 * no time */
int hbf_model_trigger_time(int trigger_number, long long cycle);

/* cycles from a trigger's time to its evt.start, which the block counts
 * and the pins do not show, given as the least and the most that the
 * front end allows. give it with the time. where the outcome differs
 * within the range the prediction is 2, and the outcome seen decides */
int hbf_model_trigger_latency(int trigger_number, int least, int most);

/* the outcome that the testbench saw, before the report (HBF_TRIG_SKIPPED
 * for a skip that the hold-off does not predict, NO_CONTEXT), so that the
 * predictions of later triggers follow it. returns the prediction as above */
int hbf_model_trigger_seen(int trigger_number, unsigned flags);

/* the prediction as above, once the trigger's time is known */
int hbf_model_trigger_holdoff(int trigger_number);

/* predicted start delay D that binding the trigger gives, in core cycles,
 * or -1 if it is not bound */
long long hbf_model_trigger_delay(int trigger_number);

/* least time of a trigger at which the hold-off binds it with no delay
 * (ready, both rules of Trigger spacing kept), and at which it binds it at
 * all (limit; one cycle earlier is a skip). -1 while no trigger has been
 * bound since reset, when any time will do. the state follows every earlier
 * trigger, so their times must be known */
long long hbf_model_trigger_ready(int trigger_number);
long long hbf_model_trigger_limit(int trigger_number);

/* latest time at which the hold-off skips the trigger over the whole
 * latency range, or -1 as above */
long long hbf_model_trigger_skip_cycle(int trigger_number);

/* the outcome of a trigger as seen at the pins, reported in trigger order.
 * data_end_rows is the number of rows from this trigger's marked row to the
 * next trigger's marked row, or to the row at which every port was lost.
 * pass it even when it lies beyond every window of the event, because the
 * model places the rows before the next base with it. -1 means no later
 * trigger, and samples of a later event that read those rows are left out
 * of the compare. missing_ports are the ports absent from the marked row,
 * whose channels read zero for the whole event. flags are HBF_TRIG_*:
 * SKIPPED for a trigger skipped because the previous event had not been
 * started by every engine (its event passes the stream with no lines), which
 * the model adds itself where the hold-off skips the trigger,
 * NO_CONTEXT with SKIPPED for one that found no context waiting and none
 * free (its event is consumed and never reaches the output), REALIGNED when
 * a port was realigned (the event's sample words are left out of the
 * compare). the model then runs the event and updates the memory image,
 * descriptors included. the rows before the base of the first event after
 * a reset were never written and read as zero without a flag */
void hbf_model_trigger(int trigger_number, int data_end_rows, unsigned missing_ports, unsigned flags);

/* expected DRAM image */

/* initial memory contents the testbench gave. words never given read as 0 */
void hbf_model_mem_write(unsigned long long addr, unsigned data);
unsigned hbf_model_mem_read(unsigned long long addr);

/* 32-bit words written since the last hbf_model_expect_clear, one entry per
 * address in order of first write, each with its final value. compare bits
 * where *mask is 1, the rest depend on timing or are undefined */
int hbf_model_expect_count(void);
void hbf_model_expect_get(int i, unsigned long long *addr, unsigned *data, unsigned *mask);
void hbf_model_expect_clear(void);

/* frames dropped for want of a descriptor, and descriptors written. a frame
 * takes its descriptor entry with DESC_READ_INDEX as it was at
 * hbf_model_trigger_start of its first event */
int hbf_model_frames_dropped(void);
int hbf_model_descriptors_written(void);

/* expected level of irq once the block has drained every reported event */
int hbf_model_irq(void);

/* results of one event */

/* line length (output samples) and line-end flags (HBF_FLAG_*) of a
 * reported trigger. a flag whose value depends on timing, such as invalid
 * after a port loss that a line may or may not wait for, or overrun from a
 * long window in a frame that met the data end, reads 0 here and is left
 * out of the memory compare. line results and accuracy figures are
 * kept until four later triggers have been reported */
int hbf_model_line_length(int trigger_number, int line);
unsigned hbf_model_line_flags(int trigger_number, int line);

/* the flags of a line that the model leaves open, which read 0 above */
unsigned hbf_model_line_flags_open(int trigger_number, int line);

/* one output sample before compounding: 24-bit RF in *i_value for an RF
 * event, or 16-bit I and Q. returns 0 if the sample is past the line end */
int hbf_model_line_sample(int trigger_number, int line, int sample, int *i_value, int *q_value);

/* bit-true applied delay of one channel at a depth sample, in 1/128 sample
 * relative to the trigger row: the sample index is the value shifted right
 * by 7 (floor), the interpolation phase the next 4 bits and the sub-phase
 * the low 3 bits */
int hbf_model_delay_fixed(int trigger_number, int line, int channel, int depth);

/* one field of the line setup that hbf_geom delivers with the first seeds
 * of a line (HBF_SETUP_*) */
int hbf_model_line_setup(int trigger_number, int line, int field);

/* double-precision round-trip delay in samples, delay offset included */
double hbf_model_delay_exact(int trigger_number, int line, int channel, int depth);

/* bit-true apodization weight, 1.0 is 0x8000, 0 outside the aperture or the
 * directivity cutoff */
int hbf_model_weight(int trigger_number, int line, int channel, int depth);

/* error of the bit-true output of a trigger against the double-precision
 * delay-and-sum of the exact echo signal, in dB relative to the output rms,
 * over output samples [first_depth, first_depth + depth_count) of every
 * line. the reference uses the same weights and filter coefficients, the
 * exact delays and the analytic echo, so noise must be off. returns a
 * positive number of dB below the rms, or -1 if the band holds no signal.
 * call after hbf_model_trigger of that trigger */
double hbf_model_accuracy_db(int trigger_number, int first_depth, int depth_count);

/* the same figure for an RF event split into its causes, each in dB below
 * the output rms: *peak is the largest magnitude of the unrounded echo
 * over the rows the event reads (at most 8191 for an echo that the ADC
 * does not clip), *rms the rms of the double-precision output in RF codes,
 * *total as above, *delay_step for the exact echo at the
 * applied delays, *interpolator for the loaded table in double precision
 * (rows mixed exactly by the sub-phase) on the unrounded echo against the
 * exact echo at the applied delays, and *fixed_point for the bit-true output
 * against that filter. the three errors add up to the total error. returns
 * 0 if the band holds no signal or the event is not RF */
int hbf_model_accuracy_parts(int trigger_number, int first_depth, int depth_count, double *peak, double *rms,
                             double *total, double *delay_step, double *interpolator, double *fixed_point);

/* the delay error behind the delay-step part of an RF event, seven
 * figures: the delay-step part that the exact delays rounded to the nearest
 * 1/128 sample would give (dB below the output rms), the mean and rms of
 * the applied less the exact delay and the rms of that rounding alone (in
 * samples, over the weighted lanes), the rms over output samples of the
 * weighted mean over the channels of the applied and of the rounding alone
 * error (samples), and the weighted sum of the channel powers over the
 * output power (dB). returns 0 if the band holds no signal or the event is
 * not RF */
int hbf_model_delay_parts(int trigger_number, int first_depth, int depth_count, double *figures);

/* output samples of a computed trigger in which a weighted window reaches a
 * row before the trigger, or -1 if the trigger is not computed. such rows
 * hold an earlier event or zeros after a reset, never this event's echo, so
 * the accuracy figures mean nothing unless this is 0 */
int hbf_model_accuracy_early(int trigger_number);

/* worst delay error of a sweep in 1/16 sample over every line, channel with
 * nonzero weight and depth of the trigger's event */
double hbf_model_delay_error_max(int trigger_number);

#ifdef __cplusplus
}
#endif

#endif
