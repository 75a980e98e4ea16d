// AXI write channels. One burst is taken at a time, and its first address
// decides whether it is a PKT_IN queue burst, a register burst or a burst
// refused whole. Every W beat lands in a one-beat register first, and the decode
// below works on that register, so the queue, the image and the update request
// see port flops only, whatever the master does between edges. The register
// passes its beat on when the consumer is ready (wready_q, worked out a cycle
// ahead), and an UPDATE beat then waits for its pulse and FR_UPD_GAP more cycles
// before the B response.
module fr_axi_wr (
    clk,
    axi_rst_n,
    port_rst_n,
    port_open,
    core_rst_n,
    axi_en,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awvalid,
    axi_awready,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_wvalid,
    axi_wready,
    axi_bid,
    axi_bresp,
    axi_bvalid,
    axi_bready,
    beat_data,
    source_active,
    lbist_busy,
    pk_cut,
    in_store,
    in_push,
    in_strobe_cut,
    in_room_next,
    image_we,
    upd_req,
    upd_seg,
    upd_grant
);

  `include "fr_pkt.vh"
  `include "fr_seg.vh"
  `include "fr_axi.vh"

  parameter AXI_ID_W = 4;

  localparam WORD_ADDR_W = FR_AXI_ADDR_W - 2;
  localparam IMAGE_BYTES = FR_AXI_IMAGE_WORDS * 4;
  localparam IMAGE_SEL_W = $clog2(FR_AXI_IMAGE_WORDS);
  localparam GAP_W = $clog2(FR_UPD_GAP + 1);
  localparam integer GAP_LAST = FR_UPD_GAP - 1;
  localparam [GAP_W-1:0] GAP_LOAD = GAP_LAST[GAP_W-1:0];
  localparam [WORD_ADDR_W-1:0] WORD_IMAGE = FR_AXI_IMAGE[FR_AXI_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WORD_UPDATE = FR_AXI_UPDATE[FR_AXI_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WORD_PKT_IN = FR_AXI_PKT_IN[FR_AXI_ADDR_W-1:2];
  localparam [WORD_ADDR_W:0] WORD_PKT_IN_LAST = {1'b0, FR_AXI_PKT_IN_LAST[FR_AXI_ADDR_W-1:2]};
  localparam [WORD_ADDR_W-1:0] WORD_PKT_OUT = FR_AXI_PKT_OUT[FR_AXI_ADDR_W-1:2];
  localparam integer LAST_SEG = FR_NUM_SEGS - 1;
  localparam [FR_AXI_UPDATE_SEG_W-1:0] SEG_LAST = LAST_SEG[FR_AXI_UPDATE_SEG_W-1:0];

  input wire clk;
  input wire axi_rst_n;
  input wire port_rst_n;
  input wire port_open;
  input wire core_rst_n;
  input wire axi_en;

  // AXI write address, data and response
  input wire [AXI_ID_W-1:0] axi_awid;
  input wire [FR_AXI_ADDR_W-1:0] axi_awaddr;
  input wire [7:0] axi_awlen;
  input wire [2:0] axi_awsize;
  input wire [1:0] axi_awburst;
  input wire axi_awvalid;
  output wire axi_awready;
  input wire [FR_WORD_W-1:0] axi_wdata;
  input wire [3:0] axi_wstrb;
  input wire axi_wlast;
  input wire axi_wvalid;
  output wire axi_wready;
  output wire [AXI_ID_W-1:0] axi_bid;
  output wire [1:0] axi_bresp;
  output wire axi_bvalid;
  input wire axi_bready;

  // W register towards the queue and the image
  output wire [FR_WORD_W-1:0] beat_data;

  // packet path
  input wire source_active;
  input wire lbist_busy;
  input wire pk_cut;
  output wire in_store;
  output wire in_push;
  output wire in_strobe_cut;
  input wire in_room_next;

  // image and update bus
  output wire [IMAGE_BYTES-1:0] image_we;
  output wire upd_req;
  output wire [FR_AXI_UPDATE_SEG_W-1:0] upd_seg;
  input wire upd_grant;

  reg data_q;
  reg resp_q;
  reg queue_q;
  reg drop_q;
  reg err_q;
  reg incr_q;
  reg [WORD_ADDR_W-1:0] word_q;
  reg [AXI_ID_W-1:0] id_q;
  reg wready_q;
  reg bvalid_q;
  reg [1:0] bresp_q;
  reg req_q;
  reg grant_q;
  reg [FR_AXI_UPDATE_SEG_W-1:0] seg_q;
  reg [GAP_W-1:0] gap_q;

  // W register
  reg beat_valid_q;
  reg [FR_WORD_W-1:0] beat_data_q;
  reg [3:0] beat_strb_q;
  reg beat_last_q;

  // The port's own state stays out of rst_n, which it sees two edges late
  // through core_rst_n. While that is low no address is taken, and a burst in
  // flight takes and drops its remaining beats, so the master still gets its
  // response. A burst is in its data phase (data_q), waiting to respond
  // (resp_q) or offering its B.
  wire busy = data_q || resp_q || bvalid_q;
  assign axi_awready = port_open && core_rst_n && !busy;
  wire beat_pass = beat_valid_q && wready_q && data_q;

  // An empty W register takes a beat while the port could take an address
  // too, so the first beat can come before or with its address, which keeps
  // the gap between PKT_IN bursts at two cycles. Such a beat waits for its
  // burst. WREADY is made of flops only, as AXI wants no path from an input,
  // and the register loads whenever it is high.
  wire beat_open = beat_valid_q ? (wready_q && data_q && !beat_last_q) : (data_q || axi_awready);
  assign axi_wready = beat_open;

  // A master reset by axi_rst_n drops its VALIDs between edges, so every take
  // is gated with the raw reset as well, and each reaches one flop alone: the
  // AW take data_q, the W take beat_valid_q and the B take bvalid_q. The
  // address fields load at every edge at which AWREADY is high, taken or not.
  wire aw_take = axi_awvalid && axi_awready && axi_rst_n;
  wire w_take = axi_wvalid && axi_wready && axi_rst_n;
  wire b_take = bvalid_q && axi_bready && axi_rst_n;

  // first address
  wire [WORD_ADDR_W-1:0] aw_word = axi_awaddr[FR_AXI_ADDR_W-1:2];
  wire aw_incr = (axi_awburst == FR_AXI_BURST_INCR);
  wire aw_form_ok = (aw_incr || axi_awburst == FR_AXI_BURST_FIXED) && (axi_awsize == FR_AXI_SIZE_WORD);
  wire aw_pkt_out = (aw_word >= WORD_PKT_OUT);
  wire aw_pkt_in = (aw_word >= WORD_PKT_IN) && !aw_pkt_out;
  wire aw_past_in = aw_incr && ({1'b0, aw_word} + {3'b000, axi_awlen} > WORD_PKT_IN_LAST);
  wire aw_in_refused = !source_active || lbist_busy || aw_past_in || pk_cut;
  wire aw_refused = !axi_en || !aw_form_ok || aw_pkt_out || (aw_pkt_in && aw_in_refused);

  // beat decode
  wire beat_live = beat_pass && !drop_q && core_rst_n;
  wire strobe_full = (beat_strb_q == 4'hF);
  wire beat_image = (word_q[WORD_ADDR_W-1:IMAGE_SEL_W] == WORD_IMAGE[WORD_ADDR_W-1:IMAGE_SEL_W]);
  wire beat_update = (word_q == WORD_UPDATE);
  wire seg_ok = (beat_data_q[FR_AXI_UPDATE_SEG_W-1:0] <= SEG_LAST);
  wire update_ok = beat_update && strobe_full && seg_ok;
  wire reg_beat_err = !beat_image && !update_ok;
  wire queue_beat_err = !strobe_full || pk_cut;
  wire beat_err = beat_pass && !drop_q && (queue_q ? queue_beat_err : reg_beat_err);

  // A cut drops the rest of a PKT_IN burst: a grant or a source change from
  // the head, or a beat with partial strobes.
  assign in_store = beat_pass && queue_q && !drop_q;
  assign in_push = beat_live && queue_q && strobe_full && !pk_cut;
  assign in_strobe_cut = beat_live && queue_q && !strobe_full;
  wire queue_cut = data_q && queue_q && !drop_q && (pk_cut || in_strobe_cut);

  wire upd_take = beat_live && !queue_q && update_ok;
  wire image_take = beat_live && !queue_q && beat_image;
  wire [IMAGE_BYTES-1:0] image_strobes = {{(IMAGE_BYTES - 4) {1'b0}}, beat_strb_q} << (4 * word_q[IMAGE_SEL_W-1:0]);
  assign image_we = image_take ? image_strobes : {IMAGE_BYTES{1'b0}};

  // Next burst state. While no burst is open, the state below is worked out
  // as if the address on the bus were taken, and data_q decides.
  wire data_stays = data_q && !(beat_pass && beat_last_q);
  wire data_next = axi_awready || data_stays;
  wire queue_next = axi_awready ? aw_pkt_in : queue_q;
  wire drop_next = axi_awready ? aw_refused : (drop_q || queue_cut || !core_rst_n);
  wire err_next = axi_awready ? 1'b0 : (err_q || beat_err || ((data_q || resp_q) && !core_rst_n));

  // UPDATE waiting for its pulse, then for FR_UPD_GAP cycles. The arbiter's
  // grant can change between edges as rst_n falls, so one flop takes it before
  // the request and the gap count see it. The count then starts a cycle later,
  // which keeps the response FR_UPD_GAP cycles after the pulse.
  wire req_next = core_rst_n && (upd_take || (req_q && !grant_q));
  reg [GAP_W-1:0] gap_next;

  always @(*) begin
    if (!core_rst_n) gap_next = {GAP_W{1'b0}};
    else if (req_q && grant_q) gap_next = GAP_LOAD;
    else if (gap_q != {GAP_W{1'b0}}) gap_next = gap_q - 1'b1;
    else gap_next = gap_q;
  end

  // wready_q says that the consumer takes a beat at the next edge. WREADY and
  // the pass are made from it, so both come from flops only.
  wire respond = (data_q || resp_q) && !data_stays && !req_next && (gap_next == {GAP_W{1'b0}});
  wire wready_next = data_next && (drop_next || (queue_next ? in_room_next : !req_next));

  always @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      data_q <= 1'b0;
      resp_q <= 1'b0;
      queue_q <= 1'b0;
      drop_q <= 1'b0;
      err_q <= 1'b0;
      word_q <= {WORD_ADDR_W{1'b0}};
      wready_q <= 1'b0;
      bvalid_q <= 1'b0;
      req_q <= 1'b0;
      grant_q <= 1'b0;
      gap_q <= {GAP_W{1'b0}};
      beat_valid_q <= 1'b0;
    end else begin
      data_q <= aw_take || data_stays;
      resp_q <= (data_q || resp_q) && !data_stays && !respond;
      queue_q <= queue_next;
      drop_q <= drop_next;
      err_q <= err_next;
      wready_q <= wready_next;
      req_q <= req_next;
      grant_q <= upd_grant;
      gap_q <= gap_next;
      beat_valid_q <= w_take || (beat_valid_q && !beat_pass);

      if (axi_awready) begin
        word_q <= aw_word;
      end else if (beat_pass && incr_q) begin
        word_q <= word_q + 1'b1;
      end

      if (respond) begin
        bvalid_q <= 1'b1;
      end else if (b_take) begin
        bvalid_q <= 1'b0;
      end
    end
  end

  // burst fields, the UPDATE segment and the response, read only inside a burst
  always @(posedge clk) begin
    if (axi_awready) begin
      incr_q <= aw_incr;
      id_q   <= axi_awid;
    end
    if (upd_take) seg_q <= beat_data_q[FR_AXI_UPDATE_SEG_W-1:0];
    if (respond) bresp_q <= (err_next || drop_next) ? FR_AXI_RESP_SLVERR : FR_AXI_RESP_OKAY;
  end

  // The beat's payload loads at every edge at which a beat can be taken,
  // taken or not, so no master input reaches its enable and beat_valid_q
  // alone decides. It sits on the free-running clock with a load enable,
  // because behind a gate every bit would need a long hold-buffer chain from
  // its port at layout.
  always @(posedge clk) begin
    if (beat_open) begin
      beat_data_q <= axi_wdata;
      beat_strb_q <= axi_wstrb;
      beat_last_q <= axi_wlast;
    end
  end

  assign beat_data = beat_data_q;
  assign axi_bid = id_q;
  assign axi_bresp = bresp_q;
  assign axi_bvalid = bvalid_q;
  assign upd_req = req_q;
  assign upd_seg = seg_q;

endmodule
