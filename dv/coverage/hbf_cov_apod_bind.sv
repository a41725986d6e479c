bind hbf_apod hbf_cov_apod #(
    .SCALED_W(SCALED_W)
) u_cov_apod (
    .clk           (clk),
    .rst_n         (rst_n),
    .valid         (valid_q[2]),
    .single_element(half_limited_3 < half_t'(1) << HALF_MIN_EXP),
    .scaled_valid  (valid_q[9]),
    .scaled        (scaled_10)
);
