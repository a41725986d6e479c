module hbf_ctl_span
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
  import hbf_ctl_pkg::*;
#(
    parameter int unsigned SPAN_LIMIT = 2048
) (
    input logic clk,
    input logic rst_n,

    input logic start,
    input logic [SEQ_LEN_W-1:0] count,

    // shadow bank read port
    output logic re,
    output logic [EVT_ADDR_W-1:0] raddr,
    input logic [31:0] rdata,

    // table broadcast
    input logic tbl_valid,
    input table_e tbl_id,
    input logic [TBL_INDEX_W-1:0] tbl_index,
    input logic [31:0] tbl_data,

    output logic busy,
    output logic done,
    output logic fail,
    output logic [ENTRY_W-1:0] fail_index,
    output logic [15:0] span_max,
    output logic [ENTRY_W-1:0] span_entry
);

  localparam int unsigned SPAN_W = 24;
  localparam int unsigned SPAN_WORDS = 10;
  localparam int unsigned CHECKPOINT_STEP = 256;
  localparam int unsigned SPECIALS = 10;
  localparam int unsigned SPECIAL_W = $clog2(SPECIALS);
  localparam int unsigned CONST_MUL_W = 34;
  localparam int unsigned CONST_WAIT = 5;
  localparam int unsigned SCALE_FRAC_W = 24;
  localparam int unsigned OUTSTANDING_W = 8;
  localparam int unsigned ELEMENT_ADDR_W = $clog2(PROBES * MAX_ELEMENTS);
  localparam int unsigned LINE_CONST_W = $bits(line_const_t);
  localparam int unsigned LINE_ADDR_W = (MAX_LINES > 1) ? $clog2(MAX_LINES) : 1;

  typedef enum logic [2:0] {
    S_IDLE,
    S_READ,
    S_LINES_START,
    S_LINES,
    S_CONST,
    S_BASE,
    S_WALK,
    S_NEXT
  } state_e;

  typedef enum logic [1:0] {
    E_REGULAR,
    E_HALF,
    E_SPECIAL,
    E_END
  } enum_e;

  state_e state;
  enum_e walk;
  logic [SEQ_LEN_W-1:0] entry_count;
  logic [ENTRY_W-1:0] entry;
  event_cfg_t cfg;
  logic [EVENT_WORD_W-1:0] read_word;
  logic reading;
  logic ret_valid;
  logic [EVENT_WORD_W-1:0] ret_word;
  logic ret_last;

  // probe and element tables
  probe_kind_e kind;
  logic [7:0] probe_count;
  logic [23:0] pitch;
  logic [23:0] radius;
  logic [7:0] elements;
  logic element_re;
  logic [ELEMENT_ADDR_W-1:0] element_raddr;
  pos_t element_x;
  pos_t element_z;

  assign elements = (probe_count > 8'd128) ? 8'd128 : probe_count;

  // directivity reads, not yet used by the walk
  logic cone_re[hbf_ctl_span_cone_pkg::CONE_READS];
  logic [ELEMENT_ADDR_W-1:0] cone_raddr[hbf_ctl_span_cone_pkg::CONE_READS];
  pos_t cone_x[hbf_ctl_span_cone_pkg::CONE_READS];
  pos_t cone_z[hbf_ctl_span_cone_pkg::CONE_READS];
  logic signed [NORMAL_W-1:0] cone_nx[hbf_ctl_span_cone_pkg::CONE_READS];
  logic signed [NORMAL_W-1:0] cone_nz[hbf_ctl_span_cone_pkg::CONE_READS];
  logic unused_cone;

  assign cone_re = '{default: 1'b0};
  assign cone_raddr = '{default: '0};
  assign unused_cone = ^{cone_x[0], cone_z[0], cone_nx[0], cone_nz[0], cone_x[1], cone_z[1],
                         cone_nx[1], cone_nz[1]};

  hbf_ctl_span_tables u_tables (
      .clk          (clk),
      .rst_n        (rst_n),
      .tbl_valid    (tbl_valid),
      .tbl_id       (tbl_id),
      .tbl_index    (tbl_index),
      .tbl_data     (tbl_data),
      .probe        (cfg.probe),
      .kind         (kind),
      .count        (probe_count),
      .pitch        (pitch),
      .radius       (radius),
      .element_re   (element_re),
      .element_raddr(element_raddr),
      .element_x    (element_x),
      .element_z    (element_z),
      .cone_re      (cone_re),
      .cone_raddr   (cone_raddr),
      .cone_x       (cone_x),
      .cone_z       (cone_z),
      .cone_nx      (cone_nx),
      .cone_nz      (cone_nz)
  );

  // event and line constants
  line_cfg_t line_cfg;
  logic line_start;
  logic port_take;
  logic [8:0] port_addr;
  logic base_inject;
  seed_item_t base_item;
  logic const_valid;
  logic [SCALE_W-1:0] line_scale;
  logic signed [DIR_W-1:0] line_sine;
  logic signed [DIR_W-1:0] line_cosine;
  logic [23:0] line_half;
  logic [7:0] line_entry_step;
  logic line_write;
  logic [LINE_W-1:0] line_index;
  line_const_t line_const;
  logic line_busy;

  always_comb begin
    line_cfg.probe = cfg.probe;
    line_cfg.tx_mode = cfg.tx_mode;
    line_cfg.lines = cfg.lines;
    line_cfg.samples = cfg.samples;
    line_cfg.fs_khz = cfg.fs_khz;
    line_cfg.sound_mps = cfg.sound_mps;
    line_cfg.line_pos0 = cfg.line_pos0;
    line_cfg.line_pos_step = cfg.line_pos_step;
    line_cfg.steer0 = cfg.steer0;
    line_cfg.steer_step = cfg.steer_step;
    line_cfg.tx_origin_x = cfg.tx_origin_x;
    line_cfg.tx_source_x = cfg.tx_source_x;
    line_cfg.tx_source_z = cfg.tx_source_z;
    line_cfg.tx_angle = cfg.tx_angle;
    line_cfg.fnum = cfg.fnum;
  end

  assign line_start = (state == S_LINES_START);

  hbf_geom_line u_line (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (line_start),
      .cfg        (line_cfg),
      .kind       (kind),
      .count      (probe_count),
      .pitch      (pitch),
      .radius     (radius),
      .port_take  (port_take),
      .port_addr  (port_addr),
      .port_x     (element_x),
      .port_z     (element_z),
      .base_inject(base_inject),
      .base_item  (base_item),
      .const_valid(const_valid),
      .scale      (line_scale),
      .tx_sine    (line_sine),
      .tx_cosine  (line_cosine),
      .half_step  (line_half),
      .entry_step (line_entry_step),
      .line_write (line_write),
      .line_index (line_index),
      .line_const (line_const),
      .busy       (line_busy)
  );

  logic [SCALE_W-1:0] scale;
  logic [23:0] half_step;
  logic signed [DIR_W-1:0] tx_sine;
  logic signed [DIR_W-1:0] tx_cosine;
  logic signed [COORD_W-1:0] source_x;
  logic signed [COORD_W-1:0] source_z;

  always_ff @(posedge clk) begin
    if (const_valid) begin
      scale <= line_scale;
      half_step <= line_half;
      tx_sine <= line_sine;
      tx_cosine <= line_cosine;
    end
    if (base_inject) begin
      source_x <= base_item.origin_x;
      source_z <= base_item.origin_z;
    end
  end

  // line constants of every line of the entry
  logic line_re;
  logic [LINE_ADDR_W-1:0] line_raddr;
  logic [LINE_CONST_W-1:0] line_rdata;

  hbf_ram_1r1w #(
      .WORDS(MAX_LINES),
      .WIDTH(LINE_CONST_W)
  ) u_line_ram (
      .clk  (clk),
      .re   (line_re),
      .raddr(line_raddr),
      .rdata(line_rdata),
      .we   (line_write),
      .waddr(LINE_ADDR_W'(line_index)),
      .wdata(line_const)
  );

  // special checkpoint depths
  logic div_active;
  logic half_pending;
  logic half_valid;
  depth_t half_depth;
  logic [SPECIAL_W-1:0] special_kind;
  logic [LINE_W-1:0] special_line;
  logic special_valid;
  depth_t special_depth;

  hbf_ctl_span_limits u_limits (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (state == S_READ),
      .elements     (elements),
      .samples      (cfg.samples),
      .tx_mode      (cfg.tx_mode),
      .const_valid  (const_valid),
      .line_half    (line_half),
      .half_step    (half_step),
      .line_write   (line_write),
      .line_index   (line_index),
      .line_const   (line_const),
      .crossing_busy(div_active),
      .half_pending (half_pending),
      .half_valid   (half_valid),
      .half_depth   (half_depth),
      .special_line (special_line),
      .special_kind (special_kind),
      .special_valid(special_valid),
      .special_depth(special_depth)
  );

  logic unused_line;

  assign unused_line = ^{base_item, line_entry_step};

  // transmit origin, convex centre and array surface, scaled
  logic [2:0] const_step;
  logic const_re;
  pos_t surface_raw;
  logic signed [CONST_MUL_W-1:0] const_a[3];
  logic signed [2*CONST_MUL_W-1:0] const_product[3];
  logic signed [COORD_W-1:0] origin_x;
  logic signed [COORD_W-1:0] center_z;
  logic signed [COORD_W-1:0] surface_z;

  assign const_re = (state == S_CONST) && (const_step == '0);
  assign const_a[0] = CONST_MUL_W'(cfg.tx_origin_x);
  assign const_a[1] = -CONST_MUL_W'({1'b0, radius});
  assign const_a[2] = CONST_MUL_W'(surface_raw);

  for (genvar k = 0; k < 3; k++) begin : g_const_mul
    hbf_geom_mul #(
        .A_W(CONST_MUL_W),
        .B_W(CONST_MUL_W)
    ) u_mul (
        .clk    (clk),
        .a      (const_a[k]),
        .b      (CONST_MUL_W'({1'b0, scale})),
        .product(const_product[k])
    );
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      const_step <= '0;
    end else if (state == S_CONST) begin
      const_step <= const_step + 1'b1;
    end else begin
      const_step <= '0;
    end
    if (state == S_CONST && const_step == 3'd1) begin
      surface_raw <= element_z;
    end
    if (state == S_CONST && const_step == 3'(CONST_WAIT)) begin
      origin_x  <= COORD_W'((const_product[0] + (1 <<< (SCALE_FRAC_W - 1))) >>> SCALE_FRAC_W);
      center_z  <= COORD_W'((const_product[1] + (1 <<< (SCALE_FRAC_W - 1))) >>> SCALE_FRAC_W);
      surface_z <= COORD_W'((const_product[2] + (1 <<< (SCALE_FRAC_W - 1))) >>> SCALE_FRAC_W);
    end
  end

  // element port: line constants, then the scaled constants, then the walk
  logic point_re;
  logic [ELEMENT_ADDR_W-1:0] point_raddr;

  always_comb begin
    element_re = port_take || const_re || point_re;
    if (port_take) begin
      element_raddr = ELEMENT_ADDR_W'(port_addr);
    end else if (const_re) begin
      element_raddr = {cfg.probe, 7'd0};
    end else begin
      element_raddr = point_raddr;
    end
  end

  // checkpoint walk
  logic job_valid;
  logic job_base;
  logic job_last;
  depth_t job_depth;
  logic checkpoint_run;
  logic [1:0] tick;
  logic [LINE_W-1:0] walk_line;
  depth_t walk_depth;
  logic [DEPTH_W:0] regular_depth;
  logic special_last;
  logic [LINE_W-1:0] last_line;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic span_valid;
  logic span_any;
  logic signed [SPAN_W-1:0] span_value;
  logic span_fail;
  logic fail_found;
  logic [15:0] span_clamped;

  assign last_line = LINE_W'(cfg.lines - 1'b1);
  assign special_last = (special_line == last_line) && (special_kind == SPECIAL_W'(SPECIALS - 1));
  assign line_re = checkpoint_run && (tick == 2'd0);
  assign line_raddr = LINE_ADDR_W'(walk_line);
  assign job_valid = (state == S_BASE) || (checkpoint_run && tick == 2'd1);
  assign job_base = (state == S_BASE);
  assign job_last = (walk_line == last_line);
  assign job_depth = walk_depth;
  assign span_fail = span_valid && span_any && (span_value > SPAN_W'(SPAN_LIMIT));
  assign span_clamped = (span_value > SPAN_W'(16'hffff)) ? 16'hffff : span_value[15:0];

  hbf_ctl_span_point #(
      .SPAN_W(SPAN_W)
  ) u_point (
      .clk          (clk),
      .rst_n        (rst_n),
      .kind         (kind),
      .tx_mode      (cfg.tx_mode),
      .probe        (cfg.probe),
      .elements     (elements),
      .scale        (scale),
      .half_step    (half_step),
      .tx_sine      (tx_sine),
      .tx_cosine    (tx_cosine),
      .source_x     (source_x),
      .source_z     (source_z),
      .origin_x     (origin_x),
      .center_z     (center_z),
      .surface_z    (surface_z),
      .delay_offset (cfg.delay_offset),
      .job_valid    (job_valid),
      .job_base     (job_base),
      .job_last     (job_last),
      .job_depth    (job_depth),
      .job_line     (line_const_t'(line_rdata)),
      .element_re   (point_re),
      .element_raddr(point_raddr),
      .element_x    (element_x),
      .element_z    (element_z),
      .span_valid   (span_valid),
      .span_any     (span_any),
      .span_value   (span_value)
  );

  // shadow reads of words 0 to 9
  assign re = reading;
  assign raddr = {entry, read_word};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading <= 1'b0;
      read_word <= '0;
      ret_valid <= 1'b0;
      ret_word <= '0;
      ret_last <= 1'b0;
    end else begin
      ret_valid <= reading;
      ret_word <= read_word;
      ret_last <= reading && (read_word == EVENT_WORD_W'(SPAN_WORDS - 1));
      if ((state == S_IDLE && start && count != '0) || (state == S_NEXT && !fail_found &&
                                                        SEQ_LEN_W'(entry) + 1'b1 != entry_count)) begin
        reading   <= 1'b1;
        read_word <= '0;
      end else if (reading) begin
        read_word <= read_word + 1'b1;
        if (read_word == EVENT_WORD_W'(SPAN_WORDS - 1)) begin
          reading <= 1'b0;
        end
      end
    end
    if (ret_valid) begin
      cfg <= event_set_word(cfg, ret_word, rdata);
    end
  end

  // entry sequence
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      walk <= E_REGULAR;
      entry <= '0;
      entry_count <= '0;
      busy <= 1'b0;
      done <= 1'b0;
      fail <= 1'b0;
      fail_index <= '0;
      fail_found <= 1'b0;
      span_max <= '0;
      span_entry <= '0;
      checkpoint_run <= 1'b0;
      tick <= '0;
      walk_line <= '0;
      walk_depth <= '0;
      regular_depth <= '0;
      special_line <= '0;
      special_kind <= '0;
      outstanding <= '0;
    end else begin
      done <= 1'b0;

      // results
      if (span_valid && span_any && !fail_found && span_clamped > span_max) begin
        span_max   <= span_clamped;
        span_entry <= entry;
      end
      if (span_fail) begin
        fail_found <= 1'b1;
      end
      if (job_valid && !job_base && job_last && !span_valid) begin
        outstanding <= outstanding + 1'b1;
      end else if (span_valid && !(job_valid && !job_base && job_last)) begin
        outstanding <= outstanding - 1'b1;
      end

      // lines of one checkpoint, one every 4 cycles
      if (checkpoint_run) begin
        tick <= tick + 1'b1;
        if (tick == 2'd3) begin
          if (walk_line == last_line) begin
            checkpoint_run <= 1'b0;
          end
          walk_line <= walk_line + 1'b1;
        end
      end

      case (state)
        S_IDLE: begin
          if (start) begin
            busy <= 1'b1;
            entry <= '0;
            entry_count <= count;
            fail <= 1'b0;
            fail_found <= 1'b0;
            span_max <= '0;
            span_entry <= '0;
            if (count == '0) begin
              done <= 1'b1;
              busy <= 1'b0;
            end else begin
              state <= S_READ;
            end
          end
        end
        S_READ: if (ret_last) state <= S_LINES_START;
        S_LINES_START: state <= S_LINES;
        S_LINES: if (!line_busy && !div_active && !line_write && !half_pending) state <= S_CONST;
        S_CONST: if (const_step == 3'(CONST_WAIT)) state <= S_BASE;
        S_BASE: begin
          state <= S_WALK;
          walk <= E_REGULAR;
          regular_depth <= '0;
          special_line <= '0;
          special_kind <= '0;
        end
        S_WALK: begin
          if (!checkpoint_run) begin
            case (walk)
              E_REGULAR: begin
                if (fail_found) begin
                  walk <= E_END;
                end else if (regular_depth < (DEPTH_W + 1)'(cfg.samples)) begin
                  walk_depth <= depth_t'(regular_depth);
                  regular_depth <= regular_depth + (DEPTH_W + 1)'(CHECKPOINT_STEP);
                  checkpoint_run <= 1'b1;
                  walk_line <= '0;
                  tick <= '0;
                end else begin
                  walk_depth <= cfg.samples - 1'b1;
                  checkpoint_run <= 1'b1;
                  walk_line <= '0;
                  tick <= '0;
                  walk <= E_HALF;
                end
              end
              E_HALF: begin
                if (fail_found) begin
                  walk <= E_END;
                end else begin
                  if (half_valid) begin
                    walk_depth <= half_depth;
                    checkpoint_run <= 1'b1;
                    walk_line <= '0;
                    tick <= '0;
                  end
                  walk <= E_SPECIAL;
                end
              end
              E_SPECIAL: begin
                if (fail_found) begin
                  walk <= E_END;
                end else begin
                  if (special_valid) begin
                    walk_depth <= special_depth;
                    checkpoint_run <= 1'b1;
                    walk_line <= '0;
                    tick <= '0;
                  end
                  if (special_last) begin
                    walk <= E_END;
                  end
                  special_kind <= special_kind + 1'b1;
                  if (special_kind == SPECIAL_W'(SPECIALS - 1)) begin
                    special_kind <= '0;
                    special_line <= special_line + 1'b1;
                  end
                end
              end
              default: begin
                if (outstanding == '0 && !span_valid) begin
                  state <= S_NEXT;
                end
              end
            endcase
          end
        end
        S_NEXT: begin
          if (fail_found || SEQ_LEN_W'(entry) + 1'b1 == entry_count) begin
            state <= S_IDLE;
            busy <= 1'b0;
            done <= 1'b1;
            fail <= fail_found;
            fail_index <= entry;
          end else begin
            entry <= entry + 1'b1;
            state <= S_READ;
          end
        end
        default: state <= S_IDLE;
      endcase
    end
  end

endmodule
