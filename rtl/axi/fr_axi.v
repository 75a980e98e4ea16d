// AXI4 subordinate for in-field access. The port's handshake and response
// state runs on the interconnect's reset, while the image, the queues and the
// update bus behind it run on rst_n, so a reset of either side alone ends
// cleanly. Every AXI input reaches the logic behind the port through a port
// flop, and the port sees both resets through synchronizers, so what it sends
// to the queues changes only at clk edges. Register bursts reach the segments
// through the image and the update bus, and queue bursts feed the head and
// drain the returned words.
module fr_axi (
    clk,
    rst_n,
    axi_rst_n,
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
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arvalid,
    axi_arready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_rvalid,
    axi_rready,
    tap_wr_valid,
    tap_wr_data,
    upd_valid,
    upd_data,
    seg_top_rd,
    seg_host_rd,
    seg_cap_rd,
    seg_mbist_rd,
    seg_bira_rd,
    seg_fuse_rd,
    seg_lbist_rd,
    pk_in_valid,
    pk_in_ready,
    pk_in_data,
    pk_cut,
    pk_keep,
    pk_ret_valid,
    pk_ret_data,
    pk_out_free
);

  `include "fr_pkt.vh"
  `include "fr_seg.vh"
  `include "fr_axi.vh"

  parameter AXI_ID_W = 4;
  parameter RET_DEPTH = FR_AXI_RET_DEPTH;
  parameter [31:0] IDCODE = 32'h1F0D_F001;

  localparam WORD_ADDR_W = FR_AXI_ADDR_W - 2;
  localparam IMAGE_W = FR_AXI_IMAGE_WORDS * FR_WORD_W;
  localparam IMAGE_BYTES = IMAGE_W / 8;
  localparam IN_COUNT_W = $clog2(FR_AXI_IN_DEPTH + 1);

  input wire clk;
  input wire rst_n;
  input wire axi_rst_n;
  input wire axi_en;

  // AXI4 subordinate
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
  input wire [AXI_ID_W-1:0] axi_arid;
  input wire [FR_AXI_ADDR_W-1:0] axi_araddr;
  input wire [7:0] axi_arlen;
  input wire [2:0] axi_arsize;
  input wire [1:0] axi_arburst;
  input wire axi_arvalid;
  output wire axi_arready;
  output wire [AXI_ID_W-1:0] axi_rid;
  output wire [FR_WORD_W-1:0] axi_rdata;
  output wire [1:0] axi_rresp;
  output wire axi_rlast;
  output wire axi_rvalid;
  input wire axi_rready;

  // segment network
  input wire [FR_NUM_SEGS-1:0] tap_wr_valid;
  input wire [FR_SEG_WR_MAX-1:0] tap_wr_data;
  output wire [FR_NUM_SEGS-1:0] upd_valid;
  output wire [FR_SEG_WR_MAX-1:0] upd_data;
  input wire [FR_SEG_TOP_W-1:0] seg_top_rd;
  input wire [FR_SEG_HOST_W-1:0] seg_host_rd;
  input wire [FR_SEG_CAP_W-1:0] seg_cap_rd;
  input wire [FR_SEG_MBIST_W-1:0] seg_mbist_rd;
  input wire [FR_SEG_BIRA_W-1:0] seg_bira_rd;
  input wire [FR_SEG_FUSE_W-1:0] seg_fuse_rd;
  input wire [FR_SEG_LBIST_W-1:0] seg_lbist_rd;

  // packet path
  output wire pk_in_valid;
  input wire pk_in_ready;
  output wire [FR_WORD_W-1:0] pk_in_data;
  input wire pk_cut;
  input wire pk_keep;
  input wire pk_ret_valid;
  input wire [FR_WORD_W-1:0] pk_ret_data;
  output wire [FR_AXI_RET_W-1:0] pk_out_free;

  // port reset, rst_n as the port sees it, and the enable
  wire port_rst_n;
  wire core_caught_n;
  wire core_rst_n;
  wire en_sync;

  // axi_rst_n passes a plain two-flop synchronizer, so the port state clears
  // just after a clk edge and the queues never see its strobes change between
  // edges. The synchronizer clears at once only while rst_n is low as well,
  // when the queues are in reset themselves.
  wire port_sync_rst_n = axi_rst_n || rst_n;

  fr_sync2 #(
      .RESET_VALUE(1'b0)
  ) u_port_rst_sync (
      .clk  (clk),
      .rst_n(port_sync_rst_n),
      .d    (axi_rst_n),
      .q    (port_rst_n)
  );

  // The port sees rst_n at a clk edge as well. We never sample rst_n itself,
  // which is an asynchronous reset everywhere else. The reset synchronizer
  // catches a pulse of any width and holds it, and the fr_sync2 after it moves
  // its fall onto a clk edge.
  fr_rst_sync u_core_rst_catch (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(core_caught_n)
  );

  fr_sync2 #(
      .RESET_VALUE(1'b0)
  ) u_core_rst_sync (
      .clk  (clk),
      .rst_n(port_rst_n),
      .d    (core_caught_n),
      .q    (core_rst_n)
  );

  fr_sync2 u_en_sync (
      .clk  (clk),
      .rst_n(port_rst_n),
      .d    (axi_en),
      .q    (en_sync)
  );

  // The enable synchronizer leaves reset reading low, so the port takes its
  // first address only once axi_en has passed it. Otherwise a burst in the
  // first two cycles after axi_rst_n would be refused while axi_en is high.
  reg [1:0] open_q;

  always @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) open_q <= 2'b00;
    else open_q <= {open_q[0], 1'b1};
  end

  wire port_open = open_q[1];

  wire source_active = seg_host_rd[FR_HOST_SOURCE_ACTIVE];
  wire lbist_busy = seg_lbist_rd[FR_LB_BUSY];

  // Handshake outputs. AXI wants every VALID and READY low during reset,
  // while the port state clears two edges after axi_rst_n falls. The master
  // is reset by axi_rst_n as well, so these outputs drop with it at once.
  wire port_awready;
  wire port_wready;
  wire port_bvalid;
  wire port_arready;
  wire port_rvalid;
  wire port_rlast;

  assign axi_awready = port_awready && axi_rst_n;
  assign axi_wready  = port_wready && axi_rst_n;
  assign axi_bvalid  = port_bvalid && axi_rst_n;
  assign axi_arready = port_arready && axi_rst_n;
  assign axi_rvalid  = port_rvalid && axi_rst_n;
  assign axi_rlast   = port_rlast && axi_rst_n;

  // write channels
  wire [FR_WORD_W-1:0] beat_data;
  wire in_store;
  wire in_push;
  wire in_strobe_cut;
  wire in_room_next;
  wire [IMAGE_BYTES-1:0] image_we;
  wire upd_req;
  wire [FR_AXI_UPDATE_SEG_W-1:0] upd_seg;
  wire upd_grant;

  fr_axi_wr #(
      .AXI_ID_W(AXI_ID_W)
  ) u_wr (
      .clk          (clk),
      .axi_rst_n    (axi_rst_n),
      .port_rst_n   (port_rst_n),
      .port_open    (port_open),
      .core_rst_n   (core_rst_n),
      .axi_en       (en_sync),
      .axi_awid     (axi_awid),
      .axi_awaddr   (axi_awaddr),
      .axi_awlen    (axi_awlen),
      .axi_awsize   (axi_awsize),
      .axi_awburst  (axi_awburst),
      .axi_awvalid  (axi_awvalid),
      .axi_awready  (port_awready),
      .axi_wdata    (axi_wdata),
      .axi_wstrb    (axi_wstrb),
      .axi_wlast    (axi_wlast),
      .axi_wvalid   (axi_wvalid),
      .axi_wready   (port_wready),
      .axi_bid      (axi_bid),
      .axi_bresp    (axi_bresp),
      .axi_bvalid   (port_bvalid),
      .axi_bready   (axi_bready),
      .beat_data    (beat_data),
      .source_active(source_active),
      .lbist_busy   (lbist_busy),
      .pk_cut       (pk_cut),
      .in_store     (in_store),
      .in_push      (in_push),
      .in_strobe_cut(in_strobe_cut),
      .in_room_next (in_room_next),
      .image_we     (image_we),
      .upd_req      (upd_req),
      .upd_seg      (upd_seg),
      .upd_grant    (upd_grant)
  );

  // read channels
  wire [WORD_ADDR_W-1:0] reg_word;
  wire [FR_WORD_W-1:0] reg_data;
  wire reg_ok;
  wire out_empty;
  wire [FR_WORD_W-1:0] out_head;
  wire out_pop;

  fr_axi_rd #(
      .AXI_ID_W(AXI_ID_W)
  ) u_rd (
      .clk        (clk),
      .axi_rst_n  (axi_rst_n),
      .port_rst_n (port_rst_n),
      .port_open  (port_open),
      .core_rst_n (core_rst_n),
      .axi_en     (en_sync),
      .axi_arid   (axi_arid),
      .axi_araddr (axi_araddr),
      .axi_arlen  (axi_arlen),
      .axi_arsize (axi_arsize),
      .axi_arburst(axi_arburst),
      .axi_arvalid(axi_arvalid),
      .axi_arready(port_arready),
      .axi_rid    (axi_rid),
      .axi_rdata  (axi_rdata),
      .axi_rresp  (axi_rresp),
      .axi_rlast  (port_rlast),
      .axi_rvalid (port_rvalid),
      .axi_rready (axi_rready),
      .reg_word   (reg_word),
      .reg_data   (reg_data),
      .reg_ok     (reg_ok),
      .out_empty  (out_empty),
      .out_head   (out_head),
      .out_pop    (out_pop)
  );

  // image and update bus
  wire [IMAGE_W-1:0] image;

  fr_axi_upd u_upd (
      .clk         (clk),
      .rst_n       (rst_n),
      .image_we    (image_we),
      .image_wdata (beat_data),
      .image       (image),
      .tap_wr_valid(tap_wr_valid),
      .tap_wr_data (tap_wr_data),
      .upd_req     (upd_req),
      .upd_seg     (upd_seg),
      .upd_grant   (upd_grant),
      .upd_valid   (upd_valid),
      .upd_data    (upd_data)
  );

  // PKT_IN
  wire [IN_COUNT_W-1:0] in_held;
  wire [FR_AXI_IN_TAKEN_W-1:0] in_taken;

  fr_axi_in u_in (
      .clk        (clk),
      .rst_n      (rst_n),
      .store      (in_store),
      .push       (in_push),
      .push_data  (beat_data),
      .flush      (pk_cut || in_strobe_cut),
      .room_next  (in_room_next),
      .held       (in_held),
      .pk_in_valid(pk_in_valid),
      .pk_in_ready(pk_in_ready),
      .pk_in_data (pk_in_data),
      .in_taken   (in_taken)
  );

  // PKT_OUT
  fr_axi_out #(
      .RET_DEPTH(RET_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .keep     (pk_keep),
      .ret_valid(pk_ret_valid),
      .ret_data (pk_ret_data),
      .pop      (out_pop),
      .empty    (out_empty),
      .head     (out_head),
      .free     (pk_out_free)
  );

  // register read decode
  fr_axi_regs #(
      .RET_DEPTH(RET_DEPTH),
      .IDCODE   (IDCODE)
  ) u_regs (
      .word        (reg_word),
      .read_data   (reg_data),
      .read_ok     (reg_ok),
      .image       (image),
      .in_held     (in_held),
      .out_free    (pk_out_free),
      .in_taken    (in_taken),
      .seg_top_rd  (seg_top_rd),
      .seg_host_rd (seg_host_rd),
      .seg_cap_rd  (seg_cap_rd),
      .seg_mbist_rd(seg_mbist_rd),
      .seg_bira_rd (seg_bira_rd),
      .seg_fuse_rd (seg_fuse_rd),
      .seg_lbist_rd(seg_lbist_rd)
  );

endmodule
