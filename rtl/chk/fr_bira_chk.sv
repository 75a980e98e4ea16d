// Assertions for fr_bira
module fr_bira_chk #(
    parameter SLOTS = 6,
    parameter COLS = 146,
    parameter ROW_W = 11,
    parameter DONE_LIMIT = 128
) (
    input wire clk,
    input wire rst_n,
    input wire mb_step_start,
    input wire mb_step_end,
    input wire gf_valid,
    input wire accept,
    input wire fail_valid,
    input wire br_done,
    input wire [SLOTS-1:0] slot_valid,
    input wire [SLOTS*ROW_W-1:0] slot_row,
    input wire [SLOTS*COLS-1:0] slot_bits,
    input wire [COLS-1:0] new_skip,
    input wire old_c0_valid,
    input wire old_c1_valid,
    input wire [1:0] old_row_valid,
    input wire [1:0] spare_new_valid,
    input wire unrepairable,
    input wire tab_in_valid,
    input wire tab_giving_up,
    input wire tab_merge_input,
    input wire tab_push,
    input wire tab_pop,
    input wire tab_queue_full
);

  // State before the first reset is random, so nothing is checked until then.
  reg reset_seen;
  initial reset_seen = 1'b0;
  always @(negedge rst_n) reset_seen <= 1'b1;

  // table entries
  genvar i;
  genvar j;
  generate
    for (i = 0; i < SLOTS; i = i + 1) begin : g_slot
      a_entry_not_empty :
      assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
          slot_valid[i] |-> (slot_bits[i*COLS+:COLS] != '0));
      for (j = i + 1; j < SLOTS; j = j + 1) begin : g_other
        a_rows_distinct :
        assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
            !(slot_valid[i] && slot_valid[j] &&
              slot_row[i*ROW_W+:ROW_W] == slot_row[j*ROW_W+:ROW_W]));
      end
    end
  endgenerate

  // spares
  a_two_columns :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $countones(
      new_skip
  ) + old_c0_valid + old_c1_valid <= 2);

  a_rows_to_free_spares :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) (spare_new_valid & old_row_valid) == 2'b00);

  // every fail is taken
  a_record_window :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) gf_valid |-> accept);

  a_record_taken :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) gf_valid && accept |=> fail_valid);

  a_merge_or_queue :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      tab_in_valid && !unrepairable && !tab_giving_up |-> tab_merge_input || tab_push);

  a_queue_room :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      !(tab_push && tab_queue_full && !tab_pop && !unrepairable));

  // one result per step
  reg pending;
  reg [7:0] since_end;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pending   <= 1'b0;
      since_end <= 8'd0;
    end else begin
      if (mb_step_start) pending <= 1'b1;
      else if (br_done) pending <= 1'b0;
      if (mb_step_end) since_end <= 8'd1;
      else if (br_done) since_end <= 8'd0;
      else if (since_end != 8'd0 && since_end != 8'hFF) since_end <= since_end + 8'd1;
    end
  end

  a_done_once :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) br_done |-> pending && !mb_step_start);

  a_done_before_next :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mb_step_start |-> !pending);

  a_done_bounded :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) since_end < DONE_LIMIT);

endmodule

bind fr_bira fr_bira_chk #(
    .SLOTS(SLOTS),
    .COLS (COLS),
    .ROW_W(FR_ROW_W)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .mb_step_start  (mb_step_start),
    .mb_step_end    (mb_step_end),
    .gf_valid       (gf_valid),
    .accept         (accept),
    .fail_valid     (fail_valid),
    .br_done        (br_done),
    .slot_valid     (slot_valid),
    .slot_row       (slot_row),
    .slot_bits      (slot_bits),
    .new_skip       (new_skip),
    .old_c0_valid   (old_c0_valid),
    .old_c1_valid   (old_c1_valid),
    .old_row_valid  (old_row_valid),
    .spare_new_valid(spare_new_valid),
    .unrepairable   (online_unrepairable),
    .tab_in_valid   (u_tab.in_valid),
    .tab_giving_up  (u_tab.take & u_tab.over),
    .tab_merge_input(u_tab.merge_go & u_tab.from_input),
    .tab_push       (u_tab.push),
    .tab_pop        (u_tab.pop),
    .tab_queue_full (u_tab.queue_full)
);
