// Test plan cover points, written on unit ports, the head's PATTERN rule and the top segment's status
/* verilator lint_off DECLFILENAME */

// head: drop causes, resync, deferred writes, no PATTERN while unconfigured
module fr_cover_host_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        rh_valid,
    input wire        rh_sop,
    input wire        rh_eop,
    input wire        rh_commit,
    input wire [ 3:0] rh_opcode,
    input wire [63:0] seg_host_rd,
    input wire        host_unconfigured,
    input wire        host_resync
);

  `include "fr_pkt.vh"
  `include "fr_seg.vh"

  // Cover points count once a clock edge has been seen in reset, because the
  // state before it is random. Edges at time zero do not count, because they
  // come from initial values settling.
  logic reset_seen_q;
  initial reset_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && $time != 0) reset_seen_q <= 1'b1;
  end
  wire checking = rst_n && reset_seen_q;

  // drop counters advancing
  localparam DROP_CAUSES = 6;
  logic [DROP_CAUSES*FR_HOST_DROP_W-1:0] drop_q;
  logic [DROP_CAUSES-1:0] advanced;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) drop_q <= '0;
    else drop_q <= seg_host_rd[FR_HOST_DROP_LSB+:DROP_CAUSES*FR_HOST_DROP_W];
  end
  always_comb begin
    for (int c = 0; c < DROP_CAUSES; c++) begin
      advanced[c] = seg_host_rd[FR_HOST_DROP_LSB+FR_HOST_DROP_W*c+:FR_HOST_DROP_W] ==
          drop_q[FR_HOST_DROP_W*c+:FR_HOST_DROP_W] + 1'b1;
    end
  end

  cov_drop_header_crc :
  cover property (@(posedge clk) disable iff (!checking) $past(rst_n) && advanced[0]);

  cov_drop_length_format :
  cover property (@(posedge clk) disable iff (!checking) $past(rst_n) && advanced[1]);

  cov_drop_payload_crc :
  cover property (@(posedge clk) disable iff (!checking) $past(rst_n) && advanced[2]);

  cov_drop_config_rule :
  cover property (@(posedge clk) disable iff (!checking) $past(rst_n) && advanced[3]);

  cov_drop_unconfigured :
  cover property (@(posedge clk) disable iff (!checking) $past(rst_n) && advanced[4]);

  cov_drop_resync :
  cover property (@(posedge clk) disable iff (!checking) $past(rst_n) && advanced[5]);

  cov_resync_entry :
  cover property (@(posedge clk) disable iff (!checking) $past(rst_n) && $rose(host_resync));

  cov_resync_exit :
  cover property (@(posedge clk) disable iff (!checking) $past(rst_n) && $fell(host_resync));

  cov_deferred_host_write :
  cover property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) && $fell(
      seg_host_rd[FR_HOST_PENDING]
  ));

  // PATTERN only while configured and after a committed CONFIG
  logic [3:0] ring_opcode_q;
  logic       config_committed_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_opcode_q      <= 4'd0;
      config_committed_q <= 1'b0;
    end else begin
      if (rh_valid && rh_sop) ring_opcode_q <= rh_opcode;
      if (rh_valid && rh_eop && rh_commit && ring_opcode_q == FR_OP_CONFIG)
        config_committed_q <= 1'b1;
    end
  end

  wire pattern_header = rh_valid && rh_sop && rh_opcode == FR_OP_PATTERN;

  a_pattern_configured :
  assert property (@(posedge clk) disable iff (!checking)
      pattern_header |-> !host_unconfigured && config_committed_q);

endmodule

// capture: pulse counts, timeout, deferred writes
module fr_cover_cap_chk #(
    parameter NUM_DOMAINS = 4
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire [  NUM_DOMAINS-1:0] cap_req,
    input wire [2*NUM_DOMAINS-1:0] cap_pulses,
    input wire [             63:0] seg_cap_rd,
    input wire                     cap_upd_pending
);

  `include "fr_seg.vh"

  logic reset_seen_q;
  initial reset_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && $time != 0) reset_seen_q <= 1'b1;
  end
  wire checking = rst_n && reset_seen_q;

  logic [NUM_DOMAINS-1:0] req_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) req_q <= '0;
    else req_q <= cap_req;
  end

  // a request rising with each pulse count, on any domain
  logic [3:0] raised;
  always_comb begin
    raised = 4'd0;
    for (int d = 0; d < NUM_DOMAINS; d++) begin
      if (cap_req[d] && !req_q[d]) raised[cap_pulses[2*d+:2]] = 1'b1;
    end
  end

  cov_capture_pulses_1 :
  cover property (@(posedge clk) disable iff (!checking) raised[0]);

  cov_capture_pulses_2 :
  cover property (@(posedge clk) disable iff (!checking) raised[1]);

  cov_capture_pulses_3 :
  cover property (@(posedge clk) disable iff (!checking) raised[2]);

  cov_capture_pulses_4 :
  cover property (@(posedge clk) disable iff (!checking) raised[3]);

  cov_capture_timeout :
  cover property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) && $rose(
      seg_cap_rd[FR_CAP_TIMEOUT_STICKY]
  ));

  cov_deferred_cap_write :
  cover property (@(posedge clk) disable iff (!checking) $past(rst_n) && $fell(cap_upd_pending));

endmodule

// March sequencer: operations and addressing orders
module fr_cover_mbist_chk (
    input wire        clk,
    input wire        rst_n,
    input wire        mb_cmd_en,
    input wire        mb_cmd_we,
    input wire [10:0] mb_cmd_row,
    input wire [ 3:0] mb_cmd_col,
    input wire        mb_cmd_data0,
    input wire        mb_rd1_en,
    input wire        mb_rd1_exp0
);

  logic reset_seen_q;
  initial reset_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && $time != 0) reset_seen_q <= 1'b1;
  end
  wire         checking = rst_n && reset_seen_q;

  // previous command address and the run of operations at one address
  logic        last_valid_q;
  logic [10:0] last_row_q;
  logic [ 3:0] last_col_q;
  logic [ 2:0] same_run_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      last_valid_q <= 1'b0;
      last_row_q   <= '0;
      last_col_q   <= '0;
      same_run_q   <= '0;
    end else if (mb_cmd_en) begin
      last_valid_q <= 1'b1;
      last_row_q   <= mb_cmd_row;
      last_col_q   <= mb_cmd_col;
      if (last_valid_q && mb_cmd_row == last_row_q && mb_cmd_col == last_col_q) begin
        if (same_run_q != 3'd7) same_run_q <= same_run_q + 1'b1;
      end else begin
        same_run_q <= 3'd1;
      end
    end else begin
      last_valid_q <= 1'b0;
    end
  end

  wire step = mb_cmd_en && last_valid_q;

  cov_march_write_0 :
  cover property (@(posedge clk) disable iff (!checking) mb_cmd_en && mb_cmd_we && !mb_cmd_data0);

  cov_march_write_1 :
  cover property (@(posedge clk) disable iff (!checking) mb_cmd_en && mb_cmd_we && mb_cmd_data0);

  cov_march_read_0 :
  cover property (@(posedge clk) disable iff (!checking) mb_rd1_en && !mb_rd1_exp0);

  cov_march_read_1 :
  cover property (@(posedge clk) disable iff (!checking) mb_rd1_en && mb_rd1_exp0);

  cov_march_four_operations :
  cover property (@(posedge clk) disable iff (!checking)
      step && mb_cmd_row == last_row_q && mb_cmd_col == last_col_q && same_run_q == 3'd3);

  cov_order_row_up :
  cover property (@(posedge clk) disable iff (!checking)
      step && mb_cmd_col == last_col_q && mb_cmd_row == last_row_q + 1'b1);

  cov_order_row_down :
  cover property (@(posedge clk) disable iff (!checking)
      step && mb_cmd_col == last_col_q && mb_cmd_row + 1'b1 == last_row_q);

  cov_order_column_up :
  cover property (@(posedge clk) disable iff (!checking)
      step && mb_cmd_row == last_row_q && mb_cmd_col == last_col_q + 1'b1);

  cov_order_column_down :
  cover property (@(posedge clk) disable iff (!checking)
      step && mb_cmd_row == last_row_q && mb_cmd_col + 1'b1 == last_col_q);

endmodule

// collar: compares at each read latency
module fr_cover_coll_chk #(
    parameter LATENCY = 1
) (
    input wire clk,
    input wire rst_n,
    input wire cf_valid
);

  logic reset_seen_q;
  initial reset_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && $time != 0) reset_seen_q <= 1'b1;
  end
  wire checking = rst_n && reset_seen_q;

  if (LATENCY == 1) begin : g_latency_1
    cov_read_latency_1 :
    cover property (@(posedge clk) disable iff (!checking) cf_valid);
  end else begin : g_latency_2
    cov_read_latency_2 :
    cover property (@(posedge clk) disable iff (!checking) cf_valid);
  end

endmodule

// repair analysis: outcomes and fails on used spares
module fr_cover_bira_chk (
    input wire       clk,
    input wire       rst_n,
    input wire       gf_valid,
    input wire [1:0] gf_hit,
    input wire       br_done,
    input wire [1:0] br_status
);

  logic reset_seen_q;
  initial reset_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && $time != 0) reset_seen_q <= 1'b1;
  end
  wire checking = rst_n && reset_seen_q;

  cov_bira_clean :
  cover property (@(posedge clk) disable iff (!checking) br_done && br_status == 2'd1);

  cov_bira_repaired :
  cover property (@(posedge clk) disable iff (!checking) br_done && br_status == 2'd2);

  cov_bira_unrepairable :
  cover property (@(posedge clk) disable iff (!checking) br_done && br_status == 2'd3);

  cov_fail_on_used_spare :
  cover property (@(posedge clk) disable iff (!checking) gf_valid && gf_hit != 2'd0);

endmodule

// fuse controller: full array and damaged records at reload
module fr_cover_fuse_chk (
    input wire clk,
    input wire rst_n,
    input wire repair_done,
    input wire fuse_full,
    input wire fuse_flag_any
);

  logic reset_seen_q;
  initial reset_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && $time != 0) reset_seen_q <= 1'b1;
  end
  wire checking = rst_n && reset_seen_q;

  cov_fuse_full :
  cover property (@(posedge clk) disable iff (!checking) $past(rst_n) && $rose(fuse_full));

  cov_damaged_record :
  cover property (@(posedge clk) disable iff (!checking) $past(
      rst_n
  ) && $rose(
      repair_done
  ) && fuse_flag_any);

endmodule

// decompressor: two steps for one slot
module fr_cover_dcmp_chk (
    input wire clk,
    input wire step
);

  logic [1:0] step_q;
  always_ff @(posedge clk) step_q <= {step_q[0], step};

  cov_two_step_slot :
  cover property (@(posedge clk) step && (step_q[0] || step_q[1]));

endmodule

// top segment: CLEAR within the update gap, and unit status shown in the same cycle
module fr_cover_top_chk (
    input wire         clk,
    input wire         rst_n,
    input wire [  6:0] upd_valid,
    input wire [113:0] upd_data,
    input wire [ 31:0] seg_top_rd,
    input wire [ 63:0] seg_host_rd,
    input wire [ 63:0] seg_cap_rd,
    input wire [ 95:0] seg_mbist_rd,
    input wire [ 95:0] seg_bira_rd,
    input wire [ 63:0] seg_fuse_rd,
    input wire [175:0] seg_lbist_rd
);

  `include "fr_seg.vh"
  `include "fr_axi.vh"

  logic reset_seen_q;
  initial reset_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && $time != 0) reset_seen_q <= 1'b1;
  end
  wire  checking = rst_n && reset_seen_q;

  // some memory's last status is unrepairable
  logic unrepairable;
  always_comb begin
    unrepairable = 1'b0;
    for (int m = 0; m < FR_BR_STATUS_W / 2; m++) begin
      if (seg_bira_rd[FR_BR_STATUS_LSB+2*m+:2] == 2'd3) unrepairable = 1'b1;
    end
  end

  wire clear = upd_valid[FR_SEG_TOP] && upd_data[FR_TOP_CLEAR];

  a_update_spacing :
  assert property (@(posedge clk) disable iff (!checking) |upd_valid |-> $onehot(
      upd_valid
  ) ##1 (upd_valid == '0) [* FR_UPD_GAP - 1]);

  a_clear_in_gap :
  assert property (@(posedge clk) disable iff (!checking)
      clear |-> ##FR_UPD_GAP !seg_top_rd[FR_TOP_CLK_RESET_SEEN]);

  a_top_follows_units :
  assert property (@(posedge clk) disable iff (!checking)
      seg_top_rd[FR_TOP_MBIST_BUSY] == seg_mbist_rd[FR_MB_BUSY] &&
      seg_top_rd[FR_TOP_MBIST_DONE] == seg_mbist_rd[FR_MB_DONE] &&
      seg_top_rd[FR_TOP_MBIST_FAIL] == seg_mbist_rd[FR_MB_FAIL] &&
      seg_top_rd[FR_TOP_REPAIR_DONE] == seg_fuse_rd[FR_FU_REPAIR_DONE] &&
      seg_top_rd[FR_TOP_UNREPAIRABLE] == unrepairable &&
      seg_top_rd[FR_TOP_FUSE_FULL] == seg_fuse_rd[FR_FU_FULL] &&
      seg_top_rd[FR_TOP_FUSE_PROG_ERR] == seg_fuse_rd[FR_FU_PROG_ERR] &&
      seg_top_rd[FR_TOP_FUSE_FLAG] == (seg_fuse_rd[FR_FU_FLAGS_LSB+:FR_FU_FLAGS_W] != '0) &&
      seg_top_rd[FR_TOP_CAP_FAULT] == (seg_cap_rd[FR_CAP_TIMEOUT_STICKY] ||
      seg_cap_rd[FR_CAP_DEAD_LSB+:FR_CAP_DEAD_W] != '0) &&
      seg_top_rd[FR_TOP_HOST_UNCONFIGURED] == seg_host_rd[FR_HOST_UNCONFIGURED] &&
      seg_top_rd[FR_TOP_HOST_RESYNC] == seg_host_rd[FR_HOST_RESYNC] &&
      seg_top_rd[FR_TOP_REFUSED] == (seg_mbist_rd[FR_MB_REFUSED] || seg_fuse_rd[FR_FU_REFUSED]) &&
      seg_top_rd[FR_TOP_PENDING] == (seg_host_rd[FR_HOST_PENDING] || seg_cap_rd[FR_CAP_PENDING]) &&
      seg_top_rd[FR_TOP_LBIST_BUSY] == seg_lbist_rd[FR_LB_BUSY] &&
      seg_top_rd[FR_TOP_LBIST_FAIL] == seg_lbist_rd[FR_LB_FAIL]);

  cov_updates_at_gap :
  cover property (@(posedge clk) disable iff (!checking) |upd_valid ##FR_UPD_GAP |upd_valid);

endmodule

bind fr_host fr_cover_host_chk u_cov (
    .clk              (clk),
    .rst_n            (rst_n),
    .rh_valid         (rh_valid),
    .rh_sop           (rh_sop),
    .rh_eop           (rh_eop),
    .rh_commit        (rh_commit),
    .rh_opcode        (rh_data[31:28]),
    .seg_host_rd      (seg_host_rd),
    .host_unconfigured(host_unconfigured),
    .host_resync      (host_resync)
);

bind fr_cap fr_cover_cap_chk #(
    .NUM_DOMAINS(NUM_DOMAINS)
) u_cov (
    .clk            (clk),
    .rst_n          (rst_n),
    .cap_req        (cap_req),
    .cap_pulses     (cap_pulses),
    .seg_cap_rd     (seg_cap_rd),
    .cap_upd_pending(cap_upd_pending)
);

bind fr_mbist fr_cover_mbist_chk u_cov (
    .clk         (clk),
    .rst_n       (rst_n),
    .mb_cmd_en   (mb_cmd_en),
    .mb_cmd_we   (mb_cmd_we),
    .mb_cmd_row  (mb_cmd_row),
    .mb_cmd_col  (mb_cmd_col),
    .mb_cmd_data0(mb_cmd_data[0]),
    .mb_rd1_en   (mb_rd1_en),
    .mb_rd1_exp0 (mb_rd1_exp[0])
);

bind fr_coll fr_cover_coll_chk #(
    .LATENCY(LATENCY)
) u_cov (
    .clk     (clk),
    .rst_n   (rst_n),
    .cf_valid(cf_valid)
);

bind fr_bira fr_cover_bira_chk u_cov (
    .clk      (clk),
    .rst_n    (rst_n),
    .gf_valid (gf_valid),
    .gf_hit   (gf_hit),
    .br_done  (br_done),
    .br_status(br_status)
);

bind fr_fuse fr_cover_fuse_chk u_cov (
    .clk          (clk),
    .rst_n        (rst_n),
    .repair_done  (repair_done),
    .fuse_full    (fuse_full),
    .fuse_flag_any(fuse_flag_any)
);

bind fr_dcmp fr_cover_dcmp_chk u_cov (
    .clk (clk),
    .step(step)
);

bind fr_top fr_cover_top_chk u_cov_top (
    .clk         (clk),
    .rst_n       (clk_rst_n),
    .upd_valid   (upd_valid),
    .upd_data    (upd_data),
    .seg_top_rd  (seg_top_rd),
    .seg_host_rd (seg_host_rd),
    .seg_cap_rd  (seg_cap_rd),
    .seg_mbist_rd(seg_mbist_rd),
    .seg_bira_rd (seg_bira_rd),
    .seg_fuse_rd (seg_fuse_rd),
    .seg_lbist_rd(seg_lbist_rd)
);
