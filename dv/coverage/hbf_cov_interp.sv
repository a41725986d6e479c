module hbf_cov_interp
  import hbf_pkg::*;
#(
    parameter int unsigned SUM_W = 40,
    parameter int unsigned SHIFT = 16
) (
    input logic clk,
    input logic rst_n,

    input logic valid,
    input logic [LANES-1:0][SUM_W-1:0] sum
);

  localparam longint OUT_MAX = 2 ** (INTERP_W - 1) - 1;
  localparam longint OUT_MIN = -(2 ** (INTERP_W - 1));

  // scaled lane sums beyond the 16-bit output
  logic above;
  logic below;

  always_comb begin
    above = 1'b0;
    below = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      if (longint'($signed(sum[l]) >>> SHIFT) > OUT_MAX) begin
        above = 1'b1;
      end
      if (longint'($signed(sum[l]) >>> SHIFT) < OUT_MIN) begin
        below = 1'b1;
      end
    end
  end

  c_interp_above :
  cover property (@(posedge clk) disable iff (!rst_n) valid && above);
  c_interp_below :
  cover property (@(posedge clk) disable iff (!rst_n) valid && below);

endmodule
