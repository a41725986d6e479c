module hbf_ctl_span_depths
  import hbf_pkg::*;
  import hbf_geom_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // entry constants
    input logic clear,
    input depth_t samples,
    input logic [ELEMENT_COUNT_W-1:0] elements,
    input tx_mode_e tx_mode,

    input logic const_valid,
    input logic [HALF_STEP_W-1:0] line_half,

    input logic   line_write,
    input depth_t line_focal,

    output logic busy,

    // checkpoints in rising order, each once
    input  logic   start,
    input  logic   advance,
    output logic   point_valid,
    output depth_t point,
    output logic   point_last
);

  localparam int unsigned DIV_NUM_W = 32;
  localparam int unsigned DIV_DEN_W = 24;
  localparam int unsigned HEAD_W = DEPTH_W + 1;
  localparam int unsigned REGULAR_STEP = 256;
  localparam int unsigned SHALLOW_POINTS = 32;
  localparam int unsigned SHALLOW_W = $clog2(SHALLOW_POINTS + 1);
  localparam int unsigned FOCAL_W = $clog2(MAX_LINES + 1);
  localparam int unsigned HALF_POINTS = 4;

  // the half-width reaches half an element at n_a and half the array at
  // n_half, both in 2^-24 element
  localparam int unsigned HALF_ELEMENT_SHIFT = APERTURE_STEP_FRAC_W - 1;

  typedef enum logic [1:0] {
    G_IDLE,
    G_PICK,
    G_HOLD
  } state_e;

  // aperture breaks
  logic half_pending;
  logic [1:0] div_done;
  logic [DIV_NUM_W-1:0] quotient_first;
  logic [DIV_NUM_W-1:0] quotient_half;
  logic [DIV_NUM_W-1:0] numerator_first;
  logic [DIV_NUM_W-1:0] numerator_half;
  logic [DIV_DEN_W-1:0] denominator;
  logic half_any;
  logic both_done;

  assign denominator = (line_half != '0) ? DIV_DEN_W'(line_half) : DIV_DEN_W'(1);
  assign numerator_first = (DIV_NUM_W'(1) << HALF_ELEMENT_SHIFT) + DIV_NUM_W'(denominator) - 1'b1;
  assign numerator_half = (DIV_NUM_W'(elements) << HALF_ELEMENT_SHIFT) + DIV_NUM_W'(denominator) -
      1'b1;

  hbf_geom_div #(
      .NUM_W(DIV_NUM_W),
      .DEN_W(DIV_DEN_W)
  ) u_div_first (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (const_valid),
      .numerator  (numerator_first),
      .denominator(denominator),
      .done       (div_done[0]),
      .quotient   (quotient_first)
  );

  hbf_geom_div #(
      .NUM_W(DIV_NUM_W),
      .DEN_W(DIV_DEN_W)
  ) u_div_half (
      .clk        (clk),
      .rst_n      (rst_n),
      .start      (const_valid),
      .numerator  (numerator_half),
      .denominator(denominator),
      .done       (div_done[1]),
      .quotient   (quotient_half)
  );

  assign both_done = &div_done;

  logic [HALF_POINTS-1:0] half_valid;
  depth_t half_depth[HALF_POINTS];

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      half_pending <= 1'b0;
      half_any <= 1'b0;
    end else begin
      if (const_valid) begin
        half_pending <= 1'b1;
        half_any <= line_half != '0;
      end else if (both_done) begin
        half_pending <= 1'b0;
      end
    end
    if (both_done) begin
      half_valid[0] <= half_any && (quotient_first <= DIV_NUM_W'(samples));
      half_valid[1] <= half_any && (quotient_first < DIV_NUM_W'(samples));
      half_valid[2] <= half_any && (quotient_half <= DIV_NUM_W'(samples));
      half_valid[3] <= half_any && (quotient_half < DIV_NUM_W'(samples));
      half_depth[0] <= depth_t'(quotient_first - 1'b1);
      half_depth[1] <= depth_t'(quotient_first);
      half_depth[2] <= depth_t'(quotient_half - 1'b1);
      half_depth[3] <= depth_t'(quotient_half);
    end
  end

  // focal crossings of the lines, kept sorted as the lines are written
  depth_t focal_list[MAX_LINES];
  logic [FOCAL_W-1:0] focal_count;
  logic focal_inside;

  assign focal_inside = (tx_mode == TX_FOCUSED) && (line_focal != '0) && (line_focal < samples);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      focal_count <= '0;
    end else if (clear) begin
      focal_count <= '0;
    end else if (line_write && focal_inside) begin
      focal_count <= focal_count + 1'b1;
    end
    if (line_write && focal_inside) begin
      for (int k = 0; k < MAX_LINES; k++) begin
        if (k == 0 || focal_list[k-1] <= line_focal) begin
          if (focal_list[k] > line_focal || FOCAL_W'(k) >= focal_count) begin
            focal_list[k] <= line_focal;
          end
        end else begin
          focal_list[k] <= focal_list[k-1];
        end
      end
    end
  end

  // heads of the streams
  state_e state;
  logic [HEAD_W-1:0] current;
  logic started;
  logic [HEAD_W-1:0] regular;
  logic last_pending;
  logic [SHALLOW_W-1:0] shallow_index;
  logic [HEAD_W-1:0] shallow;
  logic [HEAD_W-1:0] shallow_step;
  logic [HALF_POINTS-1:0] half_left;
  logic [FOCAL_W-1:0] focal_index;
  logic focal_after;
  logic [HEAD_W-1:0] focal_head;
  logic focal_left;
  logic focal_stale;
  logic [HEAD_W-1:0] last_depth;

  assign last_depth  = HEAD_W'(samples) - 1'b1;
  assign focal_left  = focal_index < focal_count;
  assign focal_head  = HEAD_W'(focal_list[LINE_W'(focal_index)]) - HEAD_W'(!focal_after);
  assign focal_stale = focal_left && started && (focal_head <= current);

  // least head
  logic pick_any;
  logic [HEAD_W-1:0] pick;

  always_comb begin
    pick_any = 1'b0;
    pick = '0;
    if (regular < HEAD_W'(samples)) begin
      pick_any = 1'b1;
      pick = regular;
    end
    if (last_pending && (!pick_any || last_depth < pick)) begin
      pick_any = 1'b1;
      pick = last_depth;
    end
    if (shallow_index <= SHALLOW_W'(SHALLOW_POINTS) && shallow < HEAD_W'(samples) &&
        (!pick_any || shallow < pick)) begin
      pick_any = 1'b1;
      pick = shallow;
    end
    for (int k = 0; k < HALF_POINTS; k++) begin
      if (half_left[k] && (!pick_any || HEAD_W'(half_depth[k]) < pick)) begin
        pick_any = 1'b1;
        pick = HEAD_W'(half_depth[k]);
      end
    end
    if (focal_left && (!pick_any || focal_head < pick)) begin
      pick_any = 1'b1;
      pick = focal_head;
    end
  end

  assign busy = half_pending || both_done;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      state <= G_IDLE;
      point_valid <= 1'b0;
      point_last <= 1'b0;
      point <= '0;
      current <= '0;
      started <= 1'b0;
      regular <= '0;
      last_pending <= 1'b0;
      shallow_index <= '0;
      shallow <= '0;
      shallow_step <= '0;
      half_left <= '0;
      focal_index <= '0;
      focal_after <= 1'b0;
    end else if (clear) begin
      state <= G_IDLE;
      point_valid <= 1'b0;
    end else begin
      case (state)
        G_IDLE: begin
          if (start) begin
            state <= G_PICK;
            point_valid <= 1'b0;
            started <= 1'b0;
            regular <= '0;
            last_pending <= 1'b1;
            shallow_index <= SHALLOW_W'(1);
            shallow <= HEAD_W'(4);
            shallow_step <= HEAD_W'(12);
            half_left <= half_valid;
            focal_index <= '0;
            focal_after <= 1'b0;
          end
        end

        // a focal head at or below the last checkpoint was taken already
        G_PICK: begin
          if (focal_stale) begin
            focal_after <= !focal_after;
            if (focal_after) begin
              focal_index <= focal_index + 1'b1;
            end
          end else begin
            state <= G_HOLD;
            point_valid <= 1'b1;
            point <= depth_t'(pick);
            point_last <= pick == last_depth;
            current <= pick;
            started <= 1'b1;
            if (regular == pick) begin
              regular <= regular + HEAD_W'(REGULAR_STEP);
            end
            if (last_depth == pick) begin
              last_pending <= 1'b0;
            end
            if (shallow == pick) begin
              shallow_index <= shallow_index + 1'b1;
              shallow <= shallow + shallow_step;
              shallow_step <= shallow_step + HEAD_W'(8);
            end
            for (int k = 0; k < HALF_POINTS; k++) begin
              if (HEAD_W'(half_depth[k]) == pick) begin
                half_left[k] <= 1'b0;
              end
            end
            if (focal_left && focal_head == pick) begin
              focal_after <= !focal_after;
              if (focal_after) begin
                focal_index <= focal_index + 1'b1;
              end
            end
          end
        end

        default: begin
          if (advance) begin
            point_valid <= 1'b0;
            state <= point_last ? G_IDLE : G_PICK;
          end
        end
      endcase
    end
  end

endmodule
