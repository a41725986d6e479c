// clk and rst_n go unused when DEPTH is 0
/* verilator lint_off UNUSEDSIGNAL */
module hbf_engine_delay #(
    parameter int unsigned WIDTH = 1,
    parameter int unsigned DEPTH = 1,
    parameter bit RESET = 1'b0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] in,
    output logic [WIDTH-1:0] out
);
  /* verilator lint_on UNUSEDSIGNAL */

  if (DEPTH == 0) begin : g_wire
    assign out = in;
  end else begin : g_stages
    logic [WIDTH-1:0] stage[DEPTH];

    always_ff @(posedge clk) begin
      if (RESET && !rst_n) begin
        for (int d = 0; d < DEPTH; d++) begin
          stage[d] <= '0;
        end
      end else begin
        stage[0] <= in;
        for (int d = 1; d < DEPTH; d++) begin
          stage[d] <= stage[d-1];
        end
      end
    end

    assign out = stage[DEPTH-1];
  end

endmodule
