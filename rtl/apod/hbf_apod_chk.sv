module hbf_apod_chk
  import hbf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [7:0] element_count[PROBES],
    input logic normal_valid,
    input logic [15:0] mantissa,
    input logic recip_valid,
    input logic [15:0] recip
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  for (genvar p = 0; p < PROBES; p++) begin : g_probe
    a_count_limit :
    assert property (element_count[p] <= 8'(MAX_ELEMENTS));
  end

  // the half-width mantissa is normalized and its reciprocal fits 16 bits
  a_mantissa_normal :
  assert property (normal_valid |-> mantissa[15]);
  a_recip_range :
  assert property (recip_valid |-> recip >= 16'd32768 && recip <= 16'd65532);

endmodule
