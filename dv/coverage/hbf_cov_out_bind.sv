bind hbf_out hbf_cov_out u_cov_out (
    .clk    (clk),
    .rst_n  (rst_n),
    .ctx_cfg(ctl.ctx_cfg),
    .ctx_run(ctl.ctx_run),
    .arvalid(axi.arvalid),
    .arready(axi.arready),
    .rvalid (axi.rvalid),
    .rready (axi.rready),
    .rlast  (axi.rlast),
    .rresp  (axi.rresp),
    .awvalid(axi.awvalid),
    .awready(axi.awready),
    .wvalid (axi.wvalid),
    .wready (axi.wready),
    .wlast  (axi.wlast),
    .bvalid (axi.bvalid),
    .bready (axi.bready),
    .bresp  (axi.bresp)
);

bind hbf_out_xfer hbf_cov_out_xfer u_cov_out_xfer (
    .clk      (clk),
    .rst_n    (rst_n),
    .read_held(pass_pending && slot_compound_q[pass_slot] && pass_blocked)
);
