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
