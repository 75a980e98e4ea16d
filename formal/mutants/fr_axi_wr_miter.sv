// Original and mutated AXI write channels side by side on the same inputs
module fr_axi_wr_miter (
    input wire        clk,
    input wire        axi_rst_n,
    input wire        port_rst_in_n,
    input wire        core_rst_in_n,
    input wire        port_open,
    input wire        axi_en,
    input wire [ 3:0] axi_awid,
    input wire [11:0] axi_awaddr,
    input wire [ 7:0] axi_awlen,
    input wire [ 2:0] axi_awsize,
    input wire [ 1:0] axi_awburst,
    input wire        axi_awvalid,
    input wire [31:0] axi_wdata,
    input wire [ 3:0] axi_wstrb,
    input wire        axi_wlast,
    input wire        axi_wvalid,
    input wire        axi_bready,
    input wire        source_active,
    input wire        lbist_busy,
    input wire        pk_cut,
    input wire        in_room_next,
    input wire        upd_grant
);

  // Both copies start in reset, and later resets come from the free inputs.
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire port_rst_n = started && port_rst_in_n;

  // rst_n reaches the port as in fr_axi, through two flops that the port's
  // reset clears, so it reads low for two edges after every port reset
  reg core_meta_q;
  reg core_sync_q;

  always @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      core_meta_q <= 1'b0;
      core_sync_q <= 1'b0;
    end else begin
      core_meta_q <= core_rst_in_n;
      core_sync_q <= core_meta_q;
    end
  end

  wire core_rst_n = core_sync_q;

  wire [31:0] gold_beat_data;
  wire        gold_awready;
  wire        gold_wready;
  wire [ 3:0] gold_bid;
  wire [ 1:0] gold_bresp;
  wire        gold_bvalid;
  wire        gold_in_store;
  wire        gold_in_push;
  wire        gold_in_strobe_cut;
  wire [15:0] gold_image_we;
  wire        gold_upd_req;
  wire [ 2:0] gold_upd_seg;

  wire [31:0] gate_beat_data;
  wire        gate_awready;
  wire        gate_wready;
  wire [ 3:0] gate_bid;
  wire [ 1:0] gate_bresp;
  wire        gate_bvalid;
  wire        gate_in_store;
  wire        gate_in_push;
  wire        gate_in_strobe_cut;
  wire [15:0] gate_image_we;
  wire        gate_upd_req;
  wire [ 2:0] gate_upd_seg;

  fr_axi_wr u_gold (
      .clk          (clk),
      .axi_rst_n    (axi_rst_n),
      .port_rst_n   (port_rst_n),
      .port_open    (port_open),
      .core_rst_n   (core_rst_n),
      .axi_en       (axi_en),
      .axi_awid     (axi_awid),
      .axi_awaddr   (axi_awaddr),
      .axi_awlen    (axi_awlen),
      .axi_awsize   (axi_awsize),
      .axi_awburst  (axi_awburst),
      .axi_awvalid  (axi_awvalid),
      .axi_awready  (gold_awready),
      .axi_wdata    (axi_wdata),
      .axi_wstrb    (axi_wstrb),
      .axi_wlast    (axi_wlast),
      .axi_wvalid   (axi_wvalid),
      .axi_wready   (gold_wready),
      .axi_bid      (gold_bid),
      .axi_bresp    (gold_bresp),
      .axi_bvalid   (gold_bvalid),
      .axi_bready   (axi_bready),
      .beat_data    (gold_beat_data),
      .source_active(source_active),
      .lbist_busy   (lbist_busy),
      .pk_cut       (pk_cut),
      .in_store     (gold_in_store),
      .in_push      (gold_in_push),
      .in_strobe_cut(gold_in_strobe_cut),
      .in_room_next (in_room_next),
      .image_we     (gold_image_we),
      .upd_req      (gold_upd_req),
      .upd_seg      (gold_upd_seg),
      .upd_grant    (upd_grant)
  );

  fr_axi_wr_mutant u_gate (
      .clk          (clk),
      .axi_rst_n    (axi_rst_n),
      .port_rst_n   (port_rst_n),
      .port_open    (port_open),
      .core_rst_n   (core_rst_n),
      .axi_en       (axi_en),
      .axi_awid     (axi_awid),
      .axi_awaddr   (axi_awaddr),
      .axi_awlen    (axi_awlen),
      .axi_awsize   (axi_awsize),
      .axi_awburst  (axi_awburst),
      .axi_awvalid  (axi_awvalid),
      .axi_awready  (gate_awready),
      .axi_wdata    (axi_wdata),
      .axi_wstrb    (axi_wstrb),
      .axi_wlast    (axi_wlast),
      .axi_wvalid   (axi_wvalid),
      .axi_wready   (gate_wready),
      .axi_bid      (gate_bid),
      .axi_bresp    (gate_bresp),
      .axi_bvalid   (gate_bvalid),
      .axi_bready   (axi_bready),
      .beat_data    (gate_beat_data),
      .source_active(source_active),
      .lbist_busy   (lbist_busy),
      .pk_cut       (pk_cut),
      .in_store     (gate_in_store),
      .in_push      (gate_in_push),
      .in_strobe_cut(gate_in_strobe_cut),
      .in_room_next (in_room_next),
      .image_we     (gate_image_we),
      .upd_req      (gate_upd_req),
      .upd_seg      (gate_upd_seg),
      .upd_grant    (upd_grant)
  );

  // The beat data leaves the unit for the queue and the image, where it is
  // taken only with a strobe, so it must agree whenever a strobe is high.
  wire gold_strobe = gold_in_store || gold_in_push || (gold_image_we != 16'd0) || gold_in_strobe_cut;
  wire same_data = !gold_strobe || (gold_beat_data == gate_beat_data);

  wire same_ports = (gold_awready == gate_awready) && (gold_wready == gate_wready) &&
      (gold_bvalid == gate_bvalid) && (!gold_bvalid || (gold_bid == gate_bid && gold_bresp == gate_bresp)) &&
      (gold_in_store == gate_in_store) && (gold_in_push == gate_in_push) &&
      (gold_in_strobe_cut == gate_in_strobe_cut) && (gold_image_we == gate_image_we) &&
      (gold_upd_req == gate_upd_req) && (!gold_upd_req || gold_upd_seg == gate_upd_seg) && same_data;

  // Every register but the beat address, the gap count and the W register
  // payload is the same in both copies. The address is loaded at every edge
  // with AWREADY high and read only with a beat, so the copies may hold
  // different addresses only while no burst is open. The gap count is cleared while the
  // port sees rst_n low, so the copies may hold different counts only then.
  // The payload has no reset and loads whenever WREADY is high, so it is
  // matched only while it holds a beat.
  wire same_state =
      (u_gold.data_q == u_gate.data_q) && (u_gold.resp_q == u_gate.resp_q) &&
      (u_gold.queue_q == u_gate.queue_q) && (u_gold.drop_q == u_gate.drop_q) &&
      (u_gold.err_q == u_gate.err_q) && (u_gold.wready_q == u_gate.wready_q) &&
      (u_gold.bvalid_q == u_gate.bvalid_q) && (u_gold.req_q == u_gate.req_q) &&
      (u_gold.grant_q == u_gate.grant_q) && (u_gold.beat_valid_q == u_gate.beat_valid_q);

  // The burst fields, the UPDATE segment and the response have no reset and
  // agree while they are read: inside a burst, with a request, with BVALID.
  wire gold_busy = u_gold.data_q || u_gold.resp_q || u_gold.bvalid_q;
  wire same_fields = (!gold_busy || (u_gold.id_q == u_gate.id_q && u_gold.incr_q == u_gate.incr_q)) &&
      (!u_gold.req_q || u_gold.seg_q == u_gate.seg_q) && (!u_gold.bvalid_q || u_gold.bresp_q == u_gate.bresp_q);
  wire same_beat = (u_gold.beat_data_q == u_gate.beat_data_q) &&
      (u_gold.beat_strb_q == u_gate.beat_strb_q) && (u_gold.beat_last_q == u_gate.beat_last_q);
  wire same_word = (u_gold.word_q == u_gate.word_q);
  wire same_gap = (u_gold.gap_q == u_gate.gap_q);

  always @* begin
    if (started) begin
      assert (same_ports);
`ifdef MATCH_STATE
      assert (same_state);
      assert (same_fields);
      if (u_gold.beat_valid_q) assert (same_beat);
      if (!same_word) assert (!u_gold.data_q && !u_gold.resp_q && !u_gold.bvalid_q && !u_gold.beat_valid_q);
      if (!same_gap) assert (!core_rst_n);
`endif
    end
  end

endmodule
