  // seed row of one engine against the model
  function automatic void check_seed_row(input int line, input int block, input int group,
                                         input rx_seed_t [LANES-1:0] row);
    for (int lane = 0; lane < LANES; lane++) begin
      longint resid;
      longint diff1;
      longint proj;
      int distance;
      int pstep;
      hbf_ref_rx_seed(line, block, group * LANES + lane, resid, diff1, distance, proj, pstep);
      if (row[lane].resid != RESID_W'(resid) || row[lane].diff1 != DIFF_W'(diff1) ||
          row[lane].distance != DIST_W'(distance) || row[lane].proj != PROJ_W'(proj) ||
          row[lane].proj_step != PSTEP_W'(pstep)) begin
        $fatal(
            1,
            "seed row line %0d block %0d group %0d lane %0d: got q %0d r %0d g %0d p %0d ps %0d, model q %0d r %0d g %0d p %0d ps %0d",
            line, block, group, lane, row[lane].distance, row[lane].resid, row[lane].diff1,
            row[lane].proj, row[lane].proj_step, distance, resid, diff1, proj, pstep);
      end
    end
  endfunction

  // line setup against the model
  function automatic void check_setup(input int line, input line_setup_t setup);
    longint diff2;
    int first_bound;
    int focal_sample;
    int focal_jump;
    int entry;
    int center0;
    int center_step;
    int half_step;
    hbf_ref_setup(line, diff2, first_bound, focal_sample, focal_jump, entry, center0, center_step,
                  half_step);
    if (setup.diff2 != DIFF2_W'(diff2) || setup.first_bound != DELAY_W'(first_bound) ||
        setup.focal_sample != DEPTH_W'(focal_sample) || setup.focal_jump != DELAY_W'(focal_jump) ||
        setup.entry_step != 8'(entry) || setup.ap_center0 != 24'(center0) ||
        setup.ap_center_step != 24'(center_step) || setup.ap_half_step != 24'(half_step)) begin
      $fatal(1,
             "setup line %0d: got %0d %0d %0d %0d %0d %0d %0d %0d, model %0d %0d %0d %0d %0d %0d %0d %0d",
             line, setup.diff2, $signed(setup.first_bound), setup.focal_sample, setup.focal_jump,
             setup.entry_step, $signed(setup.ap_center0), $signed(setup.ap_center_step),
             setup.ap_half_step, diff2, first_bound, focal_sample, focal_jump, entry, center0,
             center_step, half_step);
    end
  endfunction
