module hbf_ctl_span_tables
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
  import hbf_ctl_span_cone_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic tbl_valid,
    input table_e tbl_id,
    input logic [TBL_INDEX_W-1:0] tbl_index,
    input logic [31:0] tbl_data,

    input logic [PROBE_W-1:0] probe,
    output probe_kind_e kind,
    output logic [ELEMENT_COUNT_W-1:0] count,
    output logic [POS_W-1:0] pitch,
    output logic [POS_W-1:0] radius,

    input logic element_re,
    input logic [ELEMENT_ADDR_W-1:0] element_raddr,
    output pos_t element_x,
    output pos_t element_z,

    input logic cone_re[CONE_READS],
    input logic [ELEMENT_ADDR_W-1:0] cone_raddr[CONE_READS],
    output pos_t cone_x[CONE_READS],
    output pos_t cone_z[CONE_READS],
    output logic signed [NORMAL_W-1:0] cone_nx[CONE_READS],
    output logic signed [NORMAL_W-1:0] cone_nz[CONE_READS]
);

  localparam int unsigned ELEMENT_WORDS = PROBES * MAX_ELEMENTS;
  localparam int unsigned FIELD_W = 2;
  localparam logic [FIELD_W-1:0] FIELD_X = 0;
  localparam logic [FIELD_W-1:0] FIELD_Z = 1;
  localparam logic [FIELD_W-1:0] FIELD_NX = 2;
  localparam logic [FIELD_W-1:0] FIELD_NZ = 3;

  logic element_write;
  logic [FIELD_W-1:0] element_field;
  logic [ELEMENT_ADDR_W-1:0] element_waddr;
  logic write_x;
  logic write_z;
  logic write_nx;
  logic write_nz;

  // probe table
  hbf_geom_probe_table u_probe (
      .clk      (clk),
      .rst_n    (rst_n),
      .tbl_valid(tbl_valid),
      .tbl_id   (tbl_id),
      .tbl_index(tbl_index[PROBE_INDEX_W-1:0]),
      .tbl_data (tbl_data[POS_W-1:0]),
      .probe    (probe),
      .kind     (kind),
      .count    (count),
      .pitch    (pitch),
      .radius   (radius)
  );

  // element positions; bit 11 of the index and the sign extension are unused
  logic unused_table;

  assign unused_table = ^{tbl_index[TBL_INDEX_W-1], tbl_data[31:POS_W]};
  assign element_write = tbl_valid && tbl_id == TBL_ELEMENT;
  assign element_field = tbl_index[FIELD_W-1:0];
  assign element_waddr = tbl_index[FIELD_W+:ELEMENT_ADDR_W];
  assign write_x = element_write && element_field == FIELD_X;
  assign write_z = element_write && element_field == FIELD_Z;
  assign write_nx = element_write && element_field == FIELD_NX;
  assign write_nz = element_write && element_field == FIELD_NZ;

  hbf_ram_1r1w #(
      .WORDS(ELEMENT_WORDS),
      .WIDTH(POS_W)
  ) u_element_x (
      .clk  (clk),
      .re   (element_re),
      .raddr(element_raddr),
      .rdata(element_x),
      .we   (write_x),
      .waddr(element_waddr),
      .wdata(tbl_data[POS_W-1:0])
  );

  hbf_ram_1r1w #(
      .WORDS(ELEMENT_WORDS),
      .WIDTH(POS_W)
  ) u_element_z (
      .clk  (clk),
      .re   (element_re),
      .raddr(element_raddr),
      .rdata(element_z),
      .we   (write_z),
      .waddr(element_waddr),
      .wdata(tbl_data[POS_W-1:0])
  );

  // one copy of every field per directivity read
  for (genvar r = 0; r < CONE_READS; r++) begin : g_cone
    hbf_ram_1r1w #(
        .WORDS(ELEMENT_WORDS),
        .WIDTH(POS_W)
    ) u_cone_x (
        .clk  (clk),
        .re   (cone_re[r]),
        .raddr(cone_raddr[r]),
        .rdata(cone_x[r]),
        .we   (write_x),
        .waddr(element_waddr),
        .wdata(tbl_data[POS_W-1:0])
    );

    hbf_ram_1r1w #(
        .WORDS(ELEMENT_WORDS),
        .WIDTH(POS_W)
    ) u_cone_z (
        .clk  (clk),
        .re   (cone_re[r]),
        .raddr(cone_raddr[r]),
        .rdata(cone_z[r]),
        .we   (write_z),
        .waddr(element_waddr),
        .wdata(tbl_data[POS_W-1:0])
    );

    hbf_ram_1r1w #(
        .WORDS(ELEMENT_WORDS),
        .WIDTH(NORMAL_W)
    ) u_cone_nx (
        .clk  (clk),
        .re   (cone_re[r]),
        .raddr(cone_raddr[r]),
        .rdata(cone_nx[r]),
        .we   (write_nx),
        .waddr(element_waddr),
        .wdata(tbl_data[NORMAL_W-1:0])
    );

    hbf_ram_1r1w #(
        .WORDS(ELEMENT_WORDS),
        .WIDTH(NORMAL_W)
    ) u_cone_nz (
        .clk  (clk),
        .re   (cone_re[r]),
        .raddr(cone_raddr[r]),
        .rdata(cone_nz[r]),
        .we   (write_nz),
        .waddr(element_waddr),
        .wdata(tbl_data[NORMAL_W-1:0])
    );
  end

endmodule
