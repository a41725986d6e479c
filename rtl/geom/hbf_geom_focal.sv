module hbf_geom_focal #(
    localparam int unsigned POS_ACC_W = 24,
    localparam int unsigned PRODUCT_W = 64,
    localparam int unsigned APERTURE_NUM_W = 50,
    localparam int unsigned FOCAL_NUM_W = 72,
    localparam int unsigned DEN_W = 50,
    localparam int unsigned SOUND_SCALED_W = 28
) (
    input  logic                                                          clk,
    input  logic                                                          rst_n,
    input  logic                                                          start,
    input  hbf_pkg::tx_mode_e                                             tx_mode,
    input  hbf_pkg::depth_t                                               samples,
    input  hbf_pkg::probe_kind_e                                          kind,
    input  logic                      [hbf_geom_pkg::ELEMENT_COUNT_W-1:0] count,
    input  logic                      [ hbf_geom_pkg::PROBE_LENGTH_W-1:0] pitch,
    input  logic                      [ hbf_geom_pkg::PROBE_LENGTH_W-1:0] radius,
    input  logic                      [               SOUND_SCALED_W-1:0] sound_scaled,
    input  logic                      [                        DEN_W-1:0] pitch_rate,
    input  logic signed               [        hbf_geom_pkg::COORD_W-1:0] source_x,
    input  logic signed               [        hbf_geom_pkg::COORD_W-1:0] source_z,
    input  logic                                                          hand_valid,
    output logic                                                          hand_take,
    input  logic                      [              hbf_pkg::LINE_W-1:0] hand_line,
    input  logic signed               [                    POS_ACC_W-1:0] hand_position,
    input  logic signed               [                    POS_ACC_W-1:0] hand_steer,
    input  logic signed               [        hbf_geom_pkg::COORD_W-1:0] hand_origin_x,
    input  logic signed               [        hbf_geom_pkg::COORD_W-1:0] hand_origin_z,
    input  logic signed               [          hbf_geom_pkg::DIR_W-1:0] hand_dir_x,
    input  logic signed               [          hbf_geom_pkg::DIR_W-1:0] hand_dir_z,
    input  logic                      [           hbf_geom_pkg::S2_W-1:0] hand_s2,
    input  logic signed               [                    PRODUCT_W-1:0] hand_norm,
    output logic                                                          focal_start,
    output logic                      [                  FOCAL_NUM_W-1:0] focal_numerator,
    output logic                      [                        DEN_W-1:0] focal_denominator,
    input  logic                                                          focal_done,
    input  logic                      [                  FOCAL_NUM_W-1:0] focal_quotient,
    output logic                                                          aperture_start,
    output logic                      [               APERTURE_NUM_W-1:0] aperture_numerator,
    output logic                      [                        DEN_W-1:0] aperture_denominator,
    input  logic                                                          aperture_done,
    input  logic                      [               APERTURE_NUM_W-1:0] aperture_quotient,
    output logic                                                          line_write,
    output logic                      [              hbf_pkg::LINE_W-1:0] line_index,
    output hbf_geom_pkg::line_const_t                                     line_const,
    output logic                      [                hbf_pkg::LINE_W:0] lines_written
);

  import hbf_pkg::*;
  import hbf_geom_pkg::*;

  localparam int unsigned MUL_A_W = 36;
  localparam int unsigned MUL_B_W = 34;
  localparam int unsigned WRITE_GAP = 24;
  localparam int unsigned GAP_W = $clog2(WRITE_GAP + 1);
  localparam logic signed [AP_CENTER_W-1:0] CENTER_MAX = {1'b0, {(AP_CENTER_W - 1) {1'b1}}};
  localparam logic signed [AP_CENTER_W-1:0] CENTER_MIN = {1'b1, {(AP_CENTER_W - 1) {1'b0}}};

  function automatic logic [DEN_W-1:0] magnitude(input logic signed [DIR_W-1:0] value);
    return (value < 0) ? -DEN_W'(value) : DEN_W'(value);
  endfunction

  logic signed [MUL_A_W-1:0] focal_a;
  logic signed [MUL_B_W-1:0] focal_b;
  logic signed [MUL_A_W+MUL_B_W-1:0] focal_product;
  logic signed [PRODUCT_W-1:0] product;
  logic [MUL_A_W+MUL_B_W-PRODUCT_W-1:0] product_high_unused;

  hbf_geom_mul #(
      .A_W(MUL_A_W),
      .B_W(MUL_B_W)
  ) u_focal_mul (
      .clk    (clk),
      .a      (focal_a),
      .b      (focal_b),
      .product(focal_product)
  );

  assign product = PRODUCT_W'(focal_product);
  assign product_high_unused = focal_product[MUL_A_W+MUL_B_W-1:PRODUCT_W];

  typedef enum logic [2:0] {
    F_IDLE,
    F_PRODUCT_Z,
    F_PRODUCT_CENTER,
    F_SUM,
    F_DIVIDE_START,
    F_DIVIDE,
    F_WRITE
  } focal_e;

  focal_e focal_state;
  logic [LINE_W-1:0] focal_line;
  logic signed [POS_ACC_W-1:0] focal_position;
  logic signed [POS_ACC_W-1:0] focal_steer;
  logic signed [POS_ACC_W+8:0] focal_center;
  logic signed [PRODUCT_W-1:0] focal_norm;
  logic signed [PRODUCT_W-1:0] focal_partial;
  logic signed [PRODUCT_W-1:0] focal_sum;
  logic focal_pending;
  logic aperture_pending;
  logic [GAP_W-1:0] write_gap;
  logic focal_left;
  logic aperture_left;

  assign hand_take = (focal_state == F_IDLE) && hand_valid;
  assign focal_start = (focal_state == F_DIVIDE_START) && (tx_mode == TX_FOCUSED) &&
      (focal_sum < 0);
  assign aperture_start = (focal_state == F_DIVIDE_START) && (kind != PROBE_PHASED);
  assign focal_left = focal_pending && !focal_done;
  assign aperture_left = aperture_pending && !aperture_done;
  // line writes stay WRITE_GAP cycles apart, because the checker's copy of
  // this unit starts a 19-cycle division at every write
  assign line_write = (focal_state == F_WRITE) && (write_gap == GAP_W'(WRITE_GAP));
  assign line_index = focal_line;

  // both divisions run on the line unit's dividers, which are free once the
  // event constants are formed
  assign focal_numerator = (FOCAL_NUM_W'(-focal_sum) << FOCAL_SHIFT) +
      FOCAL_NUM_W'(focal_norm) - 1'b1;
  assign focal_denominator = DEN_W'(focal_norm);
  assign aperture_numerator = APERTURE_NUM_W'(product);
  assign aperture_denominator = (kind == PROBE_CONVEX) ? DEN_W'(pitch) : pitch_rate;

  // one product per cycle: the two terms of the focal sum, then the
  // aperture numerator
  always_comb begin
    focal_a = '0;
    focal_b = '0;
    if (hand_take) begin
      focal_a = MUL_A_W'(hand_origin_x) - MUL_A_W'(source_x);
      focal_b = MUL_B_W'(hand_dir_x);
    end else begin
      case (focal_state)
        F_PRODUCT_Z: begin
          focal_a = MUL_A_W'(line_const.origin_z) - MUL_A_W'(source_z);
          focal_b = MUL_B_W'(line_const.dir_z);
        end
        F_PRODUCT_CENTER: begin
          if (kind == PROBE_CONVEX) begin
            focal_a = MUL_A_W'(magnitude(DIR_W'(focal_steer)) << (CENTER_FRAC_W - STEER_FRAC_W));
            focal_b = MUL_B_W'({1'b0, radius});
          end else begin
            focal_a = MUL_A_W'({1'b0, sound_scaled});
            focal_b = MUL_B_W'(magnitude(line_const.dir_x));
          end
        end
        default: ;
      endcase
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
          F_IDLE: if (hand_take) focal_state <= F_PRODUCT_Z;
          F_PRODUCT_Z: focal_state <= F_PRODUCT_CENTER;
          F_PRODUCT_CENTER: focal_state <= F_SUM;
          F_SUM: focal_state <= F_DIVIDE_START;
          F_DIVIDE_START: begin
            focal_state <= (focal_start || aperture_start) ? F_DIVIDE : F_WRITE;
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
    if (focal_state == F_PRODUCT_CENTER) begin
      focal_partial <= product;
      line_const.ap_center_step <= '0;
      if (kind == PROBE_PHASED) begin
        line_const.ap_center0 <= AP_CENTER_W'({1'b0, count} - 1) <<< (CENTER_FRAC_W - 1);
      end else begin
        logic signed [POS_ACC_W+8:0] center;
        center = (POS_ACC_W + 9)'(focal_position) <<< (CENTER_FRAC_W - POS_FRAC_W);
        focal_center <= center;
        if (center > (POS_ACC_W + 9)'(CENTER_MAX)) center = (POS_ACC_W + 9)'(CENTER_MAX);
        if (center < (POS_ACC_W + 9)'(CENTER_MIN)) center = (POS_ACC_W + 9)'(CENTER_MIN);
        line_const.ap_center0 <= AP_CENTER_W'(center);
      end
    end
    if (focal_state == F_SUM) begin
      focal_sum <= focal_partial + product;
    end
    if (focal_state == F_DIVIDE_START) begin
      line_const.focal_sample <= '0;
    end
    if (focal_done && focal_pending) begin
      if (focal_quotient > FOCAL_NUM_W'(samples)) begin
        line_const.focal_sample <= samples;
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
        if (center > (FOCAL_NUM_W + 1)'(CENTER_MAX)) center = (FOCAL_NUM_W + 1)'(CENTER_MAX);
        if (center < (FOCAL_NUM_W + 1)'(CENTER_MIN)) center = (FOCAL_NUM_W + 1)'(CENTER_MIN);
        line_const.ap_center0 <= AP_CENTER_W'(center);
      end else begin
        line_const.ap_center_step <= line_const.dir_x < 0 ? -AP_CENTER_W'(aperture_quotient) :
            AP_CENTER_W'(aperture_quotient);
      end
    end
  end

endmodule
