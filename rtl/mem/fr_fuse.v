module fr_fuse (
    clk,
    rst_n,
    otp_addr,
    otp_bit,
    otp_prog,
    otp_sense,
    otp_rdata,
    rc_shift,
    rc_si,
    rc_so,
    mb_step,
    mbist_busy,
    br_done,
    br_status,
    br_repair,
    br_changed,
    cur_repair,
    fu_step_done,
    repair_done,
    tap_wr_fuse,
    tap_wr_fuse_data,
    seg_fuse_rd,
    tap_wr_bira,
    tap_wr_bira_data,
    seg_bira_rd,
    fuse_full,
    fuse_prog_err,
    fuse_flag_any,
    unrepairable_any
);

`include "fr_mem.vh"
`include "fr_seg.vh"
`include "fr_build.vh"

  parameter NUM_MEMS = 8;
  parameter [32*16-1:0] MEM_LIST = {32 * 16{1'b0}};

`include "fr_mem_fn.vh"

  input wire clk;
  input wire rst_n;

  // OTP macro
  output wire [FR_OTP_ADDR_W-1:0] otp_addr;
  output wire [FR_OTP_BIT_W-1:0] otp_bit;
  output wire otp_prog;
  output wire otp_sense;
  input wire [FR_OTP_WORD_W-1:0] otp_rdata;

  // repair chain
  output wire rc_shift;
  output wire rc_si;
  input wire rc_so;

  // MBIST steps and BIRA results
  input wire [FR_STEP_W-1:0] mb_step;
  input wire mbist_busy;
  input wire [FR_NUM_GROUPS-1:0] br_done;
  input wire [2*FR_NUM_GROUPS-1:0] br_status;
  input wire [FR_REP_W*FR_NUM_GROUPS-1:0] br_repair;
  input wire [FR_NUM_GROUPS-1:0] br_changed;
  output wire [FR_REP_W*FR_NUM_GROUPS-1:0] cur_repair;
  output wire fu_step_done;
  output wire repair_done;

  // segment network
  input wire tap_wr_fuse;
  input wire [FR_SEG_FUSE_WR_W-1:0] tap_wr_fuse_data;
  output wire [FR_SEG_FUSE_W-1:0] seg_fuse_rd;
  input wire tap_wr_bira;
  input wire [FR_SEG_BIRA_WR_W-1:0] tap_wr_bira_data;
  output wire [FR_SEG_BIRA_W-1:0] seg_bira_rd;

  output wire fuse_full;
  output wire fuse_prog_err;
  output wire fuse_flag_any;
  output wire unrepairable_any;

endmodule
