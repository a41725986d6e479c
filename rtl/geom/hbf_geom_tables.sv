module hbf_geom_tables #(
    localparam int unsigned ADDR_W = $clog2(hbf_pkg::PROBES * hbf_pkg::MAX_ELEMENTS)
) (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     tbl_valid,
    input  hbf_pkg::table_e                                          tbl_id,
    input  logic                 [                       ADDR_W+1:0] tbl_index,
    input  logic                 [                             23:0] tbl_data,
    input  logic                                                     even_read,
    input  logic                 [                       ADDR_W-1:0] even_addr,
    output hbf_pkg::pos_t                                            even_x,
    output hbf_pkg::pos_t                                            even_z,
    output logic signed          [       hbf_geom_pkg::NORMAL_W-1:0] even_nx,
    output logic signed          [       hbf_geom_pkg::NORMAL_W-1:0] even_nz,
    input  logic                                                     odd_read,
    input  logic                 [                       ADDR_W-1:0] odd_addr,
    output hbf_pkg::pos_t                                            odd_x,
    output hbf_pkg::pos_t                                            odd_z,
    output logic signed          [       hbf_geom_pkg::NORMAL_W-1:0] odd_nx,
    output logic signed          [       hbf_geom_pkg::NORMAL_W-1:0] odd_nz,
    input  logic                 [        hbf_pkg::PROBE_W-1:0] probe,
    output hbf_pkg::probe_kind_e                                     kind,
    output logic                 [hbf_geom_pkg::ELEMENT_COUNT_W-1:0] count,
    output logic                 [ hbf_geom_pkg::PROBE_LENGTH_W-1:0] pitch,
    output logic                 [ hbf_geom_pkg::PROBE_LENGTH_W-1:0] radius
);

  import hbf_pkg::*;
  import hbf_geom_pkg::*;

  localparam int unsigned WORDS = PROBES * MAX_ELEMENTS;
  localparam int unsigned COPIES = 2;

  // element tables, one RAM per field and copy; the second copy serves the
  // odd elements, so two seeds start per cycle
  logic element_write;
  logic [ADDR_W-1:0] write_addr;
  logic copy_read[COPIES];
  logic [ADDR_W-1:0] copy_addr[COPIES];
  pos_t copy_x[COPIES];
  pos_t copy_z[COPIES];
  logic signed [NORMAL_W-1:0] copy_nx[COPIES];
  logic signed [NORMAL_W-1:0] copy_nz[COPIES];

  assign element_write = tbl_valid && tbl_id == TBL_ELEMENT;
  assign write_addr = tbl_index[ADDR_W+1:2];
  assign copy_read[0] = even_read;
  assign copy_read[1] = odd_read;
  assign copy_addr[0] = even_addr;
  assign copy_addr[1] = odd_addr;

  for (genvar c = 0; c < COPIES; c++) begin : g_copy
    hbf_ram_1r1w #(
        .WORDS(WORDS),
        .WIDTH(POS_W)
    ) u_x (
        .clk  (clk),
        .re   (copy_read[c]),
        .raddr(copy_addr[c]),
        .rdata(copy_x[c]),
        .we   (element_write && tbl_index[1:0] == 2'd0),
        .waddr(write_addr),
        .wdata(tbl_data[POS_W-1:0])
    );

    hbf_ram_1r1w #(
        .WORDS(WORDS),
        .WIDTH(POS_W)
    ) u_z (
        .clk  (clk),
        .re   (copy_read[c]),
        .raddr(copy_addr[c]),
        .rdata(copy_z[c]),
        .we   (element_write && tbl_index[1:0] == 2'd1),
        .waddr(write_addr),
        .wdata(tbl_data[POS_W-1:0])
    );

    hbf_ram_1r1w #(
        .WORDS(WORDS),
        .WIDTH(NORMAL_W)
    ) u_nx (
        .clk  (clk),
        .re   (copy_read[c]),
        .raddr(copy_addr[c]),
        .rdata(copy_nx[c]),
        .we   (element_write && tbl_index[1:0] == 2'd2),
        .waddr(write_addr),
        .wdata(tbl_data[NORMAL_W-1:0])
    );

    hbf_ram_1r1w #(
        .WORDS(WORDS),
        .WIDTH(NORMAL_W)
    ) u_nz (
        .clk  (clk),
        .re   (copy_read[c]),
        .raddr(copy_addr[c]),
        .rdata(copy_nz[c]),
        .we   (element_write && tbl_index[1:0] == 2'd3),
        .waddr(write_addr),
        .wdata(tbl_data[NORMAL_W-1:0])
    );
  end

  assign even_x  = copy_x[0];
  assign even_z  = copy_z[0];
  assign even_nx = copy_nx[0];
  assign even_nz = copy_nz[0];
  assign odd_x   = copy_x[1];
  assign odd_z   = copy_z[1];
  assign odd_nx  = copy_nx[1];
  assign odd_nz  = copy_nz[1];

  // probe table
  hbf_geom_probe_table u_probe (
      .clk      (clk),
      .rst_n    (rst_n),
      .tbl_valid(tbl_valid),
      .tbl_id   (tbl_id),
      .tbl_index(tbl_index[3:0]),
      .tbl_data (tbl_data),
      .probe    (probe),
      .kind     (kind),
      .count    (count),
      .pitch    (pitch),
      .radius   (radius)
  );

endmodule
