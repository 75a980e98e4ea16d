// Lowest (or, with FROM_TOP, highest) set bit of a column vector. The search
// runs over groups of eight columns: the first nonempty group is found, its
// eight bits are selected, and the bit is found inside them, which keeps the
// logic a few gates deep for 144 columns.
module fr_bira_low (
    bits,
    any,
    index,
    word,
    beyond
);

  parameter WIDTH = 144;
  parameter INDEX_W = 8;
  parameter FROM_TOP = 0;

  localparam GROUP_W = 8;
  localparam GROUP_BITS = 3;
  localparam GROUPS = (WIDTH + GROUP_W - 1) / GROUP_W;
  localparam GROUP_IDX_W = (GROUPS > 1) ? $clog2(GROUPS) : 1;
  localparam FULL_W = GROUP_IDX_W + GROUP_BITS;

  input wire [WIDTH-1:0] bits;
  output wire any;
  output wire [INDEX_W-1:0] index;

  // the group that holds the bit, and every nonempty group before it in the
  // search order
  output reg [GROUP_W-1:0] word;
  output reg [GROUPS-1:0] beyond;

  reg [GROUPS*GROUP_W-1:0] padded;
  reg [GROUPS-1:0] group_any;
  reg [GROUPS-1:0] first;
  reg [GROUP_BITS-1:0] bit_index;
  reg [GROUP_IDX_W-1:0] group_index;

  always @(*) begin : c_search
    integer g;
    integer b;
    padded = {GROUPS * GROUP_W{1'b0}};
    padded[WIDTH-1:0] = bits;
    for (g = 0; g < GROUPS; g = g + 1) group_any[g] = |padded[g*GROUP_W+:GROUP_W];

    // nonempty groups ahead in the search order
    for (g = 0; g < GROUPS; g = g + 1) begin
      beyond[g] = 1'b0;
      for (b = 0; b < GROUPS; b = b + 1) begin
        if ((FROM_TOP == 0) ? (b < g) : (b > g)) beyond[g] = beyond[g] | group_any[b];
      end
    end
    first = group_any & ~beyond;

    word = {GROUP_W{1'b0}};
    group_index = {GROUP_IDX_W{1'b0}};
    for (g = 0; g < GROUPS; g = g + 1) begin
      word = word | ({GROUP_W{first[g]}} & padded[g*GROUP_W+:GROUP_W]);
      group_index = group_index | ({GROUP_IDX_W{first[g]}} & g[GROUP_IDX_W-1:0]);
    end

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
  assign any = |group_any;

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
