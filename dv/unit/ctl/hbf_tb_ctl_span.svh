localparam int unsigned PROBE_TABLE = 16'h4000;
localparam int unsigned ELEMENT_TABLE = 16'h6000;
localparam int STEER_PER_DEGREE = 286;
localparam int SPAN_LIMIT = 2048;
localparam int CODE_SPAN = 10;

// the stated margin of the span rule over the exact span in the sweep
localparam int SWEEP_SPAN_MARGIN = 128;

// aperture-limit case, found with the reference: its span peaks at
// n_half - 1 = 4,819, and 2,048 and 2,049 rows lie between plane-wave angles
// of about -20,018 and -20,019
localparam int APERTURE_FS_KHZ = 39651;
localparam int APERTURE_FNUM = 39;
localparam int APERTURE_STEER = -2000;
localparam int APERTURE_SAMPLES = 8000;

typedef struct {
  int kind;
  int count;
  int pitch;
  int radius;
  bit falling;
} probe_t;

// probes 0 to 2 stay as below, and probe 3 is set by each case: linear
// 128 x 0.3 mm, convex 128 x 0.4 mm on a 50 mm radius, phased 64 x 0.2 mm
// and linear 64 x 0.2 mm, in 1/8 um
function automatic probe_t default_probe(input int p);
  probe_t setup;
  setup.kind = (p == 1) ? 1 : (p == 2) ? 2 : 0;
  setup.count = (p < 2) ? 128 : 64;
  setup.pitch = (p == 0) ? 2400 : (p == 1) ? 3200 : 1600;
  setup.radius = (p == 1) ? 400000 : 0;
  setup.falling = 0;
  return setup;
endfunction

probe_t probe_now[4];

// elements on a line or on the probe's circle, with their normals, for all
// 128 entries of the table
task automatic load_probe(input int p, input probe_t setup);
  probe_now[p] = setup;
  write_ok(16'(PROBE_TABLE + 4 * (4 * p)), 32'(setup.kind));
  write_ok(16'(PROBE_TABLE + 4 * (4 * p + 1)), 32'(setup.count));
  write_ok(16'(PROBE_TABLE + 4 * (4 * p + 2)), 32'(setup.pitch));
  write_ok(16'(PROBE_TABLE + 4 * (4 * p + 3)), 32'(setup.radius));
  for (int e = 0; e < 128; e++) begin
    real offset;
    real x;
    real z;
    real nx;
    real nz;
    offset = (real'(e) - real'(setup.count - 1) / 2.0) * real'(setup.pitch);
    if (setup.falling) offset = -offset;
    x  = offset;
    z  = 0.0;
    nx = 0.0;
    nz = 1.0;
    if (setup.kind == 1) begin
      x  = real'(setup.radius) * $sin(offset / real'(setup.radius));
      z  = real'(setup.radius) * $cos(offset / real'(setup.radius)) - real'(setup.radius);
      nx = $sin(offset / real'(setup.radius));
      nz = $cos(offset / real'(setup.radius));
    end
    write_ok(16'(ELEMENT_TABLE + 4 * (512 * p + 4 * e)), 32'(int'(x)));
    write_ok(16'(ELEMENT_TABLE + 4 * (512 * p + 4 * e + 1)), 32'(int'(z)));
    write_ok(16'(ELEMENT_TABLE + 4 * (512 * p + 4 * e + 2)),
             32'(16'(int'((nx * 32768.0 > 32767.0) ? 32767.0 : nx * 32768.0))));
    write_ok(16'(ELEMENT_TABLE + 4 * (512 * p + 4 * e + 3)),
             32'(16'(int'((nz * 32768.0 > 32767.0) ? 32767.0 : nz * 32768.0))));
  end
endtask

task automatic load_probes();
  for (int p = 0; p < 4; p++) begin
    if (probe_now[p].count == 0) probe_now[p] = default_probe(p);
    load_probe(p, probe_now[p]);
  end
endtask

// core reset between cases, so that an accepted table never stays pending
task automatic span_reset();
  @(negedge clk);
  rst_n = 1'b0;
  repeat (3) @(negedge clk);
  idle_inputs();
  ref_reset();
  mirror_reset();
  auto_prep = 0;
  rst_n = 1'b1;
  @(negedge clk);
  load_probes();
endtask

function automatic event_cfg_t base_event();
  event_cfg_t ev;
  ev = '0;
  ev.lines = 6'd8;
  ev.samples = DEPTH_W'(2048);
  ev.fs_khz = 16'd40000;
  ev.sound_mps = 12'd1540;
  ev.fnum = 8'd48;
  ev.decim = 5'd1;
  ev.iq_taps = 7'd1;
  ev.dir_cos = 16'd16384;
  ev.line_pos0 = 16'(60 * 256);
  ev.line_pos_step = 16'd256;
  ev.tx_mode = TX_FOCUSED;
  ev.tx_source_z = 24'd240000;
  ev.rf_shift = 8;
  ev.frame_first = 1'b1;
  ev.frame_last = 1'b1;
  ev.angles = 6'd1;
  return ev;
endfunction

// a plane wave at 0 degrees from unsteered lines at element 0
function automatic event_cfg_t review_event(input int probe, input int lines, input int samples,
                                            input int fnum, input int dir_cos);
  event_cfg_t ev;
  ev = base_event();
  ev.probe = 2'(probe);
  ev.tx_mode = TX_PLANE;
  ev.lines = 6'(lines);
  ev.samples = DEPTH_W'(samples);
  ev.fnum = 8'(fnum);
  ev.dir_cos = 16'(dir_cos);
  ev.line_pos0 = '0;
  ev.line_pos_step = '0;
  return ev;
endfunction

// results of the named cases, printed together at the end
string case_lines[$];
string rule_misses[$];
int unsigned cases_run;

// largest rows of each rule above the exact figure, by group of cases
int span_excess[string];
int lag_excess[string];
int group_count[string];

// the rules against the exact figures of the model
function automatic void expect_rule(input string name, input span_result_t r, input exact_result_t x);
  string group;
  group = (name.substr(0, 5) == "random") ? "random" : (name.substr(0, 4) == "sweep") ? "sweep" :
      "named";
  if (!group_count.exists(group)) begin
    group_count[group] = 0;
    span_excess[group] = 0;
    lag_excess[group] = 0;
  end
  group_count[group]++;
  if (x.span >= 0 && r.span - x.span > span_excess[group]) span_excess[group] = r.span - x.span;
  if (x.lag >= 0 && r.lag - x.lag > lag_excess[group]) lag_excess[group] = r.lag - x.lag;
  if (group == "sweep" && x.span >= 0 && r.span - x.span > SWEEP_SPAN_MARGIN) begin
    rule_misses.push_back($sformatf("%s: span rule %0d more than %0d rows above the exact span %0d", name,
                                    r.span, SWEEP_SPAN_MARGIN, x.span));
  end
  if (x.span >= 0 && r.span < x.span) begin
    rule_misses.push_back($sformatf("%s: span rule %0d below the exact span %0d", name, r.span,
                                    x.span));
  end
  if (x.lag >= 0 && r.lag < x.lag) begin
    rule_misses.push_back($sformatf("%s: lag rule %0d below the exact lag %0d", name, r.lag, x.lag));
  end
  if (r.reason == 0 && x.overwritten >= 0) begin
    rule_misses.push_back($sformatf("%s: accepted, but the exact windows are overwritten from depth %0d",
                                    name, x.overwritten));
  end
endfunction

// One entry through the checker, compared with the reference. want is the
// code that the register manual states for the case, or -1. With fit set,
// the case must be accepted wherever its exact span and lag fit. With former
// set, the case must tell the rules apart: the former rule must give another
// verdict, or accept with another CHECK_SPAN. After a refusal by both the
// former CHECK_SPAN depended on the order of its checkpoints, so it does not
// count there.
task automatic run_case(input string name, input event_cfg_t ev, input int want = -1,
                        input bit fit = 0, input bit exact = 1, input bit former = 0);
  span_result_t r;
  exact_result_t x;
  bit accepted;
  int unsigned misses;
  int code;
  int former_span;
  int former_code;
  string line;
  string verdict;

  misses = verdict_misses.size();
  case_name = name;
  code = int'(check_event(ev));
  r = span_ref(pack_event(ev, 0));
  x.span = -1;
  x.lag = -1;
  x.room = r.room;
  x.overwritten = -1;
  if (code == 0 && exact) begin
    x = exact_ref(pack_event(ev, 0));
    expect_rule(name, r, x);
  end
  if (code == 0) code = r.reason;
  if (want >= 0 && code != want) begin
    rule_misses.push_back($sformatf("%s: the reference gives code %0d, the register manual %0d", name,
                                    code, want));
  end
  if (fit && x.span >= 0 && x.span <= 2048 && x.overwritten < 0 && code != 0) begin
    rule_misses.push_back($sformatf("%s: refused with code %0d, exact span %0d and lag %0d fit", name,
                                    code, x.span, x.lag));
  end
  former_span = former_ref(pack_event(ev, 0));
  former_code = (former_span > SPAN_LIMIT) ? CODE_SPAN : 0;
  if (former && former_code == code && !(code == 0 && former_span != r.check_span)) begin
    rule_misses.push_back($sformatf("%s: the former rule gives code %0d and %0d rows, so the case cannot tell the rules apart",
                                    name, former_code, former_span));
  end

  write_entry(0, ev);
  request_swap(1);
  expect_check(1, accepted);
  verdict = (verdict_misses.size() == misses) ? "agrees" : "differs";
  line = $sformatf(
      "%s: reference code %0d, span %0d at %0d, lag %0d at %0d of %0d; exact span %0d, lag %0d, overwritten %0d; former code %0d, span %0d; design code %0d, CHECK_SPAN %0d (%s)",
      name, code, r.span, r.span_depth, r.lag, r.lag_depth, r.room, x.span, x.lag, x.overwritten,
      former_code, former_span, last_swap[5:4] == 2'd1 ? 0 : int'(last_swap[19:16]),
      last_check_span[15:0], verdict);
  $display("  %s", line);
  case_lines.push_back(line);
  cases_run++;
  write_ok(STATUS, 32'hFFFF_FFFF);
  if (accepted) span_reset();
endtask

function automatic probe_t probe_of(input int kind, input int count, input int pitch,
                                    input int radius = 0, input bit falling = 0);
  probe_t p;
  p.kind = kind;
  p.count = count;
  p.pitch = pitch;
  p.radius = radius;
  p.falling = falling;
  return p;
endfunction

// Two lines over both ends of a linear probe of 128 x 0.6 mm under a steep
// plane wave, whose span peaks just before the aperture stops growing. The
// angles of a span of exactly 2,048 and 2,049 rows are found with the
// reference, which must place the peak at n_half - 1. The former rule gives
// 2,048 rows at the refused angle, and the accepted angle is moved towards
// the axis, keeping 2,048 rows, until the former rule gives fewer, so that
// its CHECK_SPAN differs.
task automatic test_aperture_limit();
  event_cfg_t ev;
  span_result_t r;
  int low = -21000;
  int high = -19000;
  int accept;
  longint half_step;
  longint n_half;
  load_probe(3, probe_of(0, 128, 4800));
  ev = review_event(3, 2, APERTURE_SAMPLES, APERTURE_FNUM, 0);
  ev.fs_khz = 16'(APERTURE_FS_KHZ);
  ev.steer0 = 16'(APERTURE_STEER);
  ev.line_pos_step = 16'(127 * 256);
  while (high - low > 1) begin
    int middle = (low + high) / 2;
    ev.tx_angle = 16'(middle);
    r = span_ref(pack_event(ev, 0));
    if (r.span > SPAN_LIMIT) low = middle;
    else high = middle;
  end
  half_step = (longint'(64000) * 1540 * (longint'(1) << 24)) /
      (longint'(APERTURE_FNUM) * 4800 * APERTURE_FS_KHZ);
  n_half = (longint'(128) * (longint'(1) << 23) + half_step - 1) / half_step;

  accept = high;
  ev.tx_angle = 16'(accept);
  while (former_ref(pack_event(ev, 0)) >= SPAN_LIMIT && accept < high + 64) begin
    accept++;
    ev.tx_angle = 16'(accept);
  end
  r = span_ref(pack_event(ev, 0));
  $display("  aperture limit: angle %0d gives %0d rows at depth %0d, n_half %0d", accept, r.span,
           r.span_depth, n_half);
  if (r.span != SPAN_LIMIT || r.span_depth != n_half - 1) begin
    $fatal(1, "aperture limit: %0d rows at depth %0d", r.span, r.span_depth);
  end
  run_case("aperture_limit_2048", ev, 0, 0, 1, 1);

  ev.tx_angle = 16'(low);
  r = span_ref(pack_event(ev, 0));
  if (r.span != SPAN_LIMIT + 1 || r.span_depth != n_half - 1) begin
    $fatal(1, "aperture limit: the next angle gives %0d rows at depth %0d", r.span, r.span_depth);
  end
  run_case("aperture_limit_2049", ev, CODE_SPAN, 0, 1, 1);
endtask

// the convex event of the top-level test entry_step, mirrored where the
// build has fewer than 128 channels
task automatic test_entry_step();
  event_cfg_t ev;
  bit mirrored = CHANNELS < 128;
  load_probe(3, probe_of(1, 128, 2400, 480000));
  ev = review_event(3, ENGINES, 256, 16, 0);
  ev.line_pos0 = 16'(mirrored ? CHANNELS * 256 - 128 : 16256);
  ev.steer0 = 16'(mirrored ? -2564 : 2564);
  run_case("entry_step", ev, -1, 0, 1, 1);
endtask

// Two phased lines steered to -30 and 30, -42 and 42, and -45 and 45
// degrees under a focused transmit to 16,384 samples, on 128 elements of
// 0.5 mm at 1,300 m/s with a cutoff of 30 degrees. The cutoff removes most of
// the aperture at depth, and the former rule, which counted those channels,
// refused every one at full size.
task automatic test_phased_steer();
  int degrees[3] = '{30, 42, 45};
  load_probe(3, probe_of(2, 128, 4000));
  foreach (degrees[i]) begin
    event_cfg_t ev;
    int steer = degrees[i] * STEER_PER_DEGREE;
    ev = review_event(3, 2, 16384, 16, 28378);
    ev.tx_mode = TX_FOCUSED;
    ev.sound_mps = 12'd1300;
    ev.line_pos0 = 16'(16256);
    ev.steer0 = 16'(-steer);
    ev.steer_step = 16'(2 * steer);
    ev.tx_source_x = 24'(64000);
    ev.tx_source_z = 24'(320000);
    run_case($sformatf("phased_%0d", degrees[i]), ev, -1, 1, 1, CHANNELS == 128);
  end
  load_probe(3, default_probe(3));
endtask

// the cases of the register manual's margin table
task automatic test_quoted_cases();
  event_cfg_t ev;
  bit full = CHANNELS == 128;

  ev = base_event();
  ev.probe = 2'd1;
  ev.tx_mode = TX_PLANE;
  ev.lines = 6'd1;
  ev.fs_khz = 16'd38578;
  ev.samples = DEPTH_W'(4276);
  ev.steer0 = -16'sd2692;
  ev.line_pos0 = 16'(16353);
  ev.fnum = 8'd30;
  run_case("convex_plane", ev, full ? 0 : -1);

  ev = base_event();
  ev.lines = 6'd7;
  ev.tx_source_x = 24'd128000;
  ev.tx_source_z = 24'd367750;
  ev.samples = DEPTH_W'(3636);
  ev.line_pos0 = 16'(12544);
  ev.steer0 = -16'sd8280;
  ev.steer_step = 16'(2760);
  ev.fnum = 8'd26;
  run_case("linear_focused_seven", ev, full ? 10 : -1);

  // The margin table's event steers its two lines to -70 and 70 degrees
  // with a steering step of 40,040, which the 16-bit field cannot hold, so
  // each line is a case of its own here.
  load_probe(3, probe_of(2, 128, 4000));
  ev = review_event(3, 1, 4096, 16, 28378);
  ev.sound_mps = 12'd1100;
  ev.line_pos0 = 16'(60 * 256);
  ev.steer0 = 16'(-70 * STEER_PER_DEGREE);
  run_case("phased_past_cutoff_low", ev, -1, 1);
  ev.steer0 = 16'(70 * STEER_PER_DEGREE);
  run_case("phased_past_cutoff_high", ev, -1, 1);

  load_probe(3, probe_of(0, 128, 4800));
  ev = moving_event(38414);
  run_case("span_moving_38414", ev, full ? 0 : -1);
  ev = moving_event(39727);
  run_case("span_moving_39727", ev, full ? 10 : -1);
  ev = moving_event(35000);
  run_case("span_moving_35000", ev, full ? 11 : -1);
endtask

function automatic event_cfg_t moving_event(input int fs_khz);
  event_cfg_t ev;
  ev = base_event();
  ev.probe = 2'd3;
  ev.lines = 6'd3;
  ev.samples = DEPTH_W'(16384);
  ev.fs_khz = 16'(fs_khz);
  ev.fnum = 8'd29;
  ev.tx_mode = TX_PLANE;
  ev.tx_angle = -16'sd14901;
  ev.line_pos0 = 16'(10954);
  ev.line_pos_step = -16'sd3718;
  ev.steer0 = 16'(3185);
  ev.steer_step = -16'sd3665;
  return ev;
endfunction

// the failing cases of the review of the span and lag rules
task automatic test_review_cases();
  event_cfg_t ev;
  bit full = CHANNELS == 128;

  load_probe(3, probe_of(0, 2, 8000));
  ev = review_event(3, 1, 4500, 16, 0);
  ev.line_pos0 = -16'sd19558;
  ev.steer0 = 16'(20016);
  run_case("lag_beside_two_elements", ev, full ? 11 : -1);

  load_probe(3, probe_of(0, 128, 2400));
  ev = review_event(3, 1, 8000, 128, 0);
  ev.line_pos0 = -16'sd32000;
  ev.steer0 = 16'(20016);
  run_case("lag_beside_linear", ev);

  load_probe(3, probe_of(0, 64, 2400));
  ev = review_event(3, 9, 16384, 48, 16384);
  ev.fs_khz = 16'd10000;
  ev.tx_angle = 16'(17157);
  ev.line_pos0 = 16'(2560);
  ev.line_pos_step = 16'(3072);
  run_case("lag_shared_line", ev, full ? 11 : -1);

  load_probe(3, probe_of(0, 2, 8000));
  ev = review_event(3, 2, 4600, 16, 32760);
  ev.line_pos0 = -16'sd18022;
  ev.line_pos_step = 16'(18150);
  ev.steer0 = 16'(17157);
  ev.steer_step = -16'sd17157;
  run_case("cone_across_linear", ev, full ? 10 : -1);

  ev = review_event(1, 1, 2048, 16, 28378);
  ev.line_pos0 = 16'(27606);
  ev.steer0 = 16'(20673);
  run_case("cone_across_convex", ev);

  load_probe(3, probe_of(0, 128, 4800, 0, 1));
  ev = review_event(3, 2, 3300, 16, 0);
  ev.sound_mps = 12'd1100;
  ev.tx_angle = -16'sd14870;
  ev.line_pos0 = 16'(27648);
  ev.line_pos_step = -16'sd22528;
  run_case("span_falling_table", ev, full ? 10 : -1);

  load_probe(3, probe_of(0, 128, 4000));
  ev = review_event(3, 2, 2000, 16, 0);
  ev.tx_angle = 16'(12868);
  ev.line_pos0 = 16'(2560);
  ev.line_pos_step = 16'(28160);
  ev.delay_offset = 16'(9456);
  run_case("span_reduced_lanes", ev);

  ev = review_event(3, 2, 16384, 16, 0);
  ev.fs_khz = 16'd30000;
  ev.tx_angle = -16'sd8580;
  ev.line_pos0 = 16'(4096);
  ev.line_pos_step = 16'(20224);
  run_case("lag_zero_entries", ev);

  load_probe(3, probe_of(1, 38, 4000, 104000));
  ev = review_event(3, 1, 4096, 116, 32764);
  ev.line_pos0 = 16'(300);
  ev.steer0 = 16'(11058);
  run_case("cone_convex_place", ev);
  load_probe(3, default_probe(3));
endtask

// A figure or CHECK_SPAN that a case states, against the reference. The
// design's figures are compared with the reference by expect_check.
task automatic expect_stated(input string name, input string what, input int got, input int want);
  if (got != want) begin
    rule_misses.push_back($sformatf("%s: the reference gives %s %0d, the case states %0d", name, what,
                                    got, want));
  end
endtask

// A plane wave from a transmit origin far beside the array, so that the
// plane-wave distance at the line origin exceeds 2^16 u (4,096 samples).
// The line never meets the array and the engine lag comes from the rate
// term alone. The line setup needs all 44 bits of the plane-wave term
// here.
task automatic test_far_plane_origin();
  event_cfg_t ev;
  figures_t want;
  int unsigned compared;

  load_probe(3, probe_of(0, 128, 24000));
  ev = review_event(3, 1, 32, 34, 16384);
  ev.line_pos0 = -16'sd12288;
  ev.tx_origin_x = 24'(822640);
  ev.tx_angle = 16'(7852);
  ev.delay_offset = -16'sd179;
  ev.fs_khz = 16'd33566;
  ev.sound_mps = 12'd1560;
  want = figures_ref(pack_event(ev, 0));
  expect_stated("plane_far_origin", "FIGURE_ENGINE", want.engine, 586);
  expect_stated("plane_far_origin", "FIGURE_HEADROOM", want.headroom,
                (CHANNELS == 128) ? 39534 : 9026);
  compared = figure_checks;
  run_case("plane_far_origin", ev, 0);
  if (figure_checks == compared) begin
    rule_misses.push_back("plane_far_origin: the figures were not compared");
  end
  load_probe(3, default_probe(3));
endtask

// Six focused convex lines whose second walk stops at its span break while
// a directivity request waits. The reduced build refuses them by the rate
// rule, so the case runs at full size only.
task automatic test_convex_span_break();
  event_cfg_t ev;
  span_result_t r;

  load_probe(3, probe_of(1, 128, 3200, 300000));
  ev = base_event();
  ev.probe = 2'd3;
  ev.lines = 6'd6;
  ev.samples = DEPTH_W'(3395);
  ev.fs_khz = 16'd22186;
  ev.sound_mps = 12'd1625;
  ev.fnum = 8'd83;
  ev.dir_cos = 16'd23170;
  ev.line_pos0 = 16'(16187);
  ev.line_pos_step = 16'(2995);
  ev.steer0 = -16'sd815;
  ev.steer_step = 16'(267);
  ev.tx_origin_x = -24'sd108713;
  ev.tx_source_x = -24'sd349258;
  ev.tx_source_z = 24'(303774);
  ev.delay_offset = -16'sd217;
  r = span_ref(pack_event(ev, 0));
  expect_stated("convex_span_break", "CHECK_SPAN", r.check_span, 2124);
  run_case("convex_span_break", ev, CODE_SPAN);
  load_probe(3, default_probe(3));
endtask

// The events of the top-level geometry sweep: both rates, both line counts
// and both depths, with the phased lines steered 15 and 39 degrees, in every
// transmit mode.
task automatic test_geometry_sweep();
  int source_x[3][3] = '{'{-40000, 0, 0}, '{0, 0, 32000}, '{64000, 0, 0}};
  int source_z[3][3] = '{'{240000, 0, -160000}, '{320000, 0, -200000}, '{320000, 0, -80000}};
  int tx_angle[3] = '{-10, 8, 15};
  int probe[3] = '{0, 1, 3};
  int centre[3] = '{64, 64, 31};
  int first = 31;
  load_probe(3, probe_of(2, 63, 1600));
  for (int variant = 0; variant < 16; variant++) begin
    int lines = (variant & 1) ? 7 : 3;
    int fs_khz = (variant & 2) ? 10000 : 40000;
    int samples = (variant & 4) ? 16384 : 512;
    bit wide = (variant & 8) != 0;
    for (int kind = 0; kind < 3; kind++) begin
      int steer = ((kind == 0) ? 21 : (kind == 1) ? 9 : wide ? 39 : 15) * STEER_PER_DEGREE;
      int half = (lines - 1) / 2;
      if (wide && kind != 2) continue;
      for (int mode = 0; mode < 3; mode++) begin
        event_cfg_t ev;
        ev = base_event();
        ev.probe = 2'(probe[kind]);
        ev.tx_mode = tx_mode_e'(mode);
        ev.lines = 6'(lines);
        ev.fs_khz = 16'(fs_khz);
        ev.samples = DEPTH_W'(samples);
        ev.line_pos0 = 16'(first * 256);
        ev.line_pos_step = 16'((centre[kind] - first) * 256 / half);
        ev.steer0 = 16'(-steer);
        ev.steer_step = 16'(steer / half);
        ev.tx_source_x = 24'(source_x[kind][mode]);
        ev.tx_source_z = 24'(source_z[kind][mode]);
        ev.tx_angle = 16'(tx_angle[kind] * STEER_PER_DEGREE);
        run_case($sformatf("sweep_%0d_probe%0d_mode%0d_%0dl_%0dk_%0ds", variant, probe[kind], mode,
                           lines, fs_khz / 1000, samples), ev);
      end
    end
  end
  load_probe(3, default_probe(3));
endtask

// random events of one to eight lines on every probe kind and transmit mode,
// drawn as in the model's own comparison of the rules
task automatic test_span_random(input int count);
  int cutoff[4] = '{0, 16384, 23170, 28378};
  load_probe(3, probe_of(2, (CHANNELS < 64) ? 32 : 64, 1600));
  for (int i = 0; i < count; i++) begin
    event_cfg_t ev;
    int probe = $urandom_range(0, 2);
    int lines = (i % 2) ? $urandom_range(2, 8) : 1;
    int steer_limit = (probe == 2) ? 45 : 20;
    int last = (probe == 2) ? ((CHANNELS < 64) ? 31 : 63) : ((CHANNELS < 128) ? 31 : 127);
    int per_engine = (lines + ENGINES - 1) / ENGINES;
    int fs_high = (40984 / per_engine < 40000) ? 40984 / per_engine : 40000;
    int steer0;
    ev = base_event();
    ev.probe = 2'((probe == 2) ? 3 : probe);
    ev.tx_mode = tx_mode_e'($urandom_range(0, 2));
    ev.lines = 6'(lines);
    ev.fs_khz = 16'($urandom_range(10000, fs_high));
    ev.samples = DEPTH_W'($urandom_range(16, (i % 8 == 0) ? 16384 : 4096));
    ev.fnum = 8'($urandom_range(16, 128));
    ev.dir_cos = 16'(cutoff[$urandom_range(0, 3)]);
    ev.line_pos0 = 16'($urandom_range(0, last * 256));
    ev.line_pos_step = (lines > 1) ? 16'((int'($urandom_range(0, 2 * last * 256)) - last * 256) /
                                         (lines - 1)) : '0;
    steer0 = (int'($urandom_range(0, 2 * steer_limit)) - steer_limit) * STEER_PER_DEGREE +
        int'($urandom_range(0, 400)) - 200;
    ev.steer0 = 16'(steer0);
    ev.steer_step = (lines > 1) ? 16'(((int'($urandom_range(0, 2 * steer_limit)) - steer_limit) *
                                       STEER_PER_DEGREE - steer0) / (lines - 1)) : '0;
    ev.tx_source_x = 24'(int'($urandom_range(0, 160000)) - 80000);
    ev.tx_source_z = (ev.tx_mode == TX_DIVERGING) ? 24'(-int'($urandom_range(20000, 320000))) :
        24'($urandom_range(40000, 640000));
    ev.tx_angle = 16'((int'($urandom_range(0, 40)) - 20) * STEER_PER_DEGREE);
    ev.delay_offset = ($urandom_range(0, 3) == 0) ? 16'(int'($urandom_range(0, 320)) - 64) : '0;
    run_case($sformatf("random_%0d", i), ev);
  end
  load_probe(3, default_probe(3));
endtask

// a table of three entries, all written afresh
task automatic run_sequence(input string name, input event_cfg_t first, input event_cfg_t second,
                            input event_cfg_t third);
  bit accepted;
  case_name = name;
  write_entry(0, first);
  write_entry(1, second);
  write_entry(2, third);
  request_swap(3);
  expect_check(3, accepted);
  $display("  %s: design result %0d, entry %0d, code %0d, CHECK_SPAN %0d at entry %0d", name,
           last_swap[5:4], last_swap[13:8], last_swap[19:16], last_check_span[15:0],
           last_check_span[21:16]);
  write_ok(STATUS, 32'hFFFF_FFFF);
  span_reset();
endtask

// sequences: the lowest refused entry and code, and CHECK_SPAN over the
// entries before it
task automatic test_span_sequences();
  event_cfg_t good;
  event_cfg_t span_bad;
  event_cfg_t lag_bad;

  load_probe(3, probe_of(0, 128, 4800));
  good = moving_event(20000);
  good.samples = DEPTH_W'(4096);
  span_bad = moving_event(39727);
  lag_bad = moving_event(35000);
  run_sequence("sequence_span_between_good", good, span_bad, good);
  run_sequence("sequence_lag_before_span", good, lag_bad, span_bad);
  run_sequence("sequence_range_after", good, span_bad, break_rule(good, 4));
  run_sequence("sequence_range_before", break_rule(good, 6), span_bad, good);
  run_sequence("sequence_accepted", good, moving_event(38414), good);
  load_probe(3, default_probe(3));
endtask

task automatic test_span();
  int count = 100;
  void'($value$plusargs("span_random=%d", count));
  span_reset();
  if (CHANNELS == 128) begin
    $display("%0d: span and lag rules, aperture limit", cycle);
    test_aperture_limit();
  end
  $display("%0d: span and lag rules, entry step", cycle);
  test_entry_step();
  $display("%0d: span and lag rules, steered phased lines", cycle);
  test_phased_steer();
  $display("%0d: span and lag rules, quoted cases", cycle);
  test_quoted_cases();
  $display("%0d: span and lag rules, review cases", cycle);
  test_review_cases();
  $display("%0d: span and lag rules, far plane-wave origin", cycle);
  test_far_plane_origin();
  if (CHANNELS == 128) begin
    $display("%0d: span and lag rules, convex span break", cycle);
    test_convex_span_break();
  end
  $display("%0d: span and lag rules, sequences", cycle);
  test_span_sequences();
  if (CHANNELS == 128) begin
    $display("%0d: span and lag rules, geometry sweep", cycle);
    test_geometry_sweep();
  end
  $display("%0d: span and lag rules, %0d random events", cycle, count);
  test_span_random(count);
endtask

// every read of the checker, in either walk, stays inside the requested length
int unsigned walk_length;
int unsigned walk_reads;
logic [hbf_ctl_pkg::EVT_ADDR_W-1:0] walk_seen[$];

always @(posedge clk) begin
  if (rst_n && u_dut.check_start) begin
    walk_length = u_dut.check_length;
    walk_seen.delete();
  end
  if (rst_n && u_dut.check_re) begin
    walk_reads++;
    walk_seen.push_back(u_dut.check_raddr);
    if (32'(u_dut.check_raddr[hbf_ctl_pkg::EVT_ADDR_W-1:hbf_ctl_pkg::EVENT_WORD_W]) >= walk_length) begin
      $fatal(1, "checker read entry %0d of a table of length %0d",
             u_dut.check_raddr[hbf_ctl_pkg::EVT_ADDR_W-1:hbf_ctl_pkg::EVENT_WORD_W], walk_length);
    end
  end
end

// the reads of one request: words 0 to 2 of the entries in order, at least up
// to the first range refusal, then words 0 to 9 of every entry the second walk
// visits, each exactly once
task automatic check_walk_reads(input int unsigned length, input int unsigned range_fail,
                                input int unsigned span_entries);
  int unsigned first;
  int unsigned position;
  first = 0;
  while (first < walk_seen.size() && first < 3 * length &&
         walk_seen[first] == {6'(first / 3), 4'(first % 3)}) begin
    first++;
  end
  if (first < 3 * range_fail) begin
    $fatal(1, "first walk read %0d words before leaving order, %0d expected", first,
           3 * range_fail);
  end
  expect_verdict("reads of both walks", 64'(walk_seen.size()), 64'(first + 10 * span_entries));
  position = first;
  for (int e = 0; e < int'(span_entries) && position + 10 <= walk_seen.size(); e++) begin
    for (int w = 0; w < 10; w++) begin
      expect_verdict("second walk read", 64'(walk_seen[position]), 64'({6'(e), 4'(w)}));
      position++;
    end
  end
endtask
