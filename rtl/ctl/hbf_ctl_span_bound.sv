module hbf_ctl_span_bound
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
  import hbf_ctl_span_pkg::*;
#(
    parameter int unsigned RATE_LIMIT_KHZ = 40984,
    parameter int unsigned SPAN_LIMIT = 2048,

    // span in rows, and the engine schedule scaled by the rate limit
    localparam int unsigned SPAN_VALUE_W = VALUE_W - 13,
    localparam int unsigned SCHEDULE_W   = SPAN_SCHEDULE_W
) (
    input logic clk,
    input logic rst_n,

    // entry constants
    input logic start,
    input tx_mode_e tx_mode,
    input logic [SLOT_W:0] per_engine,
    input logic [FS_KHZ_W-1:0] fs_khz,
    input logic [ENTRY_STEP_W-1:0] entry_step,
    input logic signed [DELAY_OFFSET_W-1:0] delay_offset,

    // readiness reference of every line before its first counted interval
    input logic line_valid,
    input line_t line_index,
    input logic signed [DELAY_W-1:0] line_first_bound,
    input depth_t line_focal_sample,
    input logic [DELAY_W-1:0] line_focal_jump,

    // the lines of one interval in order, then its close
    input depth_t first_depth,
    input depth_t last_depth,
    input logic end_valid,
    input line_end_t line_end,
    input logic close,

    output logic busy,
    output logic result_valid,
    output logic [1:0] span_any,
    output logic [SPAN_VALUE_W-1:0] span_value[2],
    output logic span_fail,
    output logic lag_fail,
    output logic signed [SCHEDULE_W-1:0] lag_behind[2],
    output logic signed [SCHEDULE_W-1:0] schedule
);

  localparam int unsigned ROW_SHIFT = 14;
  localparam int unsigned OFFSET_SHIFT = 10;
  localparam int unsigned START_ROWS = 16;
  localparam int unsigned FIRST_BOUND_LEAD = 5;
  localparam int unsigned WINDOW_ROWS = 9;
  localparam int unsigned RING_LEAD = 24;
  localparam int unsigned STEP_W = SLOT_W + 1 + FS_KHZ_W + ROW_SHIFT + DEPTH_SPAN_W;
  localparam int unsigned LIMIT_W = $clog2(RING_DEPTH + 1) + 1;
  localparam longint unsigned ROW_SCALED = longint'(RATE_LIMIT_KHZ) << ROW_SHIFT;

  // references of the lines
  value_t reference[MAX_LINES];
  depth_t reference_depth[MAX_LINES];
  depth_t focal_sample[MAX_LINES];
  logic [DELAY_W-1:0] focal_jump[MAX_LINES];

  always_ff @(posedge clk) begin
    if (line_valid) begin
      focal_sample[line_index] <= line_focal_sample;
      focal_jump[line_index]   <= line_focal_jump;
    end
  end

  // readiness of a line without lanes at an end, from a reference
  function automatic value_t idle_bound(input value_t held, input depth_t held_depth,
                                        input depth_t depth, input depth_t focal,
                                        input logic [DELAY_W-1:0] jump);
    value_t rows;
    rows = VALUE_W'(depth);
    if (tx_mode == TX_FOCUSED && held_depth < focal && focal <= depth) begin
      rows = rows + VALUE_W'(jump);
    end
    return held + (rows <<< ROW_SHIFT);
  endfunction

  // extremes of the interval over its lines, in three stages after each
  // end; the ends of one interval come at least 18 cycles apart
  logic [1:0] weighted_any;
  logic [1:0] ready_any;
  value_t weighted_high[2];
  value_t weighted_low[2];
  value_t ready_high[2];
  line_t line;
  value_t latest;
  value_t depth_row[2];

  assign line = line_end.line;
  assign depth_row[0] = VALUE_W'(first_depth) <<< ROW_SHIFT;
  assign depth_row[1] = VALUE_W'(last_depth) <<< ROW_SHIFT;

  always_comb begin
    latest = line_end.counted_high[0] - depth_row[0];
    if (line_end.counted_high[1] - depth_row[1] > latest)
      latest = line_end.counted_high[1] - depth_row[1];
  end

  // stage 1: the end and the line's reference before it moves
  logic [2:0] end_stage;
  line_end_t end_q;
  depth_t first_q;
  depth_t last_q;
  value_t held_q;
  depth_t held_depth_q;
  value_t latest_q;
  depth_t focal_q;
  logic [DELAY_W-1:0] jump_q;
  logic unused_end;

  assign unused_end = ^{end_q.line};

  always_ff @(posedge clk) begin
    if (end_valid) begin
      end_q <= line_end;
      first_q <= first_depth;
      last_q <= last_depth;
      held_q <= reference[line];
      held_depth_q <= reference_depth[line];
      latest_q <= latest;
      focal_q <= focal_sample[line];
      jump_q <= focal_jump[line];
    end
  end

  // stage 2: readiness of the line without lanes under either reference
  value_t idle_old[2];
  value_t idle_new[2];

  always_ff @(posedge clk) begin
    if (end_stage[0]) begin
      idle_old[0] <= idle_bound(held_q, held_depth_q, first_q, focal_q, jump_q);
      idle_old[1] <= idle_bound(held_q, held_depth_q, last_q, focal_q, jump_q);
      idle_new[0] <= idle_bound(latest_q, first_q, first_q, focal_q, jump_q);
      idle_new[1] <= idle_bound(latest_q, first_q, last_q, focal_q, jump_q);
    end
  end

  // stage 3: readiness of the line at both ends
  value_t line_ready[2];

  always_ff @(posedge clk) begin
    if (end_stage[1]) begin
      for (int side = 0; side < 2; side++) begin
        value_t ready;
        ready = end_q.counted ? end_q.counted_high[side] : idle_old[side];
        if (end_q.counted && end_q.on_array != 2'b11) begin
          if (idle_old[side] > ready) ready = idle_old[side];
          if (idle_new[side] > ready) ready = idle_new[side];
        end
        line_ready[side] <= ready;
      end
    end
  end

  // the extremes are taken after stage 3 and cleared once the close has
  // taken them
  logic [2:0] close_delay;
  logic close_taken;

  assign close_taken = close_delay[2];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      end_stage <= '0;
      close_delay <= '0;
      weighted_any <= '0;
      ready_any <= '0;
    end else begin
      end_stage   <= {end_stage[1:0], end_valid};
      close_delay <= {close_delay[1:0], close};
      if (start || close_taken) begin
        weighted_any <= '0;
        ready_any <= '0;
      end else if (end_stage[2]) begin
        ready_any <= 2'b11;
        if (end_q.weighted) weighted_any <= 2'b11;
      end
    end
    if (end_stage[2]) begin
      for (int side = 0; side < 2; side++) begin
        if (!ready_any[side] || line_ready[side] > ready_high[side])
          ready_high[side] <= line_ready[side];
        if (end_q.weighted) begin
          if (!weighted_any[side] || end_q.weighted_high[side] > weighted_high[side]) begin
            weighted_high[side] <= end_q.weighted_high[side];
          end
          if (!weighted_any[side] || end_q.weighted_low[side] < weighted_low[side]) begin
            weighted_low[side] <= end_q.weighted_low[side];
          end
        end
      end
    end
  end

  // the last counted interval of a line moves its reference
  always_ff @(posedge clk) begin
    if (line_valid) begin
      reference[line_index] <= ((VALUE_W'(line_first_bound) - VALUE_W'(FIRST_BOUND_LEAD)) <<< ROW_SHIFT) -
          (VALUE_W'(delay_offset) <<< OFFSET_SHIFT);
      reference_depth[line_index] <= '0;
    end else if (end_valid && line_end.counted) begin
      reference[line] <= latest;
      reference_depth[line] <= first_depth;
    end
  end

  // engine schedule, scaled by the rate limit, in four stages after the
  // extremes are taken
  logic signed [SCHEDULE_W-1:0] engine;
  logic signed [SCHEDULE_W-1:0] engine_start;
  logic signed [SCHEDULE_W-1:0] ring_limit;
  logic signed [LIMIT_W-1:0] ring_rows;
  logic [DEPTH_SPAN_W-1:0] height;
  logic [DEPTH_SPAN_W+SLOT_W:0] height_engines;

  always_ff @(posedge clk) begin
    if (close) height <= DEPTH_SPAN_W'(last_depth) - DEPTH_SPAN_W'(first_depth);
  end
  assign engine_start = SCHEDULE_W'(RATE_LIMIT_KHZ) * ((SCHEDULE_W'(START_ROWS) <<< ROW_SHIFT) -
                                                      (SCHEDULE_W'(delay_offset) <<< OFFSET_SHIFT));
  assign ring_rows = LIMIT_W'(RING_DEPTH) - LIMIT_W'(WINDOW_ROWS + RING_LEAD) - LIMIT_W'(entry_step);

  always_ff @(posedge clk) begin
    if (start) ring_limit <= SCHEDULE_W'(ring_rows) * SCHEDULE_W'(ROW_SCALED);
  end

  // stage 1: scaled extremes, step and spread
  logic [3:0] stage_valid;
  logic [1:0] weighted_q;
  logic [1:0] ready_q;
  logic signed [SCHEDULE_W-1:0] ready_scaled[2];
  logic signed [SCHEDULE_W-1:0] low_scaled[2];
  logic [STEP_W-1:0] engine_step;
  logic signed [VALUE_W-1:0] spread[2];

  always_ff @(posedge clk) begin
    if (close_taken) begin
      weighted_q <= weighted_any;
      ready_q <= ready_any;
      height_engines <= $bits(height_engines)'(height) * $bits(height_engines)'(per_engine);
      for (int side = 0; side < 2; side++) begin
        ready_scaled[side] <= SCHEDULE_W'(RATE_LIMIT_KHZ) * SCHEDULE_W'(ready_high[side]);
        low_scaled[side] <= SCHEDULE_W'(RATE_LIMIT_KHZ) * SCHEDULE_W'(weighted_low[side]);
        spread[side] <= weighted_high[side] - weighted_low[side];
      end
    end
  end

  // stage 2: the wait at the first end, and the span in rows
  logic signed [SCHEDULE_W-1:0] engine_first;
  logic signed [VALUE_W-1:0] rows[2];

  // the step is formed over two stages, one multiply in each, and is first
  // used in stage 3
  always_ff @(posedge clk) begin
    if (stage_valid[0]) begin
      engine_step <= STEP_W'(height_engines) * STEP_W'(fs_khz) << ROW_SHIFT;
      engine_first <= (ready_q[0] && ready_scaled[0] > engine) ? ready_scaled[0] : engine;
      for (int side = 0; side < 2; side++) begin
        rows[side] <= (spread[side] >>> ROW_SHIFT) + VALUE_W'(WINDOW_ROWS);
      end
    end
  end

  // stage 3: the wait at the last end, and the lag at the first
  logic signed [SCHEDULE_W-1:0] engine_last;
  logic signed [SCHEDULE_W-1:0] engine_run;
  logic signed [SCHEDULE_W-1:0] behind_first;

  assign engine_run = engine_first + SCHEDULE_W'(engine_step);

  always_ff @(posedge clk) begin
    if (stage_valid[1]) begin
      engine_last  <= (ready_q[1] && ready_scaled[1] > engine_run) ? ready_scaled[1] : engine_run;
      behind_first <= engine_first - low_scaled[0];
    end
  end

  // stage 4: the lag at the last end and both verdicts; a lag above the ring
  // is a multiple of the scaled row above the limit, so no quotient is formed
  logic signed [SCHEDULE_W-1:0] behind_last;

  assign behind_last = engine_last - low_scaled[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      stage_valid <= '0;
      engine <= '0;
      span_any <= '0;
      span_fail <= 1'b0;
      lag_fail <= 1'b0;
    end else begin
      stage_valid <= {stage_valid[2:0], close_taken};
      if (start) begin
        engine <= engine_start;
      end else if (stage_valid[2]) begin
        engine <= engine_last;
      end
      if (stage_valid[2]) begin
        span_any <= weighted_q;
        span_fail <= 1'b0;
        lag_fail <= (weighted_q[0] && behind_first > ring_limit) ||
            (weighted_q[1] && behind_last > ring_limit);
        for (int side = 0; side < 2; side++) begin
          if (weighted_q[side] && rows[side] > VALUE_W'(SPAN_LIMIT)) span_fail <= 1'b1;
        end
      end
    end
    if (stage_valid[2]) begin
      lag_behind[0] <= behind_first;
      lag_behind[1] <= behind_last;
      for (int side = 0; side < 2; side++) begin
        span_value[side] <= SPAN_VALUE_W'(rows[side]);
      end
    end
  end

  assign result_valid = stage_valid[3];
  assign schedule = engine;
  assign busy = end_stage != '0 || close_delay != '0 || stage_valid != '0;

endmodule
