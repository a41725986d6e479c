bind hbf_iq hbf_iq_chk u_iq_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .rf_valid (rf.valid),
    .rf_ready (rf.ready),
    .rf_data  (rf.data),
    .iq_valid (iq.valid),
    .iq_ready (iq.ready),
    .iq_data  (iq.data),
    .ctx_cfg  (ctl.ctx_cfg),
    .ctx_run  (ctl.ctx_run),
    .reserved (6'(reserved_q)),
    .out_depth(6'(OUT_DEPTH))
);

bind hbf_iq hbf_iq_fifo_chk #(
    .DEPTH(OUT_DEPTH)
) u_fifo_chk (
    .clk  (clk),
    .rst_n(rst_n),
    .push (u_out.push),
    .pop  (u_out.pop),
    .count(u_out.count)
);
