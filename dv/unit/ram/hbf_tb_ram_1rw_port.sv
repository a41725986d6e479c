module hbf_tb_ram_1rw_port #(
    parameter int unsigned WORDS  = 256,
    parameter int unsigned WIDTH  = 32,
    parameter int unsigned CYCLES = 20000
) (
    input  logic clk,
    output logic done,
    output int   errors,
    output int   reads
);

  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1;

  logic en;
  logic we;
  logic [ADDR_W-1:0] addr;
  logic [WIDTH-1:0] wdata;
  logic [WIDTH-1:0] rdata;

  hbf_ram_1rw #(
      .WORDS(WORDS),
      .WIDTH(WIDTH)
  ) u_ram (
      .clk  (clk),
      .en   (en),
      .we   (we),
      .addr (addr),
      .wdata(wdata),
      .rdata(rdata)
  );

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
    en = 1'b0;
    we = 1'b0;
    addr = '0;
    wdata = '0;

    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      if (expected_known && rdata !== expected) begin
        if (errors < 5) begin
          $display("1rw %0dx%0d cycle %0d: read %h, expected %h", WORDS, WIDTH, cycle, rdata,
                   expected);
        end
        errors++;
      end

      // fill first, then mixed traffic with idle cycles
      en = (cycle < WORDS) || ($urandom_range(3) != 0);
      we = (cycle < WORDS) || ($urandom_range(2) == 0);
      addr = (cycle < WORDS) ? ADDR_W'(cycle) : ADDR_W'($urandom_range(WORDS - 1));
      wdata = random_word();

      @(posedge clk);
      if (en && we) begin
        model[addr]   = wdata;
        written[addr] = 1'b1;
      end else if (en) begin
        expected = model[addr];
        expected_known = written[addr];
        reads++;
      end
    end

    en   = 1'b0;
    done = 1'b1;
  end

endmodule
