module hbf_tb_seed_load;

  import hbf_pkg::*;
  import hbf_tb_table_pkg::*;
  import hbf_geom_pkg::*;

  `include "hbf_delay_ref_imports.svh"
  `include "hbf_tb_seed_check.svh"

  import "DPI-C" function void hbf_ref_select(int b);

  localparam int unsigned WATCHDOG = 3_000_000;
  localparam int PROBE = 0;
  localparam int EVENTS = 7;
  localparam int SKIPPED = 4;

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

  initial clk = 1'b0;
  always #5 clk = ~clk;

  int unsigned cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  // the event schedule: context c is event c, lines, depth and cycles per sample
  int event_lines[EVENTS];
  int event_samples[EVENTS];
  int event_period[EVENTS];
  logic [EVENTS-1:0] event_begun;
  logic [EVENTS-1:0] event_prepared;
  int skip_cycle;
  int late_rows;
  int engines_done[EVENTS];
  longint results_checked;
  longint rows_checked;
  longint dones_checked;
  int reseed_stalls;
  int reseed_stall_max;

  // preparation time of every line and event, re-seeds of the running event
  // counted
  hbf_tb_prep_monitor u_prep (
      .clk       (clk),
      .rst_n     (rst_n),
      .prep_start(ctl.prep_start),
      .prep_done (ctl.prep_done),
      .seed      (seed.engine)
  );

  // seed rows and transmit seeds of both buffers against the model
  int pending_block[2][ENGINES][SLOTS];

  always @(posedge clk) begin
    if (rst_n && seed.wr_valid) begin
      int line;
      hbf_ref_select(int'(seed.wr_buf));
      line = int'(seed.wr_slot) * ENGINES + int'(seed.wr_engine);
      check_seed_row(line, pending_block[seed.wr_buf][seed.wr_engine][seed.wr_slot],
                     int'(seed.wr_group), seed.wr_seed);
      rows_checked++;
      if (skip_cycle != 0 && cycle > skip_cycle + DLY_LAT + 3 && !event_prepared[SKIPPED] &&
          seed.wr_buf == 1'(SKIPPED % 2) && seed.wr_engine == '0) begin
        late_rows++;
      end
    end
    if (rst_n && seed.setup_valid && skip_cycle != 0 && cycle > skip_cycle + 8 &&
        !event_prepared[SKIPPED] && seed.setup_buf == 1'(SKIPPED % 2) && seed.setup_engine == '0) begin
      $fatal(1, "setup of the skipped event sent to engine 0 after it left");
    end
    if (rst_n && seed.done_valid) begin
      int line;
      int plane;
      int distance;
      longint resid;
      longint diff1;
      longint base;
      hbf_ref_select(int'(seed.done_buf));
      line = int'(seed.done_slot) * ENGINES + int'(seed.done_engine);
      hbf_ref_tx_seed(line, int'(seed.done_block), plane, resid, diff1, distance, base);
      if (seed.done_tx.diff1 != DIFF_W'(diff1) || seed.done_tx.base != TX_W'(base) ||
          seed.done_tx.distance != DIST_W'(distance)) begin
        $fatal(1, "transmit seed buffer %0d line %0d block %0d differs from the model",
               seed.done_buf, line, seed.done_block);
      end
      if (skip_cycle != 0 && cycle > skip_cycle + 8 && !event_prepared[SKIPPED] &&
          seed.done_buf == 1'(SKIPPED % 2) && seed.done_engine == '0) begin
        $fatal(1, "seeds of the skipped event sent to engine 0 after it left");
      end
      pending_block[seed.done_buf][seed.done_engine][seed.done_slot] <= int'(seed.done_block) + 1;
      dones_checked++;
    end
  end

  // every engine runs the contexts in order, each at the rate of its event
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    hbf_dly_if dly ();
    logic [BLOCK_W-1:0] loaded_block[SLOTS];

    hbf_dly #(
        .ENGINE_INDEX(e)
    ) u_dly (
        .clk         (clk),
        .rst_n       (rst_n),
        .ctl         (ctl.engine),
        .seed        (seed.engine),
        .dly         (dly.dly),
        .loaded_block(loaded_block)
    );

    always_comb begin
      for (int s = 0; s < SLOTS; s++) seed.loaded_block[e][s] = loaded_block[s];
    end

    typedef struct {
      int buffer;
      int line;
      int depth;
      int group;
    } expect_t;

    expect_t expected[$];

    always @(posedge clk) begin
      if (rst_n && dly.out_valid) begin
        expect_t entry;
        if (expected.size() == 0) $fatal(1, "engine %0d: out_valid without a command", e);
        entry = expected.pop_front();
        hbf_ref_select(entry.buffer);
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
            $fatal(
                1,
                "engine %0d buffer %0d line %0d depth %0d element %0d: got %0d/%0d/%0d, model %0d/%0d/%0d",
                e, entry.buffer, entry.line, entry.depth, entry.group * LANES + lane,
                dly.out_index[lane], dly.out_frac[lane], dly.out_dir_ok[lane], index, frac, dir_ok);
          end
          results_checked++;
        end
      end
    end

    initial begin
      dly.cmd_valid = 1'b0;
      dly.release_valid = 1'b0;
      dly.release_buf = 1'b0;
      wait (rst_n);
      for (int ctx = 0; ctx < EVENTS; ctx++) begin
        int buffer;
        int slots;
        int frame_cycles;
        int start;
        buffer = ctx % 2;

        // a skipped event is left as soon as its preparation has begun, so
        // that most of its seeds arrive after the release
        if (ctx == SKIPPED) begin
          while (!event_begun[ctx]) @(negedge clk);
          if (e == 0) skip_cycle = cycle;
          ctl.eng_ctx[e] = ctx_t'((ctx + 1) % CONTEXTS);
          repeat (DLY_LAT + 2) @(negedge clk);
          dly.release_valid = 1'b1;
          dly.release_buf   = buffer[0];
          @(negedge clk);
          dly.release_valid = 1'b0;
          engines_done[ctx]++;
          continue;
        end

        while (!event_prepared[ctx]) @(negedge clk);
        slots = (event_lines[ctx] > e) ? (event_lines[ctx] - 1 - e) / ENGINES + 1 : 0;
        frame_cycles = event_period[ctx] / ((slots > 0) ? slots : 1);
        start = cycle;
        if (e == 0)
          $display(
              "engine 0 starts ctx %0d at cycle %0d: %0d slots, %0d samples",
              ctx,
              cycle,
              slots,
              event_samples[ctx]
          );
        for (int depth = 0; depth < ((slots > 0) ? event_samples[ctx] : 0); depth++) begin
          for (int slot = 0; slot < slots; slot++) begin
            int frame_start;
            int waited;
            frame_start = start + (depth * slots + slot) * frame_cycles;
            waited = 0;
            while (int'(cycle) < frame_start) begin
              @(negedge clk);
              dly.cmd_valid = 1'b0;
            end
            if (depth % SEED_BLOCK == 0) begin
              while (!(dly.seed_valid[buffer][slot] &&
                       dly.seed_block[buffer][slot] == BLOCK_W'(depth / SEED_BLOCK) &&
                       dly.setup_valid[buffer][slot])) begin
                @(negedge clk);
                dly.cmd_valid = 1'b0;
                waited++;
              end
            end
            if (depth != 0 && waited != 0) begin
              reseed_stalls++;
              if (waited > reseed_stall_max) reseed_stall_max = waited;
              start += waited;
            end
            for (int k = 0; k < GROUPS; k++) begin
              @(negedge clk);
              dly.cmd_valid = 1'b1;
              dly.cmd_ctx   = ctx_t'(ctx);
              dly.cmd_slot  = SLOT_W'(slot);
              dly.cmd_group = GROUP_W'((k + e) % GROUPS);
              dly.cmd_depth = depth_t'(depth);
              expected.push_back('{buffer: buffer, line: slot * ENGINES + e, depth: depth,
                                 group: (k + e) % GROUPS});
            end
          end
        end
        @(negedge clk);
        dly.cmd_valid  = 1'b0;

        // leave the context, then release its buffer once the commands are through
        ctl.eng_ctx[e] = ctx_t'((ctx + 1) % CONTEXTS);
        repeat (DLY_LAT + 2) @(negedge clk);
        dly.release_valid = 1'b1;
        dly.release_buf   = buffer[0];
        @(negedge clk);
        dly.release_valid = 1'b0;
        wait (expected.size() == 0);
        engines_done[ctx]++;
      end
    end
  end

  task automatic load_probe(input int count, input int pitch);
    for (int b = 0; b < 2; b++) begin
      hbf_ref_select(b);
      hbf_ref_probe(PROBE_LINEAR, count, pitch, 0);
      for (int e = 0; e < MAX_ELEMENTS; e++) begin
        hbf_ref_element(e, (2 * e - 127) * pitch / 2, 0, 0, 32767);
      end
    end
    write_table(ctl, clk, TBL_PROBE, PROBE * 4 + 0, PROBE_LINEAR);
    write_table(ctl, clk, TBL_PROBE, PROBE * 4 + 1, count);
    write_table(ctl, clk, TBL_PROBE, PROBE * 4 + 2, pitch);
    write_table(ctl, clk, TBL_PROBE, PROBE * 4 + 3, 0);
    for (int e = 0; e < MAX_ELEMENTS; e++) begin
      write_table(ctl, clk, TBL_ELEMENT, PROBE * 512 + e * 4 + 0, (2 * e - 127) * pitch / 2);
      write_table(ctl, clk, TBL_ELEMENT, PROBE * 512 + e * 4 + 1, 0);
      write_table(ctl, clk, TBL_ELEMENT, PROBE * 512 + e * 4 + 2, 0);
      write_table(ctl, clk, TBL_ELEMENT, PROBE * 512 + e * 4 + 3, 32767);
    end
  endtask

  // allocate a context and have it prepared; the engines may still run the
  // previous one
  task automatic prepare(input int ctx, input int lines, input int samples, input int fs_khz,
                         input int period_cycles, input int steer0);
    int context_index;
    int start_cycle;

    context_index = ctx % CONTEXTS;
    event_lines[ctx] = lines;
    event_samples[ctx] = samples;
    event_period[ctx] = period_cycles;

    // the model of a buffer changes only once the older event on it is checked
    if (ctx >= 2) begin
      while (engines_done[ctx-2] != ENGINES) @(negedge clk);
    end
    hbf_ref_select(ctx % 2);
    hbf_ref_event(TX_FOCUSED, lines, samples, fs_khz, 1540, 4 * 256, 3 * 256 + 50, steer0, 150, 0,
                  0, 320000, 0, 0, 32, 0);
    for (int e = 0; e < ENGINES; e++) begin
      for (int s = 0; s < SLOTS; s++) pending_block[ctx%2][e][s] = 0;
    end
    @(negedge clk);
    ctl.ctx_cfg[context_index] = '0;
    ctl.ctx_cfg[context_index].probe = 2'(PROBE);
    ctl.ctx_cfg[context_index].tx_mode = TX_FOCUSED;
    ctl.ctx_cfg[context_index].lines = 6'(lines);
    ctl.ctx_cfg[context_index].samples = DEPTH_W'(samples);
    ctl.ctx_cfg[context_index].fs_khz = 16'(fs_khz);
    ctl.ctx_cfg[context_index].sound_mps = 12'(1540);
    ctl.ctx_cfg[context_index].line_pos0 = 16'(4 * 256);
    ctl.ctx_cfg[context_index].line_pos_step = 16'(3 * 256 + 50);
    ctl.ctx_cfg[context_index].steer0 = 16'(steer0);
    ctl.ctx_cfg[context_index].steer_step = 16'sd150;
    ctl.ctx_cfg[context_index].tx_source_z = 24'(320000);
    ctl.ctx_cfg[context_index].fnum = 8'd32;
    ctl.ctx_allocated[context_index] = 1'b1;
    u_prep.buffer = ctx % 2;
    ctl.prep_valid = 1'b1;
    ctl.prep_ctx = ctx_t'(ctx);
    while (!ctl.prep_start) @(negedge clk);
    start_cycle = int'(cycle);
    event_begun[ctx] = 1'b1;
    @(negedge clk);
    ctl.prep_valid = 1'b0;
    while (!ctl.prep_done) @(negedge clk);
    event_prepared[ctx] = 1'b1;
    u_prep.check_event($sformatf("ctx %0d at cycle %0d", ctx, cycle), lines,
                       int'(cycle) - start_cycle);
  endtask

  initial begin
    cycle = 0;
    results_checked = 0;
    rows_checked = 0;
    dones_checked = 0;
    reseed_stalls = 0;
    reseed_stall_max = 0;
    event_begun = '0;
    event_prepared = '0;
    skip_cycle = 0;
    late_rows = 0;
    u_prep.over = 0;
    u_prep.checked = 0;
    for (int c = 0; c < EVENTS; c++) engines_done[c] = 0;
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
    load_probe(128, 2400);

    // 8 lines above 40 MS/s, then 32 lines at 10 MS/s prepared while the first
    // runs, then the others, each prepared as soon as its buffer is free. The
    // second event is a single seed block and the third leaves most slots
    // unused, so the fourth finds block 0 as the last load of buffer 1 there.
    // The fifth is prepared once the engines are idle, they skip it as soon as
    // its preparation begins, and the seventh takes its buffer.
    prepare(0, MAX_LINES / SLOTS, 1200, 40000, 8, -2000);
    prepare(1, MAX_LINES, 256, 10000, 33, -1500);
    prepare(2, MAX_LINES / 8, 600, 20000, 16, 1000);
    prepare(3, MAX_LINES / 2, 700, 20000, 16, 0);
    while (engines_done[SKIPPED-1] != ENGINES) @(negedge clk);
    prepare(SKIPPED, MAX_LINES, 256, 10000, 33, 500);
    if (late_rows == 0) $fatal(1, "no seeds of the skipped event arrived after its release");
    $display("%0d seed rows of the skipped event arrived after the release of engine 0", late_rows);
    prepare(5, MAX_LINES / SLOTS, 300, 40000, 8, -800);
    prepare(6, MAX_LINES / SLOTS, 300, 40000, 8, 800);
    for (int c = 0; c < EVENTS; c++) begin
      while (engines_done[c] != ENGINES) @(negedge clk);
      if (c + CONTEXTS >= EVENTS) ctl.ctx_allocated[c%CONTEXTS] = 1'b0;
      $display("ctx %0d finished at cycle %0d", c, cycle);
    end

    $display(
        "%0d lane results, %0d seed rows and %0d transmit seeds bit-exact, %0d re-seed stalls (longest %0d cycles)",
        results_checked, rows_checked, dones_checked, reseed_stalls, reseed_stall_max);
    $display("%0d preparations timed, %0d over their bound", u_prep.checked, u_prep.over);
    if (results_checked == 0 || rows_checked == 0) $fatal(1, "nothing checked");
    if (u_prep.checked != EVENTS) $fatal(1, "only %0d preparations timed", u_prep.checked);
    if (u_prep.over != 0) $fatal(1, "%0d preparations over their bound", u_prep.over);
    if (reseed_stalls != 0) $fatal(1, "re-seeds did not keep up");
    $display("TEST PASSED");
    $finish;
  end

endmodule
