// requests that follow each other without a core reset between them
int unsigned walk_cases;
int unsigned figure_loads;
string walk_reports[$];

function automatic int most_lines();
  return int'(ENGINES * SLOTS);
endfunction

// the walk bound of a request over the shadow copy
function automatic int unsigned walk_bound(input int unsigned length);
  return walk_ref(length, 0).bound;
endfunction

// Poll for the result and keep the walk time, then leave the verdict to
// expect_check. The time runs from the edge at which the request takes effect
// to the cycle in which the result was sampled, so it includes one poll.
task automatic timed_check(input string name, input int unsigned length, output bit accepted);
  logic [31:0] swap;
  int unsigned bound;
  int unsigned measured;
  string line;
  wait_swap_idle(swap);
  measured = ar_cycle + 1 - (swap_write_cycle + 2);
  expect_check(length, accepted);
  bound = last_bound;
  line = $sformatf("%s: %0d entries, walk %0d cycles against a bound of %0d, margin %0d", name,
                   length, measured, bound, int'(bound) - int'(measured));
  $display("  %s", line);
  walk_reports.push_back(line);
  walk_cases++;
endtask

task automatic keep_accepted(input int unsigned length);
  ref_new = bank_cfg[tb_shadow];
  ref_fig_new = bank_fig;
  ref_new_len = length;
  ref_pending = 1;
  swap_checking = 0;
  note_restage();
endtask

// Let the accepted table take effect with one allocation and leave the block
// disabled again. A context that still waits for its trigger blocks every
// allocation, so it is triggered first.
task automatic take_effect();
  auto_prep = 1;
  write_ok(CTRL, 32'h1);
  mirror[CTRL] = 32'h1;
  if (ref_waiting) trigger(next_row, '0, '0);
  next_row += 1000;
  wait_waiting();
  write_ok(CTRL, 32'h0);
  mirror[CTRL] = 32'h0;
  if (ref_pending) $fatal(1, "accepted table did not take effect");
endtask

// the figures of the active copy, which changed roles with the table
task automatic check_active_figures(input string name, input int unsigned length);
  case_name = name;
  for (int j = 0; j < int'(length); j++) begin
    logic [31:0] engine;
    logic [31:0] headroom;
    logic [31:0] terms;
    logic [31:0] reach;
    write_ok(FIGURE_INDEX, 32'(j));
    mirror[FIGURE_INDEX] = 32'(j);
    repeat (FIGURE_LOAD_CYCLES) @(negedge clk);
    read_reg(FIGURE_ENGINE, engine);
    read_reg(FIGURE_HEADROOM, headroom);
    read_reg(FIGURE_TERMS, terms);
    read_reg(FIGURE_REACH, reach);
    expect_verdict($sformatf("active entry %0d engine time", j), 64'(engine),
                   64'(ref_fig_active[j].engine));
    expect_verdict($sformatf("active entry %0d headroom", j), 64'(headroom),
                   64'(ref_fig_active[j].headroom));
    expect_verdict($sformatf("active entry %0d terms", j), 64'(terms),
                   64'({6'd0, 10'(ref_fig_active[j].change), 4'd0, 12'(ref_fig_active[j].prep)}));
    expect_verdict($sformatf("active entry %0d reach", j), 64'(reach),
                   64'(ref_fig_active[j].reach));
  end
endtask

// the entry of the most lines, at either size
function automatic event_cfg_t widest_entry(input int samples);
  event_cfg_t ev;
  bit full = CHANNELS == 128;
  ev = base_event();
  ev.lines = 6'(most_lines());
  ev.fs_khz = 16'd10000;
  ev.samples = DEPTH_W'(samples);
  ev.line_pos0 = 16'((full ? 16 : 2) * 256);
  ev.line_pos_step = 16'((full ? 3 : 4) * 256);
  ev.steer0 = -16'sd2000;
  ev.steer_step = 16'(full ? 130 : 570);
  ev.tx_source_x = 24'd40000;
  return ev;
endfunction

// Lines on element positions without steering put the sample point on an
// element at depth 0, and on the convex probe every later point on that
// element's normal, where the cross product of the cone test is zero. The
// last lines of entry 6 start past the end of the array and have no counted
// lane until they reach it.
function automatic void mixed_table(output event_cfg_t table_cfg[7]);
  bit full = CHANNELS == 128;
  event_cfg_t ev;

  ev = base_event();
  ev.lines = 6'd1;
  ev.probe = 2'd1;
  ev.tx_mode = TX_PLANE;
  ev.line_pos0 = 16'((full ? 64 : 16) * 256);
  ev.line_pos_step = '0;
  ev.sound_mps = 12'd1480;
  ev.samples = DEPTH_W'(1);
  ev.dir_cos = 16'd32767;
  table_cfg[0] = ev;

  ev = base_event();
  ev.lines = 6'(most_lines());
  ev.tx_mode = TX_DIVERGING;
  ev.tx_source_z = -24'sd80000;
  ev.line_pos0 = 16'((full ? 8 : 1) * 256);
  ev.line_pos_step = 16'((full ? 3 : 4) * 256);
  ev.fs_khz = 16'd10000;
  ev.samples = DEPTH_W'(2);
  ev.dir_cos = 16'd32767;
  table_cfg[1] = ev;

  ev = base_event();
  ev.lines = 6'd1;
  ev.probe = 2'd2;
  ev.line_pos0 = 16'((full ? 63 : 31) * 128);
  ev.line_pos_step = '0;
  ev.steer0 = 16'(30 * STEER_PER_DEGREE);
  ev.tx_source_z = 24'd200000;
  ev.fs_khz = 16'd25000;
  ev.sound_mps = 12'd1600;
  ev.samples = DEPTH_W'(3000);
  ev.dir_cos = 16'd23170;
  table_cfg[2] = ev;

  ev = base_event();
  ev.probe = 2'd1;
  ev.line_pos0 = 16'((full ? 20 : 1) * 256);
  ev.line_pos_step = 16'((full ? 12 : 4) * 256);
  ev.fs_khz = full ? 16'd40000 : 16'd10000;
  ev.sound_mps = 12'd1450;
  ev.samples = DEPTH_W'(700);
  ev.dir_cos = 16'd32767;
  table_cfg[3] = ev;

  ev = base_event();
  ev.lines = 6'd1;
  ev.tx_mode = TX_PLANE;
  ev.line_pos0 = 16'((full ? 40 : 10) * 256);
  ev.line_pos_step = '0;
  ev.fs_khz = 16'd33000;
  ev.sound_mps = 12'd1500;
  ev.dir_cos = 16'd32767;
  ev.delay_offset = -16'sd100;
  table_cfg[4] = ev;

  ev = base_event();
  ev.lines = 6'(most_lines());
  ev.probe = 2'd1;
  ev.tx_mode = TX_PLANE;
  ev.tx_angle = 16'(5 * STEER_PER_DEGREE);
  ev.line_pos0 = 16'((full ? 10 : 2) * 256);
  ev.line_pos_step = 16'((full ? 3 : 4) * 256);
  ev.steer0 = -16'sd1500;
  ev.steer_step = 16'(full ? 100 : 400);
  ev.fs_khz = 16'd10000;
  ev.samples = DEPTH_W'(4096);
  ev.dir_cos = 16'd23170;
  table_cfg[5] = ev;

  ev = base_event();
  ev.lines = 6'(most_lines());
  ev.tx_mode = TX_PLANE;
  ev.line_pos0 = 16'(2 * 256);
  ev.line_pos_step = 16'((full ? 6 : 24) * 256);
  ev.steer_step = full ? -16'sd369 : -16'sd3268;
  ev.fs_khz = 16'd10000;
  ev.samples = DEPTH_W'(4096);
  table_cfg[6] = ev;
endfunction

// two lines at the ends of probe 3 under a steep plane wave at 1,100 m/s
function automatic event_cfg_t steep_entry(input int tx_angle, input int samples);
  event_cfg_t ev;
  int elements = (CHANNELS < 128) ? CHANNELS : 128;
  ev = review_event(3, 2, samples, 16, 0);
  ev.sound_mps = 12'd1100;
  ev.tx_angle = 16'(tx_angle);
  ev.line_pos_step = 16'((elements - 1) * 256);
  return ev;
endfunction

task automatic load_wide_probe();
  int elements = (CHANNELS < 128) ? CHANNELS : 128;
  load_probe(3, probe_of(0, elements, 4800 * 128 / elements));
endtask

// A table whose second entry breaks the span rule at its first interval.
// SEQ_LEN is set to 1 while that walk runs, and the next request follows
// the refusal at once, so it starts right behind the figures of entry 0.
task automatic refuse_then_accept(input string name, input event_cfg_t good,
                                  input event_cfg_t bad);
  span_result_t r;
  logic [31:0] swap;
  int unsigned bound;
  int unsigned requested;
  int unsigned measured;
  bit accepted;
  string line;

  case_name = name;
  r = span_ref(pack_event(bad, 0));
  if (r.reason != CODE_SPAN || r.stop_reason != CODE_SPAN || r.stop_depth != 4) begin
    rule_misses.push_back($sformatf("%s: the reference stops with code %0d at depth %0d, not at the first interval",
                                    name, r.stop_reason, r.stop_depth));
  end
  if (span_ref(pack_event(good, 0)).reason != 0) begin
    rule_misses.push_back($sformatf("%s: the first entry is refused", name));
  end
  write_entry(0, good);
  write_entry(1, bad);
  bound = walk_bound(2);
  request_swap(2);
  requested = swap_write_cycle;
  write_ok(SEQ_LEN, 32'h1);
  mirror[SEQ_LEN] = 32'h1;
  do read_reg(SWAP_STATUS, swap); while (swap[0]);
  write_ok(CTRL, mirror[CTRL] | 32'h2);
  swap_write_cycle = aw_cycle;

  measured = ar_cycle + 1 - (requested + 2);
  checks++;
  if (measured > bound + 12) begin
    $fatal(1, "%s: checker took %0d cycles for length 2, bound %0d", name, measured, bound);
  end
  expect_verdict("result before the request that follows", 64'(swap[5:4]), 64'd2);
  expect_verdict("refused index before the request that follows", 64'(swap[13:8]), 64'd1);
  expect_verdict("refused reason before the request that follows", 64'(swap[19:16]),
                 64'(CODE_SPAN));
  line = $sformatf("%s: 2 entries, refused after %0d cycles against a bound of %0d, margin %0d",
                   name, measured, bound, int'(bound) - int'(measured));
  $display("  %s", line);
  walk_reports.push_back(line);

  timed_check({name, "_prefix"}, 1, accepted);
  if (!accepted) $fatal(1, "%s: the first entry alone was refused", name);
  keep_accepted(1);
  write_ok(STATUS, 32'hFFFF_FFFF);
endtask

// Loads of the shadow figures during the first half of a walk. An entry
// inside the new length shows the figures of the request before or its
// new ones, and an entry beyond it keeps those of the request before.
task automatic load_during_walk(input int unsigned length, input int unsigned old_length,
                                input figures_t old_fig[64]);
  int unsigned start = swap_write_cycle;
  int unsigned half = walk_bound(length) / 2;
  while (cycle - start < half) begin
    int unsigned entry = $urandom_range(0, old_length - 1);
    figures_t new_fig;
    logic [31:0] engine;
    logic [31:0] reach;
    new_fig = figures_ref(bank_words[tb_shadow][entry]);
    write_ok(FIGURE_INDEX, FIGURE_SHADOW | 32'(entry));
    mirror[FIGURE_INDEX] = FIGURE_SHADOW | 32'(entry);
    repeat (FIGURE_LOAD_CYCLES) @(negedge clk);
    read_reg(FIGURE_ENGINE, engine);
    read_reg(FIGURE_REACH, reach);
    if (entry < length) begin
      checks++;
      if (!((engine == 32'(old_fig[entry].engine) && reach == 32'(old_fig[entry].reach)) ||
            (engine == 32'(new_fig.engine) && reach == 32'(new_fig.reach)))) begin
        expect_verdict($sformatf("entry %0d engine time during the walk", entry), 64'(engine),
                       64'(old_fig[entry].engine));
      end
    end else begin
      expect_verdict($sformatf("entry %0d engine time beyond the length", entry), 64'(engine),
                     64'(old_fig[entry].engine));
      expect_verdict($sformatf("entry %0d reach beyond the length", entry), 64'(reach),
                     64'(old_fig[entry].reach));
    end
    figure_loads++;
  end
endtask

// the least sample count at which an entry is refused, and the case below it
task automatic last_interval_pair(input string name, input event_cfg_t ev);
  span_result_t r;
  logic [31:0] swap;
  int low = 1;
  int high = 16384;
  int want;
  bit accepted;

  case_name = name;
  while (high - low > 1) begin
    int middle = (low + high) / 2;
    ev.samples = DEPTH_W'(middle);
    if (span_ref(pack_event(ev, 0)).reason != 0) high = middle;
    else low = middle;
  end
  ev.samples = DEPTH_W'(high);
  r = span_ref(pack_event(ev, 0));
  want = (CHANNELS == 128) ? CODE_SPAN : 11;
  $display("  %s: refused from %0d samples with code %0d at depth %0d, CHECK_SPAN %0d", name, high,
           r.reason, r.stop_depth, r.check_span);
  if (r.reason != want || r.stop_depth != high - 1) begin
    rule_misses.push_back($sformatf("%s: the reference gives code %0d at depth %0d for %0d samples",
                                    name, r.reason, r.stop_depth, high));
  end

  write_entry(0, ev);
  request_swap(1);
  timed_check({name, "_refused"}, 1, accepted);
  if (accepted) $fatal(1, "%s: accepted at %0d samples", name, high);

  // only the sample count changes before the next request
  ev.samples = DEPTH_W'(low);
  write_entry(0, ev);
  write_ok(CTRL, mirror[CTRL] | 32'h2);
  swap_write_cycle = aw_cycle;
  swap_checking = 1;
  timed_check({name, "_accepted"}, 1, accepted);
  if (!accepted) $fatal(1, "%s: refused at %0d samples", name, low);
  keep_accepted(1);
  write_ok(STATUS, 32'hFFFF_FFFF);
endtask

task automatic test_walk_sequences();
  event_cfg_t mixed[7];
  event_cfg_t widest;
  figures_t old_fig[64];
  bit accepted;
  int samples = 16384;
  void'($value$plusargs("widest_samples=%d", samples));

  span_reset();
  load_wide_probe();
  next_row = row_t'($urandom());

  // probe kinds, sound speeds and rates change from entry to entry
  mixed_table(mixed);
  for (int i = 0; i < 7; i++) write_entry(i, mixed[i]);
  case_name = "walk_mixed";
  request_swap(7);
  timed_check("walk_mixed", 7, accepted);
  if (!accepted) $fatal(1, "walk_mixed: refused");
  keep_accepted(7);
  take_effect();
  check_active_figures("walk_mixed_active", 7);
  old_fig = ref_fig_active;

  refuse_then_accept("walk_first_interval", mixed[3], steep_entry(14000, 600));
  take_effect();
  check_active_figures("walk_first_interval_active", 1);

  // the shadow bank holds the mixed table's figures again
  widest = widest_entry(samples);
  write_entry(0, widest);
  case_name = "walk_widest";
  request_swap(1);
  load_during_walk(1, 7, old_fig);
  timed_check($sformatf("walk_widest_%0d_lines_%0d_samples", most_lines(), samples), 1,
              accepted);
  if (!accepted) $fatal(1, "walk_widest: refused");
  keep_accepted(1);
  take_effect();

  // the last interval breaks the span rule at full size and the lag rule at
  // the reduced size
  last_interval_pair("walk_last_interval", steep_entry((CHANNELS == 128) ? 12000 : 4000, 1));

  // at the reduced size the lag rule breaks at the first interval, and
  // CHECK_SPAN keeps the value of that interval
  if (CHANNELS < 128) begin
    event_cfg_t ev;
    span_result_t r;
    take_effect();
    ev = steep_entry(8000, 600);
    r = span_ref(pack_event(ev, 0));
    if (r.stop_reason != 11 || r.stop_depth != 4 || r.check_span >= r.span) begin
      rule_misses.push_back($sformatf("walk_lag_first: the reference stops with code %0d at depth %0d, span %0d of %0d",
                                      r.stop_reason, r.stop_depth, r.check_span, r.span));
    end
    write_entry(0, ev);
    case_name = "walk_lag_first";
    request_swap(1);
    timed_check("walk_lag_first", 1, accepted);
    if (accepted) $fatal(1, "walk_lag_first: accepted");
    write_ok(STATUS, 32'hFFFF_FFFF);

    // lines past the array end break the lag rule before the span rule
    ev = mixed[6];
    ev.line_pos_step = 16'(20 * 256);
    ev.steer_step = -16'sd6537;
    r = span_ref(pack_event(ev, 0));
    if (r.reason != CODE_SPAN || r.stop_reason != 11) begin
      rule_misses.push_back($sformatf("walk_lag_then_span: the reference gives code %0d and stops with code %0d",
                                      r.reason, r.stop_reason));
    end
    write_entry(0, ev);
    case_name = "walk_lag_then_span";
    request_swap(1);
    timed_check("walk_lag_then_span", 1, accepted);
    if (accepted) $fatal(1, "walk_lag_then_span: accepted");
    write_ok(STATUS, 32'hFFFF_FFFF);
  end

  span_reset();
  $display("walk: %0d timed requests, %0d figure loads during a walk", walk_cases, figure_loads);
  foreach (walk_reports[i]) $display("WALK %s", walk_reports[i]);
  if (walk_cases == 0 || figure_loads == 0) $fatal(1, "no walk cases ran");
endtask
