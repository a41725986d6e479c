module hbf_ctl_span
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
  import hbf_ctl_pkg::*;
  import hbf_ctl_span_pkg::*;
  import hbf_ctl_span_cone_pkg::*;
#(
    parameter int unsigned RATE_LIMIT_KHZ = 40984,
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
    output check_reason_e fail_reason,
    output logic [CHECK_SPAN_W-1:0] span_max,
    output logic [ENTRY_W-1:0] span_entry,

    // engine-lag figures of every entry walked without a break
    output logic figure_valid,
    output logic [ENTRY_W-1:0] figure_entry,
    output logic signed [SPAN_SCHEDULE_W-1:0] figure_start,
    output logic signed [SPAN_SCHEDULE_W-1:0] figure_end,
    output logic [SPAN_SCHEDULE_W-1:0] figure_behind,
    output logic [5:0] figure_lines,
    output logic [FS_KHZ_W-1:0] figure_fs,
    output logic [ENTRY_STEP_W-1:0] figure_entry_step
);

  localparam int unsigned SPAN_WORDS = 10;
  localparam int unsigned LINE_ADDR_W = (MAX_LINES > 1) ? $clog2(MAX_LINES) : 1;
  localparam int unsigned ENGINE_SHIFT = $clog2(ENGINES);
  localparam int unsigned SPAN_VALUE_W = VALUE_W - 13;
  localparam int unsigned SCHEDULE_W = SPAN_SCHEDULE_W;
  localparam int unsigned CHECK_SPAN_MAX = 2 ** CHECK_SPAN_W - 1;

  typedef enum logic [2:0] {
    S_IDLE,
    S_READ,
    S_LINES_START,
    S_LINES,
    S_CONST,
    S_WALK,
    S_NEXT
  } state_e;

  typedef enum logic [2:0] {
    U_IDLE,
    U_READ,
    U_CAPTURE,
    U_REQUEST,
    U_WAIT,
    U_DONE
  } setup_e;

  state_e state;
  logic [SEQ_LEN_W-1:0] entry_count;
  logic [ENTRY_W-1:0] entry;
  event_cfg_t cfg;
  logic [EVENT_WORD_W-1:0] read_word;
  logic reading;
  logic ret_valid;
  logic [EVENT_WORD_W-1:0] ret_word;
  logic ret_last;
  logic span_found;
  logic lag_found;
  line_t last_line;

  assign last_line = line_t'(cfg.lines - 1'b1);

  // tables, and the event and line constants
  logic line_start;
  logic line_busy;
  logic scale_run;
  probe_kind_e kind;
  logic [ELEMENT_COUNT_W-1:0] elements;
  logic [ELEMENT_COUNT_W-1:0] lane_elements;
  logic const_valid;
  logic [HALF_STEP_W-1:0] line_half;
  logic line_write;
  depth_t line_focal;
  logic [SCALE_W-1:0] scale;
  logic [HALF_STEP_W-1:0] half_step;
  logic [ENTRY_STEP_W-1:0] entry_step;
  logic signed [DIR_W-1:0] tx_sine;
  logic signed [DIR_W-1:0] tx_cosine;
  logic signed [COORD_W-1:0] source_x;
  logic signed [COORD_W-1:0] source_z;
  logic signed [COORD_W-1:0] origin_x;
  logic signed [COORD_W-1:0] center_z;
  logic signed [COORD_W-1:0] surface_z;
  depth_t focal_sample;
  logic line_re;
  logic [LINE_ADDR_W-1:0] line_raddr;
  line_const_t line_rdata;
  logic setup_element_re;
  logic [ELEMENT_ADDR_W-1:0] setup_element_raddr;
  logic walk_element_re;
  logic [ELEMENT_ADDR_W-1:0] walk_element_raddr;
  pos_t element_x;
  pos_t element_z;
  logic cone_re[CONE_READS];
  logic [ELEMENT_ADDR_W-1:0] cone_raddr[CONE_READS];
  pos_t cone_x[CONE_READS];
  pos_t cone_z[CONE_READS];
  logic signed [NORMAL_W-1:0] cone_nx[CONE_READS];
  logic signed [NORMAL_W-1:0] cone_nz[CONE_READS];
  logic bound_start;
  line_bounds_t setup;

  assign line_start = (state == S_LINES_START);
  assign scale_run  = (state == S_CONST);

  hbf_ctl_span_event u_event (
      .clk                (clk),
      .rst_n              (rst_n),
      .tbl_valid          (tbl_valid),
      .tbl_id             (tbl_id),
      .tbl_index          (tbl_index),
      .tbl_data           (tbl_data),
      .cfg                (cfg),
      .line_start         (line_start),
      .line_busy          (line_busy),
      .scale_run          (scale_run),
      .scale_done         (bound_start),
      .kind               (kind),
      .elements           (elements),
      .lane_elements      (lane_elements),
      .const_valid        (const_valid),
      .line_half          (line_half),
      .line_write         (line_write),
      .line_focal         (line_focal),
      .scale              (scale),
      .half_step          (half_step),
      .entry_step         (entry_step),
      .tx_sine            (tx_sine),
      .tx_cosine          (tx_cosine),
      .source_x           (source_x),
      .source_z           (source_z),
      .origin_x           (origin_x),
      .center_z           (center_z),
      .surface_z          (surface_z),
      .focal_line         (setup.line),
      .focal_sample       (focal_sample),
      .line_re            (line_re),
      .line_raddr         (line_raddr),
      .line_rdata         (line_rdata),
      .setup_element_re   (setup_element_re),
      .setup_element_raddr(setup_element_raddr),
      .walk_element_re    (walk_element_re),
      .walk_element_raddr (walk_element_raddr),
      .element_x          (element_x),
      .element_z          (element_z),
      .cone_re            (cone_re),
      .cone_raddr         (cone_raddr),
      .cone_x             (cone_x),
      .cone_z             (cone_z),
      .cone_nx            (cone_nx),
      .cone_nz            (cone_nz)
  );

  // checkpoints
  logic   depths_busy;
  logic   walk_start;
  logic   advance;
  logic   point_valid;
  depth_t point;
  logic   point_last;

  hbf_ctl_span_depths u_depths (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (state == S_READ),
      .samples    (cfg.samples),
      .elements   (elements),
      .tx_mode    (cfg.tx_mode),
      .const_valid(const_valid),
      .line_half  (line_half),
      .line_write (line_write),
      .line_focal (line_focal),
      .busy       (depths_busy),
      .start      (walk_start),
      .advance    (advance),
      .point_valid(point_valid),
      .point      (point),
      .point_last (point_last)
  );

  // line setup, one line after another beside the first checkpoints
  setup_e setup_state;
  line_t setup_line;
  line_const_t setup_const;
  logic setup_all;
  logic setup_req;
  logic setup_ready;
  logic setup_root_valid;
  logic [ROOT_IN_W-1:0] setup_root_operand;
  root_tag_t setup_root_tag;
  logic setup_valid;
  logic setup_read;

  assign setup_req  = setup_state == U_REQUEST;
  assign setup_read = setup_state == U_READ;
  assign setup_all  = (setup_state == U_WAIT) && setup_valid && (setup.line == last_line);
  assign walk_start = bound_start;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      setup_state <= U_IDLE;
      setup_line  <= '0;
    end else if (bound_start) begin
      setup_state <= U_READ;
      setup_line  <= '0;
    end else begin
      case (setup_state)
        U_READ: setup_state <= U_CAPTURE;
        U_CAPTURE: setup_state <= U_REQUEST;
        U_REQUEST: begin
          if (setup_ready) begin
            setup_line  <= setup_line + 1'b1;
            setup_state <= (setup_line == last_line) ? U_WAIT : U_READ;
          end
        end
        U_WAIT: if (setup_all) setup_state <= U_DONE;
        default: ;
      endcase
    end
    if (setup_state == U_CAPTURE) begin
      setup_const <= line_rdata;
    end
  end

  // square root of the setup and the stations, which never overlap
  logic walk_root_valid;
  logic [ROOT_IN_W-1:0] walk_root_operand;
  root_tag_t walk_root_tag;
  logic result_valid;
  logic [ROOT_W-1:0] result_root;
  logic [$bits(root_tag_t)-1:0] result_bits;
  logic shared_root_valid;
  logic [ROOT_IN_W-1:0] shared_root_operand;
  root_tag_t shared_root_tag;

  assign shared_root_valid = setup_root_valid || walk_root_valid;
  assign shared_root_operand = setup_root_valid ? setup_root_operand : walk_root_operand;
  assign shared_root_tag = setup_root_valid ? setup_root_tag : walk_root_tag;

  hbf_geom_sqrt #(
      .IN_W (ROOT_IN_W),
      .TAG_W($bits(root_tag_t))
  ) u_sqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (shared_root_valid),
      .operand  (shared_root_operand),
      .in_tag   (shared_root_tag),
      .out_valid(result_valid),
      .root     (result_root),
      .out_tag  (result_bits)
  );

  hbf_ctl_span_setup u_setup (
      .clk          (clk),
      .rst_n        (rst_n),
      .tx_mode      (cfg.tx_mode),
      .probe        (cfg.probe),
      .samples      (cfg.samples),
      .lane_elements(lane_elements),
      .scale        (scale),
      .tx_sine      (tx_sine),
      .tx_cosine    (tx_cosine),
      .source_x     (source_x),
      .source_z     (source_z),
      .origin_x     (origin_x),
      .delay_offset (cfg.delay_offset),
      .req_valid    (setup_req),
      .req_ready    (setup_ready),
      .req_line     (setup_const),
      .req_tag      (setup_line),
      .element_re   (setup_element_re),
      .element_raddr(setup_element_raddr),
      .element_x    (element_x),
      .element_z    (element_z),
      .root_valid   (setup_root_valid),
      .root_operand (setup_root_operand),
      .root_tag     (setup_root_tag),
      .result_valid (result_valid),
      .result_root  (result_root),
      .result_tag   (root_tag_t'(result_bits)),
      .setup_valid  (setup_valid),
      .setup        (setup)
  );

  // stations, directivity ranges and interval ends
  logic walk_busy;
  logic walk_line_re;
  logic [LINE_ADDR_W-1:0] walk_line_raddr;
  logic end_valid;
  line_end_t line_end;
  depth_t first_depth;
  depth_t last_depth;
  logic close;

  hbf_ctl_span_walk u_walk (
      .clk           (clk),
      .rst_n         (rst_n),
      .kind          (kind),
      .probe         (cfg.probe),
      .tx_mode       (cfg.tx_mode),
      .last_line     (last_line),
      .elements      (elements),
      .lane_elements (lane_elements),
      .scale         (scale),
      .dir_cos       (cfg.dir_cos),
      .half_step     (half_step),
      .tx_sine       (tx_sine),
      .tx_cosine     (tx_cosine),
      .source_x      (source_x),
      .source_z      (source_z),
      .origin_x      (origin_x),
      .center_z      (center_z),
      .surface_z     (surface_z),
      .setup_valid   (setup_valid),
      .setup         (setup),
      .start         (walk_start),
      .stop          (span_found),
      .busy          (walk_busy),
      .stations_start(setup_all),
      .line_hold     (setup_read),
      .point_valid   (point_valid),
      .point         (point),
      .point_last    (point_last),
      .advance       (advance),
      .line_re       (walk_line_re),
      .line_raddr    (walk_line_raddr),
      .line_rdata    (line_rdata),
      .element_re    (walk_element_re),
      .element_raddr (walk_element_raddr),
      .element_x     (element_x),
      .element_z     (element_z),
      .cone_re       (cone_re),
      .cone_raddr    (cone_raddr),
      .cone_x        (cone_x),
      .cone_z        (cone_z),
      .cone_nx       (cone_nx),
      .cone_nz       (cone_nz),
      .root_valid    (walk_root_valid),
      .root_operand  (walk_root_operand),
      .root_tag      (walk_root_tag),
      .result_valid  (result_valid),
      .result_root   (result_root),
      .result_tag    (root_tag_t'(result_bits)),
      .end_valid     (end_valid),
      .line_end      (line_end),
      .first_depth   (first_depth),
      .last_depth    (last_depth),
      .close         (close)
  );

  // line constant port, one user per phase
  assign line_re = setup_read || walk_line_re;
  assign line_raddr = setup_read ? LINE_ADDR_W'(setup_line) : walk_line_raddr;

  // span and lag of every interval
  logic [SLOT_W:0] per_engine;
  logic bound_busy;
  logic bound_valid;
  logic [1:0] span_any;
  logic [SPAN_VALUE_W-1:0] span_value[2];
  logic span_fail;
  logic lag_fail;
  logic signed [SCHEDULE_W-1:0] lag_behind[2];
  logic signed [SCHEDULE_W-1:0] schedule;

  // registered ahead of the step multiplier of the bound
  always_ff @(posedge clk) begin
    per_engine <= (SLOT_W + 1)'((7'(cfg.lines) + 7'(ENGINES - 1)) >> ENGINE_SHIFT);
  end

  hbf_ctl_span_bound #(
      .RATE_LIMIT_KHZ(RATE_LIMIT_KHZ),
      .SPAN_LIMIT    (SPAN_LIMIT)
  ) u_bound (
      .clk              (clk),
      .rst_n            (rst_n),
      .start            (bound_start),
      .tx_mode          (cfg.tx_mode),
      .per_engine       (per_engine),
      .fs_khz           (cfg.fs_khz),
      .entry_step       (entry_step),
      .delay_offset     (cfg.delay_offset),
      .line_valid       (setup_valid),
      .line_index       (setup.line),
      .line_first_bound (setup.first_bound),
      .line_focal_sample(focal_sample),
      .line_focal_jump  (setup.focal_jump),
      .first_depth      (first_depth),
      .last_depth       (last_depth),
      .end_valid        (end_valid),
      .line_end         (line_end),
      .close            (close),
      .busy             (bound_busy),
      .result_valid     (bound_valid),
      .span_any         (span_any),
      .span_value       (span_value),
      .span_fail        (span_fail),
      .lag_fail         (lag_fail),
      .lag_behind       (lag_behind),
      .schedule         (schedule)
  );

  // largest lag of the entry and its schedule, for the hold-off figures
  logic schedule_started;

  always_ff @(posedge clk) begin
    if (state == S_READ) begin
      figure_behind <= '0;
    end else if (bound_valid) begin
      logic signed [SCHEDULE_W-1:0] largest;
      largest = $signed(figure_behind);
      for (int side = 0; side < 2; side++) begin
        if (span_any[side] && lag_behind[side] > largest) largest = lag_behind[side];
      end
      figure_behind <= largest;
    end
    if (schedule_started) begin
      figure_start <= schedule;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) schedule_started <= 1'b0;
    else schedule_started <= walk_start;
  end

  assign figure_valid = (state == S_NEXT) && !span_found && !lag_found;
  assign figure_entry = entry;
  assign figure_end = schedule;
  assign figure_lines = cfg.lines;
  assign figure_fs = cfg.fs_khz;
  assign figure_entry_step = entry_step;

  // largest span of the interval, saturated
  logic interval_any;
  logic [CHECK_SPAN_W-1:0] interval_span;

  always_comb begin
    interval_any  = 1'b0;
    interval_span = '0;
    for (int side = 0; side < 2; side++) begin
      logic [CHECK_SPAN_W-1:0] clamped;
      clamped = (span_value[side] > SPAN_VALUE_W'(CHECK_SPAN_MAX)) ? CHECK_SPAN_W'(CHECK_SPAN_MAX) :
          span_value[side][CHECK_SPAN_W-1:0];
      if (span_any[side] && clamped > interval_span) begin
        interval_any  = 1'b1;
        interval_span = clamped;
      end
    end
  end

  // shadow reads of words 0 to 9
  assign re = reading;
  assign raddr = {entry, read_word};

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reading   <= 1'b0;
      read_word <= '0;
      ret_valid <= 1'b0;
      ret_word  <= '0;
      ret_last  <= 1'b0;
    end else begin
      ret_valid <= reading;
      ret_word  <= read_word;
      ret_last  <= reading && (read_word == EVENT_WORD_W'(SPAN_WORDS - 1));
      if ((state == S_IDLE && start && count != '0) ||
          (state == S_NEXT && !span_found && !lag_found &&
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

  // A lag break freezes CHECK_SPAN, and the entry is walked on to its end for
  // a span break, whose code is the lower.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      entry <= '0;
      entry_count <= '0;
      busy <= 1'b0;
      done <= 1'b0;
      fail <= 1'b0;
      fail_index <= '0;
      fail_reason <= REASON_NONE;
      span_found <= 1'b0;
      lag_found <= 1'b0;
      span_max <= '0;
      span_entry <= '0;
    end else begin
      done <= 1'b0;

      if (bound_valid && !span_found && !lag_found) begin
        if (interval_any && interval_span > span_max) begin
          span_max   <= interval_span;
          span_entry <= entry;
        end
        if (span_fail) begin
          span_found <= 1'b1;
        end else if (lag_fail) begin
          lag_found <= 1'b1;
        end
      end else if (bound_valid && lag_found && span_fail) begin
        span_found <= 1'b1;
      end

      case (state)
        S_IDLE: begin
          if (start) begin
            busy <= 1'b1;
            entry <= '0;
            entry_count <= count;
            fail <= 1'b0;
            span_found <= 1'b0;
            lag_found <= 1'b0;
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
        S_LINES: if (!line_busy && !depths_busy && !line_write) state <= S_CONST;
        S_CONST: if (walk_start) state <= S_WALK;
        S_WALK: if (!walk_busy && !bound_busy && setup_state == U_DONE) state <= S_NEXT;
        S_NEXT: begin
          if (span_found || lag_found || SEQ_LEN_W'(entry) + 1'b1 == entry_count) begin
            state <= S_IDLE;
            busy <= 1'b0;
            done <= 1'b1;
            fail <= span_found || lag_found;
            fail_index <= entry;
            fail_reason <= span_found ? REASON_SPAN : lag_found ? REASON_LAG : REASON_NONE;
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
