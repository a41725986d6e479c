module hbf_geom_mul #(
    parameter  int unsigned A_W = 33,
    parameter  int unsigned B_W = 33,
    localparam int unsigned P_W = A_W + B_W
) (
    input  logic                  clk,
    input  logic signed [A_W-1:0] a,
    input  logic signed [B_W-1:0] b,
    output logic signed [P_W-1:0] product
);

  localparam int unsigned LOW_W = B_W / 2;
  localparam int unsigned HIGH_W = B_W - LOW_W;

  // two partial products, summed in the second stage
  logic signed [A_W+LOW_W:0] low_part;
  logic signed [A_W+HIGH_W-1:0] high_part;

  always_ff @(posedge clk) begin
    low_part  <= a * $signed({1'b0, b[LOW_W-1:0]});
    high_part <= a * $signed(b[B_W-1:LOW_W]);
  end

  always_ff @(posedge clk) begin
    product <= (P_W'(high_part) <<< LOW_W) + P_W'(low_part);
  end

endmodule
