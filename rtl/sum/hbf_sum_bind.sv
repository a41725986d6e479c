bind hbf_sum hbf_sum_chk u_sum_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .prod_valid (prod.valid),
    .prod_first (prod.first),
    .prod_last  (prod.last),
    .prod_ctx   (prod.ctx),
    .prod_slot  (prod.slot),
    .prod_depth (prod.depth),
    .prod_credit(prod.credit),
    .strm_valid (strm.valid),
    .strm_ready (strm.ready),
    .strm_data  (strm.data),
    .ctx_cfg    (ctl.ctx_cfg),
    .ctx_run    (ctl.ctx_run)
);

bind hbf_sum_merge hbf_sum_merge_chk u_merge_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .merge_run (state_q == MERGE_RUN),
    .head_valid(head_valid[engine_sel]),
    .head_match(head_match)
);

bind hbf_sum_engine hbf_sum_engine_chk u_engine_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (u_queue.push),
    .pop  (u_queue.pop),
    .count(u_queue.count)
);
