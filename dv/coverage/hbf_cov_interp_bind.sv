bind hbf_interp hbf_cov_interp #(
    .SUM_W(SUM_W),
    .SHIFT(SHIFT)
) u_cov_interp (
    .clk  (clk),
    .rst_n(rst_n),
    .valid(valid_q[STAGES-2]),
    .sum  (sum_q)
);
