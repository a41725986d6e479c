bind hbf_ingress hbf_cov_ingress u_cov_ingress (
    .clk       (clk),
    .rst_n     (rst_n),
    .afe_clk   (afe_clk),
    .afe_rst_n (afe_rst_n),
    .marked_row(evt.start)
);
