module hbf_tb_out;

  import hbf_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  typedef logic [511:0] block_data_t;

  localparam longint FB_BASE = 64'h10_0000_0000;
  localparam longint SLOT_STRIDE = 64'h4_0000;
  localparam longint LINE_STRIDE = 64'h2000;
  localparam longint DESC_BASE = 64'h08_0000_0000;
  localparam int RING = 4;
  localparam int MAX_SAMPLES = 2000;
  localparam longint WATCHDOG_CYCLES = 3_000_000;

  logic clk;
  logic rst_n;

  hbf_ctl_if ctl ();
  hbf_strm_if strm ();
  hbf_axi_if axi ();

  hbf_out u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .ctl  (ctl.out),
      .strm (strm.sink),
      .axi  (axi.master)
  );

  hbf_tb_out_mem u_mem (
      .clk  (clk),
      .rst_n(rst_n),
      .axi  (axi.slave)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  longint cycle;

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no end after %0d cycles", cycle);
    end
  end

  // event under construction
  int ev_lines;
  int ev_len[MAX_LINES];
  logic [4:0] ev_flags[MAX_LINES];
  int ev_angle;
  int ev_angles;
  bit ev_iq;
  bit ev_first;
  bit ev_last;
  bit ev_skipped;
  int ev_line_base;
  int ev_gap;
  bit ev_big;
  logic [31:0] samples[MAX_LINES][MAX_SAMPLES];

  // contexts and releases
  int next_ctx;
  bit ctx_busy[CONTEXTS];
  bit end_sent[CONTEXTS];
  int release_queue[$];
  int current_ctx;

  // block writes of each event in flight, which must have responses at its release
  longint event_blocks[CONTEXTS][$];
  int event_writes[CONTEXTS][$];
  int trigger_counter;
  bit abort;
  longint words_sent;

  // reference model of the DRAM image and the frame ring
  block_data_t exp_mem[longint];
  bit exp_written[longint];
  int model_reads[longint];
  int model_writes[longint];
  bit m_open;
  bit m_accept;
  int m_frame_next;
  int m_frame;
  int m_entry;
  int m_accepted;
  int m_consumed;
  int m_events;
  int m_span;
  bit m_incomplete;
  int m_invalid;
  bit m_write_error;
  int m_first_trigger;
  int m_first_seq;
  int m_last_trigger;
  int m_last_seq;
  int ev_trigger;
  int ev_seq;
  int exp_dropped;
  int exp_read_errors;
  int exp_write_errors;
  int exp_desc;
  int got_dropped;
  int got_read_errors;
  int got_write_errors;
  int got_desc;
  int checks_run;

  // independent merge rules
  function automatic logic [31:0] rf_add(logic [31:0] old_word, logic [31:0] new_word);
    int sum;
    sum = int'($signed(old_word[23:0])) + int'($signed(new_word[23:0]));
    if (sum > 8388607) sum = 8388607;
    if (sum < -8388608) sum = -8388608;
    return 32'(sum);
  endfunction

  function automatic logic [15:0] half_add(logic [15:0] old_half, logic [15:0] new_half);
    int sum;
    sum = int'($signed(old_half)) + int'($signed(new_half));
    if (sum > 32767) sum = 32767;
    if (sum < -32768) sum = -32768;
    return 16'(sum);
  endfunction

  function automatic logic [31:0] iq_add(logic [31:0] old_word, logic [31:0] new_word);
    return {half_add(old_word[31:16], new_word[31:16]), half_add(old_word[15:0], new_word[15:0])};
  endfunction

  function automatic longint line_address(int entry, int line_index);
    return FB_BASE + longint'(entry) * SLOT_STRIDE + longint'(line_index) * LINE_STRIDE;
  endfunction

  function automatic block_data_t model_read(longint address, output bit fail);
    longint block = address >> 6;
    model_reads[block] = model_reads.exists(block) ? model_reads[block] + 1 : 1;
    fail = u_mem.read_fail.exists(block) && u_mem.read_fail[block] == model_reads[block];
    if (fail) begin
      exp_read_errors++;
      return '0;
    end
    return exp_mem.exists(block) ? exp_mem[block] : u_mem.stale(block);
  endfunction

  function automatic void model_write(longint address, block_data_t data, bit is_desc);
    longint block = address >> 6;
    bit fail;
    model_writes[block] = model_writes.exists(block) ? model_writes[block] + 1 : 1;
    if (!is_desc) begin
      event_blocks[current_ctx].push_back(block);
      event_writes[current_ctx].push_back(model_writes[block]);
    end
    fail = u_mem.write_fail.exists(block) && u_mem.write_fail[block] == model_writes[block];
    if (fail) begin
      exp_write_errors++;
      if (!is_desc) m_write_error = 1'b1;
    end else begin
      exp_mem[block] = data;
      exp_written[block] = 1'b1;
    end
  endfunction

  function automatic void model_close(bit incomplete);
    block_data_t desc = '0;
    desc[0+:32]   = 32'(m_frame);
    desc[32+:32]  = 32'(m_entry) | (32'(m_events % 256) << 8) | (32'(m_span) << 16);
    desc[64+:32]  = {29'd0, m_invalid != 0, incomplete, m_write_error};
    desc[96+:32]  = 32'(m_invalid % 65536);
    desc[128+:32] = 32'(m_first_trigger % 65536) | (32'(m_first_seq) << 16);
    desc[160+:32] = 32'(m_last_trigger % 65536) | (32'(m_last_seq) << 16);
    model_write(DESC_BASE + 64 * longint'(m_entry), desc, 1'b1);
    exp_desc++;
    m_open = 1'b0;
  endfunction

  function automatic void model_event_start();
    if (ev_first) begin
      if (m_open) model_close(1'b1);
      m_frame = m_frame_next;
      m_frame_next++;
      if (ev_skipped || m_accepted - m_consumed >= RING - 1) begin
        exp_dropped++;
        m_open   = 1'b0;
        m_accept = 1'b0;
      end else begin
        m_open   = 1'b1;
        m_accept = 1'b1;
        m_entry  = m_accepted % RING;
        m_accepted++;
        m_events = 1;
        m_span = 0;
        m_incomplete = 1'b0;
        m_invalid = 0;
        m_write_error = 1'b0;
        m_first_trigger = ev_trigger;
        m_first_seq = ev_seq;
        m_last_trigger = ev_trigger;
        m_last_seq = ev_seq;
      end
    end else if (m_open) begin
      m_events++;
      m_last_trigger = ev_trigger;
      m_last_seq = ev_seq;
      if (ev_skipped) m_incomplete = 1'b1;
      m_accept = !ev_skipped;
    end else begin
      m_accept = 1'b0;
    end
  endfunction

  function automatic void model_event_lines();
    bit compound = ev_angle != 0;
    if (!m_accept) return;
    for (int l = 0; l < ev_lines; l++) begin
      int line_index = ev_line_base + l;
      longint base = line_address(m_entry, line_index);
      bit line_error = 1'b0;
      bit fail;
      block_data_t old_data;
      block_data_t new_data;
      block_data_t result;
      for (int k = 0; k < (ev_len[l] + 15) / 16; k++) begin
        new_data = '0;
        for (int i = 0; i < 16; i++) begin
          if (16 * k + i < ev_len[l]) new_data[i*32+:32] = samples[l][16*k+i];
        end
        result = new_data;
        if (compound) begin
          old_data = model_read(base + 64 * (k + 1), fail);
          if (fail) line_error = 1'b1;
          for (int i = 0; i < 16; i++) begin
            result[i*32+:32] = ev_iq ? iq_add(old_data[i*32+:32], new_data[i*32+:32]) :
                rf_add(old_data[i*32+:32], new_data[i*32+:32]);
          end
        end
        model_write(base + 64 * (k + 1), result, 1'b0);
      end

      new_data = '0;
      new_data[0+:32] = 32'(line_index) | (32'(m_frame % 65536) << 16);
      new_data[32+:32] = 32'(ev_len[l]) | (32'(ev_iq) << 16) | (32'(ev_angles) << 24);
      new_data[64+:32] = 32'd1 << ev_angle;
      new_data[96+:32] = 32'(ev_flags[l]);
      new_data[128+:32] = 32'(ev_trigger % 65536) | (32'(ev_seq) << 16) | (32'(ev_angle) << 24);
      result = new_data;
      if (compound) begin
        old_data = model_read(base, fail);
        if (32'(old_data[32+:15]) > 32'(ev_len[l])) result[32+:15] = old_data[32+:15];
        result[64+:32] = old_data[64+:32] | new_data[64+:32];
        result[96+:5]  = old_data[96+:5] | new_data[96+:5];
        if (fail || line_error) result[100] = 1'b1;
      end
      model_write(base, result, 1'b0);
      if (line_index + 1 > m_span) m_span = line_index + 1;
      if (ev_flags[l] != 0) m_invalid++;
    end
  endfunction

  // stimulus
  function automatic logic [31:0] random_sample();
    int value;
    if (ev_iq) begin
      logic [15:0] i_half = 16'($urandom);
      logic [15:0] q_half = 16'($urandom);
      if (ev_big) begin
        i_half = ($urandom % 2) ? 16'h7F00 + 16'($urandom % 256) : 16'h8000 + 16'($urandom % 256);
        q_half = ($urandom % 2) ? 16'h7F00 + 16'($urandom % 256) : 16'h8000 + 16'($urandom % 256);
      end
      return {q_half, i_half};
    end
    value = int'($signed(24'($urandom)));
    if (ev_big)
      value = ($urandom % 2) ? 8388607 - int'($urandom % 4096) : -8388608 + int'($urandom % 4096);
    return 32'(value);
  endfunction

  task automatic new_event(int lines, int len_min, int len_max, int angle, int angles, bit iq,
                           bit first, bit last);
    ev_lines = lines;
    ev_angle = angle;
    ev_angles = angles;
    ev_iq = iq;
    ev_first = first;
    ev_last = last;
    ev_skipped = 1'b0;
    ev_line_base = 0;
    ev_gap = 20;
    ev_big = 1'b0;
    for (int l = 0; l < MAX_LINES; l++) begin
      ev_len[l]   = len_min + int'($urandom % (len_max - len_min + 1));
      ev_flags[l] = ($urandom % 5 == 0) ? 5'(1 << ($urandom % 4)) : 5'd0;
    end
  endtask

  task automatic fill_samples();
    for (int l = 0; l < ev_lines; l++) begin
      for (int n = 0; n < ev_len[l]; n++) samples[l][n] = random_sample();
    end
  endtask

  task automatic send_word(strm_kind_e kind, int ctx, int line, int depth, logic [4:0] flags,
                           logic [31:0] data);
    strm_t word;
    bit taken;
    while (!abort && ev_gap > 0 && int'($urandom % 100) < ev_gap) begin
      strm.valid = 1'b0;
      @(negedge clk);
    end
    if (abort) return;
    word = '0;
    word.kind = kind;
    word.ctx = ctx_t'(ctx);
    word.line = line_t'(line);
    word.depth = depth_t'(depth);
    word.flags = flags;
    word.data = data;
    strm.valid = 1'b1;
    strm.data = word;
    forever begin
      taken = strm.ready;
      if (taken && kind == STRM_EVENT_END) end_sent[ctx] = 1'b1;
      @(negedge clk);
      if (taken || abort) break;
    end
    strm.valid = 1'b0;
    words_sent++;
  endtask

  task automatic send_event();
    int ctx = next_ctx;
    int longest = 0;
    event_cfg_t cfg;
    ctx_run_t run;
    next_ctx = (next_ctx + 1) % CONTEXTS;
    while (ctx_busy[ctx] && !abort) @(negedge clk);
    if (abort) return;
    fill_samples();
    ctx_busy[ctx] = 1'b1;
    end_sent[ctx] = 1'b0;
    current_ctx   = ctx;
    event_blocks[ctx].delete();
    event_writes[ctx].delete();
    trigger_counter++;
    ev_trigger = trigger_counter % 65536;
    ev_seq = int'($urandom % 64);
    cfg = '0;
    cfg.lines = 6'(ev_lines);
    cfg.out_iq = ev_iq;
    cfg.angle = 5'(ev_angle);
    cfg.angles = 6'(ev_angles);
    cfg.line_base = 10'(ev_line_base);
    cfg.frame_first = ev_first;
    cfg.frame_last = ev_last;
    run = '0;
    run.triggered = !ev_skipped;
    run.skipped = ev_skipped;
    run.trigger_count = 16'(ev_trigger);
    run.seq_index = 6'(ev_seq);
    ctl.ctx_cfg[ctx] = cfg;
    ctl.ctx_run[ctx] = run;
    release_queue.push_back(ctx);
    model_event_start();

    send_word(STRM_EVENT_START, ctx, 0, 0, '0, '0);
    if (!ev_skipped) begin
      for (int l = 0; l < ev_lines; l++) begin
        if (ev_len[l] > longest) longest = ev_len[l];
        if (ev_len[l] == 0) send_word(STRM_LINE_END, ctx, l, 0, ev_flags[l], '0);
      end
      for (int n = 0; n < longest; n++) begin
        for (int l = 0; l < ev_lines; l++) begin
          if (n < ev_len[l]) send_word(STRM_SAMPLE, ctx, l, n, '0, samples[l][n]);
          if (n == ev_len[l] - 1) send_word(STRM_LINE_END, ctx, l, ev_len[l], ev_flags[l], '0);
        end
      end
    end
    send_word(STRM_EVENT_END, ctx, 0, 0, '0, '0);
    if (abort) return;
    model_event_lines();
    if (m_open && ev_last) model_close(m_incomplete);
  endtask

  // a frame of one compound set with the same lines for every angle
  task automatic send_frame(int angles, int lines, int len_min, int len_max, bit iq, int gap,
                            bit big);
    int len[MAX_LINES];
    logic [4:0] flags[MAX_LINES];
    for (int a = 0; a < angles; a++) begin
      new_event(lines, len_min, len_max, a, angles, iq, a == 0, a == angles - 1);
      if (a == 0) begin
        for (int l = 0; l < MAX_LINES; l++) len[l] = ev_len[l];
      end else begin
        // later angles keep the line lengths, one line sometimes ends early
        for (int l = 0; l < MAX_LINES; l++) ev_len[l] = len[l];
        if ($urandom % 2 == 0) ev_len[$urandom%lines] = len_min;
      end
      ev_gap = gap;
      ev_big = big;
      send_event();
      if (abort) return;
    end
  endtask

  // monitors
  always @(negedge clk) begin
    if (rst_n) begin
      if (ctl.release_valid) begin
        if (release_queue.size() == 0) $fatal(1, "release with no event in flight");
        if (int'(ctl.release_ctx) != release_queue[0]) begin
          $fatal(1, "release of context %0d, expected %0d", ctl.release_ctx, release_queue[0]);
        end
        if (!end_sent[ctl.release_ctx]) $fatal(1, "release before the event end was taken");
        foreach (event_blocks[ctl.release_ctx][i]) begin
          longint block;
          block = event_blocks[ctl.release_ctx][i];
          if (!u_mem.writes_done.exists(
                  block
              ) || u_mem.writes_done[block] < event_writes[ctl.release_ctx][i]) begin
            $fatal(1, "context %0d released before the write of %h had its response",
                   ctl.release_ctx, block << 6);
          end
        end
        ctx_busy[ctl.release_ctx] = 1'b0;
        end_sent[ctl.release_ctx] = 1'b0;
        void'(release_queue.pop_front());
      end
      if (ctl.out_frame_dropped) got_dropped++;
      if (ctl.out_read_error) got_read_errors++;
      if (ctl.out_write_error) got_write_errors++;
      if (ctl.out_desc_written) got_desc++;
    end
  end

  // AXI valids and readies in every cycle with rst_n low, strm.ready once an
  // edge has sampled it low
  int reset_cycle;
  int reset_cycles_checked;
  int reset_violations;
  bit first_arready;
  bit first_awready;
  bit first_wready;
  bit first_rvalid;
  bit first_bvalid;

  always @(posedge clk) begin
    if (!rst_n) begin
      if (axi.arvalid || axi.awvalid || axi.wvalid || axi.rready || axi.bready ||
          (strm.ready && reset_cycle > 0)) begin
        reset_violations++;
        if (reset_violations <= 20) begin
          $display("cycle %0d, reset cycle %0d: arvalid %b awvalid %b wvalid %b", cycle,
                   reset_cycle + 1, axi.arvalid, axi.awvalid, axi.wvalid);
          $display("  rready %b bready %b strm.ready %b", axi.rready, axi.bready, strm.ready);
        end
      end
      if (reset_cycle == 0) begin
        first_arready = axi.arready;
        first_awready = axi.awready;
        first_wready  = axi.wready;
        first_rvalid  = axi.rvalid;
        first_bvalid  = axi.bvalid;
      end
      reset_cycle++;
      reset_cycles_checked++;
    end else begin
      reset_cycle = 0;
    end
  end

  task automatic drain();
    int quiet = 0;
    longint start = cycle;
    strm.valid = 1'b0;
    while (quiet < 40) begin
      @(negedge clk);
      if (release_queue.size() == 0 && u_mem.idle() && got_desc == exp_desc &&
          !axi.arvalid && !axi.awvalid && !axi.wvalid) begin
        quiet++;
      end else begin
        quiet = 0;
      end
      if (got_desc > exp_desc)
        $fatal(1, "%0d descriptors written, expected %0d", got_desc, exp_desc);
      if (got_dropped > exp_dropped)
        $fatal(1, "%0d frames dropped, expected %0d", got_dropped, exp_dropped);
      if (cycle - start > 400000) $fatal(1, "drain timeout");
    end
  endtask

  task automatic check(string name);
    int blocks = 0;
    block_data_t got;
    foreach (exp_written[block]) begin
      got = u_mem.peek(block);
      if (!u_mem.mem.exists(block) || got !== exp_mem[block]) begin
        for (int i = 0; i < 16; i++) begin
          if (got[i*32+:32] !== exp_mem[block][i*32+:32]) begin
            $display("  block %h word %0d: got %h expected %h", block << 6, i, got[i*32+:32],
                     exp_mem[block][i*32+:32]);
          end
        end
        $fatal(1, "%s: DRAM image mismatch at %h", name, block << 6);
      end
      blocks++;
    end
    foreach (u_mem.written[block]) begin
      if (!exp_written.exists(block)) $fatal(1, "%s: unexpected write at %h", name, block << 6);
    end
    if (got_dropped != exp_dropped) begin
      $fatal(1, "%s: %0d frames dropped, expected %0d", name, got_dropped, exp_dropped);
    end
    if (got_read_errors != exp_read_errors) begin
      $fatal(1, "%s: %0d read errors, expected %0d", name, got_read_errors, exp_read_errors);
    end
    if (got_write_errors != exp_write_errors) begin
      $fatal(1, "%s: %0d write errors, expected %0d", name, got_write_errors, exp_write_errors);
    end
    if (int'(ctl.out_desc_write_index) != exp_desc % RING) begin
      $fatal(1, "%s: write index %0d, expected %0d", name, ctl.out_desc_write_index,
             exp_desc % RING);
    end
    checks_run++;
    $display("%s: %0d blocks, %0d descriptors, %0d dropped, %0d read and %0d write errors", name,
             blocks, exp_desc, exp_dropped, exp_read_errors, exp_write_errors);
  endtask

  // software consumes every descriptor written so far
  task automatic consume();
    ctl.glb.desc_read_index = ctl.out_desc_write_index;
    m_consumed = exp_desc;
  endtask

  task automatic model_reset();
    exp_mem = u_mem.mem;
    exp_written.delete();
    u_mem.written.delete();
    u_mem.clear_injection();
    model_reads.delete();
    model_writes.delete();
    m_open = 1'b0;
    m_accept = 1'b0;
    m_frame_next = 0;
    m_accepted = 0;
    m_consumed = 0;
    exp_dropped = 0;
    exp_read_errors = 0;
    exp_write_errors = 0;
    exp_desc = 0;
    got_dropped = 0;
    got_read_errors = 0;
    got_write_errors = 0;
    got_desc = 0;
    next_ctx = 0;
    release_queue.delete();
    for (int c = 0; c < CONTEXTS; c++) begin
      ctx_busy[c] = 1'b0;
      end_sent[c] = 1'b0;
      event_blocks[c].delete();
      event_writes[c].delete();
    end
    ctl.glb.desc_read_index = '0;
  endtask

  // tests
  task automatic test_rf_direct();
    new_event(6, 0, 90, 0, 1, 1'b0, 1'b1, 1'b1);
    ev_len[1] = 32;
    ev_len[2] = 1;
    send_event();
    drain();
    check("rf_direct");
    consume();
  endtask

  task automatic test_iq_compound();
    send_frame(3, 8, 60, 200, 1'b1, 10, 1'b1);
    drain();
    check("iq_compound");
    consume();
  endtask

  // angle 1's read of line 0 block 0 answers late while angle 2 reaches that block
  task automatic test_hazard();
    int entry = m_accepted % RING;
    u_mem.read_delay[(line_address(entry, 0)+64)>>6] = 3000;
    u_mem.read_delay[line_address(entry, 0)>>6] = 1500;
    send_frame(3, 2, 20, 40, 1'b0, 0, 1'b1);
    drain();
    check("hazard");
    consume();
  endtask

  // Angle 1's read of line 0 block 0 waits for that block's own write, not
  // for line 1's write, which was issued later and answers 3000 cycles late.
  task automatic test_hazard_newest();
    int entry = m_accepted % RING;
    longint block_x = (line_address(entry, 0) + 64) >> 6;
    longint block_y = (line_address(entry, 1) + 64) >> 6;
    u_mem.read_cycle.delete(block_x);
    u_mem.delayed_response_cycle.delete(block_y);
    u_mem.write_delay[block_x] = 400;
    u_mem.write_delay[block_y] = 3000;
    send_frame(2, 2, 20, 20, 1'b0, 0, 1'b0);
    drain();
    check("hazard_newest");
    consume();
    if (!u_mem.read_cycle.exists(block_x) || !u_mem.delayed_response_cycle.exists(block_y)) begin
      $fatal(1, "hazard_newest: the blocks were not read and written");
    end
    if (u_mem.read_cycle[block_x] >= u_mem.delayed_response_cycle[block_y]) begin
      $fatal(1, "hazard_newest: read of line 0 at cycle %0d waited for line 1's response at %0d",
             u_mem.read_cycle[block_x], u_mem.delayed_response_cycle[block_y]);
    end
  endtask

  // angle 1's header read answers late while angle 2 reaches the same header,
  // in lines that end before their first sample
  task automatic test_header_hazard();
    int entry = m_accepted % RING;
    u_mem.read_delay[line_address(entry, 0)>>6] = 2500;
    u_mem.read_delay[line_address(entry, 1)>>6] = 1200;
    send_frame(3, 2, 0, 0, 1'b0, 0, 1'b0);
    drain();
    check("header_hazard");
    consume();
  endtask

  // one-block lines, so every angle meets the previous angle's block at once
  task automatic test_short_lines();
    int entry = m_accepted % RING;
    u_mem.read_delay[(line_address(entry, 0)+64)>>6] = 2000;
    u_mem.read_delay[(line_address(entry, 2)+64)>>6] = 900;
    send_frame(3, 3, 1, 16, 1'b1, 0, 1'b1);
    drain();
    check("short_lines");
    consume();
  endtask

  // A read held for 20,000 cycles behind a finished angle fills the read
  // queue and every place, then the first write response of the next frame
  // is held as long and fills the write queue.
  task automatic test_held_responses();
    int entry = m_accepted % RING;
    u_mem.max_reads_out  = 0;
    u_mem.max_writes_out = 0;
    new_event(8, 200, 200, 0, 2, 1'b0, 1'b1, 1'b0);
    ev_gap = 0;
    send_event();
    drain();
    u_mem.read_delay[(line_address(entry, 0)+64)>>6] = 20000;
    new_event(8, 200, 200, 1, 2, 1'b0, 1'b0, 1'b1);
    ev_gap = 0;
    send_event();
    drain();
    check("held_read");
    consume();
    if (u_mem.max_reads_out != 16) begin
      $fatal(1, "held_read: at most %0d reads outstanding, expected 16", u_mem.max_reads_out);
    end

    entry = m_accepted % RING;
    u_mem.write_delay[(line_address(entry, 0)+64)>>6] = 20000;
    send_frame(2, 8, 100, 150, 1'b1, 0, 1'b0);
    drain();
    check("held_write");
    consume();
    if (u_mem.max_writes_out != 16) begin
      $fatal(1, "held_write: at most %0d writes outstanding, expected 16", u_mem.max_writes_out);
    end
  endtask

  // A header write of a compounding angle fails in one frame, and the
  // descriptor write of the next frame fails. The write index still advances
  // and the frame after them runs.
  task automatic test_write_errors();
    int entry = m_accepted % RING;
    int write_errors = exp_write_errors;
    u_mem.fail_next_write(line_address(entry, 1), 2);
    send_frame(2, 3, 10, 40, 1'b0, 5, 1'b0);
    entry = m_accepted % RING;
    u_mem.fail_next_write(DESC_BASE + 64 * longint'(entry), 1);
    send_frame(2, 2, 10, 40, 1'b1, 5, 1'b0);
    send_frame(1, 2, 10, 40, 1'b0, 5, 1'b0);
    drain();
    check("write_errors");
    consume();
    if (exp_write_errors - write_errors != 2) begin
      $fatal(1, "write_errors: injected errors did not all fire");
    end
  endtask

  // the slave takes write data only for addresses it has already taken
  task automatic test_w_after_aw();
    u_mem.w_after_aw = 1'b1;
    send_frame(2, 8, 40, 120, 1'b0, 0, 1'b0);
    drain();
    check("w_after_aw");
    consume();
    u_mem.w_after_aw = 1'b0;
  endtask

  task automatic test_errors();
    int entry = m_accepted % RING;
    int read_errors = exp_read_errors;
    int write_errors = exp_write_errors;
    u_mem.fail_next_read(line_address(entry, 1) + 64 * 4, 1);
    u_mem.fail_next_read(line_address(entry, 2), 1);
    u_mem.fail_next_write(line_address(entry, 3) + 64, 1);
    u_mem.fail_next_write(line_address(entry, 0) + 64 * 2, 2);
    send_frame(2, 4, 50, 80, 1'b1, 10, 1'b0);
    drain();
    check("errors");
    consume();
    if (exp_read_errors - read_errors != 2 || exp_write_errors - write_errors != 2) begin
      $fatal(1, "errors: injected errors did not all fire");
    end
  endtask

  // two frames leave one free entry, the next frame takes it and the one after is dropped
  task automatic test_ring_full();
    new_event(2, 10, 40, 0, 1, 1'b0, 1'b1, 1'b1);
    send_event();
    new_event(2, 10, 40, 0, 1, 1'b0, 1'b1, 1'b1);
    send_event();
    send_frame(2, 3, 40, 60, 1'b0, 0, 1'b0);
    send_frame(2, 3, 40, 60, 1'b0, 0, 1'b0);
    drain();
    check("ring_full");
    consume();
    send_frame(2, 3, 20, 40, 1'b1, 5, 1'b0);
    drain();
    check("ring_after_consume");
    consume();
  endtask

  task automatic test_skipped();
    // a skipped first event drops the frame with its later events
    new_event(2, 10, 30, 0, 3, 1'b0, 1'b1, 1'b0);
    ev_skipped = 1'b1;
    send_event();
    new_event(2, 10, 30, 1, 3, 1'b0, 1'b0, 1'b0);
    send_event();
    new_event(2, 10, 30, 2, 3, 1'b0, 1'b0, 1'b1);
    send_event();

    // middle event skipped
    new_event(2, 10, 30, 0, 3, 1'b0, 1'b1, 1'b0);
    send_event();
    new_event(2, 10, 30, 1, 3, 1'b0, 1'b0, 1'b0);
    ev_skipped = 1'b1;
    send_event();
    new_event(2, 10, 30, 2, 3, 1'b0, 1'b0, 1'b1);
    send_event();

    // last event skipped
    new_event(3, 10, 30, 0, 2, 1'b1, 1'b1, 1'b0);
    send_event();
    new_event(3, 10, 30, 1, 2, 1'b1, 1'b0, 1'b1);
    ev_skipped = 1'b1;
    send_event();
    drain();
    check("skipped");
    consume();

    // a frame without its last event is closed by the next frame
    new_event(2, 10, 30, 0, 2, 1'b0, 1'b1, 1'b0);
    send_event();
    new_event(2, 10, 30, 0, 1, 1'b0, 1'b1, 1'b1);
    send_event();
    drain();
    check("closed_early");
    consume();
  endtask

  // random frames with random DRAM timing, errors and late reads, and a drain
  // after two to four frames so that the ring sometimes fills
  task automatic test_random(int frames);
    int since_drain = 0;
    for (int f = 0; f < frames; f++) begin
      int angles = 1 + int'($urandom % 3);
      int lines = 1 + int'($urandom % 8);
      int entry = m_accepted % RING;
      u_mem.latency = 20 + int'($urandom % 300);
      u_mem.ready_percent = 30 + int'($urandom % 71);
      for (int i = 0; i < int'($urandom % 4); i++) begin
        longint address = line_address(
            entry, int'($urandom % lines)
        ) + 64 * (longint'($urandom % 8));
        case ($urandom % 3)
          0: u_mem.fail_next_read(address, 1 + int'($urandom % 2));
          1: u_mem.fail_next_write(address, 1 + int'($urandom % 3));
          default: u_mem.read_delay[address>>6] = 500 + int'($urandom % 2500);
        endcase
      end
      send_frame(angles, lines, 0, 120, 1'($urandom), int'($urandom % 30), 1'($urandom));
      since_drain++;
      if (since_drain >= 2 + int'($urandom % 3)) begin
        drain();
        check("random");
        consume();
        since_drain = 0;
      end
    end
    drain();
    check("random");
    consume();
    u_mem.cancel_injection();
    u_mem.latency = 167;
    u_mem.ready_percent = 50;
  endtask

  // Full stream rate with three angles and no idle cycles. The rate target
  // applies at eight lines, and other line counts are only reported.
  task automatic test_rate(int lines, int samples);
    longint start = cycle;
    longint words = words_sent;
    real rate;
    send_frame(3, lines, samples, samples, 1'b1, 0, 1'b0);
    rate = real'(words_sent - words) / real'(cycle - start);
    drain();
    check($sformatf("rate_%0d_lines", lines));
    consume();
    $display("rate at %0d lines: %0.3f words per cycle over %0d words", lines, rate,
             words_sent - words);
    if (lines == 8 && rate < 0.96) begin
      $fatal(1, "stream rate %0.3f below 0.96 words per cycle", rate);
    end
  endtask

  task automatic test_reset(int delay);
    abort = 1'b0;
    fork
      send_frame(3, 8, 100, 200, 1'b0, 0, 1'b0);
      begin
        repeat (delay) @(negedge clk);
        abort = 1'b1;
      end
    join
    rst_n = 1'b0;
    strm.valid = 1'b0;
    repeat (4) @(negedge clk);
    model_reset();
    abort = 1'b0;

    // the first event is offered in the first cycle after reset
    rst_n = 1'b1;
    new_event(4, 20, 80, 0, 2, 1'b1, 1'b1, 1'b0);
    ev_gap = 0;
    send_event();
    new_event(4, 20, 80, 1, 2, 1'b1, 1'b0, 1'b1);
    send_event();
    drain();
    check("reset");
    consume();
  endtask

  // Resets of 1 to 8 cycles at seed-drawn points of a compounding frame, each
  // where one kind of transfer is pending, with the slave's readies held high
  // or low from shortly before the reset.
  typedef enum int {
    PENDING_READ_ADDRESS,
    PENDING_WRITE_ADDRESS,
    PENDING_WRITE_DATA,
    PENDING_READ_DATA,
    PENDING_WRITE_RESPONSE,
    PENDING_NONE
  } pending_e;

  function automatic bit pending_now(pending_e kind);
    case (kind)
      PENDING_READ_ADDRESS: return axi.arvalid;
      PENDING_WRITE_ADDRESS: return axi.awvalid;
      PENDING_WRITE_DATA: return axi.wvalid;
      PENDING_READ_DATA: return axi.rvalid;
      PENDING_WRITE_RESPONSE: return axi.bvalid;
      default: return 1'b1;
    endcase
  endfunction

  task automatic test_reset_pending(int cases);
    int read_address_ready[2] = '{0, 0};
    int write_address_ready[2] = '{0, 0};
    int write_data_ready[2] = '{0, 0};
    int stream_offered = 0;
    int read_data = 0;
    int write_responses = 0;
    int missed = 0;

    for (int r = 0; r < cases; r++) begin
      pending_e kind = pending_e'(r % 6);
      bit ready_high = (r / 6) % 2 == 0;
      int delay = 50 + int'($urandom % 2500);
      int length = 1 + int'($urandom % 8);
      bit found;
      bit ar_pending;
      bit aw_pending;
      bit w_pending;
      bit strm_pending;
      int violations = reset_violations;

      u_mem.latency = 40 + int'($urandom % 160);
      u_mem.ready_percent = 50;
      abort = 1'b0;
      fork
        send_frame(3, 8, 80, 160, 1'($urandom), 0, 1'b0);
        begin
          repeat (delay) @(negedge clk);
          u_mem.ready_percent = ready_high ? 100 : 0;
          found = 1'b0;
          for (int waited = 0; waited < 3000; waited++) begin
            @(negedge clk);
            #0.1;
            found = pending_now(kind);
            if (found) break;
          end
          if (!found) missed++;
          ar_pending = axi.arvalid;
          aw_pending = axi.awvalid;
          w_pending = axi.wvalid;
          strm_pending = strm.valid && strm.ready;

          // The slave model drives its outputs on the falling edge, and the
          // reset is driven just after it. The slave then serves the first
          // reset cycle as a slave with its own synchronous reset would.
          rst_n = 1'b0;
          abort = 1'b1;
          repeat (length) @(negedge clk);
          #0.1;
          rst_n = 1'b1;
        end
      join
      strm.valid = 1'b0;

      // what the first reset cycle offered to the slave
      if (ar_pending) read_address_ready[first_arready]++;
      if (aw_pending) write_address_ready[first_awready]++;
      if (w_pending) write_data_ready[first_wready]++;
      if (strm_pending) stream_offered++;
      if (first_rvalid) read_data++;
      if (first_bvalid) write_responses++;
      if (reset_violations != violations) begin
        $fatal(1, "reset_pending %0d: %0d of %0d reset cycles with a valid or ready high", r,
               reset_violations - violations, length);
      end

      // the first event is offered in the first cycle after reset
      model_reset();
      abort = 1'b0;
      u_mem.ready_percent = 50;
      new_event(4, 20, 80, 0, 2, 1'($urandom), 1'b1, 1'b0);
      ev_gap = 0;
      send_event();
      new_event(4, 20, 80, 1, 2, ev_iq, 1'b0, 1'b1);
      send_event();
      drain();
      check($sformatf("reset_pending_%0d", r));
      consume();
    end
    u_mem.latency = 167;

    $display("reset_pending: %0d resets, first cycle pending with the slave ready low and high:",
             cases);
    $display("  read address %0d %0d, write address %0d %0d, write data %0d %0d",
             read_address_ready[0], read_address_ready[1], write_address_ready[0],
             write_address_ready[1], write_data_ready[0], write_data_ready[1]);
    $display("  stream word %0d, read data %0d, write response %0d, no pending transfer found %0d",
             stream_offered, read_data, write_responses, missed);
    if (read_address_ready[0] == 0 || read_address_ready[1] == 0 || write_address_ready[0] == 0 ||
        write_address_ready[1] == 0 || write_data_ready[0] == 0 || write_data_ready[1] == 0 ||
        read_data == 0 || write_responses == 0) begin
      $fatal(1, "reset_pending: a kind of pending transfer was never met in a first reset cycle");
    end
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    $display("seed %0d", seed);

    cycle = 0;
    rst_n = 1'b0;
    abort = 1'b0;
    words_sent = 0;
    checks_run = 0;
    reset_cycle = 0;
    reset_cycles_checked = 0;
    reset_violations = 0;
    trigger_counter = 0;
    m_frame_next = 0;
    strm.valid = 1'b0;
    strm.data = '0;
    ctl.glb = '0;
    ctl.glb.enable = 1'b1;
    ctl.glb.fb_base = AXI_ADDR_W'(FB_BASE);
    ctl.glb.fb_slot_stride = 32'(SLOT_STRIDE);
    ctl.glb.fb_line_stride = 24'(LINE_STRIDE);
    ctl.glb.fb_slots = 6'(RING);
    ctl.glb.desc_base = AXI_ADDR_W'(DESC_BASE);
    ctl.glb.desc_read_index = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      ctl.ctx_cfg[c] = '0;
      ctl.ctx_run[c] = '0;
    end
    u_mem.fence_low  = DESC_BASE;
    u_mem.fence_high = DESC_BASE + 64 * RING;
    model_reset();
    repeat (5) @(negedge clk);
    rst_n = 1'b1;

    test_rf_direct();
    test_iq_compound();
    test_hazard();
    test_hazard_newest();
    test_w_after_aw();
    test_errors();
    test_header_hazard();
    test_short_lines();
    test_held_responses();
    test_write_errors();
    test_ring_full();
    test_skipped();
    test_random(40);
    test_rate(8, 400);
    test_rate(MAX_LINES, 200);
    test_reset(300 + int'($urandom % 2000));
    test_reset_pending(24);
    test_random(10);

    if (checks_run < 15) $fatal(1, "only %0d checks ran", checks_run);
    if (reset_violations != 0) begin
      $fatal(1, "%0d cycles with a valid or ready high in reset", reset_violations);
    end
    $display("reset cycles checked: %0d", reset_cycles_checked);
    $display("max outstanding: %0d reads, %0d writes", u_mem.max_reads_out, u_mem.max_writes_out);
    $display("TEST PASSED");
    $finish;
  end

endmodule
