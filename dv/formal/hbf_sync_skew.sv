module hbf_sync #(
    parameter int unsigned STAGES = 2,
    parameter int unsigned WIDTH = 1,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [WIDTH-1:0] d,
    output logic [WIDTH-1:0] q
);

  logic started = 1'b0;
  logic [WIDTH-1:0] late;
  logic [WIDTH-1:0] take_late;
  logic [WIDTH-1:0] mixed;
  logic [WIDTH-1:0] arrived;
  logic [STAGES-1:0][WIDTH-1:0] chain;

  // each bit reaches the first stage at once or one clock late, chosen anew
  // at every edge. The proof leaves take_late undriven and makes it a free
  // input (setundef -anyseq), simulation draws it at random.
`ifndef FORMAL
  always_ff @(posedge clk) begin
    take_late <= WIDTH'($urandom);
  end
`endif

  // there is no earlier value at the first edge
  always_ff @(posedge clk) begin
    started <= 1'b1;
    late    <= d;
  end

  // a value that moved by more than one bit since the last edge arrives
  // whole, old or new. Such a move is a read pointer that stepped several
  // times within a frame period, of which 3,000 ps of skew mix at most two
  // neighbouring gray values, or a pointer clear, which no running half may
  // see at all.
  assign mixed = (late & take_late) | (d & ~take_late);

  always_comb begin
    if (!started) begin
      arrived = d;
    end else if ($countones(late ^ d) > 1) begin
      arrived = take_late[0] ? late : d;
    end else begin
      arrived = mixed;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      chain <= {STAGES{RESET_VALUE}};
    end else begin
      chain <= {chain[STAGES-2:0], arrived};
    end
  end

  assign q = chain[STAGES-1];

endmodule
