module hbf_tb_ctl_alloc_prop;

  import hbf_pkg::*;
  import hbf_ctl_pkg::*;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  logic enable = 1'b0;
  logic evt_start = 1'b0;
  logic swap_request = 1'b0;
  logic [SEQ_LEN_W-1:0] seq_len = '0;
  logic write_request = 1'b0;
  logic [EVT_ADDR_W-1:0] write_addr = '0;
  logic write_frame_first = 1'b0;
  logic check_done_request = 1'b0;
  logic check_accept_request = 1'b0;
  logic prep_start_request = 1'b0;
  logic prep_done_request = 1'b0;
  logic [ENGINES-1:0] busy_request = '0;
  logic [ENGINES-1:0] leave_request = '0;
  logic release_request = 1'b0;
  logic read_request = 1'b0;
  logic read_ready = 1'b0;
  logic core_trigger_request = 1'b0;
  figure_t figure_request = '0;
  int unsigned seed;
  int unsigned cycles = 0;
  int unsigned allocations = 0;
  int unsigned binds = 0;
  int unsigned skips = 0;
  int unsigned pending_skips = 0;
  int unsigned releases = 0;
  int unsigned reads = 0;
  int unsigned swaps = 0;

  hbf_ctl_alloc_prop u_prop (
      .clk                 (clk),
      .rst_n               (rst_n),
      .enable              (enable),
      .evt_start           (evt_start),
      .swap_request        (swap_request),
      .seq_len             (seq_len),
      .write_request       (write_request),
      .write_addr          (write_addr),
      .write_frame_first   (write_frame_first),
      .check_done_request  (check_done_request),
      .check_accept_request(check_accept_request),
      .prep_start_request  (prep_start_request),
      .prep_done_request   (prep_done_request),
      .busy_request        (busy_request),
      .leave_request       (leave_request),
      .release_request     (release_request),
      .read_request        (read_request),
      .read_ready          (read_ready),
      .core_trigger_request(core_trigger_request),
      .figure_request      (figure_request)
  );

  always #1 clk = !clk;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed));
  end

  // phases of 2,000 cycles with sparse or dense triggers, and with slow
  // releases or slow preparation, so that both kinds of skip occur and
  // preparation runs ahead of release as well as behind it
  always @(negedge clk) begin
    int unsigned phase;
    phase = (cycles / 2000) % 4;
    cycles <= cycles + 1;
    rst_n <= cycles >= 4 && $urandom_range(0, 19999) != 0;
    enable <= $urandom_range(0, 199) != 0;
    evt_start <= phase == 1 ? $urandom_range(0, 7) == 0 : $urandom_range(0, 59) == 0;
    swap_request <= $urandom_range(0, 299) == 0;
    seq_len <= SEQ_LEN_W'($urandom_range(0, 8));
    write_request <= $urandom_range(0, 3) == 0;
    write_addr <= EVT_ADDR_W'($urandom_range(0, 7) * EVENT_WORDS);
    write_frame_first <= $urandom_range(0, 1) == 1;
    check_done_request <= $urandom_range(0, 9) == 0;
    check_accept_request <= $urandom_range(0, 3) != 0;
    prep_start_request <= phase == 3 ? $urandom_range(0, 39) == 0 : $urandom_range(0, 1) == 0;
    prep_done_request <= phase == 3 ? $urandom_range(0, 39) == 0 : $urandom_range(0, 3) == 0;
    for (int e = 0; e < ENGINES; e++) begin
      busy_request[e]  <= $urandom_range(0, 3) != 0;
      leave_request[e] <= phase == 2 ? $urandom_range(0, 99) == 0 : $urandom_range(0, 11) == 0;
    end
    release_request <= phase == 2 ? $urandom_range(0, 49) == 0 : $urandom_range(0, 3) == 0;
    read_request <= $urandom_range(0, 7) == 0;
    read_ready <= $urandom_range(0, 1) == 1;
    core_trigger_request <= $urandom_range(0, 29) == 0;
    figure_request <= figure_t'({$urandom(), $urandom(), $urandom()});
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (u_prop.model_alloc) begin
        allocations <= allocations + 1;
      end
      if (u_prop.model_bind) begin
        binds <= binds + 1;
      end
      if (u_prop.model_skip && u_prop.model_bind) begin
        pending_skips <= pending_skips + 1;
      end
      if (u_prop.model_skip) begin
        skips <= skips + 1;
      end
      if (u_prop.release_valid) begin
        releases <= releases + 1;
      end
      if (u_prop.model_swap_done) begin
        swaps <= swaps + 1;
      end
      if (u_prop.bus.rvalid && u_prop.bus.rready) begin
        reads <= reads + 1;
      end
    end
  end

  initial begin
    #800000;
    if (allocations < 500 || binds < 500 || pending_skips < 20 || skips - pending_skips < 20
        || releases < 500 || reads < 1000 || swaps < 20) begin
      $display(
          "TEST FAILED: %0d allocations, %0d binds, %0d skips (%0d bound), %0d releases, %0d reads, %0d swaps",
          allocations, binds, skips, pending_skips, releases, reads, swaps);
      $fatal(1);
    end
    $display(
        "TEST PASSED: %0d allocations, %0d binds, %0d skips (%0d bound), %0d releases, %0d reads, %0d swaps",
        allocations, binds, skips, pending_skips, releases, reads, swaps);
    $finish;
  end

endmodule
