module hbf_ctl_span_cone_eval
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
  import hbf_ctl_span_cone_pkg::*;
(
    input logic clk,
    input logic rst_n,

    input logic [  SCALE_W-1:0] scale,
    input logic [DIR_COS_W-1:0] dir_cos,

    // registered table words, and the request one cycle later
    input logic in_valid,
    input pos_t element_x[CONE_READS],
    input pos_t element_z[CONE_READS],
    input logic signed [NORMAL_W-1:0] element_nx[CONE_READS],
    input logic signed [NORMAL_W-1:0] element_nz[CONE_READS],
    input cone_context_t request,

    // scaled positions, CONE_SCALED_LAT cycles after the table words
    output logic signed [COORD_W-1:0] scaled_x[CONE_READS],
    output logic signed [COORD_W-1:0] scaled_z[CONE_READS],

    // lane test of both elements, CONE_EVAL_LAT cycles after the table words
    output logic out_valid,
    output logic out_ok[CONE_READS],
    output logic out_less
);

  localparam int unsigned VEC_W = COORD_W + 1;
  localparam int unsigned SCALED_W = POS_W + SCALE_W + 1;
  localparam int unsigned SQUARE_W = 2 * VEC_W;
  localparam int unsigned ALONG_W = VEC_W + DIR_W;
  localparam int unsigned NORMAL_DOT_W = VEC_W + NORMAL_W;
  localparam int unsigned STEP_DOT_W = DIR_W + NORMAL_W;
  localparam int unsigned OFFSET_MUL_W = CONE_OFFSET_W + 1;
  localparam int unsigned HALF_W = ALONG_W + 1 - ALONG_SHIFT;
  localparam int unsigned TURN_W = HALF_W + OFFSET_MUL_W;
  localparam int unsigned PROJ0_W = NORMAL_DOT_W + 1 - PROJ_SHIFT;
  localparam int unsigned PROJ_STEP_W = PSTEP_W + OFFSET_MUL_W;
  localparam int unsigned PROJ_SUM_W = PROJ0_W + 1;
  localparam int unsigned DIST_SQ_W = SQUARE_W + 2;
  localparam int unsigned ROOT_W = ROOT_IN_W / 2;
  localparam int unsigned CONE_W = ROOT_W + 1 + NORMAL_W + 1;
  localparam int unsigned COS_SHIFT = 6;
  localparam int unsigned D2_DEPTH_W = DIST_SQ_W + 1;
  localparam int unsigned STAGES = CONE_EVAL_LAT;
  localparam int unsigned REQUEST_STAGES = 11;

  logic valid[STAGES+1];

  assign valid[0] = in_valid;

  always_ff @(posedge clk) begin
    for (int i = 1; i <= STAGES; i++) begin
      if (!rst_n) begin
        valid[i] <= 1'b0;
      end else begin
        valid[i] <= valid[i-1];
      end
    end
  end

  // request terms, held to the stage that uses each
  cone_context_t request_stage[1:REQUEST_STAGES-1];

  always_ff @(posedge clk) begin
    for (int i = 2; i < REQUEST_STAGES; i++) begin
      request_stage[i] <= request_stage[i-1];
    end
  end

  assign request_stage[1] = request;

  logic signed [D2_DEPTH_W-1:0] square_final[CONE_READS];

  for (genvar r = 0; r < CONE_READS; r++) begin : g_element
    // scaled element position
    logic signed [SCALED_W-1:0] scaled_x_product;
    logic signed [SCALED_W-1:0] scaled_z_product;
    logic signed [NORMAL_W-1:0] normal_x[5];
    logic signed [NORMAL_W-1:0] normal_z[5];

    hbf_geom_mul #(
        .A_W(POS_W),
        .B_W(SCALE_W + 1)
    ) u_scale_x (
        .clk    (clk),
        .a      (element_x[r]),
        .b      ($signed({1'b0, scale})),
        .product(scaled_x_product)
    );

    hbf_geom_mul #(
        .A_W(POS_W),
        .B_W(SCALE_W + 1)
    ) u_scale_z (
        .clk    (clk),
        .a      (element_z[r]),
        .b      ($signed({1'b0, scale})),
        .product(scaled_z_product)
    );

    assign normal_x[0] = element_nx[r];
    assign normal_z[0] = element_nz[r];

    always_ff @(posedge clk) begin
      for (int i = 1; i < 5; i++) begin
        normal_x[i] <= normal_x[i-1];
        normal_z[i] <= normal_z[i-1];
      end
      scaled_x[r] <= COORD_W'((scaled_x_product + (1 <<< (SCALE_SHIFT - 1))) >>> SCALE_SHIFT);
      scaled_z[r] <= COORD_W'((scaled_z_product + (1 <<< (SCALE_SHIFT - 1))) >>> SCALE_SHIFT);
    end

    // Projection step along the line, taken from stage 2 because request is
    // a select of the fresh or the stored context and must not drive a
    // multiplier directly.
    logic signed [STEP_DOT_W-1:0] step_x_product;
    logic signed [STEP_DOT_W-1:0] step_z_product;
    logic signed [STEP_DOT_W:0] step_sum;
    logic signed [PSTEP_W-1:0] proj_step;

    hbf_geom_mul #(
        .A_W(DIR_W),
        .B_W(NORMAL_W)
    ) u_step_x (
        .clk    (clk),
        .a      (request_stage[2].dir_x),
        .b      (normal_x[2]),
        .product(step_x_product)
    );

    hbf_geom_mul #(
        .A_W(DIR_W),
        .B_W(NORMAL_W)
    ) u_step_z (
        .clk    (clk),
        .a      (request_stage[2].dir_z),
        .b      (normal_z[2]),
        .product(step_z_product)
    );

    always_ff @(posedge clk) begin
      step_sum  <= (STEP_DOT_W + 1)'(step_x_product) + (STEP_DOT_W + 1)'(step_z_product);
      proj_step <= PSTEP_W'((step_sum + (1 <<< (PSTEP_SHIFT - 1))) >>> PSTEP_SHIFT);
    end

    // vector from the element to the block's sample point
    logic signed [VEC_W-1:0] vector_x;
    logic signed [VEC_W-1:0] vector_z;

    always_ff @(posedge clk) begin
      vector_x <= VEC_W'(request_stage[3].block_x) - VEC_W'(scaled_x[r]);
      vector_z <= VEC_W'(request_stage[3].block_z) - VEC_W'(scaled_z[r]);
    end

    // block seed products
    logic signed [SQUARE_W-1:0] square_x;
    logic signed [SQUARE_W-1:0] square_z;
    logic signed [ALONG_W-1:0] along_x;
    logic signed [ALONG_W-1:0] along_z;
    logic signed [NORMAL_DOT_W-1:0] normal_dot_x;
    logic signed [NORMAL_DOT_W-1:0] normal_dot_z;
    logic signed [PROJ_STEP_W-1:0] proj_turn;

    hbf_geom_mul #(
        .A_W(VEC_W),
        .B_W(VEC_W)
    ) u_square_x (
        .clk    (clk),
        .a      (vector_x),
        .b      (vector_x),
        .product(square_x)
    );

    hbf_geom_mul #(
        .A_W(VEC_W),
        .B_W(VEC_W)
    ) u_square_z (
        .clk    (clk),
        .a      (vector_z),
        .b      (vector_z),
        .product(square_z)
    );

    hbf_geom_mul #(
        .A_W(VEC_W),
        .B_W(DIR_W)
    ) u_along_x (
        .clk    (clk),
        .a      (vector_x),
        .b      (request_stage[4].dir_x),
        .product(along_x)
    );

    hbf_geom_mul #(
        .A_W(VEC_W),
        .B_W(DIR_W)
    ) u_along_z (
        .clk    (clk),
        .a      (vector_z),
        .b      (request_stage[4].dir_z),
        .product(along_z)
    );

    hbf_geom_mul #(
        .A_W(VEC_W),
        .B_W(NORMAL_W)
    ) u_normal_x (
        .clk    (clk),
        .a      (vector_x),
        .b      (normal_x[4]),
        .product(normal_dot_x)
    );

    hbf_geom_mul #(
        .A_W(VEC_W),
        .B_W(NORMAL_W)
    ) u_normal_z (
        .clk    (clk),
        .a      (vector_z),
        .b      (normal_z[4]),
        .product(normal_dot_z)
    );

    hbf_geom_mul #(
        .A_W(PSTEP_W),
        .B_W(OFFSET_MUL_W)
    ) u_proj_turn (
        .clk    (clk),
        .a      (proj_step),
        .b      ($signed({1'b0, request_stage[6].offset})),
        .product(proj_turn)
    );

    // block seed sums
    logic signed [DIST_SQ_W-1:0] block_square;
    logic signed [ALONG_W:0] along_sum;
    logic signed [NORMAL_DOT_W:0] normal_sum;

    always_ff @(posedge clk) begin
      block_square <= DIST_SQ_W'(square_x) + DIST_SQ_W'(square_z);
      along_sum <= (ALONG_W + 1)'(along_x) + (ALONG_W + 1)'(along_z);
      normal_sum <= (NORMAL_DOT_W + 1)'(normal_dot_x) + (NORMAL_DOT_W + 1)'(normal_dot_z);
    end

    // half the first difference less the curvature term, and the block
    // projection
    logic signed [DIST_SQ_W-1:0] block_square_held[3];
    logic signed [HALF_W-1:0] half_step;
    logic signed [PROJ0_W-1:0] block_proj;

    always_ff @(posedge clk) begin
      block_square_held[0] <= block_square;
      block_square_held[1] <= block_square_held[0];
      block_square_held[2] <= block_square_held[1];
      half_step <= HALF_W'((along_sum + (1 <<< (ALONG_SHIFT - 1))) >>> ALONG_SHIFT);
      block_proj <= PROJ0_W'((normal_sum + (1 <<< (PROJ_SHIFT - 1))) >>> PROJ_SHIFT);
    end

    // closed form at depth n = n0 + k: D2(n0) + 2 k G + k^2 S2 and
    // proj(n0) + k pstep
    logic signed [TURN_W-1:0] turn;
    logic signed [PROJ_SUM_W-1:0] proj_depth;
    logic signed [PROJ_SUM_W-1:0] proj_held[3];
    logic signed [D2_DEPTH_W-1:0] depth_square;

    hbf_geom_mul #(
        .A_W(HALF_W),
        .B_W(OFFSET_MUL_W)
    ) u_turn (
        .clk    (clk),
        .a      (half_step),
        .b      ($signed({1'b0, request_stage[8].offset})),
        .product(turn)
    );

    always_ff @(posedge clk) begin
      proj_depth <= PROJ_SUM_W'(block_proj) + PROJ_SUM_W'(proj_turn);
      proj_held[0] <= proj_depth;
      proj_held[1] <= proj_held[0];
      proj_held[2] <= proj_held[1];
      depth_square <= D2_DEPTH_W'(block_square_held[2]) + (D2_DEPTH_W'(turn) <<< 1) +
          D2_DEPTH_W'({1'b0, request_stage[10].curve});
    end

    // root operand, where a negative closed form is a zero distance
    logic [ROOT_IN_W-1:0] operand;

    always_ff @(posedge clk) begin
      square_final[r] <= depth_square;
      if (depth_square < 0) begin
        operand <= '0;
      end else begin
        operand <= ROOT_IN_W'(depth_square >>> (SQUARE_SHIFT - 2));
      end
    end

    logic root_valid;
    logic [ROOT_W-1:0] root;
    logic [PROJ_SUM_W-1:0] root_proj;

    hbf_geom_sqrt #(
        .IN_W (ROOT_IN_W),
        .TAG_W(PROJ_SUM_W)
    ) u_sqrt (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (valid[CONE_ROOT_STAGE]),
        .operand  (operand),
        .in_tag   (proj_held[2]),
        .out_valid(root_valid),
        .root     (root),
        .out_tag  (root_proj)
    );

    // lane test 64 proj >= dir_cos q, or q = 0
    logic [ROOT_W-1:0] distance;
    logic zero[3];
    logic signed [PROJ_SUM_W-1:0] proj_test[3];
    logic signed [CONE_W-1:0] cone;
    logic unused_root;

    assign unused_root = root_valid;

    always_ff @(posedge clk) begin
      distance <= ROOT_W'((root + 1'b1) >> 1);
      zero[0] <= (root == '0);
      proj_test[0] <= root_proj;
      for (int i = 1; i < 3; i++) begin
        zero[i] <= zero[i-1];
        proj_test[i] <= proj_test[i-1];
      end
    end

    hbf_geom_mul #(
        .A_W(ROOT_W + 1),
        .B_W(NORMAL_W + 1)
    ) u_cone (
        .clk    (clk),
        .a      ($signed({1'b0, distance})),
        .b      ($signed({1'b0, dir_cos})),
        .product(cone)
    );

    always_ff @(posedge clk) begin
      out_ok[r] <= zero[2] || ((CONE_W'(proj_test[2]) <<< COS_SHIFT) >= cone);
    end
  end

  // the least-distance step compares the two closed forms
  logic less_stage[CONE_LESS_STAGE:STAGES];

  always_ff @(posedge clk) begin
    less_stage[CONE_LESS_STAGE] <= square_final[1] < square_final[0];
    for (int i = CONE_LESS_STAGE + 1; i <= STAGES; i++) begin
      less_stage[i] <= less_stage[i-1];
    end
  end

  assign out_less  = less_stage[STAGES];
  assign out_valid = valid[STAGES];

endmodule
