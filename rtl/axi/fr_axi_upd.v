// Write image and the clk-side update bus. TAP updates and UPDATE writes share
// one bus, whose pulses are registered and at least FR_UPD_GAP cycles apart. A
// TAP update that comes inside the gap waits in a one-entry slot and goes first
// when the gap ends, and a TAP update goes ahead of an UPDATE write that is
// ready in the same cycle.
module fr_axi_upd (
    clk,
    rst_n,
    image_we,
    image_wdata,
    image,
    tap_wr_valid,
    tap_wr_data,
    upd_req,
    upd_seg,
    upd_grant,
    upd_valid,
    upd_data
);

  `include "fr_pkt.vh"
  `include "fr_seg.vh"
  `include "fr_axi.vh"

  localparam IMAGE_W = FR_AXI_IMAGE_WORDS * FR_WORD_W;
  localparam IMAGE_BYTES = IMAGE_W / 8;
  localparam GAP_W = $clog2(FR_UPD_GAP);
  localparam integer GAP_LAST = FR_UPD_GAP - 1;
  localparam [GAP_W-1:0] GAP_LOAD = GAP_LAST[GAP_W-1:0];

  input wire clk;
  input wire rst_n;

  // write image
  input wire [IMAGE_BYTES-1:0] image_we;
  input wire [FR_WORD_W-1:0] image_wdata;
  output wire [IMAGE_W-1:0] image;

  // TAP crossing
  input wire [FR_NUM_SEGS-1:0] tap_wr_valid;
  input wire [FR_SEG_WR_MAX-1:0] tap_wr_data;

  // UPDATE write waiting at the port
  input wire upd_req;
  input wire [FR_AXI_UPDATE_SEG_W-1:0] upd_seg;
  output wire upd_grant;

  // update bus
  output wire [FR_NUM_SEGS-1:0] upd_valid;
  output wire [FR_SEG_WR_MAX-1:0] upd_data;

  // Image bytes. Each gate also opens while rst_n is low, because a simulator
  // applies the asynchronous reset only on an edge, and a reset that is low
  // from time zero would otherwise leave a byte at its initial value. A byte
  // is held inverted and set by the reset, because the library's flops with
  // an asynchronous reset have an inverted output only, and the inverters
  // then sit once on the write data instead of on every image bit.
  wire [FR_WORD_W-1:0] image_wdata_n = ~image_wdata;

  genvar b;
  generate
    for (b = 0; b < IMAGE_BYTES; b = b + 1) begin : g_byte
      wire byte_clk;
      reg [7:0] byte_q;

      fr_cg u_byte_cg (
          .clk        (clk),
          .enable     (image_we[b] || !rst_n),
          .test_enable(1'b0),
          .gclk       (byte_clk)
      );

      always @(posedge byte_clk or negedge rst_n) begin
        if (!rst_n) byte_q <= 8'hFF;
        else byte_q <= image_wdata_n[8*(b%4)+:8];
      end

      assign image[8*b+:8] = ~byte_q;
    end
  endgenerate

  // arbitration
  reg [GAP_W-1:0] gap_q;
  reg slot_valid_q;
  reg [FR_NUM_SEGS-1:0] slot_seg_q;
  reg [FR_NUM_SEGS-1:0] valid_q;
  reg axi_armed_q;

  // The port drops a waiting UPDATE only once it sees rst_n low, two edges
  // after the fall, and rst_n can already be high again by then. So after a
  // reset we grant no request until we have seen the port without one.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) axi_armed_q <= 1'b0;
    else if (!upd_req) axi_armed_q <= 1'b1;
  end

  wire gap_free = (gap_q == {GAP_W{1'b0}});
  wire tap_arrive = |tap_wr_valid;
  wire send_slot = gap_free && slot_valid_q;
  wire send_tap = gap_free && !slot_valid_q && tap_arrive;
  wire send_axi = gap_free && !slot_valid_q && !tap_arrive && upd_req && axi_armed_q;
  wire send = send_slot || send_tap || send_axi;
  wire slot_fill = tap_arrive && !send_tap;

  wire [FR_NUM_SEGS-1:0] axi_seg_onehot = {{(FR_NUM_SEGS - 1) {1'b0}}, 1'b1} << upd_seg;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gap_q <= {GAP_W{1'b0}};
      slot_valid_q <= 1'b0;
      slot_seg_q <= {FR_NUM_SEGS{1'b0}};
      valid_q <= {FR_NUM_SEGS{1'b0}};
    end else begin
      if (send) gap_q <= GAP_LOAD;
      else if (!gap_free) gap_q <= gap_q - 1'b1;

      if (slot_fill) begin
        slot_valid_q <= 1'b1;
        slot_seg_q   <= tap_wr_valid;
      end else if (send_slot) begin
        slot_valid_q <= 1'b0;
      end

      if (send_slot) valid_q <= slot_seg_q;
      else if (send_tap) valid_q <= tap_wr_valid;
      else if (send_axi) valid_q <= axi_seg_onehot;
      else valid_q <= {FR_NUM_SEGS{1'b0}};
    end
  end

  // The bus data is taken straight from the crossing or the image, picked by a
  // flop at each pulse, so no TAP data bit reaches a flop here and the inputs
  // need no hold repair. Both sources stay put while the units decode, because
  // the crossing changes its data only with its next update, at least 6 TCK
  // cycles later, and the port passes on no image write before the sixth edge
  // after an UPDATE's pulse, an axi_rst_n alone included. The slot keeps only
  // the segment for the same reason. In reset the bus shows the image, which
  // is clear then.
  reg from_tap_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) from_tap_q <= 1'b0;
    else if (send_slot || send_tap) from_tap_q <= 1'b1;
    else if (send_axi) from_tap_q <= 1'b0;
  end

  assign upd_grant = send_axi;
  assign upd_valid = valid_q;
  assign upd_data  = from_tap_q ? tap_wr_data : image[FR_SEG_WR_MAX-1:0];

endmodule
