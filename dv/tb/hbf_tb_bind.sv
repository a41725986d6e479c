bind hbf_dly hbf_tb_dly_monitor #(
    .ENGINE_INDEX(ENGINE_INDEX)
) u_monitor (
    .clk  (clk),
    .rst_n(rst_n),
    .dly  (dly)
);

bind hbf_evt_if hbf_tb_evt_monitor u_evt_monitor (
    .clk            (hbf_tb_top.clk),
    .start          (start),
    .start_row      (start_row),
    .start_missing  (start_missing),
    .start_realigned(start_realigned),
    .data_end       (data_end),
    .data_end_row   (data_end_row),
    .port_lost      (port_lost)
);
