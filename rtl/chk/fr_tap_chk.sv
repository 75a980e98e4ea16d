// TAP controller and update crossing checks
module fr_tap_chk (
    input logic        tck,
    input logic        trst_n,
    input logic        tms,
    input logic [15:0] tap_state_q,
    input logic        tap_reset_state,
    input logic        tap_shift_state,
    input logic        tdo_en,
    input logic        tck_rst_n,
    input logic        upd_req,
    input logic        clk,
    input logic        rst_n,
    input logic [ 5:0] tap_wr_valid
);

  // Assertions on the TAP state start once it has been in Test-Logic-Reset,
  // because a power-up without TRST leaves the state arbitrary.
  logic armed;
  logic tck_reset_seen;
  logic clk_reset_seen;

  initial begin
    armed = 1'b0;
    tck_reset_seen = 1'b0;
    clk_reset_seen = 1'b0;
  end

  always @(posedge tck) begin
    if (tap_reset_state) armed <= 1'b1;
    if (!tck_rst_n) tck_reset_seen <= 1'b1;
  end

  always @(posedge clk) begin
    if (!rst_n) clk_reset_seen <= 1'b1;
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

  // clk side
  one_write_per_cycle :
  assert property (@(posedge clk) disable iff (!clk_checking) $onehot0(tap_wr_valid));

  write_one_cycle :
  assert property (@(posedge clk) disable iff (!clk_checking) |tap_wr_valid |=> !(|tap_wr_valid));

endmodule

bind fr_tap fr_tap_chk u_chk (
    .tck            (tck),
    .trst_n         (trst_n),
    .tms            (tms),
    .tap_state_q    (tap_state_q),
    .tap_reset_state(tap_state_q[TEST_LOGIC_RESET]),
    .tap_shift_state(tap_state_q[SHIFT_IR] | tap_state_q[SHIFT_DR]),
    .tdo_en         (tdo_en),
    .tck_rst_n      (tck_rst_n),
    .upd_req        (u_upd_hs.src_req_q),
    .clk            (clk),
    .rst_n          (rst_n),
    .tap_wr_valid   (tap_wr_valid)
);
