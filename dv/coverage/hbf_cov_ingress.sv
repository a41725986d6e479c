module hbf_cov_ingress
  import hbf_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [PORTS-1:0] afe_clk,
    input logic [PORTS-1:0] afe_rst_n,
    input logic marked_row
);

  localparam int unsigned SHORT_CYCLES = 4;
  localparam int unsigned LONG_CYCLES = 32;
  localparam int unsigned COUNT_W = 6;

  // traffic has begun once a marked row has formed after the core reset
  logic started;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      started <= 1'b0;
    end else if (marked_row) begin
      started <= 1'b1;
    end
  end

  // Each port measures its own reset in frame cycles. The sticky bits are
  // cleared by the core flag, which is quasi-static in the frame domain.
  logic [PORTS-1:0] short_seen;
  logic [PORTS-1:0] long_seen;

  for (genvar p = 0; p < PORTS; p++) begin : g_port
    logic [COUNT_W-1:0] low_cycles;
    logic [COUNT_W-1:0] low_next;

    assign low_next = (low_cycles == '1) ? low_cycles : low_cycles + 1'b1;

    always_ff @(posedge afe_clk[p]) begin
      if (!afe_rst_n[p]) begin
        low_cycles <= low_next;
      end else begin
        low_cycles <= '0;
      end
    end

    always_ff @(posedge afe_clk[p]) begin
      if (!started) begin
        short_seen[p] <= 1'b0;
        long_seen[p]  <= 1'b0;
      end else if (afe_rst_n[p] && low_cycles != '0) begin
        if (low_cycles <= COUNT_W'(SHORT_CYCLES)) begin
          short_seen[p] <= 1'b1;
        end
        if (low_cycles >= COUNT_W'(LONG_CYCLES)) begin
          long_seen[p] <= 1'b1;
        end
      end
    end
  end

  c_afe_reset_short_every_port :
  cover property (@(posedge clk) disable iff (!rst_n) started && (&short_seen));
  c_afe_reset_long_every_port :
  cover property (@(posedge clk) disable iff (!rst_n) started && (&long_seen));

endmodule
