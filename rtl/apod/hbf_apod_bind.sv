bind hbf_apod hbf_apod_chk u_apod_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .element_count(element_count),
    .normal_valid (valid_q[4]),
    .mantissa     (mant_5),
    .recip_valid  (valid_q[8]),
    .recip        (recip_9)
);
