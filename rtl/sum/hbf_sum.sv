module hbf_sum
  import hbf_pkg::*;
  import hbf_sum_pkg::*;
(
    input logic clk,
    input logic rst_n,
    hbf_ctl_if.sum ctl,
    hbf_prod_if.sum prod,
    hbf_strm_if.source strm
);

  logic [CONTEXTS-1:0][SHIFT_W-1:0] rf_shift;
  logic [ENGINES-1:0] head_valid;
  sum_entry_t [ENGINES-1:0] head;
  logic [ENGINES-1:0] pop;
  logic [ENGINES-1:0] credit_q;

  for (genvar c = 0; c < CONTEXTS; c++) begin : g_shift
    assign rf_shift[c] = ctl.ctx_cfg[c].rf_shift;
  end

  // per-engine tree, accumulator and result queue
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    hbf_sum_engine u_engine (
        .clk        (clk),
        .rst_n      (rst_n),
        .in_valid   (prod.valid[e]),
        .in_first   (prod.first[e]),
        .in_last    (prod.last[e]),
        .in_lane    (prod.lane[e]),
        .in_ctx     (prod.ctx[e]),
        .in_slot    (prod.slot[e]),
        .in_depth   (prod.depth[e]),
        .in_line_end(prod.line_end[e]),
        .in_tag_only(prod.tag_only[e]),
        .in_flags   (prod.flags[e]),
        .rf_shift   (rf_shift),
        .pop        (pop[e]),
        .head_valid (head_valid[e]),
        .head       (head[e])
    );
  end

  hbf_sum_merge u_merge (
      .clk       (clk),
      .rst_n     (rst_n),
      .ctl       (ctl),
      .head_valid(head_valid),
      .head      (head),
      .pop       (pop),
      .strm      (strm)
  );

  // credits go back one cycle after the pop
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      credit_q <= '0;
    end else begin
      credit_q <= pop;
    end
  end

  assign prod.credit = credit_q;

endmodule
