// Input stage of a BIRA engine. A fail record loses the columns that new
// spare columns already cover and is registered with its lowest and highest
// column and its column count (0 to 3, saturated), so that the table can merge
// it by index in the next cycle. The count comes from the number of nonempty
// groups of eight and the two end groups of the column search: with two
// groups a third column shares a group with one of the ends.
module fr_bira_rec (
    clk,
    rst_n,
    in_valid,
    in_row,
    in_bits,
    in_hit,
    skip_mask,
    rec_valid,
    rec_row,
    rec_bits,
    rec_hit,
    rec_lo,
    rec_hi,
    rec_cnt
);

  parameter COLS = 144;
  parameter COL_W = 8;
  parameter ROW_W = 11;

  localparam GROUP_W = 8;
  localparam GROUPS = (COLS + GROUP_W - 1) / GROUP_W;

  input wire clk;
  input wire rst_n;

  input wire in_valid;
  input wire [ROW_W-1:0] in_row;
  input wire [COLS-1:0] in_bits;
  input wire [1:0] in_hit;
  input wire [COLS-1:0] skip_mask;

  output reg rec_valid;
  output reg [ROW_W-1:0] rec_row;
  output reg [COLS-1:0] rec_bits;
  output reg [1:0] rec_hit;
  output reg [COL_W-1:0] rec_lo;
  output reg [COL_W-1:0] rec_hi;
  output reg [1:0] rec_cnt;

  wire [COLS-1:0] cols;
  assign cols = in_bits & ~skip_mask;

  // both ends
  wire lo_any;
  wire hi_any;
  wire [COL_W-1:0] lo_index;
  wire [COL_W-1:0] hi_index;
  wire [GROUP_W-1:0] lo_word;
  wire [GROUP_W-1:0] hi_word;

  fr_bira_low #(
      .WIDTH   (COLS),
      .INDEX_W (COL_W),
      .FROM_TOP(0)
  ) u_lo (
      .bits (cols),
      .any  (lo_any),
      .index(lo_index),
      .word (lo_word)
  );

  fr_bira_low #(
      .WIDTH   (COLS),
      .INDEX_W (COL_W),
      .FROM_TOP(1)
  ) u_hi (
      .bits (cols),
      .any  (hi_any),
      .index(hi_index),
      .word (hi_word)
  );

  // column count from the end groups and the number of groups
  reg [GROUPS*GROUP_W-1:0] padded;
  reg [GROUPS-1:0] group_any;

  always @(*) begin : c_groups
    integer g;
    padded = {GROUPS * GROUP_W{1'b0}};
    padded[COLS-1:0] = cols;
    for (g = 0; g < GROUPS; g = g + 1) group_any[g] = |padded[g*GROUP_W+:GROUP_W];
  end

  wire [1:0] group_cnt;
  wire [1:0] lo_word_cnt;
  wire [1:0] hi_word_cnt;

  fr_bira_cnt #(
      .WIDTH(GROUPS)
  ) u_group_cnt (
      .bits (group_any),
      .count(group_cnt)
  );

  fr_bira_cnt #(
      .WIDTH(GROUP_W)
  ) u_lo_cnt (
      .bits (lo_word),
      .count(lo_word_cnt)
  );

  fr_bira_cnt #(
      .WIDTH(GROUP_W)
  ) u_hi_cnt (
      .bits (hi_word),
      .count(hi_word_cnt)
  );

  reg [1:0] count;

  always @(*) begin
    if (group_cnt == 2'd0) count = 2'd0;
    else if (group_cnt == 2'd1) count = lo_word_cnt;
    else if (group_cnt == 2'd3 || lo_word_cnt[1] || hi_word_cnt[1]) count = 2'd3;
    else count = 2'd2;
  end

  // one register stage, loaded every cycle and qualified by rec_valid
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) rec_valid <= 1'b0;
    else rec_valid <= in_valid;
  end

  always @(posedge clk) begin
    rec_row  <= in_row;
    rec_bits <= cols;
    rec_hit  <= in_hit;
    rec_lo   <= lo_index;
    rec_hi   <= hi_index;
    rec_cnt  <= count;
  end

  wire [2:0] unused_ends;
  assign unused_ends = {lo_any, hi_any, hi_word_cnt[0]};

endmodule
