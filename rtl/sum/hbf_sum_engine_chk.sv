module hbf_sum_engine_chk
  import hbf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic [$clog2(SUM_CREDITS):0] count
);

  assert property (@(posedge clk) disable iff (!rst_n) push |-> (count < ($clog2(
      SUM_CREDITS
  ) + 1)'(SUM_CREDITS)));
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (count != '0));

endmodule
