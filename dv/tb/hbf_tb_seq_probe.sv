module hbf_tb_seq_probe
  import hbf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic start,
    input row_t start_row
);

  longint cycle;

  always @(posedge clk) begin
    cycle++;
    if (rst_n && start) hbf_tb_seq_pkg::note_start(start_row, cycle, $realtime);
  end

endmodule
