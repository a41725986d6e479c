// one read port and one write port on one clock, read data one cycle after
// the read and held until the next read; a read of the address written in
// the same cycle returns old data
module hbf_ram_1r1w #(
    parameter  int unsigned WORDS  = 32,
    parameter  int unsigned WIDTH  = 64,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              re,
    input  logic [ADDR_W-1:0] raddr,
    output logic [ WIDTH-1:0] rdata,
    input  logic              we,
    input  logic [ADDR_W-1:0] waddr,
    input  logic [ WIDTH-1:0] wdata
);

`ifdef HBF_ASAP7_MACROS
  // arrays from this size up go to platform macros
  localparam int unsigned MACRO_MIN_BITS = 1024;
  localparam bit USE_MACRO = WORDS * WIDTH >= MACRO_MIN_BITS;

  if (USE_MACRO) begin : g_macro
    localparam int unsigned KIND = hbf_pkg::cheapest_macro(
        hbf_pkg::REGFILE_FIRST, hbf_pkg::MACRO_KINDS - 1, WORDS, WIDTH
    );
    localparam int unsigned MACRO_WORDS = hbf_pkg::MACRO_SHAPES[KIND].words;
    localparam int unsigned MACRO_WIDTH = hbf_pkg::MACRO_SHAPES[KIND].width;
    localparam int unsigned MACRO_ADDR_W = $clog2(MACRO_WORDS);
    localparam int unsigned ROWS = (WORDS + MACRO_WORDS - 1) / MACRO_WORDS;
    localparam int unsigned COLS = (WIDTH + MACRO_WIDTH - 1) / MACRO_WIDTH;
    localparam int unsigned ROW_W = (ROWS > 1) ? $clog2(ROWS) : 1;

    logic [MACRO_ADDR_W-1:0] macro_raddr;
    logic [MACRO_ADDR_W-1:0] macro_waddr;
    logic [COLS*MACRO_WIDTH-1:0] wide_wdata;
    logic [COLS*MACRO_WIDTH-1:0] row_rdata[ROWS];
    logic [ROW_W-1:0] read_row;
    logic [ROW_W-1:0] write_row;
    logic [ROW_W-1:0] last_read_row;

    assign macro_raddr = MACRO_ADDR_W'(raddr);
    assign macro_waddr = MACRO_ADDR_W'(waddr);
    assign wide_wdata  = (COLS * MACRO_WIDTH)'(wdata);

    if (ROWS > 1) begin : g_rows
      assign read_row  = raddr[ADDR_W-1:MACRO_ADDR_W];
      assign write_row = waddr[ADDR_W-1:MACRO_ADDR_W];
    end else begin : g_one_row
      assign read_row  = '0;
      assign write_row = '0;
    end

    always_ff @(posedge clk) begin
      if (re) begin
        last_read_row <= read_row;
      end
    end

    assign rdata = row_rdata[last_read_row][WIDTH-1:0];

    for (genvar r = 0; r < ROWS; r++) begin : g_row
      logic read_select;
      logic write_select;

      assign read_select  = re && (read_row == ROW_W'(r));
      assign write_select = we && (write_row == ROW_W'(r));

      for (genvar c = 0; c < COLS; c++) begin : g_col
        logic [MACRO_WIDTH-1:0] tile_wdata;
        logic [MACRO_WIDTH-1:0] tile_rdata;

        assign tile_wdata = wide_wdata[c*MACRO_WIDTH+:MACRO_WIDTH];
        assign row_rdata[r][c*MACRO_WIDTH+:MACRO_WIDTH] = tile_rdata;

        case (KIND)
          hbf_pkg::REGFILE_FIRST: begin : g_32x46
            fakeregfile_32x46 u_macro (
                .rclk     (clk),
                .ren_in   (read_select),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (write_select),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          hbf_pkg::REGFILE_FIRST + 1: begin : g_64x64
            fakeregfile_64x64 u_macro (
                .rclk     (clk),
                .ren_in   (read_select),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (write_select),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
          default:
          begin : g_128x64
            fakeregfile_128x64 u_macro (
                .rclk     (clk),
                .ren_in   (read_select),
                .raddr_in (macro_raddr),
                .rdata_out(tile_rdata),
                .wclk     (clk),
                .wen_in   (write_select),
                .waddr_in (macro_waddr),
                .wdata_in (tile_wdata),
                .wmask_in ('1)
            );
          end
        endcase
      end
    end
  end
`else
  localparam bit USE_MACRO = 1'b0;
`endif

  if (!USE_MACRO) begin : g_flops
    logic [WIDTH-1:0] mem[WORDS];

    always_ff @(posedge clk) begin
      if (we) begin
        mem[waddr] <= wdata;
      end
    end

    always_ff @(posedge clk) begin
      if (re) begin
        rdata <= mem[raddr];
      end
    end
  end

endmodule
