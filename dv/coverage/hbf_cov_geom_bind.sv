bind hbf_geom hbf_cov_geom u_cov_geom (
    .clk  (clk),
    .rst_n(rst_n),
    .fix  (prep_state == P_WAIT && buffer_free && guard == GUARD_W'(GUARD_CYCLES)),
    .kind (probe_kind)
);
