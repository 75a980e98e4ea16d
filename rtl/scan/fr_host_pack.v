// Head repack of frames narrower than FR_PACE_BITS.
// Payload words fill a three-word window, and each ring word is cut from its
// low two words by a funnel shift at the current bit offset, masked to the
// frame bits left, so every frame starts a fresh ring word. The third word
// lets a word be pulled whenever a slot is free at the start of the cycle,
// which keeps the pull off the emit logic.
// A core's slot always completes in the same word of a frame, so we pace each
// word position on its own: word j of a frame leaves at least FR_SHIFT_SPACING
// cycles after word j of the frame before, in this packet or the last one.
// Pacing only the frame start is not enough when a pad gap delays the later
// words of one frame.
module fr_host_pack (
    clk,
    rst_n,
    pack_start,
    pack_frames,
    pack_active,
    pack_hold,
    frame_bits,
    word_valid,
    word_data,
    pack_pull,
    pack_emit,
    pack_last,
    pack_word
);

  `include "fr_pkt.vh"

  localparam FRAMES_W = FR_CFG_C_W + 1;
  localparam FRAME_LEFT_W = $clog2(FR_PACE_BITS);
  localparam TAKE_W = FR_WORD_BITS_W + 1;
  localparam FRAME_WORDS = FR_PACE_BITS / FR_WORD_W;
  localparam FRAME_WORD_W = (FRAME_WORDS > 1) ? $clog2(FRAME_WORDS) : 1;
  localparam SPACE_W = $clog2(FR_SHIFT_SPACING);
  localparam WINDOW_W = 2;
  localparam [WINDOW_W-1:0] WINDOW_FULL = 2'd3;
  localparam [TAKE_W-1:0] WORD_TAKE = FR_WORD_W;
  localparam [FRAME_LEFT_W-1:0] WORD_STEP = FR_WORD_W;
  localparam integer SPACE_LAST = FR_SHIFT_SPACING - 1;

  input wire clk;
  input wire rst_n;

  // packet control
  input wire pack_start;
  input wire [FRAMES_W-1:0] pack_frames;
  input wire pack_active;
  input wire pack_hold;
  input wire [FRAME_LEFT_W-1:0] frame_bits;

  // payload words in
  input wire word_valid;
  input wire [FR_WORD_W-1:0] word_data;
  output wire pack_pull;

  // ring words out
  output wire pack_emit;
  output wire pack_last;
  output wire [FR_WORD_W-1:0] pack_word;

  reg [FR_WORD_W-1:0] window_q[0:2];
  reg [WINDOW_W-1:0] window_count_q;
  reg [FR_WORD_BITS_W-1:0] window_offset_q;
  reg [FRAME_LEFT_W-1:0] frame_left_q;
  reg [FRAMES_W-1:0] frames_left_q;
  reg [SPACE_W-1:0] space_q[0:FRAME_WORDS-1];
  reg [FRAME_WORD_W-1:0] frame_word_q;
  integer i;

  // bits of this ring word and whether the window holds them
  wire frame_end = (frame_left_q <= WORD_STEP);
  wire [TAKE_W-1:0] take_bits = frame_end ? frame_left_q[TAKE_W-1:0] : WORD_TAKE;
  wire [FR_WORD_W-1:0] take_mask = ~({FR_WORD_W{1'b1}} << take_bits);
  wire [TAKE_W:0] offset_sum = {2'b00, window_offset_q} + {1'b0, take_bits};
  wire need_high = (offset_sum > {1'b0, WORD_TAKE});
  wire window_empty = (window_count_q == {WINDOW_W{1'b0}});
  wire window_ready = need_high ? window_count_q[1] : (!window_empty || word_valid);
  wire pace_ok = (space_q[frame_word_q] == {SPACE_W{1'b0}});

  assign pack_emit = pack_active && (frames_left_q != {FRAMES_W{1'b0}}) && window_ready &&
      pace_ok && !pack_hold;
  assign pack_last = pack_emit && frame_end && (frames_left_q == {{(FRAMES_W - 1) {1'b0}}, 1'b1});

  wire consume = pack_emit && offset_sum[FR_WORD_BITS_W];
  wire [WINDOW_W-1:0] fill_slot = window_count_q - {{(WINDOW_W - 1) {1'b0}}, consume};
  assign pack_pull = pack_active && word_valid && (window_count_q != WINDOW_FULL);

  // Funnel shift over the low two window words, of which one word is used.
  // An empty window takes its low word straight from the input, so the first
  // ring word of a packet leaves in the cycle after its header.
  wire [  FR_WORD_W-1:0] window_low = window_empty ? word_data : window_q[0];
  /* verilator lint_off UNUSEDSIGNAL */
  wire [2*FR_WORD_W-1:0] funnel = {window_q[1], window_low} >> window_offset_q;
  /* verilator lint_on UNUSEDSIGNAL */

  assign pack_word = funnel[FR_WORD_W-1:0] & take_mask;

  // frame position and pacing
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      window_count_q <= {WINDOW_W{1'b0}};
      window_offset_q <= {FR_WORD_BITS_W{1'b0}};
      frame_left_q <= {FRAME_LEFT_W{1'b0}};
      frames_left_q <= {FRAMES_W{1'b0}};
      for (i = 0; i < FRAME_WORDS; i = i + 1) space_q[i] <= {SPACE_W{1'b0}};
      frame_word_q <= {FRAME_WORD_W{1'b0}};
    end else begin
      if (pack_start) begin
        window_count_q <= {WINDOW_W{1'b0}};
        window_offset_q <= {FR_WORD_BITS_W{1'b0}};
        frame_left_q <= frame_bits;
        frames_left_q <= pack_frames;
        frame_word_q <= {FRAME_WORD_W{1'b0}};
      end else begin
        window_count_q <= window_count_q + {{(WINDOW_W - 1) {1'b0}}, pack_pull} -
            {{(WINDOW_W - 1) {1'b0}}, consume};
        if (pack_emit) begin
          window_offset_q <= offset_sum[FR_WORD_BITS_W-1:0];
          if (frame_end) begin
            frame_word_q  <= {FRAME_WORD_W{1'b0}};
            frame_left_q  <= frame_bits;
            frames_left_q <= frames_left_q - 1'b1;
          end else begin
            frame_word_q <= frame_word_q + 1'b1;
            frame_left_q <= frame_left_q - WORD_STEP;
          end
        end
      end

      for (i = 0; i < FRAME_WORDS; i = i + 1) begin
        if (pack_emit && (frame_word_q == i[FRAME_WORD_W-1:0])) begin
          space_q[i] <= SPACE_LAST[SPACE_W-1:0];
        end else if (space_q[i] != {SPACE_W{1'b0}}) begin
          space_q[i] <= space_q[i] - 1'b1;
        end
      end
    end
  end

  // window words
  always @(posedge clk) begin
    if (pack_pull && (fill_slot == 2'd0)) begin
      window_q[0] <= word_data;
    end else if (consume) begin
      window_q[0] <= window_q[1];
    end
    if (pack_pull && (fill_slot == 2'd1)) begin
      window_q[1] <= word_data;
    end else if (consume) begin
      window_q[1] <= window_q[2];
    end
    if (pack_pull && (fill_slot == 2'd2)) window_q[2] <= word_data;
  end

endmodule
