module hbf_ctl_hold_chk
  import hbf_pkg::*;
  import hbf_ctl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic trigger,
    input logic bind_fire,
    input logic bind_skip,
    input logic hold_skip,
    input logic [2:0] update_stage,
    input logic update_skip,
    input logic signed [HOLD_W-1:0] delay_next,
    input logic [FIGURE_W-1:0] headroom,
    input logic figure_ret,
    input reach_t reach_rows,
    input logic staging,
    input logic staged_valid,
    input logic signed [HOLD_W-1:0] free_last,
    input logic signed [HOLD_W-1:0] start_latest,
    input logic signed [HOLD_W-1:0] alloc_floor,
    input logic signed [HOLD_W-1:0] prep_ready
);

  // one state update at a time
  a_update_alone :
  assert property (@(posedge clk) disable iff (!rst_n) trigger |-> update_stage == '0);

  a_hold_is_skip :
  assert property (@(posedge clk) disable iff (!rst_n) bind_fire && hold_skip |-> bind_skip);

  // a bound event stays within its headroom
  a_delay_in_headroom :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_stage[2] && !update_skip |-> delay_next >= 0 && delay_next <= $signed(
      {1'b0, headroom}
  ));

  // the engines are free of the newest event no sooner than it starts
  a_free_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) free_last >= start_latest);

  // the next preparation never starts before its context is allocated
  a_ready_after_alloc :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_stage[2] |=> prep_ready >= alloc_floor || prep_ready == $signed(
      HOLD_W'(1 << 25)
  ));

  // the reach moves only at the edge that ends a trigger's cycle
  a_reach_at_trigger :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && $changed(reach_rows) |-> $past(trigger));

  // the staged figures arrive before the entry can be allocated
  a_figures_staged :
  assert property (@(posedge clk) disable iff (!rst_n) figure_ret |-> staging && !staged_valid);

endmodule
