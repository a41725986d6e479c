module hbf_cov_engine (
    input logic clk,
    input logic rst_n,

    input logic later_second
);

  c_later_end_second :
  cover property (@(posedge clk) disable iff (!rst_n) later_second);

endmodule
