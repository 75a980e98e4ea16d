// Register read decode: ID, STATUS, IN_TAKEN, the image and the segment views
module fr_axi_regs (
    word,
    read_data,
    read_ok,
    image,
    in_held,
    out_free,
    in_taken,
    seg_top_rd,
    seg_host_rd,
    seg_cap_rd,
    seg_mbist_rd,
    seg_bira_rd,
    seg_fuse_rd,
    seg_lbist_rd
);

  `include "fr_pkt.vh"
  `include "fr_seg.vh"
  `include "fr_axi.vh"

  parameter RET_DEPTH = FR_AXI_RET_DEPTH;
  parameter [31:0] IDCODE = 32'h1F0D_F001;

  localparam WORD_ADDR_W = FR_AXI_ADDR_W - 2;
  localparam IMAGE_W = FR_AXI_IMAGE_WORDS * FR_WORD_W;
  localparam IN_COUNT_W = $clog2(FR_AXI_IN_DEPTH + 1);
  localparam VIEW_W = FR_AXI_SEG_WORDS * FR_WORD_W;

  localparam [WORD_ADDR_W-1:0] WORD_ID = FR_AXI_ID[FR_AXI_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WORD_STATUS = FR_AXI_STATUS[FR_AXI_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WORD_IN_TAKEN = FR_AXI_IN_TAKEN[FR_AXI_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WORD_IMAGE = FR_AXI_IMAGE[FR_AXI_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WORD_VIEW = FR_AXI_SEG_VIEW[FR_AXI_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] VIEW_STRIDE = FR_AXI_SEG_STRIDE[FR_AXI_ADDR_W-1:2];
  localparam integer IN_WORDS = FR_AXI_IN_DEPTH;
  localparam integer OUT_WORDS = RET_DEPTH;
  localparam [FR_AXI_ST_IN_FREE_W-1:0] IN_DEPTH = IN_WORDS[FR_AXI_ST_IN_FREE_W-1:0];
  localparam [FR_AXI_ST_OUT_HELD_W-1:0] OUT_DEPTH = OUT_WORDS[FR_AXI_ST_OUT_HELD_W-1:0];

  input wire [WORD_ADDR_W-1:0] word;
  output wire [FR_WORD_W-1:0] read_data;
  output wire read_ok;

  // sources
  input wire [IMAGE_W-1:0] image;
  input wire [IN_COUNT_W-1:0] in_held;
  input wire [FR_AXI_RET_W-1:0] out_free;
  input wire [FR_AXI_IN_TAKEN_W-1:0] in_taken;
  input wire [FR_SEG_TOP_W-1:0] seg_top_rd;
  input wire [FR_SEG_HOST_W-1:0] seg_host_rd;
  input wire [FR_SEG_CAP_W-1:0] seg_cap_rd;
  input wire [FR_SEG_MBIST_W-1:0] seg_mbist_rd;
  input wire [FR_SEG_BIRA_W-1:0] seg_bira_rd;
  input wire [FR_SEG_FUSE_W-1:0] seg_fuse_rd;
  input wire [FR_SEG_LBIST_W-1:0] seg_lbist_rd;

  // STATUS
  wire [FR_AXI_ST_IN_FREE_W-1:0] in_free = IN_DEPTH - {{(FR_AXI_ST_IN_FREE_W - IN_COUNT_W) {1'b0}}, in_held};
  wire [FR_AXI_ST_OUT_HELD_W-1:0] out_held = OUT_DEPTH - out_free;
  reg [FR_WORD_W-1:0] status;

  always @(*) begin
    status = {FR_WORD_W{1'b0}};
    status[FR_AXI_ST_IN_FREE_LSB+:FR_AXI_ST_IN_FREE_W] = in_free;
    status[FR_AXI_ST_OUT_HELD_LSB+:FR_AXI_ST_OUT_HELD_W] = out_held;
    status[FR_AXI_ST_SOURCE] = seg_host_rd[FR_HOST_SOURCE_ACTIVE];
    status[FR_AXI_ST_KEEP] = seg_host_rd[FR_HOST_KEEP_ACTIVE];
    status[FR_AXI_ST_PENDING] = seg_host_rd[FR_HOST_PENDING];
    status[FR_AXI_ST_LBIST_BUSY] = seg_lbist_rd[FR_LB_BUSY];
    status[FR_AXI_ST_CREDIT_WAIT] = seg_host_rd[FR_HOST_CREDIT_WAIT];
  end

  // segment views, each padded with zeros to eight words
  wire [FR_NUM_SEGS*VIEW_W-1:0] views = {
    {(VIEW_W - FR_SEG_LBIST_W) {1'b0}},
    seg_lbist_rd,
    {(VIEW_W - FR_SEG_FUSE_W) {1'b0}},
    seg_fuse_rd,
    {(VIEW_W - FR_SEG_BIRA_W) {1'b0}},
    seg_bira_rd,
    {(VIEW_W - FR_SEG_MBIST_W) {1'b0}},
    seg_mbist_rd,
    {(VIEW_W - FR_SEG_CAP_W) {1'b0}},
    seg_cap_rd,
    {(VIEW_W - FR_SEG_HOST_W) {1'b0}},
    seg_host_rd,
    {(VIEW_W - FR_SEG_TOP_W) {1'b0}},
    seg_top_rd
  };

  // AND-OR read mux over every readable word
  reg [FR_WORD_W-1:0] data;
  reg ok;
  integer s;
  integer i;

  always @(*) begin
    data = {FR_WORD_W{1'b0}};
    ok   = 1'b0;

    if (word == WORD_ID) begin
      data = data | IDCODE;
      ok   = 1'b1;
    end
    if (word == WORD_STATUS) begin
      data = data | status;
      ok   = 1'b1;
    end
    if (word == WORD_IN_TAKEN) begin
      data = data | {{(FR_WORD_W - FR_AXI_IN_TAKEN_W) {1'b0}}, in_taken};
      ok   = 1'b1;
    end

    for (i = 0; i < FR_AXI_IMAGE_WORDS; i = i + 1) begin
      if (word == WORD_IMAGE + i[WORD_ADDR_W-1:0]) begin
        data = data | image[FR_WORD_W*i+:FR_WORD_W];
        ok   = 1'b1;
      end
    end

    for (s = 0; s < FR_NUM_SEGS; s = s + 1) begin
      for (i = 0; i < FR_AXI_SEG_WORDS; i = i + 1) begin
        if (word == WORD_VIEW + VIEW_STRIDE * s[WORD_ADDR_W-1:0] + i[WORD_ADDR_W-1:0]) begin
          data = data | views[VIEW_W*s+FR_WORD_W*i+:FR_WORD_W];
          ok   = 1'b1;
        end
      end
    end
  end

  assign read_data = data;
  assign read_ok   = ok;

endmodule
