module hbf_tb_afe_fifo_env #(
    parameter int unsigned SYNC_STAGES = 2,
    parameter int unsigned SALT = 0,
    parameter int unsigned EPISODES = 40
) (
    output logic done
);

  timeunit 1ps; timeprecision 1ps;

  localparam int unsigned WIDTH = 32;
  localparam int unsigned DEPTH = 16;
  localparam int unsigned CORE_PERIOD = 3004;
  localparam int unsigned CASES = 13;

  typedef struct {
    int unsigned value;
    int unsigned epoch;
  } entry_t;

  typedef struct {
    int unsigned epoch;
    longint unsigned deadline;
  } boundary_t;

  logic wclk;
  logic wrst_n;
  logic wvalid;
  logic [WIDTH-1:0] wdata;
  logic wready;
  logic wrun;
  logic rclk;
  logic rrst_n;
  logic rvalid;
  logic [WIDTH-1:0] rdata;
  logic rready;
  logic rrun;
  logic rwptr_moved;

  entry_t pending[$];
  boundary_t boundaries[$];
  int unsigned epoch;
  int unsigned frame_count;
  int unsigned reads;
  int unsigned last_read;
  int unsigned dropped;
  int unsigned writes;
  int unsigned frame_period;
  bit frame_stopped;
  bit writing;
  bit force_write;
  bit force_read;
  int unsigned read_percent;
  int unsigned current_case;
  logic wrun_seen;
  logic wrst_seen;

  hbf_afe_fifo #(
      .WIDTH      (WIDTH),
      .DEPTH      (DEPTH),
      .SYNC_STAGES(SYNC_STAGES)
  ) u_dut (
      .wclk       (wclk),
      .wrst_n     (wrst_n),
      .wvalid     (wvalid),
      .wdata      (wdata),
      .wready     (wready),
      .wrun       (wrun),
      .rclk       (rclk),
      .rrst_n     (rrst_n),
      .rvalid     (rvalid),
      .rdata      (rdata),
      .rready     (rready),
      .rrun       (rrun),
      .rwptr_moved(rwptr_moved)
  );

  // a read of an entry older than a boundary is allowed until its deadline
  function automatic void open_epoch(input longint unsigned grace);
    epoch++;
    boundaries.push_back('{epoch: epoch, deadline: $time + grace});
  endfunction

  function automatic void check_read(input int unsigned value);
    int found;
    found = -1;
    foreach (pending[i]) begin
      if (pending[i].value == value) begin
        found = i;
        break;
      end
    end
    if (reads > 0 && value <= last_read) begin
      $fatal(1, "sync %0d case %0d: frame %0d read after frame %0d", SYNC_STAGES, current_case,
             value, last_read);
    end
    last_read = value;
    if (found < 0) begin
      $fatal(1, "sync %0d case %0d: read %0d is not pending (duplicate, stale or garbage)",
             SYNC_STAGES, current_case, value);
    end
    for (int i = 0; i < found; i++) begin
      if (pending[i].epoch >= pending[found].epoch) begin
        $fatal(1, "sync %0d case %0d: entry %0d lost without a reset reads_before %0d",
               SYNC_STAGES, current_case, pending[i].value, value);
      end
    end
    foreach (boundaries[i]) begin
      if (pending[found].epoch < boundaries[i].epoch && $time > boundaries[i].deadline) begin
        $fatal(1, "sync %0d case %0d: entry %0d read after the reset that discards it",
               SYNC_STAGES, current_case, value);
      end
    end
    dropped += found;
    for (int i = 0; i <= found; i++) begin
      void'(pending.pop_front());
    end
    reads++;
  endfunction

  // clocks
  initial begin
    rclk = 1'b0;
    forever #(CORE_PERIOD / 2) rclk = ~rclk;
  end

  initial begin
    wclk = 1'b0;
    #($urandom % 100000);
    forever begin
      if (frame_stopped) begin
        wait (!frame_stopped);
      end
      #(frame_period / 2) wclk = 1'b1;
      #(frame_period - frame_period / 2) wclk = 1'b0;
    end
  end

  // writer
  always @(posedge wclk) begin
    if (!wrst_n && wready) begin
      $fatal(1, "sync %0d case %0d: write half ready in reset", SYNC_STAGES, current_case);
    end
    if (wrst_seen && !wrst_n) begin
      open_epoch(longint'(SYNC_STAGES + 2) * CORE_PERIOD);
    end
    if (wrun_seen && !wrun) begin
      open_epoch(longint'(SYNC_STAGES + 2) * CORE_PERIOD);
    end
    wrst_seen = wrst_n;
    wrun_seen = wrun;
    if (wvalid && wready) begin
      pending.push_back('{value: wdata, epoch: epoch});
      writes++;
    end
    frame_count++;
    wvalid <= force_write || (writing && ($urandom % 100 < 90));
    wdata  <= frame_count;
  end

  // reader
  always @(posedge rclk) begin
    if (!rrst_n && rvalid) begin
      $fatal(1, "sync %0d case %0d: read half valid in reset", SYNC_STAGES, current_case);
    end
    if (rvalid && rready) begin
      check_read(rdata);
    end
    rready <= force_read || ($urandom % 100 < read_percent);
  end

  task automatic frame_cycles(input int unsigned count);
    repeat (count) @(posedge wclk);
  endtask

  task automatic core_cycles(input int unsigned count);
    repeat (count) @(posedge rclk);
  endtask

  task automatic traffic(input int unsigned nanoseconds);
    int unsigned reads_before;
    reads_before = reads;
    writing = 1'b1;
    if ($urandom % 4 == 0) begin
      read_percent = 0;
      #(longint'(nanoseconds) * 500);
      read_percent = 80;
      #(longint'(nanoseconds) * 500);
    end else begin
      #(longint'(nanoseconds) * 1000);
    end
    if (reads == reads_before) begin
      $fatal(1, "sync %0d case %0d: no entry read in %0d ns of traffic", SYNC_STAGES, current_case,
             nanoseconds);
    end
  endtask

  // first access right after a reset ends
  task automatic afe_reset(input int unsigned cycles);
    @(negedge wclk);
    wrst_n = 1'b0;
    frame_cycles(cycles);
    @(negedge wclk);
    wrst_n = 1'b1;
    force_write = 1'b1;
    frame_cycles(2);
    force_write = 1'b0;
  endtask

  task automatic core_reset(input int unsigned cycles);
    @(negedge rclk);
    rrst_n = 1'b0;
    open_epoch(0);
    core_cycles(cycles);
    @(negedge rclk);
    rrst_n = 1'b1;
    force_read = 1'b1;
    core_cycles(2);
    force_read = 1'b0;
  endtask

  // the second reset comes while the handshake of the first may still run
  task automatic core_reset_twice(input int unsigned gap);
    core_reset(1 + $urandom % 2);
    core_cycles(gap);
    core_reset(1 + $urandom % 3);
  endtask

  task automatic run_case(input int unsigned number);
    current_case = number;
    case (number)
      0: afe_reset(1);
      1: afe_reset(2);
      2: afe_reset(3 + $urandom % 60);
      3: core_reset(1);
      4: core_reset(2);
      5: core_reset(3 + $urandom % 500);
      6: core_reset_twice($urandom % 4);
      7: core_reset_twice(4 + $urandom % 40);
      8: begin
        fork
          afe_reset(1 + $urandom % 30);
          core_reset(1 + $urandom % 300);
        join
      end
      9: begin
        frame_stopped = 1'b1;
        #(1000000 + $urandom % 4000000);
        frame_stopped = 1'b0;
      end
      10: begin
        frame_stopped = 1'b1;
        #(200000);
        core_reset(1 + $urandom % 50);
        #(1000000 + $urandom % 2000000);
        frame_stopped = 1'b0;
      end
      11: begin
        frame_stopped = 1'b1;
        #(500000);
        frame_period  = 25000 + $urandom % 75001;
        frame_stopped = 1'b0;
      end
      default: begin
        read_percent = 10;
        #(3000000);
        read_percent = 80;
      end
    endcase
  endtask

  initial begin
    int unsigned seed;
    int unsigned episode;
    done = 1'b0;
    if (!$value$plusargs("seed=%d", seed)) begin
      seed = 1;
    end
    void'($urandom(seed * 7919 + SALT));
    epoch = 0;
    frame_count = 0;
    reads = 0;
    last_read = 0;
    writes = 0;
    dropped = 0;
    frame_period = 25000 + $urandom % 75001;
    frame_stopped = 1'b0;
    writing = 1'b0;
    force_write = 1'b0;
    force_read = 1'b0;
    read_percent = 80;
    current_case = CASES;
    wrst_n = 1'b0;
    rrst_n = 1'b0;
    wvalid = 1'b0;
    wdata = '0;
    rready = 1'b0;
    wrun_seen = 1'b0;
    wrst_seen = 1'b0;

    #(100000 + $urandom % 100000);
    rrst_n = 1'b1;
    #($urandom % 200000);
    @(negedge wclk);
    wrst_n = 1'b1;

    // each reset case once in mid-traffic, then a random mix
    for (episode = 0; episode < EPISODES; episode++) begin
      traffic(3000 + $urandom % 4000);
      run_case(episode < CASES ? episode : $urandom % CASES);
    end

    // drain: every entry written since the last reset must arrive
    traffic(3000);
    writing = 1'b0;
    frame_cycles(4);
    read_percent = 100;
    core_cycles(200);
    foreach (pending[i]) begin
      if (pending[i].epoch == epoch) begin
        $fatal(1, "sync %0d case %0d: entry %0d never read", SYNC_STAGES, current_case,
               pending[i].value);
      end
    end
    if (reads < 1000) begin
      $fatal(1, "sync %0d case %0d: only %0d reads", SYNC_STAGES, current_case, reads);
    end
    $display("sync %0d: %0d written, %0d read, %0d discarded by resets, %0d reset boundaries",
             SYNC_STAGES, writes, reads, dropped + pending.size(), boundaries.size());
    done = 1'b1;
  end

endmodule
