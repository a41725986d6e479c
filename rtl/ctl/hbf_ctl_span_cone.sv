module hbf_ctl_span_cone
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
  import hbf_ctl_span_cone_pkg::*;
#(
    localparam int unsigned ELEMENT_ADDR_W = $clog2(PROBES * MAX_ELEMENTS)
) (
    input logic clk,
    input logic rst_n,

    // event constants, held for the whole walk of an entry
    input probe_kind_e kind,
    input logic [1:0] probe,
    input logic [7:0] lane_elements,
    input logic [SCALE_W-1:0] scale,
    input logic [15:0] dir_cos,
    input logic signed [COORD_W-1:0] center_z,

    // one line at one checkpoint
    input logic req_valid,
    output logic req_ready,
    input line_const_t req_line,
    input depth_t req_depth,
    input line_t req_tag,

    // element table reads
    output logic element_re[CONE_READS],
    output logic [ELEMENT_ADDR_W-1:0] element_raddr[CONE_READS],
    input pos_t element_x[CONE_READS],
    input pos_t element_z[CONE_READS],
    input logic signed [NORMAL_W-1:0] element_nx[CONE_READS],
    input logic signed [NORMAL_W-1:0] element_nz[CONE_READS],

    // directivity range [dir_low, dir_high] in request order
    output logic dir_valid,
    output line_t dir_tag,
    output logic signed [CONE_INDEX_W-1:0] dir_low,
    output logic signed [CONE_INDEX_W-1:0] dir_high
);

  logic unused_inputs;

  assign unused_inputs = ^{clk, rst_n, kind, lane_elements, scale, dir_cos, center_z, req_valid, req_line,
                           req_depth, req_tag, element_x[0], element_z[0], element_nx[0],
                           element_nz[0], element_x[1], element_z[1], element_nx[1],
                           element_nz[1]};

  assign req_ready = 1'b0;
  assign dir_valid = 1'b0;
  assign dir_tag = '0;
  assign dir_low = '0;
  assign dir_high = '0;

  for (genvar r = 0; r < CONE_READS; r++) begin : g_read
    assign element_re[r] = 1'b0;
    assign element_raddr[r] = {probe, 7'd0};
  end

endmodule
