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

  localparam int unsigned STEPS = (NUM_W + 1) / 2;
  localparam int unsigned WORK_W = 2 * STEPS;
  localparam int unsigned COUNT_W = $clog2(STEPS + 1);
  localparam int unsigned TRIAL_W = DEN_W + 3;

  logic prepare;
  logic busy;
  logic [COUNT_W-1:0] count;
  logic [DEN_W-1:0] remainder;
  logic [WORK_W-1:0] dividend;
  logic [WORK_W-1:0] result;
  logic [DEN_W-1:0] divisor;
  logic [DEN_W+1:0] triple;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      prepare <= 1'b0;
      busy <= 1'b0;
      done <= 1'b0;
      count <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        prepare <= 1'b1;
        busy <= 1'b0;
      end else if (prepare) begin
        prepare <= 1'b0;
        busy <= 1'b1;
        count <= COUNT_W'(STEPS);
      end else if (busy) begin
        count <= count - 1'b1;
        if (count == COUNT_W'(1)) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  // restoring division, two quotient bits per cycle against one, two and
  // three times the divisor; the triple is formed in the first cycle
  logic [  DEN_W+1:0] partial;
  logic [TRIAL_W-1:0] minus_one;
  logic [TRIAL_W-1:0] minus_two;
  logic [TRIAL_W-1:0] minus_three;

  assign partial = {remainder, dividend[WORK_W-1-:2]};
  assign minus_one = TRIAL_W'(partial) - TRIAL_W'(divisor);
  assign minus_two = TRIAL_W'(partial) - (TRIAL_W'(divisor) << 1);
  assign minus_three = TRIAL_W'(partial) - TRIAL_W'(triple);

  always_ff @(posedge clk) begin
    if (start) begin
      remainder <= '0;
      dividend <= WORK_W'(numerator);
      divisor <= denominator;
      result <= '0;
    end else if (prepare) begin
      triple <= (DEN_W + 2)'(divisor) + ((DEN_W + 2)'(divisor) << 1);
    end else if (busy) begin
      dividend <= dividend << 2;
      if (!minus_three[TRIAL_W-1]) begin
        remainder <= DEN_W'(minus_three);
        result <= {result[WORK_W-3:0], 2'd3};
      end else if (!minus_two[TRIAL_W-1]) begin
        remainder <= DEN_W'(minus_two);
        result <= {result[WORK_W-3:0], 2'd2};
      end else if (!minus_one[TRIAL_W-1]) begin
        remainder <= DEN_W'(minus_one);
        result <= {result[WORK_W-3:0], 2'd1};
      end else begin
        remainder <= DEN_W'(partial);
        result <= {result[WORK_W-3:0], 2'd0};
      end
    end
  end

  assign quotient = result[NUM_W-1:0];

endmodule
