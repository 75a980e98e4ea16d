module fr_bira (
    clk,
    rst_n,
    mb_step,
    mb_step_start,
    mb_step_end,
    cur_repair,
    gf_valid,
    gf_row,
    gf_bits,
    gf_hit,
    br_done,
    br_status,
    br_repair,
    br_changed
);

`include "fr_mem.vh"
`include "fr_build.vh"

  parameter GROUP = 0;
  parameter NUM_MEMS = 8;
  parameter [32*16-1:0] MEM_LIST = {32 * 16{1'b0}};

`include "fr_mem_fn.vh"

  input wire clk;
  input wire rst_n;
  input wire [FR_STEP_W-1:0] mb_step;
  input wire mb_step_start;
  input wire mb_step_end;
  input wire [FR_REP_W-1:0] cur_repair;

  // fail record
  input wire gf_valid;
  input wire [FR_ROW_W-1:0] gf_row;
  input wire [FR_DATA_MAX-1:0] gf_bits;
  input wire [1:0] gf_hit;

  // result
  output wire br_done;
  output wire [1:0] br_status;
  output wire [FR_REP_W-1:0] br_repair;
  output wire br_changed;

endmodule
