package hbf_tb_ctl_pkg;

  import hbf_pkg::*;

  typedef logic [31:0] words_t[16];

  // reference of the delay-span and engine-lag rules
  import "DPI-C" function void hbf_ctl_ref_init(
    input int groups,
    input int engines,
    input int bank_words
  );
  import "DPI-C" function void hbf_ctl_ref_write(
    input int addr,
    input int data
  );
  import "DPI-C" function void hbf_ctl_ref_trace(input int on);
  import "DPI-C" function int hbf_ctl_ref_entry(
    input int w0,
    input int w1,
    input int w2,
    input int w3,
    input int w4,
    input int w5,
    input int w6,
    input int w7,
    input int w8,
    input int w9,
    output int check_span,
    output int stop_reason,
    output int stop_depth,
    output int checkpoints,
    output int span,
    output int span_depth,
    output int lag,
    output int lag_depth,
    output int room
  );
  import "DPI-C" function void hbf_ctl_ref_exact(
    input int w0,
    input int w1,
    input int w2,
    input int w3,
    input int w4,
    input int w5,
    input int w6,
    input int w7,
    input int w8,
    input int w9,
    output int span,
    output int lag,
    output int room,
    output int overwritten
  );

  import "DPI-C" function void hbf_ctl_ref_figures(
    input int w0,
    input int w1,
    input int w2,
    input int w3,
    input int w4,
    input int w5,
    input int w6,
    input int w7,
    input int w8,
    input int w9,
    output int engine,
    output int headroom,
    output int prep,
    output int change,
    output int reach
  );

  import "DPI-C" function int hbf_ctl_ref_former(
    input int w0,
    input int w1,
    input int w2,
    input int w3,
    input int w4,
    input int w5,
    input int w6,
    input int w7,
    input int w8,
    input int w9
  );

  typedef struct {
    int reason;
    int check_span;
    int stop_reason;
    int stop_depth;
    int checkpoints;
    int span;
    int span_depth;
    int lag;
    int lag_depth;
    int room;
  } span_result_t;

  typedef struct {
    int span;
    int lag;
    int room;
    int overwritten;
  } exact_result_t;

  function automatic span_result_t span_ref(input logic [31:0] w[16]);
    span_result_t r;
    r.reason = hbf_ctl_ref_entry(w[0], w[1], w[2], w[3], w[4], w[5], w[6], w[7], w[8], w[9],
                                 r.check_span, r.stop_reason, r.stop_depth, r.checkpoints, r.span,
                                 r.span_depth, r.lag, r.lag_depth, r.room);
    return r;
  endfunction

  function automatic exact_result_t exact_ref(input logic [31:0] w[16]);
    exact_result_t r;
    hbf_ctl_ref_exact(w[0], w[1], w[2], w[3], w[4], w[5], w[6], w[7], w[8], w[9], r.span, r.lag,
                      r.room, r.overwritten);
    return r;
  endfunction

  typedef struct {
    int engine;
    int headroom;
    int prep;
    int change;
    int reach;
  } figures_t;

  function automatic figures_t figures_ref(input logic [31:0] w[16]);
    figures_t f;
    hbf_ctl_ref_figures(w[0], w[1], w[2], w[3], w[4], w[5], w[6], w[7], w[8], w[9], f.engine,
                        f.headroom, f.prep, f.change, f.reach);
    return f;
  endfunction

  function automatic int former_ref(input logic [31:0] w[16]);
    return hbf_ctl_ref_former(w[0], w[1], w[2], w[3], w[4], w[5], w[6], w[7], w[8], w[9]);
  endfunction

  // bit positions of the event entry, as listed in the register document
  function automatic words_t pack_event(input event_cfg_t ev, input int unsigned seed);
    words_t w;
    for (int i = 0; i < 16; i++) begin
      w[i] = 32'h0;
    end
    w[0] = {
      ev.loss_cycles,
      5'd0,
      ev.out_iq,
      ev.frame_last,
      ev.frame_first,
      2'd0,
      2'(ev.tx_mode),
      2'd0,
      ev.probe,
      2'd0,
      ev.lines
    };
    w[1] = {ev.fs_khz, 1'b0, ev.samples};
    w[2] = {5'd0, ev.interp_set, ev.iq_set, 1'b0, ev.iq_taps, 3'd0, ev.decim, ev.fnum};
    w[3] = {ev.dir_cos, 4'd0, ev.sound_mps};
    w[4] = {ev.line_pos_step, ev.line_pos0};
    w[5] = {ev.steer_step, ev.steer0};
    w[6] = {8'd0, ev.tx_origin_x};
    w[7] = {8'd0, ev.tx_source_x};
    w[8] = {8'd0, ev.tx_source_z};
    w[9] = {ev.delay_offset, ev.tx_angle};
    w[10] = ev.nco_step;
    w[11] = {19'd0, ev.iq_shift, 3'd0, ev.rf_shift};
    w[12] = {6'd0, ev.line_base, 2'd0, ev.angles, 3'd0, ev.angle};
    // reserved words are stored but must not reach the context
    w[13] = seed * 32'h9E37_79B9;
    w[14] = ~w[13];
    w[15] = w[13] ^ 32'h5A5A_5A5A;
    return w;
  endfunction

  // an event that passes every checker rule
  function automatic event_cfg_t random_event();
    event_cfg_t ev;
    logic [351:0] bits;
    int unsigned per_engine;
    for (int i = 0; i < 11; i++) begin
      bits[32*i+:32] = $urandom();
    end
    ev = event_cfg_t'(bits[$bits(event_cfg_t)-1:0]);
    ev.tx_mode = tx_mode_e'($urandom_range(0, 2));
    ev.fs_khz = 16'($urandom_range(10000, 40000));
    per_engine = 40984 / 32'(ev.fs_khz);
    if (per_engine > SLOTS) begin
      per_engine = SLOTS;
    end
    ev.lines = 6'($urandom_range(1, ENGINES * per_engine));
    ev.samples = DEPTH_W'($urandom_range(1, 16384));
    ev.fnum = 8'($urandom_range(16, 128));
    ev.decim = 5'($urandom_range(1, 16));
    ev.iq_taps = 7'($urandom_range(1, 64));
    ev.frame_first = 1'b0;

    // geometry inside the limits of the delay computation, with few lines
    // and samples so that the span walk stays short
    if (ev.lines > ENGINES) ev.lines = 6'($urandom_range(1, ENGINES));
    if ($urandom_range(0, 3) != 0) ev.samples = DEPTH_W'($urandom_range(1, 2048));
    ev.sound_mps = 12'($urandom_range(1400, 1600));
    ev.line_pos0 = 16'($urandom_range(0, 60 * 256));
    // hbf_geom_line takes a line position left of element 0 as one beyond
    // the last element, so line positions stay at or right of element 0
    ev.line_pos_step = 16'($urandom_range(0, 256));
    ev.steer0 = 16'($urandom_range(0, 8000)) - 16'd4000;
    ev.steer_step = 16'($urandom_range(0, 400)) - 16'd200;
    ev.tx_origin_x = 24'($urandom_range(0, 80000)) - 24'd40000;
    ev.tx_source_x = 24'($urandom_range(0, 160000)) - 24'd80000;
    ev.tx_source_z = 24'($urandom_range(80000, 400000));
    if (ev.tx_mode == TX_DIVERGING) ev.tx_source_z = -ev.tx_source_z;
    ev.tx_angle = 16'($urandom_range(0, 8000)) - 16'd4000;
    ev.delay_offset = 16'($urandom_range(0, 512)) - 16'd256;
    return ev;
  endfunction

  // a random event that the span and lag rules accept as well
  function automatic event_cfg_t good_event();
    event_cfg_t ev;
    span_result_t r;
    for (int tries = 0; tries < 100; tries++) begin
      ev = random_event();
      r  = span_ref(pack_event(ev, 0));
      if (r.reason == 0) return ev;
    end
    $fatal(1, "no random event passes the span and lag rules");
    return ev;
  endfunction

  // checker reference: reason code of one event, 0 when it passes
  function automatic int unsigned check_event(input event_cfg_t ev);
    int unsigned per_engine;
    per_engine = (int'(ev.lines) + ENGINES - 1) / ENGINES;
    if (ev.lines == 0 || ev.lines > ENGINES * SLOTS) return 2;
    if (per_engine * ev.fs_khz > 40984) return 3;
    if (ev.samples < 1 || ev.samples > 16384) return 4;
    if (ev.fs_khz < 10000 || ev.fs_khz > 40000) return 5;
    if (ev.fnum < 16 || ev.fnum > 128) return 6;
    if (ev.decim < 1 || ev.decim > 16) return 7;
    if (ev.iq_taps < 1 || ev.iq_taps > 64) return 8;
    if (ev.tx_mode == 2'd3) return 9;
    return 0;
  endfunction

  // break one rule of an event
  function automatic event_cfg_t break_rule(input event_cfg_t ev, input int unsigned rule);
    event_cfg_t bad;
    bad = ev;
    case (rule)
      2:
      bad.lines = ($urandom_range(0, 1) != 0) ? 6'd0 : 6'($urandom_range(ENGINES * SLOTS + 1, 63));
      3: begin
        bad.lines  = 6'(ENGINES * 2);
        bad.fs_khz = 16'($urandom_range(20493, 40000));
      end
      4: bad.samples = ($urandom_range(0, 1) != 0) ? '0 : DEPTH_W'($urandom_range(16385, 32767));
      5: begin
        bad.lines = 6'(ENGINES);
        bad.fs_khz = ($urandom_range(0, 1) != 0) ? 16'($urandom_range(0, 9999)) :
            16'($urandom_range(40001, 40984));
      end
      6:
      bad.fnum = ($urandom_range(0, 1) != 0) ? 8'($urandom_range(0, 15)) :
          8'($urandom_range(129, 255));
      7: bad.decim = ($urandom_range(0, 1) != 0) ? 5'd0 : 5'($urandom_range(17, 31));
      8: bad.iq_taps = ($urandom_range(0, 1) != 0) ? 7'd0 : 7'($urandom_range(65, 127));
      default: bad.tx_mode = tx_mode_e'(2'd3);
    endcase
    return bad;
  endfunction

endpackage
