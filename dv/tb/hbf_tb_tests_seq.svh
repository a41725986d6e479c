  import hbf_tb_seq_pkg::*;

  localparam int UNITS_PER_MM = 8000;
  localparam int unsigned CHECK_SPAN_ADDR = 32'h0078;
  localparam int unsigned READ_ERROR_FLAG = 32'h10;
  localparam int SKIP_ENTRIES = 10;
  localparam int unsigned STATUS_SKIPPED = 32'h8;

  // elements of the prepared probes, and how many of them have a channel
  function automatic int probe_elements(int probe);
    return (probe == int'(PROBE_PHASED)) ? 64 : 128;
  endfunction

  function automatic int connected_elements(int probe);
    int elements = probe_elements(probe);
    return (elements < int'(CHANNELS)) ? elements : int'(CHANNELS);
  endfunction

  // x of an element along the array, 1/8 um; the convex arc is flattened,
  // which is close enough for a transmit origin
  function automatic int element_x(int probe, real element);
    real pitch_mm = (probe == int'(PROBE_PHASED)) ? 0.2 : (probe == int'(PROBE_CONVEX)) ? 0.4 : 0.3;
    real along = (element - 0.5 * real'(probe_elements(probe) - 1)) * pitch_mm;
    return int'(along * real'(UNITS_PER_MM));
  endfunction

  function automatic int steer_units(int tenths);
    return tenths * STEER_PER_DEGREE / 10;
  endfunction

  function automatic int nco_for(int centre_khz, int fs_khz);
    return int'(longint'(real'(centre_khz) / real'(fs_khz) * 4294967296.0));
  endfunction

  // event from one draw; frame and compounding fields are left to the caller
  function automatic event_plan_t plan_from_draw(hbf_tb_event_draw draw);
    event_plan_t plan;
    int usable = connected_elements(int'(draw.probe));
    int centre;
    int half;

    plan = '{default: 0};
    plan.probe = int'(draw.probe);
    plan.tx_mode = int'(draw.tx_mode);
    plan.lines = int'(draw.lines);
    plan.samples = int'(draw.samples);
    plan.fs_khz = int'(draw.fs_khz);
    plan.sound_mps = int'(draw.sound_mps);
    plan.fnum = int'(draw.fnum);
    plan.dir_cos = int'(draw.dir_cos);
    plan.out_iq = int'(draw.out_iq);
    plan.decim = int'(draw.decim);
    plan.iq_taps = int'(draw.iq_taps);
    plan.iq_set = int'(draw.iq_set);
    plan.centre_khz = int'(draw.centre_khz);
    plan.nco_step = nco_for(plan.centre_khz, plan.fs_khz);
    plan.iq_shift = 17;
    plan.rf_shift = 12;
    plan.angles = 1;
    plan.frame_first = 1;
    plan.frame_last = 1;

    // lines across the connected part of the array
    centre = 4 + int'(draw.position) * (usable - 8) / 100;
    half = int'(draw.spread) * (usable - 8) / 200;
    if (centre - half < 2) half = centre - 2;
    if (centre + half > usable - 2) half = usable - 2 - centre;
    if (plan.probe == int'(PROBE_PHASED)) begin
      int span = int'(draw.spread) * 4;
      plan.line_pos0 = (usable - 1) * 128;
      plan.steer0 = steer_units(draw.steer_tenths - span / 2);
      plan.steer_step = (plan.lines > 1) ? steer_units(span / (plan.lines - 1)) : 0;
    end else begin
      plan.line_pos0 = (centre - half) * 256;
      plan.line_pos_step = (plan.lines > 1) ? (2 * half * 256) / (plan.lines - 1) : 0;
      plan.steer0 = steer_units(draw.steer_tenths / 2);
    end

    // transmit from the middle of the lines
    plan.tx_origin_x = element_x(plan.probe, real'(centre));
    plan.tx_source_x = plan.tx_origin_x;
    case (plan.tx_mode)
      int'(TX_FOCUSED): plan.tx_source_z = int'(draw.depth_mm) * UNITS_PER_MM;
      int'(TX_DIVERGING): plan.tx_source_z = -int'(draw.depth_mm) * UNITS_PER_MM / 4;
      default: plan.tx_angle = steer_units(draw.steer_tenths / 2);
    endcase
    return plan;
  endfunction

  task automatic write_plan(int entry, event_plan_t plan);
    hbf_tb_sw_event_default();
    set_field("probe", plan.probe);
    set_field("tx_mode", plan.tx_mode);
    set_field("lines", plan.lines);
    set_field("samples", plan.samples);
    set_field("fs_khz", plan.fs_khz);
    set_field("sound_mps", plan.sound_mps);
    set_field("fnum", plan.fnum);
    set_field("dir_cos", plan.dir_cos);
    set_field("line_pos0", plan.line_pos0);
    set_field("line_pos_step", plan.line_pos_step);
    set_field("steer0", plan.steer0);
    set_field("steer_step", plan.steer_step);
    set_field("tx_origin_x", plan.tx_origin_x);
    set_field("tx_source_x", plan.tx_source_x);
    set_field("tx_source_z", plan.tx_source_z);
    set_field("tx_angle", plan.tx_angle);
    set_field("out_iq", plan.out_iq);
    set_field("decim", plan.decim);
    set_field("iq_taps", plan.iq_taps);
    set_field("iq_set", plan.iq_set);
    set_field("nco_step", plan.nco_step);
    set_field("iq_shift", plan.iq_shift);
    set_field("rf_shift", plan.rf_shift);
    set_field("angle", plan.angle);
    set_field("angles", plan.angles);
    set_field("line_base", plan.line_base);
    set_field("frame_first", plan.frame_first);
    set_field("frame_last", plan.frame_last);
    write_current(entry);
  endtask

  function automatic string plan_text(event_plan_t plan);
    return $sformatf(
        "probe %0d tx %0d lines %0d samples %0d fs %0d fnum %0d %s decim %0d taps %0d angle %0d/%0d",
        plan.probe, plan.tx_mode, plan.lines, plan.samples, plan.fs_khz, plan.fnum,
        plan.out_iq ? "iq" : "rf", plan.decim, plan.iq_taps, plan.angle, plan.angles);
  endfunction

  // Fire one event of a table: its echo has the event's centre frequency,
  // and the trigger follows the previous event's last row by a few rows.
  // Triggers keep the least spacing of the trigger rule unless outpaced is
  // set, which the skip test uses to fall a whole event behind on purpose.
  task automatic fire_plan(event_plan_t plan, int margin, bit outpaced = 1'b0);
    int number = triggers.size();
    int spacing;
    hbf_model_scene_pulse(plan.centre_khz, 60);
    if (number == 0) begin
      fire();
    end else begin
      spacing = hbf_model_event_rows(number - 1) + margin;
      if (!outpaced && spacing < hbf_model_event_spacing(number - 1))
        spacing = hbf_model_event_spacing(number - 1);
      fire(0, spacing, outpaced);
    end
  endtask

  // a compound set repeats the first event's geometry at other angles
  function automatic event_plan_t compound_angle(event_plan_t first, int angle, int angles);
    event_plan_t plan = first;
    plan.tx_mode = int'(TX_PLANE);
    plan.tx_source_z = 0;
    plan.tx_angle = (angle - angles / 2) * 4 * STEER_PER_DEGREE;
    plan.angle = angle;
    plan.angles = angles;
    return plan;
  endfunction

  // 64 events in one table, 8 frames of 8; frames 1, 3, 5 and 7 hold a
  // compound set of three angles in events 2 to 4
  task automatic build_mixed_table(int max_samples, output event_plan_t plans[64]);
    hbf_tb_event_draw draw = new();
    hbf_tb_event_draw previous = new();
    event_plan_t compound_first;
    draw.max_samples = max_samples;
    for (int entry = 0; entry < 64; entry++) begin
      int position = entry % 8;
      bit compound = (entry / 8) % 2 == 1 && position >= 2 && position <= 4;
      if (compound && position > 2) begin
        plans[entry] = compound_angle(compound_first, position - 2, 3);
      end else begin
        bit drawn;
        if (entry == 1) drawn = draw.randomize() with {lines == 1;};
        else if (entry == 5) drawn = draw.randomize() with {fs_khz == 10000; lines == engines * 4;};
        else if (entry == 9) drawn = draw.randomize() with {fs_khz == 40000; lines == engines;};
        else if (entry == 0) drawn = draw.randomize();
        else if (entry % 3 == 0 && previous.fs_khz < 36000)
          drawn = draw.randomize() with {
            fs_khz == 40000;
            probe != previous.probe;
            tx_mode != previous.tx_mode;
            out_iq != previous.out_iq;
            decim != previous.decim;
          };
        else
          drawn = draw.randomize() with {
            probe != previous.probe;
            tx_mode != previous.tx_mode;
            fs_khz > previous.fs_khz + 4000 || fs_khz + 4000 < previous.fs_khz;
            lines != previous.lines;
            samples > previous.samples + 32 || samples + 32 < previous.samples;
            fnum != previous.fnum;
            out_iq != previous.out_iq;
            decim != previous.decim;
            centre_khz > previous.centre_khz + 500 || centre_khz + 500 < previous.centre_khz;
            steer_tenths != previous.steer_tenths;
          };
        if (!drawn) drawn = draw.randomize();
        if (!drawn) $fatal(1, "mixed64: no event drawn for entry %0d", entry);
        plans[entry] = plan_from_draw(draw);
        if (compound) begin
          plans[entry] = compound_angle(plans[entry], 0, 3);
          compound_first = plans[entry];
        end
        previous.probe = draw.probe;
        previous.tx_mode = draw.tx_mode;
        previous.fs_khz = draw.fs_khz;
        previous.lines = draw.lines;
        previous.samples = draw.samples;
        previous.fnum = draw.fnum;
        previous.out_iq = draw.out_iq;
        previous.decim = draw.decim;
        previous.centre_khz = draw.centre_khz;
        previous.steer_tenths = draw.steer_tenths;
      end
      plans[entry].frame_first = position == 0;
      plans[entry].frame_last = position == 7;
      plans[entry].line_base = compound ? 2 * 32 : position * 32;
    end
  endtask

  // Lane idle cycles at each event change, as defined in the verification
  // plan, against the event-switch target.
  task automatic report_idle(int first_trigger, int last_trigger);
    int measured = 0;
    int worst = 0;
    int worst_trigger = -1;
    longint total = 0;
    for (int t = first_trigger; t <= last_trigger; t++) begin
      if (!idle_worst.exists(t)) continue;
      measured++;
      total += idle_worst[t];
      if (idle_worst[t] > worst) begin
        worst = idle_worst[t];
        worst_trigger = t;
      end
      check(idle_worst[t] <= IDLE_LIMIT, $sformatf(
            "trigger %0d: lanes idle %0d cycles at the event change, over %0d", t, idle_worst[t],
            IDLE_LIMIT));
    end
    $display("idle: %0d event changes measured, worst %0d cycles at trigger %0d, mean %.1f",
             measured, worst, worst_trigger, measured > 0 ? real'(total) / real'(measured) : 0.0);
    check(measured >= (last_trigger - first_trigger + 1) * 3 / 4, $sformatf(
          "idle: only %0d of %0d event changes measured", measured,
          last_trigger - first_trigger + 1));
    check(idle_early == 0, $sformatf(
          "idle: %0d events started before the ring held their first bound", idle_early));
  endtask

  task automatic test_mixed64();
    event_plan_t plans[64];
    int max_samples = 384;
    int passes = 1;
    if ($test$plusargs("long")) begin
      passes = 2;
      max_samples = 768;
    end
    watchdog_cycles = 8_000_000 * passes;

    prepare(40);
    build_mixed_table(max_samples, plans);
    for (int entry = 0; entry < 64; entry++) begin
      write_plan(entry, plans[entry]);
      $display("mixed64: entry %0d %s", entry, plan_text(plans[entry]));
    end
    start_sequence(64);
    dly_check_enable = 1'b1;
    idle_enable = 1'b1;
    for (int t = 0; t < 64 * passes; t++) begin
      fire_plan(plans[t%64], 8);
      if (t > 0) expect_lines(t - 1, 1);
    end
    settle();
    expect_compounded(1'b1);
    expect_lines(64 * passes - 1, 1);
    report_idle(1, 64 * passes - 1);
  endtask

  // Seven drawn events whose probes run linear, convex, phased, linear,
  // phased, convex and linear, so that every probe kind follows every other.
  task automatic test_probe_change();
    localparam int EVENTS = 7;
    int kinds[EVENTS] = '{0, 1, 2, 0, 2, 1, 0};
    hbf_tb_event_draw draw = new();
    event_plan_t plans[64];

    prepare(40);
    draw.max_samples = 384;
    for (int entry = 0; entry < EVENTS; entry++) begin
      int kind = kinds[entry];
      if (!draw.randomize() with {probe == kind;})
        $fatal(1, "probe_change: no event drawn for entry %0d", entry);
      plans[entry] = plan_from_draw(draw);
      plans[entry].line_base = (entry % 4) * 32;
      write_plan(entry, plans[entry]);
      $display("probe_change: entry %0d %s", entry, plan_text(plans[entry]));
    end
    start_sequence(EVENTS);
    dly_check_enable = 1'b1;
    for (int t = 0; t < EVENTS; t++) begin
      fire_plan(plans[t], 8);
      if (t > 0) expect_lines(t - 1, 1);
    end
    settle();
    expect_lines(EVENTS - 1, 1);
  endtask

  // Random settings of the testbench around one table. The frame-clock
  // skews are applied only before the first trigger, because a skew must
  // stay fixed while events run, and stay below the 3.6 ns that the gather
  // window of 8 cycles covers at 40 MS/s.
  task automatic randomize_bench(hbf_tb_bench_draw bench, bit with_skew);
    if (!bench.randomize()) $fatal(1, "random: no bench settings drawn");
    u_axil.max_gap = int'(bench.axil_gap);
    u_dram.latency_cycles = int'(bench.latency_cycles);
    u_dram.awready_low_pct = int'(bench.awready_low_pct);
    u_dram.wready_low_pct = int'(bench.wready_low_pct);
    u_dram.arready_low_pct = int'(bench.arready_low_pct);
    u_dram.rvalid_low_pct = int'(bench.rvalid_low_pct);
    u_dram.bvalid_low_pct = int'(bench.bvalid_low_pct);
    u_dram.low_run_max = int'(bench.low_run_max);
    u_adc.phase_step_ns = real'(bench.phase_ps) / 1000.0;
    $display("random: axil gap %0d, dram latency %0d, ready low %0d/%0d/%0d, valid low %0d/%0d",
             u_axil.max_gap, u_dram.latency_cycles, u_dram.awready_low_pct,
             u_dram.wready_low_pct, u_dram.arready_low_pct, u_dram.rvalid_low_pct,
             u_dram.bvalid_low_pct);
    $display("random: low runs up to %0d cycles, ADC phase step %0d ps", u_dram.low_run_max,
             bench.phase_ps);
    if (with_skew) begin
      for (int p = 0; p < PORTS; p++) u_adc.set_skew(p, real'(bench.skew_ps[p]) / 1000.0);
      $display("random: frame-clock skews up to %0d ps", bench.skew_limit_ps);
    end
  endtask

  // random sequence of short frames, some compounded, with table swaps
  function automatic void random_table(hbf_tb_event_draw draw, int length, ref event_plan_t plans[64]);
    int entry = 0;
    while (entry < length) begin
      int angles = ($urandom_range(3, 0) == 0) ? $urandom_range(3, 2) : 1;
      event_plan_t first;
      bit drawn;
      if (entry + angles > length) angles = length - entry;
      if ($urandom_range(2, 0) == 0) drawn = draw.randomize() with {fs_khz == 40000;};
      else drawn = draw.randomize();
      if (!drawn) $fatal(1, "random: no event drawn");
      first = plan_from_draw(draw);
      for (int angle = 0; angle < angles; angle++) begin
        plans[entry] = (angles > 1) ? compound_angle(first, angle, angles) : first;
        plans[entry].frame_first = angle == 0;
        plans[entry].frame_last = angle == angles - 1;
        plans[entry].line_base = $urandom_range(3, 0) * 32;
        if (angle > 0) plans[entry].line_base = plans[entry-1].line_base;
        entry++;
      end
    end
  endfunction

  // DRAM writes accepted before the open frame's first trigger; every angle
  // before the planned one writes the block once after it
  int frame_write_stamp;
  int angles_fired;

  // fire the events of a table in order; errors are planned on later passes
  task automatic fire_table(event_plan_t plans[64], int first, int count, int length,
                            ref int frames, ref int read_errors[int], input bit allow_errors);
    for (int i = 0; i < count; i++) begin
      event_plan_t plan = plans[(first+i)%length];
      int number = triggers.size();
      if (plan.frame_first) begin
        frames++;
        frame_write_stamp = u_dram.aw_total;
      end

      // the first compounding angle gets a read error, and later events
      // an error now and then
      if (allow_errors && ($urandom_range(7, 0) == 0 || plan.angle > 0 && read_errors.size() == 0))
      begin
        if (plan_axi_error(number, (frames - 1) % fb_slots, plan, read_errors.size()))
          read_errors[number] = 1;
      end
      // a skip depends on the block's timing, which the model does not know
      if (number > 0) wait_context(200_000);
      fire_plan(plan, $urandom_range(24, 4));
      if (plan.angle > 0) angles_fired++;
      if (number > 0) expect_clean(number - 1);
    end
  endtask

  // A read error flags every later angle that reads the same block, so the
  // read error flag is allowed in any line.
  function automatic void expect_clean(int number);
    for (int line = 0; line < hbf_model_event_lines(number); line++)
      check((hbf_model_line_flags(number, line) & ~READ_ERROR_FLAG) == 0, $sformatf(
            "trigger %0d line %0d: model flags 0x%0h", number, line,
            hbf_model_line_flags(number, line)));
  endfunction

  // the scene of one table: points or speckle at a drawn level and noise
  task automatic draw_scene();
    int kind = $urandom_range(1, 0) ? SCENE_SPECKLE : SCENE_POINTS;
    int level = $urandom_range(3000, 500);
    int noise = $urandom_range(8, 0);
    int unsigned scene_seed = $urandom();
    string kind_name = "point";
    if (kind == SCENE_SPECKLE) kind_name = "speckle";
    hbf_model_scene_level(level, noise);
    hbf_model_scene(kind, scene_seed);
    $display("random: %s scene, seed %0d, level %0d, noise %0d", kind_name, scene_seed, level,
             noise);
  endtask

  task automatic test_random();
    hbf_tb_event_draw draw = new();
    hbf_tb_bench_draw bench = new();
    event_plan_t plans[64];
    event_plan_t previous[64];
    int read_errors[int];
    int tables = 2;
    int length = 0;
    int previous_length = 0;
    int frames = 0;

    if ($test$plusargs("long")) tables = 6;
    watchdog_cycles = 2_000_000 * tables;
    draw.max_samples = (GROUPS < 8) ? 320 : 512;
    randomize_bench(bench, 1'b1);
    prepare(40);
    dly_check_enable = 1'b1;

    for (int round = 0; round < tables; round++) begin
      previous = plans;
      previous_length = length;
      length = $urandom_range(6, 3);
      random_table(draw, length, plans);
      draw_scene();
      for (int entry = 0; entry < length; entry++) begin
        write_plan(entry, plans[entry]);
        $display("random: table %0d entry %0d %s", round, entry, plan_text(plans[entry]));
      end

      // The allocated event stays from the old table, and so do the rest of
      // its frame, so they run before the new table.
      if (round == 0) begin
        start_sequence(length);
      end else begin
        int tail = 1;
        drain();
        consume();
        swap_sequence(length);
        wait_waiting();
        while (tail < previous_length && !previous[tail].frame_first) tail++;
        fire_table(previous, 0, tail, previous_length, frames, read_errors, 1'b0);
      end
      fire_table(plans, 0, 2 * length, length, frames, read_errors, 1'b1);
      randomize_bench(bench, 1'b0);
    end
    settle();
    expect_clean(triggers.size() - 1);
    $display("random: %0d triggers, %0d with a read error", triggers.size(), read_errors.size());

    // planned error responses leave some read-back blocks out of the image
    if (angles_fired > 0) expect_compounded(1'b0);
  endtask

  // An error response on one block of a line the event writes. Reads happen
  // only for a compounding angle, so a write error is used otherwise.
  function automatic bit plan_axi_error(int number, int slot, event_plan_t plan,
                                        int read_error_count);
    int line = $urandom_range(plan.lines - 1, 0);
    int block = $urandom_range(2, 1);
    longint addr = longint'(FB_BASE) + longint'(slot) * longint'(SLOT_STRIDE) +
        longint'(plan.line_base + line) * longint'(LINE_STRIDE) + 64 * block;
    bit is_write = (plan.angle == 0) || read_error_count > 0 && $urandom_range(1, 0) == 1;
    $display("random: trigger %0d gets a %s error at 0x%010h", number, is_write ? "write" : "read",
             addr);
    if (is_write) u_dram.add_write_error(addr, addr + 64, frame_write_stamp, plan.angle);
    else u_dram.add_read_error(addr, addr + 64, frame_write_stamp, plan.angle);
    hbf_model_axi_error(number, is_write, addr);
    return !is_write;
  endfunction

  // AXI readies right after a core reset, allowing one cycle beyond the
  // second after reset for sampling; a_reset_quiet of the bus checker covers
  // every cycle of the reset itself
  task automatic watch_axi_reset();
    int after = 0;
    do @(posedge clk); while (rst_n);
    while (after < 8) begin
      @(posedge clk);
      if (rst_n) begin
        after++;
        if (after >= 3)
          check(m_axi_rready && m_axi_bready, $sformatf(
                "rready %0b bready %0b in cycle %0d after reset", m_axi_rready, m_axi_bready, after));
      end
    end
  endtask

  // AXI state at which a core reset is asserted
  typedef enum int {
    AT_WRITE_ADDRESS,
    AT_WRITE_DATA,
    AT_WRITE_RESPONSE,
    AT_READ_ADDRESS,
    AT_READ_DATA
  } reset_point_e;

  localparam int RESET_POINTS = 5;

  // each AFE domain reset alone in mid-event, short and long, then core
  // resets with bursts stopped at each point and a register access at the end
  task automatic test_resets();
    int unsigned value;
    int number;
    int short_cycles = 1;
    int long_cycles = 48;

    prepare();
    event_linear(0, ENGINES, 40000, 512);
    start_sequence(1);
    fire();
    for (int p = 0; p < int'(PORTS); p++) begin
      for (int length = 0; length < 2; length++) begin
        number = triggers.size() - 1;
        wait_rows(100 + 200 * length);
        reset_port(p, length ? long_cycles : short_cycles);

        // register access as the AFE reset ends
        u_axil.max_gap = 0;
        reg_read_raw(addr_of("TRIGGER_COUNT"), value);
        u_axil.max_gap = 3;
        check(value == number + 1, $sformatf("TRIGGER_COUNT %0d after port %0d reset", value, p));

        // a clean event, then the next one for the next reset
        fire();
        expect_lines(number, 0);
        fire();
        expect_lines(number + 1, 1);
      end
    end
    drain();
    compare_image();
    check_counters();
    expect_lines(triggers.size() - 1, 1);
    u_dram.latency_cycles = 400;

    // core resets with the DRAM bursts stopped at each point
    for (int point = 0; point < RESET_POINTS; point++) begin
      run_to_point(reset_point_e'(point));
      report(triggers.size() - 1);
      fork
        watch_axi_reset();
      join_none
      core_reset_access(point % 2 == 0, 5);
      event_after_reset();
    end
  endtask

  // The DRAM model stops the channel that follows the point, so that the
  // design cannot move past it before the reset.
  function automatic void hold_at(reset_point_e point);
    case (point)
      AT_WRITE_ADDRESS: u_dram.w_beat_budget = 0;
      AT_WRITE_DATA: u_dram.w_beat_budget = 2;
      AT_WRITE_RESPONSE: u_dram.b_hold = 1'b1;
      AT_READ_ADDRESS: u_dram.r_beat_budget = 0;
      default: u_dram.r_beat_budget = 2;
    endcase
  endfunction

  function automatic bit at_point(reset_point_e point);
    case (point)
      AT_WRITE_ADDRESS: return u_dram.aw_q.size() > 0 && u_dram.w_q.size() == 0;
      AT_WRITE_DATA: return u_dram.aw_q.size() > 0 && u_dram.w_q.size() == 2;
      AT_WRITE_RESPONSE: return u_dram.b_q.size() > 1 && u_dram.b_q[0].due < u_dram.cycle;
      AT_READ_ADDRESS: return u_dram.r_q.size() > 0 && u_dram.r_q[0].due < u_dram.cycle;
      default: return u_dram.r_q.size() > 0 && u_dram.r_q[0].beat == 2;
    endcase
  endfunction

  // Two angles of one frame, swapped in behind the running table, so that
  // the trigger after the allocated event writes and the one after it reads.
  task automatic run_to_point(reset_point_e point);
    bit reads = point == AT_READ_ADDRESS || point == AT_READ_DATA;
    int waited = 0;
    int awvalid_cycles = 0;
    int wvalid_cycles = 0;
    hbf_model_expect_clear();
    u_dram.forget_writes();

    // the frames of the AFE resets filled the descriptor ring
    consume();
    for (int angle = 0; angle < 2; angle++) begin
      linear_fields(ENGINES, 40000, 256);
      set_field("angle", angle);
      set_field("angles", 2);
      set_field("frame_first", angle == 0);
      set_field("frame_last", angle == 1);
      write_current(angle);
    end
    swap_sequence(2);
    wait_waiting();
    hold_at(point);
    fire();
    fire();
    if (reads) fire();
    while (!at_point(point) && waited < 60000) begin
      @(posedge clk);
      waited++;
      if (m_axi_awvalid) awvalid_cycles++;
      if (m_axi_wvalid) wvalid_cycles++;
    end
    $display("resets: %s, %0d write addresses, %0d write beats, %0d responses, %0d reads held",
             point.name(), u_dram.aw_q.size(), u_dram.w_q.size(), u_dram.b_q.size(),
             u_dram.r_q.size());
    $display("resets: awvalid high in %0d and wvalid in %0d of %0d cycles", awvalid_cycles,
             wvalid_cycles, waited);
    check(at_point(point), $sformatf("resets: %s not reached in %0d cycles", point.name(), waited));
  endtask

  // Core reset with a register access at its end, a read of ID held through
  // the reset or a write presented with the release. Either is accepted at
  // the second edge that samples rst_n high.
  task automatic core_reset_access(bit held, int cycles);
    int unsigned value;
    int unsigned mask_value = 32'h0000_0155;
    logic [31:0] data;
    logic [1:0] resp;
    int edges = 0;
    @(posedge clk);
    rst_n <= 1'b0;
    u_axil.drop();
    repeat (cycles) @(posedge clk);
    if (held) begin
      u_axil.araddr  <= AXIL_ADDR_W'(addr_of("ID"));
      u_axil.arprot  <= 3'b000;
      u_axil.arvalid <= 1'b1;
      @(posedge clk);
    end
    hbf_model_core_reset();
    reset_contexts(triggers.size());
    rst_n <= 1'b1;
    u_axil.max_gap = 0;
    fork
      begin
        if (held) u_axil.read(AXIL_ADDR_W'(addr_of("ID")), data, resp);
        else u_axil.write(AXIL_ADDR_W'(addr_of("IRQ_MASK")), mask_value, resp);
      end
      begin
        do begin
          @(posedge clk);
          edges++;
        end while (edges < 16 && !(held ? s_axil_arvalid && s_axil_arready :
                                   s_axil_awvalid && s_axil_awready));
      end
    join
    u_axil.max_gap = 3;
    check(edges == 2, $sformatf("resets: %s after the core reset accepted at edge %0d, not 2",
                                held ? "read" : "write", edges));
    check(resp == 2'b00, $sformatf("resets: response %0d in the first cycle after reset", resp));
    if (held) begin
      check(data == HBF_ID_VALUE, $sformatf("resets: ID 0x%08h after reset", data));
    end else begin
      hbf_model_reg_write(addr_of("IRQ_MASK"), mask_value);
      reg_read(addr_of("IRQ_MASK"), value);
    end
    reg_read(addr_of("TRIGGER_COUNT"), value);
    reg_read(addr_of("FRAME_COUNT"), value);
  endtask

  // Nothing of the abandoned bursts may arrive later, and the next events
  // run clean from freshly written tables.
  task automatic event_after_reset();
    hbf_model_expect_clear();
    u_dram.forget_writes();
    prepare();
    event_linear(0, ENGINES, 40000, 256);
    start_sequence(1);
    fire();
    fire();
    settle();
    expect_lines(triggers.size() - 2, 1);
    expect_lines(triggers.size() - 1, 1);
  endtask

  // plane waves at f-number 0.5, where elements enter the aperture fastest
  task automatic test_fnum05_plane();
    int angles[3] = '{-12, 0, 12};
    prepare();
    for (int entry = 0; entry < 3; entry++) begin
      hbf_tb_sw_event_default();
      set_field("lines", ENGINES);
      set_field("samples", (GROUPS < 8) ? 512 : 1536);
      set_field("fnum", 16);
      set_field("dir_cos", 4096);
      set_field("tx_mode", int'(TX_PLANE));
      set_field("tx_angle", angles[entry] * STEER_PER_DEGREE);
      set_field("steer0", angles[entry] * STEER_PER_DEGREE / 2);
      set_field("line_pos0", 4 * 256);
      set_field("line_pos_step", ((connected_elements(0) - 8) * 256) / (ENGINES - 1));
      write_current(entry);
    end
    start_sequence(3);
    dly_check_enable = 1'b1;
    for (int t = 0; t < 6; t++) begin
      fire(0, (t > 0) ? hbf_model_event_rows(t - 1) + 4 : -1);
      if (t > 0) expect_lines(t - 1, 1);
    end
    settle();
    expect_lines(5, 1);
  endtask

  // The convex line of the readiness rule's entry case, whose directivity
  // edge sweeps several elements per depth step near depth 39, on a probe 3
  // of 0.3 mm pitch and 60 mm radius. At the reduced size the line is
  // mirrored onto the connected elements. Each trigger leaves the event
  // before it time to finish, so no data end is known while a line runs and
  // only the readiness bound keeps the ring ahead of the windows.
  task automatic test_entry_step();
    int usable = connected_elements(int'(PROBE_CONVEX));
    bit mirrored = usable < 128;
    int samples = 256;
    hbf_tb_sw_probe(3, int'(PROBE_CONVEX), 128, 0.3, 60.0);
    prepare();
    hbf_tb_sw_tables(4);
    u_axil.max_gap = 0;
    apply_writes();
    u_axil.max_gap = 3;
    hbf_tb_sw_event_default();
    set_field("probe", 3);
    set_field("lines", ENGINES);
    set_field("samples", samples);
    set_field("fs_khz", 40000);
    set_field("fnum", 16);
    set_field("dir_cos", 0);
    set_field("tx_mode", int'(TX_PLANE));
    set_field("tx_angle", 0);
    set_field("line_pos0", mirrored ? usable * 256 - 128 : 16256);
    set_field("steer0", mirrored ? -2564 : 2564);
    write_current(0);
    start_sequence(1);
    dly_check_enable = 1'b1;
    for (int t = 0; t < 3; t++) begin
      fire(0, (t > 0) ? hbf_model_event_rows(t - 1) + samples : -1);
      if (t > 0) expect_lines(t - 1, 1);
    end
    settle();
    expect_lines(2, 1);
  endtask

  // A port stops for ten sample periods at 40 MS/s, longer than the event's
  // loss timeout but shorter than that of the 10 MS/s event before it.
  task automatic test_dropout_40();
    int rate[4] = '{10000, 40000, 20000, 40000};
    int port = PORTS - 1;
    prepare();
    for (int entry = 0; entry < 4; entry++)
      event_linear(entry, (rate[entry] > 20000) ? ENGINES : 2 * ENGINES, rate[entry], 1024);
    start_sequence(4);
    dly_check_enable = 1'b1;
    for (int t = 0; t < 8; t++) begin
      fire();
      if (t > 0) expect_lines(t - 1, t != 2);
      if (t == 1 || t == 7) begin
        wait_rows(300);
        stop_port(port);
        repeat (10) @(posedge adc_clk);
        u_adc.start_port(port);
      end
    end
    settle();
    expect_lines(7, 0);
  endtask

  // prepared probes and a wide linear probe 3 of 0.6 mm pitch, for spans
  task automatic prepare_wide(int elements);
    hbf_tb_sw_probe(3, int'(PROBE_LINEAR), elements, 0.6, 0.0);
    prepare();
    hbf_tb_sw_tables(4);
    u_axil.max_gap = 0;
    apply_writes();
    u_axil.max_gap = 3;
  endtask

  // two lines at the ends of probe 3 under a steered plane wave
  task automatic span_fields(int elements, int tx_angle, int samples);
    hbf_tb_sw_event_default();
    set_field("probe", 3);
    set_field("lines", 2);
    set_field("samples", samples);
    set_field("fnum", 16);
    set_field("sound_mps", 1250);
    set_field("tx_mode", int'(TX_PLANE));
    set_field("tx_angle", tx_angle);
    set_field("line_pos0", 256);
    set_field("line_pos_step", (elements - 3) * 256);
  endtask

  // model span of shadow entry 0 for a transmit angle
  task automatic span_of(int elements, int tx_angle, int samples, output int span);
    span_fields(elements, tx_angle, samples);
    write_current(0);
    apply_writes();
    span = hbf_model_event_span(0);
  endtask

  // smallest transmit angle whose span reaches a number of rows
  task automatic angle_for_span(int elements, int samples, int rows, output int angle,
                                output int span);
    int low = 0;
    int high = 20000;
    while (high - low > 1) begin
      int middle = (low + high) / 2;
      span_of(elements, middle, samples, span);
      if (span >= rows) high = middle;
      else low = middle;
    end
    angle = high;
    span_of(elements, angle, samples, span);
    $display("span: angle %0d gives %0d rows against %0d", angle, span, rows);
  endtask

  task automatic start_sequence(int length);
    hbf_tb_sw_start(length, IRQ_ALL);
    apply_writes();
    wait_swap(length);
    wait_waiting();
  endtask

  task automatic swap_sequence(int length);
    hbf_tb_sw_swap(length);
    apply_writes();
    wait_swap(length);
  endtask

  task automatic expect_swap(int length, int accepted, int index, int reason);
    int unsigned value;
    int unsigned model_index;
    int unsigned model_reason;
    int result;
    swap_sequence(length);
    result = hbf_model_swap_result(model_index, model_reason);
    check(result == accepted, $sformatf("span: model result %0d, expected %0d", result, accepted));
    if (!accepted)
      check(model_index == index && model_reason == reason, $sformatf(
            "span: model refuses entry %0d reason %0d, expected %0d and %0d", model_index,
            model_reason, index, reason));
    reg_read(CHECK_SPAN_ADDR, value);

    // event-table writes are refused until the accepted table is in effect
    if (result == 1) begin
      do reg_read_raw(addr_of("SWAP_STATUS"), value); while ((value & SWAP_PENDING) != 0);
    end
  endtask

  localparam int REASON_SPAN = 10;
  localparam int REASON_LAG = 11;

  // The delay-span rule accepts a bound of exactly 2,048 rows and refuses
  // one just above, also when the bad entry sits between two good ones. The
  // probe keeps its width of 76.8 mm with fewer elements at the reduced size,
  // where the engine-lag rule refuses the event at 2,048 rows because the
  // 1,008-row ring cannot hold it.
  task automatic test_span_limit();
    int accept_angle;
    int refuse_angle;
    int span;
    int lag;
    int room;
    int code;
    int samples = 3072;
    int elements = (CHANNELS < 128) ? CHANNELS : 128;
    int want = (CHANNELS < 128) ? REASON_LAG : 0;

    hbf_tb_sw_probe(3, int'(PROBE_LINEAR), elements, 0.6 * 128 / elements, 0.0);
    prepare();
    hbf_tb_sw_tables(4);
    u_axil.max_gap = 0;
    apply_writes();
    u_axil.max_gap = 3;
    angle_for_span(elements, samples, 2048, accept_angle, span);
    check(span == 2048, $sformatf("span: no angle gives 2048 rows, nearest %0d", span));
    angle_for_span(elements, samples, 2049, refuse_angle, span);
    check(span > 2048 && span <= 2052, $sformatf("span: just above the limit is %0d", span));

    span_fields(elements, accept_angle, samples);
    write_current(0);
    apply_writes();
    code = hbf_model_event_check(0, lag, room);
    $display("span: 2048 rows, lag %0d of %0d, code %0d", lag, room, code);
    check(code == want, $sformatf("span: code %0d at 2048 rows, expected %0d", code, want));
    expect_swap(1, code == 0, 0, code);

    span_fields(elements, refuse_angle, samples);
    write_current(0);
    expect_swap(1, 0, 0, REASON_SPAN);

    event_linear(0, ENGINES, 40000, 512);
    span_fields(elements, refuse_angle, samples);
    write_current(1);
    event_linear(2, ENGINES, 20000, 512);
    expect_swap(3, 0, 1, REASON_SPAN);
  endtask

  // three steered lines on probe 3 under a plane wave; the aperture of the
  // last line slides off the final element at depth after it stops growing
  task automatic moving_span_fields(int fs_khz, int samples);
    hbf_tb_sw_event_default();
    set_field("probe", 3);
    set_field("lines", 3);
    set_field("samples", samples);
    set_field("fs_khz", fs_khz);
    set_field("fnum", 29);
    set_field("tx_mode", int'(TX_PLANE));
    set_field("tx_angle", -14901);
    set_field("line_pos0", 10954);
    set_field("line_pos_step", -3718);
    set_field("steer0", 3185);
    set_field("steer_step", -3665);
  endtask

  // The checker refuses the moving-aperture event at 39,727 kHz, where its
  // span is 2,073 rows, and at 35,000 kHz, where an engine would fall
  // further behind the ring, and accepts it at 38,414 kHz, the highest rate
  // whose lag fits. The accepted event runs with no overrun flag in its line
  // headers.
  task automatic test_span_moving();
    prepare_wide(128);
    moving_span_fields(39727, 16384);
    write_current(0);
    expect_swap(1, 0, 0, REASON_SPAN);
    moving_span_fields(35000, 16384);
    write_current(0);
    expect_swap(1, 0, 0, REASON_LAG);
    moving_span_fields(38414, 16384);
    write_current(0);
    start_sequence(1);
    dly_check_enable = 1'b1;
    fire();
    settle();
    expect_lines(0, 1);
  endtask

  // The limited aperture of line 2 reaches element 0 at depth 9,614. Ending
  // the event at 10,240 samples keeps that depth. The highest rate that the
  // model's rules accept and the lowest that they refuse are found by
  // bisection, the refused rate goes to the checker and the accepted event
  // runs with no overrun flag.
  task automatic test_aperture_limit();
    int samples = 10240;
    int low = 30000;
    int high = 40000;
    int lag;
    int room;
    int code;

    prepare_wide(128);
    moving_span_fields(low, samples);
    write_current(0);
    apply_writes();
    code = hbf_model_event_check(0, lag, room);
    check(code == 0, $sformatf("aperture_limit: refused with code %0d at %0d kHz", code, low));
    while (high - low > 1) begin
      int middle = (low + high) / 2;
      moving_span_fields(middle, samples);
      write_current(0);
      apply_writes();
      if (hbf_model_event_check(0, lag, room) == 0) low = middle;
      else high = middle;
    end
    moving_span_fields(high, samples);
    write_current(0);
    apply_writes();
    code = hbf_model_event_check(0, lag, room);
    $display("aperture_limit: accepted up to %0d kHz, %0d kHz gives code %0d, span %0d, lag %0d of %0d",
             low, high, code, hbf_model_event_span(0), lag, room);
    expect_swap(1, 0, 0, code);
    moving_span_fields(low, samples);
    write_current(0);
    start_sequence(1);
    dly_check_enable = 1'b1;
    fire();
    settle();
    expect_lines(0, 1);
  endtask

  // an event whose span is the checker's limit of 2,048 rows, back to back
  task automatic test_ring_span();
    int elements = (CHANNELS < 128) ? CHANNELS : 128;
    int rows = 2048;
    int angle;
    int span;
    int samples = 3072;
    if ($value$plusargs("span_rows=%d", rows)) $display("span: %0d rows from the command line", rows);

    prepare_wide(elements);
    angle_for_span(elements, samples, rows, angle, span);
    check(span == rows, $sformatf("span: no angle gives %0d rows, nearest %0d", rows, span));
    span_fields(elements, angle, samples);
    write_current(0);
    start_sequence(1);
    dly_check_enable = 1'b1;
    for (int t = 0; t < 3; t++) begin
      fire(0, (t > 0) ? hbf_model_event_rows(t - 1) + 4 : -1);
      if (t > 0) expect_lines(t - 1, 1);
    end
    settle();
    expect_lines(2, 1);
  endtask

  // one event of the skip table, lines across the middle of the array
  function automatic event_plan_t skip_plan(int probe, int tx_mode, int lines, int fs_khz,
                                            int samples);
    event_plan_t plan = '{default: 0};
    int usable = connected_elements(probe);
    plan.probe = probe;
    plan.tx_mode = tx_mode;
    plan.lines = lines;
    plan.samples = samples;
    plan.fs_khz = fs_khz;
    plan.sound_mps = 1540;
    plan.fnum = 48;
    plan.dir_cos = 16384;
    plan.decim = 1;
    plan.iq_taps = 1;
    plan.rf_shift = 12;
    plan.iq_shift = 17;
    plan.centre_khz = fs_khz / 8;
    plan.nco_step = nco_for(plan.centre_khz, fs_khz);
    plan.angles = 1;
    plan.frame_first = 1;
    plan.frame_last = 1;
    if (probe == int'(PROBE_PHASED)) begin
      plan.line_pos0 = (usable - 1) * 128;
      plan.steer0 = steer_units(-200);
      plan.steer_step = (lines > 1) ? steer_units(400 / (lines - 1)) : 0;
    end else begin
      plan.line_pos0 = sized_element(24) * 256;
      plan.line_pos_step = (lines > 1) ? (sized_element(80) * 256) / (lines - 1) : 0;
    end
    plan.tx_origin_x = element_x(probe, real'(usable - 1) / 2.0);
    plan.tx_source_x = plan.tx_origin_x;
    if (tx_mode == int'(TX_FOCUSED)) plan.tx_source_z = 20 * UNITS_PER_MM;
    return plan;
  endfunction

  // Four frames: a compound set of three angles, a single focused event, a
  // compound set of two angles on the phased probe and four short events of
  // one line per engine. The compound sets have four lines per engine and
  // keep the output unit busy, and the short events follow each other faster
  // than the first seeds of the next are ready.
  function automatic void skip_table(output event_plan_t plans[64]);
    event_plan_t first;
    first = skip_plan(int'(PROBE_LINEAR), int'(TX_PLANE), 4 * ENGINES, 10000, 48);
    for (int angle = 0; angle < 3; angle++) begin
      plans[angle] = compound_angle(first, angle, 3);
      plans[angle].frame_first = angle == 0;
      plans[angle].frame_last = angle == 2;
    end
    plans[3] = skip_plan(int'(PROBE_LINEAR), int'(TX_FOCUSED), ENGINES, 40000, 96);
    plans[3].line_base = 32;
    first = skip_plan(int'(PROBE_PHASED), int'(TX_PLANE), 4 * ENGINES, 10000, 32);
    for (int angle = 0; angle < 2; angle++) begin
      plans[4+angle] = compound_angle(first, angle, 2);
      plans[4+angle].frame_first = angle == 0;
      plans[4+angle].frame_last = angle == 1;
      plans[4+angle].line_base = 64;
    end
    for (int entry = 6; entry < SKIP_ENTRIES; entry++) begin
      if (ENGINES < 8) plans[entry] = skip_lagging_plan();
      else plans[entry] = skip_plan(int'(PROBE_LINEAR), int'(TX_FOCUSED), ENGINES, 40000, 16);
      plans[entry].frame_first = entry == 6;
      plans[entry].frame_last = entry == SKIP_ENTRIES - 1;
      plans[entry].line_base = 96 + 8 * (entry - 6);
    end
  endfunction

  // At two engines the short events of one line per engine are prepared
  // about as fast as their triggers come, so the last frame of the reduced
  // table has lines that outpace the engines instead. Two lines per engine
  // at 20 MS/s near element 5, off the axis of a transmit focused in front
  // of the array centre, read fewer rows than the engines take sample
  // periods, so triggers a few rows after those rows fall behind.
  function automatic event_plan_t skip_lagging_plan();
    event_plan_t plan = skip_plan(int'(PROBE_LINEAR), int'(TX_FOCUSED), 2 * ENGINES, 20000, 256);
    plan.fnum = 128;
    plan.line_pos0 = 5 * 256;
    plan.line_pos_step = 2 * 256;
    plan.tx_origin_x = 0;
    plan.tx_source_x = 0;
    return plan;
  endfunction

  // Triggers follow the rows of the event before by a few rows, and never
  // by less than 32, whether or not a context waits. The first half runs at
  // 200 cycles of DRAM latency and the second at 1,500 cycles with
  // write-ready and response throttling, where contexts stay allocated in
  // the output unit. The context probe judges every trigger against the rule
  // and the model runs the skips it saw.
  task automatic test_skip();
    event_plan_t plans[64];
    int per_phase = 2 * SKIP_ENTRIES;
    int outcomes[3] = '{0, 0, 0};
    watchdog_cycles = 4_000_000;
    skips_expected = 1'b1;
    backstop_allowed = 1'b1;
    prepare(40);
    skip_table(plans);
    for (int entry = 0; entry < SKIP_ENTRIES; entry++) begin
      write_plan(entry, plans[entry]);
      $display("skip: entry %0d %s", entry, plan_text(plans[entry]));
    end
    start_sequence(SKIP_ENTRIES);
    dly_check_enable = 1'b1;
    for (int phase = 0; phase < 2; phase++) begin
      u_dram.latency_cycles = phase ? 1500 : 200;
      u_dram.wready_low_pct = phase ? 60 : 0;
      u_dram.bvalid_low_pct = phase ? 40 : 0;
      for (int i = 0; i < per_phase; i++) begin
        int number = triggers.size();
        fire_plan(plans[number%SKIP_ENTRIES], 8, 1'b1);
        if (number > 0 && trigger_outcome[number-1] == OUTCOME_BOUND) expect_lines(number - 1, 1);
      end
    end
    settle();
    foreach (trigger_outcome[t]) outcomes[int'(trigger_outcome[t])]++;
    $display("skip: %0d triggers bound, %0d skipped with a context, %0d found no context",
             outcomes[0], outcomes[1], outcomes[2]);
    check(outcomes[1] > 0, "skip: no trigger was skipped with a context");
    check(outcomes[2] > 0, "skip: no trigger found every context allocated");
  endtask

  // Lines far off the axis of a focused transmit read fewer rows than they
  // have samples, so triggers a few rows after those rows outpace the
  // engines. The lines sit near element 5 at both sizes, because lines
  // nearer the middle of the full array read about as many rows as samples.
  // Eight such triggers are followed by eight at the least spacing of the
  // trigger rule. The context probe judges every trigger and the model runs
  // the skips it saw.
  task automatic test_engine_lag();
    localparam int FAST = 8;
    localparam int NORMAL = 8;
    int skips[2] = '{0, 0};
    int rows;
    int spacing;
    int unsigned value;
    watchdog_cycles = 3_000_000;
    skips_expected = 1'b1;
    prepare(40);
    hbf_tb_sw_event_default();
    set_field("lines", sized_lines(4));
    set_field("samples", 384);
    set_field("fnum", 128);
    set_field("line_pos0", 5 * 256);
    set_field("line_pos_step", 2 * 256);
    write_current(0);
    start(1);
    dly_check_enable = 1'b1;

    fire();
    rows = hbf_model_event_rows(0);
    spacing = hbf_model_event_spacing(0);
    $display("engine_lag: %0d rows, least spacing %0d", rows, spacing);
    check(rows + 4 + 32 < spacing, $sformatf(
          "engine_lag: %0d rows against a spacing of %0d, so the engines are not outpaced", rows,
          spacing));

    // triggers faster than the engines, then at the rule's spacing
    for (int phase = 0; phase < 2; phase++) begin
      for (int i = 0; i < (phase ? NORMAL : FAST); i++) begin
        int number = triggers.size();
        if (phase == 0) fire(0, rows + 4, 1'b1);
        else fire();
        if (trigger_outcome[number-1] == OUTCOME_BOUND) expect_lines(number - 1, 1);
      end
    end
    settle();
    expect_lines(triggers.size() - 1, 1);
    for (int number = 1; number < triggers.size(); number++)
      if (trigger_outcome[number] != OUTCOME_BOUND) skips[number > FAST]++;
    $display("engine_lag: %0d skipped while outpaced, %0d after", skips[0], skips[1]);
    check(skips[0] > 0, "engine_lag: no trigger was skipped while the engines were outpaced");
    for (int number = triggers.size() - NORMAL / 2; number < triggers.size(); number++)
      check(trigger_outcome[number] == OUTCOME_BOUND, $sformatf(
            "engine_lag: trigger %0d skipped at the rule's spacing", number));

    // the skips are latched in STATUS and raise the interrupt
    reg_read(addr_of("STATUS"), value);
    check((value & STATUS_SKIPPED) != 0, $sformatf("engine_lag: STATUS 0x%08h", value));
    check(irq == 1'b1 && hbf_model_irq() == 1, "engine_lag: irq low with STATUS.SKIPPED set");
    reg_write(addr_of("STATUS"), IRQ_ALL);
    repeat (2) @(posedge clk);
    check(irq == 1'b0 && hbf_model_irq() == 0, "engine_lag: irq high after STATUS was cleared");
  endtask

  // random_N runs seed N whatever +seed says, so that CI runs several seeds
  task automatic run_seq_test(string name, output bit found);
    found = 1'b1;
    if (name.len() > 7 && name.substr(0, 6) == "random_") begin
      int unsigned random_seed = name.substr(7, name.len() - 1).atoi();
      void'($urandom(random_seed));
      $display("random: seed %0d", random_seed);
      test_random();
      return;
    end
    case (name)
      "mixed64": test_mixed64();
      "skip": test_skip();
      "engine_lag": test_engine_lag();
      "random": test_random();
      "resets": test_resets();
      "fnum05_plane": test_fnum05_plane();
      "entry_step": test_entry_step();
      "dropout_40": test_dropout_40();
      "span_limit": test_span_limit();
      "ring_span": test_ring_span();
      "span_moving": test_span_moving();
      "aperture_limit": test_aperture_limit();
      "probe_change": test_probe_change();
      default: found = 1'b0;
    endcase
  endtask
