module hbf_tb_axil_master
  import hbf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    output logic [AXIL_ADDR_W-1:0] awaddr,
    output logic [            2:0] awprot,
    output logic                   awvalid,
    input  logic                   awready,
    output logic [AXIL_DATA_W-1:0] wdata,
    output logic [            3:0] wstrb,
    output logic                   wvalid,
    input  logic                   wready,
    input  logic [            1:0] bresp,
    input  logic                   bvalid,
    output logic                   bready,
    output logic [AXIL_ADDR_W-1:0] araddr,
    output logic [            2:0] arprot,
    output logic                   arvalid,
    input  logic                   arready,
    input  logic [AXIL_DATA_W-1:0] rdata,
    input  logic [            1:0] rresp,
    input  logic                   rvalid,
    output logic                   rready
);

  // largest random gap in cycles before a valid or a ready
  int max_gap = 3;
  int timeout_cycles = 2000;

  initial begin
    awaddr  = '0;
    awprot  = '0;
    awvalid = 1'b0;
    wdata   = '0;
    wstrb   = '0;
    wvalid  = 1'b0;
    bready  = 1'b0;
    araddr  = '0;
    arprot  = '0;
    arvalid = 1'b0;
    rready  = 1'b0;
  end

  task automatic gap();
    int cycles = (max_gap > 0) ? $urandom_range(max_gap, 0) : 0;
    repeat (cycles) @(posedge clk);
  endtask

  function automatic bit channel_ready(string what);
    case (what)
      "aw": return awready;
      "w": return wready;
      "ar": return arready;
      "b": return bvalid;
      default: return rvalid;
    endcase
  endfunction

  task automatic wait_handshake(input string what);
    int waited = 0;
    do begin
      @(posedge clk);
      waited++;
      if (waited > timeout_cycles) $fatal(1, "axil %s: no handshake in %0d cycles", what, waited);
    end while (!channel_ready(
        what
    ));
  endtask

  // The address and data channels run on their own random gaps, so either
  // may be accepted first.
  task automatic write(input logic [AXIL_ADDR_W-1:0] addr, input logic [31:0] data,
                       output logic [1:0] resp);
    fork
      begin
        gap();
        awaddr  <= addr;
        awprot  <= 3'b000;
        awvalid <= 1'b1;
        wait_handshake("aw");
        awvalid <= 1'b0;
      end
      begin
        gap();
        wdata  <= data;
        wstrb  <= 4'hf;
        wvalid <= 1'b1;
        wait_handshake("w");
        wvalid <= 1'b0;
      end
    join

    gap();
    bready <= 1'b1;
    wait_handshake("b");
    resp = bresp;
    bready <= 1'b0;
  endtask

  task automatic read(input logic [AXIL_ADDR_W-1:0] addr, output logic [31:0] data,
                      output logic [1:0] resp);
    gap();
    araddr  <= addr;
    arprot  <= 3'b000;
    arvalid <= 1'b1;
    wait_handshake("ar");
    arvalid <= 1'b0;

    gap();
    rready <= 1'b1;
    wait_handshake("r");
    data = rdata;
    resp = rresp;
    rready <= 1'b0;
  endtask

  // abandon a transfer cut off by a core reset
  task automatic drop();
    awvalid <= 1'b0;
    wvalid  <= 1'b0;
    arvalid <= 1'b0;
    bready  <= 1'b0;
    rready  <= 1'b0;
  endtask

endmodule
