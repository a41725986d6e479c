bind hbf_dly hbf_tb_idle_monitor #(
    .ENGINE_INDEX(ENGINE_INDEX)
) u_idle_monitor (
    .clk  (clk),
    .rst_n(rst_n),
    .dly  (dly)
);

bind hbf_evt_if hbf_tb_seq_probe u_seq_probe (
    .clk      (hbf_tb_top.clk),
    .rst_n    (hbf_tb_top.rst_n),
    .start    (start),
    .start_row(start_row)
);

bind hbf_ring_if hbf_tb_ring_probe u_ring_probe (
    .clk          (hbf_tb_top.clk),
    .rst_n        (hbf_tb_top.rst_n),
    .committed_row(committed_row)
);

// context state for the trigger rule and the trigger of every context
bind hbf_ctl_if hbf_tb_ctx_probe u_ctx_probe (
    .clk      (hbf_tb_top.clk),
    .rst_n    (hbf_tb_top.rst_n),
    .enable   (glb.enable),
    .allocated(ctx_allocated),
    .run      (ctx_run),
    .eng_ctx  (eng_ctx),
    .eng_busy (eng_busy),
    .prep_done(prep_done)
);
