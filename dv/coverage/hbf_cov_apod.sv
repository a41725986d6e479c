module hbf_cov_apod (
    input logic clk,
    input logic rst_n,

    input logic valid,
    input logic single_element
);

  c_one_element :
  cover property (@(posedge clk) disable iff (!rst_n) valid && single_element);

endmodule
