// reset release with requests already waiting
task automatic test_access_after_reset();
  logic [31:0] data;
  logic [31:0] mask;

  mask = 32'($urandom()) & 32'h7FF;
  @(negedge clk);
  rst_n = 1'b0;
  axil.arvalid = 1'b1;
  axil.araddr = ID;
  axil.awvalid = 1'b1;
  axil.awaddr = IRQ_MASK;
  axil.wvalid = 1'b1;
  axil.wdata = mask;
  axil.wstrb = 4'hF;
  repeat ($urandom_range(
      2, 6
  )) begin
    @(negedge clk);
    #1;
    expect_bus_quiet("in reset");
  end

  // the edge after this negedge is the first one that sees rst_n high
  rst_n = 1'b1;
  #1;
  expect_eq("arready before the first edge", 64'(axil.arready), 0);
  expect_eq("awready before the first edge", 64'(axil.awready), 0);
  @(negedge clk);
  #1;
  expect_eq("arready in the first cycle", 64'(axil.arready), 1);
  expect_eq("awready in the first cycle", 64'(axil.awready), 1);
  @(negedge clk);
  axil.arvalid = 1'b0;
  axil.awvalid = 1'b0;
  axil.wvalid  = 1'b0;
  axil.rready  = 1'b1;
  axil.bready  = 1'b1;
  #1;
  while (!axil.rvalid) begin
    @(negedge clk);
    #1;
  end
  data = axil.rdata;
  expect_eq("first read response", 64'(axil.rresp), 64'(OKAY));
  expect_eq("first read data", 64'(data), 64'(32'h4842_4600));
  while (!axil.bvalid) begin
    @(negedge clk);
    #1;
  end
  expect_eq("first write response", 64'(axil.bresp), 64'(OKAY));
  @(negedge clk);
  axil.rready = 1'b0;
  axil.bready = 1'b0;
  mirror[IRQ_MASK] = mask;
  read_expect(IRQ_MASK, mask);
  write_ok(IRQ_MASK, 32'h0);
  mirror[IRQ_MASK] = 32'h0;
endtask

// a write whose response is left waiting with bready low
task automatic write_unanswered(input logic [15:0] addr, input logic [31:0] data);
  @(negedge clk);
  axil.bready  = 1'b0;
  axil.awvalid = 1'b1;
  axil.awaddr  = addr;
  axil.wvalid  = 1'b1;
  axil.wdata   = data;
  axil.wstrb   = 4'hF;
  #1;
  while (!axil.awready) begin
    @(negedge clk);
    #1;
  end
  @(negedge clk);
  axil.awvalid = 1'b0;
  axil.wvalid  = 1'b0;
  #1;
  while (!axil.bvalid) begin
    @(negedge clk);
    #1;
  end
  expect_eq("waiting write response", 64'(axil.bresp), 64'(OKAY));
endtask

// a read whose response is left waiting with rready low
task automatic read_unanswered(input logic [15:0] addr, input logic [31:0] want);
  @(negedge clk);
  axil.rready  = 1'b0;
  axil.arvalid = 1'b1;
  axil.araddr  = addr;
  #1;
  while (!axil.arready) begin
    @(negedge clk);
    #1;
  end
  @(negedge clk);
  axil.arvalid = 1'b0;
  #1;
  while (!axil.rvalid) begin
    @(negedge clk);
    #1;
  end
  expect_eq("waiting read response", 64'(axil.rresp), 64'(OKAY));
  expect_eq("waiting read data", 64'(axil.rdata), 64'(want));
endtask

// Core resets of 1 to 8 cycles while a response waits for its ready, or while
// a request is presented and held through the reset. The waiting response is
// dropped, and a held request is taken at the edge after the first edge that
// samples rst_n high.
task automatic test_reset_on_bus();
  rw_reg_t targets[$];

  foreach (rw_regs[i]) begin
    if (rw_regs[i].addr != CTRL && rw_regs[i].mask != 0) targets.push_back(rw_regs[i]);
  end

  // the rejoin timeout follows TIMING, whose mirror lags a write held through reset
  reach_watch = 0;

  for (int round = 0; round < 32; round++) begin
    int unsigned kind = round % 4;
    bit read_waits = (kind == 0 || kind == 2);
    bit write_waits = (kind == 1 || kind == 2);
    bit present_read = (kind == 3) || ($urandom_range(0, 1) != 0);
    bit present_write = (kind == 3) || ($urandom_range(0, 1) != 0);
    int unsigned lead = $urandom_range(0, 2);
    int unsigned length = $urandom_range(1, 8);
    rw_reg_t first;
    rw_reg_t second;
    logic [31:0] value;
    logic [31:0] held_data;
    bit read_done;
    bit write_done;

    // a register away from its reset value, and responses left waiting
    first = targets[$urandom_range(0, targets.size() - 1)];
    do value = $urandom() & first.mask; while (value == first.reset);
    if (write_waits) begin
      write_unanswered(first.addr, value);
    end else begin
      write_ok(first.addr, value);
    end
    mirror[first.addr] = value;
    if (read_waits) read_unanswered(first.addr, value);
    repeat ($urandom_range(0, 3)) @(negedge clk);

    // requests held off by their own waiting response before the reset
    second = targets[$urandom_range(0, targets.size() - 1)];
    held_data = $urandom();
    repeat (lead) begin
      @(negedge clk);
      if (present_read && read_waits) begin
        axil.arvalid = 1'b1;
        axil.araddr  = first.addr;
      end
      if (present_write && write_waits) begin
        axil.awvalid = 1'b1;
        axil.awaddr  = second.addr;
        axil.wvalid  = 1'b1;
        axil.wdata   = held_data;
        axil.wstrb   = 4'hF;
      end
      #1;
      expect_eq("arready while a read response waits", 64'(axil.arready), 0);
      expect_eq("awready while a write response waits", 64'(axil.awready), 0);
    end

    // reset, checked from its first cycle
    @(negedge clk);
    rst_n = 1'b0;
    if (present_read) begin
      axil.arvalid = 1'b1;
      axil.araddr  = first.addr;
    end
    if (present_write) begin
      axil.awvalid = 1'b1;
      axil.awaddr  = second.addr;
      axil.wvalid  = 1'b1;
      axil.wdata   = held_data;
      axil.wstrb   = 4'hF;
    end
    #1;
    expect_bus_quiet("in the first cycle of a reset");
    for (int c = 2; c <= int'(length); c++) begin
      @(negedge clk);
      axil.rready = ($urandom_range(0, 1) != 0);
      axil.bready = ($urandom_range(0, 1) != 0);
      #1;
      expect_bus_quiet($sformatf("in cycle %0d of a reset", c));
    end

    // release
    @(negedge clk);
    rst_n = 1'b1;
    axil.rready = 1'b0;
    axil.bready = 1'b0;
    ref_reset();
    mirror_reset();
    #1;
    expect_bus_quiet("before the first edge that samples rst_n high");
    @(negedge clk);
    #1;
    expect_eq("arready after the first edge that samples rst_n high", 64'(axil.arready),
              64'(present_read));
    expect_eq("awready after the first edge that samples rst_n high", 64'(axil.awready),
              64'(present_write));
    expect_eq("wready after the first edge that samples rst_n high", 64'(axil.wready),
              64'(present_write));
    expect_eq("bvalid after reset", 64'(axil.bvalid), 0);
    expect_eq("rvalid after reset", 64'(axil.rvalid), 0);

    // only the held requests are answered, a read with the reset value
    @(negedge clk);
    axil.arvalid = 1'b0;
    axil.awvalid = 1'b0;
    axil.wvalid  = 1'b0;
    axil.rready  = 1'b1;
    axil.bready  = 1'b1;
    read_done = !present_read;
    write_done = !present_write;
    repeat (6) begin
      #1;
      if (axil.rvalid) begin
        if (read_done) $fatal(1, "read response after reset without a read (cycle %0d)", cycle);
        expect_eq("response of a read held through reset", 64'(axil.rresp), 64'(OKAY));
        expect_eq("data of a read held through reset", 64'(axil.rdata), 64'(first.reset));
        read_done = 1;
      end
      if (axil.bvalid) begin
        if (write_done) $fatal(1, "write response after reset without a write (cycle %0d)", cycle);
        expect_eq("response of a write held through reset", 64'(axil.bresp), 64'(OKAY));
        write_done = 1;
      end
      @(negedge clk);
    end
    axil.rready = 1'b0;
    axil.bready = 1'b0;
    checks++;
    if (!read_done || !write_done) $fatal(1, "no response to a request held through reset");
    if (present_write) mirror[second.addr] = held_data & second.mask;

    // the bus works with the reset values
    check_glb();
    read_expect(first.addr, mirror[first.addr]);
    if (present_write) read_expect(second.addr, mirror[second.addr]);
  end

  note_event();
  reach_watch = 1;
endtask

task automatic test_reset_values();
  logic [15:0] zero_regs[16] = '{
      STATUS,
      DESC_WRITE_INDEX,
      SEQ_STATUS,
      SWAP_STATUS,
      SWAP_TRIGGER,
      TRIGGER_COUNT,
      SKIP_COUNT,
      DROP_COUNT,
      FRAME_COUNT,
      CTX_STATE,
      16'h0094,
      HOLD_DELAY,
      FIGURE_ENGINE,
      FIGURE_HEADROOM,
      FIGURE_TERMS,
      FIGURE_REACH
  };
  read_expect(ID, 32'h4842_4600);
  read_expect(VERSION, 32'h0001_0000);
  read_expect(CONFIG, {8'(CONTEXTS), 8'(SLOTS), 8'(ENGINES), 8'(GROUPS)});
  check_rw_regs();
  foreach (zero_regs[i]) read_expect(zero_regs[i], 32'h0);
  for (int n = 0; n < 4; n++) read_expect(PATTERN_CHAN0 + 16'(4 * n), 32'h0);
  expect_eq("ctx_allocated after reset", 64'(ctl.ctx_allocated), 0);
  expect_eq("prep_valid after reset", 64'(ctl.prep_valid), 0);
  expect_eq("loss_cycles after reset", 64'(ctl.loss_cycles), 64'(8'd48));
  begin
    logic [31:0] reach;
    logic [1:0] resp;
    axi_read(FIGURE_REACH, reach, resp);
    expect_reach("FIGURE_REACH response after reset", 64'(resp), 64'(OKAY));
    expect_reach("FIGURE_REACH after reset", 64'(reach), 0);
  end
  expect_reach("reach_rows after reset", 64'(evt.reach_rows), 64'(REACH_NONE));
  expect_reach("rejoin_cycles after reset", 64'(evt.rejoin_cycles), 64'(8'd48));
  reach_watch = 1;
  expect_eq("irq after reset", 64'(irq), 0);
  for (int c = 0; c < CONTEXTS; c++) begin
    expect_eq("ctx_run after reset", 64'(ctl.ctx_run[c]), 0);
  end
endtask

// random read-write traffic with byte strobes
task automatic test_rw_registers();
  logic [15:0] ro_regs[$] = '{
      ID,
      VERSION,
      CONFIG,
      DESC_WRITE_INDEX,
      SEQ_STATUS,
      SWAP_STATUS,
      SWAP_TRIGGER,
      TRIGGER_COUNT,
      SKIP_COUNT,
      DROP_COUNT,
      FRAME_COUNT,
      CTX_STATE,
      16'h0094,
      HOLD_DELAY,
      FIGURE_ENGINE,
      FIGURE_HEADROOM,
      FIGURE_TERMS,
      FIGURE_REACH
  };
  for (int i = 0; i < 400; i++) begin
    int unsigned pick;
    logic [31:0] data;
    logic [3:0] strb;
    logic [1:0] resp;
    rw_reg_t r;
    pick = $urandom_range(0, 9);
    if (pick < 6) begin
      r = rw_regs[$urandom_range(0, rw_regs.size()-1)];
      data = $urandom();
      strb = 4'($urandom());
      if (r.addr == CTRL) data[1] = 1'b0;
      axi_write(r.addr, data, strb, resp);
      expect_eq("rw write response", 64'(resp), 64'(OKAY));
      mirror[r.addr] = (mirror[r.addr] & ~(byte_mask(strb) & r.mask)) |
          (data & byte_mask(strb) & r.mask);
      check_glb();
    end else if (pick < 8) begin
      r = rw_regs[$urandom_range(0, rw_regs.size()-1)];
      read_expect(r.addr, mirror[r.addr]);
    end else begin
      logic [15:0] addr;
      logic [31:0] old_value;
      addr = ro_regs[$urandom_range(0, ro_regs.size()-1)];
      read_reg(addr, old_value);
      axi_write(addr, $urandom(), 4'hF, resp);
      expect_eq("read-only write response", 64'(resp), 64'(OKAY));
      read_expect(addr, old_value);
    end
  end
  check_rw_regs();
  write_ok(CTRL, 32'h0);
  mirror[CTRL] = 32'h0;
  for (int n = 0; n < 4; n++) begin
    write_ok(CHAN_MASK0 + 16'(4 * n), 32'h0);
    mirror[CHAN_MASK0+16'(4*n)] = 32'h0;
  end
endtask

// a read and a write of one register in flight together
task automatic test_read_write_overlap();
  for (int k = 0; k < 60; k++) begin
    rw_reg_t r;
    logic [31:0] old_value;
    logic [31:0] new_value;
    logic [31:0] data;
    logic [1:0] wresp;
    logic [1:0] rresp;
    r = rw_regs[$urandom_range(1, rw_regs.size()-1)];
    old_value = mirror[r.addr];
    new_value = $urandom() & r.mask;
    fork
      axi_write(r.addr, new_value, 4'hF, wresp);
      axi_read(r.addr, data, rresp);
    join
    mirror[r.addr] = new_value;
    expect_eq("overlap write response", 64'(wresp), 64'(OKAY));
    expect_eq("overlap read response", 64'(rresp), 64'(OKAY));
    checks++;
    if (aw_cycle == ar_cycle) begin
      expect_eq("read beside a write in the same cycle", 64'(data), 64'(old_value));
    end else if (data !== old_value && data !== new_value) begin
      $fatal(1, "overlapping read returned 0x%0h, neither 0x%0h nor 0x%0h", data, old_value,
             new_value);
    end
  end
  check_rw_regs();
endtask

// unmapped addresses answer SLVERR and change nothing
task automatic test_unmapped();
  logic [15:0] edges[$] = '{
      16'h000C,
      16'h001C,
      16'h0028,
      16'h0054,
      16'h0068,
      16'h007C,
      16'h0098,
      16'h00C0,
      16'h00CC,
      16'h00E8,
      16'h0FFC,
      16'h1220,
      16'h2400,
      16'h3000 + 16'(4 * CHANNELS),
      16'h4040,
      16'h5400,
      16'h9000,
      16'hFFFC
  };
  int unsigned tried = 0;
  tbl_seen = {};
  while (tried < 200) begin
    logic [15:0] addr;
    logic [31:0] data;
    logic [ 1:0] resp;
    if (tried < edges.size()) begin
      addr = edges[tried];
    end else begin
      addr = 16'($urandom());
      if ($urandom_range(0, 1) != 0) addr[15:8] = 8'($urandom_range(0, 0));
    end
    if (is_mapped(addr, 0)) continue;
    tried++;
    axi_write(addr, $urandom(), 4'($urandom()), resp);
    expect_eq($sformatf("write response at unmapped 0x%04h", addr), 64'(resp), 64'(SLVERR));
    axi_read(addr, data, resp);
    expect_eq($sformatf("read response at unmapped 0x%04h", addr), 64'(resp), 64'(SLVERR));
    expect_eq("unmapped read data", 64'(data), 0);
  end
  expect_eq("table writes from unmapped accesses", 64'(tbl_seen.size()), 0);
  check_rw_regs();
  read_expect(STATUS, 32'h0);
  read_expect(SWAP_STATUS, 32'h0);
endtask

// table windows broadcast every word once and read as zero
task automatic test_tables();
  logic [15:0] bases[6] = '{16'h1000, 16'h2000, 16'h3000, 16'h4000, 16'h5000, 16'h6000};
  int unsigned sizes[6] = '{136, 256, CHANNELS, 16, 256, 2048};
  table_e ids[6] = '{TBL_INTERP, TBL_WINDOW, TBL_OFFSET, TBL_PROBE, TBL_IQ, TBL_ELEMENT};
  tbl_seen = {};
  for (int i = 0; i < 300; i++) begin
    int unsigned t;
    int unsigned index;
    logic [31:0] data;
    logic [1:0] resp;
    tbl_word_t got;
    t = $urandom_range(0, 5);
    index = (i < 12) ? ((i % 2 == 0) ? 0 : sizes[i/2] - 1) : $urandom_range(0, sizes[t] - 1);
    if (i < 12) t = i / 2;
    data = $urandom();
    axi_write(bases[t] + 16'(4 * index), data, 4'($urandom()), resp);
    expect_eq("table write response", 64'(resp), 64'(OKAY));
    expect_eq("table broadcasts per write", 64'(tbl_seen.size()), 1);
    got = tbl_seen.pop_front();
    expect_eq("tbl_id", 64'(got.id), 64'(ids[t]));
    expect_eq("tbl_index", 64'(got.index), 64'(index));
    expect_eq("tbl_data", 64'(got.data), 64'(data));
    if ($urandom_range(0, 3) == 0) begin
      read_expect(bases[t] + 16'(4 * index), 32'h0);
    end
  end
  expect_eq("table broadcasts from reads", 64'(tbl_seen.size()), 0);
endtask

// status causes, interrupt, counters and the set-against-clear rule
task automatic pulse_cause(input int unsigned bit_index, input bit aligned = 0);
  if (!aligned) begin
    @(negedge clk);
    #2;
  end
  case (bit_index)
    ST_PATTERN: ctl.pattern_error[$urandom_range(0, CHANNELS-1)] = 1'b1;
    ST_PORT_LOST: evt.port_lost[$urandom_range(0, PORTS-1)] = 1'b1;
    ST_FRAME_WRITTEN: ctl.out_desc_written = 1'b1;
    ST_FRAME_DROPPED: ctl.out_frame_dropped = 1'b1;
    ST_READ_ERROR: ctl.out_read_error = 1'b1;
    ST_WRITE_ERROR: ctl.out_write_error = 1'b1;
    default: $fatal(1, "no direct cause for status bit %0d", bit_index);
  endcase
  @(negedge clk);
  #2;
  ctl.pattern_error = '0;
  evt.port_lost = '0;
  ctl.out_desc_written = 1'b0;
  ctl.out_frame_dropped = 1'b0;
  ctl.out_read_error = 1'b0;
  ctl.out_write_error = 1'b0;
endtask

task automatic test_status();
  int unsigned causes[6] = '{
      ST_PATTERN,
      ST_PORT_LOST,
      ST_FRAME_WRITTEN,
      ST_FRAME_DROPPED,
      ST_READ_ERROR,
      ST_WRITE_ERROR
  };
  logic [31:0] data;
  logic [1:0] resp;
  int unsigned drops = 0;
  int unsigned frames = 0;
  logic [5:0] index;

  foreach (causes[i]) begin
    int unsigned b = causes[i];
    write_ok(IRQ_MASK, 32'(1) << b);
    @(negedge clk);
    #2;
    if (b == ST_FRAME_WRITTEN) begin
      index = 6'($urandom());
      ctl.out_desc_write_index = index;
    end
    pulse_cause(b, 1);
    if (b == ST_FRAME_WRITTEN) frames++;
    if (b == ST_FRAME_DROPPED) drops++;
    expect_eq("irq one cycle after the status bit", 64'(irq), 0);
    @(negedge clk);
    #2;
    expect_eq("irq", 64'(irq), 1);
    read_expect(STATUS, 32'(1) << b);
    write_ok(STATUS, 32'(1) << b);
    read_expect(STATUS, 32'h0);
    expect_eq("irq after clear", 64'(irq), 0);
    if (b == ST_FRAME_WRITTEN) read_expect(DESC_WRITE_INDEX, 32'(index));
  end

  // masked bits do not reach irq
  write_ok(IRQ_MASK, 32'h0);
  pulse_cause(ST_READ_ERROR);
  repeat (3) @(negedge clk);
  expect_eq("masked irq", 64'(irq), 0);
  read_expect(STATUS, 32'(1) << ST_READ_ERROR);

  // a clear with its byte strobe off leaves the bit
  axi_write(STATUS, 32'hFFFF_FFFF, 4'b1101, resp);
  read_expect(STATUS, 32'(1) << ST_READ_ERROR);
  write_ok(STATUS, 32'hFFFF_FFFF);
  read_expect(STATUS, 32'h0);

  // set wins against a clear in the same cycle
  for (int k = 0; k < 4; k++) begin
    int unsigned b = causes[$urandom_range(0, 5)];
    pulse_cause(b);
    if (b == ST_FRAME_WRITTEN) frames++;
    if (b == ST_FRAME_DROPPED) drops++;
    fork
      begin
        @(write_accepted);
        pulse_cause(b, 1);
      end
    join_none
    axi_write(STATUS, 32'(1) << b, 4'hF, resp);
    if (b == ST_FRAME_WRITTEN) frames++;
    if (b == ST_FRAME_DROPPED) drops++;
    read_expect(STATUS, 32'(1) << b);
    write_ok(STATUS, 32'(1) << b);
    read_expect(STATUS, 32'h0);
  end

  // counters
  repeat ($urandom_range(
      1, 5
  )) begin
    pulse_cause(ST_FRAME_DROPPED);
    drops++;
  end
  read_expect(DROP_COUNT, 32'(drops));
  read_expect(FRAME_COUNT, 32'(frames));
  write_ok(STATUS, 32'hFFFF_FFFF);

  // per-channel pattern errors
  for (int n = 0; n < 4; n++) write_ok(PATTERN_CHAN0 + 16'(4 * n), 32'hFFFF_FFFF);
  begin
    logic [127:0] want;
    want = '0;
    @(negedge clk);
    #2;
    for (int k = 0; k < 6; k++) begin
      int unsigned ch = $urandom_range(0, CHANNELS - 1);
      ctl.pattern_error[ch] = 1'b1;
      want[ch] = 1'b1;
    end
    @(negedge clk);
    #2;
    ctl.pattern_error = '0;
    for (int n = 0; n < 4; n++) read_expect(PATTERN_CHAN0 + 16'(4 * n), want[32*n+:32]);
    for (int n = 0; n < 4; n++) write_ok(PATTERN_CHAN0 + 16'(4 * n), want[32*n+:32]);
    for (int n = 0; n < 4; n++) read_expect(PATTERN_CHAN0 + 16'(4 * n), 32'h0);
  end
  write_ok(STATUS, 32'hFFFF_FFFF);
  read_expect(STATUS, 32'h0);
endtask

// checker refusals with index and reason, and event table readback

task automatic request_swap(input int unsigned length);
  swap_checking = 1;
  write_ok(SEQ_LEN, 32'(length));
  mirror[SEQ_LEN] = 32'(length) & 32'h7F;
  write_ok(CTRL, mirror[CTRL] | 32'h2);
  swap_write_cycle = aw_cycle;
endtask

task automatic test_checker();
  int unsigned bad_lengths[3] = '{0, 65, 127};
  bit accepted;
  logic [31:0] data;
  logic [1:0] resp;

  case_name = "checker_tables";
  load_probes();
  for (int i = 0; i < 64; i++) write_entry(i, good_event());
  for (int k = 0; k < 30; k++) begin
    int unsigned length = (k < 4) ? 64 : $urandom_range(1, 64);
    int unsigned bad = (k < 4) ? length - 1 : $urandom_range(0, length - 1);
    int unsigned rule = (k < 8) ? 2 + k : $urandom_range(2, 9);
    event_cfg_t  ev;
    for (int i = 0; i < int'(length); i++) begin
      if (check_event(bank_cfg[tb_shadow][i]) != 0) write_entry(i, good_event());
    end
    ev = break_rule(bank_cfg[tb_shadow][bad], rule);
    if ($urandom_range(0, 2) == 0) ev = break_rule(ev, $urandom_range(2, 9));
    write_entry(bad, ev);
    if (bad + 1 < length && $urandom_range(0, 1) != 0) begin
      write_entry(bad + 1, break_rule(bank_cfg[tb_shadow][bad+1], $urandom_range(2, 9)));
    end
    request_swap(length);

    // the event window is closed while the checker walks it
    if (k < 4) begin
      axi_write(EVT_BASE, 32'h0, 4'hF, resp);
      expect_eq("event write while checking", 64'(resp), 64'(SLVERR));
      axi_read(EVT_BASE + 16'h10, data, resp);
      expect_eq("event read while checking", 64'(resp), 64'(SLVERR));
    end
    expect_check(length, accepted);
    if (accepted) $fatal(1, "refusal case was accepted");
    read_expect(STATUS, 32'(1) << ST_SWAP_REFUSED);
    write_ok(STATUS, 32'(1) << ST_SWAP_REFUSED);
  end

  // rule precedence within one entry, and an entry exactly at the rate limit
  for (int first = 2; first <= 8; first++) begin
    for (int second = first + 1; second <= 9; second++) begin
      event_cfg_t  ev;
      int unsigned length = $urandom_range(2, 6);
      ev = random_event();
      ev.lines = 6'(2 * ENGINES);
      ev.fs_khz = 16'(40984 / 2);
      write_entry(0, ev);
      for (int i = 1; i < int'(length); i++) begin
        if (check_event(bank_cfg[tb_shadow][i]) != 0) write_entry(i, good_event());
      end
      write_entry(length - 1, break_rule(break_rule(bank_cfg[tb_shadow][length-1], second), first));
      request_swap(length);
      expect_check(length, accepted);
      if (accepted) $fatal(1, "precedence case was accepted");
    end
  end
  write_ok(STATUS, 32'hFFFF_FFFF);

  // length out of range
  foreach (bad_lengths[i]) begin
    request_swap(bad_lengths[i]);
    expect_check(bad_lengths[i], accepted);
  end
  write_ok(STATUS, 32'hFFFF_FFFF);

  // readback of the shadow copy
  for (int k = 0; k < 40; k++) begin
    int unsigned entry = $urandom_range(0, 63);
    int unsigned word = $urandom_range(0, 15);
    read_expect(EVT_BASE + 16'(64 * entry + 4 * word), bank_words[tb_shadow][entry][word]);
  end
endtask

function automatic bit listed(input int unsigned values[$], input int unsigned value);
  foreach (values[i]) if (values[i] == value) return 1;
  return 0;
endfunction

// a table of the given length with frame starts at the listed entries
task automatic load_table(input int unsigned length, input int unsigned frame_starts[$]);
  for (int i = 0; i < int'(length); i++) begin
    event_cfg_t ev;
    ev = good_event();
    ev.frame_first = listed(frame_starts, i);
    ev.frame_last = listed(frame_starts, i + 1) || (i == int'(length) - 1);
    write_entry(i, ev);
  end
endtask

task automatic accept_swap(input int unsigned length);
  bit accepted;
  request_swap(length);
  expect_check(length, accepted);
  if (!accepted) $fatal(1, "valid table refused");
  ref_new = bank_cfg[tb_shadow];
  ref_fig_new = bank_fig;
  ref_new_len = length;
  ref_pending = 1;
  swap_checking = 0;
  note_restage();
endtask

// one imaging step: trigger, start and finish the previous event, release old contexts
row_t next_row;

task automatic step(input logic [PORTS-1:0] missing = '0, input logic [PORTS-1:0] realigned = '0);
  wait_waiting();
  trigger(next_row, missing, realigned);
  next_row = next_row + row_t'($urandom_range(200, 3000));
  engines_run(ref_newest);
  engines_leave(ref_newest);
  for (int c = 0; c < CONTEXTS; c++) begin
    if (ref_alloc[c] && ref_trig[c] && c != ref_newest) release_ctx(c);
  end
endtask

task automatic step_hold();
  trigger(next_row, '0, '0);
  next_row = next_row + row_t'($urandom_range(200, 3000));
  engines_run(ref_newest);
  engines_leave(ref_newest);
endtask

function automatic int unsigned allocated_count();
  int unsigned count = 0;
  for (int c = 0; c < CONTEXTS; c++) count += ref_alloc[c];
  return count;
endfunction

task automatic check_counts();
  logic [31:0] data;
  read_expect(TRIGGER_COUNT, 32'(ref_triggers));
  read_expect(SKIP_COUNT, 32'(ref_skips));
  read_expect(HOLD_DELAY, 32'(hold_delay));
  read_reg(SEQ_STATUS, data);
  expect_eq("sequence length", 64'(data[6:0]), 64'(ref_len));
  expect_eq("table valid", 64'(data[16]), 64'(ref_valid));
endtask


task automatic test_sequencer();
  logic [31:0] data;
  logic [1:0] resp;
  int unsigned starts[$] = '{0, 3};

  load_table(6, starts);
  accept_swap(6);

  // pending with the block disabled: the event window stays closed
  axi_write(EVT_BASE + 16'h40, 32'h0, 4'hF, resp);
  expect_eq("event write while pending", 64'(resp), 64'(SLVERR));
  axi_read(EVT_BASE, data, resp);
  expect_eq("event read while pending", 64'(resp), 64'(SLVERR));
  read_reg(SEQ_STATUS, data);
  expect_eq("no active table while pending", 64'(data[17:0]), 0);
  expect_eq("loss_cycles before the first event", 64'(ctl.loss_cycles), 64'(mirror[TIMING][15:8]));

  // port 1 fully masked, so its absence does not mark events
  write_ok(CHAN_MASK0, 32'hFFFF_0000);
  mirror[CHAN_MASK0] = 32'hFFFF_0000;

  auto_prep = 1;
  next_row = row_t'($urandom());
  write_ok(CTRL, 32'h1);
  mirror[CTRL] = 32'h1;
  wait_waiting();
  read_reg(SWAP_STATUS, data);
  expect_eq("pending after the first allocation", 64'(data[1]), 0);

  step();
  expect_eq("swap done count", 64'(ref_swaps_done), 1);
  read_expect(SWAP_TRIGGER, ref_swap_trigger);
  read_reg(STATUS, data);
  expect_eq("swap done status", 64'(data[ST_SWAP_DONE]), 1);
  expect_eq("loss_cycles of the newest event", 64'(ctl.loss_cycles), 64'(ref_loss));

  step(.realigned(PORTS'(1) << $urandom_range(0, PORTS - 1)));
  read_reg(STATUS, data);
  expect_eq("realigned status", 64'(data[ST_REALIGNED]), 1);
  step(.missing(PORTS'(2)));
  read_reg(STATUS, data);
  expect_eq("missing status for a masked port", 64'(data[ST_PORT_MISSING]), 0);
  if (PORTS > 2) begin
    step(.missing(PORTS'(4)));
    read_reg(STATUS, data);
    expect_eq("missing status", 64'(data[ST_PORT_MISSING]), 1);
  end
  write_ok(STATUS, 32'hFFFF_FFFF);

  // port loss and data end of the running event
  wait_waiting();
  trigger(next_row, '0, '0);
  next_row = next_row + 500;
  @(negedge clk);
  #2;
  evt.port_lost = PORTS'(2);
  @(negedge clk);
  #2;
  evt.port_lost = '0;
  expect_eq("masked port loss", 64'(ctl.ctx_run[ref_newest].invalid), 0);
  evt.port_lost = PORTS'(1);
  @(negedge clk);
  #2;
  evt.port_lost = '0;
  expect_eq("port loss", 64'(ctl.ctx_run[ref_newest].invalid), 1);
  evt.data_end = 1'b1;
  evt.data_end_row = next_row - 100;
  @(negedge clk);
  #2;
  evt.data_end = 1'b0;
  expect_eq("data end valid", 64'(ctl.ctx_run[ref_newest].end_valid), 1);
  expect_eq("data end row", 64'(ctl.ctx_run[ref_newest].end_row), 64'(next_row - 100));
  ref_end[ref_newest] = 1;
  ref_end_row[ref_newest] = next_row - 100;
  engines_run(ref_newest);
  engines_leave(ref_newest);

  // data end and port loss in the cycle of a trigger belong to the older event
  wait_waiting();
  trigger(next_row, '0, '0, 0, 0, 1, next_row - 37, PORTS'(1));
  expect_eq("new event not flagged by the loss", 64'(ctl.ctx_run[ref_newest].invalid), 0);
  next_row += 800;
  engines_run(ref_newest);
  engines_leave(ref_newest);
  for (int c = 0; c < CONTEXTS; c++) begin
    if (ref_alloc[c] && ref_trig[c] && c != ref_newest) release_ctx(c);
  end

  for (int i = 0; i < 14; i++) begin
    step(.missing(PORTS'($urandom_range(0, 3) == 0 ? $urandom() : 0)),
         .realigned(PORTS'($urandom_range(0, 5) == 0 ? $urandom() : 0)));
    if (i % 5 == 0) expect_eq("loss_cycles", 64'(ctl.loss_cycles), 64'(ref_loss));
  end
  check_counts();
  write_ok(STATUS, 32'hFFFF_FFFF);
endtask

// a trigger while the newest event is pending, and triggers with no context
task automatic test_skips();
  logic [31:0] data;
  int unsigned first;
  int unsigned skips_before;

  wait_waiting();
  first = ref_waiting_ctx;
  trigger(next_row, '0, '0);
  next_row += 700;
  for (int c = 0; c < CONTEXTS; c++) begin
    if (ref_alloc[c] && ref_trig[c] && c != ref_newest) release_ctx(c);
  end

  // some engines have not started the newest context yet
  engines_run(first, ENGINES'($urandom_range(0, (1 << ENGINES) - 2)));
  skips_before = ref_skips;
  wait_waiting();
  trigger(next_row, '0, '0);
  next_row += 700;
  expect_eq("pending skip counted", 64'(ref_skips), 64'(skips_before + 1));
  expect_eq("skipped flag", 64'(ctl.ctx_run[ref_newest].skipped), 1);
  read_reg(STATUS, data);
  expect_eq("skipped status", 64'(data[ST_SKIPPED]), 1);
  read_expect(SKIP_COUNT, 32'(ref_skips));
  engines_run(first);
  engines_leave(first);
  engines_leave(ref_newest);
  release_ctx(first);

  // fill every context, then trigger with none free
  while (1) begin
    int unsigned busy = 0;
    for (int c = 0; c < CONTEXTS; c++) busy += ref_alloc[c];
    if (busy == CONTEXTS && !ref_waiting) break;
    wait_waiting();
    trigger(next_row, '0, '0);
    next_row += 900;
    engines_run(ref_newest);
    engines_leave(ref_newest);
  end
  repeat (30) @(negedge clk);
  for (int k = 0; k < 3; k++) begin
    trigger(next_row, '0, '0);
    next_row += 900;
    read_reg(SEQ_STATUS, data);
    expect_eq("pointer after a consumed event", 64'(data[13:8]), 64'(ref_ptr));
  end
  read_expect(SKIP_COUNT, 32'(ref_skips));

  // a trigger right after a context frees is allocated and bound at once
  repeat (30) @(negedge clk);
  pulse_core_trigger();
  release_ctx(ref_next_ctx);
  trigger(next_row, '0, '0, 1, 1);
  next_row += 900;
  engines_run(ref_newest);
  engines_leave(ref_newest);
  for (int c = 0; c < CONTEXTS; c++) begin
    if (ref_alloc[c] && c != ref_newest) release_ctx(c);
  end
  for (int i = 0; i < 6; i++) step();
  check_counts();
  write_ok(STATUS, 32'hFFFF_FFFF);
endtask

// A skipped event leaves the engines at once and can be released before its
// preparation starts. prep_valid must stay up, and the context must not be
// allocated again until its preparation has finished.
task automatic test_release_before_prep();
  int unsigned first;
  int unsigned held;

  wait_waiting();
  wait_prep_idle();
  auto_prep = 0;
  first = ref_waiting_ctx;
  trigger(next_row, '0, '0);
  next_row += 700;
  for (int c = 0; c < CONTEXTS; c++) begin
    if (ref_alloc[c] && ref_trig[c] && c != ref_newest) release_ctx(c);
  end

  // the next event is skipped while its preparation waits
  wait_waiting();
  held = ref_waiting_ctx;
  trigger(next_row, '0, '0);
  next_row += 700;
  expect_eq("skipped before its preparation", 64'(ctl.ctx_run[held].skipped), 1);
  engines_run(first);
  engines_leave(first);
  engines_leave(held);
  release_ctx(first);
  release_ctx(held);
  repeat (3) @(negedge clk);
  #2;
  expect_eq("prep_valid held after the release", 64'(ctl.prep_valid), 1);
  expect_eq("prep_ctx held after the release", 64'(ctl.prep_ctx), 64'(held));

  // run the other contexts until the held one is next in turn
  for (int k = 0; k < CONTEXTS - 1; k++) begin
    wait_waiting();
    trigger(next_row, '0, '0);
    next_row += 700;
    engines_run(ref_newest);
    engines_leave(ref_newest);
    for (int c = 0; c < CONTEXTS; c++) begin
      if (ref_alloc[c] && ref_trig[c] && c != ref_newest) release_ctx(c);
    end
  end
  expect_eq("held context next in turn", 64'(ref_next_ctx), 64'(held));
  repeat (40) @(negedge clk);
  #2;
  expect_eq("no allocation before prep_start", 64'(ctl.ctx_allocated[held]), 0);
  prep_begin();
  repeat (40) @(negedge clk);
  #2;
  expect_eq("no allocation before prep_done", 64'(ctl.ctx_allocated[held]), 0);
  prep_end();
  wait_waiting();
  expect_eq("held context allocated after prep_done", 64'(ref_waiting_ctx), 64'(held));

  auto_prep = 1;
  for (int i = 0; i < 4; i++) step();
  check_counts();
  write_ok(STATUS, 32'hFFFF_FFFF);
endtask

// swaps accepted at different points of a frame
task automatic test_swap_boundary();
  logic [31:0] data;

  for (int round = 0; round < 6; round++) begin
    int unsigned length = $urandom_range(2, 8);
    int unsigned starts[$];
    int unsigned done_before;
    int unsigned lead;
    event_cfg_t new_cfg[64];

    // the shadow still holds the previous table
    for (int k = 0; k < 4; k++) begin
      int unsigned entry = $urandom_range(0, 5);
      if (bank_known[tb_shadow][entry]) begin
        read_expect(EVT_BASE + 16'(64 * entry + 4 * (k + 1)), bank_words[tb_shadow][entry][k+1]);
      end
    end

    starts = '{0};
    for (int i = 1; i < int'(length); i++) if ($urandom_range(0, 2) == 0) starts.push_back(i);
    load_table(length, starts);
    new_cfg = bank_cfg[tb_shadow];
    lead = $urandom_range(0, 5);
    for (int i = 0; i < int'(lead); i++) step();
    wait_waiting();
    done_before = ref_swaps_done;
    if (round == 2) begin
      // every context busy, so nothing is allocated while the checker runs
      while (allocated_count() < CONTEXTS) begin
        step_hold();
        wait_waiting();
      end
      pulse_core_trigger();
      repeat (2) @(negedge clk);
      fork
        begin
          @(write_accepted);
          trigger(next_row, '0, '0, 1);
        end
      join_none
      request_swap(length);
      next_row += 800;
      begin
        bit accepted;
        expect_check(length, accepted);
        if (!accepted) $fatal(1, "valid table refused");
        ref_new = new_cfg;
        ref_fig_new = bank_fig;
        ref_new_len = length;
        ref_pending = 1;
        swap_checking = 0;
        note_restage();
      end
      for (int c = 0; c < CONTEXTS; c++) begin
        if (ref_alloc[c] && ref_trig[c] && c != ref_newest) begin
          engines_run(c);
          engines_leave(c);
        end
      end
      engines_run(ref_newest);
      engines_leave(ref_newest);
      for (int c = 0; c < CONTEXTS; c++) begin
        if (ref_alloc[c] && c != ref_newest) release_ctx(c);
      end
    end else if (round == 4) begin
      // every context busy, so the swap can only take effect at a consumed event
      while (allocated_count() < CONTEXTS) begin
        step_hold();
        wait_waiting();
      end
      step_hold();

      // consume entries until the staged one has a longer loss timeout than
      // the newest, each consumed entry giving its own
      for (int k = 0; ref_active[ref_ptr].loss_cycles <= ref_loss; k++) begin
        logic [7:0] consumed_loss;
        if (k > 64) $fatal(1, "no entry with a longer loss timeout");
        repeat (30) @(negedge clk);
        consumed_loss = ref_active[ref_ptr].loss_cycles;
        trigger(next_row, '0, '0);
        next_row += 900;
        expect_eq("loss_cycles of a consumed entry", 64'(ctl.loss_cycles), 64'(consumed_loss));
        ref_loss = consumed_loss;
      end
      repeat (30) @(negedge clk);

      // the rejoin timeout keeps its figure while the accepted swap
      // restarts the staging copy
      begin
        bit restaged = 0;
        logic [7:0] held;
        logic [7:0] restaged_loss;
        held = 8'(rejoin_pair(ref_loss, ref_loss_fs, ref_active[ref_ptr]));
        restaged_loss = ref_active[ref_ptr].frame_first ?
            8'(rejoin_pair(ref_loss, ref_loss_fs, new_cfg[0])) : held;
        fork
          begin
            accept_swap(length);
            repeat (30) @(negedge clk);
            restaged = 1;
          end
          while (!restaged) begin
            @(negedge clk);
            #2;
            if (evt.rejoin_cycles != held && evt.rejoin_cycles != restaged_loss) begin
              expect_reach($sformatf("rejoin_cycles during a restaged copy, %0d or %0d", held,
                                     restaged_loss), 64'(evt.rejoin_cycles), 64'(held));
            end
            checks++;
          end
        join
      end

      // a consumed entry gives its loss timeout
      begin
        bit first = 1;
        while (ref_swaps_done == done_before) begin
          logic [7:0] consumed_loss;
          consumed_loss = (ref_pending && (!ref_valid || ref_active[ref_ptr].frame_first)) ?
              ref_new[0].loss_cycles : ref_active[ref_ptr].loss_cycles;
          trigger(next_row, '0, '0);
          next_row += 900;
          if (first) begin
            expect_eq("loss_cycles of a consumed entry", 64'(ctl.loss_cycles), 64'(consumed_loss));
            first = 0;
          end
          if (ref_triggers > 100000) $fatal(1, "swap never took effect");
        end
      end
      for (int c = 0; c < CONTEXTS; c++) begin
        if (ref_alloc[c] && c != ref_newest) release_ctx(c);
      end
      release_ctx(ref_newest);
    end else begin
      accept_swap(length);
    end
    while (ref_swaps_done == done_before) step();
    read_expect(SWAP_TRIGGER, ref_swap_trigger);
    read_reg(STATUS, data);
    expect_eq("swap done status", 64'(data[ST_SWAP_DONE]), 1);
    write_ok(STATUS, 32'(1) << ST_SWAP_DONE);
    read_reg(SEQ_STATUS, data);
    expect_eq("active length after swap", 64'(data[6:0]), 64'(length));
    for (int i = 0; i < 3; i++) step();
  end
  check_counts();
endtask

// an entry of one line and 120 samples that passes every checker rule
function automatic event_cfg_t reach_entry(input logic [15:0] fs_khz, input logic [7:0] loss,
                                           input logic [15:0] offset);
  event_cfg_t ev;
  span_result_t r;
  for (int tries = 0; tries < 100; tries++) begin
    ev = random_event();
    ev.lines = 6'd1;
    ev.samples = DEPTH_W'(120);
    ev.fs_khz = fs_khz;
    ev.loss_cycles = loss;
    ev.delay_offset = offset;
    ev.frame_first = 1'b0;
    ev.frame_last = 1'b0;
    r = span_ref(pack_event(ev, 0));
    if (check_event(ev) == 0 && r.reason == 0) return ev;
  end
  $fatal(1, "no entry at %0d kHz passes the span and lag rules", fs_khz);
  return ev;
endfunction

// wait until the next trigger binds with no start delay
task automatic wait_hold_clear();
  longint need;
  if (!hold_bound) return;
  need = hold_max(hold_free_last, hold_latest_start);
  need = hold_max(need, hold_max(hold_free_before, hold_prep_done) + 2500);
  while (longint'(cycle) - hold_last < need + 8) @(negedge clk);
endtask

task automatic release_older();
  for (int c = 0; c < CONTEXTS; c++) begin
    if (ref_alloc[c] && ref_trig[c] && c != ref_newest) release_ctx(c);
  end
endtask

// The reach and the rejoin timeout at a bind, a skip, a consumed entry and a
// core reset. Entries 0 and 1 are the customer's pair (40 MS/s with loss 20,
// then 10 MS/s with loss 200 and delay_offset 64), whose change times of 134
// and 534 cycles clamp the rejoin timeout to 66. Entry 3 has loss 0, which
// counts as longer than any other, so the clamp applies on both sides of it.
localparam int unsigned PAIR_REJOIN = 66;

task automatic test_reach();
  event_cfg_t entries[4];
  string names[4] = '{
      "rejoin_cycles between the customer's pair",
      "rejoin_cycles from 10 to 40 MS/s",
      "rejoin_cycles before a next entry with loss 0",
      "rejoin_cycles after a newest entry with loss 0"
  };
  int unsigned first;

  span_reset();
  expect_reach("reach_rows after a core reset", 64'(evt.reach_rows), 64'(REACH_NONE));
  entries[0] = reach_entry(16'd40000, 8'd20, 16'd0);
  entries[1] = reach_entry(16'd10000, 8'd200, 16'd64);
  entries[2] = reach_entry(16'd40000, 8'd20, 16'd0);
  entries[3] = reach_entry(16'd10000, 8'd0, 16'd0);
  entries[0].frame_first = 1'b1;
  entries[3].frame_last = 1'b1;
  for (int i = 0; i < 4; i++) write_entry(i, entries[i]);
  accept_swap(4);

  auto_prep = 1;
  next_row = row_t'($urandom());
  write_ok(CTRL, 32'h1);
  mirror[CTRL] = 32'h1;
  wait_waiting();
  repeat (4) @(negedge clk);
  expect_reach("reach_rows before the first bind", 64'(evt.reach_rows), 64'(REACH_NONE));

  // each entry bound with no delay, its reach shown until the next trigger
  for (int i = 0; i < 4; i++) begin
    wait_waiting();
    wait_hold_clear();
    trigger(next_row, '0, '0);
    next_row += 900;
    expect_reach($sformatf("entry %0d bound without a skip", i),
                 64'(ctl.ctx_run[ref_newest].skipped), 0);
    expect_reach($sformatf("reach_rows of entry %0d", i), 64'(evt.reach_rows),
                 64'(ref_fig_active[i].reach));
    engines_run(ref_newest);
    engines_leave(ref_newest);
    release_older();
    wait_waiting();
    repeat (4) @(negedge clk);
    expect_reach(names[i], 64'(evt.rejoin_cycles), 64'(PAIR_REJOIN));
  end

  // a trigger while the newest event has not started is skipped
  wait_waiting();
  wait_hold_clear();
  trigger(next_row, '0, '0);
  next_row += 900;
  first = ref_newest;
  release_older();
  wait_waiting();
  trigger(next_row, '0, '0);
  next_row += 900;
  expect_reach("trigger before the newest event started is skipped",
               64'(ctl.ctx_run[ref_newest].skipped), 1);
  expect_reach("reach_rows of a skipped trigger", 64'(evt.reach_rows), 0);
  engines_run(first);
  engines_leave(first);
  engines_leave(ref_newest);
  release_older();

  // every context busy, so the trigger consumes its entry
  while (1) begin
    int unsigned busy = 0;
    for (int c = 0; c < CONTEXTS; c++) busy += ref_alloc[c];
    if (busy == CONTEXTS && !ref_waiting) break;
    wait_waiting();
    wait_hold_clear();
    trigger(next_row, '0, '0);
    next_row += 900;
    engines_run(ref_newest);
    engines_leave(ref_newest);
  end
  expect_reach("reach_rows of the last bound entry", 64'(evt.reach_rows == 0), 0);
  repeat (STAGE_SETTLE + 6) @(negedge clk);
  trigger(next_row, '0, '0);
  next_row += 900;
  expect_reach("reach_rows of a consumed entry", 64'(evt.reach_rows), 0);
  repeat (STAGE_SETTLE + 6) @(negedge clk);
  expect_reach("rejoin_cycles after a consumed entry", 64'(evt.rejoin_cycles), 64'(PAIR_REJOIN));

  release_older();
  for (int i = 0; i < 4; i++) step();
  check_counts();
  write_ok(STATUS, 32'hFFFF_FFFF);
endtask

// reset in the middle of register and trigger traffic
task automatic test_reset_mid_traffic();
  logic [31:0] data;
  int unsigned starts[$] = '{0};

  // the processes stopped below can leave the reference of the reach behind
  reach_watch = 0;
  fork
    begin
      forever begin
        logic [1:0] resp;
        rw_reg_t r;
        // enable and the channel mask stay as they are, so the sequencer keeps running
        do begin
          r = rw_regs[$urandom_range(0, rw_regs.size()-1)];
        end while (r.addr == CTRL || (r.addr >= CHAN_MASK0 && r.addr < CHAN_MASK0 + 16));
        axi_write(r.addr, $urandom(), 4'($urandom()), resp);
        axi_read(16'h0080, data, resp);
      end
    end
    begin
      forever step();
    end
    begin
      repeat ($urandom_range(50, 600)) @(negedge clk);
    end
  join_any
  disable fork;

  // one-cycle pulses of the stopped processes end here
  ctl.release_valid = 1'b0;
  evt.start = 1'b0;
  evt.data_end = 1'b0;
  evt.port_lost = '0;

  @(negedge clk);
  rst_n = 1'b0;
  #1;
  expect_bus_quiet("in the first cycle of a reset in mid-traffic");
  repeat ($urandom_range(
      1, 8
  )) begin
    @(negedge clk);
    #1;
    expect_bus_quiet("in reset");
  end
  idle_inputs();
  ref_reset();
  mirror_reset();
  auto_prep = 0;
  $display("%0d: access after reset", cycle);
  test_access_after_reset();
  $display("%0d: reset values", cycle);
  test_reset_values();
  load_probes();

  // the block works again from a fresh table
  load_table(3, starts);
  accept_swap(3);
  auto_prep = 1;
  write_ok(CTRL, 32'h1);
  mirror[CTRL] = 32'h1;
  for (int i = 0; i < 5; i++) step();
  check_counts();
endtask

initial begin
  if (!$value$plusargs("seed=%d", seed)) seed = 1;
  process::self().srandom(seed);
  checks = 0;
  span_checks = 0;
  walk_reads = 0;
  cycle = 0;
  allocations = 0;
  prep_wait = 0;
  auto_prep = 0;
  idle_inputs();
  hbf_ctl_ref_init(GROUPS, ENGINES, BANK_WORDS);
  build_rw_list();
  mirror_reset();
  ref_reset();
  rst_n = 1'b0;
  repeat (4) @(negedge clk);

  $display("%0d: access after reset", cycle);
  test_access_after_reset();
  $display("%0d: reset values", cycle);
  test_reset_values();
  $display("%0d: reset on the register bus", cycle);
  test_reset_on_bus();
  $display("%0d: rw registers", cycle);
  test_rw_registers();
  $display("%0d: read write overlap", cycle);
  test_read_write_overlap();
  $display("%0d: unmapped", cycle);
  test_unmapped();
  $display("%0d: tables", cycle);
  test_tables();
  $display("%0d: status", cycle);
  test_status();
  $display("%0d: checker", cycle);
  test_checker();
  test_span();
  case_name = "sequencer";
  $display("%0d: sequencer", cycle);
  test_sequencer();
  $display("%0d: skips", cycle);
  test_skips();
  $display("%0d: release before preparation", cycle);
  test_release_before_prep();
  $display("%0d: swap boundary", cycle);
  test_swap_boundary();
  case_name = "reach";
  $display("%0d: reach and rejoin timeout", cycle);
  test_reach();
  $display("%0d: reset mid traffic", cycle);
  test_reset_mid_traffic();
  $display("%0d: requests without a reset between them", cycle);
  test_walk_sequences();
  if (checks == 0 || allocations == 0 || span_checks == 0 || walk_reads == 0 || figure_checks == 0)
  begin
    $fatal(1, "no checks ran");
  end
  $display("hold-off: %0d entries' figures compared, %0d left out while enabled, %0d triggers skipped by the hold-off",
           figure_checks, figure_skips, ref_hold_skips);
  foreach (group_count[group]) begin
    $display("%s cases: %0d against the exact figures, span rule at most %0d rows above, lag rule at most %0d",
             group, group_count[group], span_excess[group], lag_excess[group]);
  end
  foreach (rule_misses[i]) $display("RULE %s", rule_misses[i]);
  foreach (verdict_misses[i]) $display("DESIGN %s", verdict_misses[i]);
  $display("reach: %0d triggers compared, rejoin timeout compared in %0d cycles", reach_checks,
           rejoin_checks);
  foreach (reach_miss_count[what]) begin
    $display("REACH %s, %0d times in all", reach_miss_first[what], reach_miss_count[what]);
  end
  if (reach_checks == 0 || rejoin_checks == 0) $fatal(1, "no reach checks ran");
  if (reach_miss_count.size() != 0) begin
    $fatal(1, "the reach or the rejoin timeout differs from its reference");
  end
  $display("%0d named checker cases, %0d design verdicts differ from the reference, %0d rule figures differ from the register manual",
           cases_run, verdict_misses.size(), rule_misses.size());
  if (verdict_misses.size() != 0 || rule_misses.size() != 0) begin
    $fatal(1, "the checker differs from its reference");
  end
  $display("checks %0d, span checks %0d, allocations %0d, triggers %0d, cycles %0d", checks,
           span_checks, allocations, ref_triggers, cycle);
  $display("TEST PASSED");
  $finish;
end
