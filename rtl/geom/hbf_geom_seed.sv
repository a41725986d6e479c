module hbf_geom_seed (
    input  logic                       clk,
    input  logic                       rst_n,
    input  logic                       in_valid,
    input  hbf_geom_pkg::seed_item_t   item,
    output logic                       out_valid,
    output hbf_geom_pkg::seed_result_t result
);

  import hbf_pkg::*;
  import hbf_geom_pkg::*;

  localparam int unsigned VEC_W = COORD_W + 1;
  localparam int unsigned SQ_W = 2 * VEC_W;
  localparam int unsigned DOT_W = VEC_W + DIR_W;
  localparam int unsigned ROOT_W = ROOT_IN_W / 2;
  localparam int unsigned MUL_LAT = 2;
  localparam int unsigned FRONT_W = POS_W + SCALE_W + 1;
  localparam int unsigned ALONG_W = DEPTH_W + 1 + DIR_W;
  localparam int unsigned DELAY_DEPTH = 32;
  localparam int unsigned DELAY_ADDR_W = $clog2(DELAY_DEPTH);
  localparam int unsigned VALID_STAGES = 2 * MUL_LAT + 4;

  // the root keeps one fraction bit past the distance, for its rounding
  localparam int unsigned ROOT_ROUND_W = 1;

  // (d - 1/2)^2 = d^2 - d + 1/4, with the quarter in the squared format
  localparam int QUARTER_SQUARE = 1 <<< (SQUARE_SHIFT - 2);

  typedef struct packed {
    item_kind_e kind;
    seed_tag_t tag;
    logic [S2_W-1:0] s2;
  } carry_t;

  typedef struct packed {
    carry_t carry;
    logic signed [COORD_W-1:0] origin_x;
    logic signed [COORD_W-1:0] origin_z;
    logic signed [DIR_W-1:0] dir_x;
    logic signed [DIR_W-1:0] dir_z;
    logic signed [DIR_W-1:0] normal_x;
    logic signed [DIR_W-1:0] normal_z;
  } front_t;

  typedef struct packed {
    carry_t carry;
    logic signed [DIR_W-1:0] dir_x;
    logic signed [DIR_W-1:0] dir_z;
    logic signed [DIR_W-1:0] normal_x;
    logic signed [DIR_W-1:0] normal_z;
  } direction_t;

  logic valid[VALID_STAGES+1];

  assign valid[0] = in_valid;

  always_ff @(posedge clk) begin
    for (int i = 1; i <= VALID_STAGES; i++) begin
      if (!rst_n) begin
        valid[i] <= 1'b0;
      end else begin
        valid[i] <= valid[i-1];
      end
    end
  end

  // scaled point and the depth offset along the line
  front_t front[MUL_LAT+1];
  logic signed [FRONT_W-1:0] point_x;
  logic signed [FRONT_W-1:0] point_z;
  logic signed [ALONG_W-1:0] along_x;
  logic signed [ALONG_W-1:0] along_z;

  always_comb begin
    front[0].carry = '{kind: item.kind, tag: item.tag, s2: item.s2};
    front[0].origin_x = item.origin_x;
    front[0].origin_z = item.origin_z;
    front[0].dir_x = item.dir_x;
    front[0].dir_z = item.dir_z;
    front[0].normal_x = item.normal_x;
    front[0].normal_z = item.normal_z;
  end

  always_ff @(posedge clk) begin
    for (int i = 1; i <= MUL_LAT; i++) begin
      front[i] <= front[i-1];
    end
  end

  hbf_geom_mul #(
      .A_W(POS_W),
      .B_W(SCALE_W + 1)
  ) u_point_x (
      .clk    (clk),
      .a      (item.point_x),
      .b      ($signed({1'b0, item.scale})),
      .product(point_x)
  );

  hbf_geom_mul #(
      .A_W(POS_W),
      .B_W(SCALE_W + 1)
  ) u_point_z (
      .clk    (clk),
      .a      (item.point_z),
      .b      ($signed({1'b0, item.scale})),
      .product(point_z)
  );

  hbf_geom_mul #(
      .A_W(DEPTH_W + 1),
      .B_W(DIR_W)
  ) u_along_x (
      .clk    (clk),
      .a      ($signed({1'b0, item.depth})),
      .b      (item.dir_x),
      .product(along_x)
  );

  hbf_geom_mul #(
      .A_W(DEPTH_W + 1),
      .B_W(DIR_W)
  ) u_along_z (
      .clk    (clk),
      .a      ($signed({1'b0, item.depth})),
      .b      (item.dir_z),
      .product(along_z)
  );

  // rounding to 2^-8 Q
  direction_t direction1;
  logic signed [COORD_W-1:0] element_x1;
  logic signed [COORD_W-1:0] element_z1;
  logic signed [COORD_W-1:0] sample_x1;
  logic signed [COORD_W-1:0] sample_z1;

  always_ff @(posedge clk) begin
    direction1 <= '{
        carry: front[MUL_LAT].carry,
        dir_x: front[MUL_LAT].dir_x,
        dir_z: front[MUL_LAT].dir_z,
        normal_x: front[MUL_LAT].normal_x,
        normal_z: front[MUL_LAT].normal_z
    };
    element_x1 <= COORD_W'((point_x + (1 <<< (SCALE_SHIFT - 1))) >>> SCALE_SHIFT);
    element_z1 <= COORD_W'((point_z + (1 <<< (SCALE_SHIFT - 1))) >>> SCALE_SHIFT);
    sample_x1 <= front[MUL_LAT].origin_x + COORD_W'((along_x + (1 <<< (STEP_SHIFT - 1))) >>> STEP_SHIFT);
    sample_z1 <= front[MUL_LAT].origin_z + COORD_W'((along_z + (1 <<< (STEP_SHIFT - 1))) >>> STEP_SHIFT);
  end

  // vector from the point to the sample
  direction_t direction2;
  logic signed [VEC_W-1:0] vector_x;
  logic signed [VEC_W-1:0] vector_z;

  always_ff @(posedge clk) begin
    direction2 <= direction1;
    vector_x   <= VEC_W'(sample_x1) - VEC_W'(element_x1);
    vector_z   <= VEC_W'(sample_z1) - VEC_W'(element_z1);
  end

  // products
  carry_t carry_products[MUL_LAT+1];
  logic signed [SQ_W-1:0] square_x;
  logic signed [SQ_W-1:0] square_z;
  logic signed [DOT_W-1:0] dot_x;
  logic signed [DOT_W-1:0] dot_z;
  logic signed [DOT_W-1:0] normal_dot_x;
  logic signed [DOT_W-1:0] normal_dot_z;
  logic signed [2*DIR_W-1:0] step_x;
  logic signed [2*DIR_W-1:0] step_z;

  assign carry_products[0] = direction2.carry;

  always_ff @(posedge clk) begin
    for (int i = 1; i <= MUL_LAT; i++) begin
      carry_products[i] <= carry_products[i-1];
    end
  end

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
  ) u_dot_x (
      .clk    (clk),
      .a      (vector_x),
      .b      (direction2.dir_x),
      .product(dot_x)
  );

  hbf_geom_mul #(
      .A_W(VEC_W),
      .B_W(DIR_W)
  ) u_dot_z (
      .clk    (clk),
      .a      (vector_z),
      .b      (direction2.dir_z),
      .product(dot_z)
  );

  hbf_geom_mul #(
      .A_W(VEC_W),
      .B_W(DIR_W)
  ) u_normal_dot_x (
      .clk    (clk),
      .a      (vector_x),
      .b      (direction2.normal_x),
      .product(normal_dot_x)
  );

  hbf_geom_mul #(
      .A_W(VEC_W),
      .B_W(DIR_W)
  ) u_normal_dot_z (
      .clk    (clk),
      .a      (vector_z),
      .b      (direction2.normal_z),
      .product(normal_dot_z)
  );

  hbf_geom_mul #(
      .A_W(DIR_W),
      .B_W(DIR_W)
  ) u_step_x (
      .clk    (clk),
      .a      (direction2.dir_x),
      .b      (direction2.normal_x),
      .product(step_x)
  );

  hbf_geom_mul #(
      .A_W(DIR_W),
      .B_W(DIR_W)
  ) u_step_z (
      .clk    (clk),
      .a      (direction2.dir_z),
      .b      (direction2.normal_z),
      .product(step_z)
  );

  // sums
  carry_t carry_sum;
  logic [SQ_W-1:0] dist2_sum;
  logic signed [DOT_W:0] along_sum;
  logic signed [DOT_W:0] normal_sum;
  logic signed [2*DIR_W:0] step_sum;

  always_ff @(posedge clk) begin
    carry_sum  <= carry_products[MUL_LAT];
    dist2_sum  <= SQ_W'(square_x) + SQ_W'(square_z);
    along_sum  <= (DOT_W + 1)'(dot_x) + (DOT_W + 1)'(dot_z);
    normal_sum <= (DOT_W + 1)'(normal_dot_x) + (DOT_W + 1)'(normal_dot_z);
    step_sum   <= (2 * DIR_W + 1)'(step_x) + (2 * DIR_W + 1)'(step_z);
  end

  // seed fields and the root operand
  typedef struct packed {
    carry_t carry;
    logic [SQ_W-1:0] dist2;
    logic signed [DIFF_W-1:0] diff1;
    logic signed [PROJ_W-1:0] proj;
    logic signed [PSTEP_W-1:0] proj_step;
    logic signed [TX_W-1:0] plane_distance;
  } payload_t;

  payload_t payload;
  logic [ROOT_IN_W-1:0] operand;
  logic payload_valid;

  assign payload_valid = valid[VALID_STAGES];

  // a plane wave takes its distance from the normal products and its step from
  // the step products, with one more fraction bit dropped
  always_ff @(posedge clk) begin
    payload.carry <= carry_sum;
    payload.dist2 <= dist2_sum;
    payload.proj <= PROJ_W'((normal_sum + (1 <<< (PROJ_SHIFT - 1))) >>> PROJ_SHIFT);
    payload.plane_distance <= TX_W'((normal_sum + (1 <<< (PLANE_SHIFT - 1))) >>> PLANE_SHIFT);
    if (carry_sum.kind == ITEM_PLANE) begin
      payload.proj_step <= '0;
      payload.diff1 <= DIFF_W'((step_sum + (1 <<< (TX_STEP_SHIFT - 1))) >>> TX_STEP_SHIFT);
    end else begin
      payload.proj_step <= PSTEP_W'((step_sum + (1 <<< (PSTEP_SHIFT - 1))) >>> PSTEP_SHIFT);
      payload.diff1 <= DIFF_W'(((along_sum + (1 <<< (ALONG_SHIFT - 1))) >>> ALONG_SHIFT) * 2)
          + DIFF_W'({1'b0, carry_sum.s2});
    end
    if (carry_sum.kind == ITEM_BASE) begin
      operand <= ROOT_IN_W'(dist2_sum) << (2 * ROOT_ROUND_W);
    end else begin
      operand <= ROOT_IN_W'(dist2_sum >> (SQUARE_SHIFT - 2 * ROOT_ROUND_W));
    end
  end

  // the payload waits in a RAM while the root is formed
  localparam int unsigned ROOT_LAT = ROOT_W;

  logic [DELAY_ADDR_W-1:0] write_pointer;
  payload_t payload_delayed;
  logic root_valid;
  logic [ROOT_W-1:0] root;
  logic root_tag_unused;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_pointer <= '0;
    end else begin
      write_pointer <= write_pointer + 1'b1;
    end
  end

  hbf_ram_1r1w #(
      .WORDS(DELAY_DEPTH),
      .WIDTH($bits(payload_t))
  ) u_payload (
      .clk  (clk),
      .re   (1'b1),
      .raddr(write_pointer - DELAY_ADDR_W'(ROOT_LAT - 1)),
      .rdata(payload_delayed),
      .we   (payload_valid),
      .waddr(write_pointer),
      .wdata(payload)
  );

  hbf_geom_sqrt #(
      .IN_W (ROOT_IN_W),
      .TAG_W(1)
  ) u_sqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (payload_valid),
      .operand  (operand),
      .in_tag   (1'b0),
      .out_valid(root_valid),
      .root     (root),
      .out_tag  (root_tag_unused)
  );

  // rounded root, its square and the residual
  payload_t payload_root[MUL_LAT+1];
  logic [ROOT_W-1:0] distance[MUL_LAT+1];
  logic [2*DIST_W+1:0] square;
  logic tail_valid[MUL_LAT+1];

  always_ff @(posedge clk) begin
    payload_root[0] <= payload_delayed;
    distance[0] <= ROOT_W'((root + 1'b1) >> ROOT_ROUND_W);
    for (int i = 1; i <= MUL_LAT; i++) begin
      payload_root[i] <= payload_root[i-1];
      distance[i] <= distance[i-1];
    end
  end

  hbf_geom_mul #(
      .A_W(DIST_W + 1),
      .B_W(DIST_W + 1)
  ) u_square (
      .clk    (clk),
      .a      ($signed({1'b0, distance[0][DIST_W-1:0]})),
      .b      ($signed({1'b0, distance[0][DIST_W-1:0]})),
      .product(square)
  );

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      for (int i = 0; i <= MUL_LAT; i++) begin
        tail_valid[i] <= 1'b0;
      end
      out_valid <= 1'b0;
    end else begin
      tail_valid[0] <= root_valid;
      for (int i = 1; i <= MUL_LAT; i++) begin
        tail_valid[i] <= tail_valid[i-1];
      end
      out_valid <= tail_valid[MUL_LAT];
    end
  end

  always_ff @(posedge clk) begin
    result.kind <= payload_root[MUL_LAT].carry.kind;
    result.tag <= payload_root[MUL_LAT].carry.tag;
    result.distance <= distance[MUL_LAT];
    result.resid <= RESID_W'($signed(
        {2'b00, payload_root[MUL_LAT].dist2}
    ) - ($signed(
        {2'b00, SQ_W'(square) - SQ_W'(distance[MUL_LAT])}
    ) <<< SQUARE_SHIFT) - QUARTER_SQUARE);
    result.diff1 <= payload_root[MUL_LAT].diff1;
    result.proj <= payload_root[MUL_LAT].proj;
    result.proj_step <= payload_root[MUL_LAT].proj_step;
    result.plane_distance <= payload_root[MUL_LAT].plane_distance;
  end

endmodule
