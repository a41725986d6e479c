  import "DPI-C" function void hbf_tb_sw_clear();
  import "DPI-C" function void hbf_tb_sw_event_default();
  import "DPI-C" function int hbf_tb_sw_event_set(
    string field,
    int value
  );
  import "DPI-C" function void hbf_tb_sw_event_write(int entry);
  import "DPI-C" function void hbf_tb_sw_probe(
    int  probe,
    int  kind,
    int  elements,
    real pitch_mm,
    real radius_mm
  );
  import "DPI-C" function void hbf_tb_sw_tables(int probes);
  import "DPI-C" function void hbf_tb_sw_frames(
    longint unsigned fb_base,
    int unsigned slot_stride,
    int unsigned line_stride,
    int slots,
    longint unsigned desc_base
  );
  import "DPI-C" function void hbf_tb_sw_start(
    int sequence_length,
    int unsigned irq_mask
  );
  import "DPI-C" function void hbf_tb_sw_swap(int sequence_length);
  import "DPI-C" function void hbf_tb_sw_timing(
    int gather_cycles,
    int loss_cycles
  );
  import "DPI-C" function int hbf_tb_sw_count();
  import "DPI-C" function void hbf_tb_sw_get(
    int i,
    output int unsigned addr,
    output int unsigned data
  );

  typedef struct {
    longint mark;
    int unsigned missing;
    int unsigned flags;
    int lost_row;
    bit reported;
  } trigger_t;

  string test_name;
  int unsigned seed;
  longint cycle;
  longint watchdog_cycles = 2_000_000;
  trigger_t triggers[$];

  // one core cycle counter for every timeout
  always @(posedge clk) begin
    cycle++;
    if (cycle == watchdog_cycles)
      $fatal(1, "watchdog: test %s still running after %0d cycles", test_name, cycle);
  end

  // no transfer accepted while the core is in reset
  a_axil_reset :
  assert property (@(posedge clk) !rst_n && $past(
      !rst_n
  ) |-> !(s_axil_awvalid && s_axil_awready) && !(s_axil_wvalid && s_axil_wready) &&
      !(s_axil_arvalid && s_axil_arready));

  // Every valid and ready of the register slave is low while rst_n is low,
  // from the first cycle, in which no edge has sampled it yet.
  longint axil_reset_cycles;
  int axil_reset_run;

  always @(posedge clk) begin
    if (!rst_n) axil_reset_cycles++;
    axil_reset_run <= rst_n ? 0 : axil_reset_run + 1;
  end

  a_axil_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !s_axil_awready && !s_axil_wready &&
      !s_axil_bvalid && !s_axil_arready && !s_axil_rvalid)
  else
    fail($sformatf(
        "AXI4-Lite slave in cycle %0d of a reset, ending at edge %0d: awready %0b wready %0b bvalid %0b arready %0b rvalid %0b, expected all 0",
        $sampled(axil_reset_run) + 1, clk_edge_after($realtime) - 1, $sampled(s_axil_awready),
        $sampled(s_axil_wready), $sampled(s_axil_bvalid), $sampled(s_axil_arready),
        $sampled(s_axil_rvalid)));

  function automatic void init_plusargs();
    if (!$value$plusargs("test=%s", test_name)) test_name = "smoke";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("test %s seed %0d", test_name, seed);
  endfunction

  // bring the core and every AFE domain out of reset
  task automatic startup();
    init_plusargs();
    hbf_model_init(GROUPS, ENGINES, BANK_WORDS);
    reset_contexts(0);

    // Point targets and a little noise, so that no image is all zeros. The
    // accuracy and random tests set their own scenes.
    hbf_model_scene_level(2000, 3);
    hbf_model_scene(SCENE_POINTS, seed);
    rst_n = 1'b0;
    for (int p = 0; p < PORTS; p++) u_adc.set_skew(p, 1.2 * real'(p % 4));
    repeat (4) @(posedge adc_clk);
    release_afe_resets();
    repeat (8) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);
  endtask

  task automatic release_afe_resets();
    afe_release = 1'b1;
    repeat (2) @(posedge adc_clk);
  endtask

  // reset of the core domain alone; the model keeps tables and memory
  task automatic core_reset(int cycles);
    @(posedge clk);
    rst_n <= 1'b0;
    u_axil.drop();
    repeat (cycles) @(posedge clk);
    hbf_model_core_reset();
    reset_contexts(triggers.size());
    rst_n <= 1'b1;
  endtask

  // register access, checked against the model and mirrored to it
  task automatic reg_write(int unsigned addr, int unsigned data);
    logic [1:0] resp;
    int okay = hbf_model_reg_okay(addr, 1);
    u_axil.write(AXIL_ADDR_W'(addr), data, resp);
    check((resp == 2'b00) == (okay != 0), $sformatf(
          "write 0x%04h: response %0d, model expects %s", addr, resp, okay ? "OKAY" : "SLVERR"));
    hbf_model_reg_write(addr, data);
  endtask

  task automatic reg_read(int unsigned addr, output int unsigned data);
    logic [1:0] resp;
    logic [31:0] value;
    int unsigned expected;
    int unsigned mask;
    int okay = hbf_model_reg_okay(addr, 0);
    u_axil.read(AXIL_ADDR_W'(addr), value, resp);
    hbf_model_reg_read(addr, expected, mask);
    data = value;
    check((resp == 2'b00) == (okay != 0), $sformatf(
          "read 0x%04h: response %0d, model expects %s", addr, resp, okay ? "OKAY" : "SLVERR"));
    check(((value ^ expected) & mask) == 0, $sformatf(
          "read 0x%04h: 0x%08h, model expects 0x%08h under mask 0x%08h", addr, value, expected, mask
          ));
  endtask

  task automatic reg_read_raw(int unsigned addr, output int unsigned data);
    logic [1:0] resp;
    logic [31:0] value;
    u_axil.read(AXIL_ADDR_W'(addr), value, resp);
    check(resp == 2'b00, $sformatf("read 0x%04h: response %0d", addr, resp));
    data = value;
  endtask

  // perform the writes the programming formed, then forget them
  task automatic apply_writes();
    int count = hbf_tb_sw_count();
    for (int i = 0; i < count; i++) begin
      int unsigned addr;
      int unsigned data;
      hbf_tb_sw_get(i, addr, data);
      reg_write(addr, data);
    end
    hbf_tb_sw_clear();
  endtask

  // fire the next trigger; the previous one's outcome is known from its mark
  task automatic trigger(int hold_samples = 2, int unsigned missing = 0, int unsigned flags = 0);
    longint mark;
    int number = triggers.size();
    u_adc.fire_trigger(hold_samples, mark);
    u_dram.trigger_cycle = u_dram.cycle;
    triggers.push_back('{mark: mark, missing: missing, flags: flags, lost_row: -1, reported: 0});
    if (number > 0) report(number - 1);
  endtask

  // The context probe tells whether the trigger was bound, skipped or found
  // no context, and the model runs it the same way.
  task automatic report(int number);
    int data_end = -1;
    int unsigned flags = triggers[number].flags;
    int waited = 0;
    if (triggers[number].reported) return;
`ifdef HBF_TB_GATE
    // A netlist has no context probe, so every trigger is taken as bound. A
    // skip still fails the run through SKIP_COUNT and the image.
`else
    while (!trigger_outcome.exists(number) && waited < 4000) begin
      @(posedge clk);
      waited++;
    end
    if (!trigger_outcome.exists(number)) fail($sformatf("trigger %0d: its start was never seen", number));
    else if (trigger_outcome[number] == OUTCOME_SKIPPED) flags |= TRIG_SKIPPED;
    else if (trigger_outcome[number] == OUTCOME_NO_CONTEXT) flags |= TRIG_NO_CONTEXT;
    compare_holdoff(number);
`endif

    // The spacing to the next trigger is passed even past the event's last
    // row, because the model places the rows before the next base with it.
    // Without it the early windows of the next event go uncompared.
    if (number + 1 < triggers.size()) begin
      data_end = int'(triggers[number+1].mark - triggers[number].mark);
    end else if (triggers[number].lost_row >= 0) begin
      data_end = triggers[number].lost_row;
      if (data_end >= hbf_model_event_rows(number)) data_end = -1;
    end
    hbf_model_trigger(number, data_end, triggers[number].missing, flags);
    triggers[number].reported = 1'b1;
  endtask

  // The hold-off skips that the model predicts from the trigger cycles must
  // be exactly the block's, and a skip that it does not predict is one of the
  // backstop.
  int holdoff_skips;
  int backstop_skips;
  int holdoff_open;

  function automatic void compare_holdoff(int number);
    int predicted = hbf_model_trigger_holdoff(number);
    if (!trigger_outcome.exists(number) || predicted < 0) return;
    if (predicted == 2) begin
      holdoff_open++;
      $display("trigger %0d at cycle %0d: %s, open within start latency %0d to %0d", number,
               trigger_cycle[number], trigger_outcome[number].name(), latency_least[number],
               latency_most[number]);
    end else if (predicted == 1) begin
      holdoff_skips++;
      check(trigger_outcome[number] != OUTCOME_BOUND, $sformatf(
            "trigger %0d at cycle %0d: bound, the model's hold-off skips it", number,
            trigger_cycle[number]));
    end else if (trigger_outcome[number] == OUTCOME_SKIPPED) begin
      backstop_skips++;
      check(backstop_allowed, $sformatf(
            "trigger %0d at cycle %0d: skipped, the model's hold-off binds it with delay %0d", number,
            trigger_cycle[number], hbf_model_trigger_delay(number)));
    end
  endfunction

  // every ADC edge of the event has passed and the port has been quiet
  task automatic drain(int quiet_cycles = 4000);
    int quiet = 0;
    int writes = u_dram.writes_done;
    if (triggers.size() > 0) begin
      int last = triggers.size() - 1;
      longint end_edge = triggers[last].mark + longint'(hbf_model_event_rows(last)) + 16;
      while (u_adc.running && u_adc.edge_count < end_edge) @(posedge clk);
      report(last);
    end
    while (quiet < quiet_cycles) begin
      @(posedge clk);
      if (u_dram.writes_done != writes || u_dram.writes_out() != 0 || m_axi_awvalid ||
            m_axi_arvalid || m_axi_rvalid) begin
        quiet  = 0;
        writes = u_dram.writes_done;
      end else begin
        quiet++;
      end
    end
  endtask

  // compounded blocks of the last image comparison
  int compound_compared;
  int compound_met_write;
  int compound_skipped;

  // every expected word is in memory, and nothing else was written
  function automatic void compare_image();
    bit expected[longint];
    bit compared_blocks[longint];
    int count = hbf_model_expect_count();
    int missing = 0;
    int wrong = 0;
    int stray = 0;
    check(count > 0, "the model expects no memory words");
    for (int i = 0; i < count; i++) begin
      longint unsigned addr;
      int unsigned data;
      int unsigned mask;
      hbf_model_expect_get(i, addr, data, mask);
      expected[longint'(addr)/4] = 1'b1;
      if (mask == 0) continue;
      checks++;
      compared_blocks[longint'(addr)/64] = 1'b1;
      if (!u_dram.was_written(longint'(addr))) begin
        missing++;
        if (missing <= 10)
          fail($sformatf("memory 0x%010h: never written, expected 0x%08h", addr, data));
      end else if (((u_dram.peek(longint'(addr)) ^ data) & mask) != 0) begin
        wrong++;
        if (wrong <= 10)
          fail($sformatf(
               "memory 0x%010h: 0x%08h, expected 0x%08h under mask 0x%08h",
               addr,
               u_dram.peek(
                   longint'(addr)
               ),
               data,
               mask
               ));
      end
    end
    foreach (u_dram.written[word]) begin
      if (!expected.exists(word)) begin
        stray++;
        if (stray <= 10)
          fail($sformatf("memory 0x%010h: written outside the expected image", word * 4));
      end
    end
    checks++;
    $display("image: %0d words expected, %0d missing, %0d wrong, %0d stray", count, missing, wrong,
             stray);
    if (missing + wrong + stray > 0) errors++;

    // Every block read back for compounding holds the sum over its angles,
    // so it counts as compared when any of its words was.
    compound_compared  = 0;
    compound_met_write = 0;
    compound_skipped   = 0;
    foreach (u_dram.blocks_read[block]) begin
      if (compared_blocks.exists(block)) begin
        compound_compared++;
        if (u_dram.blocks_met_write.exists(block)) compound_met_write++;
      end else begin
        compound_skipped++;
      end
    end
    $display("compound: %0d blocks compared, %0d met a write in flight, %0d not compared",
             compound_compared, compound_met_write, compound_skipped);
  endfunction

  // Compounded blocks of the last comparison. Where no block may go
  // unchecked, a block read back but left out of the image fails.
  function automatic void expect_compounded(bit every_block);
    check(compound_compared > 0, "compound: no compounded block was compared");
    if (every_block)
      check(compound_skipped == 0, $sformatf(
            "compound: %0d blocks read back for compounding were not compared", compound_skipped));
  endfunction

  // the delay target is 1/16 sample against the exact round trip
  function automatic void report_delays();
`ifdef HBF_TB_GATE
    $display("delay: no delay monitor in a netlist");
    return;
`endif
    if (dly_check_enable) check(dly_checks > 0, "no delay was observed");
    if (dly_checks == 0) return;
    $display("delay: %0d lane delays, %0d mismatches, latency %0d", dly_checks, dly_mismatches,
             dly_latency);
    check(dly_mismatches == 0, $sformatf("%0d delays differ from the model", dly_mismatches));
    if (dly_error_count > 0) begin
      $display("delay error: max %.4f mean %.5f mean abs %.4f sample over %0d delays", dly_error_max,
               dly_error_sum / real'(dly_error_count), dly_error_abs_sum / real'(dly_error_count),
               dly_error_count);
      check(dly_error_max <= 1.0 / 16.0, $sformatf(
            "delay error %.4f sample exceeds 1/16", dly_error_max));
    end
  endfunction

  function automatic void report_traffic();
    $display(
        "dram: %0d writes, %0d reads (%0d of unwritten memory), %0d/%0d write/read errors, max out %0d/%0d",
        u_dram.writes_done, u_dram.reads_done, u_dram.unwritten_reads, u_dram.write_errors,
        u_dram.read_errors, u_dram.max_writes_out, u_dram.max_reads_out);
    if (u_dram.unwritten_reads > 0)
      $display("dram: first read of unwritten memory at 0x%010h", u_dram.first_unwritten_read);
    check(u_dram.hazards == 0, $sformatf("%0d reads overlapped writes in flight", u_dram.hazards));
    check(u_dram.protocol_errors == 0, $sformatf("%0d AXI protocol errors", u_dram.protocol_errors));
  endfunction

  task automatic finish_test();
    report_delays();
    report_traffic();
`ifdef HBF_TB_GATE
    $display("triggers: %0d fired, outcomes not probed", triggers.size());
`else
    $display("triggers: %0d, %0d skipped, %0d met a state the rule leaves open by a cycle",
             trigger_outcome.size(), skips_seen, rule_open);
    $display("hold-off: %0d skips predicted, %0d skips of the backstop", holdoff_skips,
             backstop_skips);
`endif
    if (errors == 0 && checks > 0) begin
      $display("%0d checks", checks);
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "TEST FAILED: %0d errors in %0d checks", errors, checks);
    end
  endtask
