module hbf_geom (
    input logic clk,
    input logic rst_n,
    hbf_ctl_if.geom ctl,
    hbf_seed_if.geom seed
);

  import hbf_pkg::*;
  import hbf_geom_pkg::*;

  localparam int unsigned TABLE_ADDR_W = $clog2(PROBES * MAX_ELEMENTS);
  localparam int unsigned GUARD_CYCLES = 32;
  localparam int unsigned GUARD_W = $clog2(GUARD_CYCLES + 1);
  localparam int unsigned JOB_COUNT_W = 3;

  // a buffer is free once every engine has left the event two before the one
  // prepared; laps are wider than the context number, because an engine can
  // sit three events behind or, with no lines, up to four events ahead
  localparam int unsigned LAP_W = CTX_W + 2;

  // element and probe tables
  logic table_read;
  logic [TABLE_ADDR_W-1:0] table_read_addr;
  logic table_odd_read;
  logic [TABLE_ADDR_W-1:0] table_odd_addr;
  pos_t table_x;
  pos_t table_z;
  logic signed [NORMAL_W-1:0] table_nx;
  logic signed [NORMAL_W-1:0] table_nz;
  pos_t table_odd_x;
  pos_t table_odd_z;
  logic signed [NORMAL_W-1:0] table_odd_nx;
  logic signed [NORMAL_W-1:0] table_odd_nz;
  line_cfg_t line_cfg;
  probe_kind_e probe_kind;
  logic [ELEMENT_COUNT_W-1:0] probe_count;
  logic [PROBE_LENGTH_W-1:0] probe_pitch;
  logic [PROBE_LENGTH_W-1:0] probe_radius;

  hbf_geom_tables u_tables (
      .clk      (clk),
      .rst_n    (rst_n),
      .tbl_valid(ctl.tbl_valid),
      .tbl_id   (ctl.tbl_id),
      .tbl_index(ctl.tbl_index[TABLE_ADDR_W+1:0]),
      .tbl_data (ctl.tbl_data[23:0]),
      .even_read(table_read),
      .even_addr(table_read_addr),
      .even_x   (table_x),
      .even_z   (table_z),
      .even_nx  (table_nx),
      .even_nz  (table_nz),
      .odd_read (table_odd_read),
      .odd_addr (table_odd_addr),
      .odd_x    (table_odd_x),
      .odd_z    (table_odd_z),
      .odd_nx   (table_odd_nx),
      .odd_nz   (table_odd_nz),
      .probe    (line_cfg.probe),
      .kind     (probe_kind),
      .count    (probe_count),
      .pitch    (probe_pitch),
      .radius   (probe_radius)
  );

  // event state per seed buffer
  logic active[2];
  ctx_t event_ctx[2];
  probe_kind_e event_kind[2];
  logic [ELEMENT_COUNT_W-1:0] event_count[2];
  logic [PROBE_LENGTH_W-1:0] event_pitch[2];
  logic [PROBE_LENGTH_W-1:0] event_radius[2];
  logic [SCALE_W-1:0] event_scale[2];
  logic signed [DIR_W-1:0] event_sine[2];
  logic signed [DIR_W-1:0] event_cosine[2];
  logic [HALF_STEP_W-1:0] event_half[2];
  logic [ENTRY_STEP_W-1:0] event_entry[2];
  logic [LINE_W:0] event_lines[2];
  logic [BLOCK_NUM_W-1:0] event_last_block[2];
  logic [LAP_W-1:0] event_lap[2];

  // engine laps
  ctx_t eng_ctx_seen[ENGINES];
  logic [LAP_W-1:0] eng_left[ENGINES];
  logic [LAP_W-1:0] prep_count;
  logic buffer_free;
  logic all_left;
  logic [JOB_COUNT_W-1:0] jobs_in_flight[2];

  typedef enum logic [1:0] {
    P_IDLE,
    P_WAIT,
    P_RUN,
    P_SKIP
  } prep_e;

  prep_e prep_state;
  ctx_t prep_ctx;
  logic prep_buffer;
  logic [GUARD_W-1:0] guard;
  logic prep_begin;
  logic preparing;
  logic prep_finished;
  logic line_start;
  logic line_busy;
  logic [LINE_W:0] lines_ready;
  logic [LINE_W:0] first_done;
  logic first_done_pulse;
  logic port_take;
  logic [TABLE_ADDR_W-1:0] port_addr;
  logic line_read;
  logic base_inject;
  seed_item_t base_item;
  logic line_write;
  logic [LINE_W-1:0] line_index;
  line_const_t line_const;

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

  // an event that every engine has already left is not prepared
  always_comb begin
    buffer_free = (jobs_in_flight[prep_buffer] == '0);
    all_left = 1'b1;
    for (int e = 0; e < ENGINES; e++) begin
      logic signed [LAP_W-1:0] lead;
      lead = $signed(eng_left[e] - prep_count + LAP_W'(1));
      if (lead < 0) begin
        buffer_free = 1'b0;
      end
      if (lead < 2) begin
        all_left = 1'b0;
      end
    end
  end

  // the engines leave a skipped event without its seeds
  logic prep_skip;

  assign prep_skip = all_left || ctl.ctx_run[prep_ctx].skipped;
  assign line_cfg = event_line_cfg(ctl.ctx_cfg[prep_ctx]);

  assign prep_begin = (prep_state == P_WAIT) && buffer_free && guard == GUARD_W'(GUARD_CYCLES);
  assign preparing = (prep_state == P_RUN);
  assign prep_finished = preparing && !line_start && !line_busy &&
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
        event_lap[b] <= '0;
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
            line_start <= !prep_skip;
            active[prep_buffer] <= !prep_skip;
            event_ctx[prep_buffer] <= prep_ctx;
            event_lap[prep_buffer] <= prep_count;
            lines_ready <= '0;
            first_done <= '0;
            prep_state <= prep_skip ? P_SKIP : P_RUN;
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

        P_SKIP: begin
          ctl.prep_done <= 1'b1;
          prep_state <= P_IDLE;
        end

        default: prep_state <= P_IDLE;
      endcase
    end
  end

  // event constants, fixed when the preparation starts
  logic const_valid;
  logic [SCALE_W-1:0] line_scale;
  logic signed [DIR_W-1:0] line_sine;
  logic signed [DIR_W-1:0] line_cosine;
  logic [HALF_STEP_W-1:0] line_half;
  logic [ENTRY_STEP_W-1:0] line_entry;

  always_ff @(posedge clk) begin
    if (prep_begin) begin
      event_kind[prep_buffer] <= probe_kind;
      event_count[prep_buffer] <= probe_count;
      event_pitch[prep_buffer] <= probe_pitch;
      event_radius[prep_buffer] <= probe_radius;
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

  // event and line constants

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
      .job_read   (line_read),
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

  // seed jobs
  logic job_pop;
  job_t job_head;
  logic select_buffer;
  logic item_valid;
  seed_item_t item;
  logic item_odd_valid;
  seed_item_t item_odd;

  hbf_geom_issue u_issue (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_allocated   (ctl.ctx_allocated),
      .ctx_cfg         (ctl.ctx_cfg),
      .loaded_block    (seed.loaded_block),
      .active          (active),
      .event_ctx       (event_ctx),
      .event_count     (event_count),
      .event_scale     (event_scale),
      .event_sine      (event_sine),
      .event_cosine    (event_cosine),
      .event_last_block(event_last_block),
      .preparing       (preparing),
      .prep_begin      (prep_begin),
      .prep_buffer     (prep_buffer),
      .lines_ready     (lines_ready),
      .port_take       (port_take),
      .port_addr       (port_addr),
      .table_read      (table_read),
      .table_read_addr (table_read_addr),
      .table_odd_read  (table_odd_read),
      .table_odd_addr  (table_odd_addr),
      .table_x         (table_x),
      .table_z         (table_z),
      .table_nx        (table_nx),
      .table_nz        (table_nz),
      .table_odd_x     (table_odd_x),
      .table_odd_z     (table_odd_z),
      .table_odd_nx    (table_odd_nx),
      .table_odd_nz    (table_odd_nz),
      .line_write      (line_write),
      .line_index      (line_index),
      .line_const      (line_const),
      .base_inject     (base_inject),
      .base_item       (base_item),
      .job_pop         (job_pop),
      .job_head        (job_head),
      .line_read       (line_read),
      .select_buffer   (select_buffer),
      .item_valid      (item_valid),
      .item            (item),
      .item_odd_valid  (item_odd_valid),
      .item_odd        (item_odd)
  );

  // two seed pipelines, even and odd elements
  logic result_valid;
  seed_result_t result;
  logic result_odd_valid;
  seed_result_t result_odd;

  hbf_geom_seed u_seed (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (item_valid),
      .item     (item),
      .out_valid(result_valid),
      .result   (result)
  );

  hbf_geom_seed u_seed_odd (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (item_odd_valid),
      .item     (item_odd),
      .out_valid(result_odd_valid),
      .result   (result_odd)
  );

  // rows, setup and done to the engines
  logic collect_done;
  logic collect_buffer;

  hbf_geom_collect u_collect (
      .clk             (clk),
      .rst_n           (rst_n),
      .ctx_cfg         (ctl.ctx_cfg),
      .seed            (seed),
      .event_ctx       (event_ctx),
      .event_entry     (event_entry),
      .event_half      (event_half),
      .event_lap       (event_lap),
      .eng_left        (eng_left),
      .preparing       (preparing),
      .prep_buffer     (prep_buffer),
      .result_valid    (result_valid),
      .result          (result),
      .result_odd_valid(result_odd_valid),
      .result_odd      (result_odd),
      .job_head        (job_head),
      .job_pop         (job_pop),
      .collect_done    (collect_done),
      .collect_buffer  (collect_buffer),
      .first_done_pulse(first_done_pulse)
  );

  // seed jobs in flight per buffer; a new event is prepared in a buffer only
  // when none is left, so a late re-seed never lands on its first seeds
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int b = 0; b < 2; b++) begin
        jobs_in_flight[b] <= '0;
      end
    end else begin
      for (int b = 0; b < 2; b++) begin
        jobs_in_flight[b] <= jobs_in_flight[b] +
            JOB_COUNT_W'(line_read && select_buffer == b[0]) -
            JOB_COUNT_W'(collect_done && collect_buffer == b[0]);
      end
    end
  end

endmodule
