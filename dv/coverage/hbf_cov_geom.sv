module hbf_cov_geom
  import hbf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic fix,
    input logic [1:0] kind
);

  // probe kind of the previous event prepared
  logic last_valid;
  logic [1:0] last_kind;
  logic [2:0][2:0] kind_after;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      last_valid <= 1'b0;
      last_kind  <= '0;
      kind_after <= '0;
    end else if (fix) begin
      last_valid <= 1'b1;
      last_kind  <= kind;
      if (last_valid && last_kind < 2'd3 && kind < 2'd3) begin
        kind_after[last_kind][kind] <= 1'b1;
      end
    end
  end

  logic every_kind_change;

  assign every_kind_change = kind_after[PROBE_LINEAR][PROBE_CONVEX] &&
      kind_after[PROBE_LINEAR][PROBE_PHASED] && kind_after[PROBE_CONVEX][PROBE_LINEAR] &&
      kind_after[PROBE_CONVEX][PROBE_PHASED] && kind_after[PROBE_PHASED][PROBE_LINEAR] &&
      kind_after[PROBE_PHASED][PROBE_CONVEX];

  c_probe_linear :
  cover property (@(posedge clk) disable iff (!rst_n) fix && kind == PROBE_LINEAR);
  c_probe_convex :
  cover property (@(posedge clk) disable iff (!rst_n) fix && kind == PROBE_CONVEX);
  c_probe_phased :
  cover property (@(posedge clk) disable iff (!rst_n) fix && kind == PROBE_PHASED);
  c_probe_every_change :
  cover property (@(posedge clk) disable iff (!rst_n) every_kind_change);

endmodule
