module hbf_ctl_span_chk (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic busy,
    input logic done,
    input logic line_write,
    input logic div_active,
    input logic job_valid,
    input logic job_base,
    input logic span_valid,
    input logic [7:0] outstanding,
    input logic checkpoint_run,
    input logic state_idle
);

  // the edge divisions of a line end before the next line is written
  a_line_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) line_write |-> !div_active);

  // the point pipeline expands every line into four items
  a_job_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      job_valid && !job_base |=> !job_valid ##1 !job_valid ##1 !job_valid);

  a_result_expected :
  assert property (@(posedge clk) disable iff (!rst_n) span_valid |-> outstanding != '0 || job_valid);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_idle);

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy && state_idle);

  a_quiet_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n)
      state_idle && !start |-> !checkpoint_run && outstanding == '0);

endmodule
