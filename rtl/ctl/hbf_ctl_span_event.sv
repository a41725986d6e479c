module hbf_ctl_span_event
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
  import hbf_ctl_span_cone_pkg::*;
#(
    localparam int unsigned LINE_ADDR_W = (MAX_LINES > 1) ? $clog2(MAX_LINES) : 1
) (
    input logic clk,
    input logic rst_n,

    // table broadcast
    input logic tbl_valid,
    input table_e tbl_id,
    input logic [TBL_INDEX_W-1:0] tbl_index,
    input logic [31:0] tbl_data,

    // entry under check
    input event_cfg_t cfg,
    input logic line_start,
    output logic line_busy,
    input logic scale_run,
    output logic scale_done,

    output probe_kind_e kind,
    output logic [ELEMENT_COUNT_W-1:0] elements,
    output logic [ELEMENT_COUNT_W-1:0] lane_elements,

    // line constants as they are formed
    output logic const_valid,
    output logic [HALF_STEP_W-1:0] line_half,
    output logic line_write,
    output depth_t line_focal,

    // event constants, held for the walk of the entry
    output logic [SCALE_W-1:0] scale,
    output logic [HALF_STEP_W-1:0] half_step,
    output logic [ENTRY_STEP_W-1:0] entry_step,
    output logic signed [DIR_W-1:0] tx_sine,
    output logic signed [DIR_W-1:0] tx_cosine,
    output logic signed [COORD_W-1:0] source_x,
    output logic signed [COORD_W-1:0] source_z,
    output logic signed [COORD_W-1:0] origin_x,
    output logic signed [COORD_W-1:0] center_z,
    output logic signed [COORD_W-1:0] surface_z,

    input  line_t  focal_line,
    output depth_t focal_sample,

    // line constants of every line of the entry
    input logic line_re,
    input logic [LINE_ADDR_W-1:0] line_raddr,
    output line_const_t line_rdata,

    // element reads of the line setup and the walk
    input logic setup_element_re,
    input logic [ELEMENT_ADDR_W-1:0] setup_element_raddr,
    input logic walk_element_re,
    input logic [ELEMENT_ADDR_W-1:0] walk_element_raddr,
    output pos_t element_x,
    output pos_t element_z,

    // directivity reads
    input logic cone_re[CONE_READS],
    input logic [ELEMENT_ADDR_W-1:0] cone_raddr[CONE_READS],
    output pos_t cone_x[CONE_READS],
    output pos_t cone_z[CONE_READS],
    output logic signed [NORMAL_W-1:0] cone_nx[CONE_READS],
    output logic signed [NORMAL_W-1:0] cone_nz[CONE_READS]
);

  localparam int unsigned CONST_MUL_W = 34;
  localparam int unsigned CONST_WAIT = 5;
  localparam int unsigned CONST_STEP_W = $clog2(CONST_WAIT + 1);
  localparam int unsigned ELEMENT_INDEX_W = $clog2(MAX_ELEMENTS);
  localparam int unsigned LINE_CONST_W = $bits(line_const_t);
  localparam logic signed [2*CONST_MUL_W-1:0] SCALE_HALF = (2 * CONST_MUL_W)'(1) <<< (SCALE_SHIFT - 1);

  // probe and element tables
  logic [ELEMENT_COUNT_W-1:0] probe_count;
  logic [POS_W-1:0] pitch;
  logic [POS_W-1:0] radius;
  logic element_re;
  logic [ELEMENT_ADDR_W-1:0] element_raddr;

  assign elements = (probe_count > ELEMENT_COUNT_W'(MAX_ELEMENTS)) ? ELEMENT_COUNT_W'(MAX_ELEMENTS) :
      probe_count;
  assign lane_elements = (32'(elements) > CHANNELS) ? ELEMENT_COUNT_W'(CHANNELS) : elements;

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
  logic port_take;
  logic [ELEMENT_ADDR_W-1:0] port_addr;
  logic base_inject;
  seed_item_t base_item;
  logic [SCALE_W-1:0] line_scale;
  logic signed [DIR_W-1:0] line_sine;
  logic signed [DIR_W-1:0] line_cosine;
  logic [ENTRY_STEP_W-1:0] line_entry_step;
  logic [LINE_W-1:0] line_index;
  line_const_t line_const;

  assign line_cfg   = event_line_cfg(cfg);
  assign line_focal = line_const.focal_sample;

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
      .job_read   (1'b1),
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

  depth_t focal[MAX_LINES];
  logic unused_line;

  assign unused_line  = ^{base_item};
  assign focal_sample = focal[focal_line];

  always_ff @(posedge clk) begin
    if (const_valid) begin
      scale <= line_scale;
      half_step <= line_half;
      entry_step <= line_entry_step;
      tx_sine <= line_sine;
      tx_cosine <= line_cosine;
    end
    if (base_inject) begin
      source_x <= base_item.origin_x;
      source_z <= base_item.origin_z;
    end
    if (line_write) begin
      focal[line_index] <= line_const.focal_sample;
    end
  end

  logic [LINE_CONST_W-1:0] line_bits;

  hbf_ram_1r1w #(
      .WORDS(MAX_LINES),
      .WIDTH(LINE_CONST_W)
  ) u_line_ram (
      .clk  (clk),
      .re   (line_re),
      .raddr(line_raddr),
      .rdata(line_bits),
      .we   (line_write),
      .waddr(LINE_ADDR_W'(line_index)),
      .wdata(line_const)
  );

  assign line_rdata = line_const_t'(line_bits);

  // transmit origin, convex centre and array surface, scaled
  logic [CONST_STEP_W-1:0] const_step;
  logic const_re;
  pos_t surface_raw;
  logic signed [CONST_MUL_W-1:0] const_a[3];
  logic signed [2*CONST_MUL_W-1:0] const_product[3];
  logic signed [CONST_MUL_W-1:0] radius_negated;

  // the negated radius is registered ahead of its multiplier, because the
  // probe select and the negation would share a cycle with the first stage
  always_ff @(posedge clk) begin
    radius_negated <= -CONST_MUL_W'({1'b0, radius});
  end

  assign const_re   = scale_run && (const_step == '0);
  assign scale_done = scale_run && const_step == CONST_STEP_W'(CONST_WAIT);
  assign const_a[0] = CONST_MUL_W'(cfg.tx_origin_x);
  assign const_a[1] = radius_negated;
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
    end else if (scale_run) begin
      const_step <= const_step + 1'b1;
    end else begin
      const_step <= '0;
    end
    if (scale_run && const_step == CONST_STEP_W'(1)) begin
      surface_raw <= element_z;
    end
    if (scale_done) begin
      origin_x  <= COORD_W'((const_product[0] + SCALE_HALF) >>> SCALE_SHIFT);
      center_z  <= COORD_W'((const_product[1] + SCALE_HALF) >>> SCALE_SHIFT);
      surface_z <= COORD_W'((const_product[2] + SCALE_HALF) >>> SCALE_SHIFT);
    end
  end

  // element port, one user per phase
  always_comb begin
    element_re = port_take || const_re || setup_element_re || walk_element_re;
    if (port_take) begin
      element_raddr = port_addr;
    end else if (const_re) begin
      element_raddr = {cfg.probe, ELEMENT_INDEX_W'(0)};
    end else if (setup_element_re) begin
      element_raddr = setup_element_raddr;
    end else begin
      element_raddr = walk_element_raddr;
    end
  end

endmodule
