// Saturating bit count (0, 1, 2, 3 or more) as a balanced tree
module fr_bira_cnt (
    bits,
    count
);

  parameter WIDTH = 146;

  localparam LEVELS = (WIDTH <= 1) ? 1 : $clog2(WIDTH);
  localparam LEAVES = 1 << LEVELS;

  input wire [WIDTH-1:0] bits;
  output reg [1:0] count;

  reg [2*LEAVES-1:0] node;
  reg [2:0] sum;

  // Each pass halves the node list in place; node i reads 2i and 2i+1 before
  // anything at or above them is overwritten.
  always @(*) begin : c_node
    integer level;
    integer i;
    node = {2 * LEAVES{1'b0}};
    for (i = 0; i < WIDTH; i = i + 1) node[2*i] = bits[i];
    for (level = 0; level < LEVELS; level = level + 1) begin
      for (i = 0; i < (LEAVES >> (level + 1)); i = i + 1) begin
        sum = {1'b0, node[4*i+:2]} + {1'b0, node[4*i+2+:2]};
        node[2*i+:2] = {sum[2] | sum[1], sum[2] | sum[0]};
      end
    end
    count = node[1:0];
  end

endmodule
