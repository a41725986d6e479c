module hbf_tb_engine;

  import hbf_pkg::*;
  import hbf_tb_table_pkg::*;
  import hbf_geom_pkg::*;
  import hbf_lane_ref_pkg::*;

`ifdef HBF_TB_ENGINE
  localparam int unsigned ENGINE = `HBF_TB_ENGINE % ENGINES;
`else
  localparam int unsigned ENGINE = 1 % ENGINES;
`endif
  localparam int unsigned EVENTS = 5;
  localparam int unsigned ROW_CYCLES = 40;
  localparam int unsigned EDGE_ROW_CYCLES = 80;
  localparam int unsigned WATCHDOG = 400000;
  localparam int unsigned NEVER = 32'h7fff_ffff;
  localparam int unsigned CREDIT_W = $clog2(SUM_CREDITS + 1);
  localparam int unsigned RESET_AFTER = 8000;
  localparam int unsigned END_BATCH = 7;
  localparam int unsigned GEOMETRY_SAMPLES = 100;
  localparam int unsigned GEOMETRY_SPACING = 403;
  localparam int unsigned EDGE_SAMPLES = 200;
  localparam int unsigned EDGE_FIRST_INSIDE = 65;
  localparam int unsigned EDGE_SPACING = 200;
  localparam int unsigned SETTLED_CYCLES = 64;

  logic clk;
  logic rst_n;

  hbf_sched_if sched_bus ();
  hbf_ctl_if ctl_bus ();
  hbf_seed_if seed_bus ();
  hbf_ring_if #(.N(1)) ring_bus ();
  hbf_prod_if #(.N(1)) prod_bus ();

  ctx_t eng_ctx;
  logic eng_busy;
  logic [BLOCK_W-1:0] loaded_block[SLOTS];

  hbf_timebase u_timebase (
      .clk  (clk),
      .rst_n(rst_n),
      .sched(sched_bus.timebase)
  );

  hbf_engine #(
      .ENGINE_INDEX(ENGINE)
  ) dut (
      .clk         (clk),
      .rst_n       (rst_n),
      .sched       (sched_bus.engine),
      .ctl         (ctl_bus.engine),
      .seed        (seed_bus.engine),
      .ring        (ring_bus.requester),
      .prod        (prod_bus.engine),
      .eng_ctx     (eng_ctx),
      .eng_busy    (eng_busy),
      .loaded_block(loaded_block)
  );

  initial clk = 1'b0;
  always #1 clk = ~clk;

  // events and tables
  typedef struct {
    int ctx;
    int lines;
    int samples;
    int interp_set;
    bit skipped;
    int base;
    int end_row;
    bit end_known;
    int slots;
    int setup_slots;
    line_setup_t setup[SLOTS];
    int end_depth[SLOTS];
  } event_t;

  event_t events[EVENTS];
  int window[256];
  int coef[2][17][8];
  int row;
  int cycles;
  bit abort;
  bit late_set1;
  bit set1_loaded;
  bit early_skip_setup;
  bit zero_edge;
  int row_cycles;

  function automatic int ring_sample(input int row_index, input int channel);
    int unsigned hash;
    hash = (row_index * 32'd2654435761) ^ (channel * 32'd40503) ^ 32'h5bd1e995;
    hash = hash ^ (hash >> 15);
    hash = hash * 32'd2246822519;
    hash = hash ^ (hash >> 13);
    return int'($signed(14'(hash)));
  endfunction

  // a few windows are reported overwritten, chosen by a hash of row and channel
  function automatic bit overwritten(input int first_row, input int channel);
    return (ring_sample(first_row, channel + 1000) & 255) == 7;
  endfunction

  function automatic int lane_weight(input line_setup_t setup, input int channel, input int depth);
    if (!lane_dir_ok(channel, depth)) return 0;
    return apod_weight(
        longint'(setup.ap_center0),
        longint'(setup.ap_center_step),
        longint'(setup.ap_half_step),
        longint'(depth),
        128,
        channel,
        window
    );
  endfunction

  // largest window end (I + 5) over the weighted lanes of one line-sample
  function automatic int sample_end(input line_setup_t setup, input int depth);
    int best;
    best = -NEVER;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (lane_weight(setup, channel, depth) != 0) begin
        int index;
        index = lane_delay(setup, channel, depth) >>> 4;
        if (index + 5 > best) best = index + 5;
      end
    end
    return best;
  endfunction

  // largest window end over every lane inside the aperture, whatever its
  // weight and directivity
  function automatic int inside_end(input line_setup_t setup, input int depth);
    int best;
    best = -NEVER;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (apod_inside(
              longint'(setup.ap_center0),
              longint'(setup.ap_center_step),
              longint'(setup.ap_half_step),
              longint'(depth),
              128,
              channel
          )) begin
        int index;
        index = lane_delay(setup, channel, depth) >>> 4;
        if (index + 5 > best) best = index + 5;
      end
    end
    return best;
  endfunction

  function automatic int slots_of(input int lines);
    int count;
    count = 0;
    for (int l = 0; l < lines; l++) begin
      if (l % ENGINES == ENGINE && count < SLOTS) count++;
    end
    return count;
  endfunction

  task automatic make_line(inout event_t ev, input int slot, input int delay, input int centre);
    ev.setup[slot] = '0;
    ev.setup[slot].diff2 = DIFF2_W'(16 * delay);
    ev.setup[slot].ap_center0 = 24'(centre * 65536 + ((slot % 2) ? 32768 : 0));
    ev.setup[slot].ap_center_step = 24'(slot * 97 - 60);
    ev.setup[slot].ap_half_step = 24'(335544);
    ev.setup[slot].entry_step = 8'd4;
    if (slot == 2) begin
      ev.setup[slot].focal_sample = 15'd120;
      ev.setup[slot].focal_jump   = DELAY_W'(14);
    end
    ev.setup[slot].first_bound = DELAY_W'(first_bound(ev.setup[slot]));
  endtask

  // first sample bound over the elements within 1.5 elements of the centre,
  // whatever their weight, with the centre clamped to the channels
  function automatic int first_bound(input line_setup_t setup);
    int best;
    longint centre;
    best   = 0;
    centre = longint'(setup.ap_center0);
    if (centre < 0) centre = 0;
    if (centre > longint'(CHANNELS - 1) * 65536) centre = longint'(CHANNELS - 1) * 65536;
    for (int channel = 0; channel < CHANNELS; channel++) begin
      longint offset;
      offset = longint'(channel) * 65536 - centre;
      if (offset <= 3 * 32768 && offset >= -3 * 32768) begin
        int value;
        value = (lane_delay(setup, channel, 0) >>> 4) + 5;
        if (value > best) best = value;
      end
    end
    return best;
  endfunction

  // The convex line whose directivity edge sweeps several elements per depth
  // step near depth 39 (128 elements, pitch 2,400, radius 480,000, plane wave
  // at 0 degrees, 40 MS/s, line_pos0 16,256, steer 2,564, f-number code 16,
  // dir_cos 0), in every event.
  task automatic plan_geometry(input int origin);
    line_setup_t setup;
    longint diff2;
    int first_bound;
    int focal_sample;
    int focal_jump;
    int entry;
    int center0;
    int center_step;
    int half_step;
    hbf_ref_probe(int'(PROBE_CONVEX), 128, 2400, 480000);
    for (int e = 0; e < 128; e++) begin
      real phi;
      phi = (real'(e) - 63.5) * 2400.0 / 480000.0;
      hbf_ref_element(e, int'($rtoi($floor(480000.0 * $sin(phi) + 0.5))),
                      int'($rtoi($floor(480000.0 * $cos(phi) - 480000.0 + 0.5))),
                      int'($rtoi($floor(32767.0 * $sin(phi) + 0.5))),
                      int'($rtoi($floor(32767.0 * $cos(phi) + 0.5))));
    end
    hbf_ref_event(int'(TX_PLANE), ENGINE + 1, GEOMETRY_SAMPLES, 40000, 1540, 16256, 0, 2564, 0, 0,
                  0, 0, 0, 0, 16, 0);
    geometry_line = ENGINE;
    hbf_ref_setup(ENGINE, diff2, first_bound, focal_sample, focal_jump, entry, center0,
                  center_step, half_step);
    setup = '0;
    setup.diff2 = DIFF2_W'(diff2);
    setup.first_bound = DELAY_W'(first_bound);
    setup.focal_sample = depth_t'(focal_sample);
    setup.focal_jump = DELAY_W'(focal_jump);
    setup.entry_step = 8'(entry);
    setup.ap_center0 = 24'(center0);
    setup.ap_center_step = 24'(center_step);
    setup.ap_half_step = 24'(half_step);
    for (int k = 0; k < EVENTS; k++) begin
      events[k].ctx = k % CONTEXTS;
      events[k].lines = ENGINE + 1;
      events[k].samples = GEOMETRY_SAMPLES;
      events[k].interp_set = 0;
      events[k].skipped = 1'b0;
      events[k].base = origin + k * GEOMETRY_SPACING;
      events[k].end_row = 0;
      events[k].end_known = 1'b0;
      events[k].slots = 1;
      events[k].setup_slots = 1;
      for (int s = 0; s < SLOTS; s++) begin
        events[k].setup[s] = (s == 0) ? setup : '0;
        events[k].end_depth[s] = NEVER;
      end
    end
  endtask

  // A line whose aperture centre lies 63.5 elements beyond element 0. From
  // depth 65 on, where the half-width reaches its limit of 64 elements, its
  // only lane is element 0 on the aperture edge, where the window table
  // holds zero.
  task automatic plan_zero_edge(input int origin);
    line_setup_t setup;
    setup = '0;
    setup.diff2 = DIFF2_W'(16 * 40);
    setup.ap_center0 = -24'(127 * 32768);
    setup.ap_half_step = 24'(16609443);
    setup.entry_step = 8'd4;
    setup.first_bound = DELAY_W'(first_bound(setup));
    for (int k = 0; k < EVENTS; k++) begin
      events[k].ctx = k % CONTEXTS;
      events[k].lines = ENGINE + 1;
      events[k].samples = EDGE_SAMPLES;
      events[k].interp_set = 0;
      events[k].skipped = 1'b0;
      events[k].base = origin + k * EDGE_SPACING;
      events[k].end_row = 0;
      events[k].end_known = 1'b0;
      events[k].slots = 1;
      events[k].setup_slots = 1;
      for (int s = 0; s < SLOTS; s++) begin
        events[k].setup[s] = (s == 0) ? setup : '0;
        events[k].end_depth[s] = NEVER;
      end
    end
  endtask

  task automatic plan_events(input int origin);
    int tight;
    if (geometry) begin
      plan_geometry(origin);
      return;
    end
    if (zero_edge) begin
      plan_zero_edge(origin);
      return;
    end
    events[0].ctx = 0;
    events[0].lines = 20;
    events[0].samples = 300;
    events[1].ctx = 1;
    events[1].lines = 12;
    events[1].samples = 400;
    events[2].ctx = 2;
    events[2].lines = 16;
    events[2].samples = 50;
    events[2].skipped = 1'b1;
    events[3].ctx = 3;
    events[3].lines = 1;
    events[3].samples = 50;
    events[4].ctx = 0;
    events[4].lines = 9;
    events[4].samples = 100;
    for (int k = 0; k < EVENTS; k++) begin
      events[k].interp_set = (k == 4 || (k == 1 && !late_set1)) ? 1 : 0;
      events[k].slots = events[k].skipped ? 0 : slots_of(events[k].lines);
      events[k].setup_slots = (events[k].skipped && !early_skip_setup) ? 0
          : slots_of(events[k].lines);
      for (int s = 0; s < SLOTS; s++) begin
        events[k].end_depth[s] = NEVER;
        events[k].setup[s] = '0;
      end
      for (int s = 0; s < events[k].setup_slots; s++) begin
        make_line(events[k], s, 40 + 17 * s + 5 * k, 30 + 14 * s + 3 * k);
      end
    end

    // event 0 ends just past the windows of its apertures
    events[0].base = origin;
    tight = 0;
    for (int s = 0; s < events[0].slots; s++) begin
      for (int n = 0; n < events[0].samples; n++) begin
        int value;
        value = sample_end(events[0].setup[s], n);
        if (value > tight) tight = value;
      end
    end
    events[0].end_row = events[0].base + tight;
    events[0].end_known = 1'b1;

    // event 1 is cut near depth 200 of its first line
    events[1].base = events[0].end_row;
    events[1].end_row = events[1].base + sample_end(events[1].setup[0], 200);
    events[1].end_known = 1'b1;
    events[2].base = events[1].end_row;
    events[3].base = events[1].end_row;
    events[4].base = events[3].base + 60;

    // the skipped event had its setups before it was skipped, and event 4
    // finds its rows written, so the engine reaches event 4 in buffer 0 while
    // the release of the skipped event's buffer is still on its way
    if (early_skip_setup) events[4].base = events[3].base - 100;

    // predicted data ends
    for (int k = 0; k < EVENTS; k++) begin
      if (!events[k].end_known) continue;
      for (int s = 0; s < events[k].slots; s++) begin
        for (int n = 0; n < events[k].samples && events[k].end_depth[s] == NEVER; n++) begin
          if (events[k].base + sample_end(events[k].setup[s], n) - 1 >= events[k].end_row) begin
            events[k].end_depth[s] = n;
          end
        end
      end
    end
    if (events[0].end_depth[0] != NEVER || events[1].end_depth[0] == NEVER) begin
      $fatal(1, "event plan does not test the data end");
    end
  endtask

  task automatic load_tables();
    for (int i = 0; i < 256; i++) begin
      window[i] = (i < 6 || i > 249) ? 0 : $urandom_range(1, 65535);
      write_table(ctl_bus, clk, TBL_WINDOW, i, 32'(window[i]));
    end
    load_set(0);
    if (!late_set1) load_set(1);
    set1_loaded = !late_set1;
    write_table(ctl_bus, clk, TBL_PROBE, 1, 32'd128);
  endtask

  task automatic load_set(input int k);
    for (int p = 0; p < 17; p++) begin
      for (int t = 0; t < 8; t++) begin
        coef[k][p][t] = $urandom_range(0, 4095) - 2048 + ((t == 3) ? 16384 - 1024 * p : 0) +
            ((t == 4) ? 1024 * p : 0);
        write_table(ctl_bus, clk, TBL_INTERP, k * INTERP_SET_STRIDE + p * 8 + t,
                    32'(coef[k][p][t] & 16'hffff));
      end
    end
  endtask

  // rows arrive at a fixed rate
  always @(posedge clk) begin
    cycles <= cycles + 1;
    if (cycles > WATCHDOG) $fatal(1, "watchdog expired at row %0d", row);
    if (rst_n && cycles % row_cycles == 0) row <= row + 1;
  end

  assign ring_bus.committed_row = row_t'(row);

  // ring responder
  typedef struct {
    logic valid[LANES];
    sample_t data[LANES][TAPS];
    ring_status_e status[LANES];
  } response_t;

  response_t response_pipe[RING_RSP_LAT];
  int requests;
  int overwrites;
  int blocked;

  always @(posedge clk) begin
    response_t next;
    for (int l = 0; l < LANES; l++) begin
      next.valid[l]  = 1'b0;
      next.status[l] = RING_OK;
      for (int t = 0; t < TAPS; t++) next.data[l][t] = '0;
    end
    if (rst_n && ring_bus.req_valid[0]) begin
      int group;
      group = (int'(sched_bus.ring_k) + ENGINE) % GROUPS;
      if (!sched_bus.ring_read) $fatal(1, "request in a ring write cycle");
      for (int l = 0; l < LANES; l++) begin
        if (ring_bus.req_enable[0][l]) begin
          row_t first;
          first = ring_bus.req_row[0][l];
          requests++;
          next.valid[l] = 1'b1;
          if (ring_bus.req_limit_valid[0] && row_diff(first + 7, ring_bus.req_limit[0]) >= 0) begin
            next.status[l] = RING_DATA_END;
            blocked++;
          end else if (row_diff(first + 8, row_t'(row)) > 0) begin
            next.status[l] = RING_UNWRITTEN;
          end else if (overwritten(int'(first), group * LANES + l)) begin
            next.status[l] = RING_OVERWRITTEN;
            overwrites++;
          end else begin
            for (int t = 0; t < TAPS; t++) begin
              next.data[l][t] = sample_t'(ring_sample(int'(first) + t, group * LANES + l));
            end
          end
        end
      end
    end
    response_pipe[0] <= next;
    for (int d = 1; d < RING_RSP_LAT; d++) response_pipe[d] <= response_pipe[d-1];
  end

  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      ring_bus.rsp_valid[0][l]  = response_pipe[RING_RSP_LAT-1].valid[l];
      ring_bus.rsp_status[0][l] = response_pipe[RING_RSP_LAT-1].status[l];
      for (int t = 0; t < TAPS; t++)
      ring_bus.rsp_data[0][l][t] = response_pipe[RING_RSP_LAT-1].data[l][t];
    end
  end

  // Context run state, as the control unit would drive it. The data end is
  // known at the next trigger, while the rows before it can still wait for
  // their batch, so end_valid comes END_BATCH rows before the end row is
  // committed.
  int release_count;
  int lines_done[EVENTS];
  bit event_left[EVENTS];
  bit event_freed[EVENTS];
  int event_of_ctx[CONTEXTS];

  task automatic allocate(input int k);
    event_cfg_t cfg;
    cfg = '0;
    cfg.lines = 6'(events[k].lines);
    cfg.samples = DEPTH_W'(events[k].samples);
    cfg.interp_set = INTERP_SET_W'(events[k].interp_set);
    ctl_bus.ctx_cfg[events[k].ctx] = cfg;
    ctl_bus.ctx_run[events[k].ctx] = '0;
    ctl_bus.ctx_run[events[k].ctx].skipped = events[k].skipped;
    ctl_bus.ctx_allocated[events[k].ctx] = 1'b1;
    event_of_ctx[events[k].ctx] = k;
  endtask

  always @(negedge clk) begin
    if (rst_n) begin
      for (int c = 0; c < CONTEXTS; c++) begin
        int k;
        k = event_of_ctx[c];
        if (!ctl_bus.ctx_allocated[c] || k < 0) continue;
        if (!events[k].skipped && row >= events[k].base && !ctl_bus.ctx_run[c].triggered) begin
          ctl_bus.ctx_run[c].triggered = 1'b1;
          ctl_bus.ctx_run[c].base = row_t'(events[k].base);
        end
        if (events[k].end_known && row + END_BATCH >= events[k].end_row) begin
          ctl_bus.ctx_run[c].end_valid = 1'b1;
          ctl_bus.ctx_run[c].end_row   = row_t'(events[k].end_row);
        end
      end
    end
  end

  // line setup delivery into free seed buffers
  bit buffer_busy[2];

  always @(posedge clk) begin
    if (dut.dly_bus.release_valid) begin
      buffer_busy[dut.dly_bus.release_buf] = 1'b0;
      release_count++;
    end
  end

  task automatic deliver_setups();
    for (int k = 0; k < EVENTS; k++) begin
      int buffer;
      buffer = events[k].ctx % 2;
      while (buffer_busy[buffer] && !abort) @(posedge clk);
      if (abort) return;
      buffer_busy[buffer] = 1'b1;
      repeat ($urandom_range(5, 40)) @(posedge clk);
      for (int s = 0; s < events[k].setup_slots; s++) begin
        @(negedge clk);
        seed_bus.setup_valid = 1'b1;
        seed_bus.setup_engine = ENGINE_W'(ENGINE);
        seed_bus.setup_buf = 1'(buffer);
        seed_bus.setup_slot = SLOT_W'(s);
        seed_bus.setup = events[k].setup[s];
        @(negedge clk);
        seed_bus.setup_valid = 1'b0;
      end
    end
  endtask

  // frames: order, tags and every lane product
  int current_event;
  int next_depth;
  int next_slot;
  bit line_over[SLOTS];
  int frame_cycle;
  int frames;
  int tag_frames;
  int products;
  int nonzero;
  ctx_t frame_ctx;
  logic [SLOT_W-1:0] frame_slot;
  depth_t frame_depth;
  int credit_due[$];
  bit stall;

  function automatic bit event_has_lines(input int k);
    return events[k].slots > 0;
  endfunction

  task automatic expect_next(output int k, output int slot, output int depth);
    while (current_event < EVENTS && !event_has_lines(current_event)) current_event++;
    k = current_event;
    slot = -1;
    depth = next_depth;
    if (k >= EVENTS) return;
    for (int s = next_slot; s < events[k].slots; s++) begin
      if (!line_over[s]) begin
        slot = s;
        return;
      end
    end
    depth = next_depth + 1;
    for (int s = 0; s < events[k].slots; s++) begin
      if (!line_over[s]) begin
        slot = s;
        return;
      end
    end
  endtask

  function automatic int expected_product(input int k, input int slot, input int depth,
                                          input int group, input int lane);
    int channel;
    int weight;
    int delay;
    int index;
    int frac;
    int data[8];
    channel = group * LANES + lane;
    weight  = lane_weight(events[k].setup[slot], channel, depth);
    if (weight == 0) return 0;
    delay = lane_delay(events[k].setup[slot], channel, depth);
    index = delay >>> 4;
    if (overwritten(events[k].base + index - 3, channel)) return 0;
    for (int t = 0; t < 8; t++) data[t] = ring_sample(events[k].base + index - 3 + t, channel);
    frac = (delay & 15) * 8 + lane_subphase(channel, depth);
    return interp(coef, events[k].interp_set, frac, data) * weight;
  endfunction

  // a weighted window of the frame that the responder reports as overwritten
  function automatic bit frame_overrun(input int k, input int slot, input int depth);
    for (int channel = 0; channel < CHANNELS; channel++) begin
      if (lane_weight(events[k].setup[slot], channel, depth) != 0) begin
        int first;
        first = events[k].base + (lane_delay(events[k].setup[slot], channel, depth) >>> 4) - 3;
        if (overwritten(first, channel)) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  always @(negedge clk) begin
    if (rst_n && prod_bus.valid[0]) begin
      int k;
      int slot;
      int depth;
      int group;
      bit data_end;
      if (frame_cycle == 0) begin
        if (!prod_bus.first[0]) $fatal(1, "frame without first");
        expect_next(k, slot, depth);
        if (k >= EVENTS) $fatal(1, "frame after the last event");
        if (int'(prod_bus.ctx[0]) != events[k].ctx || int'(prod_bus.slot[0]) != slot
            || int'(prod_bus.depth[0]) != depth) begin
          $fatal(1, "frame ctx %0d slot %0d depth %0d, expected ctx %0d slot %0d depth %0d",
                 prod_bus.ctx[0], prod_bus.slot[0], prod_bus.depth[0], events[k].ctx, slot, depth);
        end
        frame_ctx   = prod_bus.ctx[0];
        frame_slot  = prod_bus.slot[0];
        frame_depth = prod_bus.depth[0];
      end else begin
        if (prod_bus.first[0]) $fatal(1, "first inside a frame");
        if (prod_bus.ctx[0] != frame_ctx || prod_bus.slot[0] != frame_slot
            || prod_bus.depth[0] != frame_depth) begin
          $fatal(1, "tags changed inside a frame");
        end
      end
      k = current_event;
      slot = int'(frame_slot);
      depth = int'(frame_depth);
      data_end = (depth == events[k].end_depth[slot]);
      if (prod_bus.tag_only[0] !== data_end) begin
        $fatal(1, "event %0d slot %0d depth %0d: tag_only %0b, expected %0b", k, slot, depth,
               prod_bus.tag_only[0], data_end);
      end
      if (prod_bus.line_end[0] !== (data_end || depth == events[k].samples - 1)) begin
        $fatal(1, "event %0d slot %0d depth %0d: wrong line_end", k, slot, depth);
      end
      if (prod_bus.flags[0] != {2'b00, frame_overrun(k, slot, depth), data_end, data_end}) begin
        $fatal(1, "event %0d slot %0d depth %0d: flags %b", k, slot, depth, prod_bus.flags[0]);
      end
      group = (frame_cycle + ENGINE) % GROUPS;
      for (int l = 0; l < LANES; l++) begin
        int want;
        want = data_end ? 0 : expected_product(k, slot, depth, group, l);
        if (int'(prod_bus.lane[0][l]) != want) begin
          $fatal(1, "event %0d slot %0d depth %0d group %0d lane %0d: got %0d, expected %0d", k,
                 slot, depth, group, l, prod_bus.lane[0][l], want);
        end
        products++;
        if (want != 0) nonzero++;
      end
      frame_cycle++;
      if (frame_cycle == GROUPS) begin
        if (!prod_bus.last[0]) $fatal(1, "frame without last");
        frame_cycle = 0;
        frames++;
        if (data_end) tag_frames++;
        credit_due.push_back(cycles + (stall ? 400 : $urandom_range(1, 8)));
        next_slot  = slot + 1;
        next_depth = depth;
        if (prod_bus.line_end[0]) begin
          line_over[slot] = 1'b1;
          lines_done[k]++;
          if (lines_done[k] == events[k].slots) begin
            current_event++;
            next_slot  = 0;
            next_depth = 0;
            for (int s = 0; s < SLOTS; s++) line_over[s] = 1'b0;
          end
        end
      end else if (prod_bus.last[0]) begin
        $fatal(1, "last inside a frame");
      end
    end else if (rst_n && frame_cycle != 0) begin
      $fatal(1, "frame broken off");
    end
  end

  // Credits come back late, with occasional long stalls. The stalls keep
  // clear of the data end of event 1, so that the engine meets that end at
  // the front edge of the ring.
  always @(negedge clk) begin
    prod_bus.credit[0] = 1'b0;
    if (rst_n) begin
      stall = ((cycles / 3000) % 4 == 1);
      if (credit_due.size() > 0 && credit_due[0] <= cycles) begin
        void'(credit_due.pop_front());
        prod_bus.credit[0] = 1'b1;
      end
    end
  end

  // In the convex pass every frame starts with a readiness bound at or past
  // the largest window end of its weighted lanes. The engine lets four cycles
  // pass after a start, so the target at a start belongs to the started frame.
  int bounds_checked;
  int bound_lead;

  always @(posedge clk) begin
    if (geometry && rst_n && dut.u_seq.start && dut.u_seq.next_depth != '0) begin
      int bound;
      int window_end;
      bound = int'(row_diff(dut.u_seq.target_3, row_t'(events[current_event].base)));
      window_end = sample_end(events[current_event].setup[0], int'(dut.u_seq.next_depth));
      if (window_end > bound) begin
        $fatal(1, "event %0d depth %0d: readiness bound %0d short of window end %0d",
               current_event, dut.u_seq.next_depth, bound, window_end);
      end
      if (window_end != -int'(NEVER) && bound - window_end > bound_lead) begin
        bound_lead = bound - window_end;
      end
      bounds_checked++;
    end
  end

  // any lane inside the aperture at a depth below n
  function automatic bit inside_before(input line_setup_t setup, input int n);
    for (int depth = 0; depth < n; depth++) begin
      if (inside_end(setup, depth) != -int'(NEVER)) return 1'b1;
    end
    return 1'b0;
  endfunction

  // In the zero-edge pass a frame that starts long after the frame before it
  // finds that frame's delays and weights complete, so R_n = A_n = n - 1 and
  // its bound is exactly the window end of the lanes inside the aperture at
  // n - 1 plus 3 + entry_step. Before any lane has been inside the aperture,
  // R_end is still first_bound with R_n = 0, so the bound is exactly
  // first_bound + n + 2 + entry_step.
  int edge_checked;
  int edge_zero_checked;
  int edge_open_checked;
  int edge_last_start;

  always @(posedge clk) begin
    if (zero_edge && rst_n && dut.u_seq.start) begin
      int k;
      int n;
      int bound;
      int previous_end;
      k = event_of_ctx[eng_ctx];
      n = int'(dut.u_seq.next_depth);
      bound = int'(row_diff(dut.u_seq.target_3, row_t'(events[k].base)));
      if (n > 0) begin
        previous_end = inside_end(events[k].setup[0], n - 1);
        if (sample_end(events[k].setup[0], n) > bound) begin
          $fatal(1, "event %0d depth %0d: readiness bound %0d short of window end %0d", k, n,
                 bound, sample_end(events[k].setup[0], n));
        end
        if (cycles - edge_last_start >= SETTLED_CYCLES && previous_end != -int'(NEVER)) begin
          if (bound != previous_end + 3 + int'(events[k].setup[0].entry_step)) begin
            $fatal(1, "event %0d depth %0d: readiness bound %0d, expected %0d", k, n, bound,
                   previous_end + 3 + int'(events[k].setup[0].entry_step));
          end
          edge_checked++;
          if (sample_end(events[k].setup[0], n - 1) == -int'(NEVER)) edge_zero_checked++;
        end else if (cycles - edge_last_start >= SETTLED_CYCLES
                     && !inside_before(events[k].setup[0], n)) begin
          int expected;
          expected = first_bound(events[k].setup[0]) + n + 2 + int'(events[k].setup[0].entry_step);
          if (bound != expected) begin
            $fatal(1, "event %0d depth %0d: readiness bound %0d before any lane, expected %0d", k,
                   n, bound, expected);
          end
          edge_open_checked++;
        end
      end
      edge_last_start = cycles;
    end
  end

  // first frame of a pass, for the credit loop
  int first_start;
  int first_product;

  always @(posedge clk) begin
    if (rst_n && dut.u_seq.start && first_start < 0) first_start = cycles;
    if (rst_n && prod_bus.valid[0] && prod_bus.first[0] && first_product < 0)
      first_product = cycles;
  end

  // free contexts once their lines are out and the engine has left them
  ctx_t last_eng_ctx;

  always @(posedge clk) begin
    if (rst_n && eng_ctx != last_eng_ctx) begin
      event_left[event_of_ctx[last_eng_ctx]] = 1'b1;
    end
    last_eng_ctx <= eng_ctx;
  end

  task automatic free_contexts();
    int freed;
    freed = 0;
    while (freed < EVENTS && !abort) begin
      @(negedge clk);
      for (int k = 0; k < EVENTS; k++) begin
        if (!event_freed[k] && event_left[k] && lines_done[k] == events[k].slots
            && event_of_ctx[events[k].ctx] == k) begin
          repeat (10) @(negedge clk);
          ctl_bus.ctx_allocated[events[k].ctx] = 1'b0;
          ctl_bus.ctx_run[events[k].ctx] = '0;
          event_freed[k] = 1'b1;
          freed++;
          if (k + CONTEXTS < EVENTS) begin
            @(negedge clk);
            if (events[k+CONTEXTS].interp_set == 1) wait (set1_loaded);
            allocate(k + CONTEXTS);
          end
        end
      end
    end
  endtask

  task automatic init_state();
    requests = 0;
    blocked = 0;
    overwrites = 0;
    release_count = 0;
    current_event = 0;
    next_depth = 0;
    next_slot = 0;
    frame_cycle = 0;
    stall = 1'b0;
    abort = 1'b0;
    first_start = -1;
    first_product = -1;
    credit_due.delete();
    buffer_busy = '{1'b0, 1'b0};
    for (int s = 0; s < SLOTS; s++) line_over[s] = 1'b0;
    for (int k = 0; k < EVENTS; k++) begin
      lines_done[k]  = 0;
      event_left[k]  = 1'b0;
      event_freed[k] = 1'b0;
    end
    for (int c = 0; c < CONTEXTS; c++) event_of_ctx[c] = -1;
    ctl_bus.ctx_allocated = '0;
    for (int c = 0; c < CONTEXTS; c++) begin
      ctl_bus.ctx_cfg[c] = '0;
      ctl_bus.ctx_run[c] = '0;
    end
    ctl_bus.tbl_valid = 1'b0;
    ctl_bus.tbl_id = TBL_WINDOW;
    ctl_bus.tbl_index = '0;
    ctl_bus.tbl_data = '0;
    seed_bus.wr_valid = 1'b0;
    seed_bus.setup_valid = 1'b0;
    seed_bus.done_valid = 1'b0;
    prod_bus.credit = '0;
  endtask

  task automatic start_events(input int origin);
    load_tables();
    plan_events(origin);
    for (int k = 0; k < CONTEXTS; k++) allocate(k);
  endtask

  // reset in mid-run, with the bench state cleared during it
  task automatic reset_engine();
    @(negedge clk);
    rst_n = 1'b0;
    repeat (5) @(negedge clk);
    init_state();
    rst_n = 1'b1;
  endtask

  // every event ended, the next context reached and every buffer released
  task automatic check_finished(input string pass);
    repeat (100) @(posedge clk);
    if (eng_busy || int'(eng_ctx) != (events[EVENTS-1].ctx + 1) % CONTEXTS) begin
      $fatal(1, "engine did not finish %s: busy %0b ctx %0d", pass, eng_busy, eng_ctx);
    end
    if (release_count != EVENTS)
      $fatal(1, "%0d buffer releases in %s, expected %0d", release_count, pass, EVENTS);
  endtask

  initial begin
    int seed;
    int frames_before_reset;
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    void'($urandom(seed));
    rst_n = 1'b0;
    row = 0;
    late_set1 = 1'b0;
    early_skip_setup = 1'b0;
    zero_edge = 1'b0;
    row_cycles = ROW_CYCLES;
    edge_checked = 0;
    edge_zero_checked = 0;
    edge_open_checked = 0;
    edge_last_start = 0;
    cycles = 0;
    frames = 0;
    tag_frames = 0;
    products = 0;
    nonzero = 0;
    init_state();
    repeat (5) @(posedge clk);
    rst_n = 1'b1;

    // a first pass broken off by a reset in mid-event
    start_events(100);
    fork
      deliver_setups();
      free_contexts();
      begin
        repeat (RESET_AFTER) @(posedge clk);
        abort = 1'b1;
      end
    join
    frames_before_reset = frames;
    if (frames_before_reset == 0 || !eng_busy) $fatal(1, "reset did not meet traffic");
    reset_engine();

    // the whole sequence after the reset, with set 1 loaded while the set-0
    // events run and first selected by event 4
    late_set1 = 1'b1;
    start_events(row + 40);
    fork
      deliver_setups();
      free_contexts();
      begin
        int frames_at_start;
        frames_at_start = frames;
        while (frames == frames_at_start) @(negedge clk);
        load_set(1);
        set1_loaded = 1'b1;
        if (current_event != 0 || lines_done[0] == events[0].slots) begin
          $fatal(1, "set 1 was not loaded while event 0 ran");
        end
      end
    join

    check_finished("the second pass");
    if (credit_due.size() != 0 || dut.u_seq.credits != CREDIT_W'(SUM_CREDITS)) begin
      $fatal(1, "credits not restored");
    end

    // hbf_sum returns a credit GROUPS + 7 cycles after the first product at
    // the earliest, and one slot at full rate starts a frame per boundary
    begin
      int loop;
      int needed;
      loop   = first_product - first_start + GROUPS + 8;
      needed = (loop + GROUPS - 1) / GROUPS;
      $display("credit loop %0d cycles, %0d credits needed at full rate, %0d present", loop,
               needed, SUM_CREDITS);
      if (first_start < 0 || first_product < 0) $fatal(1, "no frame to time");
      if (SUM_CREDITS < needed) $fatal(1, "too few credits for one frame per boundary");
    end
    if (tag_frames == 0 || blocked == 0 || overwrites == 0 || nonzero < 1000) begin
      $fatal(1, "too little exercised: %0d tag-only, %0d blocked, %0d overwritten, %0d products",
             tag_frames, blocked, overwrites, nonzero);
    end
    $display(
        "%0d frames before the reset, %0d in all (%0d tag-only), %0d lane products (%0d nonzero)",
        frames_before_reset, frames, tag_frames, products, nonzero);
    $display("after the reset: %0d window requests, %0d at the data end, %0d overwritten",
             requests, blocked, overwrites);
    for (int k = 0; k < EVENTS; k++) begin
      for (int s = 0; s < events[k].slots; s++) begin
        $display("event %0d slot %0d: %0d samples, data end at %0d", k, s, events[k].samples,
                 events[k].end_depth[s]);
      end
    end

    // a third pass after a reset, with a short skipped context before event 4
    reset_engine();
    late_set1 = 1'b0;
    early_skip_setup = 1'b1;
    start_events(row + 40);
    fork
      deliver_setups();
      free_contexts();
    join
    check_finished("the third pass");
    $display("third pass: event 4 bit-exact after the short skipped context, %0d frames in all",
             frames);

    // a fourth pass on the delays of a convex line
    reset_engine();
    early_skip_setup = 1'b0;
    geometry = 1'b1;
    start_events(row + 40);
    fork
      deliver_setups();
      free_contexts();
    join
    check_finished("the convex pass");
    $display("convex pass: %0d events of %0d samples bit-exact, %0d frames in all", EVENTS,
             GEOMETRY_SAMPLES, frames);
    $display("convex pass: %0d readiness bounds checked, leading the window end by %0d at most",
             bounds_checked, bound_lead);
    if (bounds_checked < EVENTS * (GEOMETRY_SAMPLES - 1)) $fatal(1, "too few bounds checked");

    // a fifth pass on a line whose only lanes have a zero window entry
    reset_engine();
    geometry   = 1'b0;
    zero_edge  = 1'b1;
    row_cycles = EDGE_ROW_CYCLES;
    start_events(row + 40);
    fork
      deliver_setups();
      free_contexts();
    join
    check_finished("the zero-edge pass");
    $display("zero-edge pass: %0d settled bounds exact, %0d of them after a frame without weights",
             edge_checked, edge_zero_checked);
    $display("zero-edge pass: %0d settled bounds exact before any lane was inside",
             edge_open_checked);
    if (edge_zero_checked < EVENTS * (EDGE_SAMPLES - EDGE_FIRST_INSIDE - 1) / 2) begin
      $fatal(1, "too few bounds checked in the zero-edge pass");
    end
    if (edge_open_checked < EVENTS * (EDGE_FIRST_INSIDE - 1) / 2) begin
      $fatal(1, "too few bounds checked before any lane in the zero-edge pass");
    end

    $display("TEST PASSED");
    $finish;
  end


endmodule
