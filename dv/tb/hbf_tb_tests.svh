  import "DPI-C" function int unsigned hbf_tb_sw_addr(string name);

  localparam longint unsigned FB_BASE = 64'h10_0000_0000;
  localparam longint unsigned DESC_BASE = 64'h0f_0000_0000;
  localparam int unsigned SLOT_STRIDE = 32'h1000_0000;
  localparam int unsigned LINE_STRIDE = 32'h0002_0000;
  localparam int unsigned IRQ_ALL = 32'h0000_07ff;
  localparam int unsigned CTX_WAITING = 32'h0020_0000;
  localparam int unsigned CTX_PENDING = 32'h0040_0000;
  localparam int unsigned SWAP_CHECKING = 32'h1;
  localparam int unsigned SWAP_PENDING = 32'h2;
  localparam int unsigned HBF_ID_VALUE = 32'h4842_4600;
  localparam int STEER_PER_DEGREE = 286;
  localparam int SPAN_WALK_CYCLES = 1100 + 300 * 32 + 26 * 32 * (64 + 37 + 2 * 32);

  // rows of margin between an event's last row and the next trigger
  int gap_margin = 48;
  int fb_slots = 16;

  function automatic int unsigned addr_of(string name);
    int unsigned addr = hbf_tb_sw_addr(name);
    if (addr == 32'hffff) $fatal(1, "no register %s", name);
    return addr;
  endfunction

  // gather window for a port skew, from the front end's configuration limits
  function automatic int gather_for_skew(real skew_ns);
    return int'($ceil(skew_ns / CLK_PERIOD_NS)) + 1 + SYNC_STAGES + 4;
  endfunction

  // line counts and element positions written for the full size, scaled to
  // the engines and channels of the build so that the load per engine and the
  // place of a line in the array stay the same
  function automatic int sized_lines(int lines);
    return (lines * int'(ENGINES) + 7) / 8;
  endfunction

  function automatic int sized_element(int element);
    return element * int'(CHANNELS) / 128;
  endfunction

  task automatic set_field(string field, int value);
    if (hbf_tb_sw_event_set(field, value) == 0) $fatal(1, "no event field %s", field);
  endtask

  // probe 0 linear, probe 1 convex, probe 2 phased
  task automatic prepare(int slots = 16);
    int gap;
    fb_slots = slots;
    hbf_tb_sw_probe(0, int'(PROBE_LINEAR), 128, 0.3, 0.0);
    hbf_tb_sw_probe(1, int'(PROBE_CONVEX), 128, 0.4, 50.0);
    hbf_tb_sw_probe(2, int'(PROBE_PHASED), 64, 0.2, 0.0);
    hbf_tb_sw_tables(3);
    hbf_tb_sw_frames(FB_BASE, SLOT_STRIDE, LINE_STRIDE, slots, DESC_BASE);

    // The two thousand table writes go back to back to save run time. Every
    // other access keeps its random gaps.
    gap = u_axil.max_gap;
    u_axil.max_gap = 0;
    apply_writes();
    u_axil.max_gap = gap;
  endtask

  // lines spread evenly over the middle of the linear array
  task automatic event_linear(int entry, int lines, int fs_khz, int samples);
    linear_fields(lines, fs_khz, samples);
    hbf_tb_sw_event_write(entry);
  endtask

  task automatic linear_fields(int lines, int fs_khz, int samples);
    hbf_tb_sw_event_default();
    set_field("lines", lines);
    set_field("fs_khz", fs_khz);
    set_field("samples", samples);
    if (lines > 1) begin
      set_field("line_pos0", sized_element(24) * 256);
      set_field("line_pos_step", (sized_element(80) * 256) / (lines - 1));
    end else begin
      set_field("line_pos0", sized_element(127) * 128);
    end
  endtask

  task automatic write_current(int entry);
    hbf_tb_sw_event_write(entry);
  endtask

  // The status bits move with the design's timing, so the poll reads them
  // raw and the outcome is compared with the model once it is posted. The
  // bound is the first walk plus the delay-span walk of an entry of 32 lines
  // and 16,384 samples for every entry.
  task automatic wait_swap(int length = 64);
    int unsigned status;
    int unsigned index;
    int unsigned reason;
    int result;
    longint limit = cycle + 3 * length + 8 + longint'(length) * SPAN_WALK_CYCLES;
    repeat (3 * length + 8) @(posedge clk);
    do begin
      reg_read_raw(addr_of("SWAP_STATUS"), status);
      if (cycle > limit) $fatal(1, "swap: no result, status 0x%08h", status);
    end while ((status & SWAP_CHECKING) != 0 || ((status >> 4) & 3) == 0);
    result = hbf_model_swap_result(index, reason);
    check(((status >> 4) & 3) == ((result == 1) ? 1 : 2), $sformatf(
          "swap: status 0x%08h, model result %0d", status, result));
    if (result == 0)
      check(((status >> 8) & 63) == index && ((status >> 16) & 15) == reason, $sformatf(
            "swap refused: status 0x%08h, model index %0d reason %0d", status, index, reason));
  endtask

  // a context is allocated and waits for its trigger
  task automatic wait_waiting();
    int unsigned state;
    int polls = 0;
    do begin
      reg_read_raw(addr_of("CTX_STATE"), state);
      polls++;
      if (polls > 500) $fatal(1, "no context waits for a trigger, state 0x%08h", state);
    end while ((state & CTX_WAITING) == 0);
  endtask

  task automatic start(int length);
    hbf_tb_sw_start(length, IRQ_ALL);
    apply_writes();
    wait_swap(length);
    wait_waiting();
  endtask

  // Fire the next trigger once the previous event has every row it reads
  // and its engine time has passed, at the sample rate of the event it will
  // run. Unless outpaced is set, the trigger also waits for the cycle at
  // which the model's hold-off binds it with no delay, which keeps both
  // rules of the trigger spacing.
  task automatic fire(int unsigned missing = 0, int spacing = -1, bit outpaced = 1'b0,
                      int unsigned flags = 0);
    int number = triggers.size();
    int fs_khz = hbf_model_event_fs_khz(number);
    if (number > 0) begin
      int last = number - 1;
      longint ready_edge;
      if (spacing < 0) begin
        spacing = hbf_model_event_rows(last) + gap_margin;
        if (spacing < hbf_model_event_spacing(last)) spacing = hbf_model_event_spacing(last);
      end
      if (spacing < 32) spacing = 32;
      ready_edge = triggers[last].mark + longint'(spacing) - 2;
      while (u_adc.edge_count < ready_edge) @(posedge adc_clk);
    end
    if (fs_khz > 0 && u_adc.period_ns != 1.0e6 / real'(fs_khz)) begin
      u_adc.set_rate(fs_khz);
      repeat (34) @(posedge adc_clk);
    end
    if (!outpaced) begin
      longint ready = hbf_model_trigger_ready(number);
      while (clk_edge_after($realtime) < ready) @(posedge clk);
    end
    trigger(2, missing, flags);
  endtask

  // the last trigger has passed the FIFOs and the gather window
  task automatic wait_bound();
    repeat (8) @(posedge adc_clk);
    repeat (64) @(posedge clk);
  endtask

  // software takes every descriptor written so far
  task automatic consume();
    int unsigned index;
    reg_read(addr_of("DESC_WRITE_INDEX"), index);
    reg_write(addr_of("DESC_READ_INDEX"), index & 63);
  endtask

  task automatic settle();
    drain();
    compare_image();
    check_counters();
  endtask

  // The model keeps line results for four later triggers only, so a check
  // made later would see no flags at all. A line that may end before a port
  // loss reaches its context can go either way, so an expected flag may
  // also be one that the model leaves open.
  function automatic void expect_lines(int number, int valid);
    if (trigger_outcome.exists(number) && trigger_outcome[number] != OUTCOME_BOUND) begin
      fail($sformatf("trigger %0d: skipped, so its lines never ran", number));
      return;
    end
    check(hbf_model_event_lines(number) == 0 || hbf_model_line_length(number, 0) > 0, $sformatf(
          "trigger %0d: line results no longer kept by the model", number));
    for (int line = 0; line < hbf_model_event_lines(number); line++) begin
      int unsigned flags = hbf_model_line_flags(number, line);
      int unsigned open = hbf_model_line_flags_open(number, line);
      if (valid)
        check(flags == 0, $sformatf("trigger %0d line %0d: model flags 0x%0h", number, line, flags));
      else
        check(flags != 0 || open != 0, $sformatf(
              "trigger %0d line %0d: model expects no flag", number, line));
    end
  endfunction

  // Only the skip test expects skipped triggers. Every other test spaces its
  // triggers so that none should be skipped, and a skip there is an error
  // even where the rule allows it.
  bit skips_expected;

  task automatic check_counters();
    int unsigned value;
    reg_read(addr_of("SKIP_COUNT"), value);
    if (skips_expected) check(value > 0 && value == skips_seen, $sformatf(
          "SKIP_COUNT %0d, the context probe saw %0d skips", value, skips_seen));
    else check(value == 0, $sformatf("%0d triggers skipped", value));
    reg_read(addr_of("DROP_COUNT"), value);
    check(value == hbf_model_frames_dropped(), $sformatf(
          "DROP_COUNT %0d, model %0d", value, hbf_model_frames_dropped()));
    reg_read(addr_of("FRAME_COUNT"), value);
    check(value == hbf_model_descriptors_written(), $sformatf(
          "FRAME_COUNT %0d, model %0d", value, hbf_model_descriptors_written()));
  endtask

  // port stops mid-event; its channels read zero from the next row on
  task automatic stop_port(int port);
    int number = triggers.size() - 1;
    u_adc.stop_port(port);
    repeat (2) @(posedge adc_clk);
    hbf_model_port_lost(number, port, int'(u_adc.port_edge[port] + 1 - triggers[number].mark));
  endtask

  task automatic wait_rows(int rows);
    longint ready_edge = triggers[triggers.size()-1].mark + longint'(rows);
    while (u_adc.edge_count < ready_edge) @(posedge adc_clk);
  endtask

  // The reset is asserted at the falling edge after the next one, and the
  // first rising edge that sees it takes no sample.
  task automatic reset_port(int port, int frame_cycles);
    int number = triggers.size() - 1;
    int row;
    @(negedge afe_clk[port]);
    row = int'(u_adc.edge_count + 2 - triggers[number].mark);
    port_reset_request[port] = frame_cycles;
    wait (port_reset_request[port] == 0);
    hbf_model_port_lost(number, port, row);
  endtask

  // tests

  task automatic test_smoke();
    int unsigned value;
    reg_read(addr_of("ID"), value);
    check(value == HBF_ID_VALUE, $sformatf("ID 0x%08h", value));
    reg_read(addr_of("VERSION"), value);
    reg_read(addr_of("CONFIG"), value);
    reg_write(32'h0ffc, 32'h1234_5678);
    reg_read(32'h0ffc, value);

    prepare();
    event_linear(0, 1, 40000, 1024);
    start(1);
    dly_check_enable = 1'b1;
    dly_accuracy_enable = 1'b1;
    fire();
    settle();
    expect_lines(0, 1);
  endtask

  task automatic test_lines(int lines, int fs_khz, int samples);
    prepare();
    event_linear(0, lines, fs_khz, samples);
    start(1);
    dly_check_enable = 1'b1;
    fire();
    fire();
    settle();
    expect_lines(0, 1);
    expect_lines(1, 1);
  endtask

  // linear sweep of steering, line position, focus and depth
  task automatic test_delay_sweep();
    int steer[4] = '{-20, 0, 20, 8};
    int focus_mm[4] = '{10, 30, 60, 40};
    int samples[4] = '{2048, 2048, 2048, 16384};
    prepare();
    for (int entry = 0; entry < 4; entry++) begin
      hbf_tb_sw_event_default();
      set_field("lines", 8);
      set_field("samples", samples[entry]);
      set_field("line_pos0", (10 + 8 * entry) * 256);
      set_field("line_pos_step", (13 - 2 * entry) * 256);
      set_field("steer0", steer[entry] * STEER_PER_DEGREE);
      set_field("steer_step", (entry == 3) ? -2 * STEER_PER_DEGREE : 0);
      set_field("tx_origin_x", (entry - 1) * 40000);
      set_field("tx_source_x", (entry - 1) * 40000);
      set_field("tx_source_z", focus_mm[entry] * 8000);
      write_current(entry);
    end
    start(4);
    dly_check_enable = 1'b1;
    dly_accuracy_enable = 1'b1;
    for (int t = 0; t < 4; t++) fire();
    settle();
  endtask

  // accuracy cases: probe, transmit, rate and depth
  localparam int ACCURACY_CASES = 12;
  localparam int ACCURACY_BAND = 256;
  localparam int ACCURACY_BANDWIDTH = 60;
  localparam real ACCURACY_WEAK_BAND_DB = 30.0;
  localparam int ACCURACY_PEAK = 6000;
  int accuracy_probe[ACCURACY_CASES] = '{0, 0, 1, 1, 2, 2, 0, 0, 1, 1, 2, 2};
  int accuracy_mode[ACCURACY_CASES] = '{0, 1, 0, 1, 0, 1, 0, 1, 0, 1, 0, 1};
  int accuracy_rate[ACCURACY_CASES] = '{
      40000, 10000, 10000, 40000, 40000, 10000, 10000, 40000, 40000, 10000, 10000, 40000
  };
  int accuracy_samples[ACCURACY_CASES] = '{
      512, 256, 256, 512, 512, 256, 1024, 2048, 2048, 1024, 1024, 2048
  };
  // The trigger leads the first firing of the array, so every echo and
  // window lies after it. The lead is in whole samples.
  int accuracy_lead[ACCURACY_CASES] = '{202, 17, 94, 169, 21, 4, 54, 56, 361, 46, 9, 4};
  int accuracy_bands;
  int accuracy_missed;

  task automatic accuracy_fields(int index, int lines);
    int probe = accuracy_probe[index];
    hbf_tb_sw_event_default();
    set_field("probe", probe);
    set_field("tx_mode", accuracy_mode[index]);
    set_field("fs_khz", accuracy_rate[index]);
    set_field("samples", accuracy_samples[index]);
    set_field("lines", lines);
    set_field("fnum", 48);
    set_field("rf_shift", 13);
    set_field("delay_offset", 16 * accuracy_lead[index]);
    set_field("tx_source_x", 0);
    set_field("tx_source_z", (probe == 0) ? 20 * 8000 : 30 * 8000);
    set_field("tx_angle", (probe == 0) ? 6 * STEER_PER_DEGREE : 0);
    if (probe == 2) begin
      set_field("line_pos0", 8064);
      set_field("steer0", -30 * STEER_PER_DEGREE);
      set_field("steer_step", 60 * STEER_PER_DEGREE / (lines - 1));
    end else begin
      set_field("line_pos0", 40 * 256);
      set_field("line_pos_step", 48 * 256 / (lines - 1));
    end
  endtask

  // Every depth band of a trigger against its target, with the error split
  // into its causes. A band 30 dB below the rms of the whole line holds no
  // echo to speak of, so it is shown but not judged.
  function automatic void accuracy_report(int number, int index, int scene, int divisor);
    string probe_names[3] = '{"linear", "convex", "phased"};
    string name = $sformatf("%s %s %0d MS/s %s fs/%0d", probe_names[accuracy_probe[index]],
                            accuracy_mode[index] ? "plane" : "focused",
                            accuracy_rate[index] / 1000, (scene == SCENE_SPECKLE) ? "speckle" : "points",
                            divisor);
    real target = (divisor == 8) ? 50.0 : 40.0;
    real peak;
    real rms;
    real whole[4];
    int found = hbf_model_accuracy_parts(number, 0, accuracy_samples[index], peak, rms, whole[0],
                                         whole[1], whole[2], whole[3]);
    check(found != 0, $sformatf("accuracy: trigger %0d has no signal", number));
    check(hbf_model_accuracy_early(number) == 0, $sformatf(
          "accuracy: trigger %0d reads rows before its trigger", number));
    check(peak < 8191.5, $sformatf("accuracy: trigger %0d echo peak %.0f clips the ADC", number, peak));
    $display("accuracy: trigger %0d %s: %.1f dB (delay step %.1f, interpolator %.1f, fixed point %.1f)",
             number, name, whole[0], whole[1], whole[2], whole[3]);
    for (int band = 0; band < accuracy_samples[index]; band += ACCURACY_BAND) begin
      real band_peak;
      real band_rms;
      real part[4];
      bit quiet;
      string verdict;
      if (hbf_model_accuracy_parts(number, band, ACCURACY_BAND, band_peak, band_rms, part[0], part[1],
                                   part[2], part[3]) == 0)
        continue;
      quiet = 20.0 * $log10(rms / band_rms) > ACCURACY_WEAK_BAND_DB;
      if (!quiet) begin
        accuracy_bands++;
        if (part[0] < target) accuracy_missed++;
      end
      verdict = quiet ? " no signal" : ((part[0] < target) ? " MISSED" : "");
      $display("accuracy:   depth %5d to %5d: %.1f dB (delay step %.1f, interpolator %.1f, fixed point %.1f)%s",
               band, band + ACCURACY_BAND - 1, part[0], part[1], part[2], part[3], verdict);
    end
  endfunction

  // Error against the double-precision beamformer, per case and depth band:
  // linear, convex and phased probes, focused and plane-wave transmits, 40
  // and 10 MS/s, each with points on its lines and with speckle, with the
  // pulse centred at fs/8 and at fs/4. The first six cases are shallow to
  // keep the run short. +long adds the other combination of each probe and
  // transmit with the rates, deeper and with more lines.
  task automatic test_accuracy();
    bit long_run = $test$plusargs("long");
    int cases = long_run ? ACCURACY_CASES : ACCURACY_CASES / 2;
    int lines = long_run ? 8 : 4;
    int sets = 4;
    int total = sets * cases;

    if (long_run) watchdog_cycles = 20_000_000;
    else watchdog_cycles = 4_000_000;
    // Each case has a second entry with interpolator set 1, which software
    // selects for centres above 3 fs/16. The sequence runs the set-0 entries
    // with the fs/8 pulses and the set-1 entries with the fs/4 pulses.
    prepare();
    for (int entry = 0; entry < 2 * cases; entry++) begin
      accuracy_fields(entry % cases, lines);
      set_field("interp_set", entry / cases);
      set_field("line_base", (entry % cases) * lines);
      set_field("frame_first", entry % cases == 0);
      set_field("frame_last", entry % cases == cases - 1);
      write_current(entry);
    end
    start(2 * cases);
    for (int number = 0; number <= total; number++) begin
      if (number < total) begin
        int scene = (number / cases < 2) ? SCENE_LINE_POINTS : SCENE_SPECKLE;
        int divisor = (number / cases) % 2 ? 4 : 8;
        hbf_model_scene_level((scene == SCENE_SPECKLE) ? 1200 : 1000, 0);
        hbf_model_scene_peak_limit(ACCURACY_PEAK);
        hbf_model_scene_pulse(accuracy_rate[number % cases] / divisor, ACCURACY_BANDWIDTH);
        hbf_model_scene(scene, seed + number);
        fire();
      end else begin
        drain();
      end
      if (number > 0) begin
        int last = number - 1;
        accuracy_report(last, last % cases, (last / cases < 2) ? SCENE_LINE_POINTS : SCENE_SPECKLE,
                        (last / cases) % 2 ? 4 : 8);
      end
    end
    compare_image();
    check_counters();
    $display("accuracy: %0d of %0d depth bands below their target", accuracy_missed, accuracy_bands);
    check(accuracy_bands > 0, "accuracy: no depth band was judged");
    check(accuracy_missed == 0, $sformatf(
          "accuracy: %0d of %0d depth bands below their target", accuracy_missed, accuracy_bands));
  endtask

  // three-angle compounding at full rate with a slow, throttled memory
  task automatic test_throughput();
    int latency = 167;
    if ($value$plusargs("dram_latency=%d", latency))
      $display("throughput: DRAM latency %0d cycles from the command line", latency);
    u_dram.latency_cycles = latency;
    u_dram.wready_low_pct = 50;
    prepare();
    for (int angle = 0; angle < 3; angle++) begin
      hbf_tb_sw_event_default();
      set_field("lines", 8);
      set_field("samples", 1024);
      set_field("line_pos0", 40 * 256);
      set_field("line_pos_step", 6 * 256);
      set_field("tx_mode", int'(TX_PLANE));
      set_field("tx_angle", (angle - 1) * 5 * STEER_PER_DEGREE);
      set_field("angle", angle);
      set_field("angles", 3);
      set_field("frame_first", angle == 0);
      set_field("frame_last", angle == 2);
      write_current(angle);
    end
    start(3);
    for (int t = 0; t < 6; t++) begin
      fire(0, hbf_model_event_rows(t > 0 ? t - 1 : 0) + 8);
      if (t > 0) expect_lines(t - 1, 1);
    end
    settle();
    expect_compounded(1'b1);
    expect_lines(5, 1);
    $display("throughput: wready low on %0d of %0d write cycles", u_dram.wready_low_cycles,
             u_dram.w_cycles);
  endtask

  // the first sample of a line lies on an element
  task automatic test_element();
    prepare();
    hbf_tb_sw_event_default();
    set_field("lines", 2);
    set_field("samples", 512);
    set_field("line_pos0", sized_element(64) * 256);
    set_field("line_pos_step", sized_element(17) * 256);
    set_field("fnum", 16);
    set_field("dir_cos", 30000);
    write_current(0);
    start(1);
    dly_check_enable = 1'b1;
    fire();
    settle();
  endtask

  // lines long enough that their windows cross the ring wrap
  task automatic test_ring_wrap();
    prepare();
    event_linear(0, sized_lines(2), 40000, 4096);
    hbf_tb_sw_event_default();
    set_field("lines", sized_lines(3));
    set_field("line_pos0", sized_element(127) * 128);
    set_field("samples", 3000);
    set_field("delay_offset", 200);
    write_current(1);
    start(2);
    for (int t = 0; t < 3; t++) fire();
    settle();
  endtask

  // skew up to a quarter period, in steps, at both ends of the rate range
  task automatic test_skew(int fs_khz);
    real period = 1.0e6 / real'(fs_khz);
    real limit = (fs_khz > 30000) ? 6.0 : 0.24 * period;
    prepare();
    event_linear(0, sized_lines(4), fs_khz, 512);
    start(1);

    // The skew is rounded up to whole core cycles and one more is added,
    // because the frame edges are asynchronous to the core clock and two
    // edges 6 ns apart can reach the synchronizers three cycles apart.
    hbf_tb_sw_timing(gather_for_skew(limit), (fs_khz < 30000) ? 200 : 64);
    apply_writes();
    for (int step = 0; step < 4; step++) begin
      for (int p = 0; p < PORTS; p++)
      u_adc.set_skew(p, limit * real'((p + step) % 4) / 3.0 * real'($urandom_range(100, 90)) / 100.0);
      fire();
      drain();
      expect_lines(step, 1);
    end
    compare_image();
    check_counters();
  endtask

  // a port at the largest skew loses its clock and rejoins at the next mark
  task automatic test_rejoin(int fs_khz);
    real period = 1.0e6 / real'(fs_khz);
    prepare();
    event_linear(0, sized_lines(4), fs_khz, 1024);
    start(1);
    if (fs_khz < 30000) begin
      hbf_tb_sw_timing(16, 200);
      apply_writes();
    end
    u_adc.set_skew(PORTS - 1, (fs_khz > 30000) ? 6.0 : 0.24 * period);
    fire();
    wait_rows(300);
    stop_port(PORTS - 1);
    repeat (100) @(posedge adc_clk);
    u_adc.start_port(PORTS - 1);
    fire();
    fire();
    settle();
    expect_lines(0, 0);
    expect_lines(1, 1);
    expect_lines(2, 1);
  endtask

  // core reset with port 3 dead, then a trigger in the first cycle it can count
  task automatic test_core_reset_dead();
    int unsigned value;
    logic [1:0] resp;
    prepare();
    event_linear(0, 2, 40000, 512);
    start(1);
    fire();
    wait_rows(200);
    u_adc.stop_port(PORTS - 1);
    report(0);
    core_reset(3);

    // first cycle after reset
    u_axil.max_gap = 0;
    u_axil.read(AXIL_ADDR_W'(addr_of("ID")), value, resp);
    check(value == HBF_ID_VALUE && resp == 2'b00, $sformatf("ID after reset 0x%08h", value));
    u_axil.max_gap = 3;

    hbf_model_expect_clear();
    u_dram.forget_writes();
    prepare();
    event_linear(0, 2, 40000, 512);
    start(1);
    fire(1 << (PORTS - 1));
    fire(1 << (PORTS - 1));
    u_adc.start_port(PORTS - 1);
    repeat (64) @(posedge adc_clk);
    fire();
    settle();
    expect_lines(1, 0);
    expect_lines(3, 1);
  endtask

  // each AFE domain reset alone in mid-traffic, short and long
  task automatic test_afe_reset();
    prepare();
    event_linear(0, sized_lines(8), 40000, 1024);
    start(1);
    fire();
    wait_rows(200);
    reset_port(0, 1);
    fire();
    wait_rows(300);
    reset_port(PORTS - 1, 40);
    fire();
    wait_rows(100);
    reset_port(PORTS / 2, 2);
    repeat (40) @(posedge adc_clk);
    fire();
    settle();
    expect_lines(0, 0);
    expect_lines(1, 0);
    expect_lines(2, 0);
    expect_lines(3, 1);
  endtask

  // one frame clock stops mid-event
  task automatic test_clock_stop();
    prepare();
    event_linear(0, sized_lines(4), 40000, 1024);
    start(1);
    fire();
    wait_rows(400);
    stop_port(PORTS / 2);
    wait_rows(hbf_model_event_rows(0));
    u_adc.start_port(PORTS / 2);
    repeat (40) @(posedge adc_clk);
    fire();
    settle();
    expect_lines(0, 0);
    expect_lines(1, 1);
  endtask

  // every clock stops: the data end cuts the lines at their real length
  task automatic test_all_stop();
    prepare();
    event_linear(0, sized_lines(4), 40000, 2048);
    start(1);
    fire();
    wait_rows(500);
    u_adc.stop_all();
    #(u_adc.period_ns * 2.0);
    triggers[0].lost_row = int'(u_adc.edge_count + 1 - triggers[0].mark);
    $display("all_stop: last edge at row %0d", triggers[0].lost_row - 1);
    for (int p = 0; p < PORTS; p++) hbf_model_port_lost(0, p, triggers[0].lost_row);
    repeat (3000) @(posedge clk);
    report(0);
    u_adc.start_all();
    repeat (40) @(posedge adc_clk);
    fire(0, 32);
    settle();
    expect_lines(0, 0);
    expect_lines(1, 1);
    for (int line = 0; line < 4; line++)
      check(hbf_model_line_length(0, line) < 2048, $sformatf(
            "line %0d: model length %0d", line, hbf_model_line_length(0, line)));
  endtask

  // Small aperture on lines off the transmit axis, which read fewer rows
  // than they have samples, with the next trigger at the least spacing.
  task automatic test_fnum4();
    prepare();
    hbf_tb_sw_event_default();
    set_field("lines", sized_lines(4));
    set_field("samples", 1024);
    set_field("fnum", 128);
    set_field("line_pos0", sized_element(20) * 256);
    set_field("line_pos_step", sized_element(30) * 256);
    write_current(0);
    start(1);
    fire();
    fire(0, hbf_model_event_spacing(0));
    fire();
    settle();
    expect_lines(0, 1);
    expect_lines(1, 1);
  endtask

  // focused multiline with lines off the focal axis, through the crossing
  task automatic test_focal(int fs_khz);
    int lines = sized_lines((fs_khz > 20000) ? 8 : 32);
    prepare();
    hbf_tb_sw_event_default();
    set_field("lines", lines);
    set_field("fs_khz", fs_khz);
    set_field("samples", (fs_khz > 20000) ? 2048 : 768);
    set_field("line_pos0", sized_element(48) * 256);
    set_field("line_pos_step", (sized_element(32) * 256) / lines);
    set_field("tx_source_z", 20 * 8000);
    set_field("fnum", 32);
    write_current(0);
    start(1);
    dly_check_enable = 1'b1;
    fire();
    fire();
    settle();
    expect_lines(0, 1);
    expect_lines(1, 1);
  endtask

  // the newest event has started on every engine and a context waits, so
  // that the next trigger is bound and not skipped
  task automatic wait_context(int limit_cycles);
    int unsigned state;
    longint first = cycle;
    do begin
      reg_read_raw(addr_of("CTX_STATE"), state);
      if (cycle - first > limit_cycles)
        $fatal(1, "no context free in %0d cycles, state 0x%08h", limit_cycles, state);
    end while ((state & CTX_WAITING) == 0 || (state & CTX_PENDING) != 0);
  endtask

  function automatic int slot_of(longint addr);
    return int'((addr - longint'(FB_BASE)) / longint'(SLOT_STRIDE));
  endfunction

  // compounding reads of a frame's buffer slot outstanding at the trigger
  // that opens the next frame, or issued after it
  int late_read_counts;

  task automatic count_late_reads(int slot, int change);
    int reads = 0;
    late_read_counts++;
    foreach (u_dram.r_q[i]) if (slot_of(u_dram.r_q[i].addr) == slot) reads++;
    repeat (30000) begin
      @(posedge clk);
      if (m_axi_arvalid && m_axi_arready && slot_of(longint'(m_axi_araddr)) == slot) reads++;
    end
    $display("compound: %0d reads of slot %0d at or after the trigger of frame %0d", reads, slot,
             change);
    check(reads > 0, $sformatf("compound: no read of slot %0d in flight when frame %0d opened", slot,
                               change));
    late_read_counts--;
  endtask

  // Short compounded lines, so that a read meets the previous angle's write
  // and the last angle's reads meet the next frame's first event. Two frames
  // run at 400 cycles of DRAM latency and two at 1,500, and every trigger
  // waits for a free context. Two lines of two blocks keep every event's
  // blocks and headers within the output unit's 64 places, because a
  // stalled stream at 1,500 cycles would let the ring overwrite the windows
  // of the waiting events.
  task automatic test_compound_inflight();
    int latency[2] = '{400, 1500};
    watchdog_cycles = 4_000_000;
    u_dram.bvalid_low_pct = 30;
    prepare();
    for (int angle = 0; angle < 4; angle++) begin
      hbf_tb_sw_event_default();
      set_field("lines", 2);
      set_field("samples", 32);
      set_field("line_pos0", sized_element(40) * 256);
      set_field("line_pos_step", sized_element(24) * 256);
      set_field("tx_mode", int'(TX_PLANE));
      set_field("tx_angle", (angle - 2) * 3 * STEER_PER_DEGREE);
      set_field("angle", angle);
      set_field("angles", 4);
      set_field("frame_first", angle == 0);
      set_field("frame_last", angle == 3);
      write_current(angle);
    end
    start(4);
    for (int phase = 0; phase < 2; phase++) begin
      u_dram.latency_cycles = latency[phase];
      for (int t = 0; t < 8; t++) begin
        if (t > 0) wait_context(200_000);
        fire();
        if (t == 4)
          fork
            count_late_reads(2 * phase, 2 * phase + 1);
          join_none
      end
      settle();
      wait (late_read_counts == 0);
    end
    $display("compound: %0d reads met the previous write of their block in flight",
             u_dram.reads_met_write);
    check(u_dram.reads_met_write > 0, "compound: no read met a write of its block in flight");
    expect_compounded(1'b1);
    check(compound_met_write > 0, "compound: no compared block met its previous write in flight");
  endtask

  // one free descriptor while a frame ends as the next one starts
  task automatic test_desc_ring();
    int unsigned value;
    prepare(4);
    event_linear(0, 2, 40000, 256);
    start(1);
    fire();
    fire();
    drain();
    fire();
    fire(0, hbf_model_event_rows(2));
    drain();
    check(hbf_model_frames_dropped() == 1, $sformatf(
          "model drops %0d frames", hbf_model_frames_dropped()));
    consume();
    fire();
    settle();
  endtask

  // sample rate and line count change from one event to the next
  task automatic test_rate_change();
    int lines[4] = '{8, 32, 4, 16};
    int rate[4] = '{40000, 10000, 20000, 20000};
    int samples[4] = '{1024, 256, 512, 512};
    prepare();
    for (int entry = 0; entry < 4; entry++)
      event_linear(entry, sized_lines(lines[entry]), rate[entry], samples[entry]);
    start(4);
    dly_check_enable = 1'b1;
    for (int t = 0; t < 6; t++) fire();
    settle();
  endtask

  // swaps requested at several points before a trigger
  task automatic test_table_swap();
    int unsigned status;
    int unsigned applied;
    prepare();
    event_linear(0, sized_lines(4), 40000, 512);
    start(1);
    fire();

    // right after a trigger
    event_linear(0, sized_lines(8), 40000, 384);
    hbf_tb_sw_swap(1);
    apply_writes();
    wait_swap();
    fire();
    fire();
    wait_bound();
    reg_read(addr_of("SWAP_TRIGGER"), applied);
    check(hbf_model_swap_applied(int'(applied)) == 1, $sformatf("swap took effect at %0d", applied));

    // just before the next trigger, inside the preparation window
    do
      reg_read(addr_of("SWAP_STATUS"), status);
    while ((status & (SWAP_CHECKING | SWAP_PENDING)) != 0);
    event_linear(0, sized_lines(2), 20000, 256);
    wait_rows(hbf_model_event_rows(2) + gap_margin - 4);
    hbf_tb_sw_swap(1);
    apply_writes();
    wait_swap();
    fire();
    fire();
    fire();
    wait_bound();
    reg_read(addr_of("SWAP_TRIGGER"), applied);
    check(hbf_model_swap_applied(int'(applied)) == 1, $sformatf("swap took effect at %0d", applied));
    settle();
  endtask

  // read and write error responses
  task automatic test_axi_errors();
    longint read_block = longint'(FB_BASE) + 3 * longint'(LINE_STRIDE) + 64 * 6;
    longint write_block = longint'(FB_BASE) + longint'(SLOT_STRIDE) + 2 * longint'(LINE_STRIDE) + 64 * 3;
    prepare();
    for (int angle = 0; angle < 2; angle++) begin
      linear_fields(8, 40000, 512);
      set_field("angle", angle);
      set_field("angles", 2);
      set_field("frame_first", angle == 0);
      set_field("frame_last", angle == 1);
      write_current(angle);
    end
    start(2);
    u_dram.add_read_error(read_block, read_block + 64);
    u_dram.add_write_error(write_block, write_block + 64);
    hbf_model_axi_error(1, 0, longint'(read_block));
    hbf_model_axi_error(2, 1, longint'(write_block));
    for (int t = 0; t < 4; t++) fire();
    settle();
  endtask

  // I/Q at full rate with decimation 1 and 64 taps
  task automatic test_iq_full();
    prepare();
    hbf_tb_sw_event_default();
    set_field("lines", 8);
    set_field("samples", 1024);
    set_field("line_pos0", 40 * 256);
    set_field("line_pos_step", 6 * 256);
    set_field("out_iq", 1);
    set_field("decim", 1);
    set_field("iq_taps", 64);
    set_field("iq_set", 0);
    set_field("nco_step", 32'h2000_0000);
    set_field("iq_shift", 17);
    write_current(0);
    start(1);
    fire();
    fire();
    settle();
  endtask

  `include "hbf_tb_tests_geom.svh"
  `include "hbf_tb_tests_seq.svh"
  `include "hbf_tb_tests_holdoff.svh"
  `include "hbf_tb_tests_corner.svh"

  initial begin
    bit found;
    startup();
    u_adc.set_rate(40000);
    case (test_name)
      "smoke": test_smoke();
      "lines8_40": test_lines(8, 40000, 1024);
      "lines8_10": test_lines(8, 10000, 384);
      "lines32_10": test_lines(32, 10000, 256);
      "delay_sweep": test_delay_sweep();
      "accuracy": test_accuracy();
      "throughput": test_throughput();
      "element": test_element();
      "ring_wrap": test_ring_wrap();
      "skew_40": test_skew(40000);
      "skew_10": test_skew(10000);
      "rejoin_40": test_rejoin(40000);
      "rejoin_10": test_rejoin(10000);
      "core_reset_dead": test_core_reset_dead();
      "afe_reset": test_afe_reset();
      "clock_stop": test_clock_stop();
      "all_stop": test_all_stop();
      "fnum4": test_fnum4();
      "focal_40": test_focal(40000);
      "focal_10": test_focal(10000);
      "compound_inflight": test_compound_inflight();
      "desc_ring": test_desc_ring();
      "rate_change": test_rate_change();
      "table_swap": test_table_swap();
      "axi_errors": test_axi_errors();
      "iq_full": test_iq_full();
      "geometry_sweep": test_geometry_sweep();
      "zero_entry": test_zero_entry();
      "fast_trigger": test_fast_trigger();
      default: begin
        run_seq_test(test_name, found);
        if (!found) run_corner_test(test_name, found);
        if (!found) $fatal(1, "unknown test %s", test_name);
      end
    endcase
    finish_test();
  end
