  localparam int unsigned STATUS_PORT_LOST = 32'h2;
  localparam int unsigned STATUS_PORT_MISSING = 32'h400;
  localparam int unsigned TBL_WINDOW_ADDR = 32'h2000;
  localparam int unsigned TBL_OFFSET_ADDR = 32'h3000;
  localparam int unsigned TBL_PROBE_ADDR = 32'h4000;
  localparam int unsigned TBL_IQ_ADDR = 32'h5000;
  localparam int unsigned TBL_ELEMENT_ADDR = 32'h6000;
  localparam int unsigned TBL_ELEMENT_END = 32'h8000;
  localparam int PLANE_ENGINE_TIME = 586;

  // the port status bits, after STATUS itself was compared with the model
  task automatic check_port_status(string name, bit lost);
    int unsigned value;
    reg_read(addr_of("STATUS"), value);
    check(((value & STATUS_PORT_LOST) != 0) == lost, $sformatf(
          "%s: STATUS 0x%08h, PORT_LOST expected %0d", name, value, lost));
    check((value & STATUS_PORT_MISSING) == 0, $sformatf(
          "%s: STATUS 0x%08h with PORT_MISSING", name, value));
  endtask

  // FIGURE_REACH of an entry of the active table, which the read compares
  // with the model
  task automatic read_reach(int entry, output int reach);
    int unsigned value;
    reg_write(addr_of("FIGURE_INDEX"), entry);
    repeat (4) @(posedge clk);
    reg_read(addr_of("FIGURE_REACH"), value);
    reach = int'(value);
  endtask

  // one line at the middle of the connected elements under a plane wave,
  // whose windows all lie after the base at both sizes
  task automatic plane_fields(int fs_khz, int samples, int loss_cycles);
    linear_fields(1, fs_khz, samples);
    set_field("tx_mode", int'(TX_PLANE));
    set_field("loss_cycles", loss_cycles);
  endtask

  // An admitted port is timed against loss_cycles until it has delivered
  // row Z - 1 of the newest event, and against rejoin_cycles from then on.
  // A gap within a few cycles of its timeout could go either way, so none is
  // drawn.
  localparam real GAP_GUARD_CYCLES = 4.0;

  function automatic bit gap_is_loss(int number, int first_row, real gap_cycles, int loss_cycles,
                                     int rejoin_cycles);
    int timeout = (first_row < hbf_model_event_reach(number)) ? loss_cycles : rejoin_cycles;
    if (timeout == 0) return 1'b0;
    if (gap_cycles > real'(timeout) - GAP_GUARD_CYCLES &&
        gap_cycles < real'(timeout) + GAP_GUARD_CYCLES)
      $fatal(1, "gap of %.1f cycles against a timeout of %0d", gap_cycles, timeout);
    return gap_cycles >= real'(timeout);
  endfunction

  // The rate changes lead_periods sample periods of the new rate before the
  // trigger, once the event before has its rows and its spacing, and no
  // earlier than the hold-off allows for the trigger. The change must come
  // after every port has delivered row Z - 1 of the event before.
  task automatic fire_rate_lead(int lead_periods);
    int number = triggers.size();
    int last = number - 1;
    int fs_khz = hbf_model_event_fs_khz(number);
    int spacing = hbf_model_event_rows(last) + gap_margin;
    int reach = hbf_model_event_reach(last);
    longint ready;
    longint lead_cycles;
    longint change_row;
    if (spacing < hbf_model_event_spacing(last)) spacing = hbf_model_event_spacing(last);
    while (u_adc.edge_count < triggers[last].mark + longint'(spacing) - 2) @(posedge adc_clk);

    ready = hbf_model_trigger_ready(number);
    lead_cycles = longint'($ceil(real'(lead_periods + 1) * 1.0e6 / real'(fs_khz) / CLK_PERIOD_NS));
    while (clk_edge_after($realtime) + lead_cycles < ready) @(posedge clk);
    change_row = u_adc.edge_count - triggers[last].mark;
    check(change_row >= longint'(reach) - 1, $sformatf(
          "rate change after row %0d of trigger %0d, before row Z - 1 = %0d", change_row, last,
          reach - 1));
    u_adc.set_rate(fs_khz);
    repeat (lead_periods - 1) @(posedge adc_clk);
    while (clk_edge_after($realtime) < ready) @(posedge clk);
    trigger(2, 0);
    $display("rate change: trigger %0d at %0d kHz, mark %0d, %0d edges after the last",
             number, fs_khz, triggers[number].mark, triggers[number].mark - triggers[last].mark);
    $display("rate change: after row %0d of trigger %0d, whose Z is %0d", change_row, last, reach);
  endtask

  // 40 MS/s with a timeout of 20 cycles, then 10 MS/s six periods before the
  // next trigger, then back to 40 MS/s
  task automatic test_rate_drop();
    int reach[2];
    prepare();
    linear_fields(1, 40000, 120);
    set_field("loss_cycles", 20);
    write_current(0);
    linear_fields(1, 10000, 120);
    set_field("loss_cycles", 200);
    set_field("delay_offset", 64);
    write_current(1);
    start(2);
    fire();
    read_reach(0, reach[0]);
    read_reach(1, reach[1]);
    $display("rate_drop: FIGURE_REACH %0d and %0d, model rows %0d", reach[0], reach[1],
             hbf_model_event_rows(0));
    fire_rate_lead(6);
    fire_rate_lead(6);
    settle();
    for (int t = 0; t < 3; t++) begin
      expect_lines(t, 1);
      check(hbf_model_line_length(t, 0) == 120, $sformatf(
            "rate_drop: trigger %0d model length %0d", t, hbf_model_line_length(t, 0)));
    end
    check_port_status("rate_drop", 1'b0);
  endtask

  // 10 MS/s with a timeout of 60 cycles, then 40 MS/s with 20 cycles, the
  // clocks raised six periods before the second trigger
  task automatic test_rate_rise();
    prepare();
    plane_fields(10000, 120, 60);
    write_current(0);
    plane_fields(40000, 120, 20);
    write_current(1);
    start(2);
    fire();
    fire_rate_lead(6);
    settle();
    for (int t = 0; t < 2; t++) begin
      expect_lines(t, 1);
      check(hbf_model_line_length(t, 0) == 120, $sformatf(
            "rate_rise: trigger %0d model length %0d", t, hbf_model_line_length(t, 0)));
    end
    check_port_status("rate_rise", 1'b0);
  endtask

  // The port misses exactly edges rising edges from the next row on. It is
  // stopped and started at falling edges, where no frame edge is due. The
  // gap lasts edges + 1 sample periods between two entries.
  task automatic miss_edges(int port, int edges, int loss_cycles, int rejoin_cycles);
    int number = triggers.size() - 1;
    int first_row;
    real gap_cycles;
    bit lost;
    string verdict;
    @(negedge adc_clk);
    first_row = int'(u_adc.port_edge[port] + 1 - triggers[number].mark);
    gap_cycles = real'(edges + 1) * u_adc.period_ns / CLK_PERIOD_NS;
    lost = gap_is_loss(number, first_row, gap_cycles, loss_cycles, rejoin_cycles);
    u_adc.stop_port(port);
    repeat (edges) @(negedge adc_clk);
    u_adc.start_port(port);
    if (lost) hbf_model_port_lost(number, port, first_row);
    verdict = lost ? "lost" : "not lost";
    $display("trigger %0d port %0d missed %0d edges from row %0d (Z %0d), gap %.0f cycles, %s",
             number, port, edges, first_row, hbf_model_event_reach(number), gap_cycles, verdict);
  endtask

  // One port misses one edge at 10 MS/s with a timeout of 40 cycles, then
  // two and three edges at 40 MS/s with 20 cycles. Each gap is longer than
  // the timeout and comes before the port has its rows in, so the port is
  // lost, and the event after it runs with the port. The slow events come
  // first, so that no event at 40 MS/s is the newest while the clocks run at
  // 10 MS/s.
  task automatic test_dropout_short();
    int rate[6] = '{10000, 10000, 40000, 40000, 40000, 40000};
    int loss[6] = '{40, 40, 20, 20, 20, 20};
    int missed[6] = '{1, 0, 2, 0, 3, 0};
    int port = PORTS - 1;
    prepare();
    for (int entry = 0; entry < 6; entry++) begin
      linear_fields(ENGINES, rate[entry], 256);
      set_field("loss_cycles", loss[entry]);
      write_current(entry);
    end
    start(6);
    for (int t = 0; t < 6; t++) begin
      fire();
      if (missed[t] > 0) begin
        int rejoin = (loss[(t+1)%6] > loss[t]) ? loss[(t+1)%6] : loss[t];
        wait_rows(100);
        miss_edges(port, missed[t], loss[t], rejoin);
      end
      if (t > 0) expect_lines(t - 1, missed[t-1] == 0);
    end
    settle();
    expect_lines(5, 1);
    check_port_status("dropout_short", 1'b1);
  endtask

  // Entries of 10 MS/s alternate timeouts of 40 and 200 cycles, so the
  // rejoin timeout is 200 throughout. One port misses two edges, a gap of
  // three periods, from row Z - 1 of trigger 0 and from row Z of trigger 2.
  // The first is a loss and the second is not. The port is then two samples
  // late, so the other ports are realigned at trigger 3.
  task automatic test_reach_edge();
    int loss[2] = '{40, 200};
    int port = PORTS - 1;
    int reach[2];
    int first_row[2];
    prepare();
    for (int entry = 0; entry < 2; entry++) begin
      plane_fields(10000, 120, loss[entry]);
      write_current(entry);
    end
    start(2);
    fire();
    read_reach(0, reach[0]);
    read_reach(1, reach[1]);
    first_row[0] = hbf_model_event_reach(0) - 1;
    $display("reach_edge: FIGURE_REACH %0d and %0d, model Z %0d, model rows %0d", reach[0],
             reach[1], hbf_model_event_reach(0), hbf_model_event_rows(0));
    check(first_row[0] > 1, "reach_edge: the event reads no rows after its base");

    wait_rows(first_row[0] - 1);
    miss_edges(port, 2, loss[0], loss[1]);
    fire();

    // Z is F + 4, so row Z - 1 can lie past the last row that a window
    // reads, and the loss then leaves the lines unflagged
    expect_lines(0, 0);
    if (hbf_model_event_rows(0) > first_row[0]) begin
      check(hbf_model_line_flags(0, 0) != 0, "reach_edge: trigger 0 not flagged by the model");
    end else begin
      check(hbf_model_line_flags(0, 0) == 0, "reach_edge: trigger 0 flagged past its rows");
    end
    fire();
    first_row[1] = hbf_model_event_reach(2);
    $display("reach_edge: gaps from row %0d of trigger 0 and row %0d of trigger 2", first_row[0],
             first_row[1]);
    wait_rows(first_row[1] - 1);
    miss_edges(port, 2, loss[0], loss[1]);

    // the other ports discard two samples in the gather window
    fire(0, -1, 1'b0, TRIG_REALIGNED);
    expect_lines(1, 1);
    expect_lines(2, 1);
    settle();
    expect_lines(3, 0);
    check(hbf_model_line_length(2, 0) == 120, $sformatf(
          "reach_edge: trigger 2 model length %0d", hbf_model_line_length(2, 0)));
    check_port_status("reach_edge", 1'b1);
  endtask

  // core resets

  localparam int RESET_SWEEP = 2 * int'(SUPER_CYCLES);
  localparam int RESET_ACCESSES = 3;

  // resets between the events of the sweep, and the clock edge that issued
  // the last release
  int reset_event_every = 13;
  longint release_edge;
  int pulses;

  function automatic longint edge_now();
    return clk_edge_after($realtime) - 1;
  endfunction

  // Core reset of cycles clock edges from the edge just passed. The access
  // is a read presented with the release (0), a read held through the reset
  // (1) or a write presented with the release (2), and it must be accepted
  // at the second edge after the release.
  task automatic core_pulse(int cycles, int access);
    int unsigned mask_value = 32'h0000_02aa;
    logic [31:0] data;
    logic [1:0] resp;
    int edges = 0;
    int unsigned value;
    pulses++;
    $display("%s: reset %0d of %0d cycles after edge %0d, phase %0d, access %0d", test_name, pulses,
             cycles, edge_now(), (edge_now() - release_edge - 1) % longint'(SUPER_CYCLES), access);
    fork
      watch_axi_reset();
    join_none
    rst_n <= 1'b0;
    u_axil.drop();
    if (access == 1) begin
      u_axil.araddr  <= AXIL_ADDR_W'(addr_of("ID"));
      u_axil.arprot  <= 3'b000;
      u_axil.arvalid <= 1'b1;
    end
    repeat (cycles) @(posedge clk);
    hbf_model_core_reset();
    reset_contexts(triggers.size());
    rst_n <= 1'b1;
    release_edge = edge_now();
    u_axil.max_gap = 0;
    fork
      begin
        if (access == 2) u_axil.write(AXIL_ADDR_W'(addr_of("IRQ_MASK")), mask_value, resp);
        else u_axil.read(AXIL_ADDR_W'(addr_of("ID")), data, resp);
      end
      begin
        do begin
          @(posedge clk);
          edges++;
        end while (edges < 16 && !((access == 2) ? s_axil_awvalid && s_axil_awready :
                                   s_axil_arvalid && s_axil_arready));
      end
    join
    u_axil.max_gap = 3;
    check(edges == 2, $sformatf("%s: reset %0d of %0d cycles, access %0d accepted at edge %0d",
                                test_name, pulses, cycles, access, edges));
    check(resp == 2'b00, $sformatf("%s: reset %0d, response %0d", test_name, pulses, resp));
    if (access == 2) hbf_model_reg_write(addr_of("IRQ_MASK"), mask_value);
    else
      check(data == HBF_ID_VALUE, $sformatf("%s: reset %0d, ID 0x%08h", test_name, pulses, data));
  endtask

  // registers that a core reset returns to their reset values
  task automatic check_reset_state();
    int unsigned value;
    reg_read(addr_of("STATUS"), value);
    reg_read(addr_of("IRQ_MASK"), value);
    reg_read(addr_of("TRIGGER_COUNT"), value);
    reg_read(addr_of("SEQ_STATUS"), value);
    reg_read(addr_of("SWAP_STATUS"), value);
    reg_read(addr_of("CTX_STATE"), value);
  endtask

  // Core reset whose first low edge ends cycle phase of the super-frame,
  // counted from the release before it.
  task automatic phase_reset(int phase, int cycles, int access);
    @(posedge clk);
    while (int'((edge_now() - release_edge - 1) % longint'(SUPER_CYCLES)) != phase) @(posedge clk);
    core_pulse(cycles, access);
  endtask

  // What a core reset clears is written again: the registers, the event
  // table, the interpolator sets, the offsets and the probe table. The
  // element, window and I/Q tables are kept through the reset.
  task automatic setup_after_reset();
    int count;
    int gap = u_axil.max_gap;
    hbf_tb_sw_tables(3);
    hbf_tb_sw_frames(FB_BASE, SLOT_STRIDE, LINE_STRIDE, 16, DESC_BASE);
    u_axil.max_gap = 0;
    count = hbf_tb_sw_count();
    for (int i = 0; i < count; i++) begin
      int unsigned addr;
      int unsigned data;
      hbf_tb_sw_get(i, addr, data);
      if (addr >= TBL_WINDOW_ADDR && addr < TBL_OFFSET_ADDR) continue;
      if (addr >= TBL_OFFSET_ADDR + 4 * CHANNELS && addr < TBL_PROBE_ADDR) continue;
      if (addr >= TBL_IQ_ADDR && addr < TBL_ELEMENT_END) continue;
      reg_write(addr, data);
    end
    hbf_tb_sw_clear();
    u_axil.max_gap = gap;
  endtask

  // a short event from a fresh setup, compared in full
  task automatic event_after_short_reset();
    hbf_model_expect_clear();
    u_dram.forget_writes();
    setup_after_reset();
    event_linear(0, ENGINES, 40000, 64);
    start(1);
    fire();
    drain(1000);
    compare_image();
    check_counters();
    expect_lines(triggers.size() - 1, 1);
  endtask

  // a trigger whose event is cut by the next reset, in its rows or in its
  // output
  task automatic start_cut_event(bit in_output);
    int waited = 0;
    int last;
    fire();
    last = triggers.size() - 1;
    if (in_output) begin
      wait_rows(hbf_model_event_rows(last));
      while (u_dram.writes_out() == 0 && !m_axi_awvalid && waited < 3000) begin
        @(posedge clk);
        waited++;
      end
    end else begin
      wait_rows(24);
    end
    report(last);
  endtask

  // Resets of 8 cycles, 19 high and 1 or 2 low with every frame clock
  // stopped, then one or two cycles at every phase of the super-frame. A
  // reset is made in mid-traffic, between events with the clocks running,
  // or with them stopped. Every reset ends with an access in its first
  // cycle and a check of the reset registers, and every reset_event_every
  // resets, and after the last, the block is set up and runs an event.
  task automatic test_short_reset();
    bit in_reset_state;
    void'($value$plusargs("reset_event_every=%d", reset_event_every));
    if (reset_event_every < 1) reset_event_every = 1;
    prepare();
    event_linear(0, ENGINES, 40000, 64);
    start(1);
    fire();
    settle();

    for (int second = 1; second <= 2; second++) begin
      report(triggers.size() - 1);
      u_adc.stop_all();
      @(posedge clk);
      core_pulse(8, 0);
      while (edge_now() - release_edge < 19) @(posedge clk);
      core_pulse(second, second);
      check_reset_state();
      repeat (100) @(posedge clk);
      u_adc.start_all();
      repeat (40) @(posedge adc_clk);
      event_after_short_reset();
    end

    // the sweep, starting in mid-traffic
    start_cut_event(1'b0);
    in_reset_state = 1'b0;
    for (int i = 0; i < RESET_SWEEP; i++) begin
      int phase = (i * 9) % int'(SUPER_CYCLES);
      int cycles = 1 + (i % 2);
      bit stopped = in_reset_state && (i % 3 == 1);
      if (stopped) u_adc.stop_all();
      phase_reset(phase, cycles, i % RESET_ACCESSES);
      check_reset_state();
      if (stopped) begin
        repeat (20) @(posedge clk);
        u_adc.start_all();
      end
      in_reset_state = 1'b1;
      if ((i + 1) % reset_event_every == 0 || i == RESET_SWEEP - 1) begin
        repeat (40) @(posedge adc_clk);
        event_after_short_reset();
        if (i != RESET_SWEEP - 1) begin
          start_cut_event((i / reset_event_every) % 2 == 1);
          in_reset_state = 1'b0;
        end
      end
    end
    $display("short_reset: %0d core resets, %0d triggers", pulses, triggers.size());
  endtask

  // AXI ports in reset

  localparam int TRAFFIC_RESETS = 3;

  typedef enum int {
    POINT_ANY,
    POINT_WRITE_DATA,
    POINT_READ_ADDRESS
  } traffic_point_e;

  int first_cycles;

  // Both ports in the first cycle of a reset. rst_n falls after a rising
  // clock edge or at a falling one, and the pins are read half or a quarter
  // of a period later, before any edge has sampled it.
  task automatic check_first_cycle(string point);
    string names[10] = '{
        "m_axi_awvalid",
        "m_axi_wvalid",
        "m_axi_bready",
        "m_axi_arvalid",
        "m_axi_rready",
        "s_axil_awready",
        "s_axil_wready",
        "s_axil_bvalid",
        "s_axil_arready",
        "s_axil_rvalid"
    };
    logic [9:0] seen;
    string high = "";
    @(negedge rst_n);
    if (clk) @(negedge clk);
    else #(CLK_PERIOD_NS / 4.0);
    seen = {m_axi_awvalid, m_axi_wvalid, m_axi_bready, m_axi_arvalid, m_axi_rready, s_axil_awready,
            s_axil_wready, s_axil_bvalid, s_axil_arready, s_axil_rvalid};
    for (int i = 0; i < 10; i++) if (seen[9-i]) high = {high, " ", names[i]};
    first_cycles++;
    check(seen == '0, $sformatf(
          "axi_reset: reset %0d (%s), first cycle before edge %0d: high:%s, expected every valid and ready 0",
          pulses, point, edge_now() + 1, high));
  endtask

  // a response abandoned by the reset must not come back after it
  task automatic watch_stale_response();
    @(posedge rst_n);
    for (int edge_index = 1; edge_index <= 2; edge_index++) begin
      @(posedge clk);
      check(!s_axil_rvalid && !s_axil_bvalid, $sformatf(
            "axi_reset: reset %0d, rvalid %0b bvalid %0b at edge %0d after it with no request",
            pulses, s_axil_rvalid, s_axil_bvalid, edge_index));
    end
  endtask

  function automatic int bursts_out();
    return u_dram.r_q.size() + u_dram.writes_out();
  endfunction

  // Resets of 8 cycles, 19 high and 1 to 8 low on an idle bus.
  task automatic idle_resets();
    @(posedge clk);
    fork
      check_first_cycle("idle");
    join_none
    core_pulse(8, 0);
    while (edge_now() - release_edge < 19) @(posedge clk);
    fork
      check_first_cycle("idle, 19 cycles after the last");
    join_none
    core_pulse($urandom_range(8, 1), $urandom_range(2, 0));
    check_reset_state();
  endtask

  // A read of IRQ_MASK whose response waits for rready, then a write whose
  // response waits for bready, each cut by a reset. The written value is
  // mirrored to the model, which clears it with the reset.
  task automatic register_resets();
    int unsigned mask_value = $urandom_range(32'h7ff, 1);
    int unsigned addr = addr_of("IRQ_MASK");
    int waited;
    bit address_done;
    bit data_done;

    // read held by rready
    reg_write(addr, mask_value);
    @(posedge clk);
    u_axil.araddr  <= AXIL_ADDR_W'(addr);
    u_axil.arprot  <= 3'b000;
    u_axil.arvalid <= 1'b1;
    u_axil.rready  <= 1'b0;
    do @(posedge clk); while (!(s_axil_arvalid && s_axil_arready));
    u_axil.arvalid <= 1'b0;
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!s_axil_rvalid && waited < 64);
    repeat ($urandom_range(3, 0)) @(posedge clk);
    check(s_axil_rvalid && !s_axil_rready, $sformatf(
          "axi_reset: rvalid %0b rready %0b before the reset of the held read", s_axil_rvalid,
          s_axil_rready));
    fork
      check_first_cycle("read response held");
      watch_stale_response();
    join_none
    core_pulse($urandom_range(8, 1), $urandom_range(1, 0) * 2);
    check_reset_state();

    // write held by bready
    mask_value = $urandom_range(32'h7ff, 1);
    @(posedge clk);
    u_axil.awaddr  <= AXIL_ADDR_W'(addr);
    u_axil.awprot  <= 3'b000;
    u_axil.awvalid <= 1'b1;
    u_axil.wdata   <= mask_value;
    u_axil.wstrb   <= 4'hf;
    u_axil.wvalid  <= 1'b1;
    u_axil.bready  <= 1'b0;
    address_done = 1'b0;
    data_done = 1'b0;
    while (!(address_done && data_done)) begin
      @(posedge clk);
      if (u_axil.awvalid && s_axil_awready) begin
        address_done = 1'b1;
        u_axil.awvalid <= 1'b0;
      end
      if (u_axil.wvalid && s_axil_wready) begin
        data_done = 1'b1;
        u_axil.wvalid <= 1'b0;
      end
    end
    hbf_model_reg_write(addr, mask_value);
    waited = 0;
    do begin
      @(posedge clk);
      waited++;
    end while (!s_axil_bvalid && waited < 64);
    repeat ($urandom_range(3, 0)) @(posedge clk);
    check(s_axil_bvalid && !s_axil_bready, $sformatf(
          "axi_reset: bvalid %0b bready %0b before the reset of the held write", s_axil_bvalid,
          s_axil_bready));
    fork
      check_first_cycle("write response held");
      watch_stale_response();
    join_none
    core_pulse($urandom_range(8, 1), 0);
    check_reset_state();
  endtask

  // two compounded angles of one line per engine, on a fresh setup
  task automatic setup_pair();
    hbf_model_expect_clear();
    u_dram.forget_writes();
    u_dram.latency_cycles = $urandom_range(160, 60);
    setup_after_reset();
    for (int angle = 0; angle < 2; angle++) begin
      linear_fields(ENGINES, 40000, 300);
      set_field("angle", angle);
      set_field("angles", 2);
      set_field("frame_first", angle == 0);
      set_field("frame_last", angle == 1);
      write_current(angle);
    end
    start(2);
    fire();
    fire();
    report(triggers.size() - 1);
  endtask

  // A reset in the second event once its compounding reads have begun and
  // three or more bursts are outstanding. At the write-data and
  // read-address points rst_n falls at the falling clock edge of a cycle in
  // which that valid is high, because a valid of a rising edge is gone
  // again by the cycle that the reset meets.
  task automatic traffic_reset(traffic_point_e point);
    int delay = $urandom_range(64, 0);
    int cycles = $urandom_range(8, 1);
    int waited = 0;
    bit reached;
    setup_pair();
    do begin
      @(negedge clk);
      waited++;
    end while (u_dram.blocks_read.size() == 0 && waited < 20000);
    repeat (delay) @(negedge clk);
    forever begin
      reached = bursts_out() >= 3 && (point == POINT_ANY ||
          point == POINT_WRITE_DATA && m_axi_wvalid || point == POINT_READ_ADDRESS && m_axi_arvalid);
      if (reached || waited >= 20000) break;
      @(negedge clk);
      waited++;
    end
    check(reached, $sformatf("axi_reset: %s with three bursts outstanding not reached", point.name()));
    $display(
        "axi_reset: %s %0d cycles into the reads, DRAM latency %0d, %0d reads and %0d writes outstanding, awvalid %0b wvalid %0b arvalid %0b, reset of %0d cycles",
        point.name(), delay, u_dram.latency_cycles, u_dram.r_q.size(), u_dram.writes_out(),
        m_axi_awvalid, m_axi_wvalid, m_axi_arvalid, cycles);
    if (point == POINT_ANY) @(posedge clk);
    fork
      check_first_cycle(point.name());
    join_none
    core_pulse(cycles, $urandom_range(2, 0));
    check_reset_state();
  endtask

  // Core resets on an idle bus, with register responses waiting for their
  // ready, and with DRAM bursts outstanding. Every valid and ready of both
  // ports is read in the first cycle of each reset, and the bus checkers
  // cover every cycle of it. After the last, a compounded pair runs on a
  // fresh setup and its image must match the model.
  task automatic test_axi_reset();
    $display("axi_reset: %0d channel groups, %0d engines", GROUPS, ENGINES);
    prepare();
    idle_resets();
    register_resets();
    for (int round = 0; round < TRAFFIC_RESETS; round++)
      traffic_reset(traffic_point_e'((round + int'(seed)) % 3));

    setup_pair();
    settle();
    expect_lines(triggers.size() - 2, 1);
    expect_lines(triggers.size() - 1, 1);
    expect_compounded(1'b1);
    check(first_cycles == pulses, $sformatf(
          "axi_reset: %0d first cycles read in %0d resets", first_cycles, pulses));
    $display(
        "axi_reset: %0d core resets with %0d first cycles read at the pins; with power-on, %0d resets and %0d cycles with rst_n low checked on the AXI4 port and %0d on the AXI4-Lite port",
        pulses, first_cycles, u_dram.u_chk.resets, u_dram.u_chk.reset_cycles, axil_reset_cycles);
  endtask

  // The plane-wave line off the end of a wide probe whose engine time E is
  // 586 cycles by the rule of the hold-off figures, and a trigger after it
  // at the spacing of both trigger rules, which must be bound.
  task automatic test_holdoff_plane();
    int engine;
    int headroom;
    int prep;
    int change;
    int spacing;
    longint ready;
    int unsigned value;
    hbf_tb_sw_probe(3, int'(PROBE_LINEAR), 128, 3.0, 0.0);
    prepare();
    hbf_tb_sw_tables(4);
    u_axil.max_gap = 0;
    apply_writes();
    u_axil.max_gap = 3;

    hbf_tb_sw_event_default();
    set_field("probe", 3);
    set_field("lines", 1);
    set_field("line_pos0", -48 * 256);
    set_field("tx_mode", int'(TX_PLANE));
    set_field("tx_origin_x", 822640);
    set_field("tx_angle", 7852);
    set_field("delay_offset", -179);
    set_field("fs_khz", 33566);
    set_field("sound_mps", 1560);
    set_field("fnum", 34);
    set_field("dir_cos", 16384);
    set_field("samples", 32);
    write_current(0);
    linear_fields(1, 33566, 100);
    write_current(1);
    start(2);
    check_active_figures(2);

    fire();
    void'(hbf_model_event_figures(0, engine, headroom, prep, change));
    check(engine == PLANE_ENGINE_TIME, $sformatf(
          "holdoff_plane: model engine time %0d, the rule gives %0d", engine, PLANE_ENGINE_TIME));

    // rows of the event and the least AFE spacing, then the hold-off's ready cycle
    spacing = hbf_model_event_rows(0);
    if (spacing < 32) spacing = 32;
    while (u_adc.edge_count < triggers[0].mark + longint'(spacing) - 2) @(posedge adc_clk);
    ready = hbf_model_trigger_ready(1);
    fire_at(ready);
    $display(
        "holdoff_plane: E %0d H %0d Q %0d W %0d, rows %0d, trigger 1 at cycle %0d, %0d after trigger 0, ready %0d",
        engine, headroom, prep, change, hbf_model_event_rows(0), trigger_cycle[1],
        trigger_cycle[1] - trigger_cycle[0], ready - trigger_cycle[0]);
    wait_outcome(1);
`ifndef HBF_TB_GATE
    check(trigger_outcome.exists(1) && trigger_outcome[1] == OUTCOME_BOUND,
          "holdoff_plane: trigger 1 not bound");
`endif
    reg_read(addr_of("HOLD_DELAY"), value);
    settle();
    expect_lines(0, 1);
    expect_lines(1, 1);
  endtask

  task automatic run_corner_test(string name, output bit found);
    found = 1'b1;
    case (name)
      "rate_drop": test_rate_drop();
      "rate_rise": test_rate_rise();
      "reach_edge": test_reach_edge();
      "dropout_short": test_dropout_short();
      "short_reset": test_short_reset();
      "holdoff_plane": test_holdoff_plane();
      "axi_reset": test_axi_reset();
      default: found = 1'b0;
    endcase
  endtask
