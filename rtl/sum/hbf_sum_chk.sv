module hbf_sum_chk
  import hbf_pkg::*;
  import hbf_sum_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [ENGINES-1:0] prod_valid,
    input logic [ENGINES-1:0] prod_first,
    input logic [ENGINES-1:0] prod_last,
    input ctx_t [ENGINES-1:0] prod_ctx,
    input logic [ENGINES-1:0][SLOT_W-1:0] prod_slot,
    input depth_t [ENGINES-1:0] prod_depth,
    input logic [ENGINES-1:0] prod_credit,

    input logic strm_valid,
    input logic strm_ready,
    input strm_t strm_data,
    input event_cfg_t ctx_cfg[CONTEXTS],
    input ctx_run_t ctx_run[CONTEXTS]
);

  localparam int unsigned CYCLE_W = $clog2(GROUPS) + 1;
  localparam int unsigned CREDIT_W = $clog2(SUM_CREDITS) + 2;

  // frame shape and credits per engine
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    logic in_frame_q;
    logic [CYCLE_W-1:0] cycle_q;
    logic [CREDIT_W-1:0] held_q;
    logic frame_start;

    assign frame_start = prod_valid[e] && prod_first[e];

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        in_frame_q <= 1'b0;
        cycle_q <= '0;
        held_q <= '0;
      end else begin
        if (prod_valid[e]) begin
          in_frame_q <= !prod_last[e];
          cycle_q <= prod_last[e] ? '0 : cycle_q + 1'b1;
        end
        held_q <= held_q + CREDIT_W'(frame_start) - CREDIT_W'(prod_credit[e]);
      end
    end

    assert property (@(posedge clk) disable iff (!rst_n) prod_valid[e] |-> (prod_first[e] == !in_frame_q));
    assert property (@(posedge clk) disable iff (!rst_n)
        prod_valid[e] |-> (prod_last[e] == (cycle_q == CYCLE_W'(GROUPS - 1))));
    assert property (@(posedge clk) disable iff (!rst_n)
        prod_valid[e] && !prod_last[e] |=> prod_valid[e] && $stable(
        prod_ctx[e]
    ) && $stable(
        prod_slot[e]
    ) && $stable(
        prod_depth[e]
    ));
    assert property (@(posedge clk) disable iff (!rst_n) held_q <= CREDIT_W'(SUM_CREDITS));
  end

  hbf_strm_chk u_strm (
      .clk    (clk),
      .rst_n  (rst_n),
      .valid  (strm_valid),
      .ready  (strm_ready),
      .data   (strm_data),
      .ctx_cfg(ctx_cfg),
      .ctx_run(ctx_run)
  );

endmodule
