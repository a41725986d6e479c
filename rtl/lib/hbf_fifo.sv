module hbf_fifo #(
    parameter  int unsigned DEPTH = 32,
    parameter  int unsigned WIDTH = 64,
    localparam int unsigned PTR_W = $clog2(DEPTH)
) (
    input logic clk,
    input logic rst_n,

    input logic push,
    input logic [WIDTH-1:0] push_data,

    input logic pop,
    output logic [PTR_W:0] count,
    output logic [WIDTH-1:0] head
);

  logic [WIDTH-1:0] mem[DEPTH];
  logic [PTR_W-1:0] write_ptr;
  logic [PTR_W-1:0] read_ptr;

  always_ff @(posedge clk) begin
    if (push) begin
      mem[write_ptr] <= push_data;
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      write_ptr <= '0;
      read_ptr <= '0;
      count <= '0;
    end else begin
      if (push) begin
        write_ptr <= write_ptr + 1'b1;
      end
      if (pop) begin
        read_ptr <= read_ptr + 1'b1;
      end
      count <= count + (PTR_W + 1)'(push) - (PTR_W + 1)'(pop);
    end
  end

  assign head = mem[read_ptr];

endmodule
