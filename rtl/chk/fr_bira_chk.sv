// Assertions for fr_bira
module fr_bira_chk #(
    parameter ENTRIES = 5,
    parameter COLS = 144,
    parameter ROW_W = 11,
    parameter REP_W = 42,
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
    input wire hold,
    input wire [ENTRIES-1:0] entry_valid,
    input wire [ENTRIES*ROW_W-1:0] entry_row,
    input wire [ENTRIES*COLS-1:0] entry_bits,
    input wire [2*ENTRIES-1:0] entry_cnt,
    input wire [ENTRIES-1:0] live,
    input wire [ENTRIES-1:0] row_clear,
    input wire [COLS-1:0] skip,
    input wire [2*ROW_W-1:0] new_row,
    input wire [1:0] old_skips,
    input wire [1:0] new_skips,
    input wire [1:0] old_row_valid,
    input wire [1:0] new_row_valid,
    input wire unrepairable,
    input wire rec_valid,
    input wire rec_merged,
    input wire rec_row_spared,
    input wire rec_any,
    input wire rec_no_room,
    input wire rec_covered,
    input wire [3:0] list_count,
    input wire ext_found
);

  localparam [1:0] UNREPAIRABLE = 2'd3;
  localparam [1:0] REPAIRED = 2'd2;

  // State before the first reset is random, so nothing is checked until then.
  // A reset that is already low at the start has no falling edge, so a clock
  // edge in reset arms the checks too.
  reg reset_seen;
  initial reset_seen = 1'b0;
  always @(posedge clk or negedge rst_n) if (!rst_n) reset_seen <= 1'b1;

  // table entries
  genvar i;
  genvar j;
  generate
    for (i = 0; i < ENTRIES; i = i + 1) begin : g_entry
      a_entry_not_empty :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          entry_valid[i] && !hold |-> (entry_bits[i*COLS+:COLS] != '0));

      // the saturated count may stay at 3 when a new skip leaves two columns
      a_entry_count :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          entry_valid[i] && !hold |->
          ($countones(
          entry_bits[i*COLS+:COLS]
      ) >= 3 ? entry_cnt[2*i+:2] == 2'd3 : 32'(entry_cnt[2*i+:2]) == $countones(
          entry_bits[i*COLS+:COLS]
      ) || (entry_cnt[2*i+:2] == 2'd3 && new_skips != 2'd0)));

      // an entry leaves the table only when a new spare covers all of it
      a_leaves_by_row :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          entry_valid[i] && row_clear[i] |->
          (new_row_valid[0] && new_row[0+:ROW_W] == entry_row[i*ROW_W+:ROW_W]) ||
          (new_row_valid[1] && new_row[ROW_W+:ROW_W] == entry_row[i*ROW_W+:ROW_W]));

      a_leaves_by_column :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          entry_valid[i] && !hold && !live[i] && !row_clear[i] |->
          (entry_bits[i*COLS+:COLS] & ~skip) == '0);

      for (j = i + 1; j < ENTRIES; j = j + 1) begin : g_other
        a_rows_distinct :
        assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
            !(live[i] && live[j] && entry_row[i*ROW_W+:ROW_W] == entry_row[j*ROW_W+:ROW_W]));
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

  // every record is taken in its cycle, and one that leaves no trace is covered
  a_record_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) gf_valid |-> accept);

  a_record_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rec_valid && !unrepairable |-> rec_merged || rec_row_spared || !rec_any || rec_no_room);

  a_record_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      rec_no_room && !rec_covered |=> unrepairable);

  // at most eight columns remain for the final allocation
  a_list_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      ext_found |-> list_count < 4'd8);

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

endmodule

bind fr_bira fr_bira_chk #(
    .ENTRIES(ENTRIES),
    .COLS   (COLS),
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
    .hold          (u_tab.hold),
    .entry_valid   (u_tab.entry_valid),
    .entry_row     (u_tab.entry_row),
    .entry_bits    (u_tab.entry_bits),
    .entry_cnt     (u_tab.entry_cnt),
    .live          (u_tab.live),
    .row_clear     (u_tab.row_clear),
    .skip          (u_tab.skip),
    .new_row       (u_tab.new_row),
    .old_skips     (u_tab.old_skips),
    .new_skips     (u_tab.new_skips),
    .old_row_valid (u_tab.old_row_valid),
    .new_row_valid (u_tab.new_row_valid),
    .unrepairable  (u_tab.unrepairable),
    .rec_valid     (u_tab.rec_valid),
    .rec_merged    (u_tab.merge_sel != '0),
    .rec_row_spared(u_tab.row_spared),
    .rec_any       (u_tab.rec_any),
    .rec_no_room   (u_tab.no_room),
    .rec_covered   (u_tab.covered),
    .list_count    (u_alloc.list_count),
    .ext_found     (u_tab.ext_found)
);
