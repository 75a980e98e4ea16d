// Each AXI handshake of the port reaches one flop: two copies of the write and
// read channels start in the same state and get the same inputs, except every
// VALID and READY of the master, which may differ between them. After one
// edge only the flops that decide a handshake may differ.
module fr_axi_take_prop (
    input wire        clk,
    input wire        axi_rst_n,
    input wire        port_rst_n,
    input wire        port_open,
    input wire        core_rst_n,
    input wire        axi_en,
    input wire [ 3:0] axi_awid,
    input wire [11:0] axi_awaddr,
    input wire [ 7:0] axi_awlen,
    input wire [ 2:0] axi_awsize,
    input wire [ 1:0] axi_awburst,
    input wire [31:0] axi_wdata,
    input wire [ 3:0] axi_wstrb,
    input wire        axi_wlast,
    input wire        source_active,
    input wire        lbist_busy,
    input wire        pk_cut,
    input wire        in_room_next,
    input wire        upd_grant,
    input wire [ 3:0] axi_arid,
    input wire [11:0] axi_araddr,
    input wire [ 7:0] axi_arlen,
    input wire [ 2:0] axi_arsize,
    input wire [ 1:0] axi_arburst,
    input wire [31:0] reg_data,
    input wire        reg_ok,
    input wire        out_empty,
    input wire [31:0] out_head,
    input wire [ 1:0] axi_awvalid,
    input wire [ 1:0] axi_wvalid,
    input wire [ 1:0] axi_bready,
    input wire [ 1:0] axi_arvalid,
    input wire [ 1:0] axi_rready
);

  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;

  genvar c;
  generate
    for (c = 0; c < 2; c = c + 1) begin : g_copy
      wire        awready;
      wire        wready;
      wire [ 3:0] bid;
      wire [ 1:0] bresp;
      wire        bvalid;
      wire [31:0] beat_data;
      wire        in_store;
      wire        in_push;
      wire        in_strobe_cut;
      wire [15:0] image_we;
      wire        upd_req;
      wire [ 2:0] upd_seg;
      wire        arready;
      wire [ 3:0] rid;
      wire [31:0] rdata;
      wire [ 1:0] rresp;
      wire        rlast;
      wire        rvalid;
      wire [ 9:0] reg_word;
      wire        out_pop;

      fr_axi_wr u_wr (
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
          .axi_awvalid  (axi_awvalid[c]),
          .axi_awready  (awready),
          .axi_wdata    (axi_wdata),
          .axi_wstrb    (axi_wstrb),
          .axi_wlast    (axi_wlast),
          .axi_wvalid   (axi_wvalid[c]),
          .axi_wready   (wready),
          .axi_bid      (bid),
          .axi_bresp    (bresp),
          .axi_bvalid   (bvalid),
          .axi_bready   (axi_bready[c]),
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

      fr_axi_rd u_rd (
          .clk        (clk),
          .axi_rst_n  (axi_rst_n),
          .port_rst_n (port_rst_n),
          .port_open  (port_open),
          .core_rst_n (core_rst_n),
          .axi_en     (axi_en),
          .axi_arid   (axi_arid),
          .axi_araddr (axi_araddr),
          .axi_arlen  (axi_arlen),
          .axi_arsize (axi_arsize),
          .axi_arburst(axi_arburst),
          .axi_arvalid(axi_arvalid[c]),
          .axi_arready(arready),
          .axi_rid    (rid),
          .axi_rdata  (rdata),
          .axi_rresp  (rresp),
          .axi_rlast  (rlast),
          .axi_rvalid (rvalid),
          .axi_rready (axi_rready[c]),
          .reg_word   (reg_word),
          .reg_data   (reg_data),
          .reg_ok     (reg_ok),
          .out_empty  (out_empty),
          .out_head   (out_head),
          .out_pop    (out_pop)
      );
    end
  endgenerate

  // write channels: all but the AW, W and B decision flops
  wire same_wr_rest =
      (g_copy[0].u_wr.resp_q == g_copy[1].u_wr.resp_q) &&
      (g_copy[0].u_wr.queue_q == g_copy[1].u_wr.queue_q) &&
      (g_copy[0].u_wr.drop_q == g_copy[1].u_wr.drop_q) &&
      (g_copy[0].u_wr.err_q == g_copy[1].u_wr.err_q) &&
      (g_copy[0].u_wr.incr_q == g_copy[1].u_wr.incr_q) &&
      (g_copy[0].u_wr.word_q == g_copy[1].u_wr.word_q) &&
      (g_copy[0].u_wr.id_q == g_copy[1].u_wr.id_q) &&
      (g_copy[0].u_wr.wready_q == g_copy[1].u_wr.wready_q) &&
      (g_copy[0].u_wr.bresp_q == g_copy[1].u_wr.bresp_q) &&
      (g_copy[0].u_wr.req_q == g_copy[1].u_wr.req_q) &&
      (g_copy[0].u_wr.grant_q == g_copy[1].u_wr.grant_q) &&
      (g_copy[0].u_wr.seg_q == g_copy[1].u_wr.seg_q) &&
      (g_copy[0].u_wr.gap_q == g_copy[1].u_wr.gap_q) &&
      (g_copy[0].u_wr.beat_data_q == g_copy[1].u_wr.beat_data_q) &&
      (g_copy[0].u_wr.beat_strb_q == g_copy[1].u_wr.beat_strb_q) &&
      (g_copy[0].u_wr.beat_last_q == g_copy[1].u_wr.beat_last_q);
  wire same_wr_takes =
      (g_copy[0].u_wr.data_q == g_copy[1].u_wr.data_q) &&
      (g_copy[0].u_wr.beat_valid_q == g_copy[1].u_wr.beat_valid_q) &&
      (g_copy[0].u_wr.bvalid_q == g_copy[1].u_wr.bvalid_q);

  // read channels: all but the AR and R decision flops
  wire same_rd_rest =
      (g_copy[0].u_rd.queue_q == g_copy[1].u_rd.queue_q) &&
      (g_copy[0].u_rd.fail_q == g_copy[1].u_rd.fail_q) &&
      (g_copy[0].u_rd.incr_q == g_copy[1].u_rd.incr_q) &&
      (g_copy[0].u_rd.word_q == g_copy[1].u_rd.word_q) &&
      (g_copy[0].u_rd.left_q == g_copy[1].u_rd.left_q) &&
      (g_copy[0].u_rd.id_q == g_copy[1].u_rd.id_q) &&
      (g_copy[0].u_rd.write_ptr_q == g_copy[1].u_rd.write_ptr_q) &&
      (g_copy[0].u_rd.ripe_ptr_q == g_copy[1].u_rd.ripe_ptr_q) &&
      (g_copy[0].u_rd.read_base_q == g_copy[1].u_rd.read_base_q) &&
      (g_copy[0].u_rd.young_q == g_copy[1].u_rd.young_q) &&
      (g_copy[0].u_rd.young_fail_q == g_copy[1].u_rd.young_fail_q) &&
      (g_copy[0].u_rd.beat_fail_q == g_copy[1].u_rd.beat_fail_q) &&
      (g_copy[0].u_rd.g_beat[0].beat_q == g_copy[1].u_rd.g_beat[0].beat_q) &&
      (g_copy[0].u_rd.g_beat[1].beat_q == g_copy[1].u_rd.g_beat[1].beat_q) &&
      (g_copy[0].u_rd.g_beat[2].beat_q == g_copy[1].u_rd.g_beat[2].beat_q) &&
      (g_copy[0].u_rd.g_beat[3].beat_q == g_copy[1].u_rd.g_beat[3].beat_q);
  wire same_rd_takes =
      (g_copy[0].u_rd.fetch_q == g_copy[1].u_rd.fetch_q) &&
      (g_copy[0].u_rd.read_taken_q == g_copy[1].u_rd.read_taken_q);

  always @* begin
    if (!started) begin
      assume (same_wr_rest && same_wr_takes && same_rd_rest && same_rd_takes);
    end else begin
      assert (same_wr_rest);
      assert (same_rd_rest);
    end
  end

  // the handshakes can differ, so the check is not empty
  always @* if (started) cover (!same_wr_takes && !same_rd_takes);

endmodule
