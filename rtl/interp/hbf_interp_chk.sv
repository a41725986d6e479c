module hbf_interp_chk #(
    parameter int unsigned STAGES = 5
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic out_valid
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n); a_latency :
  assert property (in_valid |-> ##STAGES out_valid);
  a_no_spurious :
  assert property (!in_valid |-> ##STAGES !out_valid);

endmodule
