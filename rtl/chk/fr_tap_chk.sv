// TAP controller, update crossing and status view checks
module fr_tap_chk #(
    parameter NUM_SEGS = 7,
    parameter SNAP_W = 592,
    parameter [SNAP_W-1:0] SNAP_RESET = '0,
    parameter FIRST_SNAPSHOT_EDGE = 9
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
    input logic                upd_src_rst_n,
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
  // sixth TCK edge while more are queued. The handshake's own TCK reset
  // stays low for two edges after either reset, which ends an attempt that a
  // reset cut even when TCK was stopped through it.
  wire upd_take = upd_valid && upd_ready;

  take_every_sixth_edge :
  assert property (@(posedge tck)
      disable iff (!upd_src_rst_n || !tck_reset_seen || !clk_reset_seen)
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
  logic fresh_since_clk_reset;
  logic fresh_since_either_reset;
  logic [3:0] release_edges;

  initial view_checking = 1'b0;

  always @(posedge tck) begin
    if (!rst_n && $time != 0) view_checking <= 1'b1;
  end

  always @(posedge tck or negedge rst_n) begin
    if (!rst_n) fresh_since_clk_reset <= 1'b0;
    else if (snapshot_valid) fresh_since_clk_reset <= 1'b1;
  end

  // TCK edges since both resets were last high, and a snapshot landed since then
  always @(posedge tck or negedge rst_n or negedge trst_n) begin
    if (!rst_n || !trst_n) begin
      release_edges <= 4'd0;
      fresh_since_either_reset <= 1'b0;
    end else begin
      if (release_edges != 4'hf) release_edges <= release_edges + 4'd1;
      if (snapshot_valid) fresh_since_either_reset <= 1'b1;
    end
  end

  // From the first TCK edge after rst_n falls until a snapshot lands, every
  // capture reads the clk side's reset state, and after it the latest copy.
  reset_view_until_snapshot :
  assert property (@(posedge tck) disable iff (!view_checking)
      !fresh_since_clk_reset |-> snapshot == SNAP_RESET);

  live_view_after_snapshot :
  assert property (@(posedge tck) disable iff (!view_checking)
      fresh_since_clk_reset |-> snapshot == snapshot_copy);

  // A capture on the ninth TCK edge after the later reset release reads a
  // snapshot taken after it.
  first_snapshot_in_time :
  assert property (@(posedge tck) disable iff (!view_checking || !rst_n || !trst_n)
      release_edges >= 4'(FIRST_SNAPSHOT_EDGE - 1) |-> fresh_since_either_reset);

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
    .upd_src_rst_n  (u_upd_hs.src_hs_rst_n),
    .clk            (clk),
    .rst_n          (rst_n),
    .tap_wr_valid   (tap_wr_valid),
    .snapshot       (snapshot),
    .snapshot_copy  (snapshot_copy),
    .snapshot_valid (snapshot_valid)
);
