module hbf_tb_dly;

  import hbf_pkg::*;
  import hbf_geom_pkg::*;

  `include "hbf_delay_ref_imports.svh"

  localparam int unsigned ENGINE_INDEX = 3;
  localparam int unsigned WATCHDOG = 8_000_000;
  localparam int PITCH = 2400;
  localparam int QUICK_DEPTH = 3072;

  logic clk;
  logic rst_n;

  hbf_ctl_if ctl ();
  hbf_seed_if seed ();
  hbf_dly_if dly ();
  logic [BLOCK_W-1:0] loaded_block[SLOTS];

  hbf_dly #(
      .ENGINE_INDEX(ENGINE_INDEX)
  ) u_dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .ctl         (ctl.engine),
      .seed        (seed.engine),
      .dly         (dly.dly),
      .loaded_block(loaded_block)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // watchdog
  int unsigned cycle;
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG) begin
      $fatal(1, "watchdog expired at cycle %0d", cycle);
    end
  end

  // expected commands and result statistics
  typedef struct {
    int slot;
    int depth;
    int group;
  } expect_t;

  expect_t expected[$];
  longint checked;
  longint measured;
  longint over_limit;
  longint zero_distance;
  logic [FRAC_STEPS-1:0] frac_seen;
  real error_max;
  real square_sum;
  real error_sum;
  real bias_sum;
  real event_max;
  real event_sum;
  longint event_measured;
  int focal_skipped;
  int event_active;
  int unsigned seed_state;

  always @(posedge clk) begin
    if (rst_n && dly.out_valid) begin
      expect_t entry;
      if (expected.size() == 0) begin
        $fatal(1, "out_valid without a command");
      end
      entry = expected.pop_front();
      for (int lane = 0; lane < LANES; lane++) begin
        int  element;
        int  index;
        int  frac;
        int  dir_ok;
        int  distance;
        real reference;
        real error;
        element = entry.group * LANES + lane;
        hbf_ref_delay(entry.slot, entry.depth, element, index, frac, dir_ok, distance);
        if ($signed(
                dly.out_index[lane]
            ) != index || dly.out_frac[lane] != FRAC_W'(frac) ||
                dly.out_dir_ok[lane] != dir_ok[0]) begin
          $fatal(1, "slot %0d depth %0d element %0d: got %0d/%0d/%0d, model %0d/%0d/%0d",
                 entry.slot, entry.depth, element, $signed(dly.out_index[lane]),
                 dly.out_frac[lane], dly.out_dir_ok[lane], index, frac, dir_ok);
        end
        checked++;
        frac_seen[frac] = 1'b1;
        if (distance == 0) zero_distance++;

        // the applied delay in 1/16 sample against double precision
        if (hbf_ref_true_delay(entry.slot, entry.depth, element, reference) != 0) begin
          error = (real'(index) * real'(FRAC_STEPS) + real'(frac)) / real'(2 ** SUBPHASE_W) - reference;
          bias_sum += error;
          square_sum += error * error;
          if (error < 0.0) error = -error;
          if (error > error_max) error_max = error;
          if (error > event_max) event_max = error;
          error_sum += error;
          event_sum += error;
          event_measured++;
          measured++;
          if (error > 1.0) over_limit++;
        end else begin
          focal_skipped++;
        end
      end
    end
  end

  // geometry side: seed rows, setup and done per block
  task automatic drive_idle();
    seed.wr_valid = 1'b0;
    seed.setup_valid = 1'b0;
    seed.done_valid = 1'b0;
  endtask

  task automatic write_block(input int buffer, input int slot, input int block);
    int plane;
    int distance;
    longint resid;
    longint diff1;
    longint base;
    longint proj;
    int pstep;
    for (int group = 0; group < GROUPS; group++) begin
      @(negedge clk);
      drive_idle();
      seed.wr_valid = 1'b1;
      seed.wr_engine = ENGINE_W'(ENGINE_INDEX);
      seed.wr_buf = buffer[0];
      seed.wr_slot = SLOT_W'(slot);
      seed.wr_group = GROUP_W'(group);
      for (int lane = 0; lane < LANES; lane++) begin
        hbf_ref_rx_seed(slot, block, group * LANES + lane, resid, diff1, distance, proj, pstep);
        seed.wr_seed[lane].resid = RESID_W'(resid);
        seed.wr_seed[lane].diff1 = DIFF_W'(diff1);
        seed.wr_seed[lane].distance = DIST_W'(distance);
        seed.wr_seed[lane].proj = PROJ_W'(proj);
        seed.wr_seed[lane].proj_step = PSTEP_W'(pstep);
      end
    end
    if (block == 0) begin
      longint diff2;
      int first_bound;
      int focal_sample;
      int focal_jump;
      int entry;
      int center0;
      int center_step;
      int half_step;
      hbf_ref_setup(slot, diff2, first_bound, focal_sample, focal_jump, entry, center0, center_step,
                    half_step);
      @(negedge clk);
      drive_idle();
      seed.setup_valid = 1'b1;
      seed.setup_engine = ENGINE_W'(ENGINE_INDEX);
      seed.setup_buf = buffer[0];
      seed.setup_slot = SLOT_W'(slot);
      seed.setup = '0;
      seed.setup.diff2 = DIFF2_W'(diff2);
      seed.setup.first_bound = DELAY_W'(first_bound);
      seed.setup.focal_sample = DEPTH_W'(focal_sample);
      seed.setup.focal_jump = DELAY_W'(focal_jump);
    end
    hbf_ref_tx_seed(slot, block, plane, resid, diff1, distance, base);
    @(negedge clk);
    drive_idle();
    seed.done_valid = 1'b1;
    seed.done_engine = ENGINE_W'(ENGINE_INDEX);
    seed.done_buf = buffer[0];
    seed.done_slot = SLOT_W'(slot);
    seed.done_block = BLOCK_W'(block);
    seed.done_tx.plane = plane[0];
    seed.done_tx.resid = RESID_W'(resid);
    seed.done_tx.diff1 = DIFF_W'(diff1);
    seed.done_tx.distance = DIST_W'(distance);
    seed.done_tx.base = TX_W'(base);
    @(negedge clk);
    drive_idle();
  endtask

  task automatic seed_event(input int buffer, input int slots, input int samples);
    int next_block[SLOTS];
    int blocks;
    blocks = (samples + SEED_BLOCK - 1) / SEED_BLOCK;
    for (int slot = 0; slot < slots; slot++) begin
      write_block(buffer, slot, 0);
      next_block[slot] = 1;
    end
    while (event_active != 0) begin
      bit wrote;
      wrote = 0;
      for (int slot = 0; slot < slots; slot++) begin
        if (next_block[slot] < blocks &&
            loaded_block[slot] == {buffer[0], BLOCK_NUM_W'(next_block[slot] - 1)}) begin
          write_block(buffer, slot, next_block[slot]);
          next_block[slot]++;
          wrote = 1;
        end
      end
      if (!wrote) @(negedge clk);
    end
  endtask

  // engine side: frames in depth order through the slots
  task automatic run_frames(input int ctx, input int slots, input int samples,
                            input int seed_value);
    int unsigned random_state;
    int buffer;
    random_state = seed_value;
    buffer = ctx % 2;
    for (int depth = 0; depth < samples; depth++) begin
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
          dly.cmd_group = GROUP_W'((k + ENGINE_INDEX) % GROUPS);
          dly.cmd_depth = depth_t'(depth);
          expected.push_back('{slot: slot, depth: depth, group: (k + ENGINE_INDEX) % GROUPS});
        end
        // idle cycles and the ring write bubble
        random_state = random_state * 1103515245 + 12345;
        if (random_state[20:18] == 3'd0) begin
          @(negedge clk);
          dly.cmd_valid = 1'b0;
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
    if (expected.size() != 0) begin
      $fatal(1, "%0d commands without a result", expected.size());
    end
  endtask

  task automatic run_event(input int ctx, input int tx_mode, input int slots, input int samples,
                           input int fs_khz, input int line_pos0, input int line_pos_step,
                           input int steer0, input int steer_step, input int source_x,
                           input int source_z, input int tx_angle, input int delay_offset,
                           input int dir_cos, input int seed_value, input bit deep);
    int lines;
    int depth;

    // the default run keeps one line of a deep event and cuts the others short
    lines = slots;
    depth = samples;
    if (!sweep) begin
      if (deep) lines = 1;
      else if (depth > QUICK_DEPTH) depth = QUICK_DEPTH;
    end

    hbf_ref_event(tx_mode, lines, depth, fs_khz, 1540, line_pos0, line_pos_step, steer0, steer_step,
                  0, source_x, source_z, tx_angle, delay_offset, 32, dir_cos);
    ctl.ctx_cfg[ctx] = '0;
    ctl.ctx_cfg[ctx].delay_offset = 16'(delay_offset);
    ctl.ctx_cfg[ctx].dir_cos = 16'(dir_cos);
    event_active = 1;
    event_max = 0.0;
    event_sum = 0.0;
    event_measured = 0;
    fork
      seed_event(ctx % 2, lines, depth);
      begin
        run_frames(ctx, lines, depth, seed_value);
        event_active = 0;
      end
    join
    @(negedge clk);
    dly.release_valid = 1'b1;
    dly.release_buf   = ctx[0];
    @(negedge clk);
    dly.release_valid = 1'b0;
    $display(
        "event ctx %0d mode %0d fs %0d steer %0d: %0d lane results, error max %0.4f mean %0.4f",
        ctx, tx_mode, fs_khz, steer0, checked, event_max, event_sum / real'(event_measured));
  endtask

  task automatic load_probe(input int kind, input int count, input int pitch, input int radius);
    hbf_ref_probe(kind, count, pitch, radius);
    for (int e = 0; e < 128; e++) begin
      if (kind == PROBE_CONVEX) begin
        real phi;
        phi = (real'(e) - 63.5) * real'(pitch) / real'(radius);
        hbf_ref_element(e, int'($rtoi($floor(real'(radius) * $sin(phi) + 0.5))), int'($rtoi(
                        $floor(real'(radius) * $cos(phi) - real'(radius) + 0.5))), int'($rtoi(
                        $floor(32767.0 * $sin(phi) + 0.5))), int'($rtoi(
                        $floor(32767.0 * $cos(phi) + 0.5))));
      end else begin
        hbf_ref_element(e, (2 * e - count + 1) * pitch / 2, 0, 0, 32767);
      end
    end
  endtask

  int unsigned seed_arg;
  bit sweep;

  initial begin
    if (!$value$plusargs("seed=%d", seed_arg)) seed_arg = 1;
    sweep = $test$plusargs("sweep");
    checked = 0;
    measured = 0;
    over_limit = 0;
    zero_distance = 0;
    frac_seen = '0;
    error_max = 0.0;
    square_sum = 0.0;
    error_sum = 0.0;
    bias_sum = 0.0;
    focal_skipped = 0;
    cycle = 0;
    rst_n = 1'b0;
    drive_idle();
    dly.cmd_valid = 1'b0;
    dly.release_valid = 1'b0;
    dly.release_buf = 1'b0;

    // linear probe, 128 elements at 0.3 mm
    load_probe(PROBE_LINEAR, 128, PITCH, 0);

    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    @(negedge clk);

    // the image point on an element: line origin exactly at element 40
    run_event(0, TX_FOCUSED, 2, 600, 40000, 40 * 256, 256, 0, 0, 0, 160000, 0, 0, 23170, seed_arg,
              0);

    // accuracy sweep to 16,384 samples
    run_event(1, TX_FOCUSED, 4, 16384, 40000, 20 * 256 + 77, 29 * 256 + 3, -6000, 3000, -8000,
              240000, 0, -5, 0, seed_arg + 1, 0);
    run_event(2, TX_FOCUSED, 4, 16384, 10000, 5 * 256 + 200, 40 * 256 + 64, 0, 2200, 16000, 480000,
              0, 37, 16384, seed_arg + 2, 1);
    run_event(3, TX_PLANE, 3, 16384, 40000, 60 * 256, 8 * 256, 8000, -2500, 0, 0, 3000, 0, 0,
              seed_arg + 3, 0);
    run_event(0, TX_DIVERGING, 2, 16384, 20000, 10 * 256 + 128, 100 * 256, 3000, 0, 0, -120000, 0,
              11, 0, seed_arg + 4, 0);
    run_event(1, TX_FOCUSED, 1, 1000, 40000, 63 * 256 + 128, 0, 8191, 0, 0, 80000, 0, 0, 0,
              seed_arg + 5, 0);

    // convex probe, 60 mm radius, 0.45 mm pitch
    load_probe(PROBE_CONVEX, 128, 3600, 480000);
    run_event(2, TX_FOCUSED, 3, 16384, 20000, 20 * 256 + 128, 40 * 256, -2000, 1600, 0, 320000, 0,
              0, 0, seed_arg + 6, 0);
    run_event(3, TX_PLANE, 2, 16384, 40000, 50 * 256, 30 * 256, 1000, -3000, 0, 0, -1500, 2, 0,
              seed_arg + 7, 0);

    // phased probe, 64 elements at 0.2 mm
    load_probe(PROBE_PHASED, 64, 1600, 0);
    run_event(0, TX_FOCUSED, 3, 16384, 40000, 31 * 256 + 128, 0, -9830, 9830, 0, 480000, 0, 0, 0,
              seed_arg + 8, 1);
    run_event(1, TX_DIVERGING, 2, 16384, 10000, 31 * 256 + 128, 0, -6000, 12000, 0, -80000, 0, -3,
              0, seed_arg + 9, 0);

    $display("lane results checked bit-exact: %0d, %0d at zero distance", checked, zero_distance);
    $display(
        "delay error against double precision in 1/16 sample: max %0.4f, mean magnitude %0.4f, rms %0.4f, mean %0.4f, %0d over 1/16 sample, %0d skipped at a focal crossing",
        error_max, error_sum / real'(measured), $sqrt(square_sum / real'(measured)),
        bias_sum / real'(measured), over_limit, focal_skipped);
    if (checked == 0 || measured == 0) $fatal(1, "no results checked");
    if (zero_distance == 0) $fatal(1, "no lane at zero distance");
    if (!(&frac_seen)) $fatal(1, "some of the %0d delay fractions never applied", FRAC_STEPS);
    if (over_limit != 0) $fatal(1, "delay accuracy target missed");
    $display("TEST PASSED");
    $finish;
  end

endmodule
