`timescale 1ns / 1ps

module hbf_gate_xbar;

  // hbf_xbar is laid out at the reduced size
  localparam int GROUPS = 2;
  localparam int ENGINES = 2;
  localparam int LANES = 16;

  logic clk;
  logic rst_n;
  logic ring_k = 1'b0;

  wire [GROUPS-1:0] group_req_valid;
  wire [GROUPS*LANES-1:0] group_req_enable;
  wire [GROUPS*LANES*24-1:0] group_req_row;
  wire [GROUPS-1:0] group_req_limit_valid;
  wire [GROUPS*24-1:0] group_req_limit;
  wire [ENGINES*LANES-1:0] engine_rsp_valid;
  wire [ENGINES*LANES*8*14-1:0] engine_rsp_data;
  wire [ENGINES*LANES*2-1:0] engine_rsp_status;
  wire [23:0] engine_committed_row;

  // the ring rotation runs from the first cycle, as the timebase drives it
  always @(posedge clk) begin
    ring_k <= ~ring_k;
  end

  // The valids of both neighbours are unknown until reset ends. Otherwise a
  // few cycles of idle inputs would flush the valid pipeline without reset.
  wire [ENGINES-1:0] engine_req_valid = rst_n ? '0 : 'x;
  wire [GROUPS*LANES-1:0] group_rsp_valid = rst_n ? '0 : 'x;

  // the netlist keeps the interface signals as escaped port names
  hbf_xbar u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .\sched.ring_k (ring_k),
      .\sched.ring_read (1'b1),
      .\sched.ring_write (1'b0),
      .\engine.req_valid (engine_req_valid),
      .\engine.req_enable ((ENGINES * LANES)'(0)),
      .\engine.req_row ((ENGINES * LANES * 24)'(0)),
      .\engine.req_limit_valid (ENGINES'(0)),
      .\engine.req_limit ((ENGINES * 24)'(0)),
      .\engine.rsp_valid (engine_rsp_valid),
      .\engine.rsp_data (engine_rsp_data),
      .\engine.rsp_status (engine_rsp_status),
      .\engine.committed_row (engine_committed_row),
      .\group.req_valid (group_req_valid),
      .\group.req_enable (group_req_enable),
      .\group.req_row (group_req_row),
      .\group.req_limit_valid (group_req_limit_valid),
      .\group.req_limit (group_req_limit),
      .\group.rsp_valid (group_rsp_valid),
      .\group.rsp_data ((GROUPS * LANES * 8 * 14)'(0)),
      .\group.rsp_status ((GROUPS * LANES * 2)'(0)),
      .\group.committed_row (24'b0)
  );

  // request and response words are qualified by their valids
  wire [GROUPS+ENGINES*LANES-1:0] control = {group_req_valid, engine_rsp_valid};

  hbf_gate_reset_check #(
      .WIDTH($bits(control))
  ) u_check (
      .clk(clk),
      .rst_n(rst_n),
      .control(control)
  );

endmodule
