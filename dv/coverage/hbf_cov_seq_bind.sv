bind hbf_ctl_seq hbf_cov_seq u_cov_seq (
    .clk         (clk),
    .rst_n       (rst_n),
    .event_start (bind_fire && !pending_event),
    .event_cfg   (ctx_cfg[bind_ctx]),
    .skipped     (skipped),
    .swap_done   (swap_done),
    .swap_trigger(swap_trigger),
    .mid_event   (newest_live && !ctx_run[newest_ctx].end_valid),
    .port_lost   (lost_unmasked),
    .data_end    (evt_data_end)
);
