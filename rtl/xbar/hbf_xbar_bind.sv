bind hbf_xbar hbf_xbar_chk u_xbar_chk (
    .clk              (clk),
    .rst_n            (rst_n),
    .ring_read        (sched.ring_read),
    .ring_k           (sched.ring_k),
    .engine_req_valid (engine.req_valid),
    .engine_req_enable(engine.req_enable),
    .engine_req_row   (engine.req_row),
    .group_req_valid  (group.req_valid),
    .group_req_row    (group.req_row),
    .engine_rsp_valid (engine.rsp_valid)
);
