module hbf_geom_line #(
    localparam int unsigned TABLE_ADDR_W = $clog2(hbf_pkg::PROBES * hbf_pkg::MAX_ELEMENTS)
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  logic                                                          start,
    input  hbf_geom_pkg::line_cfg_t                                       cfg,
    input  hbf_pkg::probe_kind_e                                          kind,
    input  logic                      [hbf_geom_pkg::ELEMENT_COUNT_W-1:0] count,
    input  logic                      [ hbf_geom_pkg::PROBE_LENGTH_W-1:0] pitch,
    input  logic                      [ hbf_geom_pkg::PROBE_LENGTH_W-1:0] radius,
    output logic                                                          port_take,
    output logic                      [                 TABLE_ADDR_W-1:0] port_addr,
    input  hbf_pkg::pos_t                                                 port_x,
    input  hbf_pkg::pos_t                                                 port_z,
    input  logic                                                          job_read,
    output logic                                                          base_inject,
    output hbf_geom_pkg::seed_item_t                                      base_item,
    output logic                                                          const_valid,
    output logic                      [        hbf_geom_pkg::SCALE_W-1:0] scale,
    output logic signed               [          hbf_geom_pkg::DIR_W-1:0] tx_sine,
    output logic signed               [          hbf_geom_pkg::DIR_W-1:0] tx_cosine,
    output logic                      [    hbf_geom_pkg::HALF_STEP_W-1:0] half_step,
    output logic                      [   hbf_geom_pkg::ENTRY_STEP_W-1:0] entry_step,
    output logic                                                          line_write,
    output logic                      [              hbf_pkg::LINE_W-1:0] line_index,
    output hbf_geom_pkg::line_const_t                                     line_const,
    output logic                                                          busy
);

  import hbf_pkg::*;
  import hbf_geom_pkg::*;

  localparam int unsigned HALF_NUM_W = 52;
  localparam int unsigned APERTURE_NUM_W = 50;
  localparam int unsigned FOCAL_NUM_W = 72;
  localparam int unsigned DEN_W = 50;
  localparam int unsigned PRODUCT_W = 64;
  localparam int unsigned POS_ACC_W = 24;
  localparam int unsigned MUL_A_W = 36;
  localparam int unsigned MUL_B_W = 34;
  localparam int unsigned SOUND_SCALED_W = 28;
  localparam int unsigned HALF_DELAY = 4;
  localparam int unsigned POINT_STEPS = 5;
  localparam int unsigned FREE_LINES = 2;

  function automatic logic signed [COORD_W-1:0] round_position(
      input logic signed [PRODUCT_W-1:0] value);
    return COORD_W'((value + (PRODUCT_W'(1) <<< (SCALE_SHIFT - 1))) >>> SCALE_SHIFT);
  endfunction

  function automatic logic signed [PRODUCT_W-1:0] interpolated(
      input logic signed [PRODUCT_W-1:0] value);
    return (value + (PRODUCT_W'(1) <<< (POS_FRAC_W - 1))) >>> POS_FRAC_W;
  endfunction

  // ray multiplier, shared by the event constants and the ray stage
  logic signed [MUL_A_W-1:0] ray_a;
  logic signed [MUL_B_W-1:0] ray_b;
  logic signed [MUL_A_W+MUL_B_W-1:0] ray_product;
  logic signed [PRODUCT_W-1:0] product;
  logic [MUL_A_W+MUL_B_W-PRODUCT_W-1:0] product_high_unused;

  hbf_geom_mul #(
      .A_W(MUL_A_W),
      .B_W(MUL_B_W)
  ) u_ray_mul (
      .clk    (clk),
      .a      (ray_a),
      .b      (ray_b),
      .product(ray_product)
  );

  assign product = PRODUCT_W'(ray_product);
  assign product_high_unused = ray_product[MUL_A_W+MUL_B_W-1:PRODUCT_W];

  // cordic shared by the transmit angle and the ray stage
  logic cordic_start;
  logic cordic_vectoring;
  logic signed [CORDIC_ANGLE_W-1:0] cordic_angle;
  logic signed [CORDIC_W-1:0] cordic_x;
  logic signed [CORDIC_W-1:0] cordic_y;
  logic cordic_done;
  logic signed [CORDIC_ANGLE_W-1:0] cordic_angle_out;
  logic signed [DIR_W-1:0] cordic_sine;
  logic signed [DIR_W-1:0] cordic_cosine;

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

  // two dividers: scale and half step for the event, then the aperture and
  // focal divisions of every line
  logic aperture_start;
  logic [APERTURE_NUM_W-1:0] aperture_numerator;
  logic [DEN_W-1:0] aperture_denominator;
  logic focal_start;
  logic [FOCAL_NUM_W-1:0] focal_numerator;
  logic [DEN_W-1:0] focal_denominator;
  logic narrow_start;
  logic [APERTURE_NUM_W-1:0] narrow_numerator;
  logic [DEN_W-1:0] narrow_denominator;
  logic narrow_done;
  logic [APERTURE_NUM_W-1:0] narrow_quotient;
  logic wide_start;
  logic [FOCAL_NUM_W-1:0] wide_numerator;
  logic [DEN_W-1:0] wide_denominator;
  logic wide_done;
  logic [FOCAL_NUM_W-1:0] wide_quotient;
  logic half_start;
  logic [HALF_NUM_W-1:0] half_numerator;

  assign half_numerator = (HALF_NUM_W'(cfg.sound_mps) * HALF_NUM_W'(HALF_STEP_FACTOR))
      << APERTURE_STEP_FRAC_W;

  assign narrow_start = start || aperture_start;
  assign narrow_numerator = start ? APERTURE_NUM_W'({cfg.fs_khz, 32'h0}) : aperture_numerator;
  assign narrow_denominator = start ? DEN_W'(cfg.sound_mps) * DEN_W'(SCALE_DIVISOR) :
      aperture_denominator;
  assign wide_start = half_start || focal_start;
  assign wide_numerator = half_start ? FOCAL_NUM_W'(half_numerator) : focal_numerator;
  assign wide_denominator = half_start ? DEN_W'(48'(product)) : focal_denominator;

  hbf_geom_div #(
      .NUM_W(APERTURE_NUM_W),
      .DEN_W(DEN_W)
  ) u_narrow_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (narrow_start),
      .numerator  (narrow_numerator),
      .denominator(narrow_denominator),
      .done       (narrow_done),
      .quotient   (narrow_quotient)
  );

  hbf_geom_div #(
      .NUM_W(FOCAL_NUM_W),
      .DEN_W(DEN_W)
  ) u_wide_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (wide_start),
      .numerator  (wide_numerator),
      .denominator(wide_denominator),
      .done       (wide_done),
      .quotient   (wide_quotient)
  );

  // event constants
  logic event_active;
  logic tx_pending;
  logic scale_pending;
  logic half_pending;
  logic scale_done;
  logic half_done;
  logic [HALF_DELAY-1:0] half_pipe;
  logic [POINT_STEPS-1:0] point_pipe;
  logic scale_ready;
  logic base_take;
  logic event_multiply;
  logic [SOUND_SCALED_W-1:0] sound_scaled;
  logic [DEN_W-1:0] pitch_rate;
  logic signed [COORD_W-1:0] source_x;
  logic signed [COORD_W-1:0] source_z;
  logic signed [COORD_W-1:0] center_z;
  logic signed [COORD_W-1:0] pitch_scaled;
  logic [LINE_W:0] line_count;
  logic [LINE_W:0] lines_written;

  assign half_start = half_pipe[HALF_DELAY-1];
  assign scale_done = narrow_done && scale_pending;
  assign half_done = wide_done && half_pending;
  assign base_take = point_pipe[3];
  assign event_multiply = start || half_pipe[0] || half_pipe[1] || scale_done || point_pipe[0] ||
      point_pipe[1];
  assign busy = event_active || (lines_written != line_count);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      event_active <= 1'b0;
      tx_pending <= 1'b0;
      scale_pending <= 1'b0;
      half_pending <= 1'b0;
      half_pipe <= '0;
      point_pipe <= '0;
      scale_ready <= 1'b0;
      base_inject <= 1'b0;
      const_valid <= 1'b0;
      line_count <= '0;
    end else begin
      half_pipe   <= {half_pipe[HALF_DELAY-2:0], start};
      point_pipe  <= {point_pipe[POINT_STEPS-2:0], scale_done};
      base_inject <= base_take;
      const_valid <= half_done && event_active;
      if (start) begin
        event_active <= 1'b1;
        tx_pending <= 1'b1;
        scale_pending <= 1'b1;
        half_pending <= 1'b0;
        scale_ready <= 1'b0;
        line_count <= (cfg.lines > 6'(MAX_LINES)) ? (LINE_W + 1)'(MAX_LINES) :
            (LINE_W + 1)'(cfg.lines);
      end else begin
        if (cordic_done && tx_pending) tx_pending <= 1'b0;
        if (narrow_done) scale_pending <= 1'b0;
        if (half_start) half_pending <= 1'b1;
        else if (wide_done) half_pending <= 1'b0;
        if (scale_done) scale_ready <= 1'b1;
        if (half_done) event_active <= 1'b0;
      end
    end
  end

  // the scaled points leave the multiplier one per cycle: source x and z,
  // then pitch
  always_ff @(posedge clk) begin
    if (start) begin
      sound_scaled <= SOUND_SCALED_W'(cfg.sound_mps) * SOUND_SCALED_W'(CENTER_STEP_FACTOR);
    end
    if (half_pipe[2]) begin
      pitch_rate <= DEN_W'(product);
    end
    if (cordic_done && tx_pending) begin
      tx_sine   <= cordic_sine;
      tx_cosine <= cordic_cosine;
    end
    if (scale_done) begin
      scale <= narrow_quotient[SCALE_W-1:0];
    end
    if (point_pipe[1]) source_x <= round_position(product);
    if (point_pipe[2]) source_z <= round_position(product);
    if (point_pipe[3]) pitch_scaled <= round_position(product);
    if (point_pipe[4]) begin
      entry_step <= ((pitch_scaled >>> SAMPLE_SHIFT) + ENTRY_MARGIN > 255) ? '1 :
          ENTRY_STEP_W'((pitch_scaled >>> SAMPLE_SHIFT) + ENTRY_MARGIN);
    end
    if (base_take) begin
      base_item <= '0;
      base_item.kind <= ITEM_BASE;
      base_item.origin_x <= source_x;
      base_item.origin_z <= source_z;
      base_item.point_x <= cfg.tx_origin_x;
      base_item.scale <= scale;
    end
    if (half_done) begin
      half_step <= (wide_quotient > FOCAL_NUM_W'({HALF_STEP_W{1'b1}})) ? '1 :
          wide_quotient[HALF_STEP_W-1:0];
    end
  end

  // ray stage: origin, direction and norm of one line at a time
  typedef enum logic [4:0] {
    R_IDLE,
    R_INDEX,
    R_READ_FIRST,
    R_READ_SECOND,
    R_FIRST_Z,
    R_SECOND_X,
    R_SECOND_Z,
    R_ROUND,
    R_INTERP_X,
    R_INTERP_Z,
    R_ORIGIN_X,
    R_ORIGIN_Z,
    R_VECTOR_WAIT,
    R_ROTATE_WAIT,
    R_NORM_X,
    R_NORM_Z,
    R_NORM_WAIT,
    R_NORM
  } ray_e;

  ray_e ray_state;
  logic ray_multiply;
  logic [LINE_W:0] ray_line;
  logic signed [POS_ACC_W-1:0] position;
  logic signed [POS_ACC_W-1:0] steer;
  logic [ELEMENT_W-1:0] element;
  logic signed [POS_ACC_W-1:0] fraction;
  pos_t first_z;
  pos_t second_x;
  pos_t second_z;
  logic signed [COORD_W-1:0] element_x[2];
  logic signed [COORD_W-1:0] element_z[2];
  logic signed [CORDIC_W-1:0] offset_x;
  logic signed [COORD_W-1:0] origin_x;
  logic signed [COORD_W-1:0] origin_z;
  logic signed [DIR_W-1:0] dir_x;
  logic signed [DIR_W-1:0] dir_z;
  logic signed [PRODUCT_W-1:0] square_x;
  logic signed [PRODUCT_W-1:0] norm;
  logic read_token;
  logic read_ready;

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
  assign norm = square_x + product;
  assign hand_give = (ray_state == R_NORM) && !hand_valid;
  assign read_ready = (ray_line < (LINE_W + 1)'(FREE_LINES)) || read_token;
  assign ray_multiply = (ray_state == R_READ_SECOND) || (ray_state == R_FIRST_Z) ||
      (ray_state == R_SECOND_X) || (ray_state == R_SECOND_Z) || (ray_state == R_ROUND) ||
      (ray_state == R_INTERP_X) || (ray_state == R_INTERP_Z) || (ray_state == R_NORM_X) ||
      (ray_state == R_NORM_Z) || (ray_state == R_NORM_WAIT) || (ray_state == R_NORM);

  always_comb begin
    cordic_start = 1'b0;
    cordic_vectoring = 1'b0;
    cordic_angle = '0;
    cordic_x = '0;
    cordic_y = '0;
    if (start) begin
      cordic_start = 1'b1;
      cordic_angle = CORDIC_ANGLE_W'($signed(cfg.tx_angle)) <<< ANGLE_SHIFT;
    end else begin
      case (ray_state)
        R_INDEX: begin
          cordic_start = (kind != PROBE_CONVEX) && read_ready;
          cordic_angle = CORDIC_ANGLE_W'(steer) <<< ANGLE_SHIFT;
        end
        R_ORIGIN_Z: begin
          cordic_start = (kind == PROBE_CONVEX);
          cordic_vectoring = 1'b1;
          cordic_x = (CORDIC_W'(element_z[0]) + CORDIC_W'(interpolated(product)) -
                      CORDIC_W'(center_z)) <<< VECTOR_SHIFT;
          cordic_y = (CORDIC_W'(element_x[0]) + offset_x) <<< VECTOR_SHIFT;
        end
        R_VECTOR_WAIT: begin
          cordic_start = cordic_done;
          cordic_angle = (CORDIC_ANGLE_W'(steer) <<< ANGLE_SHIFT) + cordic_angle_out;
        end
        default: ;
      endcase
    end
  end

  // one product per cycle; the ray stage of line 0 starts before the last
  // scaled point but multiplies only after it, and it holds the last square
  // while it waits for the hand-over register
  always_comb begin
    ray_a = '0;
    ray_b = '0;
    if (event_multiply) begin
      if (start) begin
        ray_a = MUL_A_W'({1'b0, cfg.fnum});
        ray_b = MUL_B_W'({1'b0, pitch});
      end else if (half_pipe[0]) begin
        ray_a = MUL_A_W'({1'b0, pitch});
        ray_b = MUL_B_W'({1'b0, cfg.fs_khz});
      end else if (half_pipe[1]) begin
        ray_a = MUL_A_W'({1'b0, 48'(product)});
        ray_b = MUL_B_W'({1'b0, cfg.fs_khz});
      end else if (scale_done) begin
        ray_a = MUL_A_W'(cfg.tx_source_x);
        ray_b = MUL_B_W'({1'b0, narrow_quotient[SCALE_W-1:0]});
      end else if (point_pipe[0]) begin
        ray_a = MUL_A_W'(cfg.tx_source_z);
        ray_b = MUL_B_W'({1'b0, scale});
      end else begin
        ray_a = MUL_A_W'({1'b0, pitch});
        ray_b = MUL_B_W'({1'b0, scale});
      end
    end else if (ray_multiply) begin
      case (ray_state)
        R_READ_SECOND: begin
          ray_a = MUL_A_W'(port_x);
          ray_b = MUL_B_W'({1'b0, scale});
        end
        R_FIRST_Z: begin
          ray_a = MUL_A_W'(first_z);
          ray_b = MUL_B_W'({1'b0, scale});
        end
        R_SECOND_X: begin
          ray_a = MUL_A_W'(second_x);
          ray_b = MUL_B_W'({1'b0, scale});
        end
        R_SECOND_Z: begin
          ray_a = MUL_A_W'(second_z);
          ray_b = MUL_B_W'({1'b0, scale});
        end
        R_ROUND: begin
          ray_a = -MUL_A_W'({1'b0, radius});
          ray_b = MUL_B_W'({1'b0, scale});
        end
        R_INTERP_X: begin
          ray_a = MUL_A_W'(fraction);
          ray_b = MUL_B_W'(element_x[1]) - MUL_B_W'(element_x[0]);
        end
        R_INTERP_Z: begin
          ray_a = MUL_A_W'(fraction);
          ray_b = MUL_B_W'(element_z[1]) - MUL_B_W'(element_z[0]);
        end
        R_NORM_X: begin
          ray_a = MUL_A_W'(dir_x);
          ray_b = MUL_B_W'(dir_x);
        end
        default: begin
          ray_a = MUL_A_W'(dir_z);
          ray_b = MUL_B_W'(dir_z);
        end
      endcase
    end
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
          if ((scale_ready || scale_done) && ray_line != line_count) ray_state <= R_INDEX;
        end
        R_INDEX: if (read_ready) ray_state <= R_READ_FIRST;
        R_READ_FIRST: ray_state <= R_READ_SECOND;
        R_READ_SECOND: ray_state <= R_FIRST_Z;
        R_FIRST_Z: ray_state <= R_SECOND_X;
        R_SECOND_X: ray_state <= R_SECOND_Z;
        R_SECOND_Z: ray_state <= R_ROUND;
        R_ROUND: ray_state <= R_INTERP_X;
        R_INTERP_X: ray_state <= R_INTERP_Z;
        R_INTERP_Z: ray_state <= R_ORIGIN_X;
        R_ORIGIN_X: ray_state <= R_ORIGIN_Z;
        R_ORIGIN_Z: ray_state <= (kind == PROBE_CONVEX) ? R_VECTOR_WAIT : R_ROTATE_WAIT;
        R_VECTOR_WAIT: if (cordic_done) ray_state <= R_ROTATE_WAIT;
        R_ROTATE_WAIT: if (cordic_done) ray_state <= R_NORM_X;
        R_NORM_X: ray_state <= R_NORM_Z;
        R_NORM_Z: ray_state <= R_NORM_WAIT;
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

  // from line 2 on, the ray stage reads the element port only with a token
  // from a seed job's line read, so that at most one pair of its reads stalls
  // each job. Lines 0 and 1 read before the first job of the event.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      read_token <= 1'b0;
    end else if (start) begin
      read_token <= 1'b0;
    end else if (job_read) begin
      read_token <= 1'b1;
    end else if (ray_state == R_INDEX && ray_line >= (LINE_W + 1)'(FREE_LINES)) begin
      read_token <= 1'b0;
    end
  end

  // the first element's position is scaled as it leaves the port, the
  // second's is held, and each product is rounded two cycles after it enters
  always_ff @(posedge clk) begin
    if (start) begin
      position <= POS_ACC_W'(cfg.line_pos0);
      steer <= POS_ACC_W'(cfg.steer0);
    end
    case (ray_state)
      R_INDEX: begin
        logic signed [POS_ACC_W-1:0] index;
        index = position >>> POS_FRAC_W;
        if (index > $signed(POS_ACC_W'(count)) - 2) index = $signed(POS_ACC_W'(count)) - 2;
        if (index < 0) index = '0;
        element  <= ELEMENT_W'(index);
        fraction <= position - (index <<< POS_FRAC_W);
      end
      R_READ_FIRST: element <= element + 1'b1;
      R_READ_SECOND: first_z <= port_z;
      R_FIRST_Z: begin
        second_x <= port_x;
        second_z <= port_z;
      end
      R_SECOND_X: element_x[0] <= round_position(product);
      R_SECOND_Z: element_z[0] <= round_position(product);
      R_ROUND: element_x[1] <= round_position(product);
      R_INTERP_Z: center_z <= round_position(product);
      R_INTERP_X: element_z[1] <= round_position(product);
      R_ORIGIN_X: begin
        origin_x <= element_x[0] + COORD_W'(interpolated(product));
        offset_x <= CORDIC_W'(interpolated(product));
      end
      R_ORIGIN_Z: origin_z <= element_z[0] + COORD_W'(interpolated(product));
      R_ROTATE_WAIT: begin
        if (cordic_done) begin
          dir_x <= cordic_sine;
          dir_z <= cordic_cosine;
        end
      end
      R_NORM_WAIT: square_x <= product;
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
      hand_s2 <= S2_W'((norm + (1 <<< (S2_SHIFT - 1))) >>> S2_SHIFT);
      hand_norm <= norm;
    end
  end

  // focal stage: focal crossing and aperture center, then the line write
  hbf_geom_focal u_focal (
      .clk                 (clk),
      .rst_n               (rst_n),
      .start               (start),
      .tx_mode             (cfg.tx_mode),
      .samples             (cfg.samples),
      .kind                (kind),
      .count               (count),
      .pitch               (pitch),
      .radius              (radius),
      .sound_scaled        (sound_scaled),
      .pitch_rate          (pitch_rate),
      .source_x            (source_x),
      .source_z            (source_z),
      .hand_valid          (hand_valid),
      .hand_take           (hand_take),
      .hand_line           (hand_line),
      .hand_position       (hand_position),
      .hand_steer          (hand_steer),
      .hand_origin_x       (hand_origin_x),
      .hand_origin_z       (hand_origin_z),
      .hand_dir_x          (hand_dir_x),
      .hand_dir_z          (hand_dir_z),
      .hand_s2             (hand_s2),
      .hand_norm           (hand_norm),
      .focal_start         (focal_start),
      .focal_numerator     (focal_numerator),
      .focal_denominator   (focal_denominator),
      .focal_done          (wide_done),
      .focal_quotient      (wide_quotient),
      .aperture_start      (aperture_start),
      .aperture_numerator  (aperture_numerator),
      .aperture_denominator(aperture_denominator),
      .aperture_done       (narrow_done),
      .aperture_quotient   (narrow_quotient),
      .line_write          (line_write),
      .line_index          (line_index),
      .line_const          (line_const),
      .lines_written       (lines_written)
  );

endmodule
