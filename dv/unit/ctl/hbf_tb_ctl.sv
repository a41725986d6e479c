module hbf_tb_ctl;

  import hbf_pkg::*;
  import hbf_tb_ctl_pkg::*;

  timeunit 1ns; timeprecision 100ps;

  localparam int unsigned WATCHDOG_CYCLES = 20_000_000;
  localparam logic [1:0] OKAY = 2'b00;
  localparam logic [1:0] SLVERR = 2'b10;

  // register offsets and bits, as given in the register document
  localparam logic [15:0] ID = 16'h0000;
  localparam logic [15:0] VERSION = 16'h0004;
  localparam logic [15:0] CONFIG = 16'h0008;
  localparam logic [15:0] CTRL = 16'h0010;
  localparam logic [15:0] STATUS = 16'h0014;
  localparam logic [15:0] IRQ_MASK = 16'h0018;
  localparam logic [15:0] TIMING = 16'h0024;
  localparam logic [15:0] DESC_WRITE_INDEX = 16'h0050;
  localparam logic [15:0] SEQ_LEN = 16'h0060;
  localparam logic [15:0] SEQ_STATUS = 16'h0064;
  localparam logic [15:0] SWAP_STATUS = 16'h0070;
  localparam logic [15:0] SWAP_TRIGGER = 16'h0074;
  localparam logic [15:0] CHECK_SPAN = 16'h0078;
  localparam logic [15:0] TRIGGER_COUNT = 16'h0080;
  localparam logic [15:0] SKIP_COUNT = 16'h0084;
  localparam logic [15:0] DROP_COUNT = 16'h0088;
  localparam logic [15:0] FRAME_COUNT = 16'h008C;
  localparam logic [15:0] CTX_STATE = 16'h0090;
  localparam logic [15:0] HOLD_DELAY = 16'h00D0;
  localparam logic [15:0] FIGURE_INDEX = 16'h00D4;
  localparam logic [15:0] FIGURE_ENGINE = 16'h00D8;
  localparam logic [15:0] FIGURE_HEADROOM = 16'h00DC;
  localparam logic [15:0] FIGURE_TERMS = 16'h00E0;
  localparam logic [15:0] FIGURE_REACH = 16'h00E4;
  localparam logic [31:0] FIGURE_SHADOW = 32'h0000_0100;
  localparam logic [15:0] CHAN_MASK0 = 16'h00A0;
  localparam logic [15:0] PATTERN_CHAN0 = 16'h00B0;
  localparam logic [15:0] EVT_BASE = 16'h8000;

  localparam int unsigned ST_PATTERN = 0;
  localparam int unsigned ST_PORT_LOST = 1;
  localparam int unsigned ST_REALIGNED = 2;
  localparam int unsigned ST_SKIPPED = 3;
  localparam int unsigned ST_SWAP_REFUSED = 4;
  localparam int unsigned ST_SWAP_DONE = 5;
  localparam int unsigned ST_FRAME_WRITTEN = 6;
  localparam int unsigned ST_FRAME_DROPPED = 7;
  localparam int unsigned ST_READ_ERROR = 8;
  localparam int unsigned ST_WRITE_ERROR = 9;
  localparam int unsigned ST_PORT_MISSING = 10;

  typedef struct {
    logic [15:0] addr;
    logic [31:0] mask;
    logic [31:0] reset;
  } rw_reg_t;

  typedef struct packed {
    table_e id;
    logic [TBL_INDEX_W-1:0] index;
    logic [31:0] data;
  } tbl_word_t;

  logic clk;
  logic rst_n;
  logic irq;
  int unsigned seed;
  int unsigned cycle;
  int unsigned checks;

  hbf_axil_if axil ();
  hbf_ctl_if ctl ();
  hbf_evt_if evt ();

  hbf_ctl u_dut (
      .clk  (clk),
      .rst_n(rst_n),
      .axil (axil.slave),
      .ctl  (ctl.ctl),
      .evt  (evt.ctl),
      .irq  (irq)
  );

  // clock and watchdog
  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (cycle > WATCHDOG_CYCLES) begin
      $fatal(1, "watchdog: no progress after %0d cycles", cycle);
    end
  end

  task automatic expect_eq(input string what, input logic [63:0] got, input logic [63:0] want);
    checks++;
    if (got !== want) begin
      $fatal(1, "%s: got 0x%0h, expected 0x%0h (cycle %0d)", what, got, want, cycle);
    end
  endtask

  // AXI4-Lite master with random valid and ready timing
  event write_accepted;
  int unsigned aw_cycle;
  int unsigned ar_cycle;

  task automatic axi_write(input logic [15:0] addr, input logic [31:0] data, input logic [3:0] strb,
                           output logic [1:0] resp);
    int unsigned aw_wait = $urandom_range(0, 2);
    int unsigned w_wait = $urandom_range(0, 2);
    int unsigned step = 0;
    bit done = 0;
    while (!done) begin
      @(negedge clk);
      if (step >= aw_wait) begin
        axil.awvalid = 1'b1;
        axil.awaddr  = addr;
        axil.awprot  = 3'($urandom());
      end
      if (step >= w_wait) begin
        axil.wvalid = 1'b1;
        axil.wdata  = data;
        axil.wstrb  = strb;
      end
      #1;
      if (axil.awvalid && axil.awready) begin
        if (!(axil.wvalid && axil.wready)) begin
          $fatal(1, "awready without wready");
        end
        aw_cycle = cycle;
        done = 1;
      end
      step++;
    end
    @(negedge clk);
    axil.awvalid = 1'b0;
    axil.wvalid  = 1'b0;
    axil.awaddr  = 16'($urandom());
    axil.wdata   = $urandom();
    ->write_accepted;
    forever begin
      axil.bready = ($urandom_range(0, 3) != 0);
      #1;
      if (axil.bvalid && axil.bready) begin
        resp = axil.bresp;
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    axil.bready = 1'b0;

    // a write to TIMING moves the rejoin timeout before the first bind
    if (addr == TIMING) note_event();

    // the checker's tables, as the reference sees them
    if (resp == OKAY && addr[15:12] >= 4'h1 && addr[15:12] <= 4'h7) begin
      hbf_ctl_ref_write(32'(addr), data);
    end
  endtask

  task automatic axi_read(input logic [15:0] addr, output logic [31:0] data,
                          output logic [1:0] resp);
    int unsigned ar_wait = $urandom_range(0, 2);
    int unsigned step = 0;
    bit done = 0;
    while (!done) begin
      @(negedge clk);
      if (step >= ar_wait) begin
        axil.arvalid = 1'b1;
        axil.araddr  = addr;
        axil.arprot  = 3'($urandom());
      end
      #1;
      if (axil.arvalid && axil.arready) begin
        ar_cycle = cycle;
        done = 1;
      end
      step++;
    end
    @(negedge clk);
    axil.arvalid = 1'b0;
    axil.araddr  = 16'($urandom());
    forever begin
      axil.rready = ($urandom_range(0, 3) != 0);
      #1;
      if (axil.rvalid && axil.rready) begin
        data = axil.rdata;
        resp = axil.rresp;
        break;
      end
      @(negedge clk);
    end
    @(negedge clk);
    axil.rready = 1'b0;
  endtask

  task automatic write_ok(input logic [15:0] addr, input logic [31:0] data);
    logic [1:0] resp;
    axi_write(addr, data, 4'hF, resp);
    expect_eq($sformatf("write response at 0x%04h", addr), 64'(resp), 64'(OKAY));
  endtask

  task automatic read_expect(input logic [15:0] addr, input logic [31:0] want);
    logic [31:0] data;
    logic [ 1:0] resp;
    axi_read(addr, data, resp);
    expect_eq($sformatf("read response at 0x%04h", addr), 64'(resp), 64'(OKAY));
    expect_eq($sformatf("read data at 0x%04h", addr), 64'(data), 64'(want));
  endtask

  task automatic read_reg(input logic [15:0] addr, output logic [31:0] data);
    logic [1:0] resp;
    axi_read(addr, data, resp);
    expect_eq($sformatf("read response at 0x%04h", addr), 64'(resp), 64'(OKAY));
  endtask

  // every ready and valid driven by the slave
  task automatic expect_bus_quiet(input string when);
    expect_eq({"awready ", when}, 64'(axil.awready), 0);
    expect_eq({"wready ", when}, 64'(axil.wready), 0);
    expect_eq({"arready ", when}, 64'(axil.arready), 0);
    expect_eq({"bvalid ", when}, 64'(axil.bvalid), 0);
    expect_eq({"rvalid ", when}, 64'(axil.rvalid), 0);
  endtask

  // read-write registers: offset, writable bits, reset value
  rw_reg_t rw_regs[$];
  logic [31:0] mirror[logic [15:0]];

  function automatic void build_rw_list();
    rw_regs = {};
    rw_regs.push_back('{16'h0010, 32'h0000_0001, 32'h0});
    rw_regs.push_back('{16'h0018, 32'h0000_07FF, 32'h0});
    rw_regs.push_back('{16'h0020, 32'h3FFF_0003, 32'h0});
    rw_regs.push_back('{16'h0024, 32'h0000_FFFF, 32'h0000_3010});
    rw_regs.push_back('{16'h0030, 32'hFFFF_FFFF, 32'h0});
    rw_regs.push_back('{16'h0034, 32'h0000_00FF, 32'h0});
    rw_regs.push_back('{16'h0038, 32'hFFFF_FFFF, 32'h0});
    rw_regs.push_back('{16'h003C, 32'h00FF_FFFF, 32'h0});
    rw_regs.push_back('{16'h0040, 32'h0000_003F, 32'h0});
    rw_regs.push_back('{16'h0044, 32'hFFFF_FFFF, 32'h0});
    rw_regs.push_back('{16'h0048, 32'h0000_00FF, 32'h0});
    rw_regs.push_back('{16'h004C, 32'h0000_003F, 32'h0});
    rw_regs.push_back('{16'h0060, 32'h0000_007F, 32'h0});
    rw_regs.push_back('{16'h00D4, 32'h0000_013F, 32'h0});
    for (int n = 0; n < 4; n++) begin
      logic [31:0] bits;
      bits = 32'h0;
      for (int i = 0; i < 32; i++) begin
        if (32 * n + i < CHANNELS) bits[i] = 1'b1;
      end
      rw_regs.push_back('{CHAN_MASK0 + 16'(4 * n), bits, 32'h0});
    end
  endfunction

  function automatic void mirror_reset();
    foreach (rw_regs[i]) mirror[rw_regs[i].addr] = rw_regs[i].reset;
  endfunction

  function automatic logic [31:0] byte_mask(input logic [3:0] strb);
    return {{8{strb[3]}}, {8{strb[2]}}, {8{strb[1]}}, {8{strb[0]}}};
  endfunction

  // global configuration against the mirror
  task automatic check_glb();
    logic [CHANNELS-1:0] mask_want;
    expect_eq("glb.enable", 64'(ctl.glb.enable), 64'(mirror[16'h0010][0]));
    expect_eq("glb.pattern_mode", 64'(ctl.glb.pattern_mode), 64'(mirror[16'h0020][1:0]));
    expect_eq("glb.pattern_word", 64'(ctl.glb.pattern_word), 64'(mirror[16'h0020][29:16]));
    expect_eq("glb.gather_cycles", 64'(ctl.glb.gather_cycles), 64'(mirror[16'h0024][7:0]));
    expect_eq("glb.loss_cycles", 64'(ctl.glb.loss_cycles), 64'(mirror[16'h0024][15:8]));
    expect_eq("glb.fb_base", 64'(ctl.glb.fb_base), {24'd0, mirror[16'h0034][7:0], mirror[16'h0030]
              });
    expect_eq("glb.fb_slot_stride", 64'(ctl.glb.fb_slot_stride), 64'(mirror[16'h0038]));
    expect_eq("glb.fb_line_stride", 64'(ctl.glb.fb_line_stride), 64'(mirror[16'h003C]));
    expect_eq("glb.fb_slots", 64'(ctl.glb.fb_slots), 64'(mirror[16'h0040]));
    expect_eq("glb.desc_base", 64'(ctl.glb.desc_base), {
              24'd0, mirror[16'h0048][7:0], mirror[16'h0044]});
    expect_eq("glb.desc_read_index", 64'(ctl.glb.desc_read_index), 64'(mirror[16'h004C]));
    for (int ch = 0; ch < CHANNELS; ch++) begin
      mask_want[ch] = mirror[CHAN_MASK0+16'(4*(ch/32))][ch%32];
    end
    checks++;
    if (ctl.chan_mask !== mask_want) $fatal(1, "chan_mask differs from the mirror");
  endtask

  task automatic check_rw_regs();
    foreach (rw_regs[i]) read_expect(rw_regs[i].addr, mirror[rw_regs[i].addr]);
    check_glb();
  endtask

  // address map reference
  function automatic bit is_mapped(input logic [15:0] addr, input bit busy);
    logic [15:0] word;
    int unsigned index;
    word  = {addr[15:2], 2'b00};
    index = 32'(addr[11:2]);
    case (addr[15:12])
      4'h0: begin
        if (word inside {16'h0000, 16'h0004, 16'h0008, 16'h0010, 16'h0014, 16'h0018, 16'h0020, 16'h0024})
          return 1;
        if (word >= 16'h0030 && word <= 16'h0050) return 1;
        if (word inside {16'h0060, 16'h0064, 16'h0070, 16'h0074, 16'h0078}) return 1;
        if (word >= 16'h0080 && word <= 16'h0094) return 1;
        if (word >= 16'h00D0 && word <= 16'h00E4) return 1;
        if (word >= 16'h00A0 && word <= 16'h00BC) return 1;
        return 0;
      end
      4'h1: return index % 256 < 136 && index < 512;
      4'h2: return index < 256;
      4'h3: return index < CHANNELS;
      4'h4: return index < 16;
      4'h5: return index < 256;
      4'h6, 4'h7: return 1;
      4'h8: return !busy;
      default: return 0;
    endcase
  endfunction

  // table broadcast monitor
  tbl_word_t tbl_seen[$];

  always @(negedge clk) begin
    if (rst_n && ctl.tbl_valid) begin
      tbl_seen.push_back('{ctl.tbl_id, ctl.tbl_index, ctl.tbl_data});
    end
  end

  // drivers of the unit's other inputs
  task automatic idle_inputs();
    ctl.prep_start = 1'b0;
    ctl.prep_done  = 1'b0;
    for (int e = 0; e < ENGINES; e++) ctl.eng_ctx[e] = '0;
    ctl.eng_busy = '0;
    ctl.release_valid = 1'b0;
    ctl.release_ctx = '0;
    ctl.pattern_error = '0;
    ctl.out_read_error = 1'b0;
    ctl.out_write_error = 1'b0;
    ctl.out_frame_dropped = 1'b0;
    ctl.out_desc_written = 1'b0;
    ctl.out_desc_write_index = '0;
    evt.start = 1'b0;
    evt.start_row = '0;
    evt.start_missing = '0;
    evt.start_realigned = '0;
    evt.data_end = 1'b0;
    evt.data_end_row = '0;
    evt.port_lost = '0;
    evt.admitted = '1;
    evt.core_trigger = 1'b0;
    axil.awvalid = 1'b0;
    axil.wvalid = 1'b0;
    axil.bready = 1'b0;
    axil.arvalid = 1'b0;
    axil.rready = 1'b0;
    axil.awaddr = '0;
    axil.wdata = '0;
    axil.wstrb = '0;
    axil.araddr = '0;
    axil.awprot = '0;
    axil.arprot = '0;
  endtask

  `include "hbf_tb_ctl_seq.svh"
  `include "hbf_tb_ctl_span.svh"
  `include "hbf_tb_ctl_walk.svh"
  `include "hbf_tb_ctl_tests.svh"

endmodule
