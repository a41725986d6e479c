bind hbf_engine hbf_cov_engine u_cov_engine (
    .clk         (clk),
    .rst_n       (rst_n),
    .later_second(!lane_end[0].any || (lane_end[1].any && lane_end[1].value > lane_end[0].value))
);
