module hbf_out (
    input logic clk,
    input logic rst_n,
    hbf_ctl_if.out ctl,
    hbf_strm_if.sink strm,
    hbf_axi_if.master axi
);

  hbf_out_job_if jobs ();

  // flat control ports, so that each output has exactly one driver when the
  // hierarchy is kept in synthesis
  hbf_out_intake u_intake (
      .clk             (clk),
      .rst_n           (rst_n),
      .fb_slots        (ctl.glb.fb_slots),
      .desc_read_index (ctl.glb.desc_read_index),
      .ctx_cfg         (ctl.ctx_cfg),
      .ctx_run         (ctl.ctx_run),
      .frame_dropped   (ctl.out_frame_dropped),
      .desc_write_index(ctl.out_desc_write_index),
      .strm            (strm),
      .jobs            (jobs.intake)
  );

  hbf_out_xfer u_xfer (
      .clk           (clk),
      .rst_n         (rst_n),
      .fb_base       (ctl.glb.fb_base),
      .fb_slot_stride(ctl.glb.fb_slot_stride),
      .fb_line_stride(ctl.glb.fb_line_stride),
      .desc_base     (ctl.glb.desc_base),
      .release_valid (ctl.release_valid),
      .release_ctx   (ctl.release_ctx),
      .read_error    (ctl.out_read_error),
      .write_error   (ctl.out_write_error),
      .desc_written  (ctl.out_desc_written),
      .jobs          (jobs.xfer),
      .axi           (axi)
  );

endmodule
