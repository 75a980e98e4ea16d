// Update bus testbench: the units that decode segment updates, on one bus that cocotb drives.
// BIRA answers every MBIST step end with the results that cocotb sets.
module fr_upd_tb #(
    parameter NUM_MEMS = 2,
    // memory 0 of 64 x 32 in group 0 and memory 1 of 128 x 8 in group 3, both in step 0
    parameter [32*16-1:0] MEM_LIST = {{14{32'h0000_0000}}, 32'h0608_2020, 32'h0120_2010}
) (
    input  wire         clk,
    input  wire         rst_n,
    input  wire [  6:0] upd_valid,
    input  wire [113:0] upd_data,
    input  wire         host_quiet,
    input  wire         lb_quiet,
    input  wire         lb_geo_ok,
    input  wire [  7:0] br_status,
    input  wire [175:0] br_repair,
    output wire [ 63:0] seg_cap_rd,
    output wire [ 95:0] seg_mbist_rd,
    output wire [ 95:0] seg_bira_rd,
    output wire [ 63:0] seg_fuse_rd,
    output wire [175:0] seg_lbist_rd,
    output wire         repair_done
);

  // capture sequencer, never started
  wire       cap_done;
  wire       cap_fault;
  wire       cap_busy;
  wire       scan_en;
  wire [3:0] cap_req;
  wire [7:0] cap_pulses;
  wire       cap_upd_pending;
  wire       cap_hs_idle;
  wire       cap_fault_any;

  fr_cap #(
      .NUM_DOMAINS(4)
  ) u_cap (
      .clk            (clk),
      .rst_n          (rst_n),
      .cap_start      (1'b0),
      .cap_done       (cap_done),
      .cap_fault      (cap_fault),
      .cap_busy       (cap_busy),
      .scan_en        (scan_en),
      .cap_req        (cap_req),
      .cap_pulses     (cap_pulses),
      .cap_ack        (4'b0000),
      .tap_wr_cap     (upd_valid[2]),
      .tap_wr_cap_data(upd_data[52:0]),
      .seg_cap_rd     (seg_cap_rd),
      .cap_upd_pending(cap_upd_pending),
      .host_quiet     (host_quiet),
      .cap_hs_idle    (cap_hs_idle),
      .cap_fault_any  (cap_fault_any)
  );

  // logic BIST, its packets never taken
  wire        lb_pending;
  wire        lb_active;
  wire        lb_valid;
  wire [31:0] lb_data;
  wire        lbist_busy;
  wire        lbist_fail;

  fr_lbist u_lbist (
      .clk              (clk),
      .rst_n            (rst_n),
      .tap_wr_lbist     (upd_valid[6]),
      .tap_wr_lbist_data(upd_data[113:0]),
      .seg_lbist_rd     (seg_lbist_rd),
      .lb_pending       (lb_pending),
      .lb_quiet         (lb_quiet),
      .lb_geo_ok        (lb_geo_ok),
      .lb_pattern_len   (16'd4),
      .lb_flush_len     (16'd2),
      .lb_active        (lb_active),
      .lb_valid         (lb_valid),
      .lb_data          (lb_data),
      .lb_pop           (1'b0),
      .ret_valid        (1'b0),
      .ret_data         (32'd0),
      .ret_sop          (1'b0),
      .ret_eop          (1'b0),
      .cap_fault        (1'b0),
      .lbist_busy       (lbist_busy),
      .lbist_fail       (lbist_fail)
  );

  // MBIST, with no collars behind it
  wire         mb_test;
  wire         mb_run_start;
  wire [  3:0] mb_step;
  wire         mb_step_start;
  wire         mb_step_end;
  wire         mb_cmd_en;
  wire         mb_cmd_we;
  wire [ 10:0] mb_cmd_row;
  wire [  3:0] mb_cmd_col;
  wire [143:0] mb_cmd_data;
  wire         mb_rd1_en;
  wire [ 10:0] mb_rd1_row;
  wire [  3:0] mb_rd1_col;
  wire [143:0] mb_rd1_exp;
  wire         mb_rd2_en;
  wire [ 10:0] mb_rd2_row;
  wire [  3:0] mb_rd2_col;
  wire [143:0] mb_rd2_exp;
  wire         fu_step_done;
  wire         mbist_busy;
  wire         mbist_done;
  wire         mbist_fail;

  fr_mbist #(
      .NUM_MEMS(NUM_MEMS),
      .MEM_LIST(MEM_LIST)
  ) u_mbist (
      .clk              (clk),
      .rst_n            (rst_n),
      .repair_done      (repair_done),
      .tap_wr_mbist     (upd_valid[3]),
      .tap_wr_mbist_data(upd_data[61:0]),
      .seg_mbist_rd     (seg_mbist_rd),
      .mem_fail         (16'd0),
      .mb_test          (mb_test),
      .mb_run_start     (mb_run_start),
      .mb_step          (mb_step),
      .mb_step_start    (mb_step_start),
      .mb_step_end      (mb_step_end),
      .mb_cmd_en        (mb_cmd_en),
      .mb_cmd_we        (mb_cmd_we),
      .mb_cmd_row       (mb_cmd_row),
      .mb_cmd_col       (mb_cmd_col),
      .mb_cmd_data      (mb_cmd_data),
      .mb_rd1_en        (mb_rd1_en),
      .mb_rd1_row       (mb_rd1_row),
      .mb_rd1_col       (mb_rd1_col),
      .mb_rd1_exp       (mb_rd1_exp),
      .mb_rd2_en        (mb_rd2_en),
      .mb_rd2_row       (mb_rd2_row),
      .mb_rd2_col       (mb_rd2_col),
      .mb_rd2_exp       (mb_rd2_exp),
      .fu_step_done     (fu_step_done),
      .mbist_busy       (mbist_busy),
      .mbist_done       (mbist_done),
      .mbist_fail       (mbist_fail)
  );

  // every group reports a cycle after the step end
  reg [3:0] br_done_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) br_done_q <= 4'b0000;
    else br_done_q <= {4{mb_step_end}};
  end

  // fuse controller and OTP model, the repair chain closed on itself
  wire [  6:0] otp_addr;
  wire [  4:0] otp_bit;
  wire         otp_prog;
  wire         otp_sense;
  wire [ 31:0] otp_rdata;
  wire         rc_shift;
  wire         rc_chain;
  wire [175:0] cur_repair;
  wire         fuse_full;
  wire         fuse_prog_err;
  wire         fuse_flag_any;
  wire         unrepairable_any;

  fr_fuse #(
      .NUM_MEMS(NUM_MEMS),
      .MEM_LIST(MEM_LIST)
  ) u_fuse (
      .clk             (clk),
      .rst_n           (rst_n),
      .otp_addr        (otp_addr),
      .otp_bit         (otp_bit),
      .otp_prog        (otp_prog),
      .otp_sense       (otp_sense),
      .otp_rdata       (otp_rdata),
      .rc_shift        (rc_shift),
      .rc_si           (rc_chain),
      .rc_so           (rc_chain),
      .mb_step         (mb_step),
      .mbist_busy      (mbist_busy),
      .br_done         (br_done_q),
      .br_status       (br_status),
      .br_repair       (br_repair),
      .br_changed      (4'b0000),
      .cur_repair      (cur_repair),
      .fu_step_done    (fu_step_done),
      .repair_done     (repair_done),
      .tap_wr_fuse     (upd_valid[5]),
      .tap_wr_fuse_data(upd_data[13:0]),
      .seg_fuse_rd     (seg_fuse_rd),
      .tap_wr_bira     (upd_valid[4]),
      .tap_wr_bira_data(upd_data[3:0]),
      .seg_bira_rd     (seg_bira_rd),
      .fuse_full       (fuse_full),
      .fuse_prog_err   (fuse_prog_err),
      .fuse_flag_any   (fuse_flag_any),
      .unrepairable_any(unrepairable_any)
  );

  fr_otp_model u_otp (
      .clk  (clk),
      .addr (otp_addr),
      .bit_ (otp_bit),
      .prog (otp_prog),
      .sense(otp_sense),
      .rdata(otp_rdata)
  );

endmodule
