module hbf_xbar_chk
  import hbf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic               ring_read,
    input logic [GROUP_W-1:0] ring_k,

    input logic [ENGINES-1:0]            engine_req_valid,
    input logic [ENGINES-1:0][LANES-1:0] engine_req_enable,
    input row_t [ENGINES-1:0][LANES-1:0] engine_req_row,
    input logic [ GROUPS-1:0]            group_req_valid,
    input row_t [ GROUPS-1:0][LANES-1:0] group_req_row,
    input logic [ENGINES-1:0][LANES-1:0] engine_rsp_valid
);

  int unsigned readers[GROUPS];
  row_t [GROUPS-1:0][LANES-1:0] routed_row;
  row_t [GROUPS-1:0][LANES-1:0] routed_row_seen;
  logic [GROUPS-1:0] routed_seen;
  logic [RING_RSP_LAT-1:0][ENGINES-1:0][LANES-1:0] asked;

  // engines mapped onto each group this cycle
  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      readers[g] = 0;
      routed_row[g] = '0;
    end
    for (int e = 0; e < ENGINES; e++) begin
      if (engine_req_valid[e]) begin
        readers[(int'(ring_k)+e)%GROUPS]++;
        routed_row[(int'(ring_k)+e)%GROUPS] = engine_req_row[e];
      end
    end
  end

  // requests one cycle and RING_RSP_LAT cycles back
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      routed_seen <= '0;
      asked <= '0;
    end else begin
      for (int g = 0; g < GROUPS; g++) begin
        routed_seen[g] <= (readers[g] == 1);
      end
      for (int e = 0; e < ENGINES; e++) begin
        asked[0][e] <= engine_req_valid[e] ? engine_req_enable[e] : '0;
      end
      for (int i = 1; i < RING_RSP_LAT; i++) begin
        asked[i] <= asked[i-1];
      end
    end
  end

  always_ff @(posedge clk) begin
    routed_row_seen <= routed_row;
  end

  a_request_in_read_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) engine_req_valid != '0 |-> ring_read);

  for (genvar g = 0; g < GROUPS; g++) begin : g_group
    a_one_reader :
    assert property (@(posedge clk) disable iff (!rst_n) readers[g] <= 1);

    a_rotation :
    assert property (@(posedge clk) disable iff (!rst_n) group_req_valid[g] == routed_seen[g]);

    a_rotation_row :
    assert property (@(posedge clk) disable iff (!rst_n) routed_seen[g] |-> group_req_row[g] == routed_row_seen[g]);
  end

  // fixed latency end to end
  for (genvar e = 0; e < ENGINES; e++) begin : g_engine
    a_response_latency :
    assert property (@(posedge clk) disable iff (!rst_n) engine_rsp_valid[e] == asked[RING_RSP_LAT-1][e]);
  end

endmodule
