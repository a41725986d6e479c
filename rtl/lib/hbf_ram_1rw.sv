// single-port RAM, one access per cycle, read data one cycle after the read
module hbf_ram_1rw #(
    parameter int unsigned WORDS = 256,
    parameter int unsigned WIDTH = 32,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);

`ifdef HBF_ASAP7_MACROS
  if (WORDS == 256 && WIDTH <= 32) begin : g_fakeram_256x32
    logic [31:0] macro_rdata;

    fakeram7_256x32 u_macro (
        .clk     (clk),
        .ce_in   (en),
        .we_in   (we),
        .addr_in (addr),
        .wd_in   (32'(wdata)),
        .rd_out  (macro_rdata)
    );

    assign rdata = macro_rdata[WIDTH-1:0];
  end else begin : g_flops
`else
  begin : g_flops
`endif
    logic [WIDTH-1:0] mem[WORDS];

    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= mem[addr];
        end
      end
    end
  end

endmodule
