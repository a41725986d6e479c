module hbf_out (
    input logic clk,
    input logic rst_n,
    hbf_ctl_if.out ctl,
    hbf_strm_if.sink strm,
    hbf_axi_if.master axi
);

  hbf_out_job_if jobs ();

  hbf_out_intake u_intake (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl),
      .strm (strm),
      .jobs (jobs.intake)
  );

  hbf_out_xfer u_xfer (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl),
      .jobs (jobs.xfer),
      .axi  (axi)
  );

endmodule
