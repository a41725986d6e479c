module hbf_reset_history #(
    parameter int unsigned CYCLES = 1
) (
    input  logic              clk,
    input  logic              rst_n,
    output logic [CYCLES-1:0] out_of_reset
);

  // bit i is set when the last i + 1 cycles were out of reset
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      out_of_reset <= '0;
    end else begin
      out_of_reset <= CYCLES'({out_of_reset, 1'b1});
    end
  end

endmodule
