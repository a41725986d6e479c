module hbf_cov_iq
  import hbf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic valid,
    input logic signed [63:0] rounded_i,
    input logic signed [63:0] rounded_q
);

  localparam longint MIX_MAX = 2 ** (MIX_W - 1) - 1;
  localparam longint MIX_MIN = -(2 ** (MIX_W - 1));

  // rounded mixer products beyond the 18-bit output
  c_mix_above :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid && (rounded_i > MIX_MAX || rounded_q > MIX_MAX));
  c_mix_below :
  cover property (@(posedge clk) disable iff (!rst_n)
      valid && (rounded_i < MIX_MIN || rounded_q < MIX_MIN));

endmodule
