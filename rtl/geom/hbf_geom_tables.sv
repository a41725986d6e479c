module hbf_geom_tables #(
    localparam int unsigned ADDR_W = $clog2(hbf_pkg::PROBES * hbf_pkg::MAX_ELEMENTS)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              tbl_valid,
    input  hbf_pkg::table_e                   tbl_id,
    input  logic                 [ADDR_W+1:0] tbl_index,
    input  logic                 [      23:0] tbl_data,
    input  logic                              even_read,
    input  logic                 [ADDR_W-1:0] even_addr,
    output hbf_pkg::pos_t                     even_x,
    output hbf_pkg::pos_t                     even_z,
    output logic signed          [      15:0] even_nx,
    output logic signed          [      15:0] even_nz,
    input  logic                              odd_read,
    input  logic                 [ADDR_W-1:0] odd_addr,
    output hbf_pkg::pos_t                     odd_x,
    output hbf_pkg::pos_t                     odd_z,
    output logic signed          [      15:0] odd_nx,
    output logic signed          [      15:0] odd_nz,
    input  logic                 [       1:0] probe,
    output hbf_pkg::probe_kind_e              kind,
    output logic                 [       7:0] count,
    output logic                 [      23:0] pitch,
    output logic                 [      23:0] radius
);

  import hbf_pkg::*;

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
  logic signed [15:0] copy_nx[COPIES];
  logic signed [15:0] copy_nz[COPIES];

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
        .WIDTH(16)
    ) u_nx (
        .clk  (clk),
        .re   (copy_read[c]),
        .raddr(copy_addr[c]),
        .rdata(copy_nx[c]),
        .we   (element_write && tbl_index[1:0] == 2'd2),
        .waddr(write_addr),
        .wdata(tbl_data[15:0])
    );

    hbf_ram_1r1w #(
        .WORDS(WORDS),
        .WIDTH(16)
    ) u_nz (
        .clk  (clk),
        .re   (copy_read[c]),
        .raddr(copy_addr[c]),
        .rdata(copy_nz[c]),
        .we   (element_write && tbl_index[1:0] == 2'd3),
        .waddr(write_addr),
        .wdata(tbl_data[15:0])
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
    end else if (tbl_valid && tbl_id == TBL_PROBE) begin
      case (tbl_index[1:0])
        2'd0: probe_kind[tbl_index[3:2]] <= tbl_data[1:0];
        2'd1: probe_count[tbl_index[3:2]] <= tbl_data[7:0];
        2'd2: probe_pitch[tbl_index[3:2]] <= tbl_data[23:0];
        default: probe_radius[tbl_index[3:2]] <= tbl_data[23:0];
      endcase
    end
  end

  assign kind   = probe_kind_e'(probe_kind[probe]);
  assign count  = probe_count[probe];
  assign pitch  = probe_pitch[probe];
  assign radius = probe_radius[probe];

endmodule
