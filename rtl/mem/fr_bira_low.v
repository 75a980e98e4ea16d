// Lowest (or, with FROM_TOP, highest) set bit of a column vector. The columns
// are taken in groups of eight, and a binary tree over the groups passes up
// the first nonempty group's bits and number, so the depth grows with the log
// of the group count. The bit is then found inside the selected group.
module fr_bira_low (
    bits,
    any,
    index,
    word
);

  parameter WIDTH = 144;
  parameter INDEX_W = 8;
  parameter FROM_TOP = 0;

  localparam GROUP_W = 8;
  localparam GROUP_BITS = 3;
  localparam GROUPS = (WIDTH + GROUP_W - 1) / GROUP_W;
  localparam GROUP_IDX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam FULL_W = GROUP_IDX_W + GROUP_BITS;
  localparam LEVELS = (GROUPS > 1) ? $clog2(GROUPS) : 0;
  localparam LEAVES = 1 << LEVELS;

  input wire [WIDTH-1:0] bits;
  output wire any;
  output wire [INDEX_W-1:0] index;

  // the group that holds the bit
  output reg [GROUP_W-1:0] word;

  // Tree nodes in heap order: node 1 is the root, the children of node n are
  // 2n and 2n + 1, and leaf p sits at LEAVES + p in search order.
  reg [GROUPS*GROUP_W-1:0] padded;
  reg [2*LEAVES-1:0] node_any;
  reg [2*LEAVES*GROUP_W-1:0] node_word;
  reg [2*LEAVES*GROUP_IDX_W-1:0] node_group;
  reg [GROUP_BITS-1:0] bit_index;
  reg [GROUP_IDX_W-1:0] group_index;

  always @(*) begin : c_search
    integer p;
    integer g;
    integer n;
    integer b;
    padded = {GROUPS * GROUP_W{1'b0}};
    padded[WIDTH-1:0] = bits;

    // leaves
    node_any = {2 * LEAVES{1'b0}};
    node_word = {2 * LEAVES * GROUP_W{1'b0}};
    node_group = {2 * LEAVES * GROUP_IDX_W{1'b0}};
    for (p = 0; p < GROUPS; p = p + 1) begin
      g = (FROM_TOP == 0) ? p : GROUPS - 1 - p;
      node_any[LEAVES+p] = |padded[g*GROUP_W+:GROUP_W];
      node_word[(LEAVES+p)*GROUP_W+:GROUP_W] = padded[g*GROUP_W+:GROUP_W];
      node_group[(LEAVES+p)*GROUP_IDX_W+:GROUP_IDX_W] = g[GROUP_IDX_W-1:0];
    end

    // the earlier child wins when it holds a bit
    for (n = LEAVES - 1; n >= 1; n = n - 1) begin
      node_any[n] = node_any[2*n] | node_any[2*n+1];
      node_word[n*GROUP_W+:GROUP_W] = node_any[2*n] ? node_word[2*n*GROUP_W+:GROUP_W] :
          node_word[(2*n+1)*GROUP_W+:GROUP_W];
      node_group[n*GROUP_IDX_W+:GROUP_IDX_W] = node_any[2*n] ?
          node_group[2*n*GROUP_IDX_W+:GROUP_IDX_W] : node_group[(2*n+1)*GROUP_IDX_W+:GROUP_IDX_W];
    end
    word = node_word[GROUP_W+:GROUP_W];
    group_index = node_group[GROUP_IDX_W+:GROUP_IDX_W];

    // bit inside the group, searched in the same direction
    bit_index = {GROUP_BITS{1'b0}};
    if (FROM_TOP == 0) begin
      for (b = GROUP_W - 1; b >= 0; b = b - 1) if (word[b]) bit_index = b[GROUP_BITS-1:0];
    end else begin
      for (b = 0; b < GROUP_W; b = b + 1) if (word[b]) bit_index = b[GROUP_BITS-1:0];
    end
  end

  wire [FULL_W-1:0] full_index;
  assign full_index = {group_index, bit_index};
  assign any = node_any[1];

  // The index is below WIDTH, so the high bits that a narrow vector drops are zero.
  generate
    if (INDEX_W > FULL_W) begin : g_wide
      assign index = {{(INDEX_W - FULL_W) {1'b0}}, full_index};
    end else if (INDEX_W == FULL_W) begin : g_exact
      assign index = full_index;
    end else begin : g_narrow
      wire [FULL_W-INDEX_W-1:0] unused_high;
      assign unused_high = full_index[FULL_W-1:INDEX_W];
      assign index = full_index[INDEX_W-1:0];
    end
  endgenerate

endmodule
