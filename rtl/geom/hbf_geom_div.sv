module hbf_geom_div #(
    parameter int unsigned NUM_W = 72,
    parameter int unsigned DEN_W = 50
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic             start,
    input  logic [NUM_W-1:0] numerator,
    input  logic [DEN_W-1:0] denominator,
    output logic             done,
    output logic [NUM_W-1:0] quotient
);

  localparam int unsigned COUNT_W = $clog2(NUM_W + 1);

  logic busy;
  logic [DEN_W-1:0] remainder;
  logic [NUM_W-1:0] dividend;
  logic [DEN_W-1:0] divisor;
  logic [COUNT_W-1:0] count;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy  <= 1'b0;
      done  <= 1'b0;
      count <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy  <= 1'b1;
        count <= COUNT_W'(NUM_W);
      end else if (busy) begin
        count <= count - 1'b1;
        if (count == COUNT_W'(1)) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  // restoring division, one quotient bit per cycle
  always_ff @(posedge clk) begin
    if (start) begin
      remainder <= '0;
      dividend  <= numerator;
      divisor   <= denominator;
      quotient  <= '0;
    end else if (busy) begin
      dividend <= dividend << 1;
      if ({remainder, dividend[NUM_W-1]} >= {1'b0, divisor}) begin
        remainder <= DEN_W'({remainder, dividend[NUM_W-1]} - {1'b0, divisor});
        quotient  <= {quotient[NUM_W-2:0], 1'b1};
      end else begin
        remainder <= {remainder[DEN_W-2:0], dividend[NUM_W-1]};
        quotient  <= {quotient[NUM_W-2:0], 1'b0};
      end
    end
  end

endmodule
