module hbf_iq_mac
  import hbf_pkg::*;
  import hbf_iq_pkg::*;
(
    input logic clk,
    input mix_t [IQ_TAPS-1:0] data,
    input coef_t [IQ_TAPS-1:0] coef,
    input logic [SHIFT_W-1:0] shift,
    output iq_t result
);

  localparam int unsigned PRODUCT_W = MIX_W + COEF_W;
  localparam int unsigned QUADS = IQ_TAPS / 4;
  localparam int unsigned QUAD_W = PRODUCT_W + 2;
  localparam int unsigned SIXTEENS = QUADS / 4;
  localparam int unsigned SIXTEEN_W = QUAD_W + 2;
  localparam int unsigned TOTAL_W = SIXTEEN_W + 2;
  localparam logic signed [ACC_W-1:0] IQ_MAX = ACC_W'((2 ** (IQ_W - 1)) - 1);
  localparam logic signed [ACC_W-1:0] IQ_MIN = -ACC_W'(2 ** (IQ_W - 1));

  typedef logic signed [PRODUCT_W-1:0] product_t;
  typedef logic signed [QUAD_W-1:0] quad_t;
  typedef logic signed [SIXTEEN_W-1:0] sixteen_t;

  // multipliers
  product_t [IQ_TAPS-1:0] product_q;
  logic [SHIFT_W-1:0] product_shift_q;

  always_ff @(posedge clk) begin
    for (int t = 0; t < IQ_TAPS; t++) begin
      product_q[t] <= PRODUCT_W'(data[t]) * PRODUCT_W'(coef[t]);
    end
    product_shift_q <= shift;
  end

  // adder tree, two levels per stage
  quad_t [QUADS-1:0] quad_q;
  sixteen_t [SIXTEENS-1:0] sixteen_q;
  acc_t total_q;
  logic [SHIFT_W-1:0] quad_shift_q;
  logic [SHIFT_W-1:0] sixteen_shift_q;
  logic [SHIFT_W-1:0] total_shift_q;

  always_ff @(posedge clk) begin
    for (int q = 0; q < QUADS; q++) begin
      quad_q[q] <= (QUAD_W'(product_q[4*q]) + QUAD_W'(product_q[4*q+1]))
                 + (QUAD_W'(product_q[4*q+2]) + QUAD_W'(product_q[4*q+3]));
    end
    for (int s = 0; s < SIXTEENS; s++) begin
      sixteen_q[s] <= (SIXTEEN_W'(quad_q[4*s]) + SIXTEEN_W'(quad_q[4*s+1]))
                    + (SIXTEEN_W'(quad_q[4*s+2]) + SIXTEEN_W'(quad_q[4*s+3]));
    end
    total_q <= ACC_W'((TOTAL_W'(sixteen_q[0]) + TOTAL_W'(sixteen_q[1]))
                    + (TOTAL_W'(sixteen_q[2]) + TOTAL_W'(sixteen_q[3])));
    quad_shift_q <= product_shift_q;
    sixteen_shift_q <= quad_shift_q;
    total_shift_q <= sixteen_shift_q;
  end

  // round half up
  acc_t biased_q;
  logic [SHIFT_W-1:0] biased_shift_q;

  always_ff @(posedge clk) begin
    biased_q <= total_q + ((total_shift_q == '0) ? '0 : (ACC_W'(1) << (total_shift_q - 1'b1)));
    biased_shift_q <= total_shift_q;
  end

  // shift and saturate
  acc_t shifted;

  assign shifted = biased_q >>> biased_shift_q;

  always_ff @(posedge clk) begin
    if (shifted > IQ_MAX) begin
      result <= IQ_MAX[IQ_W-1:0];
    end else if (shifted < IQ_MIN) begin
      result <= IQ_MIN[IQ_W-1:0];
    end else begin
      result <= shifted[IQ_W-1:0];
    end
  end

endmodule
