// Assertions for fr_bira
module fr_bira_chk #(
    parameter ENTRIES = 5,
    parameter COLS = 144,
    parameter COL_W = 8,
    parameter ROW_W = 11,
    parameter REP_W = 44,
    parameter DONE_LIMIT = 64
) (
    input wire clk,
    input wire rst_n,
    input wire mb_step_start,
    input wire mb_step_end,
    input wire gf_valid,
    input wire accept,
    input wire br_done,
    input wire [1:0] br_status,
    input wire [REP_W-1:0] br_repair,
    input wire [REP_W-1:0] old_repair,
    input wire br_changed,
    input wire rec_valid,
    input wire [COLS-1:0] rec_bits,
    input wire [COL_W-1:0] rec_lo,
    input wire [COL_W-1:0] rec_hi,
    input wire [1:0] rec_cnt,
    input wire [2*ENTRIES-1:0] entry_cnt,
    input wire [ENTRIES*ROW_W-1:0] entry_row,
    input wire [ENTRIES*COLS-1:0] entry_bits,
    input wire [ENTRIES*COL_W-1:0] entry_lo,
    input wire [ENTRIES*COL_W-1:0] entry_hi,
    input wire [COLS-1:0] skip,
    input wire [2*COL_W-1:0] new_skip_list,
    input wire [2*ROW_W-1:0] new_row,
    input wire [1:0] old_skips,
    input wire [1:0] new_skips,
    input wire [1:0] old_row_valid,
    input wire [1:0] new_row_valid,
    input wire [1:0] spare_bad,
    input wire unrepairable,
    input wire rec_merged,
    input wire rec_row_spared,
    input wire rec_empty,
    input wire rec_no_room,
    input wire rec_covered,
    input wire take_col,
    input wire pick_one,
    input wire [COL_W-1:0] low_col,
    input wire alloc_start
);

  localparam [1:0] UNREPAIRABLE = 2'd3;
  localparam [1:0] REPAIRED = 2'd2;

  // Checks start once a clock edge has been seen in reset, because the state
  // before it is random. Edges at time zero do not count. They come from
  // initial values settling, and a reset net that starts low leaves the flops
  // behind it unreset until a real clock edge.
  reg reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && $time != 0) reset_seen <= 1'b1;
  end

  // Bitmaps have no reset and are cleared by the first step start.
  reg cleared;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cleared <= 1'b0;
    else if (mb_step_start) cleared <= 1'b1;
  end

  // The summary of the registered record matches its bitmap. A summary
  // counts at most three columns.
  function automatic [1:0] saturated(input int count);
    saturated = (count > 3) ? 2'd3 : count[1:0];
  endfunction

  function automatic int lowest(input logic [COLS-1:0] bits);
    lowest = -1;
    for (int c = COLS - 1; c >= 0; c--) if (bits[c]) lowest = c;
  endfunction

  function automatic int highest(input logic [COLS-1:0] bits);
    highest = -1;
    for (int c = 0; c < COLS; c++) if (bits[c]) highest = c;
  endfunction

  a_record_count :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rec_valid |-> rec_cnt == saturated(
      $countones(rec_bits)
  ));

  a_record_ends :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rec_valid && rec_cnt != 2'd0 |->
      32'(rec_lo) == lowest(
      rec_bits
  ) && 32'(rec_hi) == highest(
      rec_bits
  ));

  // Table entries. Up to two columns the summary is the bitmap less the new
  // skips. A count of three may have lost one column to each new skip, but
  // never all of them. A free entry holds only skipped columns.
  genvar i;
  genvar j;
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_entry
      wire [COLS-1:0] live = entry_bits[i*COLS+:COLS] & ~skip;
      wire [1:0] cnt = entry_cnt[2*i+:2];

      a_free_entry_empty :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          cleared && cnt == 2'd0 |-> live == '0);

      a_entry_count :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          cnt != 2'd0 |->
          (cnt == 2'd3 ? ($countones(
          live
      ) >= 1 && $countones(
          live
      ) + 32'(new_skips) >= 3) : 32'($countones(
          live
      )) == 32'(cnt)));

      a_entry_ends :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          cnt == 2'd1 || cnt == 2'd2 |->
          32'(entry_lo[i*COL_W+:COL_W]) == lowest(
          live
      ) && (cnt == 2'd1 || 32'(entry_hi[i*COL_W+:COL_W]) == highest(
          live
      )));

      for (j = i + 1; j < ENTRIES; j = j + 1) begin : g_other
        a_rows_distinct :
        assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
            !(entry_cnt[2*i+:2] != 2'd0 && entry_cnt[2*j+:2] != 2'd0 &&
              entry_row[i*ROW_W+:ROW_W] == entry_row[j*ROW_W+:ROW_W]));
      end
    end
  endgenerate

  // the decoded skips are the new skips
  logic [COLS-1:0] listed_skips;
  always_comb begin
    listed_skips = '0;
    for (int c = 0; c < COLS; c++) begin
      if (new_skips != 2'd0 && 32'(new_skip_list[0+:COL_W]) == c) listed_skips[c] = 1'b1;
      if (new_skips == 2'd2 && 32'(new_skip_list[COL_W+:COL_W]) == c) listed_skips[c] = 1'b1;
    end
  end

  a_skip_decode :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) skip == listed_skips);

  // Without a free good spare row the round's column is the least column
  // of the table, taken from the entry summaries.
  logic [COLS-1:0] table_live;
  always_comb begin
    table_live = '0;
    for (int e = 0; e < ENTRIES; e++) table_live |= entry_bits[e*COLS+:COLS];
    table_live &= ~skip;
  end

  a_least_column :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || !cleared)
      take_col && pick_one |-> 32'(low_col) == lowest(
      table_live
  ));

  // no new spare row holds a row that is still in the table
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_spared
      for (j = 0; j < 2; j = j + 1) begin : g_spare
        a_spared_row_gone :
        assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
            !(entry_cnt[2*i+:2] != 2'd0 && new_row_valid[j] &&
              entry_row[i*ROW_W+:ROW_W] == new_row[j*ROW_W+:ROW_W]));
      end
    end
  endgenerate

  // spares
  a_two_columns :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      {1'b0, old_skips} + {1'b0, new_skips} <= 3'd2);

  a_rows_to_free_spares :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      (new_row_valid & old_row_valid) == 2'b00);

  // a spare row marked bad stays bad for the rest of the step
  a_bad_sticky :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !$past(
      mb_step_start
  ) |-> (spare_bad & $past(
      spare_bad
  )) == $past(
      spare_bad
  ));

  // every record is taken in its cycle, and one that leaves no trace is covered
  a_record_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) gf_valid |-> accept);

  a_record_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rec_valid && !unrepairable |-> rec_merged || rec_row_spared || rec_empty || rec_no_room);

  a_record_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rec_no_room && !rec_covered |=> unrepairable);

  // the final allocation starts on at most four entries of at most two columns
  int   used_entries;
  logic wide_entry;
  always_comb begin
    used_entries = 0;
    wide_entry   = 1'b0;
    for (int e = 0; e < ENTRIES; e++) begin
      if (entry_cnt[2*e+:2] != 2'd0) used_entries++;
      if (entry_cnt[2*e+:2] == 2'd3) wide_entry = 1'b1;
    end
  end

  a_alloc_table :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      alloc_start |-> used_entries <= 4 && !wide_entry);

  // one result per step, only after its end
  reg started;
  reg ended;
  reg [7:0] since_end;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      started   <= 1'b0;
      ended     <= 1'b0;
      since_end <= 8'd0;
    end else begin
      if (mb_step_start) started <= 1'b1;
      else if (br_done) started <= 1'b0;
      if (mb_step_start) ended <= 1'b0;
      else if (mb_step_end && started) ended <= 1'b1;
      else if (br_done) ended <= 1'b0;
      if (mb_step_end) since_end <= 8'd1;
      else if (br_done) since_end <= 8'd0;
      else if (since_end != 8'd0 && since_end != 8'hFF) since_end <= since_end + 8'd1;
    end
  end

  a_done_after_end :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) br_done |-> ended && !mb_step_start);

  a_done_before_next :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mb_step_start |-> !started);

  a_done_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) since_end <= DONE_LIMIT);

  a_changed_when_repaired :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      br_done |-> br_changed == (br_status == REPAIRED));

  a_unrepairable_keeps_repair :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      br_done && br_status == UNREPAIRABLE |-> br_repair == old_repair);

  // a bad spare row stays bad in every new repair
  a_bad_kept :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      br_done && br_status == REPAIRED |->
      (br_repair[REP_W-1-:2] & old_repair[REP_W-1-:2]) == old_repair[REP_W-1-:2]);

endmodule

bind fr_bira fr_bira_chk #(
    .ENTRIES(ENTRIES),
    .COLS   (COLS),
    .COL_W  (COL_W),
    .ROW_W  (ROW_W),
    .REP_W  (FR_REP_W)
) u_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .mb_step_start (mb_step_start),
    .mb_step_end   (mb_step_end),
    .gf_valid      (gf_valid),
    .accept        (accept),
    .br_done       (br_done),
    .br_status     (br_status),
    .br_repair     (br_repair),
    .old_repair    (old_repair),
    .br_changed    (br_changed),
    .rec_valid     (u_rec.rec_valid),
    .rec_bits      (u_rec.rec_bits),
    .rec_lo        (u_rec.rec_lo),
    .rec_hi        (u_rec.rec_hi),
    .rec_cnt       (u_rec.rec_cnt),
    .entry_cnt     (u_tab.entry_cnt),
    .entry_row     (u_tab.entry_row),
    .entry_bits    (u_tab.entry_bits),
    .entry_lo      (u_tab.entry_lo),
    .entry_hi      (u_tab.entry_hi),
    .skip          (u_tab.skip_decode),
    .new_skip_list (u_tab.new_skip_list),
    .new_row       (u_tab.new_row),
    .old_skips     (u_tab.old_skips),
    .new_skips     (u_tab.new_skips),
    .old_row_valid (u_tab.old_row_valid),
    .new_row_valid (u_tab.new_row_valid),
    .spare_bad     (u_tab.spare_bad),
    .unrepairable  (u_tab.unrepairable),
    .rec_merged    (u_tab.merge_sel != '0),
    .rec_row_spared(u_tab.row_spared),
    .rec_empty     (u_tab.part_cnt == 2'd0),
    .rec_no_room   (u_tab.no_room),
    .rec_covered   (u_tab.covered),
    .take_col      (u_tab.take_col),
    .pick_one      (u_tab.pick_one),
    .low_col       (u_tab.low_col),
    .alloc_start   (alloc_start)
);
