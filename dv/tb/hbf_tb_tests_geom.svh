  // probes of the geometry tests: 0 linear, 1 convex and 3 a phased probe
  // with an odd element count, so that its aperture centre is an element
  localparam int GEOM_PROBES = 3;
  localparam int GEOM_MODES = 3;
  localparam int GEOM_PHASED_PROBE = 3;
  localparam int GEOM_PHASED_ELEMENTS = 63;

  typedef struct {
    int probe;
    int centre_element;
    int first_element;
    int steer;
    int tx_source_x[GEOM_MODES];
    int tx_source_z[GEOM_MODES];
    int tx_angle;
  } geom_probe_t;

  // Positions in 1/8 um, angles in 2^-14 rad. The checker bounds the nearest
  // receive distance by the depth below the array, so a phased line steered
  // 39 degrees to 16,384 samples is refused although its windows span far
  // less than the ring; the deep phased events steer 15 degrees instead.
  function automatic geom_probe_t geom_probe(int kind, bit deep = 1'b0);
    geom_probe_t setup;
    case (kind)
      0: begin
        setup.probe = 0;
        setup.centre_element = 64;
        setup.first_element = 31;
        setup.steer = 21 * STEER_PER_DEGREE;
        setup.tx_source_x = '{-5 * 8000, 0, 0};
        setup.tx_source_z = '{30 * 8000, 0, -20 * 8000};
        setup.tx_angle = -10 * STEER_PER_DEGREE;
      end
      1: begin
        setup.probe = 1;
        setup.centre_element = 64;
        setup.first_element = 31;
        setup.steer = 9 * STEER_PER_DEGREE;
        setup.tx_source_x = '{0, 0, 4 * 8000};
        setup.tx_source_z = '{40 * 8000, 0, -25 * 8000};
        setup.tx_angle = 8 * STEER_PER_DEGREE;
      end
      default: begin
        setup.probe = GEOM_PHASED_PROBE;
        setup.centre_element = (GEOM_PHASED_ELEMENTS - 1) / 2;
        setup.first_element = setup.centre_element;
        setup.steer = (deep ? 15 : 39) * STEER_PER_DEGREE;
        setup.tx_source_x = '{8 * 8000, 0, 0};
        setup.tx_source_z = '{40 * 8000, 0, -10 * 8000};
        setup.tx_angle = 15 * STEER_PER_DEGREE;
      end
    endcase
    return setup;
  endfunction

  // the standard probes and tables, and the odd phased probe
  task automatic prepare_geometry(int slots = 16);
    fb_slots = slots;
    hbf_tb_sw_probe(0, int'(PROBE_LINEAR), 128, 0.3, 0.0);
    hbf_tb_sw_probe(1, int'(PROBE_CONVEX), 128, 0.4, 50.0);
    hbf_tb_sw_probe(2, int'(PROBE_PHASED), 64, 0.2, 0.0);
    hbf_tb_sw_probe(GEOM_PHASED_PROBE, int'(PROBE_PHASED), GEOM_PHASED_ELEMENTS, 0.2, 0.0);
    hbf_tb_sw_tables(4);
    hbf_tb_sw_frames(FB_BASE, SLOT_STRIDE, LINE_STRIDE, slots, DESC_BASE);
    u_axil.max_gap = 0;
    apply_writes();
    u_axil.max_gap = 3;
  endtask

  // An odd number of lines steered from one side to the other. The middle
  // line is unsteered and starts on an element, so its first sample lies at
  // zero distance with a one-element aperture. Steering and element offsets
  // divide by 1 and 3, the half counts of 3 and 7 lines, so that the middle
  // line lands exactly.
  task automatic geometry_fields(int kind, int mode, int lines, int fs_khz, int samples);
    geom_probe_t setup = geom_probe(kind, samples > 2048);
    int half = (lines - 1) / 2;
    hbf_tb_sw_event_default();
    set_field("probe", setup.probe);
    set_field("tx_mode", mode);
    set_field("lines", lines);
    set_field("fs_khz", fs_khz);
    set_field("samples", samples);
    set_field("fnum", 48);
    set_field("line_pos0", setup.first_element * 256);
    set_field("line_pos_step", (half > 0) ? (setup.centre_element - setup.first_element) * 256 / half : 0);
    set_field("steer0", -setup.steer);
    set_field("steer_step", (half > 0) ? setup.steer / half : 0);
    set_field("tx_origin_x", 0);
    set_field("tx_source_x", setup.tx_source_x[mode]);
    set_field("tx_source_z", setup.tx_source_z[mode]);
    set_field("tx_angle", setup.tx_angle);
  endtask

  // the middle line's first sample has exactly the centre element
  function automatic void check_element_point(int number, int kind);
    geom_probe_t setup = geom_probe(kind);
    int line = (hbf_model_event_lines(number) - 1) / 2;
    int weighted = 0;
    for (int channel = 0; channel < GROUPS * LANES; channel++)
      if (hbf_model_weight(number, line, channel, 0) != 0) weighted++;
    check(weighted == 1 && hbf_model_weight(number, line, setup.centre_element, 0) != 0,
          $sformatf("trigger %0d line %0d: %0d weighted channels at depth 0, element %0d %s", number,
                    line, weighted, setup.centre_element,
                    hbf_model_weight(number, line, setup.centre_element, 0) ? "in" : "out"));
  endfunction

  // Linear, convex and phased probes with focused, plane and diverging
  // transmits, all in one frame. A full-rate event costs about 8 core cycles
  // per depth sample, so only the steered linear focused event goes to
  // 16,384 samples. +heavy takes every event that deep, with seven lines and
  // at 10 MS/s as well.
  task automatic test_geometry_sweep();
    string names[GEOM_PROBES] = '{"linear", "convex", "phased"};
    string mode_names[GEOM_MODES] = '{"focused", "plane", "diverging"};
    bit heavy = $test$plusargs("heavy");
    int rates = heavy ? 2 : 1;
    int lines = heavy ? 7 : 3;
    int events = GEOM_PROBES * GEOM_MODES * rates;
    int entry = 0;

    if (heavy) watchdog_cycles = 40_000_000;
    else watchdog_cycles = 6_000_000;
    prepare_geometry();
    for (int rate = 0; rate < rates; rate++) begin
      for (int kind = 0; kind < GEOM_PROBES; kind++) begin
        for (int mode = 0; mode < GEOM_MODES; mode++) begin
          bit deep = heavy || (kind == 0 && mode == 0);
          int fs_khz = (rate == 0) ? 40000 : 10000;
          geometry_fields(kind, mode, lines, fs_khz, deep ? 16384 : 512);
          set_field("line_base", entry * lines);
          set_field("frame_first", entry == 0);
          set_field("frame_last", entry == events - 1);
          write_current(entry);
          entry++;
        end
      end
    end
    start(events);
    hbf_model_scene_level(2000, 3);
    hbf_model_scene(SCENE_POINTS, seed);
    dly_check_enable = 1'b1;
    dly_accuracy_enable = 1'b1;
    for (int t = 0; t < events; t++) begin
      int kind = (t / GEOM_MODES) % GEOM_PROBES;
      fire();
      $display("geometry: trigger %0d %s %s at %0d MS/s, %0d lines reading %0d rows", t,
               names[kind], mode_names[t%GEOM_MODES], hbf_model_event_fs_khz(t) / 1000,
               hbf_model_event_lines(t), hbf_model_event_rows(t));
      check_element_point(t, kind);
    end
    settle();
    for (int t = 0; t < events; t++) expect_lines(t, 1);
  endtask

  // Line 1 lies over element 95 of a 128-element probe. From depth 1,250 its
  // aperture is clamped to the array, and at the reduced size its only lane
  // is element 31 on the aperture edge, where the Hann table holds zero.
  task automatic test_zero_entry();
    watchdog_cycles = 4_000_000;
    hbf_tb_sw_probe(3, int'(PROBE_LINEAR), 128, 0.5, 0.0);
    prepare();
    hbf_tb_sw_tables(4);
    u_axil.max_gap = 0;
    apply_writes();
    u_axil.max_gap = 3;
    hbf_tb_sw_event_default();
    set_field("probe", 3);
    set_field("tx_mode", int'(TX_PLANE));
    set_field("tx_angle", -8580);
    set_field("lines", 2);
    set_field("fs_khz", 30000);
    set_field("samples", 16384);
    set_field("line_pos0", 4096);
    set_field("line_pos_step", 20224);
    set_field("fnum", 16);
    set_field("dir_cos", 0);
    write_current(0);
    start_sequence(1);
    dly_check_enable = 1'b1;
    fire();
    fire();
    settle();
    expect_lines(0, 1);
    expect_lines(1, 1);
  endtask
