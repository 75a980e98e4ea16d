// Segment network: seven insertion bits with their segments, and the update queue.
// Block i is segment i's shift register (in the path only while insertion bit i is
// set) followed by insertion bit i, with segment 6 nearest TDI. Update-DR copies the
// write fields of every open segment into a TCK-side hold register, and the queue
// sends them one by one, lowest segment first, to the crossing.
module fr_tap_segnet (
    tck,
    trst_n,
    tck_rst_n,
    tap_reset,
    capture_dr,
    shift_dr,
    update_dr,
    tdi,
    seg_tdo,
    snapshot,
    upd_valid,
    upd_ready,
    upd_data
);

  `include "fr_seg.vh"

  localparam SEG_ID_W = 3;
  localparam CHAIN_W = FR_SEG_TOP_W + FR_SEG_HOST_W + FR_SEG_CAP_W + FR_SEG_MBIST_W +
      FR_SEG_BIRA_W + FR_SEG_FUSE_W + FR_SEG_LBIST_W;
  localparam UPD_W = SEG_ID_W + FR_SEG_WR_MAX;

  input wire tck;
  input wire trst_n;
  input wire tck_rst_n;

  // TAP controller, qualified by the SEGNET instruction
  input wire tap_reset;
  input wire capture_dr;
  input wire shift_dr;
  input wire update_dr;
  input wire tdi;
  output wire seg_tdo;

  // latest read views, segment 0 at bit 0
  input wire [CHAIN_W-1:0] snapshot;

  // update crossing
  output wire upd_valid;
  input wire upd_ready;
  output wire [UPD_W-1:0] upd_data;

  // segment geometry
  function integer seg_width;
    input integer index;
    begin
      case (index)
        FR_SEG_TOP: seg_width = FR_SEG_TOP_W;
        FR_SEG_HOST: seg_width = FR_SEG_HOST_W;
        FR_SEG_CAP: seg_width = FR_SEG_CAP_W;
        FR_SEG_MBIST: seg_width = FR_SEG_MBIST_W;
        FR_SEG_BIRA: seg_width = FR_SEG_BIRA_W;
        FR_SEG_FUSE: seg_width = FR_SEG_FUSE_W;
        default: seg_width = FR_SEG_LBIST_W;
      endcase
    end
  endfunction

  function integer seg_write_width;
    input integer index;
    begin
      case (index)
        FR_SEG_TOP: seg_write_width = FR_SEG_TOP_WR_W;
        FR_SEG_HOST: seg_write_width = FR_SEG_HOST_WR_W;
        FR_SEG_CAP: seg_write_width = FR_SEG_CAP_WR_W;
        FR_SEG_MBIST: seg_write_width = FR_SEG_MBIST_WR_W;
        FR_SEG_BIRA: seg_write_width = FR_SEG_BIRA_WR_W;
        FR_SEG_FUSE: seg_write_width = FR_SEG_FUSE_WR_W;
        default: seg_write_width = FR_SEG_LBIST_WR_W;
      endcase
    end
  endfunction

  function integer seg_offset;
    input integer index;
    integer k;
    begin
      seg_offset = 0;
      for (k = 0; k < index; k = k + 1) seg_offset = seg_offset + seg_width(k);
    end
  endfunction

  reg [FR_NUM_SEGS-1:0] sib_q;
  wire [FR_NUM_SEGS:0] block_in;

  reg [FR_NUM_SEGS-1:0] pending_q;
  wire [FR_SEG_WR_MAX*FR_NUM_SEGS-1:0] hold_flat;
  reg [SEG_ID_W-1:0] send_id;
  reg [FR_SEG_WR_MAX-1:0] send_data;
  wire send_accept;

  integer s;
  genvar i;

  assign block_in[FR_NUM_SEGS] = tdi;
  assign seg_tdo = block_in[0];

  // insertion bits
  always @(posedge tck or negedge trst_n) begin
    if (!trst_n) begin
      sib_q <= {FR_NUM_SEGS{1'b0}};
    end else if (tap_reset) begin
      sib_q <= {FR_NUM_SEGS{1'b0}};
    end else if (update_dr) begin
      sib_q <= block_in[FR_NUM_SEGS-1:0];
    end
  end

  generate
    for (i = 0; i < FR_NUM_SEGS; i = i + 1) begin : g_block
      localparam OFFSET = seg_offset(i);
      localparam WIDTH = seg_width(i);
      localparam WRITE_WIDTH = seg_write_width(i);

      reg [WIDTH-1:0] shift_q;
      reg insert_shift_q;
      reg [WRITE_WIDTH-1:0] hold_q;

      // segment register, LSB towards TDO
      always @(posedge tck) begin
        if (capture_dr && sib_q[i]) begin
          shift_q <= snapshot[OFFSET+:WIDTH];
        end else if (shift_dr && sib_q[i]) begin
          shift_q <= {block_in[i+1], shift_q[WIDTH-1:1]};
        end
      end

      // insertion bit shift stage
      always @(posedge tck) begin
        if (capture_dr) begin
          insert_shift_q <= sib_q[i];
        end else if (shift_dr) begin
          insert_shift_q <= sib_q[i] ? shift_q[0] : block_in[i+1];
        end
      end

      assign block_in[i] = insert_shift_q;

      // write fields held at Update-DR
      always @(posedge tck) begin
        if (update_dr && sib_q[i]) hold_q <= shift_q[WRITE_WIDTH-1:0];
      end

      if (WRITE_WIDTH < FR_SEG_WR_MAX) begin : g_pad
        assign hold_flat[FR_SEG_WR_MAX*i+:FR_SEG_WR_MAX] = {
          {(FR_SEG_WR_MAX - WRITE_WIDTH) {1'b0}}, hold_q
        };
      end else begin : g_full
        assign hold_flat[FR_SEG_WR_MAX*i+:FR_SEG_WR_MAX] = hold_q;
      end
    end
  endgenerate

  // update queue, lowest segment first
  always @(*) begin
    send_id   = {SEG_ID_W{1'b0}};
    send_data = hold_flat[FR_SEG_WR_MAX-1:0];
    for (s = FR_NUM_SEGS - 1; s >= 0; s = s - 1) begin
      if (pending_q[s]) begin
        send_id   = s[SEG_ID_W-1:0];
        send_data = hold_flat[FR_SEG_WR_MAX*s+:FR_SEG_WR_MAX];
      end
    end
  end

  assign upd_valid   = |pending_q;
  assign upd_data    = {send_id, send_data};
  assign send_accept = upd_valid && upd_ready;

  // A new update of a segment that is still queued replaces the queued one.
  generate
    for (i = 0; i < FR_NUM_SEGS; i = i + 1) begin : g_pending
      always @(posedge tck or negedge tck_rst_n) begin
        if (!tck_rst_n) pending_q[i] <= 1'b0;
        else if (update_dr && sib_q[i]) pending_q[i] <= 1'b1;
        else if (send_accept && send_id == i) pending_q[i] <= 1'b0;
      end
    end
  endgenerate

endmodule
