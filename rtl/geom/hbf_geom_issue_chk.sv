module hbf_geom_issue_chk (
    input logic clk,
    input logic rst_n,
    input logic job_push,
    input logic job_pop,
    input logic job_full,
    input logic job_empty,
    input logic base_inject,
    input logic issue_valid
);

  a_job_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) job_push |-> !job_full)
  else $error("hbf_geom: job queue overflow");

  a_job_underflow :
  assert property (@(posedge clk) disable iff (!rst_n) job_pop |-> !job_empty)
  else $error("hbf_geom: transmit seed without a job");

  a_item_slot :
  assert property (@(posedge clk) disable iff (!rst_n) base_inject |-> !issue_valid)
  else $error("hbf_geom: two items in one cycle");

endmodule
