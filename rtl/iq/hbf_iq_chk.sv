module hbf_iq_chk
  import hbf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic rf_valid,
    input logic rf_ready,
    input strm_t rf_data,
    input logic iq_valid,
    input logic iq_ready,
    input strm_t iq_data,
    input event_cfg_t ctx_cfg[CONTEXTS],
    input ctx_run_t ctx_run[CONTEXTS],

    input logic [5:0] reserved,
    input logic [5:0] out_depth
);

  // reserved output places never exceed the queue
  assert property (@(posedge clk) disable iff (!rst_n) reserved <= out_depth);

  hbf_strm_chk u_rf (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (rf_valid),
      .ready  (rf_ready),
      .data   (rf_data),
      .ctx_cfg(ctx_cfg),
      .ctx_run(ctx_run)
  );

  hbf_strm_chk u_iq (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (iq_valid),
      .ready  (iq_ready),
      .data   (iq_data),
      .ctx_cfg(ctx_cfg),
      .ctx_run(ctx_run)
  );

endmodule
