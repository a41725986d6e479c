module hbf_ctl_span_rows
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
  import hbf_ctl_span_pkg::*;
#(
    parameter int unsigned SPAN_W = 24
) (
    input logic clk,
    input logic rst_n,

    input tx_mode_e tx_mode,
    input logic signed [COORD_W-1:0] center_z,
    input logic signed [15:0] delay_offset,

    // distances to take the square root of, with their tags
    input logic in_valid,
    input logic [ROOT_IN_W-1:0] operand,
    input span_tag_t in_tag,

    output logic span_valid,
    output logic span_any,
    output logic signed [SPAN_W-1:0] span_value
);

  localparam int unsigned AXIS_W = SPAN_AXIS_W;
  localparam int unsigned ROOT_IN = ROOT_IN_W;
  localparam int unsigned TAG_W = $bits(span_tag_t);
  localparam int unsigned DELAY_SUM_W = 36;
  localparam int unsigned ROW_SHIFT = 14;
  localparam int unsigned OFFSET_SHIFT = 10;

  // 1/64 sample on each side of the window rows, for the lanes' rounding
  localparam int unsigned ROW_GUARD = 1 << 8;
  localparam int unsigned WINDOW_TAPS = 8;

  logic root_valid;
  logic [ROOT_W-1:0] root;
  logic [TAG_W-1:0] root_tag_bits;
  span_tag_t root_tag;

  hbf_geom_sqrt #(
      .IN_W (ROOT_IN),
      .TAG_W(TAG_W)
  ) u_sqrt (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (in_valid),
      .operand  (operand),
      .in_tag   (in_tag),
      .out_valid(root_valid),
      .root     (root),
      .out_tag  (root_tag_bits)
  );

  assign root_tag = span_tag_t'(root_tag_bits);

  // distances of one line
  logic signed [AXIS_W-1:0] root_value;
  logic signed [AXIS_W-1:0] base;
  logic signed [AXIS_W-1:0] distance_low;
  logic signed [AXIS_W-1:0] distance_high;
  logic signed [AXIS_W-1:0] distance_near;
  logic signed [AXIS_W-1:0] convex_near;
  logic signed [AXIS_W-1:0] transmit;
  logic signed [AXIS_W-1:0] receive_max;
  logic signed [AXIS_W-1:0] receive_min;

  assign root_value = AXIS_W'({1'b0, root});
  assign convex_near = root_value + AXIS_W'(center_z);

  always_comb begin
    if (root_tag.direct) begin
      transmit = root_tag.value;
    end else if (tx_mode == TX_DIVERGING) begin
      transmit = root_value - base;
    end else if (root_tag.before_focal) begin
      transmit = base - root_value;
    end else begin
      transmit = base + root_value;
    end
    receive_max = (distance_low > distance_high) ? distance_low : distance_high;
    receive_min = (distance_low < distance_high) ? distance_low : distance_high;
    if (distance_near < receive_min) begin
      receive_min = distance_near;
    end
  end

  logic valid_c1;
  logic last_c1;
  logic empty_c1;
  logic signed [AXIS_W-1:0] transmit_c1;
  logic signed [AXIS_W-1:0] receive_max_c1;
  logic signed [AXIS_W-1:0] receive_min_c1;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_c1 <= 1'b0;
    end else begin
      valid_c1 <= root_valid && (root_tag.kind == POINT_TRANSMIT);
    end
    if (root_valid) begin
      case (root_tag.kind)
        POINT_END_LOW: distance_low <= root_value;
        POINT_END_HIGH: distance_high <= root_value;
        POINT_NEAR: begin
          if (root_tag.direct) begin
            distance_near <= root_tag.value;
          end else begin
            distance_near <= (convex_near < 0) ? '0 : convex_near;
          end
        end
        POINT_BASE: base <= root_value;
        default: ;
      endcase
    end
    last_c1 <= root_tag.last;
    empty_c1 <= root_tag.empty;
    transmit_c1 <= transmit;
    receive_max_c1 <= receive_max;
    receive_min_c1 <= receive_min;
  end

  // window rows of the line
  logic valid_c2;
  logic last_c2;
  logic empty_c2;
  logic signed [DELAY_SUM_W-1:0] offset_high;
  logic signed [DELAY_SUM_W-1:0] offset_low;
  logic signed [SPAN_W-1:0] row_high_c2;
  logic signed [SPAN_W-1:0] row_low_c2;

  // the offset is constant over an entry's walk
  always_ff @(posedge clk) begin
    offset_high <= (DELAY_SUM_W'(delay_offset) <<< OFFSET_SHIFT) + DELAY_SUM_W'(ROW_GUARD);
    offset_low  <= (DELAY_SUM_W'(delay_offset) <<< OFFSET_SHIFT) - DELAY_SUM_W'(ROW_GUARD);
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      valid_c2 <= 1'b0;
    end else begin
      valid_c2 <= valid_c1;
    end
    last_c2 <= last_c1;
    empty_c2 <= empty_c1;
    row_high_c2 <= SPAN_W'((DELAY_SUM_W'(transmit_c1) + DELAY_SUM_W'(receive_max_c1) + offset_high) >>>
                           ROW_SHIFT);
    row_low_c2 <= SPAN_W'((DELAY_SUM_W'(transmit_c1) + DELAY_SUM_W'(receive_min_c1) + offset_low) >>>
                          ROW_SHIFT);
  end

  // span over the lines of one checkpoint
  logic any;
  logic signed [SPAN_W-1:0] row_max;
  logic signed [SPAN_W-1:0] row_min;
  logic next_any;
  logic signed [SPAN_W-1:0] next_max;
  logic signed [SPAN_W-1:0] next_min;

  always_comb begin
    next_any = any;
    next_max = row_max;
    next_min = row_min;
    if (!empty_c2) begin
      next_any = 1'b1;
      if (!any || row_high_c2 > row_max) next_max = row_high_c2;
      if (!any || row_low_c2 < row_min) next_min = row_low_c2;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      any <= 1'b0;
      row_max <= '0;
      row_min <= '0;
      span_valid <= 1'b0;
      span_any <= 1'b0;
      span_value <= '0;
    end else begin
      span_valid <= valid_c2 && last_c2;
      if (valid_c2) begin
        if (last_c2) begin
          any <= 1'b0;
          span_any <= next_any;
          span_value <= next_max - next_min + SPAN_W'(WINDOW_TAPS);
        end else begin
          any <= next_any;
          row_max <= next_max;
          row_min <= next_min;
        end
      end
    end
  end

endmodule
