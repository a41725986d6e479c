module hbf_ctl_span_chk (
    input logic clk,
    input logic rst_n,
    input logic start,
    input logic busy,
    input logic done,
    input logic state_idle,
    input logic walk_start,
    input logic walk_busy,
    input logic setup_root_valid,
    input logic walk_root_valid,
    input logic end_valid,
    input logic close
);

  a_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) start |-> state_idle);

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n) done |-> !busy && state_idle);

  a_quiet_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) state_idle |-> !walk_busy);

  a_walk_start_idle :
  assert property (@(posedge clk) disable iff (!rst_n) walk_start |-> !walk_busy);

  // the setup and the stations share one square root
  a_root_shared :
  assert property (@(posedge clk) disable iff (!rst_n) !(setup_root_valid && walk_root_valid));

  // the bound clears its extremes with the result of a close, so no end may
  // meet the close or the cycle after it
  a_close_alone :
  assert property (@(posedge clk) disable iff (!rst_n) close |-> !end_valid ##1 !end_valid);

endmodule
