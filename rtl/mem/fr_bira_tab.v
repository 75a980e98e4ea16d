// Online analysis of one BIRA engine: the failing-row table, the spares given
// so far and the decision rounds. A record merges into the table in the cycle
// it arrives, while the round for it decides on the table as the previous
// record left it. The decision is registered and applied in the next cycle,
// and until then it is masked into every read of the table, so row match and
// merge are the only single-cycle loop. At step end the same column search
// lists the columns left in the table, lowest first, for the final
// allocation.
module fr_bira_tab (
    clk,
    rst_n,
    clear,
    hold,
    old_row_valid,
    old_skips,
    rec_valid,
    rec_row,
    rec_bits,
    rec_hit,
    round,
    extract,
    decided,
    unrepairable,
    spare_good,
    spare_bad,
    free_cols,
    new_row_valid,
    new_row,
    new_skips,
    new_skip_list,
    entry_valid,
    entry_older,
    entry_row,
    ext_found,
    ext_col,
    ext_member
);

  parameter COLS = 144;
  parameter COL_W = 8;
  parameter ROW_W = 11;
  parameter HAS_ROWS = 1;

  // the vote logic below is written for exactly five entries
  localparam ENTRIES = 5;
  localparam TABLE_ROWS = 4;
  localparam GROUP_W = 8;
  localparam GROUPS = (COLS + GROUP_W - 1) / GROUP_W;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire hold;
  input wire [1:0] old_row_valid;
  input wire [1:0] old_skips;

  // record, already inside the step's window
  input wire rec_valid;
  input wire [ROW_W-1:0] rec_row;
  input wire [COLS-1:0] rec_bits;
  input wire [1:0] rec_hit;

  input wire round;
  input wire extract;

  // spares and status
  output wire decided;
  output reg unrepairable;
  output wire [1:0] spare_good;
  output wire [1:0] spare_bad;
  output wire [1:0] free_cols;
  output reg [1:0] new_row_valid;
  output reg [2*ROW_W-1:0] new_row;
  output reg [1:0] new_skips;
  output reg [2*COL_W-1:0] new_skip_list;

  // table for the final allocation
  output reg [ENTRIES-1:0] entry_valid;
  output reg [ENTRIES*ENTRIES-1:0] entry_older;
  output reg [ENTRIES*ROW_W-1:0] entry_row;
  output wire ext_found;
  output wire [COL_W-1:0] ext_col;
  output wire [ENTRIES-1:0] ext_member;

  genvar g;

  // Table state. An entry's bits never hold a column older than the pending
  // skip, and cnt is the entry's column count saturated at 3. The bits of an
  // invalid entry are masked wherever they are read, so they need no reset.
  reg [ENTRIES*COLS-1:0] entry_bits;
  reg [2*ENTRIES-1:0] entry_cnt;
  reg [ENTRIES-1:0] row_clear;
  reg [COLS-1:0] skip;
  reg [1:0] bad;
  assign spare_bad = bad;

  // spare state
  wire [1:0] free_rows;
  assign spare_good = (HAS_ROWS != 0) ? (~old_row_valid & ~bad & ~new_row_valid) : 2'b00;
  assign free_rows  = {1'b0, spare_good[0]} + {1'b0, spare_good[1]};
  assign free_cols  = 2'd2 - old_skips - new_skips;

  // table with the pending decision applied
  reg [ENTRIES-1:0] has_skip;
  reg [ENTRIES-1:0] live;
  reg [2*ENTRIES-1:0] live_cnt;
  reg [ENTRIES*COLS-1:0] live_bits;

  always @(*) begin : c_live
    integer e;
    reg [1:0] count;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      has_skip[e] = |(entry_bits[e*COLS+:COLS] & skip);
      count = entry_cnt[2*e+:2];
      live[e] = entry_valid[e] & ~row_clear[e] & ~(has_skip[e] & (count == 2'd1));
      if (!live[e]) live_cnt[2*e+:2] = 2'd0;
      else if (has_skip[e] && count != 2'd3) live_cnt[2*e+:2] = count - 2'd1;
      else live_cnt[2*e+:2] = count;
      live_bits[e*COLS+:COLS] = entry_bits[e*COLS+:COLS] & ~skip &
          {COLS{entry_valid[e] & ~row_clear[e]}};
    end
  end

  reg [2:0] live_count;
  always @(*) begin : c_live_count
    integer e;
    live_count = 3'd0;
    for (e = 0; e < ENTRIES; e = e + 1) live_count = live_count + {2'b00, live[e]};
  end

  wire four_or_more;
  wire full;
  assign four_or_more = live_count >= TABLE_ROWS[2:0];
  assign full = live_count > TABLE_ROWS[2:0];

  // column votes, at least one, two and three entries out of five
  reg [COLS-1:0] vote1;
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
      any_ab = live_bits[0*COLS+c] | live_bits[1*COLS+c];
      both_ab = live_bits[0*COLS+c] & live_bits[1*COLS+c];
      any_cd = live_bits[2*COLS+c] | live_bits[3*COLS+c];
      both_cd = live_bits[2*COLS+c] & live_bits[3*COLS+c];
      last = live_bits[4*COLS+c];
      two_abcd = both_ab | both_cd | (any_ab & any_cd);
      vote1[c] = any_ab | any_cd | last;
      vote2[c] = two_abcd | (last & (any_ab | any_cd));
      vote3[c] = (both_ab & any_cd) | (both_cd & any_ab) | (last & two_abcd);
    end
  end

  // row rule
  reg [ENTRIES-1:0] over;
  reg [ENTRIES-1:0] over_first;
  reg [1:0] over_count;
  reg [ROW_W-1:0] row_first;
  reg [ROW_W-1:0] row_second;

  always @(*) begin : c_row_rule
    integer e;
    integer o;
    reg earlier;
    over_count = 2'd0;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      over[e] = live[e] & (live_cnt[2*e+:2] > free_cols);
      if (over[e] && over_count != 2'd3) over_count = over_count + 2'd1;
    end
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

  wire any_over;
  wire row_short;
  assign any_over  = |over;
  assign row_short = over_count > free_rows;

  // column and overflow rules
  wire any_vote1;
  wire any_vote2;
  wire any_vote3;
  wire col_rule;
  wire overflow_rule;
  assign any_vote1 = |vote1;
  assign any_vote2 = |vote2;
  assign any_vote3 = |vote3;
  assign col_rule = (free_rows == 2'd0) ? any_vote1 : (free_rows == 2'd1) ? any_vote2 : any_vote3;
  assign overflow_rule = four_or_more & (free_cols != 2'd0) & any_vote2;

  // Columns ranked for the search. With two free spare rows an over-limit
  // column needs three votes; without one the overflow rule wants two.
  reg [COLS-1:0] ranked;
  always @(*) begin
    if (extract || free_rows == 2'd0) ranked = vote1;
    else if (free_rows == 2'd1 || !any_vote3) ranked = vote2;
    else ranked = vote3;
  end

  // Lowest ranked column, found in groups of eight so that the search and the
  // encoder stay a few gates deep.
  reg [GROUPS*GROUP_W-1:0] ranked_pad;
  reg [GROUPS-1:0] group_any;
  reg [GROUPS-1:0] group_below;
  reg [GROUPS-1:0] group_first;
  reg [GROUPS*GROUP_W-1:0] in_group_below;
  reg [GROUPS*GROUP_W-1:0] lowest_pad;
  reg [GROUP_W-1:0] first_bits;
  reg [COL_W+2:0] lowest_wide;
  wire [COLS-1:0] lowest;
  wire [COL_W-1:0] lowest_col;

  always @(*) begin : c_lowest
    integer i;
    integer k;
    integer step;
    ranked_pad = {GROUPS * GROUP_W{1'b0}};
    ranked_pad[COLS-1:0] = ranked;
    for (k = 0; k < GROUPS; k = k + 1) begin
      group_any[k] = |ranked_pad[k*GROUP_W+:GROUP_W];
      in_group_below[k*GROUP_W+:GROUP_W] = ranked_pad[k*GROUP_W+:GROUP_W] << 1;
      for (step = 1; step < GROUP_W; step = step * 2) begin
        in_group_below[k*GROUP_W+:GROUP_W] = in_group_below[k*GROUP_W+:GROUP_W] |
            (in_group_below[k*GROUP_W+:GROUP_W] << step);
      end
    end
    group_below = group_any << 1;
    for (step = 1; step < GROUPS; step = step * 2)
    group_below = group_below | (group_below << step);
    group_first = group_any & ~group_below;
    first_bits  = {GROUP_W{1'b0}};
    lowest_wide = {(COL_W + 3) {1'b0}};
    for (k = 0; k < GROUPS; k = k + 1) begin
      lowest_pad[k*GROUP_W+:GROUP_W] = ranked_pad[k*GROUP_W+:GROUP_W] &
          ~in_group_below[k*GROUP_W+:GROUP_W] & {GROUP_W{~group_below[k]}};
      first_bits = first_bits | (lowest_pad[k*GROUP_W+:GROUP_W]);
    end
    // address: group number from the first group, bit number from its one-hot
    for (i = 0; i < COL_W + 3; i = i + 1) begin
      if (i < 3) begin
        for (k = 0; k < GROUP_W; k = k + 1)
        if (((k >> i) & 1) != 0) lowest_wide[i] = lowest_wide[i] | first_bits[k];
      end else begin
        for (k = 0; k < GROUPS; k = k + 1)
        if (((k >> (i - 3)) & 1) != 0) lowest_wide[i] = lowest_wide[i] | group_first[k];
      end
    end
  end

  assign lowest = lowest_pad[COLS-1:0];
  assign lowest_col = lowest_wide[COL_W-1:0];

  // decision of this round
  wire take_rows;
  wire take_col;
  wire round_lost;
  assign take_rows = round & ~unrepairable & any_over & ~row_short;
  assign take_col = round & ~unrepairable & ~any_over &
      ((col_rule & (free_cols != 2'd0)) | (~col_rule & overflow_rule));
  assign round_lost = round & ~unrepairable &
      (any_over ? row_short : col_rule ? (free_cols == 2'd0) : (~overflow_rule & full));
  assign decided = any_over | col_rule | overflow_rule | full;

  // record filter, row match and merge
  wire [COLS-1:0] rec_cols;
  wire rec_any;
  wire row_spared;
  assign rec_cols = rec_bits & ~skip;
  assign rec_any = |rec_cols;
  assign row_spared = (HAS_ROWS != 0) &
      ((new_row_valid[0] & (new_row[0+:ROW_W] == rec_row)) |
       (new_row_valid[1] & (new_row[ROW_W+:ROW_W] == rec_row)));

  reg [ENTRIES-1:0] match;
  reg [ENTRIES-1:0] free_first;
  reg [COLS-1:0] match_bits;

  always @(*) begin : c_match
    integer e;
    reg seen;
    seen = 1'b0;
    match_bits = {COLS{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      match[e] = live[e] & (entry_row[e*ROW_W+:ROW_W] == rec_row);
      free_first[e] = ~live[e] & ~seen;
      seen = seen | ~live[e];
      match_bits = match_bits | ({COLS{match[e]}} & live_bits[e*COLS+:COLS]);
    end
  end

  wire want;
  wire create;
  wire no_room;
  wire covered;
  wire [ENTRIES-1:0] merge_sel;
  wire [ENTRIES-1:0] create_sel;
  assign want = rec_valid & ~unrepairable & ~row_spared & rec_any;
  assign create = want & ~(|match) & ~full;
  assign no_room = want & ~(|match) & full;
  assign create_sel = free_first & {ENTRIES{create}};
  assign merge_sel = (match & {ENTRIES{want}}) | create_sel;

  // A record that finds five rows is dropped when this round's column covers it.
  assign covered = take_col & ~(|(rec_cols & ~lowest));

  // merged entry count
  wire [1:0] merged_cnt;
  fr_bira_cnt #(
      .WIDTH(COLS)
  ) u_merged_cnt (
      .bits (match_bits | rec_cols),
      .count(merged_cnt)
  );

  // extraction of the remaining columns
  assign ext_found  = extract & any_vote1;
  assign ext_col    = lowest_col;
  assign ext_member = has_skip;

  // control state
  always @(posedge clk or negedge rst_n) begin : s_control
    integer e;
    integer o;
    if (!rst_n) begin
      entry_valid <= {ENTRIES{1'b0}};
      entry_older <= {ENTRIES * ENTRIES{1'b0}};
      entry_cnt <= {2 * ENTRIES{1'b0}};
      row_clear <= {ENTRIES{1'b0}};
      skip <= {COLS{1'b0}};
      bad <= 2'b00;
      new_row_valid <= 2'b00;
      new_skips <= 2'd0;
      unrepairable <= 1'b0;
    end else if (clear) begin
      entry_valid <= {ENTRIES{1'b0}};
      entry_cnt <= {2 * ENTRIES{1'b0}};
      row_clear <= {ENTRIES{1'b0}};
      skip <= {COLS{1'b0}};
      bad <= 2'b00;
      new_row_valid <= 2'b00;
      new_skips <= 2'd0;
      unrepairable <= 1'b0;
    end else begin
      if (!hold) entry_valid <= live | create_sel;
      for (e = 0; e < ENTRIES; e = e + 1) begin
        entry_cnt[2*e+:2] <= merge_sel[e] ? merged_cnt : live_cnt[2*e+:2];
        for (o = 0; o < ENTRIES; o = o + 1) begin
          if (o != e && create_sel[e]) begin
            entry_older[o*ENTRIES+e] <= 1'b1;
            entry_older[e*ENTRIES+o] <= 1'b0;
          end
        end
      end

      row_clear <= over & {ENTRIES{take_rows}};
      if (take_rows) begin
        if (spare_good[0]) begin
          new_row_valid[0] <= 1'b1;
          if (over_count == 2'd2) new_row_valid[1] <= 1'b1;
        end else begin
          new_row_valid[1] <= 1'b1;
        end
      end

      if (take_col || ext_found) skip <= skip | lowest;
      if (take_col) new_skips <= new_skips + 2'd1;

      if (rec_valid && HAS_ROWS != 0) begin
        if (rec_hit == 2'd1) bad[0] <= 1'b1;
        if (rec_hit == 2'd2) bad[1] <= 1'b1;
      end

      unrepairable <= unrepairable | round_lost | (no_room & ~covered);
    end
  end

  // spare addresses, read only where their valid bits are set
  always @(posedge clk) begin
    if (take_rows) begin
      if (spare_good[0]) begin
        new_row[0+:ROW_W] <= row_first;
        if (over_count == 2'd2) new_row[ROW_W+:ROW_W] <= row_second;
      end else begin
        new_row[ROW_W+:ROW_W] <= row_first;
      end
    end
    if (take_col) begin
      if (new_skips == 2'd0) new_skip_list[0+:COL_W] <= lowest_col;
      else new_skip_list[COL_W+:COL_W] <= lowest_col;
    end
  end

  // table contents, masked by entry_valid
  generate
    for (g = 0; g < ENTRIES; g = g + 1) begin : g_entry
      always @(posedge clk) begin
        entry_bits[g*COLS+:COLS] <= live_bits[g*COLS+:COLS] | ({COLS{merge_sel[g]}} & rec_cols);
        if (create_sel[g]) entry_row[g*ROW_W+:ROW_W] <= rec_row;
      end
    end
  endgenerate

endmodule
