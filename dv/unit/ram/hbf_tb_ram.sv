module hbf_tb_ram;

  // shapes that cover a single macro, depth and width tiling, an address
  // narrower than the macro and arrays small enough to stay flip-flops
  localparam int unsigned ONE_PORT = 6;
  localparam int unsigned ONE_PORT_WORDS[ONE_PORT] = '{256, 264, 256, 64, 200, 16};
  localparam int unsigned ONE_PORT_WIDTH[ONE_PORT] = '{32, 14, 16, 100, 40, 16};
  localparam int unsigned TWO_PORT = 6;
  localparam int unsigned TWO_PORT_WORDS[TWO_PORT] = '{1024, 64, 32, 64, 40, 8};
  localparam int unsigned TWO_PORT_WIDTH[TWO_PORT] = '{32, 512, 36, 207, 100, 16};

  logic clk;
  logic [ONE_PORT+TWO_PORT-1:0] done;
  int errors[ONE_PORT+TWO_PORT];
  int reads[ONE_PORT+TWO_PORT];

  initial begin
    clk = 1'b0;
    forever #1 clk = !clk;
  end

  for (genvar shape = 0; shape < ONE_PORT; shape++) begin : g_one_port
    hbf_tb_ram_port #(
        .PORTS(1),
        .WORDS(ONE_PORT_WORDS[shape]),
        .WIDTH(ONE_PORT_WIDTH[shape])
    ) u_port (
        .clk   (clk),
        .done  (done[shape]),
        .errors(errors[shape]),
        .reads (reads[shape])
    );
  end

  for (genvar shape = 0; shape < TWO_PORT; shape++) begin : g_two_port
    hbf_tb_ram_port #(
        .PORTS(2),
        .WORDS(TWO_PORT_WORDS[shape]),
        .WIDTH(TWO_PORT_WIDTH[shape])
    ) u_port (
        .clk   (clk),
        .done  (done[ONE_PORT+shape]),
        .errors(errors[ONE_PORT+shape]),
        .reads (reads[ONE_PORT+shape])
    );
  end

  initial begin
    int total_errors;
    int total_reads;

    // done starts random, so look only after every port has cleared it
    #1;
    wait (&done);
    total_errors = 0;
    total_reads  = 0;
    for (int shape = 0; shape < ONE_PORT + TWO_PORT; shape++) begin
      total_errors += errors[shape];
      total_reads += reads[shape];
    end
    $display("%0d reads checked, %0d mismatches", total_reads, total_errors);
`ifdef HBF_ASAP7_MACROS
    $display("wrappers mapped onto the macro models");
`endif
    if (total_errors == 0 && total_reads > 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED");
    end
    $finish;
  end

endmodule
