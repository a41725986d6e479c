module hbf_interp_chk
  import hbf_pkg::*;
#(
    parameter int unsigned STAGES = 5
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic [INTERP_SET_W-1:0] in_set,
    input logic out_valid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_latency :
  assert property (in_valid |-> ##STAGES out_valid);
  a_no_spurious :
  assert property (!in_valid |-> ##STAGES !out_valid);
  a_set_known :
  assert property (in_valid |-> !$isunknown(in_set) && 32'(in_set) < INTERP_SETS);

endmodule
