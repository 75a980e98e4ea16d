// Capture handshake and scan enable checks
module fr_cap_chk #(
    parameter NUM_DOMAINS = 4
) (
    input logic                     clk,
    input logic                     rst_n,
    input logic                     cap_start,
    input logic                     cap_busy,
    input logic                     cap_done,
    input logic                     cap_fault,
    input logic                     scan_en,
    input logic [  NUM_DOMAINS-1:0] cap_req,
    input logic [2*NUM_DOMAINS-1:0] cap_pulses,
    input logic [  NUM_DOMAINS-1:0] ack_sync,
    input logic [  NUM_DOMAINS-1:0] dead,
    input logic [  NUM_DOMAINS-1:0] domain_en_q,
    input logic [2*NUM_DOMAINS-1:0] pulses_cfg_q,
    input logic [              7:0] settle_q,
    input logic [              7:0] window_q,
    input logic [             11:0] timeout_q,
    input logic [             11:0] release_q,
    input logic                     tap_wr_cap,
    input logic [             52:0] tap_wr_cap_data,
    input logic [             63:0] seg_cap_rd,
    input logic                     cap_upd_pending,
    input logic                     cap_hs_idle
);

  `include "fr_axi.vh"

  genvar d;

  // Checks start after the first clock edge in reset, because the state before
  // it is arbitrary in simulation from random initial values. An edge at time
  // zero does not count, because it comes from initial values settling.
  logic reset_seen;

  initial reset_seen = 1'b0;

  always @(posedge clk) begin
    if (!rst_n && $time != 0) reset_seen <= 1'b1;
  end

  wire checking = rst_n && reset_seen;

  // four-phase handshake per domain
  generate
    for (d = 0; d < NUM_DOMAINS; d = d + 1) begin : g_domain
      no_raise_under_ack :
      assert property (@(posedge clk) disable iff (!checking)
          !cap_req[d] && ack_sync[d] |=> !cap_req[d]);

      // Dead domains included: a held request also drops only on its acknowledge.
      req_held_until_ack :
      assert property (@(posedge clk) disable iff (!checking)
          cap_req[d] && !ack_sync[d] |=> cap_req[d]);

      pulses_stable :
      assert property (@(posedge clk) disable iff (!checking) cap_req[d] |=> !cap_req[d] || $stable(
          cap_pulses[2*d+:2]
      ));

      no_request_when_dead :
      assert property (@(posedge clk) disable iff (!checking) dead[d] && !cap_req[d] |=> !cap_req[d]);

      // A request left high by a dead domain may outlive the sequence.
      scan_en_low_in_request :
      assert property (@(posedge clk) disable iff (!checking) cap_req[d] && !dead[d] |-> !scan_en);
    end
  endgenerate

  // sequence framing
  done_one_cycle :
  assert property (@(posedge clk) disable iff (!checking) cap_done |=> !cap_done);

  done_while_busy :
  assert property (@(posedge clk) disable iff (!checking) cap_done |-> cap_busy);

  // A domain that goes dead after the release reports outside a sequence.
  fault_with_done :
  assert property (@(posedge clk) disable iff (!checking) cap_fault |-> cap_done || !cap_busy);

  scan_en_high_when_idle :
  assert property (@(posedge clk) disable iff (!checking) !cap_busy |-> scan_en);

  start_when_idle :
  assert property (@(posedge clk) disable iff (!checking) cap_start |-> !cap_busy || cap_done);

  // With the handshakes idle only a dead domain may still hold its request.
  hs_idle_no_request :
  assert property (@(posedge clk) disable iff (!checking)
      cap_hs_idle |-> !cap_busy && ((cap_req & ~dead) == '0));

  // SETTLE and WINDOW, counted in cycles from the edge that starts each wait
  localparam COUNT_W = 9;
  localparam [COUNT_W-1:0] COUNT_MAX = {COUNT_W{1'b1}};

  logic scan_en_q;
  logic [NUM_DOMAINS-1:0] req_q;
  logic [NUM_DOMAINS-1:0] ack_sync_q;
  logic [COUNT_W-1:0] since_fall;
  logic [COUNT_W-1:0] since_rise;
  logic [COUNT_W-1:0] since_ack;

  wire [COUNT_W-1:0] settle_min = (settle_q == 8'd0) ? 9'd1 : {1'b0, settle_q};
  wire [COUNT_W-1:0] window_min = (window_q == 8'd0) ? 9'd1 : {1'b0, window_q};
  wire scan_en_fell = scan_en_q && !scan_en;
  wire scan_en_rose = !scan_en_q && scan_en;
  wire live_ack_rose = |(ack_sync & ~ack_sync_q & cap_req & ~dead);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scan_en_q  <= 1'b1;
      req_q      <= '0;
      ack_sync_q <= '0;
      since_fall <= COUNT_MAX;
      since_rise <= COUNT_MAX;
      since_ack  <= COUNT_MAX;
    end else begin
      scan_en_q <= scan_en;
      req_q <= cap_req;
      ack_sync_q <= ack_sync;
      since_fall <= scan_en_fell ? 9'd1 : (since_fall == COUNT_MAX) ? COUNT_MAX : since_fall + 9'd1;
      since_rise <= scan_en_rose ? 9'd1 : (since_rise == COUNT_MAX) ? COUNT_MAX : since_rise + 9'd1;
      since_ack <= live_ack_rose ? 9'd1 : (since_ack == COUNT_MAX) ? COUNT_MAX : since_ack + 9'd1;
    end
  end

  // A request waits SETTLE cycles after scan_en falls, longer behind a high acknowledge.
  generate
    for (d = 0; d < NUM_DOMAINS; d = d + 1) begin : g_settle
      request_after_settle :
      assert property (@(posedge clk) disable iff (!checking)
          cap_req[d] && !req_q[d] |-> !scan_en && since_fall >= settle_min);
    end
  endgenerate

  // scan_en rises at least WINDOW cycles after the last acknowledge of the sequence.
  window_before_scan_en :
  assert property (@(posedge clk) disable iff (!checking) scan_en_rose |-> since_ack >= window_min);

  // Window start. Every domain requested at launch has shown its synchronized
  // acknowledge with its request high or reads dead. With no domain requested
  // the window starts in the cycle the requests would have risen.
  logic [NUM_DOMAINS-1:0] live_q;
  logic [NUM_DOMAINS-1:0] open_q;
  logic [2*NUM_DOMAINS-1:0] pulses_cfg_prev;
  logic waiting_q;
  logic [COUNT_W-1:0] since_start;

  wire due = cap_busy && !scan_en && !waiting_q && (since_fall == settle_min);
  wire waiting = due || waiting_q;
  wire [NUM_DOMAINS-1:0] done_now = (cap_req & ack_sync) | dead;
  wire [NUM_DOMAINS-1:0] open_now = (due ? live_q : open_q) & ~done_now;
  wire window_start = waiting && (open_now == '0);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= '0;
      open_q <= '0;
      pulses_cfg_prev <= '0;
      waiting_q <= 1'b0;
      since_start <= COUNT_MAX;
    end else begin
      live_q <= domain_en_q & ~dead;
      open_q <= open_now;
      pulses_cfg_prev <= pulses_cfg_q;
      waiting_q <= waiting && !window_start;
      since_start <= window_start ? 9'd1 :
          (scan_en_rose || since_start == COUNT_MAX) ? COUNT_MAX : since_start + 9'd1;
    end
  end

  // scan_en rises exactly WINDOW cycles after the window start. The count stops
  // there, because a later update can move WINDOW onto a running count.
  scan_en_at_window_end :
  assert property (@(posedge clk) disable iff (!checking) scan_en_rose == (since_start == window_min));

  // cap_pulses is taken from the applied PULSES field as the request rises and
  // changes at no other time, so an update to a dead domain with its request
  // high waits for its next request.
  generate
    for (d = 0; d < NUM_DOMAINS; d = d + 1) begin : g_pulses
      pulses_from_field :
      assert property (@(posedge clk) disable iff (!checking)
          cap_req[d] && !req_q[d] |-> cap_pulses[2*d+:2] == pulses_cfg_prev[2*d+:2]);

      pulses_only_at_request :
      assert property (@(posedge clk) disable iff (!checking)
          !(cap_req[d] && !req_q[d]) |-> cap_pulses[2*d+:2] == $past(
          cap_pulses[2*d+:2]
      ));
    end
  endgenerate

  // The release comes exactly SETTLE cycles after scan_en rises.
  release_after_settle :
  assert property (@(posedge clk) disable iff (!checking) cap_done |-> scan_en && since_rise == settle_min);

  // Reset values are checked from the second clock edge of a reset, because a
  // reset that is already low at time zero only takes effect on a clock edge.
  logic [1:0] reset_edges;

  initial reset_edges = 2'd0;

  always @(posedge clk) begin
    if (rst_n) reset_edges <= 2'd0;
    else if (reset_edges != 2'd2) reset_edges <= reset_edges + 2'd1;
  end

  reset_outputs :
  assert property (@(posedge clk) !rst_n && reset_edges == 2'd2 |-> scan_en && cap_req == '0);

  // Segment fields as a shadow register. The read-back is the last write, pending or
  // applied, with the enable and pulse bits of absent domains reading zero.
  localparam FIELDS_W = 52;
  localparam CLEAR_BIT = 52;

  logic [FIELDS_W-1:0] used_mask;
  logic [FIELDS_W-1:0] applied;

  always_comb begin
    used_mask = {FIELDS_W{1'b1}};
    for (int i = NUM_DOMAINS; i < 4; i++) begin
      used_mask[40+i] = 1'b0;
      used_mask[44+2*i+:2] = 2'b00;
    end
    applied = '0;
    applied[7:0] = settle_q;
    applied[15:8] = window_q;
    applied[27:16] = timeout_q;
    applied[39:28] = release_q;
    applied[40+:NUM_DOMAINS] = domain_en_q;
    applied[44+:2*NUM_DOMAINS] = pulses_cfg_q;
  end

  wire [FIELDS_W-1:0] fields_rd = seg_cap_rd[FIELDS_W-1:0];
  wire [FIELDS_W-1:0] fields_wr = tap_wr_cap_data[FIELDS_W-1:0] & used_mask;
  wire write_ignored = tap_wr_cap && !tap_wr_cap_data[CLEAR_BIT] && (fields_wr == fields_rd);

  logic write_q;
  logic ignored_q;
  logic [FIELDS_W-1:0] fields_wr_q;
  logic pending_q;
  logic busy_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_q     <= 1'b0;
      ignored_q   <= 1'b0;
      fields_wr_q <= '0;
      pending_q   <= 1'b0;
      busy_q      <= 1'b0;
    end else begin
      write_q     <= tap_wr_cap;
      ignored_q   <= write_ignored;
      fields_wr_q <= fields_wr;
      pending_q   <= cap_upd_pending;
      busy_q      <= cap_busy;
    end
  end

  wire applied_now = pending_q && !cap_upd_pending && !busy_q;

  readback_is_last_write :
  assert property (@(posedge clk) disable iff (!checking) write_q |-> fields_rd == fields_wr_q);

  readback_only_on_write :
  assert property (@(posedge clk) disable iff (!checking) !tap_wr_cap |=> $stable(fields_rd));

  readback_applied_when_idle :
  assert property (@(posedge clk) disable iff (!checking) !cap_upd_pending |-> fields_rd == applied);

  ignored_write_keeps_pending :
  assert property (@(posedge clk) disable iff (!checking) ignored_q |-> cap_upd_pending == pending_q);

  accepted_write_pends :
  assert property (@(posedge clk) disable iff (!checking) write_q && !ignored_q |-> cap_upd_pending);

  // status bits of the read view
  wire [3:0] dead_rd = 4'(dead);

  status_layout :
  assert property (@(posedge clk) disable iff (!checking)
      seg_cap_rd[63:61] == {1'b0, cap_busy, cap_upd_pending} && seg_cap_rd[59:56] == dead_rd &&
      seg_cap_rd[55:52] == 4'd0);

  // TIMEOUT clears only with an applied CLEAR, and the fields change only as a
  // pending write is applied, never inside a sequence.
  timeout_cleared_by_apply :
  assert property (@(posedge clk) disable iff (!checking) $fell(seg_cap_rd[60]) |-> applied_now);

  applied_only_from_pending :
  assert property (@(posedge clk) disable iff (!checking) !$stable(applied) |-> applied_now);

  // Update timing. The update bus keeps its pulses FR_FR_UPD_GAP cycles apart, and
  // FR_FR_UPD_GAP cycles after a pulse, where the first read after an AXI UPDATE
  // response samples the view, the fields read what was written and an update
  // that was not ignored is pending or applied.
  logic [FR_UPD_GAP-1:0] update_age_q;
  logic [FIELDS_W-1:0] update_fields_q;
  logic update_ignored_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      update_age_q <= '0;
      update_fields_q <= '0;
      update_ignored_q <= 1'b0;
    end else begin
      update_age_q <= {update_age_q[FR_UPD_GAP-2:0], tap_wr_cap};
      if (tap_wr_cap) begin
        update_fields_q  <= fields_wr;
        update_ignored_q <= write_ignored;
      end
    end
  end

  wire update_due = update_age_q[FR_UPD_GAP-1];

  update_spacing :
  assert property (@(posedge clk) disable iff (!checking) tap_wr_cap |=> !tap_wr_cap [* FR_UPD_GAP - 1]);

  update_read_back_in_gap :
  assert property (@(posedge clk) disable iff (!checking) update_due |-> fields_rd == update_fields_q);

  update_pending_or_applied_in_gap :
  assert property (@(posedge clk) disable iff (!checking)
      update_due && !update_ignored_q |-> cap_upd_pending || applied == update_fields_q);

endmodule

bind fr_cap fr_cap_chk #(.NUM_DOMAINS(NUM_DOMAINS)) u_chk (.*);
