module hbf_cov_check
  import hbf_ctl_pkg::*;
#(
    parameter int unsigned SPAN_LIMIT = 2048
) (
    input logic clk,
    input logic rst_n,

    input logic done,
    input logic accepted,
    input check_reason_e fail_reason,
    input logic [15:0] span_max
);

  c_span_at_limit :
  cover property (@(posedge clk) disable iff (!rst_n) done && accepted && span_max == 16'(SPAN_LIMIT));
  c_span_refused :
  cover property (@(posedge clk) disable iff (!rst_n) done && !accepted && fail_reason == REASON_SPAN);

endmodule
