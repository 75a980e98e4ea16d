// TAP controller, update crossing and status view checks
module fr_tap_chk #(
    parameter NUM_SEGS = 7,
    parameter SNAP_W = 592,
    parameter [SNAP_W-1:0] SNAP_RESET = '0,
    parameter RESET_VIEW_EDGE = 3,
    parameter FIRST_SNAPSHOT_EDGE = 10,
    parameter TRST_SNAPSHOT_EDGE = 9
) (
    input logic                tck,
    input logic                trst_n,
    input logic                tms,
    input logic [        15:0] tap_state_q,
    input logic                tap_reset_state,
    input logic                tap_shift_state,
    input logic                tdo_en,
    input logic                tck_rst_n,
    input logic                upd_req,
    input logic                upd_valid,
    input logic                upd_ready,
    input logic [NUM_SEGS-1:0] upd_pending,
    input logic                clk,
    input logic                rst_n,
    input logic [NUM_SEGS-1:0] tap_wr_valid,
    input logic [  SNAP_W-1:0] snapshot,
    input logic [  SNAP_W-1:0] snapshot_copy,
    input logic                snapshot_valid
);

  // Assertions on the TAP state start once it has been in Test-Logic-Reset,
  // because a power-up without TRST leaves the state arbitrary. Edges at time
  // zero come from initial values settling and do not arm anything here.
  logic armed;
  logic tck_reset_seen;
  logic clk_reset_seen;

  initial begin
    armed = 1'b0;
    tck_reset_seen = 1'b0;
    clk_reset_seen = 1'b0;
  end

  always @(posedge tck) begin
    if (tap_reset_state && $time != 0) armed <= 1'b1;
    if (!tck_rst_n && $time != 0) tck_reset_seen <= 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n && $time != 0) clk_reset_seen <= 1'b1;
  end

  wire clk_checking = rst_n && clk_reset_seen;

  // TAP controller
  state_one_hot :
  assert property (@(posedge tck) disable iff (!trst_n || !armed) $onehot(tap_state_q));

  tms_reset :
  assert property (@(posedge tck) disable iff (!trst_n) tms [* 5] |=> tap_reset_state);

  tdo_en_in_shift :
  assert property (@(posedge tck) disable iff (!trst_n || !armed) tdo_en == tap_shift_state);

  // Nothing leaves the TCK side while TRST is low. It is sampled on clk to see
  // a TRST pulse with TCK stopped, once a TCK edge has shown the reset.
  no_update_in_trst :
  assert property (@(posedge clk) !trst_n && !tck_rst_n && tck_reset_seen |-> !upd_req);

  // Update queue pace. With clk at its rated speed the clk half of each
  // handshake phase ends within one TCK cycle, so an update is taken every
  // sixth TCK edge while more are queued. A clk reset can cut an attempt, so
  // the check skips the 12 TCK edges after rst_n was last low, which cover the
  // TCK side seeing the reset and then its release.
  wire upd_take = upd_valid && upd_ready;
  logic [3:0] clk_quiet_edges;

  always @(posedge tck or negedge rst_n) begin
    if (!rst_n) clk_quiet_edges <= 4'd0;
    else if (clk_quiet_edges != 4'hf) clk_quiet_edges <= clk_quiet_edges + 4'd1;
  end

  take_every_sixth_edge :
  assert property (@(posedge tck)
      disable iff (!tck_rst_n || !tck_reset_seen || !clk_reset_seen || clk_quiet_edges < 4'd12)
      upd_take |=> !upd_ready [* 5] ##1 upd_ready);

  // Only a take empties a queue slot, so a TMS reset keeps queued updates.
  queue_left_only_by_take :
  assert property (@(posedge tck) disable iff (!trst_n || !tck_rst_n || !tck_reset_seen)
      |($past(upd_pending) & ~upd_pending) |-> $past(upd_take));

  // clk side
  one_write_per_cycle :
  assert property (@(posedge clk) disable iff (!clk_checking) $onehot0(tap_wr_valid));

  write_one_cycle :
  assert property (@(posedge clk) disable iff (!clk_checking) |tap_wr_valid |=> !(|tap_wr_valid));

  // Status view. The checks start once a TCK edge has seen rst_n low, because
  // an asynchronous reset that is already low at time zero leaves the flops
  // behind the reset synchronizers at their random initial values until then.
  logic view_checking;

  initial view_checking = 1'b0;

  always @(posedge tck) begin
    if (!rst_n && $time != 0) view_checking <= 1'b1;
  end

  // TCK edges since rst_n fell, since both resets were last high, and whether
  // a copy has landed that was taken after the later of the two. A copy seen
  // on the RESET_VIEW_EDGE-th edge after rst_n falls or later was taken after
  // the TCK side saw the reset, and an earlier one was taken before it.
  integer tck_edges;
  integer fall_mark;
  logic [3:0] release_edges;
  logic tck_cleared;
  logic landed;
  wire [31:0] fall_edges = tck_edges - fall_mark;
  wire lands = snapshot_valid && fall_edges >= RESET_VIEW_EDGE;

  initial begin
    tck_edges = 0;
    fall_mark = -16;
  end

  always @(posedge tck) begin
    tck_edges <= tck_edges + 1;
  end

  always @(negedge rst_n) begin
    fall_mark <= tck_edges;
  end

  always @(posedge tck or negedge rst_n or negedge tck_rst_n) begin
    if (!rst_n || !tck_rst_n) release_edges <= 4'd0;
    else if (release_edges != 4'hf) release_edges <= release_edges + 4'd1;
  end

  always @(posedge tck or negedge rst_n or negedge tck_rst_n) begin
    if (!rst_n || !tck_rst_n) landed <= 1'b0;
    else if (lands) landed <= 1'b1;
  end

  always @(posedge tck or negedge tck_rst_n) begin
    if (!tck_rst_n) tck_cleared <= 1'b1;
    else if (lands) tck_cleared <= 1'b0;
  end

  // From the RESET_VIEW_EDGE-th TCK edge after rst_n falls, and after a TCK
  // reset, every capture reads the clk side's reset state until a copy lands,
  // and the latest copy from then on.
  reset_view_until_snapshot :
  assert property (@(posedge tck) disable iff (!view_checking || !tck_rst_n)
      (fall_edges >= RESET_VIEW_EDGE - 1 || tck_cleared) && !landed && !lands |->
      snapshot == SNAP_RESET);

  live_view_after_snapshot :
  assert property (@(posedge tck) disable iff (!view_checking || !tck_rst_n)
      landed || lands |-> snapshot == snapshot_copy);

  // A capture on the FIRST_SNAPSHOT_EDGE-th TCK edge after the later of rst_n
  // and the TCK side's own reset rises reads a copy taken after it.
  first_snapshot_in_time :
  assert property (@(posedge tck) disable iff (!view_checking || !rst_n || !tck_rst_n)
      release_edges >= 4'(FIRST_SNAPSHOT_EDGE - 1) |-> landed || lands);

  // After trst_n alone, counted from trst_n, the same holds from the
  // TRST_SNAPSHOT_EDGE-th TCK edge.
  logic [3:0] trst_edges;

  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) trst_edges <= 4'd0;
    else if (trst_edges != 4'hf) trst_edges <= trst_edges + 4'd1;
  end

  first_snapshot_after_trst :
  assert property (@(posedge tck)
      disable iff (!view_checking || !trst_n || clk_quiet_edges != 4'hf)
      trst_edges >= 4'(TRST_SNAPSHOT_EDGE - 1) |-> landed || lands);

endmodule

bind fr_tap fr_tap_chk #(
    .NUM_SEGS  (FR_NUM_SEGS),
    .SNAP_W    (SNAP_W),
    .SNAP_RESET(SNAP_RESET)
) u_chk (
    .tck            (tck),
    .trst_n         (trst_n),
    .tms            (tms),
    .tap_state_q    (tap_state_q),
    .tap_reset_state(tap_state_q[TEST_LOGIC_RESET]),
    .tap_shift_state(tap_state_q[SHIFT_IR] | tap_state_q[SHIFT_DR]),
    .tdo_en         (tdo_en),
    .tck_rst_n      (tck_rst_n),
    .upd_req        (u_upd_hs.src_req_q),
    .upd_valid      (upd_valid),
    .upd_ready      (upd_ready),
    .upd_pending    (u_segnet.pending_q),
    .clk            (clk),
    .rst_n          (rst_n),
    .tap_wr_valid   (tap_wr_valid),
    .snapshot       (snapshot),
    .snapshot_copy  (snapshot_copy),
    .snapshot_valid (snapshot_valid)
);
