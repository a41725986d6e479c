module hbf_iq_hist
  import hbf_pkg::*;
  import hbf_iq_pkg::*;
(
    input logic clk,

    input logic write_valid,
    input line_t write_line,
    input logic [TAP_W-1:0] write_bank,
    input logic [2*MIX_W-1:0] write_data,

    input logic read_valid,
    input line_t read_line,
    output logic [IQ_TAPS-1:0][2*MIX_W-1:0] read_data
);

  // bank b holds every line's newest sample with depth mod 64 equal to b
  for (genvar b = 0; b < IQ_TAPS; b++) begin : g_bank
    hbf_ram_1r1w #(
        .WORDS(MAX_LINES),
        .WIDTH(2 * MIX_W)
    ) u_bank (
        .clk  (clk),
        .re   (read_valid),
        .raddr(read_line),
        .rdata(read_data[b]),
        .we   (write_valid && (write_bank == TAP_W'(b))),
        .waddr(write_line),
        .wdata(write_data)
    );
  end

endmodule
