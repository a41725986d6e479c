module hbf_geom_probe_table (
    input  logic                                                     clk,
    input  logic                                                     rst_n,
    input  logic                                                     tbl_valid,
    input  hbf_pkg::table_e                                          tbl_id,
    input  logic                 [                              3:0] tbl_index,
    input  logic                 [                             23:0] tbl_data,
    input  logic                 [        hbf_pkg::PROBE_W-1:0] probe,
    output hbf_pkg::probe_kind_e                                     kind,
    output logic                 [hbf_geom_pkg::ELEMENT_COUNT_W-1:0] count,
    output logic                 [ hbf_geom_pkg::PROBE_LENGTH_W-1:0] pitch,
    output logic                 [ hbf_geom_pkg::PROBE_LENGTH_W-1:0] radius
);

  import hbf_pkg::*;
  import hbf_geom_pkg::*;

  logic [1:0] probe_kind[PROBES];
  logic [ELEMENT_COUNT_W-1:0] probe_count[PROBES];
  logic [PROBE_LENGTH_W-1:0] probe_pitch[PROBES];
  logic [PROBE_LENGTH_W-1:0] probe_radius[PROBES];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int p = 0; p < PROBES; p++) begin
        probe_kind[p]   <= '0;
        probe_count[p]  <= ELEMENT_COUNT_W'(2);
        probe_pitch[p]  <= PROBE_LENGTH_W'(1);
        probe_radius[p] <= '0;
      end
    end else if (tbl_valid && tbl_id == TBL_PROBE) begin
      case (tbl_index[1:0])
        2'd0: probe_kind[tbl_index[3:2]] <= tbl_data[1:0];
        2'd1: probe_count[tbl_index[3:2]] <= tbl_data[ELEMENT_COUNT_W-1:0];
        2'd2: probe_pitch[tbl_index[3:2]] <= tbl_data[PROBE_LENGTH_W-1:0];
        default: probe_radius[tbl_index[3:2]] <= tbl_data[PROBE_LENGTH_W-1:0];
      endcase
    end
  end

  assign kind   = probe_kind_e'(probe_kind[probe]);
  assign count  = probe_count[probe];
  assign pitch  = probe_pitch[probe];
  assign radius = probe_radius[probe];

endmodule
