bind hbf_ctl_check hbf_cov_check u_cov_check (
    .clk        (clk),
    .rst_n      (rst_n),
    .done       (done),
    .accepted   (accepted),
    .fail_reason(fail_reason),
    .span_max   (span_max)
);
