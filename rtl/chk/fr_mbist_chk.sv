// Assertions of the March sequencer
module fr_mbist_chk (
    input wire clk,
    input wire rst_n,
    input wire issue,
    input wire program_done,
    input wire busy_q,
    input wire done_q,
    input wire mb_test,
    input wire mb_run_start,
    input wire mb_step_start,
    input wire mb_step_end,
    input wire mb_cmd_en,
    input wire mb_cmd_we,
    input wire [10:0] mb_cmd_row,
    input wire [3:0] mb_cmd_col,
    input wire cmd_flip_q,
    input wire mb_rd1_en,
    input wire [10:0] mb_rd1_row,
    input wire [3:0] mb_rd1_col,
    input wire rd1_flip_q,
    input wire mb_rd2_en,
    input wire [10:0] mb_rd2_row,
    input wire [3:0] mb_rd2_col,
    input wire rd2_flip_q,
    input wire repair_done,
    input wire tap_wr_mbist,
    input wire [61:0] tap_wr_mbist_data,
    input wire [95:0] seg_mbist_rd
);

  `include "fr_mem.vh"
  `include "fr_seg.vh"
  `include "fr_axi.vh"

  // Checks start once a clock edge has been seen in reset, because the state
  // before it is random. Edges at time zero do not count. They come from
  // initial values settling, and a reset net that starts low leaves the flops
  // behind it unreset until a real clock edge.
  logic reset_seen_q;
  initial reset_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && $time != 0) reset_seen_q <= 1'b1;
  end
  wire checking = rst_n && reset_seen_q;

  // one operation per cycle, no bubble inside a program
  a_issue_cmd :
  assert property (@(posedge clk) disable iff (!checking) issue |=> mb_cmd_en);
  a_idle_no_cmd :
  assert property (@(posedge clk) disable iff (!checking) !issue |=> !mb_cmd_en);
  a_no_bubble :
  assert property (@(posedge clk) disable iff (!checking) issue && !program_done |=> issue);
  a_cmd_in_test :
  assert property (@(posedge clk) disable iff (!checking) mb_cmd_en |-> mb_test);

  // delayed copies
  a_rd1_en :
  assert property (@(posedge clk) disable iff (!checking) mb_cmd_en && !mb_cmd_we |=> mb_rd1_en);
  a_rd1_only_reads :
  assert property (@(posedge clk) disable iff (!checking) !(mb_cmd_en && !mb_cmd_we) |=> !mb_rd1_en);
  a_rd1_fields :
  assert property (@(posedge clk) disable iff (!checking)
      mb_cmd_en && !mb_cmd_we |=> mb_rd1_row == $past(
      mb_cmd_row
  ) && mb_rd1_col == $past(
      mb_cmd_col
  ) && rd1_flip_q == $past(
      cmd_flip_q
  ));
  a_rd2_copy :
  assert property (@(posedge clk) disable iff (!checking) 1'b1 |=> mb_rd2_en == $past(
      mb_rd1_en
  ) && mb_rd2_row == $past(
      mb_rd1_row
  ) && mb_rd2_col == $past(
      mb_rd1_col
  ) && rd2_flip_q == $past(
      rd1_flip_q
  ));

  // run state and pulses
  a_test_is_busy :
  assert property (@(posedge clk) disable iff (!checking) mb_test == busy_q);
  a_busy_not_done :
  assert property (@(posedge clk) disable iff (!checking) !(busy_q && done_q));
  a_run_start_pulse :
  assert property (@(posedge clk) disable iff (!checking) mb_run_start |=> !mb_run_start);
  a_step_start_pulse :
  assert property (@(posedge clk) disable iff (!checking) mb_step_start |=> !mb_step_start);
  a_step_end_pulse :
  assert property (@(posedge clk) disable iff (!checking) mb_step_end |=> !mb_step_end);
  a_step_end_quiet :
  assert property (@(posedge clk) disable iff (!checking)
      mb_step_end |-> !mb_cmd_en && !mb_rd1_en && !mb_rd2_en);

  // Update timing. The update bus keeps its pulses FR_UPD_GAP cycles apart, and
  // the read view must show an update's effect FR_UPD_GAP cycles after its pulse
  // at the latest, where the first read after an AXI UPDATE response samples it.
  // The refusal may be decided in the pulse cycle or the one after, so both are
  // recorded.
  localparam BG_TOP_W = FR_DATA_MAX - (FR_BG_WORDS - 1) * FR_MB_BG_DATA_W;

  wire [FR_MB_INS_ADDR_W-1:0] view_ins_addr = seg_mbist_rd[FR_MB_INS_ADDR_LSB+:FR_MB_INS_ADDR_W];
  wire [FR_MB_INS_DATA_W-1:0] view_ins_data = seg_mbist_rd[FR_MB_INS_DATA_LSB+:FR_MB_INS_DATA_W];
  wire [FR_MB_BG_INDEX_W-1:0] view_bg_index = seg_mbist_rd[FR_MB_BG_INDEX_LSB+:FR_MB_BG_INDEX_W];
  wire [FR_MB_BG_DATA_W-1:0] view_bg_data = seg_mbist_rd[FR_MB_BG_DATA_LSB+:FR_MB_BG_DATA_W];
  wire view_busy = seg_mbist_rd[FR_MB_BUSY];
  wire view_done = seg_mbist_rd[FR_MB_DONE];
  wire view_fail = seg_mbist_rd[FR_MB_FAIL];
  wire view_refused = seg_mbist_rd[FR_MB_REFUSED];

  wire [FR_MB_INS_ADDR_W-1:0] write_ins_addr = tap_wr_mbist_data[FR_MB_INS_ADDR_LSB+:FR_MB_INS_ADDR_W];
  wire [FR_MB_INS_DATA_W-1:0] write_ins_data = tap_wr_mbist_data[FR_MB_INS_DATA_LSB+:FR_MB_INS_DATA_W];
  wire [FR_MB_BG_INDEX_W-1:0] write_bg_index = tap_wr_mbist_data[FR_MB_BG_INDEX_LSB+:FR_MB_BG_INDEX_W];
  wire [FR_MB_BG_DATA_W-1:0] write_bg_data = tap_wr_mbist_data[FR_MB_BG_DATA_LSB+:FR_MB_BG_DATA_W];
  wire write_action = tap_wr_mbist_data[FR_MB_START] || tap_wr_mbist_data[FR_MB_INS_WRITE] ||
      tap_wr_mbist_data[FR_MB_BG_WRITE];
  wire write_changes = (write_ins_addr != view_ins_addr) || (write_ins_data != view_ins_data) ||
      (write_bg_index != view_bg_index) || (write_bg_data != view_bg_data);

  // the part of a background word that is stored
  wire [FR_MB_BG_DATA_W-1:0] write_bg_stored = (write_bg_index < 3'd4) ? write_bg_data :
      (write_bg_index == 3'd4) ? {{(FR_MB_BG_DATA_W - BG_TOP_W) {1'b0}}, write_bg_data[BG_TOP_W-1:0]} :
      {FR_MB_BG_DATA_W{1'b0}};

  logic [FR_UPD_GAP-1:0] update_age_q;
  logic ignored_q;
  logic start_q;
  logic ins_write_q;
  logic bg_write_q;
  logic [FR_MB_INS_ADDR_W-1:0] ins_addr_q;
  logic [FR_MB_INS_DATA_W-1:0] ins_data_q;
  logic [FR_MB_BG_INDEX_W-1:0] bg_index_q;
  logic [FR_MB_BG_DATA_W-1:0] bg_stored_q;
  logic [FR_MB_INS_ADDR_W-1:0] old_ins_addr_q;
  logic [FR_MB_INS_DATA_W-1:0] old_ins_data_q;
  logic [FR_MB_BG_INDEX_W-1:0] old_bg_index_q;
  logic [FR_MB_BG_DATA_W-1:0] old_bg_data_q;
  logic old_refused_q;
  logic [1:0] busy_seen_q;
  logic [1:0] ready_seen_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_age_q <= '0;
      ignored_q <= 1'b0;
      start_q <= 1'b0;
      ins_write_q <= 1'b0;
      bg_write_q <= 1'b0;
      ins_addr_q <= '0;
      ins_data_q <= '0;
      bg_index_q <= '0;
      bg_stored_q <= '0;
      old_ins_addr_q <= '0;
      old_ins_data_q <= '0;
      old_bg_index_q <= '0;
      old_bg_data_q <= '0;
      old_refused_q <= 1'b0;
      busy_seen_q <= '0;
      ready_seen_q <= '0;
    end else begin
      update_age_q <= {update_age_q[FR_UPD_GAP-2:0], tap_wr_mbist};
      if (tap_wr_mbist) begin
        ignored_q <= !write_action && !write_changes;
        start_q <= tap_wr_mbist_data[FR_MB_START];
        ins_write_q <= tap_wr_mbist_data[FR_MB_INS_WRITE];
        bg_write_q <= tap_wr_mbist_data[FR_MB_BG_WRITE];
        ins_addr_q <= write_ins_addr;
        ins_data_q <= write_ins_data;
        bg_index_q <= write_bg_index;
        bg_stored_q <= write_bg_stored;
        old_ins_addr_q <= view_ins_addr;
        old_ins_data_q <= view_ins_data;
        old_bg_index_q <= view_bg_index;
        old_bg_data_q <= view_bg_data;
        old_refused_q <= view_refused;
        busy_seen_q <= {1'b0, view_busy};
        ready_seen_q <= {1'b0, repair_done};
      end else if (update_age_q[0]) begin
        busy_seen_q[1]  <= view_busy;
        ready_seen_q[1] <= repair_done;
      end
    end
  end

  wire update_due = update_age_q[FR_UPD_GAP-1];
  wire may_refuse = (|busy_seen_q) || (start_q && !(&ready_seen_q));
  wire must_refuse = (&busy_seen_q) || (start_q && !(|ready_seen_q));
  wire fields_kept = (view_ins_addr == old_ins_addr_q) && (view_ins_data == old_ins_data_q) &&
      (view_bg_index == old_bg_index_q) && (view_bg_data == old_bg_data_q);

  a_update_spacing :
  assert property (@(posedge clk) disable iff (!checking)
      tap_wr_mbist |=> !tap_wr_mbist [* FR_UPD_GAP - 1]);

  a_ignored_update :
  assert property (@(posedge clk) disable iff (!checking)
      update_due && ignored_q |-> view_refused == old_refused_q && fields_kept);

  a_refused_update :
  assert property (@(posedge clk) disable iff (!checking)
      update_due && !ignored_q && view_refused |-> may_refuse && fields_kept);

  a_accepted_update :
  assert property (@(posedge clk) disable iff (!checking)
      update_due && !ignored_q && !view_refused |-> !must_refuse && view_ins_addr == ins_addr_q &&
      view_bg_index == bg_index_q && (!ins_write_q || view_ins_data == ins_data_q) &&
      (!bg_write_q || view_bg_data == bg_stored_q));

  a_start_shows_run :
  assert property (@(posedge clk) disable iff (!checking)
      update_due && start_q && !view_refused |-> view_busy && !view_done && !view_fail);

endmodule

bind fr_mbist fr_mbist_chk u_chk (.*);
