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
    input wire rd2_flip_q
);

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

endmodule

bind fr_mbist fr_mbist_chk u_chk (.*);
