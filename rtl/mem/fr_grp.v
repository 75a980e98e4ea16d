module fr_grp (
    clk,
    rst_n,
    mb_test,
    mb_run_start,
    mb_step,
    mb_rd1_row,
    mb_rd2_row,
    cf_valid,
    cf_bits,
    cf_hit,
    gf_valid,
    gf_row,
    gf_bits,
    gf_hit,
    mem_fail
);

`include "fr_mem.vh"

  parameter GROUP = 0;
  parameter NUM_MEMS = 8;
  parameter [32*16-1:0] MEM_LIST = {32 * 16{1'b0}};

`include "fr_mem_fn.vh"

  input wire clk;
  input wire rst_n;
  input wire mb_test;
  input wire mb_run_start;
  input wire [FR_STEP_W-1:0] mb_step;
  input wire [FR_ROW_W-1:0] mb_rd1_row;
  input wire [FR_ROW_W-1:0] mb_rd2_row;

  // every collar's fail capture
  input wire [NUM_MEMS-1:0] cf_valid;
  input wire [FR_DATA_MAX*NUM_MEMS-1:0] cf_bits;
  input wire [2*NUM_MEMS-1:0] cf_hit;

  // fail record to BIRA
  output wire gf_valid;
  output wire [FR_ROW_W-1:0] gf_row;
  output wire [FR_DATA_MAX-1:0] gf_bits;
  output wire [1:0] gf_hit;

  // sticky fail of this group's memories
  output wire [FR_MAX_MEMS-1:0] mem_fail;

endmodule
