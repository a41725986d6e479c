module hbf_dly_track (
    input  logic                                    clk,
    input  logic                                    load,
    input  logic signed [hbf_geom_pkg::RESID_W-1:0] resid_in,
    input  logic signed [ hbf_geom_pkg::DIFF_W-1:0] diff1_in,
    input  logic        [ hbf_geom_pkg::DIST_W-1:0] distance_in,
    input  logic signed [ hbf_geom_pkg::PROJ_W-1:0] proj_in,
    input  logic signed [hbf_geom_pkg::PSTEP_W-1:0] proj_step_in,
    input  logic signed [hbf_geom_pkg::DIFF2_W-1:0] diff2,
    output logic signed [hbf_geom_pkg::RESID_W-1:0] resid_out,
    output logic signed [ hbf_geom_pkg::DIFF_W-1:0] diff1_out,
    output logic        [ hbf_geom_pkg::DIST_W-1:0] distance_out,
    output logic signed [ hbf_geom_pkg::PROJ_W-1:0] proj_out,
    output logic signed [hbf_geom_pkg::PSTEP_W-1:0] proj_step_out
);

  import hbf_geom_pkg::*;

  localparam int unsigned SUM_W = 48;
  localparam int unsigned REM_W = SUM_W - SQUARE_SHIFT;
  localparam int unsigned CAND_W = DIST_W + 1;
  localparam int unsigned STAGES = SEARCH_STEPS / 2;
  localparam int unsigned SEARCH_BASE = 2 ** (SEARCH_STEPS - 1);
  localparam int unsigned OFFSET_LOW = SEARCH_BASE * SEARCH_BASE + SEARCH_BASE;

  typedef struct packed {
    logic hold;
    logic signed [REM_W-1:0] remainder;
    logic [SQUARE_SHIFT-1:0] low;
    logic signed [CAND_W-1:0] candidate;
    logic [CAND_W+1:0] term;
    logic signed [DIFF_W-1:0] diff1;
    logic signed [PROJ_W-1:0] proj;
    logic signed [PSTEP_W-1:0] proj_step;
  } search_t;

  search_t stage[STAGES];
  search_t stage_next[STAGES];

  // Two binary-search steps, trying the candidate 2^j and then 2^(j-1)
  // higher. The term 2 c + 2^j - 1 arrives precomputed, and the second step's
  // remainder is formed for both outcomes of the first beside it, so a pair
  // costs one three-input subtract and a select, not two dependent subtracts.
  // The next term of each of the four outcomes is a constant away from the
  // term, so it is formed beside them too.
  function automatic search_t step_pair(input search_t s, input int unsigned j);
    int half;
    int up;
    int down;
    logic signed [REM_W-1:0] term_high;
    logic signed [REM_W-1:0] term_low;
    logic signed [REM_W-1:0] remainder_first;
    logic signed [REM_W-1:0] remainder_taken;
    logic signed [REM_W-1:0] remainder_passed;
    logic signed [CAND_W-1:0] trial_first;
    logic signed [CAND_W-1:0] trial_taken;
    logic signed [CAND_W-1:0] trial_passed;
    logic [CAND_W+1:0] term_after[4];
    logic first;
    logic second;
    search_t result;

    // steps of the second candidate and of the term after it
    half = 1 << (j - 1);
    up = 2 * half - half / 2;
    down = half / 2;

    // every outcome from the same operands
    term_high = REM_W'($signed(s.term)) <<< j;
    term_low = REM_W'($signed(s.term)) <<< (j - 1);
    trial_first = s.candidate + CAND_W'(2 * half);
    trial_taken = s.candidate + CAND_W'(3 * half);
    trial_passed = s.candidate + CAND_W'(half);
    remainder_first = s.remainder - term_high;
    remainder_taken = s.remainder - term_high - term_low - REM_W'(3 * half * half);
    remainder_passed = s.remainder - term_low + REM_W'(half * half);
    term_after[0] = s.term - (CAND_W + 2)'(half + down);
    term_after[1] = s.term + (CAND_W + 2)'(up - half);
    term_after[2] = s.term + (CAND_W + 2)'(3 * half - down);
    term_after[3] = s.term + (CAND_W + 2)'(3 * half + up);

    // first step, then the second on the chosen branch
    first = !s.hold && (trial_first <= 0 || remainder_first >= 0);
    if (first) begin
      second = !s.hold && (trial_taken <= 0 || remainder_taken >= 0);
    end else begin
      second = !s.hold && (trial_passed <= 0 || remainder_passed >= 0);
    end

    result = s;
    result.term = term_after[{first, second}];
    if (first && second) begin
      result.candidate = trial_taken;
      result.remainder = remainder_taken;
    end else if (first) begin
      result.candidate = trial_first;
      result.remainder = remainder_first;
    end else if (second) begin
      result.candidate = trial_passed;
      result.remainder = remainder_passed;
    end
    return result;
  endfunction

  // update: D2 += g, g += diff2, and the residual against the lowest candidate
  always_comb begin
    logic signed [SUM_W-1:0] sum;
    logic signed [SUM_W-1:0] offset;
    offset = (SUM_W'($signed({1'b0, distance_in})) * (2 * SEARCH_BASE) - SUM_W'(OFFSET_LOW)) <<<
        SQUARE_SHIFT;
    if (load) begin
      sum = SUM_W'(resid_in);
      stage_next[0].candidate = CAND_W'({1'b0, distance_in});
      stage_next[0].diff1 = diff1_in;
      stage_next[0].proj = proj_in;
    end else begin
      sum = SUM_W'(resid_in) + SUM_W'(diff1_in) + offset;
      stage_next[0].candidate = CAND_W'({1'b0, distance_in}) - CAND_W'(SEARCH_BASE);
      stage_next[0].diff1 = diff1_in + DIFF_W'(diff2);
      stage_next[0].proj = proj_in + PROJ_W'(proj_step_in);
    end
    stage_next[0].hold = load;
    stage_next[0].term = {1'b0, distance_in, 1'b0} - (CAND_W + 2)'(SEARCH_BASE + 1);
    stage_next[0].remainder = sum[SUM_W-1:SQUARE_SHIFT];
    stage_next[0].low = sum[SQUARE_SHIFT-1:0];
    stage_next[0].proj_step = proj_step_in;
  end

  // search steps, two per stage, the highest first
  for (genvar s = 1; s < STAGES; s++) begin : g_stage
    assign stage_next[s] = step_pair(stage[s-1], SEARCH_STEPS + 1 - 2 * s);
  end

  always_ff @(posedge clk) begin
    stage <= stage_next;
  end

  // last two steps and the new state
  search_t last;
  logic [CAND_W+2:0] last_unused;

  assign last = step_pair(stage[STAGES-1], 1);
  assign last_unused = {last.hold, last.term};

  always_ff @(posedge clk) begin
    resid_out <= RESID_W'({last.remainder, last.low});
    distance_out <= last.candidate[DIST_W-1:0];
    diff1_out <= last.diff1;
    proj_out <= last.proj;
    proj_step_out <= last.proj_step;
  end

endmodule
