// Failing-row table of one BIRA engine and its decision rounds. Each entry
// keeps a row, a column bitmap and a summary of the bitmap: its column count
// (saturated at 3) and its lowest and highest column. The round for a record
// decides on the registered table while the record merges, and the decision
// is applied at the same clock edge. Votes and the column search read the
// bitmaps, while counts, merges and the removal of a column work on the
// summaries, so no logic runs across the bitmap of each entry.
module fr_bira_tab (
    clk,
    rst_n,
    clear,
    active,
    start_bad,
    old_row_valid,
    old_skips,
    rec_valid,
    rec_row,
    rec_bits,
    rec_hit,
    rec_lo,
    rec_hi,
    rec_cnt,
    drain,
    skip_mask,
    decided,
    unrepairable,
    spare_good,
    spare_bad,
    free_rows,
    free_cols,
    new_row_valid,
    new_row,
    new_skips,
    new_skip_list,
    entry_cnt,
    entry_older,
    entry_row,
    entry_lo,
    entry_hi,
    probe_on,
    probe,
    probe_lo,
    probe_hi
);

  parameter COLS = 144;
  parameter COL_W = 8;
  parameter ROW_W = 11;
  parameter HAS_ROWS = 1;

  // the vote logic below is written for exactly five entries
  localparam ENTRIES = 5;
  localparam TABLE_ROWS = 4;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire active;
  input wire [1:0] start_bad;
  input wire [1:0] old_row_valid;
  input wire [1:0] old_skips;

  // record from the input stage
  input wire rec_valid;
  input wire [ROW_W-1:0] rec_row;
  input wire [COLS-1:0] rec_bits;
  input wire [1:0] rec_hit;
  input wire [COL_W-1:0] rec_lo;
  input wire [COL_W-1:0] rec_hi;
  input wire [1:0] rec_cnt;

  // a round with no record
  input wire drain;

  // new skips for the input stage
  output wire [COLS-1:0] skip_mask;

  // spares and status
  output wire decided;
  output reg unrepairable;
  output wire [1:0] spare_good;
  output wire [1:0] spare_bad;
  output wire [1:0] free_rows;
  output wire [1:0] free_cols;
  output reg [1:0] new_row_valid;
  output reg [2*ROW_W-1:0] new_row;
  output reg [1:0] new_skips;
  output reg [2*COL_W-1:0] new_skip_list;

  // table for the final allocation
  output reg [2*ENTRIES-1:0] entry_cnt;
  output reg [ENTRIES*ENTRIES-1:0] entry_older;
  output reg [ENTRIES*ROW_W-1:0] entry_row;
  output reg [ENTRIES*COL_W-1:0] entry_lo;
  output reg [ENTRIES*COL_W-1:0] entry_hi;

  // column probe of the final allocation
  input wire probe_on;
  input wire [COL_W-1:0] probe;
  output reg [ENTRIES-1:0] probe_lo;
  output reg [ENTRIES-1:0] probe_hi;

  localparam [1:0] CNT_ONE = 2'd1;
  localparam [1:0] CNT_TWO = 2'd2;
  localparam [1:0] CNT_MANY = 2'd3;

  // Table state. A count of 0 is a free entry. Up to a count of 2 the lowest
  // and highest columns are exact. A count of 3 stays when a new skip takes
  // one of the columns, so it can stand for fewer, but each new skip also
  // lowers the limit. Such an entry always takes a spare row in the next round
  // (or the memory is lost), so its summary is never read. A bitmap may keep
  // columns that a new spare column covers, which every read masks, and a free
  // entry holds only such columns. The age pairs give table order, a bit being
  // set when the lower-numbered entry is older.
  reg [ENTRIES*COLS-1:0] entry_bits;
  reg [ENTRIES*(ENTRIES-1)/2-1:0] age;
  reg [1:0] bad;
  reg skip_fresh;
  assign spare_bad = bad;

  reg [ENTRIES-1:0] valid;
  always @(*) begin : c_valid
    integer e;
    for (e = 0; e < ENTRIES; e = e + 1) valid[e] = entry_cnt[2*e+:2] != 2'd0;
  end

  always @(*) begin : c_older
    integer i;
    integer j;
    integer p;
    p = 0;
    entry_older = {ENTRIES * ENTRIES{1'b0}};
    for (i = 0; i < ENTRIES; i = i + 1) begin
      for (j = i + 1; j < ENTRIES; j = j + 1) begin
        entry_older[i*ENTRIES+j] = age[p];
        entry_older[j*ENTRIES+i] = ~age[p];
        p = p + 1;
      end
    end
  end

  // spares
  assign spare_good = (HAS_ROWS != 0) ? (~old_row_valid & ~bad & ~new_row_valid) : 2'b00;
  assign free_rows  = {1'b0, spare_good[0]} + {1'b0, spare_good[1]};
  assign free_cols  = 2'd2 - old_skips - new_skips;

  // New skips as a column mask. Each skip is kept decoded, as its group of
  // eight and its bit in the group, so the mask is one gate deep.
  localparam GROUPS = (COLS + 7) / 8;
  reg [GROUPS-1:0] skip_group0;
  reg [GROUPS-1:0] skip_group1;
  reg [7:0] skip_bit0;
  reg [7:0] skip_bit1;
  reg [COLS-1:0] skip_decode;

  always @(*) begin : c_skip_mask
    integer g;
    integer b;
    for (g = 0; g < GROUPS; g = g + 1) begin
      for (b = 0; b < 8; b = b + 1) begin
        if (8 * g + b < COLS) begin
          skip_decode[8*g+b] = (skip_group0[g] & skip_bit0[b]) | (skip_group1[g] & skip_bit1[b]);
        end
      end
    end
  end

  // The input stage gets the mask only while the step runs. A step start
  // comes only to an idle engine, so its record sees no skip without the
  // start itself in the mask path.
  assign skip_mask = skip_decode & {COLS{active}};

  // entry count
  reg [2:0] live_count;
  always @(*) begin : c_live_count
    integer e;
    live_count = 3'd0;
    for (e = 0; e < ENTRIES; e = e + 1) live_count = live_count + {2'b00, valid[e]};
  end

  wire four_or_more;
  wire full;
  assign four_or_more = live_count >= TABLE_ROWS[2:0];
  assign full = live_count > TABLE_ROWS[2:0];

  // column votes: at least two and three entries
  reg [COLS-1:0] vote2;
  reg [COLS-1:0] vote3;

  always @(*) begin : c_votes
    integer c;
    reg any_ab;
    reg both_ab;
    reg any_cd;
    reg both_cd;
    reg two_abcd;
    reg last;
    for (c = 0; c < COLS; c = c + 1) begin
      any_ab = entry_bits[0*COLS+c] | entry_bits[1*COLS+c];
      both_ab = entry_bits[0*COLS+c] & entry_bits[1*COLS+c];
      any_cd = entry_bits[2*COLS+c] | entry_bits[3*COLS+c];
      both_cd = entry_bits[2*COLS+c] & entry_bits[3*COLS+c];
      last = entry_bits[4*COLS+c];
      two_abcd = both_ab | both_cd | (any_ab & any_cd);
      vote2[c] = two_abcd | (last & (any_ab | any_cd));
      vote3[c] = (both_ab & any_cd) | (both_cd & any_ab) | (last & two_abcd);
    end
  end

  // Two searches, one for the column rule with two free spare rows (three
  // votes) and one for the other cases, so that neither waits for the other.
  wire pick_one;
  wire pick_three;
  wire any_vote3;
  wire any_vote2;
  wire [COL_W-1:0] low_col3;
  wire [COL_W-1:0] low_col2;
  wire [COL_W-1:0] low_col;
  wire [7:0] unused_word3;
  wire [7:0] unused_word2;
  assign pick_one = free_rows == 2'd0;

  fr_bira_low #(
      .WIDTH   (COLS),
      .INDEX_W (COL_W),
      .FROM_TOP(0)
  ) u_low3 (
      .bits (vote3 & ~skip_decode),
      .any  (any_vote3),
      .index(low_col3),
      .word (unused_word3)
  );

  fr_bira_low #(
      .WIDTH   (COLS),
      .INDEX_W (COL_W),
      .FROM_TOP(0)
  ) u_low2 (
      .bits (vote2 & ~skip_decode),
      .any  (any_vote2),
      .index(low_col2),
      .word (unused_word2)
  );

  // Without a free good spare row every column counts. A round can only
  // take a column then when no entry is over the free spare columns, so
  // every entry has at most two columns and its lowest is exact, and we
  // take the least of them instead of searching the bitmaps.
  reg [COL_W-1:0] least_lo;
  reg [ENTRIES*ENTRIES-1:0] lo_not_above;
  reg [ENTRIES-1:0] least;

  always @(*) begin : c_least
    integer e;
    integer o;
    lo_not_above = {ENTRIES * ENTRIES{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      for (o = e + 1; o < ENTRIES; o = o + 1) begin
        lo_not_above[e*ENTRIES+o] = entry_lo[e*COL_W+:COL_W] <= entry_lo[o*COL_W+:COL_W];
      end
    end

    // the first entry in index order with the least column
    for (e = 0; e < ENTRIES; e = e + 1) begin
      least[e] = valid[e];
      for (o = 0; o < ENTRIES; o = o + 1) begin
        if (o > e) least[e] = least[e] & (~valid[o] | lo_not_above[e*ENTRIES+o]);
        if (o < e) least[e] = least[e] & (~valid[o] | ~lo_not_above[o*ENTRIES+e]);
      end
    end
    least_lo = {COL_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      least_lo = least_lo | ({COL_W{least[e]}} & entry_lo[e*COL_W+:COL_W]);
    end
  end

  assign pick_three = (free_rows == 2'd2) & any_vote3;
  assign low_col = pick_one ? least_lo : pick_three ? low_col3 : low_col2;

  // this round's column, decoded for the mask
  wire [COL_W+2:0] low_index;
  reg [GROUPS-1:0] low_group;
  reg [7:0] low_bit;
  assign low_index = {3'b000, low_col};

  always @(*) begin : c_low_decode
    integer g;
    integer b;
    for (g = 0; g < GROUPS; g = g + 1) low_group[g] = low_index[COL_W+2:3] == g[COL_W-1:0];
    for (b = 0; b < 8; b = b + 1) low_bit[b] = low_index[2:0] == b[2:0];
  end

  // row rule
  reg [ENTRIES-1:0] over;
  reg [ENTRIES-1:0] over_first;
  wire [1:0] over_count;
  reg [ROW_W-1:0] row_first;
  reg [ROW_W-1:0] row_second;

  always @(*) begin : c_row_rule
    integer e;
    integer o;
    reg earlier;
    for (e = 0; e < ENTRIES; e = e + 1) over[e] = entry_cnt[2*e+:2] > free_cols;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      earlier = 1'b0;
      for (o = 0; o < ENTRIES; o = o + 1) begin
        if (o != e) earlier = earlier | (over[o] & entry_older[o*ENTRIES+e]);
      end
      over_first[e] = over[e] & ~earlier;
    end
    row_first  = {ROW_W{1'b0}};
    row_second = {ROW_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      row_first  = row_first | ({ROW_W{over_first[e]}} & entry_row[e*ROW_W+:ROW_W]);
      row_second = row_second | ({ROW_W{over[e] & ~over_first[e]}} & entry_row[e*ROW_W+:ROW_W]);
    end
  end

  fr_bira_cnt #(
      .WIDTH(ENTRIES)
  ) u_over_cnt (
      .bits (over),
      .count(over_count)
  );

  wire any_over;
  wire row_short;
  assign any_over  = |over;
  assign row_short = over_count > free_rows;

  // column and overflow rules
  wire round;
  wire col_rule;
  wire overflow_rule;
  assign round = (rec_valid | drain) & ~unrepairable;
  assign col_rule = pick_one ? (|valid) : (free_rows == 2'd1) ? any_vote2 : any_vote3;
  assign overflow_rule = four_or_more & (free_cols != 2'd0) & ~pick_one & any_vote2;

  // decision of this round
  wire take_rows;
  wire take_col;
  wire round_lost;
  assign take_rows = round & any_over & ~row_short;
  assign take_col = round & ~any_over & (col_rule ? (free_cols != 2'd0) : overflow_rule);
  assign round_lost = round &
      (any_over ? row_short : col_rule ? (free_cols == 2'd0) : (~overflow_rule & full));
  assign decided = any_over | col_rule | overflow_rule | full;

  // Record columns. The input stage masked the skips of its own cycle, so
  // the skip given by the round just before is taken out of the summary here.
  // That skip is this round's column of the cycle before, kept in last_skip
  // and read only while skip_fresh is set.
  reg [COL_W-1:0] last_skip;
  wire drop_lo;
  wire drop_hi;
  reg [1:0] part_cnt;
  reg [COL_W-1:0] part_lo;
  assign drop_lo = skip_fresh & (rec_cnt == CNT_ONE || rec_cnt == CNT_TWO) & (rec_lo == last_skip);
  assign drop_hi = skip_fresh & (rec_cnt == CNT_TWO) & (rec_hi == last_skip);

  always @(*) begin
    part_cnt = rec_cnt;
    part_lo  = rec_lo;
    if (drop_lo) begin
      part_cnt = rec_cnt - 2'd1;
      part_lo  = rec_hi;
    end else if (drop_hi) begin
      part_cnt = rec_cnt - 2'd1;
    end
  end

  // row match
  wire row_spared;
  reg [ENTRIES-1:0] match;
  reg [ENTRIES-1:0] free_first;
  assign row_spared = (HAS_ROWS != 0) &
      ((new_row_valid[0] & (new_row[0+:ROW_W] == rec_row)) |
       (new_row_valid[1] & (new_row[ROW_W+:ROW_W] == rec_row)));

  always @(*) begin : c_match
    integer e;
    reg seen;
    seen = 1'b0;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      match[e] = valid[e] & (entry_row[e*ROW_W+:ROW_W] == rec_row);
      free_first[e] = ~valid[e] & ~seen;
      seen = seen | ~valid[e];
    end
  end

  wire want;
  wire create;
  wire no_room;
  wire covered;
  wire [ENTRIES-1:0] create_sel;
  wire [ENTRIES-1:0] merge_sel;
  assign want = rec_valid & ~unrepairable & ~row_spared & (part_cnt != 2'd0);
  assign create = want & ~(|match) & ~full;
  assign no_room = want & ~(|match) & full;
  assign create_sel = free_first & {ENTRIES{create}};
  assign merge_sel = (match & {ENTRIES{want}}) | create_sel;

  // A record that finds five rows is dropped when this round's column is its only column.
  assign covered = take_col & (part_cnt == CNT_ONE) & (part_lo == low_col);

  // merged summary of the selected entry
  reg [1:0] old_cnt;
  reg [COL_W-1:0] old_lo;
  reg [COL_W-1:0] old_hi;

  always @(*) begin : c_old
    integer e;
    old_cnt = 2'd0;
    old_lo  = {COL_W{1'b0}};
    old_hi  = {COL_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      old_cnt = old_cnt | ({2{match[e]}} & entry_cnt[2*e+:2]);
      old_lo  = old_lo | ({COL_W{match[e]}} & entry_lo[e*COL_W+:COL_W]);
      old_hi  = old_hi | ({COL_W{match[e]}} & entry_hi[e*COL_W+:COL_W]);
    end
  end

  wire old_one;
  wire old_two;
  wire part_one;
  wire part_two;
  wire [COL_W-1:0] old_top;
  wire [COL_W-1:0] part_top;
  wire [1:0] shared;
  wire [2:0] union_cnt;
  reg [1:0] merged_cnt;
  reg [COL_W-1:0] merged_lo;
  reg [COL_W-1:0] merged_hi;
  assign old_one = old_cnt != 2'd0;
  assign old_two = old_cnt == CNT_TWO;
  assign part_one = part_cnt != 2'd0;
  assign part_two = part_cnt == CNT_TWO;
  assign old_top = old_two ? old_hi : old_lo;
  assign part_top = part_two ? rec_hi : part_lo;

  // Both sides are sorted, so a column of one side can equal at most one of the other.
  assign shared = {1'b0, old_one & part_one & (old_lo == part_lo)} +
      {1'b0, old_one & part_two & (old_lo == rec_hi)} +
      {1'b0, old_two & part_one & (old_hi == part_lo)} +
      {1'b0, old_two & part_two & (old_hi == rec_hi)};
  assign union_cnt = {1'b0, old_cnt} + {1'b0, part_cnt} - {1'b0, shared};

  always @(*) begin
    if (old_cnt == CNT_MANY || part_cnt == CNT_MANY || union_cnt > 3'd2) merged_cnt = CNT_MANY;
    else merged_cnt = union_cnt[1:0];
    if (old_one && part_one) begin
      merged_lo = (part_lo < old_lo) ? part_lo : old_lo;
      merged_hi = (part_top > old_top) ? part_top : old_top;
    end else if (old_one) begin
      merged_lo = old_lo;
      merged_hi = old_top;
    end else begin
      merged_lo = part_lo;
      merged_hi = part_top;
    end
  end

  // Each entry after the merge, then after the decision. The column probe is
  // this round's column, or the final allocation's while it runs.
  wire [COL_W-1:0] probe_col;
  assign probe_col = probe_on ? probe : low_col;

  reg [ENTRIES-1:0] removed;
  reg [2*ENTRIES-1:0] next_cnt;
  reg [ENTRIES*COL_W-1:0] next_lo;
  reg [ENTRIES*COL_W-1:0] next_hi;
  reg [ENTRIES-1:0] keep;
  reg [ENTRIES-1:0] add;

  always @(*) begin : c_apply
    integer e;
    reg [1:0] cnt;
    reg [COL_W-1:0] lo;
    reg [COL_W-1:0] hi;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      cnt = merge_sel[e] ? merged_cnt : entry_cnt[2*e+:2];
      lo = merge_sel[e] ? merged_lo : entry_lo[e*COL_W+:COL_W];
      hi = merge_sel[e] ? merged_hi : entry_hi[e*COL_W+:COL_W];
      probe_lo[e] = (cnt == CNT_ONE || cnt == CNT_TWO) && (lo == probe_col);
      probe_hi[e] = (cnt == CNT_TWO) && (hi == probe_col);
      removed[e] = take_rows & over[e];
      if (take_col && cnt != CNT_MANY) cnt = cnt - {1'b0, probe_lo[e]} - {1'b0, probe_hi[e]};
      if (take_col && probe_lo[e]) lo = hi;
      next_cnt[2*e+:2] = removed[e] ? 2'd0 : cnt;
      next_lo[e*COL_W+:COL_W] = lo;
      next_hi[e*COL_W+:COL_W] = hi;
      keep[e] = ~clear & ~removed[e] & ~create_sel[e];
      add[e] = ~clear & merge_sel[e] & ~removed[e];
    end
  end

  // control state
  always @(posedge clk or negedge rst_n) begin : s_control
    integer i;
    integer j;
    integer p;
    if (!rst_n) begin
      entry_cnt <= {2 * ENTRIES{1'b0}};
      age <= {ENTRIES * (ENTRIES - 1) / 2{1'b0}};
      bad <= 2'b00;
      new_row_valid <= 2'b00;
      new_skips <= 2'd0;
      skip_group0 <= {GROUPS{1'b0}};
      skip_group1 <= {GROUPS{1'b0}};
      skip_bit0 <= 8'd0;
      skip_bit1 <= 8'd0;
      skip_fresh <= 1'b0;
      unrepairable <= 1'b0;
    end else if (clear) begin
      entry_cnt <= {2 * ENTRIES{1'b0}};
      bad <= start_bad & {2{HAS_ROWS != 0}};
      new_row_valid <= 2'b00;
      new_skips <= 2'd0;
      skip_group0 <= {GROUPS{1'b0}};
      skip_group1 <= {GROUPS{1'b0}};
      skip_bit0 <= 8'd0;
      skip_bit1 <= 8'd0;
      skip_fresh <= 1'b0;
      unrepairable <= 1'b0;
    end else begin
      entry_cnt <= next_cnt;

      // a new entry is the youngest
      p = 0;
      for (i = 0; i < ENTRIES; i = i + 1) begin
        for (j = i + 1; j < ENTRIES; j = j + 1) begin
          if (create_sel[j]) age[p] <= 1'b1;
          else if (create_sel[i]) age[p] <= 1'b0;
          p = p + 1;
        end
      end

      if (take_rows) begin
        if (spare_good[0]) begin
          new_row_valid[0] <= 1'b1;
          if (over_count == 2'd2) new_row_valid[1] <= 1'b1;
        end else begin
          new_row_valid[1] <= 1'b1;
        end
      end

      skip_fresh <= take_col;
      if (take_col) new_skips <= new_skips + 2'd1;
      if (take_col && new_skips == 2'd0) begin
        skip_group0 <= low_group;
        skip_bit0   <= low_bit;
      end
      if (take_col && new_skips != 2'd0) begin
        skip_group1 <= low_group;
        skip_bit1   <= low_bit;
      end

      if (rec_valid && HAS_ROWS != 0) begin
        if (rec_hit == 2'd1) bad[0] <= 1'b1;
        if (rec_hit == 2'd2) bad[1] <= 1'b1;
      end

      unrepairable <= unrepairable | round_lost | (no_room & ~covered);
    end
  end

  // spare addresses and entry contents, read only where their counts are set
  always @(posedge clk) begin : s_data
    integer e;
    if (take_rows) begin
      if (spare_good[0]) begin
        new_row[0+:ROW_W] <= row_first;
        if (over_count == 2'd2) new_row[ROW_W+:ROW_W] <= row_second;
      end else begin
        new_row[ROW_W+:ROW_W] <= row_first;
      end
    end
    if (take_col) begin
      if (new_skips == 2'd0) new_skip_list[0+:COL_W] <= low_col;
      else new_skip_list[COL_W+:COL_W] <= low_col;
    end
    last_skip <= low_col;
    entry_lo  <= next_lo;
    entry_hi  <= next_hi;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      if (create_sel[e]) entry_row[e*ROW_W+:ROW_W] <= rec_row;
      entry_bits[e*COLS+:COLS] <= (entry_bits[e*COLS+:COLS] & {COLS{keep[e]}}) |
          (rec_bits & {COLS{add[e]}});
    end
  end

endmodule
