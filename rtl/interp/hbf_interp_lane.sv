module hbf_interp_lane
  import hbf_pkg::*;
#(
    parameter int unsigned ROW_SEL_W = 5,
    parameter int unsigned SUM_W = 36,
    parameter int unsigned SHIFT = 16
) (
    input logic clk,

    input logic [INTERP_ROWS-1:0][TAPS-1:0][COEF_W-1:0] coef,
    input logic [ROW_SEL_W-1:0] row,
    input logic [SUBPHASE_W-1:0] subphase,
    input sample_t [TAPS-1:0] data,

    output logic signed [SUM_W-1:0] sum
);

  localparam int unsigned DIFF_W = COEF_W + 1;
  localparam int unsigned BLEND_W = COEF_W + SUBPHASE_W;
  localparam int unsigned PRODUCT_W = SAMPLE_W + BLEND_W;
  localparam int unsigned HALF_TAPS = TAPS / 2;
  localparam int unsigned HALF_W = PRODUCT_W + $clog2(HALF_TAPS);

  typedef logic signed [COEF_W-1:0] coef_t;
  typedef logic signed [DIFF_W-1:0] diff_t;
  typedef logic signed [BLEND_W-1:0] blend_t;
  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [HALF_W-1:0] half_t;
  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [ROW_SEL_W-1:0] row_t;

  localparam sum_t ROUND = sum_t'(1) <<< (SHIFT - 1);

  coef_t [TAPS-1:0] coef_low;
  coef_t [TAPS-1:0] coef_high;

  coef_t [TAPS-1:0] base_q;
  diff_t [TAPS-1:0] diff_q;
  logic [SUBPHASE_W-1:0] sub_q;
  sample_t [TAPS-1:0] data_q;
  blend_t [TAPS-1:0] blend_q;
  sample_t [TAPS-1:0] blend_data_q;
  product_t [TAPS-1:0] product_q;
  half_t [1:0] half_q;

  // rows p and p + 1 of the selected set
  always_comb begin
    for (int t = 0; t < TAPS; t++) begin
      coef_low[t]  = coef[row][t];
      coef_high[t] = coef[row+row_t'(1)][t];
    end
  end

  always_ff @(posedge clk) begin
    // row p and its difference to row p + 1
    for (int t = 0; t < TAPS; t++) begin
      base_q[t] <= coef_low[t];
      diff_q[t] <= diff_t'(coef_high[t]) - diff_t'(coef_low[t]);
      data_q[t] <= data[t];
    end
    sub_q <= subphase;

    // blend: 8 * low + s * (high - low) may wrap in the partial terms,
    // but the sum is exact because (8 - s) * low + s * high fits BLEND_W
    for (int t = 0; t < TAPS; t++) begin
      blend_q[t] <= (blend_t'(base_q[t]) <<< SUBPHASE_W) + blend_t'(diff_q[t]) * blend_t'(sub_q);
      blend_data_q[t] <= data_q[t];
    end

    // taps
    for (int t = 0; t < TAPS; t++) begin
      product_q[t] <= product_t'(blend_q[t]) * product_t'(blend_data_q[t]);
    end

    // two adder levels
    for (int h = 0; h < 2; h++) begin
      half_q[h] <= (half_t'(product_q[HALF_TAPS*h]) + half_t'(product_q[HALF_TAPS*h+1]))
          + (half_t'(product_q[HALF_TAPS*h+2]) + half_t'(product_q[HALF_TAPS*h+3]));
    end

    // last level with the rounding constant
    sum <= sum_t'(half_q[0]) + sum_t'(half_q[1]) + ROUND;
  end

endmodule
