module hbf_engine_chk
  import hbf_pkg::*;
#(
    parameter int unsigned CREDIT_W = 3
) (
    input logic clk,
    input logic rst_n,

    input logic issue_read,
    input logic issue_frame_start,
    input logic cmd_valid,
    input logic cmd_first,
    input logic start,
    input logic [CREDIT_W-1:0] credits,

    input logic dly_valid,
    input logic dly_expected,
    input logic apod_valid,
    input logic apod_expected,
    input logic interp_valid,
    input logic interp_expected,

    input logic req_valid,
    input logic [LANES-1:0] req_enable,
    input logic [LANES-1:0] rsp_valid,
    input logic [LANES-1:0] rsp_expected,

    input logic prod_valid,
    input logic prod_first,
    input logic prod_last,
    input ctx_t prod_ctx,
    input logic [SLOT_W-1:0] prod_slot,
    input depth_t prod_depth,
    input logic prod_line_end,
    input logic prod_tag_only,
    input line_flags_t prod_flags,
    input prod_t [LANES-1:0] prod_lane,
    input logic credit
);

  default clocking cb @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  // set when the last cycle was out of reset, because nothing is registered
  // from a cycle in reset
  logic out_of_reset;

  hbf_reset_history u_reset_history (
      .clk         (clk),
      .rst_n       (rst_n),
      .out_of_reset(out_of_reset)
  );

  // commands follow the read schedule, seen one cycle late by the sequencer
  a_cmd_read :
  assert property (cmd_valid |-> out_of_reset && $past(issue_read));
  a_cmd_frame_start :
  assert property (cmd_first |-> out_of_reset && $past(issue_frame_start) && cmd_valid);
  a_cmd_frame :
  assert property (cmd_first |-> cmd_valid [* GROUPS]);

  // result credits
  a_credit_bound :
  assert property (credits <= CREDIT_W'(SUM_CREDITS));
  a_credit_return :
  assert property (credit |-> credits < CREDIT_W'(SUM_CREDITS));
  a_credit_start :
  assert property (start |-> credits != '0);

  // fixed lane latencies
  a_dly_latency :
  assert property (dly_valid == dly_expected);
  a_apod_latency :
  assert property (apod_valid == apod_expected);
  a_interp_latency :
  assert property (interp_valid == interp_expected);

  // zero-weight lanes neither request nor report
  a_req_enable :
  assert property (req_enable != '0 |-> req_valid);
  a_rsp_lanes :
  assert property (rsp_valid == rsp_expected);

  // product frames
  a_prod_first :
  assert property (prod_valid && !(out_of_reset && $past(prod_valid)) |-> prod_first);
  a_prod_length :
  assert property (prod_valid && prod_first |=> (prod_valid && !prod_first) [* GROUPS - 1]);
  a_prod_last :
  assert property (prod_valid && prod_first |-> ##(GROUPS-1) prod_last);
  a_prod_stable :
  assert property (out_of_reset && prod_valid && !prod_first |-> $stable(
      {prod_ctx, prod_slot, prod_depth, prod_line_end, prod_tag_only, prod_flags}
  ));
  a_tag_only_end :
  assert property (prod_valid && prod_tag_only |-> prod_line_end && prod_flags.ended_early
      && prod_flags.invalid && prod_lane == '0);
  a_flags_early :
  assert property (prod_valid && prod_flags.ended_early |-> prod_tag_only);

endmodule
