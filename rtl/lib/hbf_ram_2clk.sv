module hbf_ram_2clk #(
    parameter  int unsigned WORDS  = 16,
    parameter  int unsigned WIDTH  = 16,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              wclk,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata
);

  // flip-flops in every build, because no platform macro has two clocks
  logic [WIDTH-1:0] mem[WORDS];

  always_ff @(posedge wclk) begin
    if (we) begin
      mem[waddr] <= wdata;
    end
  end

  // the reader addresses only words whose write it has seen through a
  // synchronized pointer, so this read never overlaps a write of its word
  assign rdata = mem[raddr];

endmodule
