module hbf_geom_sqrt #(
    parameter  int unsigned IN_W   = 60,
    parameter  int unsigned TAG_W  = 8,
    localparam int unsigned ROOT_W = IN_W / 2
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  logic [  IN_W-1:0] operand,
    input  logic [ TAG_W-1:0] in_tag,
    output logic              out_valid,
    output logic [ROOT_W-1:0] root,
    output logic [ TAG_W-1:0] out_tag
);

  typedef struct packed {
    logic [IN_W-1:0]   rest;
    logic [ROOT_W+1:0] remainder;
    logic [ROOT_W-1:0] root;
    logic [TAG_W-1:0]  tag;
  } digit_t;

  digit_t stage[ROOT_W+1];
  logic   valid[ROOT_W+1];

  always_comb begin
    stage[0].rest = operand;
    stage[0].remainder = '0;
    stage[0].root = '0;
    stage[0].tag = in_tag;
    valid[0] = in_valid;
  end

  // one result bit per stage, two operand bits consumed
  for (genvar i = 0; i < ROOT_W; i++) begin : g_digit
    logic [ROOT_W+3:0] partial;
    logic [ROOT_W+3:0] trial;

    assign partial = {stage[i].remainder, stage[i].rest[IN_W-1-:2]};
    assign trial   = {2'b00, stage[i].root, 2'b01};

    always_ff @(posedge clk) begin
      if (!rst_n) begin
        valid[i+1] <= 1'b0;
      end else begin
        valid[i+1] <= valid[i];
      end
      stage[i+1].rest <= stage[i].rest << 2;
      stage[i+1].tag  <= stage[i].tag;
      if (partial >= trial) begin
        stage[i+1].remainder <= (ROOT_W + 2)'(partial - trial);
        stage[i+1].root <= {stage[i].root[ROOT_W-2:0], 1'b1};
      end else begin
        stage[i+1].remainder <= partial[ROOT_W+1:0];
        stage[i+1].root <= {stage[i].root[ROOT_W-2:0], 1'b0};
      end
    end
  end

  assign out_valid = valid[ROOT_W];
  assign root = stage[ROOT_W].root;
  assign out_tag = stage[ROOT_W].tag;

endmodule
