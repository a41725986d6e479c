bind hbf_geom hbf_geom_chk u_geom_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .prep_valid (ctl.prep_valid),
    .prep_start (ctl.prep_start),
    .prep_done  (ctl.prep_done),
    .line_start (line_start),
    .line_busy  (line_busy),
    .line_write (line_write),
    .setup_valid(seed.setup_valid),
    .done_valid (seed.done_valid)
);

bind hbf_geom_issue hbf_geom_issue_chk u_issue_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .job_push   (job_push),
    .job_pop    (job_pop),
    .job_full   (job_full),
    .job_empty  (job_write_ptr == job_read_ptr),
    .base_inject(base_inject),
    .issue_valid(issue_valid)
);

bind hbf_geom_collect hbf_geom_collect_chk u_collect_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .job_pop         (job_pop),
    .result_odd_valid(result_odd_valid)
);

bind hbf_geom_line hbf_geom_line_chk u_line_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .start         (start),
    .event_multiply(event_multiply),
    .ray_multiply  (ray_multiply),
    .base_take     (base_take),
    .ray_port_take (ray_state == R_READ_FIRST || ray_state == R_READ_SECOND),
    .cordic_start  (cordic_start),
    .cordic_busy   (u_cordic.busy),
    .scale_pending (scale_pending),
    .half_pending  (half_pending),
    .half_start    (half_start),
    .focal_start   (focal_start),
    .focal_pending (u_focal.focal_pending),
    .aperture_start(aperture_start)
);
