module hbf_geom_issue #(
    localparam int unsigned TABLE_ADDR_W = $clog2(hbf_pkg::PROBES * hbf_pkg::MAX_ELEMENTS)
) (
    input logic clk,
    input logic rst_n,
    input logic [hbf_pkg::CONTEXTS-1:0] ctx_allocated,
    input hbf_pkg::event_cfg_t ctx_cfg[hbf_pkg::CONTEXTS],
    input logic [hbf_geom_pkg::BLOCK_W-1:0] loaded_block[hbf_pkg::ENGINES][hbf_pkg::SLOTS],
    input logic active[2],
    input hbf_pkg::ctx_t event_ctx[2],
    input logic [hbf_geom_pkg::ELEMENT_COUNT_W-1:0] event_count[2],
    input logic [hbf_geom_pkg::SCALE_W-1:0] event_scale[2],
    input logic signed [hbf_geom_pkg::DIR_W-1:0] event_sine[2],
    input logic signed [hbf_geom_pkg::DIR_W-1:0] event_cosine[2],
    input logic [hbf_geom_pkg::BLOCK_NUM_W-1:0] event_last_block[2],
    input logic preparing,
    input logic prep_begin,
    input logic prep_buffer,
    input logic [hbf_pkg::LINE_W:0] lines_ready,
    input logic port_take,
    input logic [TABLE_ADDR_W-1:0] port_addr,
    output logic table_read,
    output logic [TABLE_ADDR_W-1:0] table_read_addr,
    output logic table_odd_read,
    output logic [TABLE_ADDR_W-1:0] table_odd_addr,
    input hbf_pkg::pos_t table_x,
    input hbf_pkg::pos_t table_z,
    input logic signed [hbf_geom_pkg::NORMAL_W-1:0] table_nx,
    input logic signed [hbf_geom_pkg::NORMAL_W-1:0] table_nz,
    input hbf_pkg::pos_t table_odd_x,
    input hbf_pkg::pos_t table_odd_z,
    input logic signed [hbf_geom_pkg::NORMAL_W-1:0] table_odd_nx,
    input logic signed [hbf_geom_pkg::NORMAL_W-1:0] table_odd_nz,
    input logic line_write,
    input logic [hbf_pkg::LINE_W-1:0] line_index,
    input hbf_geom_pkg::line_const_t line_const,
    input logic base_inject,
    input hbf_geom_pkg::seed_item_t base_item,
    input logic job_pop,
    output hbf_geom_pkg::job_t job_head,
    output logic line_read,
    output logic select_buffer,
    output logic item_valid,
    output hbf_geom_pkg::seed_item_t item,
    output logic item_odd_valid,
    output hbf_geom_pkg::seed_item_t item_odd
);

  import hbf_pkg::*;
  import hbf_geom_pkg::*;

  localparam int unsigned LINE_WORDS = 2 * MAX_LINES;
  localparam int unsigned ITEMS = GROUPS * LANES;
  localparam int unsigned ITEM_W = $clog2(ITEMS + 1);
  localparam int unsigned JOB_DEPTH = 4;
  localparam int unsigned JOB_PTR_W = $clog2(JOB_DEPTH);
  localparam int unsigned ENGINE_BITS = $clog2(ENGINES);
  localparam int unsigned OFFSET_W = AP_CENTER_W + 2;

  // line constants of both buffers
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

  // jobs handed to the collector
  job_t job_queue[JOB_DEPTH];
  logic job_push;
  logic job_full;
  logic [JOB_PTR_W:0] job_write_ptr;
  logic [JOB_PTR_W:0] job_read_ptr;
  job_t job_new;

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
  logic started[2][MAX_LINES];
  logic [BLOCK_NUM_W-1:0] next_block[2][MAX_LINES];
  logic [LINE_W:0] first_issued;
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
        if (active[b] && ctx_allocated[event_ctx[b]] && started[b][l] &&
            next_block[b][l] <= event_last_block[b] && next_block[b][l] != '0 &&
            loaded_block[engine][slot] == {b[0], next_block[b][l] - 1'b1}) begin
          reseed_found  = 1'b1;
          reseed_buffer = b[0];
          reseed_line   = LINE_W'(l);
        end
      end
    end
  end

  assign first_ready   = preparing && (first_issued < lines_ready);
  assign select_buffer = reseed_found ? reseed_buffer : prep_buffer;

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
  logic [2*AP_CENTER_W-1:0] job_aperture_unused;
  logic signed [AP_CENTER_W-1:0] job_center;
  logic [ELEMENT_COUNT_W-1:0] job_limit;
  logic [ITEM_W-1:0] job_item;
  logic job_focal;

  assign job_aperture_unused = {job_const.ap_center0, job_const.ap_center_step};
  assign line_read = (job_state == J_IDLE) && !job_full && (reseed_found || first_ready);
  assign line_read_addr = reseed_found ? {reseed_buffer, reseed_line} :
      {prep_buffer, LINE_W'(first_issued)};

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
      if (prep_begin) begin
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

  // the first window end takes the elements that hold lanes, around the
  // aperture centre clamped to them
  always_ff @(posedge clk) begin
    if (job_state == J_START) begin
      logic [ELEMENT_COUNT_W-1:0] limit;
      logic signed [AP_CENTER_W-1:0] last;
      limit = (event_count[job_buffer] > ELEMENT_COUNT_W'(CHANNELS)) ? ELEMENT_COUNT_W'(CHANNELS) :
          event_count[job_buffer];
      last = AP_CENTER_W'({1'b0, limit} - 1'b1) <<< CENTER_FRAC_W;
      job_limit <= limit;
      if (line_read_data.ap_center0 < 0) begin
        job_center <= '0;
      end else if (line_read_data.ap_center0 > last) begin
        job_center <= last;
      end else begin
        job_center <= line_read_data.ap_center0;
      end
    end
  end

  logic [PROBE_W-1:0] job_probe;
  depth_t job_samples;
  tx_mode_e job_tx_mode;
  pos_t job_origin_x;
  pos_t job_source_x;
  pos_t job_source_z;

  assign job_probe = ctx_cfg[event_ctx[job_buffer]].probe;
  assign job_samples = ctx_cfg[event_ctx[job_buffer]].samples;
  assign job_tx_mode = ctx_cfg[event_ctx[job_buffer]].tx_mode;
  assign job_origin_x = ctx_cfg[event_ctx[job_buffer]].tx_origin_x;
  assign job_source_x = ctx_cfg[event_ctx[job_buffer]].tx_source_x;
  assign job_source_z = ctx_cfg[event_ctx[job_buffer]].tx_source_z;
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

  always_comb begin
    logic signed [OFFSET_W-1:0] offset;
    item = '0;
    item.kind = issue_kind;
    item.tag.engine = ENGINE_W'(job_line % ENGINES);
    item.tag.buffer = job_buffer;
    item.tag.slot = SLOT_W'(job_line >> ENGINE_BITS);
    item.tag.group = GROUP_W'(issue_element >> LANE_W);
    item.tag.lane = issue_element[LANE_W-1:0];
    item.tag.block = job_block;
    offset = (OFFSET_W'(issue_element) <<< CENTER_FRAC_W) - OFFSET_W'(job_center);
    item.tag.in_aperture = (ELEMENT_COUNT_W'(issue_element) < job_limit) &&
        (offset <= OFFSET_W'(FIRST_BOUND_REACH)) && (offset >= -OFFSET_W'(FIRST_BOUND_REACH));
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
    item_odd.tag.lane = issue_element[LANE_W-1:0] | LANE_W'(1);
    offset = offset + (OFFSET_W'(1) <<< CENTER_FRAC_W);
    item_odd.tag.in_aperture = (ELEMENT_COUNT_W'(issue_element) + 1'b1 < job_limit) &&
        (offset <= OFFSET_W'(FIRST_BOUND_REACH)) && (offset >= -OFFSET_W'(FIRST_BOUND_REACH));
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

endmodule
