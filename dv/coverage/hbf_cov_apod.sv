module hbf_cov_apod
  import hbf_pkg::*;
#(
    parameter int unsigned SCALED_W = 34
) (
    input logic clk,
    input logic rst_n,

    input logic valid,
    input logic single_element,

    input logic scaled_valid,
    input logic signed [SCALED_W-1:0] scaled[LANES]
);

  localparam int unsigned SCALED_FRAC = 24;

  // window index of each lane before its clamps
  logic index_below;
  logic index_above;

  always_comb begin
    longint centred;
    index_below = 1'b0;
    index_above = 1'b0;
    for (int l = 0; l < LANES; l++) begin
      centred = longint'(scaled[l] >>> SCALED_FRAC) + longint'(WINDOW_ENTRIES / 2);
      if (centred < 0) begin
        index_below = 1'b1;
      end
      if (centred > longint'(WINDOW_ENTRIES - 1)) begin
        index_above = 1'b1;
      end
    end
  end

  c_one_element :
  cover property (@(posedge clk) disable iff (!rst_n) valid && single_element);
  c_window_index_below :
  cover property (@(posedge clk) disable iff (!rst_n) scaled_valid && index_below);
  c_window_index_above :
  cover property (@(posedge clk) disable iff (!rst_n) scaled_valid && index_above);

endmodule
