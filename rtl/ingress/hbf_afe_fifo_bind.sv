bind hbf_afe_fifo hbf_afe_fifo_chk #(
    .DEPTH(DEPTH),
    .PTR_W(PTR_W)
) u_afe_fifo_chk (
    .wclk       (wclk),
    .wrst_n     (wrst_n),
    .wrun       (wrun),
    .afe_ready  (afe_ready),
    .write      (write),
    .wptr_bin   (wptr_bin),
    .wptr_gray  (wptr_gray),
    .rptr_gray_w(rptr_gray_w),
    .rclk       (rclk),
    .rrst_n     (rrst_n),
    .rrun       (rrun),
    .afe_ready_r(afe_ready_r),
    .read       (read),
    .rptr_bin   (rptr_bin),
    .rptr_gray  (rptr_gray),
    .wptr_gray_r(wptr_gray_r)
);
