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

  localparam int unsigned NUM_W = 72;
  localparam int unsigned DEN_W = 50;
  localparam int unsigned PRODUCT_W = 64;
  localparam int unsigned POS_ACC_W = 24;
  localparam int unsigned MUL_LAT = 2;
  localparam int unsigned MUL_A_W = 36;
  localparam int unsigned MUL_B_W = 34;
  localparam int unsigned MULTIPLIERS = 5;

  typedef enum logic [5:0] {
    S_IDLE,
    S_SCALE,
    S_SCALE_WAIT,
    S_POINT_MUL,
    S_POINT_ROUND,
    S_TX_ANGLE,
    S_TX_ANGLE_WAIT,
    S_HALF_MUL,
    S_HALF_MUL2,
    S_HALF_DIV,
    S_HALF_WAIT,
    S_BASE,
    S_BASE_INJECT,
    S_LINE,
    S_READ_FIRST,
    S_READ_SECOND,
    S_READ_DONE,
    S_ELEMENT_MUL,
    S_ELEMENT_ROUND,
    S_INTERP_MUL,
    S_INTERP,
    S_VECTOR_WAIT,
    S_ROTATE,
    S_ROTATE_WAIT,
    S_NORM_MUL,
    S_NORM,
    S_FOCAL_MUL,
    S_FOCAL_SUM,
    S_FOCAL_WAIT,
    S_APERTURE_MUL,
    S_APERTURE_MUL2,
    S_APERTURE_WAIT,
    S_WRITE
  } state_e;

  state_e state;

  // divider and cordic shared by every step
  logic div_start;
  logic [NUM_W-1:0] div_numerator;
  logic [DEN_W-1:0] div_denominator;
  logic div_done;
  logic [NUM_W-1:0] quotient;

  hbf_geom_div #(
      .NUM_W(NUM_W),
      .DEN_W(DEN_W)
  ) u_div (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (div_start),
      .numerator  (div_numerator),
      .denominator(div_denominator),
      .done       (div_done),
      .quotient   (quotient)
  );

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

  // event state
  logic [LINE_W:0] line_count;
  logic [LINE_W:0] line;
  logic signed [POS_ACC_W-1:0] position;
  logic signed [POS_ACC_W-1:0] steer;
  logic signed [COORD_W-1:0] source_x;
  logic signed [COORD_W-1:0] source_z;
  logic signed [COORD_W-1:0] center_z;
  logic signed [COORD_W-1:0] pitch_scaled;
  logic signed [PRODUCT_W-1:0] product[MULTIPLIERS];
  logic signed [MUL_A_W-1:0] mul_a[MULTIPLIERS];
  logic signed [MUL_B_W-1:0] mul_b[MULTIPLIERS];
  logic signed [MUL_A_W+MUL_B_W-1:0] mul_product[MULTIPLIERS];
  logic [1:0] mul_count;
  logic mul_state;
  logic mul_last;

  for (genvar k = 0; k < MULTIPLIERS; k++) begin : g_mul
    hbf_geom_mul #(
        .A_W(MUL_A_W),
        .B_W(MUL_B_W)
    ) u_mul (
        .clk    (clk),
        .a      (mul_a[k]),
        .b      (mul_b[k]),
        .product(mul_product[k])
    );
  end
  logic [47:0] denominator;
  logic [27:0] sound_scaled;

  // line state
  logic [6:0] element;
  logic signed [POS_ACC_W-1:0] fraction;
  pos_t first_x;
  pos_t first_z;
  pos_t second_x;
  pos_t second_z;
  logic signed [COORD_W-1:0] element_x[2];
  logic signed [COORD_W-1:0] element_z[2];
  logic signed [PRODUCT_W-1:0] focal_sum;

  function automatic logic signed [COORD_W-1:0] round_position(
      input logic signed [PRODUCT_W-1:0] value);
    return COORD_W'((value + (PRODUCT_W'(1) <<< 23)) >>> 24);
  endfunction

  function automatic logic [DEN_W-1:0] magnitude(input logic signed [25:0] value);
    return (value < 0) ? -DEN_W'(value) : DEN_W'(value);
  endfunction

  assign busy = (state != S_IDLE);
  assign base_inject = (state == S_BASE_INJECT);
  assign line_write = (state == S_WRITE);
  assign port_addr = {cfg.probe, element};
  assign line_index = LINE_W'(line);

  always_comb begin
    div_start = 1'b0;
    div_numerator = '0;
    div_denominator = '0;
    cordic_start = 1'b0;
    cordic_vectoring = 1'b0;
    cordic_angle = '0;
    cordic_x = '0;
    cordic_y = '0;
    port_take = 1'b0;
    case (state)
      S_SCALE: begin
        div_start = 1'b1;
        div_numerator = NUM_W'({cfg.fs_khz, 32'h0});
        div_denominator = DEN_W'(cfg.sound_mps) * DEN_W'(125);
      end
      S_TX_ANGLE: begin
        cordic_start = 1'b1;
        cordic_angle = 32'($signed(cfg.tx_angle)) <<< 15;
      end
      S_HALF_DIV: begin
        div_start = 1'b1;
        div_numerator = (NUM_W'(cfg.sound_mps) * NUM_W'(64000)) << 24;
        div_denominator = DEN_W'(denominator);
      end
      S_BASE, S_READ_FIRST, S_READ_SECOND: port_take = 1'b1;
      S_INTERP: begin
        if (kind == PROBE_CONVEX) begin
          cordic_start = 1'b1;
          cordic_vectoring = 1'b1;
          cordic_x = (52'(element_z[0]) + 52'((product[1] + 128) >>> 8) - 52'(center_z)) <<< 16;
          cordic_y = (52'(element_x[0]) + 52'((product[0] + 128) >>> 8)) <<< 16;
        end
      end
      S_ROTATE: begin
        cordic_start = 1'b1;
        cordic_angle = (32'(steer) <<< 15) + (kind == PROBE_CONVEX ? cordic_angle_out : 32'sd0);
      end
      S_FOCAL_SUM: begin
        if (cfg.tx_mode == TX_FOCUSED && focal_sum < 0) begin
          div_start = 1'b1;
          div_numerator = (NUM_W'(-focal_sum) << 11) + NUM_W'(product[2] + product[3]) - 1'b1;
          div_denominator = DEN_W'(product[2] + product[3]);
        end
      end
      S_APERTURE_MUL2: begin
        if (kind != PROBE_PHASED) begin
          div_start = 1'b1;
          div_numerator = NUM_W'(product[0]);
          div_denominator = DEN_W'(product[1]);
        end
      end
      default: ;
    endcase
  end

  // multiplier operands of each step, held until the products are taken
  always_comb begin
    for (int k = 0; k < MULTIPLIERS; k++) begin
      mul_a[k] = '0;
      mul_b[k] = '0;
    end
    mul_state = 1'b1;
    case (state)
      S_POINT_MUL: begin
        mul_a[1] = MUL_A_W'(cfg.tx_source_x);
        mul_a[2] = MUL_A_W'(cfg.tx_source_z);
        mul_a[3] = -MUL_A_W'({1'b0, radius});
        mul_a[4] = MUL_A_W'({1'b0, pitch});
        for (int k = 1; k < MULTIPLIERS; k++) mul_b[k] = MUL_B_W'({1'b0, scale});
      end
      S_HALF_MUL: begin
        mul_a[0] = MUL_A_W'({1'b0, cfg.fnum});
        mul_b[0] = MUL_B_W'({1'b0, pitch});
      end
      S_HALF_MUL2: begin
        mul_a[0] = MUL_A_W'({1'b0, denominator});
        mul_b[0] = MUL_B_W'({1'b0, cfg.fs_khz});
      end
      S_ELEMENT_MUL: begin
        mul_a[0] = MUL_A_W'(first_x);
        mul_a[1] = MUL_A_W'(first_z);
        mul_a[2] = MUL_A_W'(second_x);
        mul_a[3] = MUL_A_W'(second_z);
        for (int k = 0; k < 4; k++) mul_b[k] = MUL_B_W'({1'b0, scale});
      end
      S_INTERP_MUL: begin
        mul_a[0] = MUL_A_W'(fraction);
        mul_b[0] = MUL_B_W'(element_x[1]) - MUL_B_W'(element_x[0]);
        mul_a[1] = MUL_A_W'(fraction);
        mul_b[1] = MUL_B_W'(element_z[1]) - MUL_B_W'(element_z[0]);
      end
      S_NORM_MUL: begin
        mul_a[2] = MUL_A_W'(line_const.dir_x);
        mul_b[2] = MUL_B_W'(line_const.dir_x);
        mul_a[3] = MUL_A_W'(line_const.dir_z);
        mul_b[3] = MUL_B_W'(line_const.dir_z);
      end
      S_FOCAL_MUL: begin
        mul_a[0] = MUL_A_W'(line_const.origin_x) - MUL_A_W'(source_x);
        mul_b[0] = MUL_B_W'(line_const.dir_x);
        mul_a[1] = MUL_A_W'(line_const.origin_z) - MUL_A_W'(source_z);
        mul_b[1] = MUL_B_W'(line_const.dir_z);
      end
      S_APERTURE_MUL: begin
        if (kind == PROBE_CONVEX) begin
          mul_a[0] = MUL_A_W'(magnitude(26'(steer)) << 2);
          mul_b[0] = MUL_B_W'({1'b0, radius});
          mul_a[1] = MUL_A_W'({1'b0, pitch});
          mul_b[1] = MUL_B_W'(1);
        end else begin
          mul_a[0] = MUL_A_W'({1'b0, sound_scaled});
          mul_b[0] = MUL_B_W'(magnitude(line_const.dir_x));
          mul_a[1] = MUL_A_W'({1'b0, pitch});
          mul_b[1] = MUL_B_W'({1'b0, cfg.fs_khz});
        end
      end
      default: mul_state = 1'b0;
    endcase
  end

  assign mul_last = mul_state && (mul_count == 2'(MUL_LAT));

  always_ff @(posedge clk) begin
    if (!rst_n || !mul_state || mul_last) begin
      mul_count <= '0;
    end else begin
      mul_count <= mul_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= S_IDLE;
      const_valid <= 1'b0;
    end else begin
      const_valid <= 1'b0;
      case (state)
        S_IDLE: if (start) state <= S_SCALE;
        S_SCALE: state <= S_SCALE_WAIT;
        S_SCALE_WAIT: if (div_done) state <= S_POINT_MUL;
        S_POINT_MUL: if (mul_last) state <= S_POINT_ROUND;
        S_POINT_ROUND: state <= S_TX_ANGLE;
        S_TX_ANGLE: state <= S_TX_ANGLE_WAIT;
        S_TX_ANGLE_WAIT: if (cordic_done) state <= S_HALF_MUL;
        S_HALF_MUL: if (mul_last) state <= S_HALF_MUL2;
        S_HALF_MUL2: if (mul_last) state <= S_HALF_DIV;
        S_HALF_DIV: state <= S_HALF_WAIT;
        S_HALF_WAIT: if (div_done) state <= S_BASE;
        S_BASE: state <= S_BASE_INJECT;
        S_BASE_INJECT: begin
          const_valid <= 1'b1;
          state <= (line_count == '0) ? S_IDLE : S_LINE;
        end
        S_LINE: state <= S_READ_FIRST;
        S_READ_FIRST: state <= S_READ_SECOND;
        S_READ_SECOND: state <= S_READ_DONE;
        S_READ_DONE: state <= S_ELEMENT_MUL;
        S_ELEMENT_MUL: if (mul_last) state <= S_ELEMENT_ROUND;
        S_ELEMENT_ROUND: state <= S_INTERP_MUL;
        S_INTERP_MUL: if (mul_last) state <= S_INTERP;
        S_INTERP: state <= (kind == PROBE_CONVEX) ? S_VECTOR_WAIT : S_ROTATE;
        S_VECTOR_WAIT: if (cordic_done) state <= S_ROTATE;
        S_ROTATE: state <= S_ROTATE_WAIT;
        S_ROTATE_WAIT: if (cordic_done) state <= S_NORM_MUL;
        S_NORM_MUL: if (mul_last) state <= S_NORM;
        S_NORM: state <= S_FOCAL_MUL;
        S_FOCAL_MUL: if (mul_last) state <= S_FOCAL_SUM;
        S_FOCAL_SUM: begin
          if (cfg.tx_mode == TX_FOCUSED && focal_sum < 0) begin
            state <= S_FOCAL_WAIT;
          end else begin
            state <= S_APERTURE_MUL;
          end
        end
        S_FOCAL_WAIT: if (div_done) state <= S_APERTURE_MUL;
        S_APERTURE_MUL: if (mul_last) state <= S_APERTURE_MUL2;
        S_APERTURE_MUL2: state <= (kind == PROBE_PHASED) ? S_WRITE : S_APERTURE_WAIT;
        S_APERTURE_WAIT: if (div_done) state <= S_WRITE;
        S_WRITE: begin
          state <= (line + 1'b1 == line_count) ? S_IDLE : S_LINE;
        end
        default: state <= S_IDLE;
      endcase
    end
  end

  // datapath of every step
  always_ff @(posedge clk) begin
    case (state)
      S_IDLE: begin
        line_count <= (cfg.lines > 6'(MAX_LINES)) ? (LINE_W + 1)'(MAX_LINES) : (LINE_W + 1)'(cfg.lines);
        line <= '0;
        position <= POS_ACC_W'(cfg.line_pos0);
        steer <= POS_ACC_W'(cfg.steer0);
      end
      S_SCALE_WAIT: scale <= quotient[31:0];
      S_POINT_MUL: begin
        for (int k = 1; k < MULTIPLIERS; k++) product[k] <= PRODUCT_W'(mul_product[k]);
        sound_scaled <= 28'(cfg.sound_mps) * 28'd4000;
      end
      S_POINT_ROUND: begin
        source_x <= round_position(product[1]);
        source_z <= round_position(product[2]);
        center_z <= round_position(product[3]);
        pitch_scaled <= round_position(product[4]);
      end
      S_TX_ANGLE_WAIT: begin
        tx_sine   <= cordic_sine;
        tx_cosine <= cordic_cosine;
      end
      S_HALF_MUL, S_HALF_MUL2: denominator <= 48'(mul_product[0]);
      S_HALF_WAIT: begin
        half_step  <= (quotient > NUM_W'(24'hffffff)) ? 24'hffffff : quotient[23:0];
        entry_step <= ((pitch_scaled >>> 14) + 2 > 255) ? 8'd255 : 8'((pitch_scaled >>> 14) + 2);
      end
      S_BASE: begin
        base_item <= '0;
        base_item.kind <= ITEM_BASE;
        base_item.origin_x <= source_x;
        base_item.origin_z <= source_z;
        base_item.point_x <= cfg.tx_origin_x;
        base_item.scale <= scale;
      end
      S_LINE: begin
        logic signed [POS_ACC_W-1:0] index;
        index = position >>> 8;
        if (index > $signed(POS_ACC_W'(count)) - 2) index = $signed(POS_ACC_W'(count)) - 2;
        if (index < 0) index = '0;
        element  <= 7'(index);
        fraction <= position - (index <<< 8);
      end
      S_READ_FIRST: element <= element + 1'b1;
      S_READ_SECOND: begin
        first_x <= port_x;
        first_z <= port_z;
      end
      S_READ_DONE: begin
        second_x <= port_x;
        second_z <= port_z;
      end
      S_ELEMENT_MUL: begin
        for (int k = 0; k < 4; k++) product[k] <= PRODUCT_W'(mul_product[k]);
      end
      S_ELEMENT_ROUND: begin
        element_x[0] <= round_position(product[0]);
        element_z[0] <= round_position(product[1]);
        element_x[1] <= round_position(product[2]);
        element_z[1] <= round_position(product[3]);
      end
      S_INTERP_MUL, S_FOCAL_MUL: begin
        product[0] <= PRODUCT_W'(mul_product[0]);
        product[1] <= PRODUCT_W'(mul_product[1]);
      end
      S_INTERP: begin
        line_const.origin_x <= element_x[0] + COORD_W'((product[0] + 128) >>> 8);
        line_const.origin_z <= element_z[0] + COORD_W'((product[1] + 128) >>> 8);
      end
      S_ROTATE_WAIT: begin
        line_const.dir_x <= cordic_sine;
        line_const.dir_z <= cordic_cosine;
      end
      S_NORM_MUL: begin
        product[2] <= PRODUCT_W'(mul_product[2]);
        product[3] <= PRODUCT_W'(mul_product[3]);
      end
      S_NORM: line_const.s2 <= S2_W'((product[2] + product[3] + (1 <<< 21)) >>> 22);
      S_FOCAL_SUM: line_const.focal_sample <= '0;
      S_FOCAL_WAIT: begin
        if (quotient > NUM_W'(cfg.samples)) begin
          line_const.focal_sample <= cfg.samples;
        end else begin
          line_const.focal_sample <= depth_t'(quotient);
        end
      end
      S_APERTURE_MUL: begin
        line_const.ap_center_step <= '0;
        if (kind == PROBE_CONVEX) begin
          product[0] <= PRODUCT_W'(mul_product[0]);
          product[1] <= PRODUCT_W'(mul_product[1]);
          line_const.ap_center0 <= 24'(position) <<< 8;
        end else if (kind == PROBE_PHASED) begin
          line_const.ap_center0 <= 24'({1'b0, count} - 1) <<< 15;
        end else begin
          product[0] <= PRODUCT_W'(mul_product[0]);
          product[1] <= PRODUCT_W'(mul_product[1]);
          line_const.ap_center0 <= 24'(position) <<< 8;
        end
      end
      S_APERTURE_WAIT: begin
        if (div_done) begin
          if (kind == PROBE_CONVEX) begin
            logic signed [NUM_W:0] center;
            center = (NUM_W + 1)'(line_const.ap_center0);
            center = (steer < 0) ? center - (NUM_W + 1)'(quotient) : center + (NUM_W + 1)'(quotient);
            if (center > (NUM_W + 1)'(24'sh7fffff)) center = (NUM_W + 1)'(24'sh7fffff);
            if (center < (NUM_W + 1)'(24'sh800000)) center = (NUM_W + 1)'(24'sh800000);
            line_const.ap_center0 <= 24'(center);
          end else begin
            line_const.ap_center_step <= line_const.dir_x < 0 ? -24'(quotient) : 24'(quotient);
          end
        end
      end
      S_WRITE: begin
        line  <= line + 1'b1;
        steer <= steer + POS_ACC_W'(cfg.steer_step);
        if (kind != PROBE_PHASED) begin
          position <= position + POS_ACC_W'(cfg.line_pos_step);
        end
      end
      default: ;
    endcase
  end

  assign focal_sum = product[0] + product[1];

endmodule
