module hbf_iq_fifo_chk #(
    parameter int unsigned DEPTH = 32
) (
    input logic clk,
    input logic rst_n,
    input logic push,
    input logic pop,
    input logic [$clog2(DEPTH):0] count
);

  assert property (@(posedge clk) disable iff (!rst_n) push |-> (count < ($clog2(
      DEPTH
  ) + 1)'(DEPTH)) || pop);
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> (count != '0));

endmodule
