bind hbf_interp hbf_interp_chk #(
    .STAGES(STAGES)
) u_interp_chk (
    .clk      (clk),
    .rst_n    (rst_n),
    .in_valid (in_valid),
    .in_set   (in_set),
    .out_valid(out_valid)
);
