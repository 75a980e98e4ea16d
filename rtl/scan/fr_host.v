module fr_host (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_data,
    rh_valid,
    rh_sop,
    rh_eop,
    rh_commit,
    rh_data,
    rt_valid,
    rt_sop,
    rt_eop,
    rt_commit,
    rt_data,
    cap_start,
    cap_done,
    cap_fault,
    cap_upd_pending,
    host_quiet,
    tap_wr_host,
    tap_wr_host_data,
    seg_host_rd,
    host_unconfigured,
    host_resync
);

`include "fr_pkt.vh"
`include "fr_seg.vh"

  parameter NUM_NODES = 16;

  input wire clk;
  input wire rst_n;

  // pads
  input wire in_valid;
  output wire in_ready;
  input wire [FR_WORD_W-1:0] in_data;
  output wire out_valid;
  output wire [FR_WORD_W-1:0] out_data;

  // ring head
  output wire rh_valid;
  output wire rh_sop;
  output wire rh_eop;
  output wire rh_commit;
  output wire [FR_WORD_W-1:0] rh_data;

  // ring tail
  input wire rt_valid;
  input wire rt_sop;
  input wire rt_eop;
  input wire rt_commit;
  input wire [FR_WORD_W-1:0] rt_data;

  // capture sequencer
  output wire cap_start;
  input wire cap_done;
  input wire cap_fault;
  input wire cap_upd_pending;
  output wire host_quiet;

  // segment network
  input wire tap_wr_host;
  input wire [FR_SEG_HOST_WR_W-1:0] tap_wr_host_data;
  output wire [FR_SEG_HOST_W-1:0] seg_host_rd;

  output wire host_unconfigured;
  output wire host_resync;

endmodule
