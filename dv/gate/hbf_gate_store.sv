`timescale 1ns / 1ps

module hbf_gate_store;

  // hbf_store is laid out at the reduced size, with one group of 16 rings
  localparam int LANES = 16;
  localparam int TAPS = 8;
  localparam int SAMPLE_W = 14;
  localparam int BLOCK_ROWS = 16;
  localparam int SUPER_CYCLES = 65;

  logic clk;
  logic rst_n;
  int cycle = 0;

  wire take;
  wire [LANES-1:0] rsp_valid;
  wire [LANES*TAPS*SAMPLE_W-1:0] rsp_data;
  wire [LANES*2-1:0] rsp_status;
  wire [23:0] committed_row;

  // ring schedule of the timebase: one write cycle per super-frame
  always @(posedge clk) begin
    cycle <= (cycle == SUPER_CYCLES - 1) ? 0 : cycle + 1;
  end

  wire ring_write = (cycle == SUPER_CYCLES - 1);

  // the ingress count and the engine requests are unknown until reset ends
  wire [3:0] row_count = rst_n ? 4'd0 : 4'bx;
  wire req_valid = rst_n ? 1'b0 : 1'bx;

  // the netlist keeps the interface signals as escaped port names
  hbf_store u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .\sched.ring_k (1'b0),
      .\sched.ring_read (!ring_write),
      .\sched.ring_write (ring_write),
      .\row.take (take),
      .\row.count (row_count),
      .\row.first_row (24'b0),
      .\row.data ((BLOCK_ROWS * LANES * SAMPLE_W)'(0)),
      .\ring.req_valid (req_valid),
      .\ring.req_enable (LANES'(0)),
      .\ring.req_row ((LANES * 24)'(0)),
      .\ring.req_limit_valid (1'b0),
      .\ring.req_limit (24'b0),
      .\ring.rsp_valid (rsp_valid),
      .\ring.rsp_data (rsp_data),
      .\ring.rsp_status (rsp_status),
      .\ring.committed_row (committed_row)
  );

  // window samples and their status are qualified by the response valids
  wire [LANES+24:0] control = {take, rsp_valid, committed_row};

  hbf_gate_reset_check #(
      .WIDTH($bits(control))
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .control(control)
  );

endmodule
