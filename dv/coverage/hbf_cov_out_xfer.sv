module hbf_cov_out_xfer (
    input logic clk,
    input logic rst_n,

    input logic read_held
);

  c_read_waits_for_write :
  cover property (@(posedge clk) disable iff (!rst_n) read_held);

endmodule
