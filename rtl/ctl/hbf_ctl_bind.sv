bind hbf_ctl hbf_ctl_chk u_ctl_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .awvalid      (axil.awvalid),
    .awready      (axil.awready),
    .wready       (axil.wready),
    .arvalid      (axil.arvalid),
    .arready      (axil.arready),
    .bvalid       (axil.bvalid),
    .bready       (axil.bready),
    .bresp        (axil.bresp),
    .rvalid       (axil.rvalid),
    .rready       (axil.rready),
    .rdata        (axil.rdata),
    .rresp        (axil.rresp),
    .stage_re     (stage_re),
    .stage_bank   (stage_bank),
    .check_re     (check_re),
    .check_start  (check_start),
    .check_length (check_length),
    .check_raddr  (check_raddr),
    .evt_re       (evt_re),
    .evt_we       (evt_we),
    .active_bank  (active_bank),
    .table_busy   (table_busy),
    .ctx_allocated(ctl.ctx_allocated),
    .ctx_cfg      (ctl.ctx_cfg),
    .prep_valid   (ctl.prep_valid),
    .prep_ctx     (ctl.prep_ctx),
    .prep_start   (ctl.prep_start),
    .prep_done    (ctl.prep_done),
    .release_valid(ctl.release_valid),
    .release_ctx  (ctl.release_ctx),
    .check_figure_we(check_figure_we),
    .stage_figure_re(stage_figure_re),
    .view_pending (view_pending)
);

bind hbf_ctl_seq hbf_ctl_hold_chk u_hold_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .bind_fire   (bind_fire),
    .bind_skip   (bind_skip),
    .hold_skip   (hold_skip),
    .update_stage(update_stage),
    .update_skip (update_skip),
    .delay_next  (delay_next),
    .headroom    (update_fig.headroom),
    .figure_ret  (figure_ret),
    .staging     (staging),
    .staged_valid(staged_valid),
    .free_last   (free_last),
    .start_latest(start_latest)
);

bind hbf_ctl_figures hbf_ctl_figures_chk u_figures_chk (
    .clk     (clk),
    .rst_n   (rst_n),
    .in_valid(in_valid),
    .busy    (busy),
    .we      (we)
);

bind hbf_ctl_span hbf_ctl_span_chk u_span_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .start           (start),
    .busy            (busy),
    .done            (done),
    .state_idle      (state == S_IDLE),
    .walk_start      (walk_start),
    .walk_busy       (walk_busy),
    .setup_root_valid(setup_root_valid),
    .walk_root_valid (walk_root_valid),
    .end_valid       (end_valid),
    .close           (close)
);
