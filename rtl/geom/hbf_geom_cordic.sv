module hbf_geom_cordic (
    input  logic               clk,
    input  logic               rst_n,
    input  logic               start,
    input  logic               vectoring,
    input  logic signed [31:0] angle,
    input  logic signed [51:0] vector_x,
    input  logic signed [51:0] vector_y,
    output logic               done,
    output logic signed [31:0] angle_out,
    output logic signed [25:0] sine,
    output logic signed [25:0] cosine
);

  localparam int unsigned ITERATIONS = 28;
  localparam int unsigned WIDTH = 52;
  localparam logic signed [31:0] PI = 32'sd1686629713;
  localparam logic signed [31:0] HALF_PI = 32'sd843314857;
  localparam logic signed [WIDTH-1:0] GAIN_INVERSE = 52'sd652032874;

  logic signed [31:0] atan_table[ITERATIONS];

  assign atan_table = '{
          32'sd421657428,
          32'sd248918915,
          32'sd131521918,
          32'sd66762579,
          32'sd33510843,
          32'sd16771758,
          32'sd8387925,
          32'sd4194219,
          32'sd2097141,
          32'sd1048575,
          32'sd524288,
          32'sd262144,
          32'sd131072,
          32'sd65536,
          32'sd32768,
          32'sd16384,
          32'sd8192,
          32'sd4096,
          32'sd2048,
          32'sd1024,
          32'sd512,
          32'sd256,
          32'sd128,
          32'sd64,
          32'sd32,
          32'sd16,
          32'sd8,
          32'sd4
      };

  logic busy;
  logic mode_vector;
  logic flip;
  logic [4:0] step;
  logic signed [WIDTH-1:0] x;
  logic signed [WIDTH-1:0] y;
  logic signed [31:0] z;
  logic signed [WIDTH-1:0] x_shift;
  logic signed [WIDTH-1:0] y_shift;
  logic turn_up;

  assign x_shift = x >>> step;
  assign y_shift = y >>> step;
  assign turn_up = mode_vector ? (y < 0) : (z >= 0);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      busy <= 1'b0;
      done <= 1'b0;
      step <= '0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy <= 1'b1;
        step <= '0;
      end else if (busy) begin
        step <= step + 1'b1;
        if (step == 5'(ITERATIONS - 1)) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  // start with the quadrant fold, then one micro-rotation per cycle
  always_ff @(posedge clk) begin
    if (start) begin
      mode_vector <= vectoring;
      flip <= 1'b0;
      if (vectoring) begin
        x <= vector_x;
        y <= vector_y;
        z <= '0;
      end else begin
        x <= GAIN_INVERSE;
        y <= '0;
        z <= angle;
        if (angle > HALF_PI) begin
          z <= angle - PI;
          flip <= 1'b1;
        end else if (angle < -HALF_PI) begin
          z <= angle + PI;
          flip <= 1'b1;
        end
      end
    end else if (busy) begin
      if (turn_up) begin
        x <= x - y_shift;
        y <= y + x_shift;
        z <= z - atan_table[step];
      end else begin
        x <= x + y_shift;
        y <= y - x_shift;
        z <= z + atan_table[step];
      end
    end
  end

  logic signed [WIDTH-1:0] x_final;
  logic signed [WIDTH-1:0] y_final;

  assign x_final = flip ? -x : x;
  assign y_final = flip ? -y : y;
  assign sine = 26'((y_final + 32) >>> 6);
  assign cosine = 26'((x_final + 32) >>> 6);
  assign angle_out = z;

endmodule
