bind hbf_ctl_span_walk hbf_ctl_span_cone_chk u_cone_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .lane_elements(lane_elements),
    .walk_stop    (stop),
    .req_valid    (cone_req),
    .req_ready    (cone_ready),
    .req_line     (issue_const),
    .req_depth    (issue_depth),
    .req_tag      (issue_line),
    .loop_valid   (u_cone.valid[hbf_ctl_span_cone_pkg::CONE_LOOP-1]),
    .eval_valid   (u_cone.eval_valid),
    .dir_valid    (dir_valid),
    .dir_low      (dir_low),
    .dir_high     (dir_high)
);
