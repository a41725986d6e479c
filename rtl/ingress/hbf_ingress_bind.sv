bind hbf_ingress hbf_ingress_chk u_ingress_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .head_valid  (head_valid),
    .head_pop    (head_pop),
    .core_run    (core_run),
    .row_valid   (row_valid),
    .row_present (row_present),
    .row_slot    (row_slot),
    .batch_room  (batch_room),
    .take        (row.take),
    .count       (row.count),
    .first_row   (row.first_row),
    .start       (evt.start),
    .start_row   (evt.start_row),
    .data_end    (evt.data_end),
    .data_end_row(evt.data_end_row),
    .admitted    (evt.admitted)
);
