bind hbf_store hbf_cov_store u_cov_store (
    .clk       (clk),
    .rst_n     (rst_n),
    .req_valid (ring.req_valid),
    .req_enable(ring.req_enable),
    .req_row   (ring.req_row),
    .rsp_valid (ring.rsp_valid),
    .rsp_status(ring.rsp_status)
);
