module hbf_out_intake_chk
  import hbf_pkg::*;
  import hbf_out_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic strm_valid,
    input logic strm_ready,
    input strm_t strm_data,
    input logic [1:0] in_count,
    input logic [2:0] job_count,
    input logic gather_write,
    input logic pending_hit,
    input logic free_valid,
    input logic free_pending
);

  a_strm_stable :
  assert property (@(posedge clk) disable iff (!rst_n)
      strm_valid && !strm_ready |=> strm_valid && $stable(
      strm_data
  ));

  a_in_count :
  assert property (@(posedge clk) disable iff (!rst_n) in_count <= 2'd2);

  a_job_count :
  assert property (@(posedge clk) disable iff (!rst_n) job_count <= 3'd4);

  // a gather block is never written while its slot fill is pending
  a_gather_free :
  assert property (@(posedge clk) disable iff (!rst_n) gather_write |-> !pending_hit);

  a_free_pending :
  assert property (@(posedge clk) disable iff (!rst_n) free_valid |-> free_pending);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !strm_ready);

endmodule
