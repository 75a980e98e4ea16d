module fr_tap (
    tck,
    trst_n,
    tms,
    tdi,
    tdo,
    tdo_en,
    clk,
    rst_n,
    tap_wr_valid,
    tap_wr_data,
    tap_upd_count,
    seg_top_rd,
    seg_host_rd,
    seg_cap_rd,
    seg_mbist_rd,
    seg_bira_rd,
    seg_fuse_rd
);

`include "fr_seg.vh"

  parameter [31:0] IDCODE = 32'h1F0D_F001;

  // TCK side
  input wire tck;
  input wire trst_n;
  input wire tms;
  input wire tdi;
  output wire tdo;
  output wire tdo_en;

  // clk side
  input wire clk;
  input wire rst_n;
  output wire [FR_NUM_SEGS-1:0] tap_wr_valid;
  output wire [FR_SEG_WR_MAX-1:0] tap_wr_data;
  output wire [FR_TOP_UPD_COUNT_W-1:0] tap_upd_count;
  input wire [FR_SEG_TOP_W-1:0] seg_top_rd;
  input wire [FR_SEG_HOST_W-1:0] seg_host_rd;
  input wire [FR_SEG_CAP_W-1:0] seg_cap_rd;
  input wire [FR_SEG_MBIST_W-1:0] seg_mbist_rd;
  input wire [FR_SEG_BIRA_W-1:0] seg_bira_rd;
  input wire [FR_SEG_FUSE_W-1:0] seg_fuse_rd;

endmodule
