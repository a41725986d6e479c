module hbf_geom_cordic (
    input  logic                                           clk,
    input  logic                                           rst_n,
    input  logic                                           start,
    input  logic                                           vectoring,
    input  logic signed [hbf_geom_pkg::CORDIC_ANGLE_W-1:0] angle,
    input  logic signed [      hbf_geom_pkg::CORDIC_W-1:0] vector_x,
    input  logic signed [      hbf_geom_pkg::CORDIC_W-1:0] vector_y,
    output logic                                           done,
    output logic signed [hbf_geom_pkg::CORDIC_ANGLE_W-1:0] angle_out,
    output logic signed [         hbf_geom_pkg::DIR_W-1:0] sine,
    output logic signed [         hbf_geom_pkg::DIR_W-1:0] cosine
);

  import hbf_geom_pkg::*;

  localparam int unsigned ITERATIONS = 28;
  localparam int unsigned PER_STEP = 2;
  localparam int unsigned STEPS = ITERATIONS / PER_STEP;
  localparam int unsigned STEP_W = $clog2(STEPS);
  localparam int unsigned ITERATION_W = $clog2(ITERATIONS);
  localparam int unsigned OUT_SHIFT = 6;
  localparam logic signed [CORDIC_ANGLE_W-1:0] PI = 32'sd1686629713;
  localparam logic signed [CORDIC_ANGLE_W-1:0] HALF_PI = 32'sd843314857;
  localparam logic signed [CORDIC_W-1:0] GAIN_INVERSE = 52'sd652032874;

  localparam logic signed [CORDIC_ANGLE_W-1:0] ATAN[ITERATIONS] = '{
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

  typedef struct packed {
    logic vectoring;
    logic flip;
    logic signed [CORDIC_W-1:0] x;
    logic signed [CORDIC_W-1:0] y;
    logic signed [CORDIC_ANGLE_W-1:0] z;
  } point_t;

  function automatic point_t micro_rotation(input point_t point, input logic [ITERATION_W-1:0] i);
    point_t next;
    logic   turn_up;
    next = point;
    turn_up = point.vectoring ? (point.y < 0) : (point.z >= 0);
    if (turn_up) begin
      next.x = point.x - (point.y >>> i);
      next.y = point.y + (point.x >>> i);
      next.z = point.z - ATAN[i];
    end else begin
      next.x = point.x + (point.y >>> i);
      next.y = point.y - (point.x >>> i);
      next.z = point.z + ATAN[i];
    end
    return next;
  endfunction

  point_t point;
  logic busy;
  logic [STEP_W-1:0] step;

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
        if (step == STEP_W'(STEPS - 1)) begin
          busy <= 1'b0;
          done <= 1'b1;
        end
      end
    end
  end

  // quadrant fold on entry, then two micro-rotations per cycle
  always_ff @(posedge clk) begin
    if (start) begin
      point.vectoring <= vectoring;
      point.flip <= 1'b0;
      if (vectoring) begin
        point.x <= vector_x;
        point.y <= vector_y;
        point.z <= '0;
      end else begin
        point.x <= GAIN_INVERSE;
        point.y <= '0;
        point.z <= angle;
        if (angle > HALF_PI) begin
          point.z <= angle - PI;
          point.flip <= 1'b1;
        end else if (angle < -HALF_PI) begin
          point.z <= angle + PI;
          point.flip <= 1'b1;
        end
      end
    end else if (busy) begin
      point <= micro_rotation(micro_rotation(point, {step, 1'b0}), {step, 1'b1});
    end
  end

  logic signed [CORDIC_W-1:0] x_final;
  logic signed [CORDIC_W-1:0] y_final;

  assign x_final = point.flip ? -point.x : point.x;
  assign y_final = point.flip ? -point.y : point.y;
  assign sine = DIR_W'((y_final + (1 <<< (OUT_SHIFT - 1))) >>> OUT_SHIFT);
  assign cosine = DIR_W'((x_final + (1 <<< (OUT_SHIFT - 1))) >>> OUT_SHIFT);
  assign angle_out = point.z;

endmodule
