module hbf_geom_line (
    input  logic                                            clk,
    input  logic                                            rst_n,
    input  logic                                            start,
    input  hbf_geom_pkg::line_cfg_t                         cfg,
    input  hbf_pkg::probe_kind_e                            kind,
    input  logic                      [                7:0] count,
    input  logic                      [               23:0] pitch,
    input  logic                      [               23:0] radius,
    output logic                                            port_take,
    output logic                      [                8:0] port_addr,
    input  hbf_pkg::pos_t                                   port_x,
    input  hbf_pkg::pos_t                                   port_z,
    output logic                                            base_inject,
    output hbf_geom_pkg::seed_item_t                        base_item,
    output logic                                            const_valid,
    output logic                      [               31:0] scale,
    output logic signed               [               25:0] tx_sine,
    output logic signed               [               25:0] tx_cosine,
    output logic                      [               23:0] half_step,
    output logic                      [                7:0] entry_step,
    output logic                                            line_write,
    output logic                      [hbf_pkg::LINE_W-1:0] line_index,
    output hbf_geom_pkg::line_const_t                       line_const,
    output logic                                            busy
);

  import hbf_pkg::*;
  import hbf_geom_pkg::*;

  localparam int unsigned SCALE_NUM_W = 48;
  localparam int unsigned HALF_NUM_W = 52;
  localparam int unsigned APERTURE_NUM_W = 50;
  localparam int unsigned FOCAL_NUM_W = 72;
  localparam int unsigned DEN_W = 50;
  localparam int unsigned PRODUCT_W = 64;
  localparam int unsigned POS_ACC_W = 24;
  localparam int unsigned MUL_A_W = 36;
  localparam int unsigned MUL_B_W = 34;
  localparam int unsigned MULTIPLIERS = 4;
  localparam int unsigned WRITE_GAP = 24;
  localparam int unsigned GAP_W = $clog2(WRITE_GAP + 1);

  function automatic logic signed [COORD_W-1:0] round_position(
      input logic signed [PRODUCT_W-1:0] value);
    return COORD_W'((value + (PRODUCT_W'(1) <<< 23)) >>> 24);
  endfunction

  function automatic logic [DEN_W-1:0] magnitude(input logic signed [25:0] value);
    return (value < 0) ? -DEN_W'(value) : DEN_W'(value);
  endfunction

  // one multiplier bank for the event constants and the ray stage, one for
  // the focal stage
  logic signed [MUL_A_W-1:0] ray_a[MULTIPLIERS];
  logic signed [MUL_B_W-1:0] ray_b[MULTIPLIERS];
  logic signed [MUL_A_W+MUL_B_W-1:0] ray_product[MULTIPLIERS];
  logic signed [MUL_A_W-1:0] focal_a[MULTIPLIERS];
  logic signed [MUL_B_W-1:0] focal_b[MULTIPLIERS];
  logic signed [MUL_A_W+MUL_B_W-1:0] focal_product[MULTIPLIERS];

  for (genvar k = 0; k < MULTIPLIERS; k++) begin : g_mul
    hbf_geom_mul #(
        .A_W(MUL_A_W),
        .B_W(MUL_B_W)
    ) u_ray_mul (
        .clk    (clk),
        .a      (ray_a[k]),
        .b      (ray_b[k]),
        .product(ray_product[k])
    );

    hbf_geom_mul #(
        .A_W(MUL_A_W),
        .B_W(MUL_B_W)
    ) u_focal_mul (
        .clk    (clk),
        .a      (focal_a[k]),
        .b      (focal_b[k]),
        .product(focal_product[k])
    );
  end

  // cordic shared by the transmit angle and the ray stage
  logic cordic_start;
  logic cordic_vectoring;
  logic signed [31:0] cordic_angle;
  logic signed [51:0] cordic_x;
  logic signed [51:0] cordic_y;
  logic cordic_done;
  logic signed [31:0] cordic_angle_out;
  logic signed [25:0] cordic_sine;
  logic signed [25:0] cordic_cosine;

  hbf_geom_cordic u_cordic (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (cordic_start),
      .vectoring(cordic_vectoring),
      .angle    (cordic_angle),
      .vector_x (cordic_x),
      .vector_y (cordic_y),
      .done     (cordic_done),
      .angle_out(cordic_angle_out),
      .sine     (cordic_sine),
      .cosine   (cordic_cosine)
  );

  // event constants
  logic event_active;
  logic tx_pending;
  logic [3:0] half_pipe;
  logic [1:0] point_pipe;
  logic points_ready;
  logic base_take;
  logic scale_done;
  logic [SCALE_NUM_W-1:0] scale_quotient;
  logic [SCALE_NUM_W-SCALE_W-1:0] scale_high_unused;
  logic half_done;
  logic [HALF_NUM_W-1:0] half_quotient;
  logic [27:0] sound_scaled;
  logic signed [COORD_W-1:0] source_x;
  logic signed [COORD_W-1:0] source_z;
  logic signed [COORD_W-1:0] center_z;
  logic signed [COORD_W-1:0] pitch_scaled;
  logic [LINE_W:0] line_count;
  logic [LINE_W:0] lines_written;

  hbf_geom_div #(
      .NUM_W(SCALE_NUM_W),
      .DEN_W(DEN_W)
  ) u_scale_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (start),
      .numerator  ({cfg.fs_khz, 32'h0}),
      .denominator(DEN_W'(cfg.sound_mps) * DEN_W'(125)),
      .done       (scale_done),
      .quotient   (scale_quotient)
  );

  hbf_geom_div #(
      .NUM_W(HALF_NUM_W),
      .DEN_W(DEN_W)
  ) u_half_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (half_pipe[3]),
      .numerator  ((HALF_NUM_W'(cfg.sound_mps) * HALF_NUM_W'(64000)) << 24),
      .denominator(DEN_W'(48'(ray_product[0]))),
      .done       (half_done),
      .quotient   (half_quotient)
  );

  assign busy = event_active || (lines_written != line_count);
  assign scale_high_unused = scale_quotient[SCALE_NUM_W-1:SCALE_W];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_active <= 1'b0;
      tx_pending <= 1'b0;
      half_pipe <= '0;
      point_pipe <= '0;
      points_ready <= 1'b0;
      base_take <= 1'b0;
      base_inject <= 1'b0;
      const_valid <= 1'b0;
      line_count <= '0;
    end else begin
      half_pipe   <= {half_pipe[2:0], start};
      point_pipe  <= {point_pipe[0], scale_done && event_active};
      base_take   <= point_pipe[1];
      base_inject <= base_take;
      const_valid <= half_done && event_active;
      if (start) begin
        event_active <= 1'b1;
        tx_pending <= 1'b1;
        points_ready <= 1'b0;
        line_count <= (cfg.lines > 6'(MAX_LINES)) ? (LINE_W + 1)'(MAX_LINES) :
            (LINE_W + 1)'(cfg.lines);
      end else begin
        if (cordic_done && tx_pending) tx_pending <= 1'b0;
        if (point_pipe[1]) points_ready <= 1'b1;
        if (half_done) event_active <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      sound_scaled <= 28'(cfg.sound_mps) * 28'd4000;
    end
    if (cordic_done && tx_pending) begin
      tx_sine   <= cordic_sine;
      tx_cosine <= cordic_cosine;
    end
    if (scale_done) begin
      scale <= scale_quotient[31:0];
    end
    if (point_pipe[1]) begin
      source_x <= round_position(PRODUCT_W'(ray_product[0]));
      source_z <= round_position(PRODUCT_W'(ray_product[1]));
      center_z <= round_position(PRODUCT_W'(ray_product[2]));
      pitch_scaled <= round_position(PRODUCT_W'(ray_product[3]));
    end
    if (base_take) begin
      entry_step <= ((pitch_scaled >>> 14) + 2 > 255) ? 8'd255 : 8'((pitch_scaled >>> 14) + 2);
      base_item <= '0;
      base_item.kind <= ITEM_BASE;
      base_item.origin_x <= source_x;
      base_item.origin_z <= source_z;
      base_item.point_x <= cfg.tx_origin_x;
      base_item.scale <= scale;
    end
    if (half_done) begin
      half_step <= (half_quotient > HALF_NUM_W'(24'hffffff)) ? 24'hffffff : half_quotient[23:0];
    end
  end

  // ray stage: origin, direction and norm of one line at a time
  typedef enum logic [3:0] {
    R_IDLE,
    R_INDEX,
    R_READ_FIRST,
    R_READ_SECOND,
    R_ELEMENT_MUL,
    R_ELEMENT_WAIT,
    R_ELEMENT_ROUND,
    R_INTERP_MUL,
    R_INTERP_WAIT,
    R_INTERP,
    R_VECTOR_WAIT,
    R_ROTATE_WAIT,
    R_NORM_MUL,
    R_NORM_WAIT,
    R_NORM
  } ray_e;

  ray_e ray_state;
  logic [LINE_W:0] ray_line;
  logic signed [POS_ACC_W-1:0] position;
  logic signed [POS_ACC_W-1:0] steer;
  logic [6:0] element;
  logic signed [POS_ACC_W-1:0] fraction;
  pos_t first_x;
  pos_t first_z;
  logic signed [COORD_W-1:0] element_x[2];
  logic signed [COORD_W-1:0] element_z[2];
  logic signed [COORD_W-1:0] origin_x;
  logic signed [COORD_W-1:0] origin_z;
  logic signed [DIR_W-1:0] dir_x;
  logic signed [DIR_W-1:0] dir_z;
  logic signed [PRODUCT_W-1:0] interp_x;
  logic signed [PRODUCT_W-1:0] interp_z;
  logic signed [PRODUCT_W-1:0] norm;

  // hand-over register to the focal stage
  logic hand_valid;
  logic hand_take;
  logic [LINE_W-1:0] hand_line;
  logic signed [POS_ACC_W-1:0] hand_position;
  logic signed [POS_ACC_W-1:0] hand_steer;
  logic signed [COORD_W-1:0] hand_origin_x;
  logic signed [COORD_W-1:0] hand_origin_z;
  logic signed [DIR_W-1:0] hand_dir_x;
  logic signed [DIR_W-1:0] hand_dir_z;
  logic [S2_W-1:0] hand_s2;
  logic signed [PRODUCT_W-1:0] hand_norm;
  logic hand_give;

  assign port_take = base_take || (ray_state == R_READ_FIRST) || (ray_state == R_READ_SECOND);
  assign port_addr = {cfg.probe, element};
  assign interp_x = PRODUCT_W'(ray_product[0]);
  assign interp_z = PRODUCT_W'(ray_product[1]);
  assign norm = PRODUCT_W'(ray_product[0]) + PRODUCT_W'(ray_product[1]);
  assign hand_give = (ray_state == R_NORM) && !hand_valid;

  always_comb begin
    cordic_start = 1'b0;
    cordic_vectoring = 1'b0;
    cordic_angle = '0;
    cordic_x = '0;
    cordic_y = '0;
    if (start) begin
      cordic_start = 1'b1;
      cordic_angle = 32'($signed(cfg.tx_angle)) <<< 15;
    end else begin
      case (ray_state)
        R_INDEX: begin
          cordic_start = (kind != PROBE_CONVEX);
          cordic_angle = 32'(steer) <<< 15;
        end
        R_INTERP: begin
          cordic_start = (kind == PROBE_CONVEX);
          cordic_vectoring = 1'b1;
          cordic_x = (52'(element_z[0]) + 52'((interp_z + 128) >>> 8) - 52'(center_z)) <<< 16;
          cordic_y = (52'(element_x[0]) + 52'((interp_x + 128) >>> 8)) <<< 16;
        end
        R_VECTOR_WAIT: begin
          cordic_start = cordic_done;
          cordic_angle = (32'(steer) <<< 15) + cordic_angle_out;
        end
        default: ;
      endcase
    end
  end

  always_comb begin
    for (int k = 0; k < MULTIPLIERS; k++) begin
      ray_a[k] = '0;
      ray_b[k] = '0;
    end
    if (start) begin
      ray_a[0] = MUL_A_W'({1'b0, cfg.fnum});
      ray_b[0] = MUL_B_W'({1'b0, pitch});
    end else if (half_pipe[1]) begin
      ray_a[0] = MUL_A_W'({1'b0, 48'(ray_product[0])});
      ray_b[0] = MUL_B_W'({1'b0, cfg.fs_khz});
    end else if (scale_done && event_active) begin
      ray_a[0] = MUL_A_W'(cfg.tx_source_x);
      ray_a[1] = MUL_A_W'(cfg.tx_source_z);
      ray_a[2] = -MUL_A_W'({1'b0, radius});
      ray_a[3] = MUL_A_W'({1'b0, pitch});
      for (int k = 0; k < MULTIPLIERS; k++) ray_b[k] = MUL_B_W'({1'b0, scale_quotient[31:0]});
    end
    case (ray_state)
      R_ELEMENT_MUL: begin
        ray_a[0] = MUL_A_W'(first_x);
        ray_a[1] = MUL_A_W'(first_z);
        ray_a[2] = MUL_A_W'(port_x);
        ray_a[3] = MUL_A_W'(port_z);
        for (int k = 0; k < MULTIPLIERS; k++) ray_b[k] = MUL_B_W'({1'b0, scale});
      end
      R_INTERP_MUL: begin
        ray_a[0] = MUL_A_W'(fraction);
        ray_b[0] = MUL_B_W'(element_x[1]) - MUL_B_W'(element_x[0]);
        ray_a[1] = MUL_A_W'(fraction);
        ray_b[1] = MUL_B_W'(element_z[1]) - MUL_B_W'(element_z[0]);
      end
      R_NORM_MUL, R_NORM_WAIT, R_NORM: begin
        ray_a[0] = MUL_A_W'(dir_x);
        ray_b[0] = MUL_B_W'(dir_x);
        ray_a[1] = MUL_A_W'(dir_z);
        ray_b[1] = MUL_B_W'(dir_z);
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      ray_state <= R_IDLE;
      ray_line  <= '0;
    end else if (start) begin
      ray_state <= R_IDLE;
      ray_line  <= '0;
    end else begin
      case (ray_state)
        R_IDLE: begin
          if ((points_ready || point_pipe[1]) && ray_line != line_count) ray_state <= R_INDEX;
        end
        R_INDEX: ray_state <= R_READ_FIRST;
        R_READ_FIRST: ray_state <= R_READ_SECOND;
        R_READ_SECOND: ray_state <= R_ELEMENT_MUL;
        R_ELEMENT_MUL: ray_state <= R_ELEMENT_WAIT;
        R_ELEMENT_WAIT: ray_state <= R_ELEMENT_ROUND;
        R_ELEMENT_ROUND: ray_state <= R_INTERP_MUL;
        R_INTERP_MUL: ray_state <= R_INTERP_WAIT;
        R_INTERP_WAIT: ray_state <= R_INTERP;
        R_INTERP: ray_state <= (kind == PROBE_CONVEX) ? R_VECTOR_WAIT : R_ROTATE_WAIT;
        R_VECTOR_WAIT: if (cordic_done) ray_state <= R_ROTATE_WAIT;
        R_ROTATE_WAIT: if (cordic_done) ray_state <= R_NORM_MUL;
        R_NORM_MUL: ray_state <= R_NORM_WAIT;
        R_NORM_WAIT: ray_state <= R_NORM;
        R_NORM: begin
          if (!hand_valid) begin
            ray_line  <= ray_line + 1'b1;
            ray_state <= (ray_line + 1'b1 == line_count) ? R_IDLE : R_INDEX;
          end
        end
        default: ray_state <= R_IDLE;
      endcase
    end
  end

  always_ff @(posedge clk) begin
    if (start) begin
      position <= POS_ACC_W'(cfg.line_pos0);
      steer <= POS_ACC_W'(cfg.steer0);
    end
    case (ray_state)
      R_INDEX: begin
        logic signed [POS_ACC_W-1:0] index;
        index = position >>> 8;
        if (index > $signed(POS_ACC_W'(count)) - 2) index = $signed(POS_ACC_W'(count)) - 2;
        if (index < 0) index = '0;
        element  <= 7'(index);
        fraction <= position - (index <<< 8);
      end
      R_READ_FIRST: element <= element + 1'b1;
      R_READ_SECOND: begin
        first_x <= port_x;
        first_z <= port_z;
      end
      R_ELEMENT_ROUND: begin
        element_x[0] <= round_position(PRODUCT_W'(ray_product[0]));
        element_z[0] <= round_position(PRODUCT_W'(ray_product[1]));
        element_x[1] <= round_position(PRODUCT_W'(ray_product[2]));
        element_z[1] <= round_position(PRODUCT_W'(ray_product[3]));
      end
      R_INTERP: begin
        origin_x <= element_x[0] + COORD_W'((interp_x + 128) >>> 8);
        origin_z <= element_z[0] + COORD_W'((interp_z + 128) >>> 8);
      end
      R_ROTATE_WAIT: begin
        if (cordic_done) begin
          dir_x <= cordic_sine;
          dir_z <= cordic_cosine;
        end
      end
      R_NORM: begin
        if (!hand_valid) begin
          steer <= steer + POS_ACC_W'(cfg.steer_step);
          if (kind != PROBE_PHASED) begin
            position <= position + POS_ACC_W'(cfg.line_pos_step);
          end
        end
      end
      default: ;
    endcase
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      hand_valid <= 1'b0;
    end else if (start) begin
      hand_valid <= 1'b0;
    end else if (hand_give) begin
      hand_valid <= 1'b1;
    end else if (hand_take) begin
      hand_valid <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (hand_give) begin
      hand_line <= LINE_W'(ray_line);
      hand_position <= position;
      hand_steer <= steer;
      hand_origin_x <= origin_x;
      hand_origin_z <= origin_z;
      hand_dir_x <= dir_x;
      hand_dir_z <= dir_z;
      hand_s2 <= S2_W'((norm + (1 <<< 21)) >>> 22);
      hand_norm <= norm;
    end
  end

  // focal stage: focal crossing and aperture center, then the line write
  typedef enum logic [2:0] {
    F_IDLE,
    F_WAIT,
    F_SUM,
    F_FOCAL,
    F_DIVIDE,
    F_WRITE
  } focal_e;

  focal_e focal_state;
  logic [LINE_W-1:0] focal_line;
  logic signed [POS_ACC_W-1:0] focal_position;
  logic signed [POS_ACC_W-1:0] focal_steer;
  logic signed [POS_ACC_W+8:0] focal_center;
  logic signed [PRODUCT_W-1:0] focal_norm;
  logic signed [PRODUCT_W-1:0] focal_sum;
  logic focal_start;
  logic focal_pending;
  logic focal_done;
  logic [FOCAL_NUM_W-1:0] focal_quotient;
  logic aperture_start;
  logic aperture_pending;
  logic aperture_done;
  logic [APERTURE_NUM_W-1:0] aperture_quotient;
  logic [GAP_W-1:0] write_gap;
  logic focal_left;
  logic aperture_left;

  assign hand_take = (focal_state == F_IDLE) && hand_valid;
  assign focal_start = (focal_state == F_FOCAL) && (cfg.tx_mode == TX_FOCUSED) && (focal_sum < 0);
  assign aperture_start = (focal_state == F_SUM) && (kind != PROBE_PHASED);
  assign focal_left = focal_pending && !focal_done;
  assign aperture_left = aperture_pending && !aperture_done;
  // line writes stay WRITE_GAP cycles apart, because the checker's copy of
  // this unit starts a 19-cycle division at every write
  assign line_write = (focal_state == F_WRITE) && (write_gap == GAP_W'(WRITE_GAP));
  assign line_index = focal_line;

  hbf_geom_div #(
      .NUM_W(FOCAL_NUM_W),
      .DEN_W(DEN_W)
  ) u_focal_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (focal_start),
      .numerator  ((FOCAL_NUM_W'(-focal_sum) << 11) + FOCAL_NUM_W'(focal_norm) - 1'b1),
      .denominator(DEN_W'(focal_norm)),
      .done       (focal_done),
      .quotient   (focal_quotient)
  );

  hbf_geom_div #(
      .NUM_W(APERTURE_NUM_W),
      .DEN_W(DEN_W)
  ) u_aperture_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (aperture_start),
      .numerator  (APERTURE_NUM_W'(PRODUCT_W'(focal_product[2]))),
      .denominator(DEN_W'(PRODUCT_W'(focal_product[3]))),
      .done       (aperture_done),
      .quotient   (aperture_quotient)
  );

  always_comb begin
    for (int k = 0; k < MULTIPLIERS; k++) begin
      focal_a[k] = '0;
      focal_b[k] = '0;
    end
    if (hand_take) begin
      focal_a[0] = MUL_A_W'(hand_origin_x) - MUL_A_W'(source_x);
      focal_b[0] = MUL_B_W'(hand_dir_x);
      focal_a[1] = MUL_A_W'(hand_origin_z) - MUL_A_W'(source_z);
      focal_b[1] = MUL_B_W'(hand_dir_z);
      if (kind == PROBE_CONVEX) begin
        focal_a[2] = MUL_A_W'(magnitude(26'(hand_steer)) << 2);
        focal_b[2] = MUL_B_W'({1'b0, radius});
        focal_a[3] = MUL_A_W'({1'b0, pitch});
        focal_b[3] = MUL_B_W'(1);
      end else begin
        focal_a[2] = MUL_A_W'({1'b0, sound_scaled});
        focal_b[2] = MUL_B_W'(magnitude(hand_dir_x));
        focal_a[3] = MUL_A_W'({1'b0, pitch});
        focal_b[3] = MUL_B_W'({1'b0, cfg.fs_khz});
      end
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      focal_state <= F_IDLE;
      focal_pending <= 1'b0;
      aperture_pending <= 1'b0;
      lines_written <= '0;
      write_gap <= GAP_W'(WRITE_GAP);
    end else begin
      if (line_write) begin
        write_gap <= GAP_W'(1);
      end else if (write_gap != GAP_W'(WRITE_GAP)) begin
        write_gap <= write_gap + 1'b1;
      end
      if (start) begin
        focal_state <= F_IDLE;
        focal_pending <= 1'b0;
        aperture_pending <= 1'b0;
        lines_written <= '0;
      end else begin
        if (focal_start) focal_pending <= 1'b1;
        else if (focal_done) focal_pending <= 1'b0;
        if (aperture_start) aperture_pending <= 1'b1;
        else if (aperture_done) aperture_pending <= 1'b0;
        case (focal_state)
          F_IDLE: if (hand_take) focal_state <= F_WAIT;
          F_WAIT: focal_state <= F_SUM;
          F_SUM: focal_state <= F_FOCAL;
          F_FOCAL: begin
            focal_state <= (focal_start || aperture_left) ? F_DIVIDE : F_WRITE;
          end
          F_DIVIDE: if (!focal_left && !aperture_left) focal_state <= F_WRITE;
          F_WRITE: begin
            if (line_write) begin
              lines_written <= lines_written + 1'b1;
              focal_state   <= F_IDLE;
            end
          end
          default: focal_state <= F_IDLE;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (hand_take) begin
      focal_line <= hand_line;
      focal_position <= hand_position;
      focal_steer <= hand_steer;
      focal_norm <= hand_norm;
      line_const.origin_x <= hand_origin_x;
      line_const.origin_z <= hand_origin_z;
      line_const.dir_x <= hand_dir_x;
      line_const.dir_z <= hand_dir_z;
      line_const.s2 <= hand_s2;
    end
    if (focal_state == F_SUM) begin
      focal_sum <= PRODUCT_W'(focal_product[0]) + PRODUCT_W'(focal_product[1]);
      line_const.ap_center_step <= '0;
      if (kind == PROBE_PHASED) begin
        line_const.ap_center0 <= 24'({1'b0, count} - 1) <<< 15;
      end else begin
        logic signed [POS_ACC_W+8:0] center;
        center = (POS_ACC_W + 9)'(focal_position) <<< 8;
        focal_center <= center;
        if (center > (POS_ACC_W + 9)'(24'sh7fffff)) center = (POS_ACC_W + 9)'(24'sh7fffff);
        if (center < (POS_ACC_W + 9)'(24'sh800000)) center = (POS_ACC_W + 9)'(24'sh800000);
        line_const.ap_center0 <= 24'(center);
      end
    end
    if (focal_state == F_FOCAL) begin
      line_const.focal_sample <= '0;
    end
    if (focal_done && focal_pending) begin
      if (focal_quotient > FOCAL_NUM_W'(cfg.samples)) begin
        line_const.focal_sample <= cfg.samples;
      end else begin
        line_const.focal_sample <= depth_t'(focal_quotient);
      end
    end
    if (aperture_done && aperture_pending) begin
      if (kind == PROBE_CONVEX) begin
        logic signed [FOCAL_NUM_W:0] center;
        center = (FOCAL_NUM_W + 1)'(focal_center);
        center = (focal_steer < 0) ? center - (FOCAL_NUM_W + 1)'(aperture_quotient) :
            center + (FOCAL_NUM_W + 1)'(aperture_quotient);
        if (center > (FOCAL_NUM_W + 1)'(24'sh7fffff)) center = (FOCAL_NUM_W + 1)'(24'sh7fffff);
        if (center < (FOCAL_NUM_W + 1)'(24'sh800000)) center = (FOCAL_NUM_W + 1)'(24'sh800000);
        line_const.ap_center0 <= 24'(center);
      end else begin
        line_const.ap_center_step <= line_const.dir_x < 0 ? -24'(aperture_quotient) :
            24'(aperture_quotient);
      end
    end
  end

endmodule
