module hbf_geom (
    input logic clk,
    input logic rst_n,
    hbf_ctl_if.geom ctl,
    hbf_seed_if.geom seed
);

  import hbf_pkg::*;
  import hbf_geom_pkg::*;

  localparam int unsigned TABLE_WORDS = PROBES * MAX_ELEMENTS;
  localparam int unsigned TABLE_ADDR_W = $clog2(TABLE_WORDS);
  localparam int unsigned LINE_WORDS = 2 * MAX_LINES;
  localparam int unsigned ITEMS = GROUPS * LANES;
  localparam int unsigned ITEM_W = $clog2(ITEMS + 1);
  localparam int unsigned GUARD_CYCLES = 32;
  localparam int unsigned GUARD_W = $clog2(GUARD_CYCLES + 1);
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned JOB_PTR_W = $clog2(JOB_DEPTH);
  localparam int unsigned ENGINE_BITS = $clog2(ENGINES);

  // element tables, one RAM per field
  logic tbl_element;
  logic [TABLE_ADDR_W-1:0] table_write_addr;
  logic [TABLE_ADDR_W-1:0] table_read_addr;
  logic table_read;
  logic table_odd_read;
  logic [TABLE_ADDR_W-1:0] table_odd_addr;
  pos_t table_odd_x;
  pos_t table_odd_z;
  logic signed [15:0] table_odd_nx;
  logic signed [15:0] table_odd_nz;
  pos_t table_x;
  pos_t table_z;
  logic signed [15:0] table_nx;
  logic signed [15:0] table_nz;

  assign tbl_element = ctl.tbl_valid && ctl.tbl_id == TBL_ELEMENT;
  assign table_write_addr = ctl.tbl_index[TABLE_ADDR_W+1:2];

  hbf_ram_1r1w #(
      .WORDS(TABLE_WORDS),
      .WIDTH(POS_W)
  ) u_table_x (
      .clk  (clk),
      .re   (table_read),
      .raddr(table_read_addr),
      .rdata(table_x),
      .we   (tbl_element && ctl.tbl_index[1:0] == 2'd0),
      .waddr(table_write_addr),
      .wdata(ctl.tbl_data[POS_W-1:0])
  );

  hbf_ram_1r1w #(
      .WORDS(TABLE_WORDS),
      .WIDTH(POS_W)
  ) u_table_z (
      .clk  (clk),
      .re   (table_read),
      .raddr(table_read_addr),
      .rdata(table_z),
      .we   (tbl_element && ctl.tbl_index[1:0] == 2'd1),
      .waddr(table_write_addr),
      .wdata(ctl.tbl_data[POS_W-1:0])
  );

  hbf_ram_1r1w #(
      .WORDS(TABLE_WORDS),
      .WIDTH(16)
  ) u_table_nx (
      .clk  (clk),
      .re   (table_read),
      .raddr(table_read_addr),
      .rdata(table_nx),
      .we   (tbl_element && ctl.tbl_index[1:0] == 2'd2),
      .waddr(table_write_addr),
      .wdata(ctl.tbl_data[15:0])
  );

  hbf_ram_1r1w #(
      .WORDS(TABLE_WORDS),
      .WIDTH(16)
  ) u_table_nz (
      .clk  (clk),
      .re   (table_read),
      .raddr(table_read_addr),
      .rdata(table_nz),
      .we   (tbl_element && ctl.tbl_index[1:0] == 2'd3),
      .waddr(table_write_addr),
      .wdata(ctl.tbl_data[15:0])
  );

  // a second copy serves the odd elements, so two seeds start per cycle
  hbf_ram_1r1w #(
      .WORDS(TABLE_WORDS),
      .WIDTH(POS_W)
  ) u_table_odd_x (
      .clk  (clk),
      .re   (table_odd_read),
      .raddr(table_odd_addr),
      .rdata(table_odd_x),
      .we   (tbl_element && ctl.tbl_index[1:0] == 2'd0),
      .waddr(table_write_addr),
      .wdata(ctl.tbl_data[POS_W-1:0])
  );

  hbf_ram_1r1w #(
      .WORDS(TABLE_WORDS),
      .WIDTH(POS_W)
  ) u_table_odd_z (
      .clk  (clk),
      .re   (table_odd_read),
      .raddr(table_odd_addr),
      .rdata(table_odd_z),
      .we   (tbl_element && ctl.tbl_index[1:0] == 2'd1),
      .waddr(table_write_addr),
      .wdata(ctl.tbl_data[POS_W-1:0])
  );

  hbf_ram_1r1w #(
      .WORDS(TABLE_WORDS),
      .WIDTH(16)
  ) u_table_odd_nx (
      .clk  (clk),
      .re   (table_odd_read),
      .raddr(table_odd_addr),
      .rdata(table_odd_nx),
      .we   (tbl_element && ctl.tbl_index[1:0] == 2'd2),
      .waddr(table_write_addr),
      .wdata(ctl.tbl_data[15:0])
  );

  hbf_ram_1r1w #(
      .WORDS(TABLE_WORDS),
      .WIDTH(16)
  ) u_table_odd_nz (
      .clk  (clk),
      .re   (table_odd_read),
      .raddr(table_odd_addr),
      .rdata(table_odd_nz),
      .we   (tbl_element && ctl.tbl_index[1:0] == 2'd3),
      .waddr(table_write_addr),
      .wdata(ctl.tbl_data[15:0])
  );

  // probe table
  logic [ 1:0] probe_kind  [PROBES];
  logic [ 7:0] probe_count [PROBES];
  logic [23:0] probe_pitch [PROBES];
  logic [23:0] probe_radius[PROBES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < PROBES; p++) begin
        probe_kind[p]   <= '0;
        probe_count[p]  <= 8'd2;
        probe_pitch[p]  <= 24'd1;
        probe_radius[p] <= '0;
      end
    end else if (ctl.tbl_valid && ctl.tbl_id == TBL_PROBE) begin
      case (ctl.tbl_index[1:0])
        2'd0: probe_kind[ctl.tbl_index[3:2]] <= ctl.tbl_data[1:0];
        2'd1: probe_count[ctl.tbl_index[3:2]] <= ctl.tbl_data[7:0];
        2'd2: probe_pitch[ctl.tbl_index[3:2]] <= ctl.tbl_data[23:0];
        default: probe_radius[ctl.tbl_index[3:2]] <= ctl.tbl_data[23:0];
      endcase
    end
  end

  // event state per seed buffer
  logic active[2];
  ctx_t event_ctx[2];
  probe_kind_e event_kind[2];
  logic [7:0] event_count[2];
  logic [23:0] event_pitch[2];
  logic [23:0] event_radius[2];
  logic [SCALE_W-1:0] event_scale[2];
  logic signed [DIR_W-1:0] event_sine[2];
  logic signed [DIR_W-1:0] event_cosine[2];
  logic [23:0] event_half[2];
  logic [7:0] event_entry[2];
  logic signed [TX_W-1:0] event_base[2];
  logic [LINE_W:0] event_lines[2];
  logic [BLOCK_NUM_W-1:0] event_last_block[2];
  logic started[2][MAX_LINES];
  logic [BLOCK_NUM_W-1:0] next_block[2][MAX_LINES];

  // preparation
  typedef enum logic [1:0] {
    P_IDLE,
    P_WAIT,
    P_RUN
  } prep_e;

  prep_e prep_state;
  ctx_t prep_ctx;
  logic prep_buffer;
  logic [GUARD_W-1:0] guard;
  logic buffer_free;
  logic line_start;
  logic line_busy;
  logic [LINE_W:0] lines_ready;
  logic [LINE_W:0] first_done;
  logic [LINE_W:0] first_issued;

  // a buffer is free once every engine has left the event two before the one
  // prepared; laps are wider than the context number, because an engine can
  // sit three events behind or, with no lines, up to four events ahead
  localparam int unsigned LAP_W = CTX_W + 2;

  ctx_t eng_ctx_seen[ENGINES];
  logic [LAP_W-1:0] eng_left[ENGINES];
  logic [LAP_W-1:0] prep_count;
  logic prep_begin;
  logic jobs_idle;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_count <= '0;
      for (int e = 0; e < ENGINES; e++) begin
        eng_ctx_seen[e] <= '0;
        eng_left[e] <= '0;
      end
    end else begin
      if (prep_begin) begin
        prep_count <= prep_count + 1'b1;
      end
      for (int e = 0; e < ENGINES; e++) begin
        eng_ctx_seen[e] <= ctl.eng_ctx[e];
        if (ctl.eng_ctx[e] != eng_ctx_seen[e]) begin
          eng_left[e] <= eng_left[e] + 1'b1;
        end
      end
    end
  end

  always_comb begin
    buffer_free = jobs_idle;
    for (int e = 0; e < ENGINES; e++) begin
      logic signed [LAP_W-1:0] lead;
      lead = $signed(eng_left[e] - prep_count + LAP_W'(1));
      if (lead < 0) begin
        buffer_free = 1'b0;
      end
    end
  end

  line_cfg_t line_cfg;

  always_comb begin
    line_cfg.probe = ctl.ctx_cfg[prep_ctx].probe;
    line_cfg.tx_mode = ctl.ctx_cfg[prep_ctx].tx_mode;
    line_cfg.lines = ctl.ctx_cfg[prep_ctx].lines;
    line_cfg.samples = ctl.ctx_cfg[prep_ctx].samples;
    line_cfg.fs_khz = ctl.ctx_cfg[prep_ctx].fs_khz;
    line_cfg.sound_mps = ctl.ctx_cfg[prep_ctx].sound_mps;
    line_cfg.line_pos0 = ctl.ctx_cfg[prep_ctx].line_pos0;
    line_cfg.line_pos_step = ctl.ctx_cfg[prep_ctx].line_pos_step;
    line_cfg.steer0 = ctl.ctx_cfg[prep_ctx].steer0;
    line_cfg.steer_step = ctl.ctx_cfg[prep_ctx].steer_step;
    line_cfg.tx_origin_x = ctl.ctx_cfg[prep_ctx].tx_origin_x;
    line_cfg.tx_source_x = ctl.ctx_cfg[prep_ctx].tx_source_x;
    line_cfg.tx_source_z = ctl.ctx_cfg[prep_ctx].tx_source_z;
    line_cfg.tx_angle = ctl.ctx_cfg[prep_ctx].tx_angle;
    line_cfg.fnum = ctl.ctx_cfg[prep_ctx].fnum;
  end

  // line constants
  logic port_take;
  logic [8:0] port_addr;
  logic base_inject;
  seed_item_t base_item;
  logic const_valid;
  logic [31:0] line_scale;
  logic signed [25:0] line_sine;
  logic signed [25:0] line_cosine;
  logic [23:0] line_half;
  logic [7:0] line_entry;
  logic line_write;
  logic [LINE_W-1:0] line_index;
  line_const_t line_const;

  hbf_geom_line u_line (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (line_start),
      .cfg        (line_cfg),
      .kind       (event_kind[prep_buffer]),
      .count      (event_count[prep_buffer]),
      .pitch      (event_pitch[prep_buffer]),
      .radius     (event_radius[prep_buffer]),
      .port_take  (port_take),
      .port_addr  (port_addr),
      .port_x     (table_x),
      .port_z     (table_z),
      .base_inject(base_inject),
      .base_item  (base_item),
      .const_valid(const_valid),
      .scale      (line_scale),
      .tx_sine    (line_sine),
      .tx_cosine  (line_cosine),
      .half_step  (line_half),
      .entry_step (line_entry),
      .line_write (line_write),
      .line_index (line_index),
      .line_const (line_const),
      .busy       (line_busy)
  );

  logic first_done_pulse;
  logic prep_finished;

  assign prep_begin = (prep_state == P_WAIT) && buffer_free && guard == GUARD_W'(GUARD_CYCLES);
  assign prep_finished = (prep_state == P_RUN) && !line_start && !line_busy &&
      (first_done == event_lines[prep_buffer]);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prep_state <= P_IDLE;
      prep_ctx <= '0;
      prep_buffer <= 1'b0;
      guard <= '0;
      line_start <= 1'b0;
      ctl.prep_start <= 1'b0;
      ctl.prep_done <= 1'b0;
      lines_ready <= '0;
      first_done <= '0;
      for (int b = 0; b < 2; b++) begin
        active[b] <= 1'b0;
        event_ctx[b] <= '0;
      end
    end else begin
      line_start <= 1'b0;
      ctl.prep_start <= 1'b0;
      ctl.prep_done <= 1'b0;
      case (prep_state)
        P_IDLE: begin
          if (ctl.prep_valid) begin
            prep_ctx <= ctl.prep_ctx;
            prep_buffer <= ctl.prep_ctx[0];
            guard <= '0;
            prep_state <= P_WAIT;
          end
        end

        // the buffer must stay free long enough for late releases to pass
        P_WAIT: begin
          if (!buffer_free) begin
            guard <= '0;
          end else if (guard != GUARD_W'(GUARD_CYCLES)) begin
            guard <= guard + 1'b1;
          end else begin
            ctl.prep_start <= 1'b1;
            line_start <= 1'b1;
            active[prep_buffer] <= 1'b1;
            event_ctx[prep_buffer] <= prep_ctx;
            lines_ready <= '0;
            first_done <= '0;
            prep_state <= P_RUN;
          end
        end

        P_RUN: begin
          if (line_write) begin
            lines_ready <= lines_ready + 1'b1;
          end
          if (first_done_pulse) begin
            first_done <= first_done + 1'b1;
          end
          if (prep_finished) begin
            ctl.prep_done <= 1'b1;
            prep_state <= P_IDLE;
          end
        end

        default: prep_state <= P_IDLE;
      endcase
    end
  end

  // event constants, fixed when the preparation starts
  always_ff @(posedge clk) begin
    if (prep_state == P_WAIT && buffer_free && guard == GUARD_W'(GUARD_CYCLES)) begin
      event_kind[prep_buffer] <= probe_kind_e'(probe_kind[line_cfg.probe]);
      event_count[prep_buffer] <= probe_count[line_cfg.probe];
      event_pitch[prep_buffer] <= probe_pitch[line_cfg.probe];
      event_radius[prep_buffer] <= probe_radius[line_cfg.probe];
      event_lines[prep_buffer] <= (line_cfg.lines > 6'(MAX_LINES)) ? (LINE_W + 1)'(MAX_LINES) :
          (LINE_W + 1)'(line_cfg.lines);
      if (line_cfg.samples == '0) begin
        event_last_block[prep_buffer] <= '0;
      end else begin
        event_last_block[prep_buffer] <=
            BLOCK_NUM_W'((line_cfg.samples - 1'b1) >> $clog2(SEED_BLOCK));
      end
    end
    if (const_valid) begin
      event_scale[prep_buffer]  <= line_scale;
      event_sine[prep_buffer]   <= line_sine;
      event_cosine[prep_buffer] <= line_cosine;
      event_half[prep_buffer]   <= line_half;
      event_entry[prep_buffer]  <= line_entry;
    end
  end

  // line constants of both buffers
  logic line_read;
  logic [$clog2(LINE_WORDS)-1:0] line_read_addr;
  line_const_t line_read_data;

  hbf_ram_1r1w #(
      .WORDS(LINE_WORDS),
      .WIDTH($bits(line_const_t))
  ) u_line_ram (
      .clk  (clk),
      .re   (line_read),
      .raddr(line_read_addr),
      .rdata(line_read_data),
      .we   (line_write),
      .waddr({prep_buffer, line_index}),
      .wdata(line_const)
  );

  // job descriptions handed from the issue side to the collector
  typedef struct packed {
    logic buffer;
    logic [LINE_W-1:0] line;
    logic [BLOCK_NUM_W-1:0] block;
    logic focal;
    logic [DIFF2_W-1:0] diff2;
    depth_t focal_sample;
    logic signed [23:0] ap_center0;
    logic signed [23:0] ap_center_step;
  } job_t;

  job_t job_queue[JOB_DEPTH];
  logic [JOB_PTR_W:0] job_write_ptr;
  logic [JOB_PTR_W:0] job_read_ptr;
  logic job_push;
  logic job_pop;
  job_t job_new;
  job_t job_head;
  logic job_full;

  assign job_full = (job_write_ptr - job_read_ptr) == (JOB_PTR_W + 1)'(JOB_DEPTH);
  assign job_head = job_queue[job_read_ptr[JOB_PTR_W-1:0]];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_write_ptr <= '0;
      job_read_ptr  <= '0;
    end else begin
      if (job_push) job_write_ptr <= job_write_ptr + 1'b1;
      if (job_pop) job_read_ptr <= job_read_ptr + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (job_push) begin
      job_queue[job_write_ptr[JOB_PTR_W-1:0]] <= job_new;
    end
  end

  // job selection: re-seeds first, then the next event's first seeds
  logic reseed_found;
  logic reseed_buffer;
  logic [LINE_W-1:0] reseed_line;
  logic first_ready;

  always_comb begin
    reseed_found  = 1'b0;
    reseed_buffer = 1'b0;
    reseed_line   = '0;
    for (int b = 1; b >= 0; b--) begin
      for (int l = MAX_LINES - 1; l >= 0; l--) begin
        logic [ENGINE_W-1:0] engine;
        logic [  SLOT_W-1:0] slot;
        engine = ENGINE_W'(l % ENGINES);
        slot   = SLOT_W'(l / ENGINES);
        if (active[b] && ctl.ctx_allocated[event_ctx[b]] && started[b][l] &&
            next_block[b][l] <= event_last_block[b] && next_block[b][l] != '0 &&
            seed.loaded_block[engine][slot] == {b[0], next_block[b][l] - 1'b1}) begin
          reseed_found  = 1'b1;
          reseed_buffer = b[0];
          reseed_line   = LINE_W'(l);
        end
      end
    end
  end

  assign first_ready = (prep_state == P_RUN) && (first_issued < lines_ready);

  // issue side
  typedef enum logic [2:0] {
    J_IDLE,
    J_LOAD,
    J_START,
    J_ELEMENTS,
    J_FOCAL,
    J_TX
  } job_e;

  job_e job_state;
  logic job_buffer;
  logic [LINE_W-1:0] job_line;
  logic [BLOCK_NUM_W-1:0] job_block;
  line_const_t job_const;
  logic [23:0] job_center_step_unused;
  logic [ITEM_W-1:0] job_item;
  logic job_focal;

  assign job_center_step_unused = job_const.ap_center_step;
  assign line_read = (job_state == J_IDLE) && !job_full && (reseed_found || first_ready);
  assign line_read_addr = reseed_found ? {reseed_buffer, reseed_line} : {prep_buffer, LINE_W'(first_issued)};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      job_state <= J_IDLE;
      first_issued <= '0;
      for (int b = 0; b < 2; b++) begin
        for (int l = 0; l < MAX_LINES; l++) begin
          started[b][l] <= 1'b0;
          next_block[b][l] <= '0;
        end
      end
    end else begin
      if (prep_state == P_WAIT && buffer_free && guard == GUARD_W'(GUARD_CYCLES)) begin
        first_issued <= '0;
        for (int l = 0; l < MAX_LINES; l++) begin
          started[prep_buffer][l] <= 1'b0;
          next_block[prep_buffer][l] <= '0;
        end
      end
      case (job_state)
        J_IDLE: begin
          if (line_read) begin
            if (reseed_found) begin
              job_buffer <= reseed_buffer;
              job_line <= reseed_line;
              job_block <= next_block[reseed_buffer][reseed_line];
              next_block[reseed_buffer][reseed_line] <= next_block[reseed_buffer][reseed_line] + 1'b1;
            end else begin
              job_buffer <= prep_buffer;
              job_line <= LINE_W'(first_issued);
              job_block <= '0;
              started[prep_buffer][first_issued[LINE_W-1:0]] <= 1'b1;
              next_block[prep_buffer][first_issued[LINE_W-1:0]] <= BLOCK_NUM_W'(1);
              first_issued <= first_issued + 1'b1;
            end
            job_state <= J_LOAD;
          end
        end
        J_LOAD: job_state <= J_START;
        J_START: begin
          job_const <= line_read_data;
          job_item  <= '0;
          job_state <= J_ELEMENTS;
        end
        J_ELEMENTS: begin
          if (!port_take) begin
            job_item <= job_item + 1'b1;
            if (job_item == ITEM_W'(ITEMS / 2 - 1)) begin
              job_state <= job_focal ? J_FOCAL : J_TX;
            end
          end
        end
        J_FOCAL: if (!port_take) job_state <= J_TX;
        J_TX: if (!port_take) job_state <= J_IDLE;
        default: job_state <= J_IDLE;
      endcase
    end
  end

  logic [1:0] job_probe;
  depth_t job_samples;
  tx_mode_e job_tx_mode;
  pos_t job_origin_x;
  pos_t job_source_x;
  pos_t job_source_z;

  assign job_probe = ctl.ctx_cfg[event_ctx[job_buffer]].probe;
  assign job_samples = ctl.ctx_cfg[event_ctx[job_buffer]].samples;
  assign job_tx_mode = ctl.ctx_cfg[event_ctx[job_buffer]].tx_mode;
  assign job_origin_x = ctl.ctx_cfg[event_ctx[job_buffer]].tx_origin_x;
  assign job_source_x = ctl.ctx_cfg[event_ctx[job_buffer]].tx_source_x;
  assign job_source_z = ctl.ctx_cfg[event_ctx[job_buffer]].tx_source_z;
  assign job_focal = (job_block == '0) && (job_const.focal_sample != '0) &&
      (job_const.focal_sample < job_samples);

  always_comb begin
    job_push = (job_state == J_START);
    job_new.buffer = job_buffer;
    job_new.line = job_line;
    job_new.block = job_block;
    job_new.focal = (job_block == '0) && (line_read_data.focal_sample != '0) &&
        (line_read_data.focal_sample < job_samples);
    job_new.diff2 = DIFF2_W'({line_read_data.s2, 1'b0});
    job_new.focal_sample = line_read_data.focal_sample;
    job_new.ap_center0 = line_read_data.ap_center0;
    job_new.ap_center_step = line_read_data.ap_center_step;
  end

  // table read for the next item, item formed one cycle later
  logic issue_valid;
  item_kind_e issue_kind;
  logic [ITEM_W-1:0] issue_element;

  assign table_read = port_take || (job_state == J_ELEMENTS);
  assign table_read_addr = port_take ? port_addr : {job_probe, 7'(job_item) << 1};
  assign table_odd_read = (job_state == J_ELEMENTS);
  assign table_odd_addr = {job_probe, (7'(job_item) << 1) | 7'd1};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      issue_valid <= 1'b0;
    end else begin
      issue_valid <= !port_take &&
          (job_state == J_ELEMENTS || job_state == J_FOCAL || job_state == J_TX);
    end
    issue_element <= job_item << 1;
    case (job_state)
      J_FOCAL: issue_kind <= ITEM_FOCAL;
      J_TX: issue_kind <= (job_tx_mode == TX_PLANE) ? ITEM_PLANE : ITEM_TX;
      default: issue_kind <= ITEM_RX;
    endcase
  end

  seed_item_t item;
  logic item_valid;
  seed_item_t item_odd;
  logic item_odd_valid;

  always_comb begin
    logic signed [25:0] offset;
    item = '0;
    item.kind = issue_kind;
    item.tag.engine = ENGINE_W'(job_line % ENGINES);
    item.tag.buffer = job_buffer;
    item.tag.slot = SLOT_W'(job_line >> ENGINE_BITS);
    item.tag.group = GROUP_W'(issue_element >> 4);
    item.tag.lane = issue_element[3:0];
    item.tag.block = job_block;
    offset = (26'(issue_element) <<< 16) - 26'(job_const.ap_center0);
    item.tag.in_aperture = (issue_element < ITEM_W'(event_count[job_buffer])) &&
        (offset <= 26'sd98304) && (offset >= -26'sd98304);
    item.depth = depth_t'(job_block) << $clog2(SEED_BLOCK);
    item.origin_x = job_const.origin_x;
    item.origin_z = job_const.origin_z;
    item.dir_x = job_const.dir_x;
    item.dir_z = job_const.dir_z;
    item.s2 = job_const.s2;
    item.scale = event_scale[job_buffer];
    case (issue_kind)
      ITEM_RX: begin
        item.point_x  = table_x;
        item.point_z  = table_z;
        item.normal_x = DIR_W'(table_nx);
        item.normal_z = DIR_W'(table_nz);
      end
      ITEM_PLANE: begin
        item.point_x  = job_origin_x;
        item.normal_x = event_sine[job_buffer];
        item.normal_z = event_cosine[job_buffer];
      end
      default: begin
        item.point_x = job_source_x;
        item.point_z = job_source_z;
        if (issue_kind == ITEM_FOCAL) begin
          item.depth = job_const.focal_sample;
        end
      end
    endcase
    item_valid = issue_valid;

    item_odd = item;
    item_odd.tag.lane = issue_element[3:0] | 4'd1;
    offset = offset + (26'sd1 <<< 16);
    item_odd.tag.in_aperture = (issue_element + 1'b1 < ITEM_W'(event_count[job_buffer])) &&
        (offset <= 26'sd98304) && (offset >= -26'sd98304);
    item_odd.point_x = table_odd_x;
    item_odd.point_z = table_odd_z;
    item_odd.normal_x = DIR_W'(table_odd_nx);
    item_odd.normal_z = DIR_W'(table_odd_nz);
    item_odd_valid = issue_valid && (issue_kind == ITEM_RX);

    if (base_inject) begin
      item = base_item;
      item.tag.buffer = prep_buffer;
      item_valid = 1'b1;
    end
  end

  logic result_valid;
  seed_result_t result;
  logic result_odd_valid;
  seed_result_t result_odd;
  logic [$bits(item_kind_e)+TX_W-1:0] result_odd_unused;

  assign result_odd_unused = {result_odd.kind, result_odd.plane_distance};

  hbf_geom_seed u_seed_odd (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (item_odd_valid),
      .item     (item_odd),
      .out_valid(result_odd_valid),
      .result   (result_odd)
  );

  hbf_geom_seed u_seed (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (item_valid),
      .item     (item),
      .out_valid(result_valid),
      .result   (result)
  );

  // collector: rows, the transmit seed and the line setup
  localparam int unsigned BASE_SHIFT = TX_FRAC - COORD_FRAC;
  localparam int unsigned DISTANCE_SHIFT = TX_FRAC - DIST_FRAC;
  localparam int unsigned JUMP_SHIFT = DIST_FRAC + PHASE_W - 1;

  rx_seed_t [LANES-1:0] row;
  logic [ROOT_IN_W/2-1:0] aperture_max;
  logic [ROOT_IN_W/2-1:0] focal_distance;

  typedef enum logic [1:0] {
    C_IDLE,
    C_ROUND,
    C_SETUP,
    C_DONE
  } collect_e;

  collect_e collect_state;
  job_t collect_job;
  tx_seed_t collect_tx;
  logic signed [TX_W+2:0] first_sum;
  logic signed [TX_W+2:0] first_delay;
  logic signed [15:0] collect_offset;

  assign collect_offset = ctl.ctx_cfg[event_ctx[collect_job.buffer]].delay_offset;
  assign job_pop = result_valid && (result.kind == ITEM_TX || result.kind == ITEM_PLANE);
  assign first_done_pulse = (collect_state == C_DONE) && collect_job.block == '0 &&
      collect_job.buffer == prep_buffer && prep_state == P_RUN;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      aperture_max <= '0;
    end else if (job_pop) begin
      aperture_max <= '0;
    end else begin
      logic [ROOT_IN_W/2-1:0] largest;
      largest = aperture_max;
      if (result_valid && result.kind == ITEM_RX && result.tag.block == '0 &&
          result.tag.in_aperture && result.distance > largest) begin
        largest = result.distance;
      end
      if (result_odd_valid && result_odd.tag.block == '0 && result_odd.tag.in_aperture &&
          result_odd.distance > largest) begin
        largest = result_odd.distance;
      end
      aperture_max <= largest;
    end
  end

  always_ff @(posedge clk) begin
    if (result_valid && result.kind == ITEM_RX) begin
      row[result.tag.lane].resid <= result.resid;
      row[result.tag.lane].diff1 <= result.diff1;
      row[result.tag.lane].distance <= DIST_W'(result.distance);
      row[result.tag.lane].proj <= result.proj;
      row[result.tag.lane].proj_step <= result.proj_step;
    end
    if (result_odd_valid) begin
      row[result_odd.tag.lane].resid <= result_odd.resid;
      row[result_odd.tag.lane].diff1 <= result_odd.diff1;
      row[result_odd.tag.lane].distance <= DIST_W'(result_odd.distance);
      row[result_odd.tag.lane].proj <= result_odd.proj;
      row[result_odd.tag.lane].proj_step <= result_odd.proj_step;
    end
    if (result_valid && result.kind == ITEM_FOCAL) begin
      focal_distance <= result.distance;
    end
    if (result_valid && result.kind == ITEM_BASE) begin
      event_base[result.tag.buffer] <= (ctl.ctx_cfg[event_ctx[result.tag.buffer]].tx_mode == TX_DIVERGING) ?
          -(TX_W'(result.distance) <<< BASE_SHIFT) : (TX_W'(result.distance) <<< BASE_SHIFT);
    end
    if (job_pop) begin
      collect_job <= job_head;
      collect_tx.plane <= (result.kind == ITEM_PLANE);
      if (result.kind == ITEM_PLANE) begin
        collect_tx.resid <= '0;
        collect_tx.distance <= '0;
        collect_tx.diff1 <= result.diff1;
        collect_tx.base <= result.plane_distance;
        first_sum <= (TX_W + 3)'(result.plane_distance) +
            ((TX_W + 3)'(aperture_max) <<< DISTANCE_SHIFT);
      end else begin
        logic signed [TX_W+2:0] transmit;
        collect_tx.resid <= result.resid;
        collect_tx.distance <= DIST_W'(result.distance);
        collect_tx.diff1 <= result.diff1;
        collect_tx.base <= event_base[job_head.buffer];
        transmit = (TX_W + 3)'(result.distance) <<< DISTANCE_SHIFT;
        if (job_head.focal_sample != '0) transmit = -transmit;
        first_sum <= (TX_W + 3)'(event_base[job_head.buffer]) + transmit +
            ((TX_W + 3)'(aperture_max) <<< DISTANCE_SHIFT);
      end
    end
  end

  // first window end: round half to even, offset, integer part plus five
  always_ff @(posedge clk) begin
    if (collect_state == C_ROUND) begin
      logic signed [TX_W+2:0] whole;
      logic [ROUND_SHIFT-1:0] fraction;
      logic round_up;
      whole = first_sum >>> ROUND_SHIFT;
      fraction = first_sum[ROUND_SHIFT-1:0];
      round_up = fraction[ROUND_SHIFT-1] && ((fraction[ROUND_SHIFT-2:0] != '0) || whole[0]);
      first_delay <= whole + (TX_W + 3)'(round_up) + ((TX_W + 3)'(collect_offset) <<< SUBPHASE_W);
    end
  end

  // seed jobs in flight per buffer; a new event is prepared in a buffer only
  // when none is left, so a late re-seed never lands on its first seeds
  localparam int unsigned JOB_COUNT_W = $clog2(JOB_DEPTH + 3);

  logic [JOB_COUNT_W-1:0] jobs_in_flight[2];
  logic [LAP_W-1:0] event_lap[2];
  logic select_buffer;
  logic collect_left;

  assign select_buffer = reseed_found ? reseed_buffer : prep_buffer;
  assign jobs_idle = (jobs_in_flight[prep_buffer] == '0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) begin
        jobs_in_flight[b] <= '0;
        event_lap[b] <= '0;
      end
    end else begin
      for (int b = 0; b < 2; b++) begin
        jobs_in_flight[b] <= jobs_in_flight[b] + JOB_COUNT_W'(line_read && select_buffer == b[0]) -
            JOB_COUNT_W'(collect_state == C_DONE && collect_job.buffer == b[0]);
      end
      if (prep_begin) begin
        event_lap[prep_buffer] <= prep_count;
      end
    end
  end

  // an engine that has already left the event (a skipped one, say) gets no
  // setup and no done, because its release may have passed and nothing else
  // would clear the status before the next event in the buffer
  always_ff @(posedge clk) begin
    if (collect_state == C_ROUND) begin
      logic [ENGINE_W-1:0] engine;
      logic signed [LAP_W-1:0] lead;
      engine = ENGINE_W'(collect_job.line % ENGINES);
      lead   = $signed(eng_left[engine] - event_lap[collect_job.buffer] - LAP_W'(1));
      collect_left <= (lead >= 0);
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      collect_state <= C_IDLE;
      seed.wr_valid <= 1'b0;
      seed.setup_valid <= 1'b0;
      seed.done_valid <= 1'b0;
    end else begin
      seed.wr_valid <= result_odd_valid && result_odd.tag.lane == 4'd15;
      seed.setup_valid <= 1'b0;
      seed.done_valid <= 1'b0;
      case (collect_state)
        C_IDLE:  if (job_pop) collect_state <= C_ROUND;
        C_ROUND: collect_state <= (collect_job.block == '0) ? C_SETUP : C_DONE;
        C_SETUP: begin
          seed.setup_valid <= !collect_left;
          collect_state <= C_DONE;
        end
        C_DONE: begin
          seed.done_valid <= !collect_left;
          collect_state   <= C_IDLE;
        end
        default: collect_state <= C_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (result_odd_valid && result_odd.tag.lane == 4'd15) begin
      seed.wr_engine <= result_odd.tag.engine;
      seed.wr_buf <= result_odd.tag.buffer;
      seed.wr_slot <= result_odd.tag.slot;
      seed.wr_group <= result_odd.tag.group;
      seed.wr_seed <= row;
      seed.wr_seed[LANES-2].resid <= result.resid;
      seed.wr_seed[LANES-2].diff1 <= result.diff1;
      seed.wr_seed[LANES-2].distance <= DIST_W'(result.distance);
      seed.wr_seed[LANES-2].proj <= result.proj;
      seed.wr_seed[LANES-2].proj_step <= result.proj_step;
      seed.wr_seed[LANES-1].resid <= result_odd.resid;
      seed.wr_seed[LANES-1].diff1 <= result_odd.diff1;
      seed.wr_seed[LANES-1].distance <= DIST_W'(result_odd.distance);
      seed.wr_seed[LANES-1].proj <= result_odd.proj;
      seed.wr_seed[LANES-1].proj_step <= result_odd.proj_step;
    end
    if (collect_state == C_SETUP) begin
      seed.setup_engine <= ENGINE_W'(collect_job.line % ENGINES);
      seed.setup_buf <= collect_job.buffer;
      seed.setup_slot <= SLOT_W'(collect_job.line >> ENGINE_BITS);
      seed.setup.diff2 <= collect_job.diff2;
      seed.setup.first_bound <= DELAY_W'((first_delay >>> FRAC_W) + 5);
      seed.setup.focal_sample <= collect_job.focal_sample;
      seed.setup.focal_jump <= collect_job.focal ?
          DELAY_W'(focal_distance >> JUMP_SHIFT) + DELAY_W'(2) : '0;
      seed.setup.entry_step <= event_entry[collect_job.buffer];
      seed.setup.ap_center0 <= collect_job.ap_center0;
      seed.setup.ap_center_step <= collect_job.ap_center_step;
      seed.setup.ap_half_step <= event_half[collect_job.buffer];
    end
    if (collect_state == C_DONE) begin
      seed.done_engine <= ENGINE_W'(collect_job.line % ENGINES);
      seed.done_buf <= collect_job.buffer;
      seed.done_slot <= SLOT_W'(collect_job.line >> ENGINE_BITS);
      seed.done_block <= BLOCK_W'(collect_job.block);
      seed.done_tx <= collect_tx;
    end
  end

endmodule
