bind hbf_ctl_span_cone hbf_ctl_span_cone_chk u_cone_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .lane_elements(lane_elements),
    .req_valid    (req_valid),
    .req_ready    (req_ready),
    .req_line     (req_line),
    .req_depth    (req_depth),
    .req_tag      (req_tag),
    .loop_valid   (valid[hbf_ctl_span_cone_pkg::CONE_LOOP-1]),
    .eval_valid   (eval_valid),
    .dir_valid    (dir_valid),
    .dir_low      (dir_low),
    .dir_high     (dir_high)
);
