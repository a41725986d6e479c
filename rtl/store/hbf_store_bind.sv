bind hbf_store hbf_store_chk u_store_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .ring_write     (sched.ring_write),
    .take           (row.take),
    .count          (row.count),
    .first_row      (row.first_row),
    .committed_row  (ring.committed_row),
    .write_bank     (write_bank),
    .write_upper    (write_upper),
    .write_word     (write_word),
    .write_word_next(write_word_next),
    .req_valid      (ring.req_valid),
    .req_enable     (ring.req_enable),
    .req_row        (ring.req_row),
    .rsp_valid      (ring.rsp_valid),
    .rsp_status     (ring.rsp_status),
    .rsp_data       (ring.rsp_data)
);
