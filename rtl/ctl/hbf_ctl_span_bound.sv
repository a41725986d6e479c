module hbf_ctl_span_bound
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
  import hbf_ctl_span_pkg::*;
#(
    parameter int unsigned RATE_LIMIT_KHZ = 40984,
    parameter int unsigned SPAN_LIMIT = 2048,

    // span in rows, and the engine schedule scaled by the rate limit
    localparam int unsigned SPAN_VALUE_W = VALUE_W - 13,
    localparam int unsigned SCHEDULE_W   = 64
) (
    input logic clk,
    input logic rst_n,

    // entry constants
    input logic start,
    input tx_mode_e tx_mode,
    input logic [SLOT_W:0] per_engine,
    input logic [15:0] fs_khz,
    input logic [7:0] entry_step,
    input logic signed [15:0] delay_offset,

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

    output logic result_valid,
    output logic [1:0] span_any,
    output logic [SPAN_VALUE_W-1:0] span_value[2],
    output logic span_fail,
    output logic lag_fail,
    output logic signed [SCHEDULE_W-1:0] lag_behind[2]
);

  localparam int unsigned ROW_SHIFT = 14;
  localparam int unsigned OFFSET_SHIFT = 10;
  localparam int unsigned START_ROWS = 16;
  localparam int unsigned FIRST_BOUND_LEAD = 5;
  localparam int unsigned WINDOW_ROWS = 9;
  localparam int unsigned RING_LEAD = 24;
  localparam int unsigned STEP_W = SLOT_W + 1 + 16 + ROW_SHIFT + DEPTH_SPAN_W;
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

  // extremes of the interval over its lines
  logic [1:0] weighted_any;
  logic [1:0] ready_any;
  value_t weighted_high[2];
  value_t weighted_low[2];
  value_t ready_high[2];
  line_t line;
  value_t held;
  depth_t held_depth;
  value_t latest;
  value_t idle_old[2];
  value_t idle_new[2];
  value_t depth_row[2];

  assign line = line_end.line;
  assign held = reference[line];
  assign held_depth = reference_depth[line];
  assign depth_row[0] = VALUE_W'(first_depth) <<< ROW_SHIFT;
  assign depth_row[1] = VALUE_W'(last_depth) <<< ROW_SHIFT;

  always_comb begin
    latest = line_end.counted_high[0] - depth_row[0];
    if (line_end.counted_high[1] - depth_row[1] > latest)
      latest = line_end.counted_high[1] - depth_row[1];
    idle_old[0] = idle_bound(held, held_depth, first_depth, focal_sample[line], focal_jump[line]);
    idle_old[1] = idle_bound(held, held_depth, last_depth, focal_sample[line], focal_jump[line]);
    idle_new[0] =
        idle_bound(latest, first_depth, first_depth, focal_sample[line], focal_jump[line]);
    idle_new[1] = idle_bound(latest, first_depth, last_depth, focal_sample[line], focal_jump[line]);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      weighted_any <= '0;
      ready_any <= '0;
    end else if (start || result_valid) begin
      weighted_any <= '0;
      ready_any <= '0;
    end else if (end_valid) begin
      for (int side = 0; side < 2; side++) begin
        value_t ready;
        ready = line_end.counted ? line_end.counted_high[side] : idle_old[side];
        if (line_end.counted && line_end.on_array != 2'b11) begin
          if (idle_old[side] > ready) ready = idle_old[side];
          if (idle_new[side] > ready) ready = idle_new[side];
        end
        if (!ready_any[side] || ready > ready_high[side]) ready_high[side] <= ready;
        ready_any[side] <= 1'b1;
        if (line_end.weighted) begin
          if (!weighted_any[side] || line_end.weighted_high[side] > weighted_high[side]) begin
            weighted_high[side] <= line_end.weighted_high[side];
          end
          if (!weighted_any[side] || line_end.weighted_low[side] < weighted_low[side]) begin
            weighted_low[side] <= line_end.weighted_low[side];
          end
          weighted_any[side] <= 1'b1;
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

  // engine schedule, scaled by the rate limit
  logic signed [SCHEDULE_W-1:0] engine;
  logic signed [SCHEDULE_W-1:0] engine_start;
  logic [STEP_W-1:0] engine_step;
  logic signed [SCHEDULE_W-1:0] engine_first;
  logic signed [SCHEDULE_W-1:0] engine_last;
  logic signed [SCHEDULE_W-1:0] ready_scaled[2];
  logic signed [SCHEDULE_W-1:0] low_scaled[2];
  logic signed [SCHEDULE_W-1:0] ring_limit;
  logic signed [LIMIT_W-1:0] ring_rows;
  logic [DEPTH_SPAN_W-1:0] height;

  assign height = DEPTH_SPAN_W'(last_depth) - DEPTH_SPAN_W'(first_depth);
  assign engine_start = SCHEDULE_W'(RATE_LIMIT_KHZ) * ((SCHEDULE_W'(START_ROWS) <<< ROW_SHIFT) -
                                                      (SCHEDULE_W'(delay_offset) <<< OFFSET_SHIFT));
  assign engine_step = STEP_W'(height) * STEP_W'(per_engine) * STEP_W'(fs_khz) << ROW_SHIFT;
  assign ring_rows = LIMIT_W'(RING_DEPTH) - LIMIT_W'(WINDOW_ROWS + RING_LEAD) - LIMIT_W'(entry_step);
  assign ring_limit = SCHEDULE_W'(ring_rows) * SCHEDULE_W'(ROW_SCALED);

  for (genvar side = 0; side < 2; side++) begin : g_scaled
    assign ready_scaled[side] = SCHEDULE_W'(RATE_LIMIT_KHZ) * SCHEDULE_W'(ready_high[side]);
    assign low_scaled[side]   = SCHEDULE_W'(RATE_LIMIT_KHZ) * SCHEDULE_W'(weighted_low[side]);
  end

  always_comb begin
    engine_first = engine;
    if (ready_any[0] && ready_scaled[0] > engine_first) engine_first = ready_scaled[0];
    engine_last = engine_first + SCHEDULE_W'(engine_step);
    if (ready_any[1] && ready_scaled[1] > engine_last) engine_last = ready_scaled[1];
  end

  // span and lag at both ends; a lag above the ring is a multiple of the
  // scaled row above the limit, so no quotient is formed
  logic signed [VALUE_W-1:0] spread[2];

  assign spread[0] = weighted_high[0] - weighted_low[0];
  assign spread[1] = weighted_high[1] - weighted_low[1];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      engine <= '0;
      result_valid <= 1'b0;
      span_any <= '0;
      span_fail <= 1'b0;
      lag_fail <= 1'b0;
    end else begin
      result_valid <= close;
      if (start) begin
        engine <= engine_start;
      end else if (close) begin
        engine <= engine_last;
        span_any <= weighted_any;
        span_fail <= 1'b0;
        lag_fail <= 1'b0;
        for (int side = 0; side < 2; side++) begin
          logic signed [SCHEDULE_W-1:0] behind;
          behind = ((side == 0) ? engine_first : engine_last) - low_scaled[side];
          span_value[side] <= SPAN_VALUE_W'((spread[side] >>> ROW_SHIFT) + VALUE_W'(WINDOW_ROWS));
          lag_behind[side] <= behind;
          if (weighted_any[side]) begin
            if ((spread[side] >>> ROW_SHIFT) + VALUE_W'(WINDOW_ROWS) > VALUE_W'(SPAN_LIMIT)) begin
              span_fail <= 1'b1;
            end
            if (behind > ring_limit) lag_fail <= 1'b1;
          end
        end
      end
    end
  end

endmodule
