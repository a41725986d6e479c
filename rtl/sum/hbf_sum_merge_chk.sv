module hbf_sum_merge_chk (
    input logic clk,
    input logic rst_n,
    input logic merge_run,
    input logic head_valid,
    input logic head_match
);

  // engine queues follow the merge order, so a waiting head always matches
  assert property (@(posedge clk) disable iff (!rst_n) merge_run && head_valid |-> head_match);

endmodule
