// Bound checks of the AXI port, the packet queues and the update bus
module fr_axi_chk #(
    parameter int AXI_ID_W  = 4,
    parameter int RET_DEPTH = 32,
    parameter int OUT_PTR_W = (RET_DEPTH > 1) ? $clog2(RET_DEPTH) : 1
) (
    input logic                 clk,
    input logic                 rst_n,
    input logic                 axi_rst_n,
    input logic                 port_rst_n,
    input logic                 core_rst_n,
    input logic [ AXI_ID_W-1:0] axi_awid,
    input logic [          7:0] axi_awlen,
    input logic                 axi_awvalid,
    input logic                 axi_awready,
    input logic [         31:0] axi_wdata,
    input logic [          3:0] axi_wstrb,
    input logic                 axi_wlast,
    input logic                 axi_wvalid,
    input logic                 axi_wready,
    input logic [ AXI_ID_W-1:0] axi_bid,
    input logic [          1:0] axi_bresp,
    input logic                 axi_bvalid,
    input logic                 axi_bready,
    input logic [ AXI_ID_W-1:0] axi_arid,
    input logic [          7:0] axi_arlen,
    input logic                 axi_arvalid,
    input logic                 axi_arready,
    input logic [ AXI_ID_W-1:0] axi_rid,
    input logic [         31:0] axi_rdata,
    input logic [          1:0] axi_rresp,
    input logic                 axi_rlast,
    input logic                 axi_rvalid,
    input logic                 axi_rready,
    input logic [          6:0] tap_wr_valid,
    input logic [        113:0] tap_wr_data,
    input logic [          6:0] upd_valid,
    input logic                 upd_grant,
    input logic [          2:0] upd_seg,
    input logic [        113:0] upd_data,
    input logic [        127:0] image,
    input logic                 pk_in_valid,
    input logic                 pk_in_ready,
    input logic [         31:0] pk_in_data,
    input logic                 pk_cut,
    input logic                 pk_keep,
    input logic                 pk_ret_valid,
    input logic [          8:0] pk_out_free,
    input logic                 source_active,
    input logic                 lbist_busy,
    input logic                 in_strobe_cut,
    input logic                 in_store,
    input logic                 in_push,
    input logic [         15:0] image_we,
    input logic [          2:0] in_count,
    input logic [          1:0] in_write_ptr,
    input logic [          1:0] in_read_ptr,
    input logic [OUT_PTR_W-1:0] out_write_ptr,
    input logic [OUT_PTR_W-1:0] out_read_ptr,
    input logic                 out_stage_valid,
    input logic                 slot_valid,
    input logic                 gap_free,
    input logic                 upd_req,
    input logic                 wr_data,
    input logic                 wr_queue,
    input logic                 wr_drop,
    input logic [          2:0] wr_gap,
    input logic                 wr_beat_valid,
    input logic                 wr_beat_pass,
    input logic [         31:0] wr_beat_data,
    input logic [          3:0] wr_beat_strb,
    input logic                 wr_beat_last,
    input logic                 rd_fetch,
    input logic                 rd_fetch_now,
    input logic                 rd_queue,
    input logic                 rd_beat_fail,
    input logic [         31:0] rd_beat_data,
    input logic                 rd_beat_last,
    input logic [          2:0] rd_write_ptr,
    input logic [          2:0] rd_ripe_ptr,
    input logic [          2:0] rd_read_ptr,
    input logic                 out_pop,
    input logic                 out_empty
);

  `include "fr_axi.vh"

  // Checks start after the first clock edge in reset of their side, because
  // the state before it is random in simulation. An edge at time zero comes
  // from initial values settling and does not count.
  logic port_reset_seen;
  logic core_reset_seen;

  initial begin
    port_reset_seen = 1'b0;
    core_reset_seen = 1'b0;
  end

  always @(posedge clk) begin
    if (!port_rst_n && $time != 0) port_reset_seen <= 1'b1;
    if (!rst_n && $time != 0) core_reset_seen <= 1'b1;
  end

  wire                 port_checking = port_rst_n && axi_rst_n && port_reset_seen;
  wire                 core_checking = rst_n && core_reset_seen;

  wire                 aw_take = axi_awvalid && axi_awready;
  wire                 w_take = axi_wvalid && axi_wready;
  wire                 b_take = axi_bvalid && axi_bready;
  wire                 ar_take = axi_arvalid && axi_arready;
  wire                 r_take = axi_rvalid && axi_rready;

  // bursts seen at the port
  logic                wr_open_q;
  logic                wr_early_q;
  logic                wr_early_last_q;
  logic                wr_last_q;
  logic [         8:0] wr_beats_q;
  logic [         7:0] wr_len_q;
  logic [AXI_ID_W-1:0] wr_id_q;
  logic                rd_open_q;
  logic [         8:0] rd_beats_q;
  logic [         7:0] rd_len_q;
  logic [AXI_ID_W-1:0] rd_id_q;
  wire                 rd_fetch_last = rd_fetch_now && rd_beats_q == {1'b0, rd_len_q};
  logic                wr_core_reset_q;
  logic                rd_core_reset_q;
  logic                grant_seen_q;
  logic                pulse_swallowed_q;

  always_ff @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      wr_core_reset_q <= 1'b0;
      rd_core_reset_q <= 1'b0;
      grant_seen_q <= 1'b0;
      pulse_swallowed_q <= 1'b0;
      wr_open_q  <= 1'b0;
      wr_early_q <= 1'b0;
      wr_early_last_q <= 1'b0;
      wr_last_q  <= 1'b0;
      wr_beats_q <= '0;
      wr_len_q   <= '0;
      wr_id_q    <= '0;
      rd_open_q  <= 1'b0;
      rd_beats_q <= '0;
      rd_len_q   <= '0;
      rd_id_q    <= '0;
    end else begin
      // A burst whose B is not offered yet when the port sees rst_n low, and a
      // grant whose pulse does not appear in the next cycle
      grant_seen_q <= upd_grant;
      if (aw_take) begin
        wr_core_reset_q   <= 1'b0;
        pulse_swallowed_q <= 1'b0;
      end else begin
        if (wr_open_q && !axi_bvalid && !core_rst_n) wr_core_reset_q <= 1'b1;
        if (grant_seen_q && upd_valid == '0) pulse_swallowed_q <= 1'b1;
      end
      if (ar_take) rd_core_reset_q <= 1'b0;
      else if (rd_open_q && !core_rst_n) rd_core_reset_q <= 1'b1;

      // the first W beat can come before or with its address
      if (aw_take) begin
        wr_open_q  <= 1'b1;
        wr_early_q <= 1'b0;
        wr_last_q  <= (w_take && axi_wlast) || (wr_early_q && wr_early_last_q);
        wr_beats_q <= {8'd0, w_take || wr_early_q};
        wr_len_q   <= axi_awlen;
        wr_id_q    <= axi_awid;
      end else begin
        if (w_take && !wr_open_q) begin
          wr_early_q <= 1'b1;
          wr_early_last_q <= axi_wlast;
        end
        if (w_take && wr_open_q) wr_beats_q <= wr_beats_q + 1'b1;
        if (w_take && wr_open_q && axi_wlast) wr_last_q <= 1'b1;
        if (b_take) wr_open_q <= 1'b0;
      end

      // the read burst whose beats are being fetched; the next address can
      // come on the edge that fetches the last beat
      if (ar_take) begin
        rd_open_q  <= 1'b1;
        rd_beats_q <= '0;
        rd_len_q   <= axi_arlen;
        rd_id_q    <= axi_arid;
      end else begin
        if (rd_fetch_now) rd_beats_q <= rd_beats_q + 1'b1;
        if (rd_fetch_last) rd_open_q <= 1'b0;
      end
    end
  end

  // VALID held with its payload until READY
  a_b_held :
  assert property (@(posedge clk) disable iff (!port_checking)
      axi_bvalid && !axi_bready |=> axi_bvalid && $stable(
      axi_bid
  ) && $stable(
      axi_bresp
  ));

  a_r_held :
  assert property (@(posedge clk) disable iff (!port_checking)
      axi_rvalid && !axi_rready |=>
      axi_rvalid && $stable(
      axi_rid
  ) && $stable(
      axi_rdata
  ) && $stable(
      axi_rresp
  ) && $stable(
      axi_rlast
  ));

  // one write burst at a time, reads after the last fetch, one B after the last W beat
  a_aw_one_burst :
  assert property (@(posedge clk) disable iff (!port_checking) aw_take |-> !wr_open_q);

  a_ar_after_last_fetch :
  assert property (@(posedge clk) disable iff (!port_checking)
      ar_take |-> !rd_open_q || rd_fetch_last);

  a_fetch_in_burst :
  assert property (@(posedge clk) disable iff (!port_checking) rd_fetch_now |-> rd_open_q);

  a_fetch_last_flag :
  assert property (@(posedge clk) disable iff (!port_checking)
      rd_fetch_now |-> rd_beat_last == (rd_beats_q == {1'b0, rd_len_q}));

  a_w_in_burst :
  assert property (@(posedge clk) disable iff (!port_checking)
      axi_wready |-> wr_open_q ? !wr_last_q : (!wr_early_q && axi_awready));

  a_b_after_last :
  assert property (@(posedge clk) disable iff (!port_checking)
      axi_bvalid |-> wr_open_q && wr_last_q);

  a_bid :
  assert property (@(posedge clk) disable iff (!port_checking) axi_bvalid |-> axi_bid == wr_id_q);

  a_bresp :
  assert property (@(posedge clk) disable iff (!port_checking)
      axi_bvalid |-> axi_bresp inside {FR_AXI_RESP_OKAY, FR_AXI_RESP_SLVERR});

  // the master's own WLAST, so that a testbench error shows here
  a_master_wlast :
  assert property (@(posedge clk) disable iff (!port_checking)
      w_take && (wr_open_q || aw_take) |->
      axi_wlast == (aw_take ? (axi_awlen == 8'd0) : (wr_beats_q == {1'b0, wr_len_q})));

  a_master_early_wlast :
  assert property (@(posedge clk) disable iff (!port_checking)
      aw_take && wr_early_q |-> wr_early_last_q == (axi_awlen == 8'd0));

  // RLAST is low while RVALID is low; RLAST and RID of each beat are checked
  // against the read buffer model below
  a_rlast_idle :
  assert property (@(posedge clk) disable iff (!port_checking) !axi_rvalid |-> !axi_rlast);

  a_rresp :
  assert property (@(posedge clk) disable iff (!port_checking)
      axi_rvalid |-> axi_rresp inside {FR_AXI_RESP_OKAY, FR_AXI_RESP_SLVERR});

  a_rdata_zero_on_error :
  assert property (@(posedge clk) disable iff (!port_checking)
      axi_rvalid && axi_rresp == FR_AXI_RESP_SLVERR |-> axi_rdata == '0);

  // The port sees each reset through two flops, so at most two edges late.
  // Nothing moves while the port is in reset, and no address is taken while
  // it sees rst_n low. These run through the resets, so they wait only for
  // the first one.
  a_port_sees_axi_reset :
  assert property (@(posedge clk) disable iff (!port_reset_seen) !axi_rst_n && $past(
      !axi_rst_n
  ) |=> !port_rst_n);

  a_port_sees_core_reset :
  assert property (@(posedge clk) disable iff (!port_reset_seen) !rst_n && $past(
      !rst_n
  ) |=> !core_rst_n);

  a_port_reset_quiet :
  assert property (@(posedge clk) disable iff (!port_reset_seen)
      !port_rst_n || !axi_rst_n |->
      !axi_awready && !axi_wready && !axi_bvalid && !axi_arready && !axi_rvalid && !axi_rlast);

  a_no_address_in_core_reset :
  assert property (@(posedge clk) disable iff (!port_reset_seen)
      !core_rst_n |-> !axi_awready && !axi_arready);

  a_no_beat_in_core_reset :
  assert property (@(posedge clk) disable iff (!port_reset_seen)
      !core_rst_n |-> !in_push && image_we == '0 && !out_pop);

  a_no_request_in_core_reset :
  assert property (@(posedge clk) disable iff (!port_reset_seen) !core_rst_n && $past(
      !core_rst_n
  ) |-> !upd_req);

  // A request that stands as rst_n falls is dropped by the port only two edges
  // later, and the update bus must not send it once rst_n has risen again.
  a_no_grant_in_core_reset :
  assert property (@(posedge clk) disable iff (!port_reset_seen) !core_rst_n |-> !upd_grant);

  // The queues must see the port's strobes change at clk edges only, so the
  // port's reset may fall between edges only while rst_n is low too.
  time clk_edge_time;

  always @(posedge clk) clk_edge_time <= $time;

  always @(negedge port_rst_n) begin
    if ($time != 0) begin
      a_port_reset_at_edge : assert ($time == clk_edge_time || !rst_n);
    end
  end

  // Once the port sees rst_n low, every response still to come is SLVERR,
  // and so is the response of an UPDATE whose pulse rst_n swallowed.
  a_write_fails_in_core_reset :
  assert property (@(posedge clk) disable iff (!port_checking)
      axi_bvalid && wr_core_reset_q |-> axi_bresp == FR_AXI_RESP_SLVERR);

  a_read_fails_in_core_reset :
  assert property (@(posedge clk) disable iff (!port_checking)
      rd_fetch_now && (rd_core_reset_q || !core_rst_n) |-> rd_beat_fail);

  a_swallowed_update_fails :
  assert property (@(posedge clk) disable iff (!port_checking)
      axi_bvalid && pulse_swallowed_q |-> axi_bresp == FR_AXI_RESP_SLVERR);

  // axi_en has passed its synchronizer at every address handshake, so a
  // burst right after axi_rst_n sees the enable and not the reset value.
  wire address_take = aw_take || ar_take;

  a_address_after_enable_sync :
  assert property (@(posedge clk) disable iff (!port_checking) address_take |-> $past(
      port_rst_n
  ) && $past(
      port_rst_n, 2
  ));

  // W register: a beat enters only by a handshake, with the payload the master
  // drove then, and stays until it is passed on. Nothing behind the port moves
  // without a beat passed on.
  a_w_beat_from_take :
  assert property (@(posedge clk) disable iff (!port_checking)
      !w_take && !(wr_beat_valid && !wr_beat_pass) |=> !wr_beat_valid);

  a_w_beat_payload :
  assert property (@(posedge clk) disable iff (!port_checking)
      w_take |=> wr_beat_valid && wr_beat_data == $past(
      axi_wdata
  ) && wr_beat_strb == $past(
      axi_wstrb
  ) && wr_beat_last == $past(
      axi_wlast
  ));

  a_w_no_overwrite :
  assert property (@(posedge clk) disable iff (!port_checking)
      wr_beat_valid && !wr_beat_pass |-> !axi_wready);

  a_w_beat_held :
  assert property (@(posedge clk) disable iff (!port_checking)
      wr_beat_valid && !wr_beat_pass |=> wr_beat_valid && $stable(
      wr_beat_data
  ) && $stable(
      wr_beat_strb
  ) && $stable(
      wr_beat_last
  ));

  a_w_pass_held :
  assert property (@(posedge clk) disable iff (!port_reset_seen)
      in_store || in_push || image_we != '0 |-> wr_beat_valid && wr_beat_pass);

  // R buffer against a model of its beats: at most four, one fetch per edge
  // into a free entry, offered in order from the second edge after the fetch
  // with the payload of the fetch, and failed when the port saw rst_n low on
  // either of those edges.
  localparam int BEATS = 4;

  logic [BEATS-1:0][        31:0] model_data_q;
  logic [BEATS-1:0][AXI_ID_W-1:0] model_id_q;
  logic [BEATS-1:0]               model_last_q;
  logic [BEATS-1:0]               model_fail_q;
  logic [BEATS-1:0]               model_fetch_fail_q;
  logic [BEATS-1:0][         1:0] model_age_q;
  logic [      2:0]               model_write_q;
  logic [      2:0]               model_read_q;

  wire  [      1:0]               model_head = model_read_q[1:0];
  wire  [      2:0]               model_count = model_write_q - model_read_q;
  wire  [      2:0]               rd_held = rd_write_ptr - rd_read_ptr;
  wire                            model_ripe = model_count != 0 && model_age_q[model_head] == 2'd2;

  always_ff @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      model_write_q <= '0;
      model_read_q  <= '0;
      for (int b = 0; b < BEATS; b++) model_age_q[b] <= 2'd2;
    end else begin
      for (int b = 0; b < BEATS; b++) begin
        if (model_age_q[b] != 2'd2) begin
          model_age_q[b]  <= model_age_q[b] + 1'b1;
          model_fail_q[b] <= model_fail_q[b] || !core_rst_n;
        end
      end
      if (rd_fetch_now) begin
        model_data_q[model_write_q[1:0]] <= rd_beat_data;
        model_last_q[model_write_q[1:0]] <= rd_beats_q == {1'b0, rd_len_q};
        model_id_q[model_write_q[1:0]] <= rd_id_q;
        model_fail_q[model_write_q[1:0]] <= rd_beat_fail;
        model_fetch_fail_q[model_write_q[1:0]] <= rd_beat_fail;
        model_age_q[model_write_q[1:0]] <= 2'd0;
        model_write_q <= model_write_q + 1'b1;
      end
      if (r_take) model_read_q <= model_read_q + 1'b1;
    end
  end

  a_r_count :
  assert property (@(posedge clk) disable iff (!port_checking)
      int'(rd_held) <= BEATS && rd_held == model_count);

  a_r_fetch_room :
  assert property (@(posedge clk) disable iff (!port_checking)
      rd_fetch_now |-> int'(rd_held) < BEATS);

  // one fetch on every edge with room, and the next address ready on the
  // edge that fetches the last beat
  a_r_fetch_each_edge :
  assert property (@(posedge clk) disable iff (!port_checking)
      rd_open_q && int'(rd_held) < BEATS |-> rd_fetch_now);

  a_ar_ready_on_last_fetch :
  assert property (@(posedge clk) disable iff (!port_checking)
      rd_fetch_last && core_rst_n |-> axi_arready);

  a_r_offer_ripe :
  assert property (@(posedge clk) disable iff (!port_checking) axi_rvalid == model_ripe);

  a_r_order :
  assert property (@(posedge clk) disable iff (!port_checking)
      axi_rvalid |-> axi_rlast == model_last_q[model_head] && axi_rid == model_id_q[model_head] &&
      (model_fail_q[model_head] ?
      axi_rresp == FR_AXI_RESP_SLVERR && axi_rdata == '0 :
      axi_rresp == FR_AXI_RESP_OKAY && axi_rdata == model_data_q[model_head]));

  a_r_ripe_pointer :
  assert property (@(posedge clk) disable iff (!port_checking)
      rd_ripe_ptr - rd_read_ptr <= rd_held);

  // The image leaves reset clear, also after a reset held low from time zero
  wire image_clear = (image == '0);

  a_image_reset :
  assert property (@(posedge clk) disable iff (!core_reset_seen) $rose(rst_n) |-> image_clear);

  // PKT_IN towards the head
  wire in_flush = pk_cut || in_strobe_cut;

  a_in_count :
  assert property (@(posedge clk) disable iff (!core_checking) in_count <= FR_AXI_IN_DEPTH);

  a_in_valid :
  assert property (@(posedge clk) disable iff (!core_checking) pk_in_valid == (in_count != 0));

  a_in_count_pointers :
  assert property (@(posedge clk) disable iff (!core_checking)
      in_count[1:0] == in_write_ptr - in_read_ptr);

  a_in_head_held :
  assert property (@(posedge clk) disable iff (!core_checking)
      pk_in_valid && !pk_in_ready && !in_flush |=> pk_in_valid && $stable(
      pk_in_data
  ));

  // A cut comes with the change that closes PKT_IN: SOURCE leaves AXI or a run
  // is granted, seen in the next cycle at the latest.
  a_cut_closes_pkt_in :
  assert property (@(posedge clk) disable iff (!core_checking)
      pk_cut |=> !source_active || lbist_busy);

  // PKT_OUT
  a_out_not_full_on_write :
  assert property (@(posedge clk) disable iff (!core_checking)
      pk_keep && pk_ret_valid |-> pk_out_free != 0);

  a_out_free_range :
  assert property (@(posedge clk) disable iff (!core_checking) int'(pk_out_free) <= RET_DEPTH);

  a_out_pop_held :
  assert property (@(posedge clk) disable iff (!core_checking) out_pop |-> !out_empty);

  // The head's credit is the free count, so it must agree with the words
  // between the pointers and the one in the stage.
  int out_between;
  int out_held;

  always_comb begin
    out_between = (int'(out_write_ptr) - int'(out_read_ptr) + RET_DEPTH) % RET_DEPTH;
    out_held = out_between + int'(out_stage_valid);
  end

  a_out_credit :
  assert property (@(posedge clk) disable iff (!core_checking)
      int'(pk_out_free) + out_held == RET_DEPTH ||
      int'(pk_out_free) + int'(out_stage_valid) == 0 && out_between == 0);

  // update bus: one-hot pulses, FR_UPD_GAP apart
  int unsigned since_pulse_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) since_pulse_q <= FR_UPD_GAP;
    else if (|upd_valid) since_pulse_q <= 1;
    else if (since_pulse_q < FR_UPD_GAP) since_pulse_q <= since_pulse_q + 1;
  end

  a_upd_onehot :
  assert property (@(posedge clk) disable iff (!core_checking) $onehot0(upd_valid));

  a_upd_gap :
  assert property (@(posedge clk) disable iff (!core_checking)
      |upd_valid |-> since_pulse_q >= FR_UPD_GAP);

  // Pulse sources. A pulse in the cycle after a grant is the UPDATE's and
  // carries the segment and image of the grant cycle. Any other pulse carries
  // the last TAP update as the crossing delivered it, at most FR_UPD_GAP
  // cycles after its arrival.
  logic                grant_q;
  logic                last_from_axi_q;
  logic                tap_owed_q;
  int unsigned         tap_wait_q;
  logic        [  6:0] tap_seg_q;
  logic        [113:0] tap_data_q;

  wire                 pulse_from_axi = |upd_valid && grant_q;
  wire                 pulse_from_tap = |upd_valid && !grant_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      grant_q <= 1'b0;
      last_from_axi_q <= 1'b0;
      tap_owed_q <= 1'b0;
      tap_wait_q <= 0;
    end else begin
      grant_q <= upd_grant;
      if (|upd_valid) last_from_axi_q <= grant_q;
      if (|tap_wr_valid) begin
        tap_owed_q <= 1'b1;
        tap_wait_q <= 1;
      end else if (pulse_from_tap) begin
        tap_owed_q <= 1'b0;
      end else if (tap_owed_q) begin
        tap_wait_q <= tap_wait_q + 1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (|tap_wr_valid) begin
      tap_seg_q  <= tap_wr_valid;
      tap_data_q <= tap_wr_data;
    end
  end

  a_upd_from_update :
  assert property (@(posedge clk) disable iff (!core_checking)
      pulse_from_axi |-> upd_valid == 7'd1 << $past(
      upd_seg
  ) && upd_data == $past(
      image[113:0]
  ));

  a_upd_from_tap :
  assert property (@(posedge clk) disable iff (!core_checking)
      pulse_from_tap |-> tap_owed_q && upd_valid == tap_seg_q && upd_data == tap_data_q);

  a_tap_sent_in_time :
  assert property (@(posedge clk) disable iff (!core_checking)
      tap_owed_q |-> tap_wait_q <= FR_UPD_GAP);

  // The bus data comes straight from the crossing or the image, so it needs to
  // hold only while the units decode, up to FR_UPD_GAP - 1 cycles after the pulse.
  a_upd_data_held :
  assert property (@(posedge clk) disable iff (!core_checking)
      since_pulse_q < FR_UPD_GAP |-> $stable(
      upd_data
  ));

  // The crossing changes its data only with a pulse, and never while an
  // earlier TAP update waits or is being decoded.
  wire tap_decode = tap_owed_q || (!last_from_axi_q && since_pulse_q < FR_UPD_GAP);

  a_tap_data_with_valid :
  assert property (@(posedge clk) disable iff (!core_checking) !$stable(
      tap_wr_data
  ) |-> |tap_wr_valid);

  a_tap_pace :
  assert property (@(posedge clk) disable iff (!core_checking) |tap_wr_valid |-> !tap_decode);

  // The slot relies on the crossing's pace: no TAP update comes while one waits.
  a_slot_no_overrun :
  assert property (@(posedge clk) disable iff (!core_checking) |tap_wr_valid |-> !slot_valid);

  // The port writes no image byte from an UPDATE's grant until its decode
  // ends. A write in the last decode cycle shows only after it.
  wire axi_decode = upd_grant || pulse_from_axi || (last_from_axi_q && since_pulse_q < FR_UPD_GAP - 1);

  a_upd_image_held :
  assert property (@(posedge clk) disable iff (!core_checking) axi_decode |-> image_we == '0);

  // cover points
  cov_update_response :
  cover property (@(posedge clk) disable iff (!port_checking) axi_bvalid && !$past(
      axi_bvalid
  ) && $past(
      wr_gap
  ) == 1);

  cov_tap_into_slot :
  cover property (@(posedge clk) disable iff (!core_checking) |tap_wr_valid && !gap_free);

  cov_tap_and_update_tie :
  cover property (@(posedge clk) disable iff (!core_checking)
      |tap_wr_valid && upd_req && gap_free && !slot_valid);

  cov_slot_ahead_of_update :
  cover property (@(posedge clk) disable iff (!core_checking) slot_valid && upd_req && gap_free);

  cov_cut_in_burst :
  cover property (@(posedge clk) disable iff (!core_checking)
      pk_cut && wr_data && wr_queue && !wr_drop);

  cov_strobe_cut :
  cover property (@(posedge clk) disable iff (!core_checking) in_strobe_cut);

  cov_in_full_stall :
  cover property (@(posedge clk) disable iff (!core_checking)
      axi_wvalid && !axi_wready && wr_data && wr_queue && in_count == FR_AXI_IN_DEPTH);

  cov_out_full :
  cover property (@(posedge clk) disable iff (!core_checking) pk_out_free == 0);

  cov_out_empty_read :
  cover property (@(posedge clk) disable iff (!core_checking) rd_fetch && rd_queue && out_empty);

  cov_write_refused :
  cover property (@(posedge clk) disable iff (!port_checking)
      axi_bvalid && axi_bresp == FR_AXI_RESP_SLVERR);

  cov_core_reset_in_write :
  cover property (@(posedge clk) disable iff (!port_checking) !rst_n && wr_data);

  cov_core_reset_in_read :
  cover property (@(posedge clk) disable iff (!port_checking) !rst_n && rd_fetch);

  cov_address_before_core_reset_seen :
  cover property (@(posedge clk) disable iff (!port_checking) !rst_n && address_take);

  cov_w_before_address :
  cover property (@(posedge clk) disable iff (!port_checking) w_take && !wr_open_q && !aw_take);

  cov_w_beat_waits :
  cover property (@(posedge clk) disable iff (!port_checking)
      wr_beat_valid && !wr_beat_pass && axi_wvalid);

  cov_ar_on_last_fetch :
  cover property (@(posedge clk) disable iff (!port_checking) ar_take && rd_open_q);

  cov_r_buffer_full :
  cover property (@(posedge clk) disable iff (!port_checking) int'(rd_held) == BEATS);

  cov_r_late_fail :
  cover property (@(posedge clk) disable iff (!port_checking)
      model_ripe && model_fail_q[model_head] && !model_fetch_fail_q[model_head]);

  cov_update_pulse_swallowed :
  cover property (@(posedge clk) disable iff (!port_checking) grant_seen_q && upd_valid == '0);

endmodule

bind fr_axi fr_axi_chk #(
    .AXI_ID_W (AXI_ID_W),
    .RET_DEPTH(RET_DEPTH)
) u_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .axi_rst_n      (axi_rst_n),
    .port_rst_n     (port_rst_n),
    .core_rst_n     (core_rst_n),
    .axi_awid       (axi_awid),
    .axi_awlen      (axi_awlen),
    .axi_awvalid    (axi_awvalid),
    .axi_awready    (axi_awready),
    .axi_wdata      (axi_wdata),
    .axi_wstrb      (axi_wstrb),
    .axi_wlast      (axi_wlast),
    .axi_wvalid     (axi_wvalid),
    .axi_wready     (axi_wready),
    .axi_bid        (axi_bid),
    .axi_bresp      (axi_bresp),
    .axi_bvalid     (axi_bvalid),
    .axi_bready     (axi_bready),
    .axi_arid       (axi_arid),
    .axi_arlen      (axi_arlen),
    .axi_arvalid    (axi_arvalid),
    .axi_arready    (axi_arready),
    .axi_rid        (axi_rid),
    .axi_rdata      (axi_rdata),
    .axi_rresp      (axi_rresp),
    .axi_rlast      (axi_rlast),
    .axi_rvalid     (axi_rvalid),
    .axi_rready     (axi_rready),
    .tap_wr_valid   (tap_wr_valid),
    .tap_wr_data    (tap_wr_data),
    .upd_valid      (upd_valid),
    .upd_grant      (upd_grant),
    .upd_seg        (upd_seg),
    .upd_data       (upd_data),
    .image          (image),
    .pk_in_valid    (pk_in_valid),
    .pk_in_ready    (pk_in_ready),
    .pk_in_data     (pk_in_data),
    .pk_cut         (pk_cut),
    .pk_keep        (pk_keep),
    .pk_ret_valid   (pk_ret_valid),
    .pk_out_free    (pk_out_free),
    .source_active  (source_active),
    .lbist_busy     (lbist_busy),
    .in_strobe_cut  (in_strobe_cut),
    .in_store       (in_store),
    .in_push        (in_push),
    .image_we       (image_we),
    .in_count       (in_held),
    .in_write_ptr   (u_in.write_ptr_q),
    .in_read_ptr    (u_in.read_ptr_q),
    .out_write_ptr  (u_out.write_ptr_q),
    .out_read_ptr   (u_out.read_ptr_q),
    .out_stage_valid(u_out.stage_valid_q),
    .slot_valid     (u_upd.slot_valid_q),
    .gap_free       (u_upd.gap_free),
    .upd_req        (upd_req),
    .wr_data        (u_wr.data_q),
    .wr_queue       (u_wr.queue_q),
    .wr_drop        (u_wr.drop_q),
    .wr_gap         (u_wr.gap_q),
    .wr_beat_valid  (u_wr.beat_valid_q),
    .wr_beat_pass   (u_wr.beat_pass),
    .wr_beat_data   (u_wr.beat_data_q),
    .wr_beat_strb   (u_wr.beat_strb_q),
    .wr_beat_last   (u_wr.beat_last_q),
    .rd_fetch       (u_rd.fetch_q),
    .rd_fetch_now   (u_rd.fetch),
    .rd_queue       (u_rd.queue_q),
    .rd_beat_fail   (u_rd.beat_fail),
    .rd_beat_data   (u_rd.beat_data),
    .rd_beat_last   (u_rd.beat_last),
    .rd_write_ptr   (u_rd.write_ptr_q),
    .rd_ripe_ptr    (u_rd.ripe_ptr_q),
    .rd_read_ptr    (u_rd.read_ptr),
    .out_pop        (out_pop),
    .out_empty      (out_empty)
);
