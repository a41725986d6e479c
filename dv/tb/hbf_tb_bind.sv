bind hbf_dly hbf_tb_dly_monitor #(
    .ENGINE_INDEX(ENGINE_INDEX)
) u_monitor (
    .clk  (clk),
    .rst_n(rst_n),
    .dly  (dly)
);
