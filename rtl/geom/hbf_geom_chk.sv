module hbf_geom_chk (
    input logic clk,
    input logic rst_n,
    input logic prep_valid,
    input logic prep_start,
    input logic prep_done,
    input logic job_push,
    input logic job_pop,
    input logic job_full,
    input logic job_empty,
    input logic line_start,
    input logic line_busy,
    input logic base_inject,
    input logic issue_valid,
    input logic setup_valid,
    input logic done_valid
);

  logic preparing;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      preparing <= 1'b0;
    end else if (prep_start) begin
      preparing <= 1'b1;
    end else if (prep_done) begin
      preparing <= 1'b0;
    end
  end

  a_start_requested :
  assert property (@(posedge clk) disable iff (!rst_n) prep_start |-> prep_valid)
  else $error("hbf_geom: preparation started without a request");

  a_done_after_start :
  assert property (@(posedge clk) disable iff (!rst_n) prep_done |-> preparing)
  else $error("hbf_geom: preparation done without a start");

  a_one_preparation :
  assert property (@(posedge clk) disable iff (!rst_n) prep_start |-> !preparing)
  else $error("hbf_geom: preparation started twice");

  a_job_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> !job_full)
  else $error("hbf_geom: job queue overflow");

  a_job_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) job_pop |-> !job_empty)
  else $error("hbf_geom: transmit seed without a job");

  a_line_idle_at_start :
  assert property (@(posedge clk) disable iff (!rst_n) line_start |-> !line_busy)
  else $error("hbf_geom: line constants restarted while busy");

  a_item_slot :
  assert property (@(posedge clk) disable iff (!rst_n) base_inject |-> !issue_valid)
  else $error("hbf_geom: two items in one cycle");

  a_setup_alone :
  assert property (@(posedge clk) disable iff (!rst_n) setup_valid |-> !done_valid)
  else $error("hbf_geom: setup and done in one cycle");

  a_setup_then_done :
  assert property (@(posedge clk) disable iff (!rst_n) setup_valid |=> done_valid)
  else $error("hbf_geom: setup not followed by its done");

endmodule
