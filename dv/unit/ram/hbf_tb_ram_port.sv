module hbf_tb_ram_port #(
    parameter int unsigned PORTS  = 2,
    parameter int unsigned WORDS  = 32,
    parameter int unsigned WIDTH  = 64,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   reads
);

  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;
  localparam string NAME = (PORTS == 2) ? "1r1w" : "1rw";

  logic re;
  logic [ADDR_W-1:0] raddr;
  logic [WIDTH-1:0] rdata;
  logic we;
  logic [ADDR_W-1:0] waddr;
  logic [WIDTH-1:0] wdata;

  if (PORTS == 2) begin : g_1r1w
    hbf_ram_1r1w #(
        .WORDS(WORDS),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .re   (re),
        .raddr(raddr),
        .rdata(rdata),
        .we   (we),
        .waddr(waddr),
        .wdata(wdata)
    );
  end else begin : g_1rw
    // the stimulus never reads and writes in one cycle here
    hbf_ram_1rw #(
        .WORDS(WORDS),
        .WIDTH(WIDTH)
    ) u_ram (
        .clk  (clk),
        .en   (re || we),
        .we   (we),
        .addr (we ? waddr : raddr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end

  // reference model
  logic [WIDTH-1:0] model[WORDS];
  bit written[WORDS];
  logic [WIDTH-1:0] expected;
  bit expected_known;

  function automatic logic [WIDTH-1:0] random_word();
    logic [WIDTH-1:0] word;
    for (int bit_index = 0; bit_index < WIDTH; bit_index += 32) begin
      word = (word << 32) | WIDTH'($urandom());
    end
    return word;
  endfunction

  initial begin
    done = 1'b0;
    errors = 0;
    reads = 0;
    expected_known = 1'b0;
    re = 1'b0;
    we = 1'b0;
    raddr = '0;
    waddr = '0;
    wdata = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (expected_known && rdata !== expected) begin
        if (errors < 5) begin
          $display("%s %0dx%0d cycle %0d: read %h, expected %h", NAME, WORDS, WIDTH, cycle, rdata,
                   expected);
        end
        errors++;
      end

      if (PORTS == 2) begin
        // fill first, then reads and writes that often meet on one address
        we = (cycle < WORDS) || ($urandom_range(2) != 0);
        waddr = (cycle < WORDS) ? ADDR_W'(cycle) : ADDR_W'($urandom_range(WORDS - 1));
        wdata = random_word();
        re = (cycle >= WORDS) && ($urandom_range(3) != 0);
        raddr = ($urandom_range(3) == 0) ? waddr : ADDR_W'($urandom_range(WORDS - 1));
      end else begin
        // fill first, then mixed traffic with idle cycles
        bit enable;
        bit write;
        enable = (cycle < WORDS) || ($urandom_range(3) != 0);
        write = (cycle < WORDS) || ($urandom_range(2) == 0);
        waddr = (cycle < WORDS) ? ADDR_W'(cycle) : ADDR_W'($urandom_range(WORDS - 1));
        raddr = waddr;
        wdata = random_word();
        we = enable && write;
        re = enable && !write;
      end

      @(posedge clk);
      if (re) begin
        expected = model[raddr];
        expected_known = written[raddr];
        reads++;
      end
      if (we) begin
        model[waddr]   = wdata;
        written[waddr] = 1'b1;
      end
    end

    re   = 1'b0;
    we   = 1'b0;
    done = 1'b1;
  end

endmodule
