module hbf_ctl_figures
  import hbf_pkg::*;
  import hbf_ctl_pkg::*;
#(
    parameter int unsigned RATE_LIMIT_KHZ = 40984,

    localparam int unsigned SCHEDULE_W = hbf_ctl_span_pkg::SPAN_SCHEDULE_W
) (
    input logic clk,
    input logic rst_n,

    // one entry of the walk
    input logic in_valid,
    input logic [ENTRY_W-1:0] in_entry,
    input logic signed [SCHEDULE_W-1:0] in_start,
    input logic signed [SCHEDULE_W-1:0] in_end,
    input logic [SCHEDULE_W-1:0] in_behind,
    input logic [5:0] in_lines,
    input logic [FS_KHZ_W-1:0] in_fs,
    input logic [hbf_geom_pkg::ENTRY_STEP_W-1:0] in_entry_step,

    output logic busy,
    output logic we,
    output logic [ENTRY_W-1:0] waddr,
    output figure_t wdata
);

  localparam int unsigned WORK_W = 48;
  localparam int unsigned DIVISOR_W = 16;
  localparam int unsigned COUNT_W = $clog2(WORK_W + 1);
  localparam int unsigned KHZ_W = $clog2(CORE_KHZ + 1);
  localparam int unsigned ROW_SHIFT = 14;
  localparam int unsigned CHANGE_PERIODS = 16;
  localparam int unsigned LEAVE_ROWS = 17;
  localparam int unsigned REACH_ROWS = LEAVE_ROWS + 4;
  localparam int unsigned LAG_ROWS = 33;
  localparam int unsigned PREP_BASE = 212;
  localparam int unsigned PREP_PER_LINE = 71;
  localparam int unsigned ROWS_W = 16;
  localparam logic [WORK_W-1:0] CHANGE_CYCLES = WORK_W'(CHANGE_PERIODS * CORE_KHZ);
  localparam logic [FIGURE_W-1:0] FIGURE_LIMIT = '1;

  typedef enum logic [3:0] {
    F_IDLE,
    F_LEAVE,
    F_ENGINE_MUL,
    F_ENGINE_DIV,
    F_LAG,
    F_HEADROOM_MUL,
    F_HEADROOM_DIV,
    F_CHANGE,
    F_WRITE
  } step_e;

  step_e step;
  logic [COUNT_W-1:0] count;

  // shared shift-subtract divider and shift-add multiplier
  logic [WORK_W-1:0] work;
  logic [WORK_W-1:0] quotient;
  logic [DIVISOR_W-1:0] remainder;
  logic [DIVISOR_W-1:0] divisor;
  logic [DIVISOR_W:0] partial;
  logic [WORK_W-1:0] product;
  logic [KHZ_W-1:0] factor;
  logic round_up;

  assign partial = {remainder, work[WORK_W-1]};
  assign round_up = remainder != '0;

  // entry inputs
  logic [ENTRY_W-1:0] entry;
  logic [WORK_W-1:0] behind_rows;
  logic [FS_KHZ_W-1:0] fs_khz;
  logic [hbf_geom_pkg::ENTRY_STEP_W-1:0] entry_step;
  logic [PREP_W-1:0] prep;
  logic signed [ROWS_W:0] headroom_rows;

  // rows of the schedule, rounded up and saturated
  function automatic logic [WORK_W-1:0] ceil_rows(input logic signed [SCHEDULE_W:0] value);
    logic signed [SCHEDULE_W:0] rows;
    if (value <= 0) return '0;
    rows = (value + (SCHEDULE_W + 1)'((1 << ROW_SHIFT) - 1)) >>> ROW_SHIFT;
    if (rows >= (SCHEDULE_W + 1)'(1) <<< WORK_W) return '1;
    return WORK_W'(rows);
  endfunction

  function automatic logic [FIGURE_W-1:0] saturate(input logic [WORK_W-1:0] value);
    return (value > WORK_W'(FIGURE_LIMIT)) ? FIGURE_LIMIT : value[FIGURE_W-1:0];
  endfunction

  assign headroom_rows = (ROWS_W + 1)'(RING_DEPTH) - (ROWS_W + 1)'(LAG_ROWS) -
      (ROWS_W + 1)'(entry_step) - ((quotient > WORK_W'(RING_DEPTH)) ? (ROWS_W + 1)'(RING_DEPTH) :
      (ROWS_W + 1)'(quotient)) - (ROWS_W + 1)'(round_up);

  // A step runs count iterations and then spends one cycle loading the
  // operands of the next step from its result.
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      step <= F_IDLE;
      count <= '0;
      we <= 1'b0;
    end else begin
      we <= 1'b0;
      if (step == F_IDLE) begin
        if (in_valid) begin
          step  <= F_LEAVE;
          count <= COUNT_W'(WORK_W);
        end
      end else if (step == F_WRITE) begin
        we   <= 1'b1;
        step <= F_IDLE;
      end else if (count != '0) begin
        count <= count - 1'b1;
      end else begin
        case (step)
          F_LEAVE: begin
            step  <= F_ENGINE_MUL;
            count <= COUNT_W'(KHZ_W);
          end
          F_ENGINE_MUL: begin
            step  <= F_ENGINE_DIV;
            count <= COUNT_W'(WORK_W);
          end
          F_ENGINE_DIV: begin
            step  <= F_LAG;
            count <= COUNT_W'(WORK_W);
          end
          F_LAG: begin
            step  <= F_HEADROOM_MUL;
            count <= COUNT_W'(KHZ_W);
          end
          F_HEADROOM_MUL: begin
            step  <= F_HEADROOM_DIV;
            count <= COUNT_W'(WORK_W);
          end
          F_HEADROOM_DIV: begin
            step  <= F_CHANGE;
            count <= COUNT_W'(WORK_W);
          end
          default: step <= F_WRITE;
        endcase
      end
    end
  end

  always_ff @(posedge clk) begin
    if (step == F_IDLE) begin
      if (in_valid) begin
        entry <= in_entry;
        behind_rows <= ceil_rows($signed({1'b0, in_behind}));
        fs_khz <= in_fs;
        entry_step <= in_entry_step;
        prep <= PREP_W'(PREP_BASE) + PREP_W'(PREP_PER_LINE) * PREP_W'(in_lines);
        work <= ceil_rows((SCHEDULE_W + 1)'(in_end) - (SCHEDULE_W + 1)'(in_start));
        divisor <= DIVISOR_W'(RATE_LIMIT_KHZ);
        quotient <= '0;
        remainder <= '0;
      end
    end else if (count != '0) begin
      if (step == F_ENGINE_MUL || step == F_HEADROOM_MUL) begin
        if (factor[0]) product <= product + work;
        work   <= work << 1;
        factor <= factor >> 1;
      end else begin
        work <= work << 1;
        if (partial >= {1'b0, divisor}) begin
          remainder <= DIVISOR_W'(partial - {1'b0, divisor});
          quotient  <= {quotient[WORK_W-2:0], 1'b1};
        end else begin
          remainder <= partial[DIVISOR_W-1:0];
          quotient  <= {quotient[WORK_W-2:0], 1'b0};
        end
      end
    end else begin
      case (step)
        F_LEAVE: begin
          // an engine time this long saturates anyway, and the clamp keeps
          // the product inside the work register
          work <= (quotient >= WORK_W'(FIGURE_LIMIT)) ? WORK_W'(FIGURE_LIMIT) :
              WORK_W'(LEAVE_ROWS + CHANGE_PERIODS) + quotient + WORK_W'(round_up);
          wdata.reach <= (quotient >= WORK_W'(REACH_NONE - REACH_ROWS)) ? REACH_NONE :
              REACH_W'(REACH_ROWS) + REACH_W'(quotient) + REACH_W'(round_up);
          product <= '0;
          factor <= KHZ_W'(CORE_KHZ);
        end
        F_ENGINE_MUL, F_HEADROOM_MUL: begin
          work <= product;
          divisor <= fs_khz;
          quotient <= '0;
          remainder <= '0;
        end
        F_ENGINE_DIV: begin
          wdata.engine <= saturate(quotient + WORK_W'(round_up));
          work <= behind_rows;
          divisor <= DIVISOR_W'(RATE_LIMIT_KHZ);
          quotient <= '0;
          remainder <= '0;
        end
        F_LAG: begin
          work <= (headroom_rows < 0) ? '0 : WORK_W'(headroom_rows);
          product <= '0;
          factor <= KHZ_W'(CORE_KHZ);
        end
        F_HEADROOM_DIV: begin
          wdata.headroom <= saturate(quotient);
          work <= CHANGE_CYCLES;
          divisor <= fs_khz;
          quotient <= '0;
          remainder <= '0;
        end
        F_CHANGE: begin
          wdata.change <= CHANGE_W'(quotient + WORK_W'(round_up));
          wdata.prep <= prep;
        end
        default: ;
      endcase
    end
  end

  assign busy  = step != F_IDLE;
  assign waddr = entry;

endmodule
