module hbf_iq_fifo #(
    parameter  int unsigned DEPTH = 32,
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned PTR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic push,
    input logic [WIDTH-1:0] push_data,

    input logic pop,
    output logic empty,
    output logic [WIDTH-1:0] head
);

  logic [PTR_W:0] count;

  assign empty = (count == '0);

  hbf_fifo #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH)
  ) u_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (push),
      .push_data(push_data),
      .pop      (pop),
      .count    (count),
      .head     (head)
  );

endmodule
