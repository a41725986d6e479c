bind hbf_dly_lane hbf_cov_dly_lane u_cov_dly_lane (
    .clk          (clk),
    .rst_n        (rst_n),
    .state_valid  (stage[WRITE_AT].valid),
    .zero_distance(zero_distance)
);
