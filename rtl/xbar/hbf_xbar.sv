module hbf_xbar
  import hbf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    hbf_sched_if.ring     sched,
    hbf_ring_if.responder engine,
    hbf_ring_if.requester group
);

  // cycles between the request register and the response register
  localparam int unsigned STORE_LAT = RING_RSP_LAT - 2;

  logic [STORE_LAT:0][GROUP_W-1:0] k_pipe;

  // k of each request in flight
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      k_pipe <= '0;
    end else begin
      k_pipe <= {k_pipe[STORE_LAT-1:0], sched.ring_k};
    end
  end

  // requests: group g takes engine (g - k) mod GROUPS
  for (genvar g = 0; g < GROUPS; g++) begin : g_request
    logic [GROUP_W-1:0] source;
    logic connected;

    assign source = GROUP_W'(g) - sched.ring_k;
    assign connected = (ENGINES == GROUPS) || (32'(source) < ENGINES);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        group.req_valid[g] <= 1'b0;
      end else begin
        group.req_valid[g] <= connected && engine.req_valid[source];
      end
    end

    always_ff @(posedge clk) begin
      group.req_enable[g] <= engine.req_enable[source];
      group.req_row[g] <= engine.req_row[source];
      group.req_limit_valid[g] <= engine.req_limit_valid[source];
      group.req_limit[g] <= engine.req_limit[source];
    end
  end

  // responses: engine e hears group (k + e) mod GROUPS of its request
  for (genvar e = 0; e < ENGINES; e++) begin : g_response
    logic [GROUP_W-1:0] target;

    assign target = k_pipe[STORE_LAT] + GROUP_W'(e);

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        engine.rsp_valid[e] <= '0;
      end else begin
        engine.rsp_valid[e] <= group.rsp_valid[target];
      end
    end

    always_ff @(posedge clk) begin
      engine.rsp_data[e]   <= group.rsp_data[target];
      engine.rsp_status[e] <= group.rsp_status[target];
    end
  end

  assign engine.committed_row = group.committed_row;

endmodule
