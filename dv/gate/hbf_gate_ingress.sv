`timescale 1ns / 1ps

module hbf_gate_ingress;

  // hbf_ingress is laid out at the reduced size, with one afe port
  localparam int LANES = 16;
  localparam int SAMPLE_W = 14;
  localparam real AFE_HALF_PERIOD = 12.5;

  logic clk;
  logic rst_n;
  logic afe_clk;

  wire [LANES-1:0] pattern_error;
  wire start;
  wire [23:0] start_row;
  wire start_missing;
  wire start_realigned;
  wire data_end;
  wire [23:0] data_end_row;
  wire port_lost;
  wire admitted;
  wire core_trigger;
  wire [3:0] row_count;
  wire [23:0] row_first_row;
  wire [LANES*8*28-1:0] row_data;

  initial begin
    afe_clk = 1'b0;
    forever #(AFE_HALF_PERIOD) afe_clk = ~afe_clk;
  end

  // the store's take is unknown until reset ends
  wire row_take = rst_n ? 1'b0 : 1'bx;

  // the afe reset is released with the core reset, and the netlist keeps the
  // interface signals as escaped port names
  hbf_ingress u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .afe_clk(afe_clk),
      .afe_rst_n(rst_n),
      .afe_data((LANES * SAMPLE_W)'(0)),
      .tx_trigger(1'b0),
      .\ctl.glb (181'b0),
      .\ctl.chan_mask ({LANES{1'b1}}),
      .\ctl.loss_cycles (8'd64),
      .\ctl.tbl_valid (1'b0),
      .\ctl.tbl_id (3'b0),
      .\ctl.tbl_index (12'b0),
      .\ctl.tbl_data (32'b0),
      .\ctl.pattern_error (pattern_error),
      .\evt.start (start),
      .\evt.start_row (start_row),
      .\evt.start_missing (start_missing),
      .\evt.start_realigned (start_realigned),
      .\evt.data_end (data_end),
      .\evt.data_end_row (data_end_row),
      .\evt.port_lost (port_lost),
      .\evt.admitted (admitted),
      .\evt.core_trigger (core_trigger),
      .\row.take (row_take),
      .\row.count (row_count),
      .\row.first_row (row_first_row),
      .\row.data (row_data)
  );

  // row numbers and samples are qualified by the event strobes and the count
  wire [LANES+11:0] control = {
    pattern_error,
    start,
    start_missing,
    start_realigned,
    data_end,
    port_lost,
    admitted,
    core_trigger,
    row_count
  };

  // the reset lasts several frame clock edges, so the afe side resets too
  hbf_gate_reset_check #(
      .WIDTH($bits(control)),
      .RESET_CYCLES(64)
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .control(control)
  );

endmodule
