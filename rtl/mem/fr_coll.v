module fr_coll (
    clk,
    rst_n,
    fn_en,
    fn_we,
    fn_addr,
    fn_wdata,
    fn_rdata,
    mb_test,
    mb_step,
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
    cf_valid,
    cf_bits,
    cf_hit,
    rc_shift,
    rc_si,
    rc_so
);

`include "fr_mem.vh"
`include "fr_build.vh"

  parameter ROWS = 256;
  parameter ROW_BITS = 8;
  parameter COL_BITS = 2;
  parameter WIDTH = 64;
  parameter PCOL_BITS = 7;
  parameter LATENCY = 1;
  parameter GROUP = 0;
  parameter STEP = 0;

  input wire clk;
  input wire rst_n;

  // functional port
  input wire fn_en;
  input wire fn_we;
  input wire [FR_ADDR_W-1:0] fn_addr;
  input wire [WIDTH-1:0] fn_wdata;
  output wire [WIDTH-1:0] fn_rdata;

  // MBIST broadcast
  input wire mb_test;
  input wire [FR_STEP_W-1:0] mb_step;
  input wire mb_cmd_en;
  input wire mb_cmd_we;
  input wire [FR_ROW_W-1:0] mb_cmd_row;
  input wire [FR_COL_W-1:0] mb_cmd_col;
  input wire [WIDTH-1:0] mb_cmd_data;
  input wire mb_rd1_en;
  input wire [FR_ROW_W-1:0] mb_rd1_row;
  input wire [FR_COL_W-1:0] mb_rd1_col;
  input wire [WIDTH-1:0] mb_rd1_exp;
  input wire mb_rd2_en;
  input wire [FR_ROW_W-1:0] mb_rd2_row;
  input wire [FR_COL_W-1:0] mb_rd2_col;
  input wire [WIDTH-1:0] mb_rd2_exp;

  // fail capture
  output wire cf_valid;
  output wire [WIDTH-1:0] cf_bits;
  output wire [1:0] cf_hit;

  // repair chain
  input wire rc_shift;
  input wire rc_si;
  output wire rc_so;

endmodule
