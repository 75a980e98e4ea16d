module fr_cap (
    clk,
    rst_n,
    cap_start,
    cap_done,
    cap_fault,
    cap_busy,
    scan_en,
    cap_req,
    cap_pulses,
    cap_ack,
    tap_wr_cap,
    tap_wr_cap_data,
    seg_cap_rd,
    cap_upd_pending,
    host_quiet,
    cap_fault_any
);

`include "fr_pkt.vh"
`include "fr_seg.vh"

  parameter NUM_DOMAINS = 4;

  input wire clk;
  input wire rst_n;

  // host
  input wire cap_start;
  output wire cap_done;
  output wire cap_fault;
  output wire cap_busy;

  // scan enable and clock controllers
  output wire scan_en;
  output wire [NUM_DOMAINS-1:0] cap_req;
  output wire [FR_CAP_PULSE_W*NUM_DOMAINS-1:0] cap_pulses;
  input wire [NUM_DOMAINS-1:0] cap_ack;

  // segment network
  input wire tap_wr_cap;
  input wire [FR_SEG_CAP_WR_W-1:0] tap_wr_cap_data;
  output wire [FR_SEG_CAP_W-1:0] seg_cap_rd;
  output wire cap_upd_pending;
  input wire host_quiet;

  output wire cap_fault_any;

endmodule
