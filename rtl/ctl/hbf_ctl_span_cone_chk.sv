module hbf_ctl_span_cone_chk
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
  import hbf_ctl_span_cone_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic [ELEMENT_COUNT_W-1:0] lane_elements,
    input logic walk_stop,
    input logic req_valid,
    input logic req_ready,
    input line_const_t req_line,
    input depth_t req_depth,
    input line_t req_tag,
    input logic loop_valid,
    input logic eval_valid,
    input logic dir_valid,
    input logic signed [CONE_INDEX_W-1:0] dir_low,
    input logic signed [CONE_INDEX_W-1:0] dir_high
);

  localparam int unsigned COUNT_W = CONE_SLOT_W + 1;

  logic [COUNT_W-1:0] outstanding;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + COUNT_W'(req_valid && req_ready) - COUNT_W'(dir_valid);
    end
  end

  // the evaluation latency is the loop's
  a_eval_aligned :
  assert property (@(posedge clk) disable iff (!rst_n) eval_valid == loop_valid);

  // A request waits unchanged until it is taken, or is withdrawn when the
  // walk stops. The withdrawal is safe because the directivity unit keeps
  // nothing of a request that it has not taken.
  a_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      req_valid && !req_ready |=> walk_stop || (req_valid && $stable(
      req_line
  ) && $stable(
      req_depth
  ) && $stable(
      req_tag
  )));

  // every result answers a request, and the loop holds one request per slot
  // besides the result register
  a_result_requested :
  assert property (@(posedge clk) disable iff (!rst_n) dir_valid |-> outstanding != '0);

  a_slots :
  assert property (@(posedge clk) disable iff (!rst_n) outstanding <= COUNT_W'(CONE_LOOP + 1));

  // a range lies on the array, and an empty one keeps a place on it
  a_range_inside :
  assert property (@(posedge clk) disable iff (!rst_n)
      dir_valid |-> dir_low >= 0 && dir_low <= $signed(
      {1'b0, lane_elements}
  ) && dir_high >= dir_low - 1 && dir_high < $signed(
      {1'b0, lane_elements}
  ));

endmodule
