module hbf_tb_afe_fifo_prop;

  logic wclk = 1'b0;
  logic rclk = 1'b0;
  logic wrst_request = 1'b0;
  logic rrst_request = 1'b0;
  logic wvalid = 1'b0;
  logic rready = 1'b0;
  int unsigned seed;
  int unsigned reads = 0;
  int unsigned frame_half;

  hbf_afe_fifo_prop u_prop (
      .wclk        (wclk),
      .wrst_request(wrst_request),
      .wvalid      (wvalid),
      .rclk        (rclk),
      .rrst_request(rrst_request),
      .rready      (rready)
  );

  // core clock of 3 ns, frame clock of 8 to 100 ns with jitter, which keeps
  // the two core edges between frame edges that the proof assumes
  always #1.5 rclk = !rclk;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
    forever begin
      frame_half = 4 + $urandom_range(0, 46);
      #(frame_half) wclk = !wclk;
    end
  end

  // random traffic and resets of either side
  always @(posedge wclk) begin
    wvalid <= $urandom_range(0, 3) != 0;
    if ($urandom_range(0, 399) == 0) begin
      wrst_request <= 1'b0;
    end else if ($urandom_range(0, 2) == 0) begin
      wrst_request <= 1'b1;
    end
  end

  always @(posedge rclk) begin
    rready <= $urandom_range(0, 7) == 0;
    if ($urandom_range(0, 3999) == 0) begin
      rrst_request <= 1'b0;
    end else if ($urandom_range(0, 3) == 0) begin
      rrst_request <= 1'b1;
    end
    if (u_prop.read) begin
      reads <= reads + 1;
    end
  end

  initial begin
    #2000000;
    if (reads < 1000) begin
      $display("TEST FAILED: only %0d reads", reads);
      $fatal(1);
    end
    $display("TEST PASSED: %0d reads", reads);
    $finish;
  end

endmodule
