bind hbf_iq hbf_cov_iq u_cov_iq (
    .clk      (clk),
    .rst_n    (rst_n),
    .valid    (stage_q[MIX_STAGE-1].live && stage_q[MIX_STAGE-1].iq_sample),
    .rounded_i(u_mixer.rounded_i),
    .rounded_q(u_mixer.rounded_q)
);
