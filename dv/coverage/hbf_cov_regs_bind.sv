bind hbf_ctl_regs hbf_cov_regs u_cov_regs (
    .clk      (clk),
    .rst_n    (rst_n),
    .wr_stage (wr_stage),
    .wr_page  (wr_addr[15:12]),
    .wr_reg_ok(wr_reg_ok),
    .rd_stage (rd_stage),
    .rd_page  (rd_addr[15:12]),
    .rd_reg_ok(rd_reg_ok)
);
