module hbf_dly #(
    parameter int unsigned ENGINE_INDEX = 0
) (
    input logic clk,
    input logic rst_n,
    hbf_ctl_if.engine ctl,
    hbf_seed_if.engine seed,
    hbf_dly_if.dly dly,
    output logic [hbf_geom_pkg::BLOCK_W-1:0] loaded_block[hbf_pkg::SLOTS]
);

  import hbf_pkg::*;
  import hbf_geom_pkg::*;

  localparam int unsigned SEED_W = $bits(rx_seed_t);
  localparam int unsigned STATE_WORDS = SLOTS * GROUPS;
  localparam int unsigned SEED_WORDS = 2 * STATE_WORDS;
  localparam int unsigned TRACK_LAT = 1 + SEARCH_STEPS / 2;
  localparam int unsigned TX_STAGE = TRACK_LAT + 2;
  localparam int unsigned ROUND_STAGE = TX_STAGE + 2;
  localparam int unsigned FIRST_GROUP = ENGINE_INDEX % GROUPS;
  localparam int unsigned LAST_GROUP = (ENGINE_INDEX + GROUPS - 1) % GROUPS;
  localparam int unsigned SUM_W = TX_W + 2;
  localparam int unsigned DISTANCE_SHIFT = TX_FRAC - DIST_FRAC;
  localparam int unsigned COSINE_SHIFT = 15 + DIST_FRAC - PROJ_FRAC;

  typedef struct packed {
    logic valid;
    ctx_t ctx;
    logic [SLOT_W-1:0] slot;
    logic [GROUP_W-1:0] group;
    depth_t depth;
    logic load;
    logic first;
    logic last;
  } command_t;

  command_t command[DLY_LAT+1];

  // command stage 0 straight from the engine
  always_comb begin
    command[0].valid = dly.cmd_valid;
    command[0].ctx   = dly.cmd_ctx;
    command[0].slot  = dly.cmd_slot;
    command[0].group = dly.cmd_group;
    command[0].depth = dly.cmd_depth;
    command[0].load  = (dly.cmd_depth[$clog2(SEED_BLOCK)-1:0] == '0);
    command[0].first = (dly.cmd_group == GROUP_W'(FIRST_GROUP));
    command[0].last  = (dly.cmd_group == GROUP_W'(LAST_GROUP));
  end

  always_ff @(posedge clk) begin
    for (int i = 1; i <= DLY_LAT; i++) begin
      if (!rst_n) begin
        command[i].valid <= 1'b0;
      end else begin
        command[i].valid <= command[i-1].valid;
      end
      command[i].ctx   <= command[i-1].ctx;
      command[i].slot  <= command[i-1].slot;
      command[i].group <= command[i-1].group;
      command[i].depth <= command[i-1].depth;
      command[i].load  <= command[i-1].load;
      command[i].first <= command[i-1].first;
      command[i].last  <= command[i-1].last;
    end
  end

  // seed rows per buffer, slot and group
  rx_seed_t [LANES-1:0] seed_row;
  logic seed_write;

  assign seed_write = seed.wr_valid && (seed.wr_engine == ENGINE_W'(ENGINE_INDEX));

  hbf_ram_1r1w #(
      .WORDS(SEED_WORDS),
      .WIDTH(LANES * SEED_W)
  ) u_seed_ram (
      .clk  (clk),
      .re   (dly.cmd_valid),
      .raddr({dly.cmd_ctx[0], dly.cmd_slot, dly.cmd_group}),
      .rdata(seed_row),
      .we   (seed_write),
      .waddr({seed.wr_buf, seed.wr_slot, seed.wr_group}),
      .wdata(seed.wr_seed)
  );

  // tracker state per slot and group
  rx_seed_t [LANES-1:0] state_row;
  rx_seed_t [LANES-1:0] state_next;
  logic write_valid;
  logic write_first;
  logic [SLOT_W-1:0] write_slot;

  assign write_valid = command[TRACK_LAT+1].valid;
  assign write_first = command[TRACK_LAT+1].first;
  assign write_slot  = command[TRACK_LAT+1].slot;

  hbf_ram_1r1w #(
      .WORDS(STATE_WORDS),
      .WIDTH(LANES * SEED_W)
  ) u_state_ram (
      .clk  (clk),
      .re   (dly.cmd_valid),
      .raddr({dly.cmd_slot, dly.cmd_group}),
      .rdata(state_row),
      .we   (write_valid),
      .waddr({write_slot, command[TRACK_LAT+1].group}),
      .wdata(state_next)
  );

  // line setup and seed status
  line_setup_t setup[2][SLOTS];
  logic setup_valid[2][SLOTS];
  logic seed_valid[2][SLOTS];
  logic [BLOCK_W-1:0] seed_block[2][SLOTS];
  tx_seed_t tx_seed[2][SLOTS];
  logic setup_write;
  logic done_write;
  logic seed_loaded;

  assign setup_write = seed.setup_valid && (seed.setup_engine == ENGINE_W'(ENGINE_INDEX));
  assign done_write  = seed.done_valid && (seed.done_engine == ENGINE_W'(ENGINE_INDEX));
  assign seed_loaded = command[1].valid && command[1].load && command[1].last;

  always_ff @(posedge clk) begin
    if (setup_write) begin
      setup[seed.setup_buf][seed.setup_slot] <= seed.setup;
    end
    if (done_write) begin
      tx_seed[seed.done_buf][seed.done_slot] <= seed.done_tx;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) begin
        for (int s = 0; s < SLOTS; s++) begin
          setup_valid[b][s] <= 1'b0;
          seed_valid[b][s]  <= 1'b0;
          seed_block[b][s]  <= '0;
        end
      end
      for (int s = 0; s < SLOTS; s++) begin
        loaded_block[s] <= {1'b1, BLOCK_NONE};
      end
    end else begin
      // a load left over from a released buffer would match the first block
      // of the next event in that buffer and trigger a false re-seed
      if (dly.release_valid) begin
        for (int s = 0; s < SLOTS; s++) begin
          setup_valid[dly.release_buf][s] <= 1'b0;
          seed_valid[dly.release_buf][s]  <= 1'b0;
          if (loaded_block[s][BLOCK_W-1] == dly.release_buf) begin
            loaded_block[s] <= {dly.release_buf, BLOCK_NONE};
          end
        end
      end

      if (seed_loaded) begin
        seed_valid[command[1].ctx[0]][command[1].slot] <= 1'b0;
        loaded_block[command[1].slot] <= {
          command[1].ctx[0], command[1].depth[DEPTH_W-1:$clog2(SEED_BLOCK)]
        };
      end

      if (setup_write) begin
        setup_valid[seed.setup_buf][seed.setup_slot] <= 1'b1;
      end

      // a new line's first block makes a stale load of the same buffer void
      if (done_write) begin
        seed_valid[seed.done_buf][seed.done_slot] <= 1'b1;
        seed_block[seed.done_buf][seed.done_slot] <= seed.done_block;
        if (seed.done_block == '0 && loaded_block[seed.done_slot][BLOCK_W-1] == seed.done_buf &&
            !(seed_loaded && command[1].slot == seed.done_slot)) begin
          loaded_block[seed.done_slot] <= {seed.done_buf, BLOCK_NONE};
        end
      end
    end
  end

  always_comb begin
    for (int b = 0; b < 2; b++) begin
      for (int s = 0; s < SLOTS; s++) begin
        dly.setup[b][s] = setup[b][s];
        dly.setup_valid[b][s] = setup_valid[b][s];
        dly.seed_valid[b][s] = seed_valid[b][s];
        dly.seed_block[b][s] = seed_block[b][s];
      end
    end
  end

  // lane trackers
  logic signed [DIFF2_W-1:0] diff2;
  logic signed [PROJ_W-1:0] lane_proj[LANES];
  logic [DIST_W-1:0] lane_distance[LANES];

  assign diff2 = setup[command[1].ctx[0]][command[1].slot].diff2;

  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    rx_seed_t start;

    assign start = command[1].load ? seed_row[lane] : state_row[lane];

    hbf_dly_track u_track (
        .clk          (clk),
        .load         (command[1].load),
        .resid_in     (start.resid),
        .diff1_in     (start.diff1),
        .distance_in  (start.distance),
        .proj_in      (start.proj),
        .proj_step_in (start.proj_step),
        .diff2        (diff2),
        .resid_out    (state_next[lane].resid),
        .diff1_out    (state_next[lane].diff1),
        .distance_out (state_next[lane].distance),
        .proj_out     (state_next[lane].proj),
        .proj_step_out(state_next[lane].proj_step)
    );

    assign lane_proj[lane] = state_next[lane].proj;
    assign lane_distance[lane] = state_next[lane].distance;
  end

  // transmit tracker, advanced by the first command of each frame
  tx_seed_t tx_state[SLOTS];
  tx_seed_t tx_start;
  tx_seed_t tx_next;
  logic tx_load;
  logic signed [TX_W-1:0] plane_next;
  logic signed [TX_W-1:0] plane_pipe[TRACK_LAT];
  logic plane_pipe_flag[TRACK_LAT];
  logic signed [DIFF_W-1:0] plane_step_pipe[TRACK_LAT];
  logic signed [PROJ_W-1:0] tx_proj_unused;
  logic signed [PSTEP_W-1:0] tx_proj_step_unused;
  logic signed [DIFF_W-1:0] tx_diff1;
  logic [DIST_W-1:0] tx_distance;
  logic signed [RESID_W-1:0] tx_resid;

  assign tx_load = command[1].load;
  assign tx_start = tx_load ? tx_seed[command[1].ctx[0]][command[1].slot] : tx_state[command[1].slot];
  assign plane_next = (tx_load || !tx_start.plane) ? tx_start.base : tx_start.base + TX_W'(tx_start.diff1);

  hbf_dly_track u_tx_track (
      .clk          (clk),
      .load         (tx_load),
      .resid_in     (tx_start.resid),
      .diff1_in     (tx_start.diff1),
      .distance_in  (tx_start.distance),
      .proj_in      ('0),
      .proj_step_in ('0),
      .diff2        (diff2),
      .resid_out    (tx_resid),
      .diff1_out    (tx_diff1),
      .distance_out (tx_distance),
      .proj_out     (tx_proj_unused),
      .proj_step_out(tx_proj_step_unused)
  );

  always_ff @(posedge clk) begin
    plane_pipe[0] <= plane_next;
    plane_pipe_flag[0] <= tx_start.plane;
    plane_step_pipe[0] <= tx_start.diff1;
    for (int i = 1; i < TRACK_LAT; i++) begin
      plane_pipe[i] <= plane_pipe[i-1];
      plane_pipe_flag[i] <= plane_pipe_flag[i-1];
      plane_step_pipe[i] <= plane_step_pipe[i-1];
    end
  end

  // a plane wave keeps its step where the point modes keep the difference
  always_comb begin
    tx_next.plane = plane_pipe_flag[TRACK_LAT-1];
    tx_next.resid = tx_resid;
    tx_next.distance = tx_distance;
    tx_next.diff1 = tx_next.plane ? plane_step_pipe[TRACK_LAT-1] : tx_diff1;
    tx_next.base = plane_pipe[TRACK_LAT-1];
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int s = 0; s < SLOTS; s++) begin
        tx_state[s] <= '0;
      end
    end else if (write_valid && write_first) begin
      tx_state[write_slot] <= tx_next;
    end
  end

  // lane results one cycle after the tracker, transmit term of the slot
  logic [DIST_W-1:0] distance_hold[LANES];
  logic signed [PROJ_W-1:0] proj_hold[LANES];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      distance_hold[lane] <= lane_distance[lane];
      proj_hold[lane] <= lane_proj[lane];
    end
  end

  logic tx_negate;
  logic signed [TX_W-1:0] tx_base_term;
  logic signed [DIST_W+1:0] tx_distance_term;

  assign tx_negate = command[TX_STAGE].depth <
      setup[command[TX_STAGE].ctx[0]][command[TX_STAGE].slot].focal_sample;
  assign tx_base_term = tx_state[command[TX_STAGE].slot].base;
  always_comb begin
    if (tx_state[command[TX_STAGE].slot].plane) begin
      tx_distance_term = '0;
    end else if (tx_negate) begin
      tx_distance_term = -$signed({2'b00, tx_state[command[TX_STAGE].slot].distance});
    end else begin
      tx_distance_term = $signed({2'b00, tx_state[command[TX_STAGE].slot].distance});
    end
  end

  // distance sum and directivity product
  logic signed [DIST_W+2:0] distance_sum[LANES];
  logic [DIST_W+15:0] cone[LANES];
  logic signed [PROJ_W+COSINE_SHIFT:0] proj_scaled[LANES];
  logic zero_distance[LANES];
  logic signed [TX_W-1:0] base_hold;
  logic [15:0] dir_cos;

  assign dir_cos = ctl.ctx_cfg[command[TX_STAGE].ctx].dir_cos;

  always_ff @(posedge clk) begin
    base_hold <= tx_base_term;
    for (int lane = 0; lane < LANES; lane++) begin
      distance_sum[lane] <= $signed(
          {3'b000, distance_hold[lane]}
      ) + (DIST_W + 3)'(tx_distance_term);
      cone[lane] <= dir_cos * distance_hold[lane];
      proj_scaled[lane] <= (PROJ_W + COSINE_SHIFT + 1)'(proj_hold[lane]) <<< COSINE_SHIFT;
      zero_distance[lane] <= (distance_hold[lane] == '0);
    end
  end

  // transmit plus receive and the directivity compare
  logic signed [SUM_W-1:0] total[LANES];
  logic dir_ok[LANES];

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      total[lane]  <= SUM_W'(base_hold) + (SUM_W'(distance_sum[lane]) <<< DISTANCE_SHIFT);
      dir_ok[lane] <= zero_distance[lane] || (proj_scaled[lane] >= $signed({2'b00, cone[lane]}));
    end
  end

  // round half to even to 1/128 sample, then the event's offset
  logic signed [APPLIED_W-1:0] delay_offset;
  logic signed [APPLIED_W-1:0] delay_units[LANES];
  logic dir_ok_hold[LANES];

  assign delay_offset = APPLIED_W'(ctl.ctx_cfg[command[ROUND_STAGE].ctx].delay_offset) <<<
      SUBPHASE_W;

  always_ff @(posedge clk) begin
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [SUM_W-ROUND_SHIFT-1:0] whole;
      logic [ROUND_SHIFT-1:0] fraction;
      logic round_up;
      whole = total[lane][SUM_W-1:ROUND_SHIFT];
      fraction = total[lane][ROUND_SHIFT-1:0];
      round_up = fraction[ROUND_SHIFT-1] && ((fraction[ROUND_SHIFT-2:0] != '0) || whole[0]);
      delay_units[lane] <= APPLIED_W'(whole) + APPLIED_W'(round_up) + delay_offset;
      dir_ok_hold[lane] <= dir_ok[lane];
    end
  end

  // pad to DLY_LAT
  localparam int unsigned PAD = DLY_LAT - ROUND_STAGE - 1;

  logic signed [APPLIED_W-1:0] delay_pipe[PAD+1][LANES];
  logic dir_pipe[PAD+1][LANES];

  always_comb begin
    delay_pipe[0] = delay_units;
    dir_pipe[0]   = dir_ok_hold;
  end

  always_ff @(posedge clk) begin
    for (int i = 1; i <= PAD; i++) begin
      delay_pipe[i] <= delay_pipe[i-1];
      dir_pipe[i]   <= dir_pipe[i-1];
    end
  end

  always_comb begin
    dly.out_valid = command[DLY_LAT].valid;
    for (int lane = 0; lane < LANES; lane++) begin
      dly.out_index[lane]  = DELAY_W'(delay_pipe[PAD][lane] >>> FRAC_W);
      dly.out_frac[lane]   = delay_pipe[PAD][lane][FRAC_W-1:0];
      dly.out_dir_ok[lane] = dir_pipe[PAD][lane];
    end
  end

endmodule
