module hbf_iq_coef
  import hbf_pkg::*;
  import hbf_iq_pkg::*;
(
    input logic clk,

    input logic tbl_valid,
    input table_e tbl_id,
    input logic [TBL_INDEX_W-1:0] tbl_index,
    input logic [COEF_W-1:0] tbl_data,

    input logic [1:0] read_set,
    output coef_t [IQ_TAPS-1:0] coef
);

  localparam int unsigned SET_W = $clog2(IQ_SETS);

  logic write;
  logic [SET_W-1:0] write_set;
  logic [TAP_W-1:0] write_tap;

  // index is set * 64 + tap, and higher indices are ignored
  assign write = tbl_valid && (tbl_id == TBL_IQ) && (tbl_index[TBL_INDEX_W-1:TAP_W+SET_W] == '0);
  assign write_set = tbl_index[TAP_W+:SET_W];
  assign write_tap = tbl_index[TAP_W-1:0];

  // one bank per tap so that all taps read in one cycle
  for (genvar t = 0; t < IQ_TAPS; t++) begin : g_tap
    hbf_ram_1r1w #(
        .WORDS(IQ_SETS),
        .WIDTH(COEF_W)
    ) u_bank (
        .clk  (clk),
        .re   (1'b1),
        .raddr(read_set),
        .rdata(coef[t]),
        .we   (write && (write_tap == TAP_W'(t))),
        .waddr(write_set),
        .wdata(tbl_data)
    );
  end

endmodule
