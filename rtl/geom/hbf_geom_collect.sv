module hbf_geom_collect #(
    localparam int unsigned LAP_W = hbf_pkg::CTX_W + 2
) (
    input  logic                                   clk,
    input  logic                                   rst_n,
    input  hbf_pkg::event_cfg_t                    ctx_cfg         [hbf_pkg::CONTEXTS],
           hbf_seed_if.geom                        seed,
    input  hbf_pkg::ctx_t                          event_ctx       [                2],
    input  logic                       [      7:0] event_entry     [                2],
    input  logic                       [     23:0] event_half      [                2],
    input  logic                       [LAP_W-1:0] event_lap       [                2],
    input  logic                       [LAP_W-1:0] eng_left        [ hbf_pkg::ENGINES],
    input  logic                                   preparing,
    input  logic                                   prep_buffer,
    input  logic                                   result_valid,
    input  hbf_geom_pkg::seed_result_t             result,
    input  logic                                   result_odd_valid,
    input  hbf_geom_pkg::seed_result_t             result_odd,
    input  hbf_geom_pkg::job_t                     job_head,
    output logic                                   job_pop,
    output logic                                   collect_done,
    output logic                                   collect_buffer,
    output logic                                   first_done_pulse
);

  import hbf_pkg::*;
  import hbf_geom_pkg::*;

  localparam int unsigned ENGINE_BITS = $clog2(ENGINES);
  localparam int unsigned BASE_SHIFT = TX_FRAC - COORD_FRAC;
  localparam int unsigned DISTANCE_SHIFT = TX_FRAC - DIST_FRAC;
  localparam int unsigned JUMP_SHIFT = DIST_FRAC + PHASE_W - 1;
  localparam int unsigned FOCAL_JUMP_MARGIN = 2;

  // rows past the window start of the first sample that its window reaches
  localparam int unsigned FIRST_BOUND_MARGIN = 5;
  localparam logic [LANE_W-1:0] LAST_LANE = LANE_W'(LANES - 1);

  rx_seed_t [LANES-1:0] row;
  logic [ROOT_IN_W/2-1:0] aperture_max;
  logic [ROOT_IN_W/2-1:0] focal_distance;
  logic signed [TX_W-1:0] event_base[2];

  typedef enum logic [1:0] {
    C_IDLE,
    C_ROUND,
    C_SETUP,
    C_DONE
  } collect_e;

  collect_e collect_state;
  job_t collect_job;
  tx_seed_t collect_tx;
  logic signed [TX_W+2:0] first_sum;
  logic signed [TX_W+2:0] first_delay;
  logic signed [15:0] collect_offset;
  logic [$bits(item_kind_e)+TX_W-1:0] result_odd_unused;
  logic collect_left;

  assign result_odd_unused = {result_odd.kind, result_odd.plane_distance};
  assign collect_offset = ctx_cfg[event_ctx[collect_job.buffer]].delay_offset;
  assign job_pop = result_valid && (result.kind == ITEM_TX || result.kind == ITEM_PLANE);
  assign collect_done = (collect_state == C_DONE);
  assign collect_buffer = collect_job.buffer;
  assign first_done_pulse = (collect_state == C_DONE) && collect_job.block == '0 &&
      collect_job.buffer == prep_buffer && preparing;

  // largest distance of the first block over the aperture
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aperture_max <= '0;
    end else if (job_pop) begin
      aperture_max <= '0;
    end else begin
      logic [ROOT_IN_W/2-1:0] largest;
      largest = aperture_max;
      if (result_valid && result.kind == ITEM_RX && result.tag.block == '0 &&
          result.tag.in_aperture && result.distance > largest) begin
        largest = result.distance;
      end
      if (result_odd_valid && result_odd.tag.block == '0 && result_odd.tag.in_aperture &&
          result_odd.distance > largest) begin
        largest = result_odd.distance;
      end
      aperture_max <= largest;
    end
  end

  // rows, the transmit seed and the first window end
  always_ff @(posedge clk) begin
    if (result_valid && result.kind == ITEM_RX) begin
      row[result.tag.lane].resid <= result.resid;
      row[result.tag.lane].diff1 <= result.diff1;
      row[result.tag.lane].distance <= DIST_W'(result.distance);
      row[result.tag.lane].proj <= result.proj;
      row[result.tag.lane].proj_step <= result.proj_step;
    end
    if (result_odd_valid) begin
      row[result_odd.tag.lane].resid <= result_odd.resid;
      row[result_odd.tag.lane].diff1 <= result_odd.diff1;
      row[result_odd.tag.lane].distance <= DIST_W'(result_odd.distance);
      row[result_odd.tag.lane].proj <= result_odd.proj;
      row[result_odd.tag.lane].proj_step <= result_odd.proj_step;
    end
    if (result_valid && result.kind == ITEM_FOCAL) begin
      focal_distance <= result.distance;
    end
    if (result_valid && result.kind == ITEM_BASE) begin
      event_base[result.tag.buffer] <=
          (ctx_cfg[event_ctx[result.tag.buffer]].tx_mode == TX_DIVERGING) ?
          -(TX_W'(result.distance) <<< BASE_SHIFT) : (TX_W'(result.distance) <<< BASE_SHIFT);
    end
    if (job_pop) begin
      collect_job <= job_head;
      collect_tx.plane <= (result.kind == ITEM_PLANE);
      if (result.kind == ITEM_PLANE) begin
        collect_tx.resid <= '0;
        collect_tx.distance <= '0;
        collect_tx.diff1 <= result.diff1;
        collect_tx.base <= result.plane_distance;
        first_sum <= (TX_W + 3)'(result.plane_distance) +
            ((TX_W + 3)'(aperture_max) <<< DISTANCE_SHIFT);
      end else begin
        logic signed [TX_W+2:0] transmit;
        collect_tx.resid <= result.resid;
        collect_tx.distance <= DIST_W'(result.distance);
        collect_tx.diff1 <= result.diff1;
        collect_tx.base <= event_base[job_head.buffer];
        transmit = (TX_W + 3)'(result.distance) <<< DISTANCE_SHIFT;
        if (job_head.focal_sample != '0) transmit = -transmit;
        first_sum <= (TX_W + 3)'(event_base[job_head.buffer]) + transmit +
            ((TX_W + 3)'(aperture_max) <<< DISTANCE_SHIFT);
      end
    end
  end

  // first window end: round half to even, offset, integer part plus five
  always_ff @(posedge clk) begin
    if (collect_state == C_ROUND) begin
      logic signed [TX_W+2:0] whole;
      logic [ROUND_SHIFT-1:0] fraction;
      logic round_up;
      whole = first_sum >>> ROUND_SHIFT;
      fraction = first_sum[ROUND_SHIFT-1:0];
      round_up = fraction[ROUND_SHIFT-1] && ((fraction[ROUND_SHIFT-2:0] != '0) || whole[0]);
      first_delay <= whole + (TX_W + 3)'(round_up) + ((TX_W + 3)'(collect_offset) <<< SUBPHASE_W);
    end
  end

  // an engine that has already left the event (a skipped one, say) gets no
  // setup and no done, because its release may have passed and nothing else
  // would clear the status before the next event in the buffer
  always_ff @(posedge clk) begin
    if (collect_state == C_ROUND) begin
      logic [ENGINE_W-1:0] engine;
      logic signed [LAP_W-1:0] lead;
      engine = ENGINE_W'(collect_job.line % ENGINES);
      lead   = $signed(eng_left[engine] - event_lap[collect_job.buffer] - LAP_W'(1));
      collect_left <= (lead >= 0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      collect_state <= C_IDLE;
      seed.wr_valid <= 1'b0;
      seed.setup_valid <= 1'b0;
      seed.done_valid <= 1'b0;
    end else begin
      seed.wr_valid <= result_odd_valid && result_odd.tag.lane == LAST_LANE;
      seed.setup_valid <= 1'b0;
      seed.done_valid <= 1'b0;
      case (collect_state)
        C_IDLE:  if (job_pop) collect_state <= C_ROUND;
        C_ROUND: collect_state <= (collect_job.block == '0) ? C_SETUP : C_DONE;
        C_SETUP: begin
          seed.setup_valid <= !collect_left;
          collect_state <= C_DONE;
        end
        C_DONE: begin
          seed.done_valid <= !collect_left;
          collect_state   <= C_IDLE;
        end
        default: collect_state <= C_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (result_odd_valid && result_odd.tag.lane == LAST_LANE) begin
      seed.wr_engine <= result_odd.tag.engine;
      seed.wr_buf <= result_odd.tag.buffer;
      seed.wr_slot <= result_odd.tag.slot;
      seed.wr_group <= result_odd.tag.group;
      seed.wr_seed <= row;
      seed.wr_seed[LANES-2].resid <= result.resid;
      seed.wr_seed[LANES-2].diff1 <= result.diff1;
      seed.wr_seed[LANES-2].distance <= DIST_W'(result.distance);
      seed.wr_seed[LANES-2].proj <= result.proj;
      seed.wr_seed[LANES-2].proj_step <= result.proj_step;
      seed.wr_seed[LANES-1].resid <= result_odd.resid;
      seed.wr_seed[LANES-1].diff1 <= result_odd.diff1;
      seed.wr_seed[LANES-1].distance <= DIST_W'(result_odd.distance);
      seed.wr_seed[LANES-1].proj <= result_odd.proj;
      seed.wr_seed[LANES-1].proj_step <= result_odd.proj_step;
    end
    if (collect_state == C_SETUP) begin
      seed.setup_engine <= ENGINE_W'(collect_job.line % ENGINES);
      seed.setup_buf <= collect_job.buffer;
      seed.setup_slot <= SLOT_W'(collect_job.line >> ENGINE_BITS);
      seed.setup.diff2 <= collect_job.diff2;
      seed.setup.first_bound <= DELAY_W'((first_delay >>> FRAC_W) + FIRST_BOUND_MARGIN);
      seed.setup.focal_sample <= collect_job.focal_sample;
      seed.setup.focal_jump <= collect_job.focal ?
          DELAY_W'(focal_distance >> JUMP_SHIFT) + DELAY_W'(FOCAL_JUMP_MARGIN) : '0;
      seed.setup.entry_step <= event_entry[collect_job.buffer];
      seed.setup.ap_center0 <= collect_job.ap_center0;
      seed.setup.ap_center_step <= collect_job.ap_center_step;
      seed.setup.ap_half_step <= event_half[collect_job.buffer];
    end
    if (collect_state == C_DONE) begin
      seed.done_engine <= ENGINE_W'(collect_job.line % ENGINES);
      seed.done_buf <= collect_job.buffer;
      seed.done_slot <= SLOT_W'(collect_job.line >> ENGINE_BITS);
      seed.done_block <= BLOCK_W'(collect_job.block);
      seed.done_tx <= collect_tx;
    end
  end

endmodule
