  localparam int unsigned HOLD_STATUS_SKIPPED = 32'h8;
  localparam int unsigned HEADER_FLAGS_WORD = 3;
  localparam int unsigned FLAG_OVERRUN = 32'h4;
  localparam int HOLD_TABLE_LENGTH = 12;
  localparam int HOLD_LONG_ENTRY = 11;
  localparam int HOLD_LEAST_PERIODS = 40;
  localparam int HOLD_LEAD_PERIODS = 20;
  localparam realtime HOLD_STEP_NS = 6.0;

  typedef enum int {
    SPACE_READY,
    SPACE_BEHIND,
    SPACE_FAST,
    SPACE_LIMIT,
    SPACE_SKIP,
    SPACE_SHORT,
    SPACE_FAR,
    SPACE_EARLY
  } spacing_e;

  int hold_exact;
  int hold_limits;
  int hold_skip_cases;
  int hold_early_cuts;
  int hold_delay_reads;

  // mixed table: a compound set of eight plane-wave angles, then a frame
  // of a 10 MS/s, a 40 MS/s, a 20 MS/s and a long 40 MS/s event
  task automatic holdoff_mixed_table();
    int long_samples = 16 * (int'(BANK_WORDS) - 1) + 256;
    for (int angle = 0; angle < 8; angle++) begin
      linear_fields(ENGINES, 40000, 640);
      set_field("tx_mode", int'(TX_PLANE));
      set_field("tx_source_z", 0);
      set_field("tx_angle", (angle - 4) * 2 * STEER_PER_DEGREE);
      set_field("angle", angle);
      set_field("angles", 8);
      set_field("frame_first", angle == 0);
      set_field("frame_last", angle == 7);
      write_current(angle);
    end
    linear_fields(4 * ENGINES, 10000, 384);
    set_field("frame_first", 1);
    set_field("frame_last", 0);
    write_current(8);
    linear_fields(1, 40000, 1024);
    set_field("frame_first", 0);
    set_field("frame_last", 0);
    set_field("line_base", 32);
    write_current(9);
    linear_fields(2 * ENGINES, 20000, 512);
    set_field("frame_first", 0);
    set_field("frame_last", 0);
    set_field("line_base", 40);
    write_current(10);
    linear_fields(ENGINES, 40000, long_samples);
    set_field("frame_first", 0);
    set_field("frame_last", 1);
    set_field("line_base", 48);
    write_current(HOLD_LONG_ENTRY);
  endtask

  // four short events of one or of eight lines, in frames of two
  task automatic holdoff_short_table(int lines);
    int per_engine = (lines + int'(ENGINES) - 1) / int'(ENGINES);
    int fs_khz = (40984 / per_engine < 40000) ? 40984 / per_engine : 40000;
    for (int entry = 0; entry < 4; entry++) begin
      linear_fields(lines, fs_khz, 48);
      set_field("frame_first", entry % 2 == 0);
      set_field("frame_last", entry % 2 == 1);
      set_field("line_base", 8 * (entry % 2));
      write_current(entry);
    end
  endtask

  function automatic longint period_cycles(int periods);
    return longint'($ceil(real'(periods) * u_adc.period_ns / CLK_PERIOD_NS));
  endfunction

  task automatic wait_outcome(int number);
`ifndef HBF_TB_GATE
    int waited = 0;
    while (!trigger_outcome.exists(number) && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
`endif
    repeat (8) @(posedge clk);
  endtask

  // Fire the next trigger so that the core clock edge that first samples
  // tx_trigger high is edge target, or as soon as possible after it. The
  // trigger rises at a falling ADC edge, so the rising edges before it are
  // delayed until that edge lies half a core cycle before the target edge.
  // Each is delayed by at most 6 ns, because after a change from 40 to
  // 10 MS/s a longer period would pass the loss timeout of the newest event.
  // The time precision rounds each half period, so the sums run in whole
  // picoseconds on the measured high time rather than the nominal period.
  task automatic fire_at(longint target);
    longint want = longint'(real'(target) * CLK_PERIOD_NS * 1000.0);
    longint most = longint'(HOLD_STEP_NS * 1000.0);
    forever begin
      longint half;
      longint remaining;
      longint fraction;
      @(posedge adc_clk);
      half = longint'(u_adc.high_ns * 1000.0);
      remaining = want - (longint'($realtime * 1000.0) + 3 * half);
      if (remaining < 0) break;
      if (remaining <= most) begin
        u_adc.phase_step_ns = real'(remaining) / 1000.0;
        break;
      end
      fraction = remaining % (2 * half);
      u_adc.phase_step_ns = real'((fraction < most) ? fraction : most) / 1000.0;
    end
    trigger(2, 0);
  endtask

  // One trigger of the test at a spacing drawn from the figures of the
  // events and the model's hold-off state. Returns 0 when an exact spacing
  // could not be met without breaking the least trigger spacing of the AFE
  // interface, in which case the trigger is fired short instead.
  task automatic holdoff_fire(spacing_e mode, output bit met);
    int number = triggers.size();
    int last = number - 1;
    int fs_khz = hbf_model_event_fs_khz(number);
    int engine;
    int headroom;
    int prep;
    int change;
    int rows;
    longint previous;
    longint ready;
    longint limit;
    longint skip_cycle;
    longint least;
    longint target;
    bit exact;
    int predicted;
    spacing_e used = mode;

    met = 1'b1;
    wait_outcome(last);
    previous = trigger_cycle[last];
    rows = hbf_model_event_rows(last);
    void'(hbf_model_event_figures(last, engine, headroom, prep, change));

    // the rate changes once the rows of the event before are in
    if (fs_khz > 0 && u_adc.period_ns != 1.0e6 / real'(fs_khz)) begin
      while (u_adc.edge_count < triggers[last].mark + longint'(rows)) @(posedge adc_clk);
      u_adc.set_rate(fs_khz);
      repeat (34) @(posedge adc_clk);
    end
    ready = hbf_model_trigger_ready(number);
    limit = hbf_model_trigger_limit(number);
    skip_cycle = hbf_model_trigger_skip_cycle(number);
    least = previous + period_cycles(HOLD_LEAST_PERIODS);
    if (clk_edge_after($realtime) + period_cycles(HOLD_LEAD_PERIODS) > least)
      least = clk_edge_after($realtime) + period_cycles(HOLD_LEAD_PERIODS);
    if (mode == SPACE_LIMIT && (limit < 0 || limit < least) ||
        mode == SPACE_SKIP && (skip_cycle < 0 || skip_cycle < least) ||
        mode == SPACE_BEHIND && (ready < 0 || ready - 1 < least)) begin
      used = SPACE_SHORT;
      met  = 1'b0;
    end

    if (used == SPACE_EARLY) begin
      longint cut = triggers[last].mark + longint'(rows) - 64;
      while (u_adc.edge_count + 2 < cut) @(posedge adc_clk);
      trigger(2, 0);
    end else begin
      case (used)
        SPACE_READY: target = ready;
        SPACE_BEHIND: target = ready - 1;
        SPACE_FAST: target = previous + longint'($ceil(0.99 * real'(engine)));
        SPACE_LIMIT: target = limit;
        SPACE_SKIP: target = skip_cycle;
        SPACE_SHORT: target = previous + longint'($ceil(0.8 * real'(engine)));
        default: target = previous + period_cycles(HOLD_LEAST_PERIODS);
      endcase
      exact = used == SPACE_LIMIT || used == SPACE_SKIP || used == SPACE_BEHIND;
      // rows first, so that no line of the event before is cut
      if (used == SPACE_READY)
        while (u_adc.edge_count < triggers[last].mark + longint'(rows)) @(posedge adc_clk);
      if (target < least) begin
        target = least;
        exact  = 1'b0;
      end
      fire_at(target);
      if (exact) begin
        hold_exact++;
        check(trigger_cycle[number] == target &&
              longint'(u_adc.rise_time * 1000.0) == longint'(real'(target) * CLK_PERIOD_NS * 1000.0),
              $sformatf("fast_trigger: trigger %0d at cycle %0d (%0t), drawn for cycle %0d", number,
                        trigger_cycle[number], u_adc.rise_time, target));
      end
    end

    // the drawn case against the model's own prediction
    predicted = hbf_model_trigger_holdoff(number);
    case (used)
      SPACE_LIMIT: begin
        hold_limits++;
        check(predicted == 0, $sformatf("fast_trigger: trigger %0d at the limit not bound", number));
      end
      SPACE_SKIP: begin
        hold_skip_cases++;
        check(predicted == 1, $sformatf("fast_trigger: trigger %0d at the skip cycle not skipped",
                                        number));
      end
      SPACE_EARLY: begin
        hold_early_cuts++;
        check(triggers[number].mark < triggers[last].mark + longint'(rows), $sformatf(
              "fast_trigger: trigger %0d after the last window row of the event before", number));
      end
      default: ;
    endcase
    $display(
        "fast_trigger: trigger %0d entry %0d %s: cycle %0d, %0d after the last, ready %0d, limit %0d, E %0d H %0d Q %0d W %0d of the last, prediction %0d, delay %0d",
        number, hbf_model_event_index(number), used.name(), trigger_cycle[number],
        trigger_cycle[number] - previous, ready, limit, engine, headroom, prep, change, predicted,
        hbf_model_trigger_delay(number));

    // the predicted start delay once the block has taken the trigger
    wait_outcome(number);
    begin
      int unsigned value;
      reg_read(addr_of("HOLD_DELAY"), value);
      hold_delay_reads++;
    end
  endtask

  // the hold-off figures of every entry of the active table
  task automatic check_active_figures(int length);
    int unsigned value;
    for (int entry = 0; entry < length; entry++) begin
      reg_write(addr_of("FIGURE_INDEX"), entry);
      repeat (4) @(posedge clk);
      reg_read(addr_of("FIGURE_ENGINE"), value);
      reg_read(addr_of("FIGURE_HEADROOM"), value);
      reg_read(addr_of("FIGURE_TERMS"), value);
    end
  endtask

  // Triggers at the ready cycle until the requested swap has taken effect,
  // then count triggers at the given spacing and the ready cycle in turn.
  task automatic swap_then_fire(int count, spacing_e mode);
    int unsigned status;
    bit met;
    do begin
      holdoff_fire(SPACE_READY, met);
      reg_read_raw(addr_of("SWAP_STATUS"), status);
    end while ((status & (SWAP_CHECKING | SWAP_PENDING)) != 0);
    for (int i = 0; i < count; i++) holdoff_fire((i % 2 == 0) ? mode : SPACE_READY, met);
  endtask

  // Word 3 of every line header written, against the overrun flag.
  function automatic int overrun_lines();
    int lines = 0;
    foreach (u_dram.written[word]) begin
      longint offset = word * 4 - longint'(FB_BASE);
      if (offset < 0 || offset % longint'(LINE_STRIDE) != 4 * HEADER_FLAGS_WORD) continue;
      if ((u_dram.peek(word * 4) & FLAG_OVERRUN) != 0) begin
        lines++;
        if (lines <= 10) fail($sformatf("memory 0x%010h: line header with the overrun flag", word * 4));
      end
    end
    return lines;
  endfunction

  // Triggers drawn around the hold-off figures of every event: a long run
  // 1% faster than the engine time, the last bound cycle and the one before
  // it, far short, short in a row after a skip, a trigger before the last
  // window row of a long event, a swap from short events of one line to
  // short events of eight, a stop of every frame clock, then the normal
  // spacing. Every skip, the status, the interrupt, HOLD_DELAY and the whole
  // image are compared with the model.
  task automatic test_fast_trigger();
    spacing_e cases[23] = '{
        SPACE_READY,
        SPACE_LIMIT,
        SPACE_SKIP,
        SPACE_SHORT,
        SPACE_SHORT,
        SPACE_SHORT,
        SPACE_FAR,
        SPACE_READY,
        SPACE_READY,
        SPACE_SKIP,
        SPACE_READY,
        SPACE_READY,
        SPACE_READY,
        SPACE_LIMIT,
        SPACE_SHORT,
        SPACE_SHORT,
        SPACE_FAR,
        SPACE_READY,
        SPACE_LIMIT,
        SPACE_SKIP,
        SPACE_SHORT,
        SPACE_READY,
        SPACE_READY
    };
    spacing_e deferred;
    bit pending_case;
    bit met;
    int unsigned value;
    int last;
    int overruns;

    watchdog_cycles = 6_000_000;
    skips_expected = 1'b1;
    prepare(40);
    holdoff_mixed_table();
    start(HOLD_TABLE_LENGTH);
    check_active_figures(HOLD_TABLE_LENGTH);
    fire();

    // a long run 1% short of the engine time, over both frames twice
    for (int i = 0; i < 2 * HOLD_TABLE_LENGTH; i++) holdoff_fire(SPACE_FAST, met);

    // the drawn cases; a boundary that the AFE spacing does not allow yet
    // is tried again after a short trigger has raised the delay
    pending_case = 1'b0;
    for (int i = 0; i < $size(cases); i++) begin
      spacing_e mode = pending_case ? deferred : cases[i];
      holdoff_fire(mode, met);
      pending_case = !met;
      deferred = mode;
      if (!met) i--;
      if (triggers.size() > 400) $fatal(1, "fast_trigger: no boundary reached");
    end

    // a trigger 64 rows before the last window row of the bound long event
    while (hbf_model_event_index(triggers.size() - 1) != HOLD_LONG_ENTRY ||
           hbf_model_trigger_holdoff(triggers.size() - 1) != 0)
      holdoff_fire(SPACE_READY, met);
    holdoff_fire(SPACE_EARLY, met);

    // short events of one line, then a swap to short events of eight lines,
    // with the first trigger of the new table one cycle behind its ready
    // cycle, so that the preparation term of the entry being bound decides
    holdoff_short_table(1);
    swap_sequence(4);
    swap_then_fire(4, SPACE_READY);
    holdoff_short_table(8);
    swap_sequence(4);
    swap_then_fire(8, SPACE_BEHIND);

    // every frame clock stops once the last event has its rows and its
    // output, for far longer than any engine time
    last = triggers.size() - 1;
    wait_rows(hbf_model_event_rows(last) + 8);
    repeat (3000) @(posedge clk);
    u_adc.stop_all();
    #(u_adc.period_ns * 2.0);
    triggers[last].lost_row = int'(u_adc.edge_count + 1 - triggers[last].mark);
    for (int p = 0; p < PORTS; p++) hbf_model_port_lost(last, p, triggers[last].lost_row);
    repeat (40000) @(posedge clk);
    report(last);
    u_adc.start_all();
    repeat (40) @(posedge adc_clk);
    holdoff_fire(SPACE_READY, met);

    // the normal spacing
    for (int i = 0; i < 12; i++) fire();
    settle();

    reg_read(addr_of("HOLD_DELAY"), value);
    $display(
        "fast_trigger: %0d triggers, %0d hold-off skips predicted, %0d open within the start latency, %0d exact cycles, %0d at the limit, %0d at the skip cycle, %0d cut early, %0d HOLD_DELAY reads",
        triggers.size(), holdoff_skips, holdoff_open, hold_exact, hold_limits, hold_skip_cases,
        hold_early_cuts, hold_delay_reads);
    check(triggers.size() >= 64, $sformatf("fast_trigger: only %0d triggers", triggers.size()));
    check(holdoff_skips > 0, "fast_trigger: no trigger skipped by the hold-off");
    check(hold_limits > 0 && hold_skip_cases > 0 && hold_early_cuts > 0,
          "fast_trigger: a boundary case was never drawn");
    overruns = overrun_lines();
    check(overruns == 0, $sformatf("fast_trigger: %0d line headers carry overrun", overruns));

    // the skips are latched in STATUS and raise the interrupt
    reg_read(addr_of("STATUS"), value);
    check((value & HOLD_STATUS_SKIPPED) != 0, $sformatf("fast_trigger: STATUS 0x%08h", value));
    check(irq == 1'b1 && hbf_model_irq() == 1, "fast_trigger: irq low with STATUS.SKIPPED set");
    reg_write(addr_of("STATUS"), IRQ_ALL);
    repeat (2) @(posedge clk);
    check(irq == 1'b0 && hbf_model_irq() == 0, "fast_trigger: irq high after STATUS was cleared");
  endtask
