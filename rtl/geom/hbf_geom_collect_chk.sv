module hbf_geom_collect_chk (
    input logic clk,
    input logic rst_n,
    input logic job_pop,
    input logic result_odd_valid
);

  // The largest first-block distance restarts at the transmit result of a
  // job, so no receive result may land in that cycle. The odd pipeline only
  // carries receive items, issued beside the even ones, so it is idle there.
  a_result_at_pop :
  assert property (@(posedge clk) disable iff (!rst_n) job_pop |-> !result_odd_valid)
  else $error("hbf_geom: receive result dropped from the first window end");

endmodule
