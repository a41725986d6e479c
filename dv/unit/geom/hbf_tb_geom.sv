module hbf_tb_geom;

  import hbf_pkg::*;
  import hbf_tb_table_pkg::*;
  import hbf_geom_pkg::*;

  `include "hbf_delay_ref_imports.svh"
  `include "hbf_tb_seed_check.svh"

  import "DPI-C" function void hbf_ref_line(
    int l,
    output longint ox,
    output longint oz,
    output longint dx,
    output longint dz,
    output longint s2,
    output longint scale
  );

  localparam int unsigned WATCHDOG = 6_000_000;
  localparam int PROBE = 1;

  logic clk;
  logic rst_n;

  hbf_ctl_if ctl ();
  hbf_seed_if seed ();
  hbf_dly_if dly ();
  logic [BLOCK_W-1:0] loaded_block[SLOTS];

  hbf_geom u_geom (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl.geom),
      .seed (seed.geom)
  );

  hbf_dly #(
      .ENGINE_INDEX(0)
  ) u_dly (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctl         (ctl.engine),
      .seed        (seed.engine),
      .dly         (dly.dly),
      .loaded_block(loaded_block)
  );

  // only engine 0 runs; the others never load, so they are never re-seeded
  always_comb begin
    for (int e = 0; e < ENGINES; e++) begin
      for (int s = 0; s < SLOTS; s++) begin
        seed.loaded_block[e][s] = (e == 0) ? loaded_block[s] : {1'b1, BLOCK_NONE};
      end
    end
  end

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  longint rows_checked;
  longint setups_checked;
  longint dones_checked;
  longint results_checked;
  int lines_in_event;
  int abort_depth;
  int prep_abort_cycles;
  int resets_done;

  // every seed row, setup and transmit seed against the model
  always @(posedge clk) begin
    if (rst_n && seed.wr_valid) begin
      int line;
      line = int'(seed.wr_slot) * ENGINES + int'(seed.wr_engine);
      check_seed_row(line, loaded_block_of(seed.wr_engine, seed.wr_slot), int'(seed.wr_group),
                     seed.wr_seed);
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
      hbf_ref_tx_seed(line, int'(seed.done_block), plane, resid, diff1, distance, base);
      if (seed.done_tx.plane != plane[0] || seed.done_tx.diff1 != DIFF_W'(diff1) ||
          seed.done_tx.base != TX_W'(base) ||
          (plane == 0 && (seed.done_tx.resid != RESID_W'(resid) || seed.done_tx.distance != DIST_W'(distance)))) begin
        $fatal(
            1,
            "transmit seed line %0d block %0d: got q %0d g %0d base %0d, model q %0d g %0d base %0d",
            line, seed.done_block, seed.done_tx.distance, seed.done_tx.diff1, seed.done_tx.base,
            distance, diff1, base);
      end
      dones_checked++;
    end
  end

  // preparation time of every line and event
  hbf_tb_prep_monitor u_prep (
      .clk       (clk),
      .rst_n     (rst_n),
      .prep_start(ctl.prep_start),
      .prep_done (ctl.prep_done),
      .seed      (seed.engine)
  );

  // line constants against the model
  always @(posedge clk) begin
    if (rst_n && u_geom.line_write) begin
      longint ox;
      longint oz;
      longint dx;
      longint dz;
      longint s2;
      longint scale;
      hbf_ref_line(int'(u_geom.line_index), ox, oz, dx, dz, s2, scale);
      if (u_geom.line_const.origin_x != COORD_W'(ox) || u_geom.line_const.origin_z != COORD_W'(oz) ||
          u_geom.line_const.dir_x != DIR_W'(dx) || u_geom.line_const.dir_z != DIR_W'(dz) ||
          u_geom.line_const.s2 != S2_W'(s2) || u_geom.line_scale != 32'(scale)) begin
        $fatal(
            1,
            "line %0d constants: got %0d %0d %0d %0d %0d scale %0d, model %0d %0d %0d %0d %0d scale %0d",
            u_geom.line_index, u_geom.line_const.origin_x, u_geom.line_const.origin_z,
            u_geom.line_const.dir_x, u_geom.line_const.dir_z, u_geom.line_const.s2,
            u_geom.line_scale, ox, oz, dx, dz, s2, scale);
      end
    end
  end

  // the block of a row is the one its slot will load next
  int pending_block[ENGINES][SLOTS];

  function automatic int loaded_block_of(input logic [ENGINE_W-1:0] engine,
                                         input logic [SLOT_W-1:0] slot);
    return pending_block[engine][slot];
  endfunction

  always @(posedge clk) begin
    if (rst_n && seed.done_valid) begin
      pending_block[seed.done_engine][seed.done_slot] <= int'(seed.done_block) + 1;
    end
  end

  // lane delays of engine 0 against the model
  typedef struct {
    int line;
    int depth;
    int group;
  } expect_t;

  expect_t expected[$];

  always @(posedge clk) begin
    if (rst_n && dly.out_valid) begin
      expect_t entry;
      if (expected.size() == 0) $fatal(1, "out_valid without a command");
      entry = expected.pop_front();
      for (int lane = 0; lane < LANES; lane++) begin
        int index;
        int frac;
        int dir_ok;
        int distance;
        hbf_ref_delay(entry.line, entry.depth, entry.group * LANES + lane, index, frac, dir_ok,
                      distance);
        if ($signed(
                dly.out_index[lane]
            ) != index || dly.out_frac[lane] != FRAC_W'(frac) ||
                dly.out_dir_ok[lane] != dir_ok[0]) begin
          $fatal(1, "line %0d depth %0d element %0d: got %0d/%0d/%0d, model %0d/%0d/%0d",
                 entry.line, entry.depth, entry.group * LANES + lane, $signed(dly.out_index[lane]),
                 dly.out_frac[lane], dly.out_dir_ok[lane], index, frac, dir_ok);
        end
        results_checked++;
      end
    end
  end

  int probe_kind;
  int probe_count;
  int probe_pitch;
  int probe_radius;

  task automatic load_probe(input int kind, input int count, input int pitch, input int radius);
    probe_kind   = kind;
    probe_count  = count;
    probe_pitch  = pitch;
    probe_radius = radius;
    hbf_ref_probe(kind, count, pitch, radius);
    write_table(ctl, clk, TBL_PROBE, PROBE * 4 + 0, kind);
    write_table(ctl, clk, TBL_PROBE, PROBE * 4 + 1, count);
    write_table(ctl, clk, TBL_PROBE, PROBE * 4 + 2, pitch);
    write_table(ctl, clk, TBL_PROBE, PROBE * 4 + 3, radius);
    for (int e = 0; e < MAX_ELEMENTS; e++) begin
      int x;
      int z;
      int nx;
      int nz;
      if (kind == PROBE_CONVEX) begin
        real phi;
        phi = real'(e - 63.5) * real'(pitch) / real'(radius);
        x   = int'($rtoi($floor(real'(radius) * $sin(phi) + 0.5)));
        z   = int'($rtoi($floor(real'(radius) * $cos(phi) - real'(radius) + 0.5)));
        nx  = int'($rtoi($floor(32767.0 * $sin(phi) + 0.5)));
        nz  = int'($rtoi($floor(32767.0 * $cos(phi) + 0.5)));
      end else begin
        x  = (2 * e - 127) * pitch / 2;
        z  = 0;
        nx = 0;
        nz = 32767;
      end
      hbf_ref_element(e, x, z, nx, nz);
      write_table(ctl, clk, TBL_ELEMENT, PROBE * 512 + e * 4 + 0, x);
      write_table(ctl, clk, TBL_ELEMENT, PROBE * 512 + e * 4 + 1, z);
      write_table(ctl, clk, TBL_ELEMENT, PROBE * 512 + e * 4 + 2, nx);
      write_table(ctl, clk, TBL_ELEMENT, PROBE * 512 + e * 4 + 3, nz);
    end
  endtask

  // a core reset with a table write in the first cycle out of it, then the
  // whole probe of the event before it
  task automatic core_reset();
    @(negedge clk);
    dly.cmd_valid = 1'b0;
    rst_n = 1'b0;
    ctl.prep_valid = 1'b0;
    ctl.ctx_allocated = '0;
    for (int e = 0; e < ENGINES; e++) ctl.eng_ctx[e] = '0;
    for (int c = 0; c < CONTEXTS; c++) ctl.ctx_run[c] = '0;
    repeat (3) @(negedge clk);
    expected.delete();
    rst_n = 1'b1;
    ctl.tbl_valid = 1'b1;
    ctl.tbl_id = TBL_PROBE;
    ctl.tbl_index = TBL_INDEX_W'(PROBE * 4);
    ctl.tbl_data = probe_kind;
    @(negedge clk);
    ctl.tbl_valid = 1'b0;
    load_probe(probe_kind, probe_count, probe_pitch, probe_radius);
    resets_done++;
  endtask

  task automatic run_event(input int ctx, input int tx_mode, input int lines, input int samples,
                           input int fs_khz, input int line_pos0, input int line_pos_step,
                           input int steer0, input int steer_step, input int origin_x,
                           input int source_x, input int source_z, input int tx_angle,
                           input int delay_offset, input int fnum, input int dir_cos);
    int slots;
    int buffer;
    int start_cycle;
    hbf_ref_event(tx_mode, lines, samples, fs_khz, 1540, line_pos0, line_pos_step, steer0,
                  steer_step, origin_x, source_x, source_z, tx_angle, delay_offset, fnum, dir_cos);
    lines_in_event = lines;
    buffer = ctx % 2;
    for (int e = 0; e < ENGINES; e++) begin
      for (int s = 0; s < SLOTS; s++) pending_block[e][s] = 0;
    end
    @(negedge clk);
    ctl.ctx_cfg[ctx] = '0;
    ctl.ctx_cfg[ctx].probe = 2'(PROBE);
    ctl.ctx_cfg[ctx].tx_mode = tx_mode_e'(tx_mode);
    ctl.ctx_cfg[ctx].lines = 6'(lines);
    ctl.ctx_cfg[ctx].samples = DEPTH_W'(samples);
    ctl.ctx_cfg[ctx].fs_khz = 16'(fs_khz);
    ctl.ctx_cfg[ctx].sound_mps = 12'(1540);
    ctl.ctx_cfg[ctx].line_pos0 = 16'(line_pos0);
    ctl.ctx_cfg[ctx].line_pos_step = 16'(line_pos_step);
    ctl.ctx_cfg[ctx].steer0 = 16'(steer0);
    ctl.ctx_cfg[ctx].steer_step = 16'(steer_step);
    ctl.ctx_cfg[ctx].tx_origin_x = 24'(origin_x);
    ctl.ctx_cfg[ctx].tx_source_x = 24'(source_x);
    ctl.ctx_cfg[ctx].tx_source_z = 24'(source_z);
    ctl.ctx_cfg[ctx].tx_angle = 16'(tx_angle);
    ctl.ctx_cfg[ctx].delay_offset = 16'(delay_offset);
    ctl.ctx_cfg[ctx].fnum = 8'(fnum);
    ctl.ctx_cfg[ctx].dir_cos = 16'(dir_cos);
    ctl.ctx_allocated[ctx] = 1'b1;
    for (int e = 0; e < ENGINES; e++) ctl.eng_ctx[e] = ctx_t'(ctx);
    u_prep.buffer = buffer;
    ctl.prep_valid = 1'b1;
    ctl.prep_ctx = ctx_t'(ctx);
    while (!ctl.prep_start) @(negedge clk);
    start_cycle = int'(cycle);
    @(negedge clk);
    ctl.prep_valid = 1'b0;
    if (prep_abort_cycles >= 0) begin
      while (int'(cycle) < start_cycle + prep_abort_cycles) @(negedge clk);
      core_reset();
      $display("reset %0d cycles into the preparation of ctx %0d", prep_abort_cycles, ctx);
      prep_abort_cycles = -1;
      return;
    end
    while (!ctl.prep_done) @(negedge clk);
    u_prep.check_event($sformatf("probe kind %0d", probe_kind), lines, int'(cycle) - start_cycle);

    // engine 0 runs its lines
    slots = (lines + ENGINES - 1) / ENGINES;
    if (slots > SLOTS) slots = SLOTS;
    for (int depth = 0; depth < samples; depth++) begin
      if (depth == abort_depth) begin
        core_reset();
        abort_depth = -1;
        $display("reset at depth %0d of ctx %0d", depth, ctx);
        return;
      end
      for (int slot = 0; slot < slots; slot++) begin
        if (depth % SEED_BLOCK == 0) begin
          while (!(dly.seed_valid[buffer][slot] && dly.seed_block[buffer][slot] == BLOCK_W'(depth / SEED_BLOCK)
                   && dly.setup_valid[buffer][slot])) begin
            @(negedge clk);
            dly.cmd_valid = 1'b0;
          end
        end
        for (int k = 0; k < GROUPS; k++) begin
          @(negedge clk);
          dly.cmd_valid = 1'b1;
          dly.cmd_ctx   = ctx_t'(ctx);
          dly.cmd_slot  = SLOT_W'(slot);
          dly.cmd_group = GROUP_W'(k % GROUPS);
          dly.cmd_depth = depth_t'(depth);
          expected.push_back('{line: slot * ENGINES, depth: depth, group: k % GROUPS});
        end
        if (slots * GROUPS < 8) begin
          repeat (8 - slots * GROUPS) begin
            @(negedge clk);
            dly.cmd_valid = 1'b0;
          end
        end
      end
    end
    @(negedge clk);
    dly.cmd_valid = 1'b0;
    repeat (DLY_LAT + 4) @(negedge clk);
    if (expected.size() != 0) $fatal(1, "%0d commands without a result", expected.size());
    dly.release_valid = 1'b1;
    dly.release_buf   = ctx[0];
    @(negedge clk);
    dly.release_valid = 1'b0;
    ctl.ctx_allocated[ctx] = 1'b0;
    $display("event ctx %0d mode %0d: rows %0d setups %0d transmit seeds %0d lane results %0d",
             ctx, tx_mode, rows_checked, setups_checked, dones_checked, results_checked);
  endtask

  int unsigned seed_arg;
  int timed_lines[3] = '{1, 8, 32};

  initial begin
    if (!$value$plusargs("seed=%d", seed_arg)) seed_arg = 1;
    cycle = 0;
    rows_checked = 0;
    setups_checked = 0;
    dones_checked = 0;
    results_checked = 0;
    rst_n = 1'b0;
    abort_depth = -1;
    prep_abort_cycles = -1;
    resets_done = 0;
    u_prep.over = 0;
    u_prep.checked = 0;
    ctl.tbl_valid = 1'b0;
    ctl.prep_valid = 1'b0;
    ctl.prep_ctx = '0;
    ctl.ctx_allocated = '0;
    ctl.eng_busy = '0;
    for (int c = 0; c < CONTEXTS; c++) ctl.ctx_cfg[c] = '0;
    for (int e = 0; e < ENGINES; e++) ctl.eng_ctx[e] = '0;
    for (int c = 0; c < CONTEXTS; c++) ctl.ctx_run[c] = '0;
    dly.cmd_valid = 1'b0;
    dly.release_valid = 1'b0;
    dly.release_buf = 1'b0;
    repeat (4) @(negedge clk);
    rst_n = 1'b1;

    load_probe(PROBE_LINEAR, 128, 2400, 0);
    run_event(0, TX_FOCUSED, 17, 1100, 40000, 20 * 256 + 77, 5 * 256 + 3, -3000, 400, 1200, -8000,
              240000, 0, -5, 32, 23170);
    run_event(1, TX_PLANE, 9, 600, 10000, 3 * 256, 13 * 256 + 100, 2500, -600, -30000, 0, 0, 3000,
              7, 64, 0);
    run_event(2, TX_DIVERGING, 8, 300, 20000, 64 * 256, 0, 0, 0, 0, 0, -120000, 0, 0, 16, 16384);

    // 32 lines at 10 MS/s
    run_event(3, TX_FOCUSED, 32, 300, 10000, 4 * 256, 3 * 256 + 50, -1500, 150, 0, 0, 320000, 0, 0,
              32, 0);

    // focal crossing inside the line
    run_event(0, TX_FOCUSED, 9, 700, 10000, 30 * 256, 3 * 256, -2000, 600, 0, 2000, 320000, 0, 0,
              32, 0);

    // reset in mid-event, with a re-seed pending, then a new event at once
    abort_depth = 700;
    run_event(1, TX_FOCUSED, 17, 1100, 40000, 30 * 256, 4 * 256, 2000, -300, 0, 6000, 300000, 0, 0,
              40, 0);
    run_event(0, TX_PLANE, 6, 400, 40000, 12 * 256, 20 * 256, -1200, 500, 9000, 0, 0, -2000, 0, 32,
              0);
    load_probe(PROBE_PHASED, 64, 1600, 0);
    run_event(1, TX_FOCUSED, 12, 520, 40000, 31 * 256 + 128, 0, -8000, 1400, 0, 20000, 400000, 0, 3,
              80, 0);
    load_probe(PROBE_CONVEX, 128, 3600, 480000);
    run_event(2, TX_FOCUSED, 10, 700, 20000, 10 * 256 + 40, 11 * 256, -2000, 500, 0, 0, 500000, 0,
              0, 48, 0);

    // lines left of element 0 extrapolate from the first two elements
    run_event(3, TX_PLANE, 4, 300, 20000, -2 * 256 - 40, 200, 0, 0, 0, 0, 0, 0, 0, 32, 0);

    // preparation time of 1, 8 and 32 focused lines on each probe kind, with a
    // focus 5 mm deep that every linear and phased line crosses
    load_probe(PROBE_LINEAR, 128, 2400, 0);
    foreach (timed_lines[i]) begin
      run_event(i % CONTEXTS, TX_FOCUSED, timed_lines[i], 300, 10000, 20 * 256, 3 * 256, 0, 0, 0, 0,
                40000, 0, 0, 32, 0);
    end
    load_probe(PROBE_PHASED, 64, 1600, 0);
    foreach (timed_lines[i]) begin
      run_event((i + 1) % CONTEXTS, TX_FOCUSED, timed_lines[i], 300, 10000, 31 * 256 + 128, 0,
                -8000, 500, 0, 0, 40000, 0, 0, 32, 0);
    end
    // the convex lines are steered outward, so line 0 misses the focus
    load_probe(PROBE_CONVEX, 128, 3600, 480000);
    foreach (timed_lines[i]) begin
      run_event((i + 2) % CONTEXTS, TX_FOCUSED, timed_lines[i], 300, 10000, 10 * 256 + 40, 3 * 256,
                -600, 40, 0, 0, 40000, 0, 0, 32, 0);
    end

    // unsteered convex lines that all cross a focus 20 mm deep, the slowest
    // line setup
    foreach (timed_lines[i]) begin
      run_event((i + 3) % CONTEXTS, TX_FOCUSED, timed_lines[i], 600, 10000, 48 * 256, 256, 0, 0, 0,
                0, 160000, 0, 0, 32, 0);
    end

    // core resets 60 and 100 cycles into a preparation, with lines in the
    // CORDIC and the dividers and the base item in the seed pipeline, each
    // followed at once by a new event in context 0, where the engines stand
    // after a reset
    prep_abort_cycles = 60;
    run_event(1, TX_FOCUSED, 32, 300, 10000, 10 * 256 + 40, 3 * 256, -600, 40, 0, 0, 40000, 0, 0,
              32, 0);
    run_event(0, TX_FOCUSED, 32, 300, 10000, 12 * 256, 3 * 256, -500, 30, 0, 0, 40000, 0, 0, 32, 0);
    prep_abort_cycles = 100;
    run_event(1, TX_FOCUSED, 16, 300, 10000, 10 * 256 + 40, 3 * 256, -600, 40, 0, 0, 40000, 0, 0,
              32, 0);
    run_event(0, TX_DIVERGING, 8, 300, 20000, 20 * 256, 5 * 256, 300, -60, 0, 0, -120000, 0, 0, 16,
              0);

    // first bounds around an aperture centre off the array: convex lines at
    // both ends steered outward, a linear line past the last element, and a
    // probe of 64 elements whose centre passes its last element
    run_event(1, TX_FOCUSED, 2, 300, 10000, 256, 125 * 256, -2000, 4000, 0, 0, 40000, 0, 0, 32, 0);
    load_probe(PROBE_LINEAR, 128, 2400, 0);
    run_event(2, TX_FOCUSED, 2, 300, 10000, 126 * 256, 4 * 256, 0, 0, 0, 0, 40000, 0, 0, 32, 0);
    load_probe(PROBE_LINEAR, 64, 2400, 0);
    run_event(3, TX_FOCUSED, 2, 300, 10000, 60 * 256, 6 * 256, 0, 0, 0, 0, 40000, 0, 0, 32, 0);

    $display("seed rows %0d, setups %0d, transmit seeds %0d, lane results %0d checked bit-exact",
             rows_checked, setups_checked, dones_checked, results_checked);
    $display("%0d preparations timed, %0d over their bound", u_prep.checked, u_prep.over);
    if (u_prep.checked == 0) $fatal(1, "no preparation timed");
    if (u_prep.over != 0) $fatal(1, "%0d preparations over their bound", u_prep.over);
    if (rows_checked == 0 || setups_checked == 0 || results_checked == 0)
      $fatal(1, "nothing checked");
    if (resets_done != 3) $fatal(1, "only %0d of the 3 reset cases ran", resets_done);
    $display("TEST PASSED");
    $finish;
  end

endmodule
