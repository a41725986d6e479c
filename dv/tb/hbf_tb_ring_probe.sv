module hbf_tb_ring_probe
  import hbf_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input row_t committed_row
);

  longint cycle;

  always @(posedge clk) begin
    cycle++;
    if (rst_n) hbf_tb_seq_pkg::note_commit(committed_row, cycle);
  end

endmodule
