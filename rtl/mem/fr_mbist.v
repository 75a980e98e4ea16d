module fr_mbist (
    clk,
    rst_n,
    repair_done,
    tap_wr_mbist,
    tap_wr_mbist_data,
    seg_mbist_rd,
    mem_fail,
    mb_test,
    mb_run_start,
    mb_step,
    mb_step_start,
    mb_step_end,
    mb_cmd_en,
    mb_cmd_we,
    mb_cmd_row,
    mb_cmd_col,
    mb_cmd_data,
    mb_rd1_en,
    mb_rd1_row,
    mb_rd1_col,
    mb_rd1_exp,
    mb_rd2_en,
    mb_rd2_row,
    mb_rd2_col,
    mb_rd2_exp,
    fu_step_done,
    mbist_busy,
    mbist_done,
    mbist_fail
);

`include "fr_mem.vh"
`include "fr_seg.vh"

  parameter NUM_MEMS = 8;
  parameter [32*16-1:0] MEM_LIST = {32 * 16{1'b0}};

`include "fr_mem_fn.vh"

  input wire clk;
  input wire rst_n;
  input wire repair_done;

  // segment network
  input wire tap_wr_mbist;
  input wire [FR_SEG_MBIST_WR_W-1:0] tap_wr_mbist_data;
  output wire [FR_SEG_MBIST_W-1:0] seg_mbist_rd;
  input wire [FR_MAX_MEMS-1:0] mem_fail;

  // step control
  output wire mb_test;
  output wire mb_run_start;
  output wire [FR_STEP_W-1:0] mb_step;
  output wire mb_step_start;
  output wire mb_step_end;

  // command broadcast
  output wire mb_cmd_en;
  output wire mb_cmd_we;
  output wire [FR_ROW_W-1:0] mb_cmd_row;
  output wire [FR_COL_W-1:0] mb_cmd_col;
  output wire [FR_DATA_MAX-1:0] mb_cmd_data;

  // read compare, delayed for latency 1 and 2
  output wire mb_rd1_en;
  output wire [FR_ROW_W-1:0] mb_rd1_row;
  output wire [FR_COL_W-1:0] mb_rd1_col;
  output wire [FR_DATA_MAX-1:0] mb_rd1_exp;
  output wire mb_rd2_en;
  output wire [FR_ROW_W-1:0] mb_rd2_row;
  output wire [FR_COL_W-1:0] mb_rd2_col;
  output wire [FR_DATA_MAX-1:0] mb_rd2_exp;

  input wire fu_step_done;
  output wire mbist_busy;
  output wire mbist_done;
  output wire mbist_fail;

endmodule
