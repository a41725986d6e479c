module hbf_tb_evt_monitor
  import hbf_pkg::*;
(
    input logic clk,
    input logic start,
    input row_t start_row,
    input logic [PORTS-1:0] start_missing,
    input logic [PORTS-1:0] start_realigned,
    input logic data_end,
    input row_t data_end_row,
    input logic [PORTS-1:0] port_lost
);

  int   starts;
  row_t base;

  // event starts, losses and data ends, as rows from the newest base
  always @(posedge clk) begin
    if (start) begin
      base = start_row;
      $display("%t evt: start %0d at row %0d, missing 0x%02h, realigned 0x%02h", $realtime, starts,
               start_row, start_missing, start_realigned);
      starts++;
    end
    if (port_lost != 0) $display("%t evt: ports 0x%02h lost", $realtime, port_lost);
    if (data_end)
      $display(
          "%t evt: data end %0d rows after the newest base", $realtime, row_t'(data_end_row - base)
      );
  end

endmodule
