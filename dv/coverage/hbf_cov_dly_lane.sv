module hbf_cov_dly_lane (
    input logic clk,
    input logic rst_n,

    input logic state_valid,
    input logic zero_distance
);

  // zero_distance is registered twice after the tracker state it tests
  logic [1:0] valid_q;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_q <= '0;
    end else begin
      valid_q <= {valid_q[0], state_valid};
    end
  end

  c_zero_distance :
  cover property (@(posedge clk) disable iff (!rst_n) valid_q[1] && zero_distance);

endmodule
