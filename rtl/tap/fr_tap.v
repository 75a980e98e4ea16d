// IEEE 1149.1 TAP with IDCODE, BYPASS, SNAPSHOT and the SEGNET segment network.
// Segment updates are held on the TCK side at Update-DR and cross to clk one at a
// time through a handshake, where each pulses its tap_wr_valid bit for one cycle.
// The clk side read views cross the other way as one snapshot, refreshed all the
// time, and Capture-DR reads the latest copy, or the clk side's reset state.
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
    seg_fuse_rd,
    seg_lbist_rd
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
  input wire [FR_SEG_LBIST_W-1:0] seg_lbist_rd;

  localparam SEG_ID_W = 3;
  localparam UPD_W = SEG_ID_W + FR_SEG_WR_MAX;
  localparam SNAP_W = FR_SEG_TOP_W + FR_SEG_HOST_W + FR_SEG_CAP_W + FR_SEG_MBIST_W +
      FR_SEG_BIRA_W + FR_SEG_FUSE_W + FR_SEG_LBIST_W;
  localparam DR_W = 32;

  // read view offsets, segment 0 at bit 0
  localparam HOST_LSB = FR_SEG_TOP_W;
  localparam CAP_LSB = HOST_LSB + FR_SEG_HOST_W;
  localparam MBIST_LSB = CAP_LSB + FR_SEG_CAP_W;
  localparam BIRA_LSB = MBIST_LSB + FR_SEG_MBIST_W;
  localparam FUSE_LSB = BIRA_LSB + FR_SEG_BIRA_W;

  // One segment's read view while the clk side is in reset, at its place in
  // the snapshot. Write fields take their reset values, the reset-seen and
  // unconfigured bits read 1 and every other bit reads 0.
  function [SNAP_W-1:0] reset_view;
    input integer index;
    begin
      reset_view = {SNAP_W{1'b0}};
      case (index)
        FR_SEG_TOP: begin
          reset_view[FR_TOP_CLK_RESET_SEEN]    = 1'b1;
          reset_view[FR_TOP_HOST_UNCONFIGURED] = 1'b1;
        end
        FR_SEG_HOST: begin
          reset_view[HOST_LSB+FR_HOST_UNCONFIGURED] = 1'b1;
        end
        FR_SEG_CAP: begin
          reset_view[CAP_LSB+FR_CAP_SETTLE_LSB+:FR_CAP_SETTLE_W] =
              FR_CAP_SETTLE_RESET[FR_CAP_SETTLE_W-1:0];
          reset_view[CAP_LSB+FR_CAP_WINDOW_LSB+:FR_CAP_WINDOW_W] =
              FR_CAP_WINDOW_RESET[FR_CAP_WINDOW_W-1:0];
          reset_view[CAP_LSB+FR_CAP_TIMEOUT_LSB+:FR_CAP_TIMEOUT_W] =
              FR_CAP_TIMEOUT_RESET[FR_CAP_TIMEOUT_W-1:0];
          reset_view[CAP_LSB+FR_CAP_RELEASE_LSB+:FR_CAP_RELEASE_W] =
              FR_CAP_RELEASE_RESET[FR_CAP_RELEASE_W-1:0];
          reset_view[CAP_LSB+FR_CAP_DOMAIN_EN_LSB+:FR_CAP_DOMAIN_EN_W] =
              FR_CAP_DOMAIN_EN_RESET[FR_CAP_DOMAIN_EN_W-1:0];
        end
        FR_SEG_FUSE: begin
          reset_view[FUSE_LSB+FR_FU_PULSE_LSB+:FR_FU_PULSE_W] = FR_FU_PULSE_RESET[FR_FU_PULSE_W-1:0];
          reset_view[FUSE_LSB+FR_FU_SENSE_LSB+:FR_FU_SENSE_W] = FR_FU_SENSE_RESET[FR_FU_SENSE_W-1:0];
        end
        default: begin
        end
      endcase
    end
  endfunction

  // MBIST, BIRA and LBIST views read 0 in reset
  localparam [SNAP_W-1:0] TOP_RESET = reset_view(FR_SEG_TOP);
  localparam [SNAP_W-1:0] HOST_RESET = reset_view(FR_SEG_HOST);
  localparam [SNAP_W-1:0] CAP_RESET = reset_view(FR_SEG_CAP);
  localparam [SNAP_W-1:0] FUSE_RESET = reset_view(FR_SEG_FUSE);
  localparam [SNAP_W-1:0] SNAP_RESET = TOP_RESET | HOST_RESET | CAP_RESET | FUSE_RESET;

  // TAP states, one-hot
  localparam TEST_LOGIC_RESET = 0;
  localparam RUN_TEST_IDLE = 1;
  localparam SELECT_DR = 2;
  localparam CAPTURE_DR = 3;
  localparam SHIFT_DR = 4;
  localparam EXIT1_DR = 5;
  localparam PAUSE_DR = 6;
  localparam EXIT2_DR = 7;
  localparam UPDATE_DR = 8;
  localparam SELECT_IR = 9;
  localparam CAPTURE_IR = 10;
  localparam SHIFT_IR = 11;
  localparam EXIT1_IR = 12;
  localparam PAUSE_IR = 13;
  localparam EXIT2_IR = 14;
  localparam UPDATE_IR = 15;
  localparam NUM_STATES = 16;
  localparam [NUM_STATES-1:0] STATE_RESET = 16'h0001;

  reg [NUM_STATES-1:0] tap_state_q;
  reg [NUM_STATES-1:0] tap_state_d;
  wire tap_state_legal;

  reg [FR_IR_W-1:0] ir_shift_q;
  reg [FR_IR_W-1:0] ir_q;
  wire select_segnet;
  wire select_snapshot;
  wire select_idcode;
  wire select_bypass;

  reg [DR_W-1:0] dr_shift_q;
  reg bypass_q;
  reg dr_tdo;
  reg tdo_q;
  reg tdo_en_q;

  wire tck_rst_n;
  wire seg_tdo;
  wire upd_valid;
  wire upd_ready;
  wire [UPD_W-1:0] upd_data;
  wire [SNAP_W-1:0] snapshot;
  wire [SNAP_W-1:0] snapshot_src;
  wire [SNAP_W-1:0] snapshot_copy;
  wire snapshot_valid;
  wire snapshot_clk_up;
  reg snapshot_live_q;

  wire upd_dst_valid;
  wire [UPD_W-1:0] upd_dst_data;
  wire [SEG_ID_W-1:0] upd_dst_id;
  reg [FR_TOP_UPD_COUNT_W-1:0] upd_count_q;

  // The snapshot is always offered, and the clk side needs no view of trst_n.
  /* verilator lint_off UNUSEDSIGNAL */
  wire snapshot_ready;
  wire upd_tck_up;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar i;

  // TAP controller
  // A state that is not one-hot can only come from a power-up without TRST. We
  // send it to Test-Logic-Reset, so five TMS ones still reset the TAP.
  assign tap_state_legal = (tap_state_q != {NUM_STATES{1'b0}}) &&
      ((tap_state_q & (tap_state_q - 1'b1)) == {NUM_STATES{1'b0}});

  always @(*) begin
    tap_state_d = {NUM_STATES{1'b0}};
    if (!tap_state_legal) begin
      tap_state_d = STATE_RESET;
    end else if (tms) begin
      tap_state_d[TEST_LOGIC_RESET] = tap_state_q[TEST_LOGIC_RESET] | tap_state_q[SELECT_IR];
      tap_state_d[SELECT_DR] = tap_state_q[RUN_TEST_IDLE] | tap_state_q[UPDATE_DR] |
          tap_state_q[UPDATE_IR];
      tap_state_d[SELECT_IR] = tap_state_q[SELECT_DR];
      tap_state_d[EXIT1_DR] = tap_state_q[CAPTURE_DR] | tap_state_q[SHIFT_DR];
      tap_state_d[EXIT2_DR] = tap_state_q[PAUSE_DR];
      tap_state_d[UPDATE_DR] = tap_state_q[EXIT1_DR] | tap_state_q[EXIT2_DR];
      tap_state_d[EXIT1_IR] = tap_state_q[CAPTURE_IR] | tap_state_q[SHIFT_IR];
      tap_state_d[EXIT2_IR] = tap_state_q[PAUSE_IR];
      tap_state_d[UPDATE_IR] = tap_state_q[EXIT1_IR] | tap_state_q[EXIT2_IR];
    end else begin
      tap_state_d[RUN_TEST_IDLE] = tap_state_q[TEST_LOGIC_RESET] | tap_state_q[RUN_TEST_IDLE] |
          tap_state_q[UPDATE_DR] | tap_state_q[UPDATE_IR];
      tap_state_d[CAPTURE_DR] = tap_state_q[SELECT_DR];
      tap_state_d[SHIFT_DR] = tap_state_q[CAPTURE_DR] | tap_state_q[SHIFT_DR] |
          tap_state_q[EXIT2_DR];
      tap_state_d[PAUSE_DR] = tap_state_q[EXIT1_DR] | tap_state_q[PAUSE_DR];
      tap_state_d[CAPTURE_IR] = tap_state_q[SELECT_IR];
      tap_state_d[SHIFT_IR] = tap_state_q[CAPTURE_IR] | tap_state_q[SHIFT_IR] |
          tap_state_q[EXIT2_IR];
      tap_state_d[PAUSE_IR] = tap_state_q[EXIT1_IR] | tap_state_q[PAUSE_IR];
    end
  end

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) tap_state_q <= STATE_RESET;
    else tap_state_q <= tap_state_d;
  end

  // instruction register
  always @(posedge tck) begin
    if (tap_state_q[CAPTURE_IR]) ir_shift_q <= FR_IR_CAPTURE;
    else if (tap_state_q[SHIFT_IR]) ir_shift_q <= {tdi, ir_shift_q[FR_IR_W-1:1]};
  end

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) ir_q <= FR_IR_IDCODE;
    else if (tap_state_q[TEST_LOGIC_RESET]) ir_q <= FR_IR_IDCODE;
    else if (tap_state_q[UPDATE_IR]) ir_q <= ir_shift_q;
  end

  assign select_segnet   = (ir_q == FR_IR_SEGNET);
  assign select_snapshot = (ir_q == FR_IR_SNAPSHOT);
  assign select_idcode   = (ir_q == FR_IR_IDCODE);
  assign select_bypass   = !select_segnet && !select_snapshot && !select_idcode;

  // IDCODE and SNAPSHOT share one 32-bit register
  always @(posedge tck) begin
    if (tap_state_q[CAPTURE_DR]) begin
      dr_shift_q <= select_snapshot ? snapshot[FR_SEG_TOP_W-1:0] : IDCODE;
    end else if (tap_state_q[SHIFT_DR]) begin
      dr_shift_q <= {tdi, dr_shift_q[DR_W-1:1]};
    end
  end

  always @(posedge tck) begin
    if (tap_state_q[CAPTURE_DR]) bypass_q <= 1'b0;
    else if (tap_state_q[SHIFT_DR]) bypass_q <= tdi;
  end

  // TDO on the falling edge
  always @(*) begin
    if (select_segnet) dr_tdo = seg_tdo;
    else if (select_bypass) dr_tdo = bypass_q;
    else dr_tdo = dr_shift_q[0];
  end

  always @(negedge tck or negedge trst_n) begin
    if (!trst_n) begin
      tdo_q    <= 1'b0;
      tdo_en_q <= 1'b0;
    end else begin
      tdo_en_q <= tap_state_q[SHIFT_IR] | tap_state_q[SHIFT_DR];
      if (tap_state_q[SHIFT_IR]) tdo_q <= ir_shift_q[0];
      else if (tap_state_q[SHIFT_DR]) tdo_q <= dr_tdo;
    end
  end

  assign tdo = tdo_q;
  assign tdo_en = tdo_en_q;

  // segment network
  fr_rst_sync u_tck_rst_sync (
      .clk      (tck),
      .rst_n_in (trst_n),
      .rst_n_out(tck_rst_n)
  );

  fr_tap_segnet u_segnet (
      .tck       (tck),
      .trst_n    (trst_n),
      .tck_rst_n (tck_rst_n),
      .tap_reset (tap_state_q[TEST_LOGIC_RESET]),
      .capture_dr(tap_state_q[CAPTURE_DR] && select_segnet),
      .shift_dr  (tap_state_q[SHIFT_DR] && select_segnet),
      .update_dr (tap_state_q[UPDATE_DR] && select_segnet),
      .tdi       (tdi),
      .seg_tdo   (seg_tdo),
      .snapshot  (snapshot),
      .upd_valid (upd_valid),
      .upd_ready (upd_ready),
      .upd_data  (upd_data)
  );

  // updates to the clk side
  fr_hs #(
      .WIDTH   (UPD_W),
      .SLOW_DST(0)
  ) u_upd_hs (
      .src_clk   (tck),
      .src_rst_n (tck_rst_n),
      .src_valid (upd_valid),
      .src_ready (upd_ready),
      .src_data  (upd_data),
      .dst_clk   (clk),
      .dst_rst_n (rst_n),
      .dst_valid (upd_dst_valid),
      .dst_data  (upd_dst_data),
      .dst_src_up(upd_tck_up)
  );

  assign upd_dst_id = upd_dst_data[UPD_W-1-:SEG_ID_W];

  generate
    for (i = 0; i < FR_NUM_SEGS; i = i + 1) begin : g_wr_valid
      assign tap_wr_valid[i] = upd_dst_valid && (upd_dst_id == i);
    end
  endgenerate

  assign tap_wr_data = upd_dst_data[FR_SEG_WR_MAX-1:0];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) upd_count_q <= {FR_TOP_UPD_COUNT_W{1'b0}};
    else if (upd_dst_valid) upd_count_q <= upd_count_q + 1'b1;
  end

  assign tap_upd_count = upd_count_q;

  // read views to the TCK side, refreshed continuously
  assign snapshot_src = {
    seg_lbist_rd, seg_fuse_rd, seg_bira_rd, seg_mbist_rd, seg_cap_rd, seg_host_rd, seg_top_rd
  };

  // The clk side is the faster one here, so its source waits for the TCK
  // side's acknowledge after a clk reset (SLOW_DST).
  fr_hs #(
      .WIDTH   (SNAP_W),
      .SLOW_DST(1)
  ) u_snap_hs (
      .src_clk   (clk),
      .src_rst_n (rst_n),
      .src_valid (1'b1),
      .src_ready (snapshot_ready),
      .src_data  (snapshot_src),
      .dst_clk   (tck),
      .dst_rst_n (tck_rst_n),
      .dst_valid (snapshot_valid),
      .dst_data  (snapshot_copy),
      .dst_src_up(snapshot_clk_up)
  );

  // reset view during a clk reset
  // The copy keeps the status from before a clk reset. Capture-DR reads the
  // reset state while the crossing's view shows the clk side in reset, and
  // after it until a copy taken after the reset lands. The flag and the view
  // change only on TCK edges, and a copy taken before the view fell was loaded
  // whole from a source that its reset had frozen.
  always @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) snapshot_live_q <= 1'b0;
    else if (!snapshot_clk_up) snapshot_live_q <= 1'b0;
    else if (snapshot_valid) snapshot_live_q <= 1'b1;
  end

  assign snapshot = (snapshot_clk_up && (snapshot_live_q || snapshot_valid)) ?
      snapshot_copy : SNAP_RESET;

endmodule
