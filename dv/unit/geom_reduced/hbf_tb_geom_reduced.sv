module hbf_tb_geom_reduced;

  import hbf_pkg::*;
  import hbf_tb_table_pkg::*;
  import hbf_geom_pkg::*;

  `include "hbf_delay_ref_imports.svh"
  `include "hbf_tb_seed_check.svh"

  import "DPI-C" function void hbf_ref_channels(int count);

  localparam int unsigned WATCHDOG = 200_000;
  localparam int PROBE = 2;
  localparam int ELEMENT_COUNT = 64;
  localparam int LINES = 4;

  logic clk;
  logic rst_n;

  hbf_ctl_if ctl ();
  hbf_seed_if seed ();

  hbf_geom u_geom (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl.geom),
      .seed (seed.geom)
  );

  // no engine loads, so there are no re-seeds
  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      for (int s = 0; s < SLOTS; s++) seed.loaded_block[e][s] = {1'b1, BLOCK_NONE};
    end
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) $fatal(1, "watchdog expired at cycle %0d", cycle);
  end

  int rows_checked;
  int setups_checked;
  int dones_checked;

  // seed rows, setups and transmit seeds of block 0 against the model
  always @(posedge clk) begin
    if (rst_n && seed.wr_valid) begin
      int line;
      line = int'(seed.wr_slot) * ENGINES + int'(seed.wr_engine);
      check_seed_row(line, 0, int'(seed.wr_group), seed.wr_seed);
      rows_checked++;
    end
    if (rst_n && seed.setup_valid) begin
      check_setup(int'(seed.setup_slot) * ENGINES + int'(seed.setup_engine), seed.setup);
      setups_checked++;
    end
    if (rst_n && seed.done_valid) begin
      int line;
      int plane;
      int distance;
      longint resid;
      longint diff1;
      longint base;
      line = int'(seed.done_slot) * ENGINES + int'(seed.done_engine);
      hbf_ref_tx_seed(line, 0, plane, resid, diff1, distance, base);
      if (seed.done_tx.diff1 != DIFF_W'(diff1) || seed.done_tx.base != TX_W'(base) ||
          seed.done_tx.distance != DIST_W'(distance)) begin
        $fatal(1, "transmit seed line %0d differs from the model", line);
      end
      dones_checked++;
    end
  end

  // a probe with more elements than the reduced build has channels
  task automatic load_probe(input int kind, input int pitch);
    hbf_ref_probe(kind, ELEMENT_COUNT, pitch, 0);
    write_table(ctl, clk, TBL_PROBE, PROBE * 4 + 0, kind);
    write_table(ctl, clk, TBL_PROBE, PROBE * 4 + 1, ELEMENT_COUNT);
    write_table(ctl, clk, TBL_PROBE, PROBE * 4 + 2, pitch);
    write_table(ctl, clk, TBL_PROBE, PROBE * 4 + 3, 0);
    for (int e = 0; e < MAX_ELEMENTS; e++) begin
      hbf_ref_element(e, (2 * e - ELEMENT_COUNT + 1) * pitch / 2, 0, 0, 32767);
      write_table(ctl, clk, TBL_ELEMENT, PROBE * 512 + e * 4 + 0,
                  (2 * e - ELEMENT_COUNT + 1) * pitch / 2);
      write_table(ctl, clk, TBL_ELEMENT, PROBE * 512 + e * 4 + 1, 0);
      write_table(ctl, clk, TBL_ELEMENT, PROBE * 512 + e * 4 + 2, 0);
      write_table(ctl, clk, TBL_ELEMENT, PROBE * 512 + e * 4 + 3, 32767);
    end
  endtask

  task automatic prepare(input int ctx, input int line_pos0, input int line_pos_step,
                         input int steer0, input int steer_step);
    hbf_ref_event(TX_FOCUSED, LINES, 256, 20000, 1540, line_pos0, line_pos_step, steer0, steer_step,
                  0, 0, 240000, 0, 0, 32, 0);
    @(negedge clk);
    ctl.ctx_cfg[ctx] = '0;
    ctl.ctx_cfg[ctx].probe = 2'(PROBE);
    ctl.ctx_cfg[ctx].tx_mode = TX_FOCUSED;
    ctl.ctx_cfg[ctx].lines = 6'(LINES);
    ctl.ctx_cfg[ctx].samples = DEPTH_W'(256);
    ctl.ctx_cfg[ctx].fs_khz = 16'(20000);
    ctl.ctx_cfg[ctx].sound_mps = 12'(1540);
    ctl.ctx_cfg[ctx].line_pos0 = 16'(line_pos0);
    ctl.ctx_cfg[ctx].line_pos_step = 16'(line_pos_step);
    ctl.ctx_cfg[ctx].steer0 = 16'(steer0);
    ctl.ctx_cfg[ctx].steer_step = 16'(steer_step);
    ctl.ctx_cfg[ctx].tx_source_z = 24'(240000);
    ctl.ctx_cfg[ctx].fnum = 8'(32);
    ctl.ctx_allocated[ctx] = 1'b1;
    ctl.prep_valid = 1'b1;
    ctl.prep_ctx = ctx_t'(ctx);
    while (!ctl.prep_start) @(negedge clk);
    @(negedge clk);
    ctl.prep_valid = 1'b0;
    while (!ctl.prep_done) @(negedge clk);
    repeat (8) @(negedge clk);
  endtask

  initial begin
    cycle = 0;
    rows_checked = 0;
    setups_checked = 0;
    dones_checked = 0;
    rst_n = 1'b0;
    ctl.tbl_valid = 1'b0;
    ctl.prep_valid = 1'b0;
    ctl.prep_ctx = '0;
    ctl.ctx_allocated = '0;
    ctl.eng_busy = '0;
    for (int c = 0; c < CONTEXTS; c++) ctl.ctx_cfg[c] = '0;
    for (int c = 0; c < CONTEXTS; c++) ctl.ctx_run[c] = '0;
    for (int e = 0; e < ENGINES; e++) ctl.eng_ctx[e] = '0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    hbf_ref_channels(CHANNELS);

    // linear lines on elements 8 to 17, whose apertures at depth 0 lie inside
    // the 32 channels, so the first bound counts their receive distances
    load_probe(PROBE_LINEAR, 2400);
    prepare(0, 8 * 256, 3 * 256, 0, 0);

    // phased lines centred on element 31.5, of which only 30 and 31 hold lanes
    load_probe(PROBE_PHASED, 1600);
    prepare(1, 31 * 256 + 128, 0, -3000, 2000);

    $display("%0d seed rows, %0d setups and %0d transmit seeds bit-exact", rows_checked,
             setups_checked, dones_checked);
    if (setups_checked != 2 * LINES || dones_checked != 2 * LINES ||
        rows_checked != 2 * LINES * GROUPS)
      $fatal(1, "expected %0d setups and %0d rows", 2 * LINES, 2 * LINES * GROUPS);
    $display("TEST PASSED");
    $finish;
  end

endmodule
