// Slot engine of one node: finds the node's slots in the ring words of a packet.
//
// We keep the next slot's position as a count of payload words to skip and a
// bit offset, and add the ring stride after each slot start, so nothing
// divides. A slot that runs past the end of a word is completed from the next
// payload word, whose low bits meet the held top bits of the previous word in
// one extraction window. The write-back value is rotated into place once, in
// the first word of its slot, and the part that falls into the next word is
// held until that word passes.
module fr_node_ring #(
    parameter WORD_W = 32,
    parameter WORD_BITS_W = 5,
    parameter SLOT_W = 16,
    parameter SLOT_W_W = 5,
    parameter SKIP_W = 5,
    parameter COUNT_W = 17
) (
    input wire clk,
    input wire rst_n,

    // ring word entering the node
    input wire              ri_valid,
    input wire              ri_sop,
    input wire              ri_eop,
    input wire [WORD_W-1:0] ri_data,

    // packet and geometry
    input wire                   pkt_live,
    input wire [    COUNT_W-1:0] slot_count,
    input wire [   SLOT_W_W-1:0] slot_width,
    input wire [     SKIP_W-1:0] prefix_words,
    input wire [WORD_BITS_W-1:0] prefix_bits,
    input wire [     SKIP_W-1:0] stride_words,
    input wire [WORD_BITS_W-1:0] stride_bits,
    input wire [     SLOT_W-1:0] wb_data,

    // slots
    output wire               slot_start,
    output wire               slot_done,
    output wire [COUNT_W-1:0] slot_index,
    output wire [ SLOT_W-1:0] slot_data,
    output wire [ WORD_W-1:0] wo_data
);

  // bits of a straddling slot that can fall into either word
  localparam HELD_W = SLOT_W - 1;
  localparam WINDOW_W = WORD_W + HELD_W;
  localparam POS_W = WORD_BITS_W + 1;

  // power-of-two span for the write-back rotation, at most WORD_W
  function integer rotate_span;
    input integer width;
    integer span;
    begin
      span = 1;
      while (span < width) span = span * 2;
      rotate_span = span;
    end
  endfunction

  localparam ROT_W = rotate_span(SLOT_W);
  localparam ROT_BITS_W = $clog2(ROT_W);

  // ring word decode
  wire word_header = ri_valid & ri_sop;
  wire word_trailer = ri_valid & ri_eop;
  wire word_payload = ri_valid & !ri_sop & !ri_eop;

  // position state
  reg live_q;
  reg straddle_q;
  reg [SKIP_W-1:0] skip_q;
  reg [WORD_BITS_W-1:0] offset_q;
  reg [WORD_BITS_W-1:0] held_offset_q;
  reg [COUNT_W-1:0] index_q;
  reg [COUNT_W-1:0] count_q;
  reg [HELD_W-1:0] held_data_q;
  reg [HELD_W-1:0] held_wb_q;

  // The offset register already points at the next slot while a straddling
  // slot finishes, so its end and window position come from the held offset.
  wire [WORD_BITS_W-1:0] slot_offset = straddle_q ? held_offset_q : offset_q;
  wire [POS_W-1:0] slot_end = {1'b0, slot_offset} + {{(POS_W - SLOT_W_W) {1'b0}}, slot_width};
  wire end_full = slot_end[WORD_BITS_W];
  wire [WORD_BITS_W-1:0] end_bits = slot_end[WORD_BITS_W-1:0];

  // A slot that starts in the word where the previous one finishes always
  // straddles, because the stride is at least a word.
  wire start_straddles = straddle_q | (end_full & (end_bits != {WORD_BITS_W{1'b0}}));

  // slot count
  wire [COUNT_W-1:0] index_next = index_q + 1'b1;
  wire index_last = index_next == count_q;
  wire start_allowed = straddle_q ? !index_last : live_q;

  // Both outputs are a register term gated by the payload word, so they
  // reach the clock-gate enables of fr_node early.
  wire start_armed = (skip_q == {SKIP_W{1'b0}}) & start_allowed;
  wire done_armed = straddle_q | (start_armed & !start_straddles);

  assign slot_start = word_payload & start_armed;
  assign slot_done  = word_payload & done_armed;
  assign slot_index = index_q;

  // next slot position
  wire [WORD_BITS_W:0] offset_sum = {1'b0, offset_q} + {1'b0, stride_bits};
  wire [SKIP_W-1:0] skip_after = offset_sum[WORD_BITS_W] ? stride_words : stride_words - 1'b1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      live_q <= 1'b0;
      straddle_q <= 1'b0;
    end else if (word_header) begin
      live_q <= pkt_live & (slot_count != {COUNT_W{1'b0}});
      straddle_q <= 1'b0;
    end else if (word_trailer) begin
      live_q <= 1'b0;
      straddle_q <= 1'b0;
    end else if (word_payload) begin
      if (slot_done) live_q <= !index_last;
      straddle_q <= slot_start & start_straddles;
    end
  end

  always @(posedge clk) begin
    if (word_header) begin
      skip_q   <= prefix_words;
      offset_q <= prefix_bits;
      index_q  <= {COUNT_W{1'b0}};
      count_q  <= slot_count;
    end else if (word_payload) begin
      if (slot_start) begin
        skip_q <= skip_after;
        offset_q <= offset_sum[WORD_BITS_W-1:0];
        held_offset_q <= offset_q;
      end else if (skip_q != {SKIP_W{1'b0}}) begin
        skip_q <= skip_q - 1'b1;
      end
      if (slot_done) index_q <= index_next;
    end
  end

  // slot extraction
  // The window holds the top bits of the previous payload word below the
  // current word, so a straddling slot reads as one field. Each stage of the
  // shifter passes through the bits that no slot position can select.
  localparam [POS_W:0] HELD_POS = HELD_W[POS_W:0];
  wire [POS_W:0] window_sum = {2'b00, slot_offset} + HELD_POS;
  wire [POS_W-1:0] window_pos = {window_sum[POS_W-1] & !straddle_q, window_sum[POS_W-2:0]};
  /* verilator lint_off UNUSEDSIGNAL */
  reg [WINDOW_W-1:0] window;
  /* verilator lint_on UNUSEDSIGNAL */
  integer level;
  integer i;
  integer turn;
  integer j;

  always @(*) begin
    window = {ri_data, held_data_q};
    for (level = POS_W - 1; level >= 0; level = level - 1) begin
      for (i = 0; i + (1 << level) < WINDOW_W; i = i + 1) begin
        if (window_pos[level]) window[i] = window[i+(1<<level)];
      end
    end
  end

  assign slot_data = window[SLOT_W-1:0];

  always @(posedge clk) begin
    if (word_payload) held_data_q <= ri_data[WORD_W-1-:HELD_W];
  end

  wire [WORD_W-1:0] data_out;

  // write-back value
  // Word bit b of a slot at offset o carries slot bit (b - o) mod ROT_W, so one
  // rotation inside ROT_W bits serves every copy across the word.
  wire [ROT_W-1:0] wb_wide = {{(ROT_W - SLOT_W) {1'b0}}, wb_data};
  wire [ROT_BITS_W-1:0] wb_turn = offset_q[ROT_BITS_W-1:0];
  reg [ROT_W-1:0] wb_rotated;
  reg [ROT_W-1:0] wb_stage;

  always @(*) begin
    wb_rotated = wb_wide;
    for (turn = 0; turn < ROT_BITS_W; turn = turn + 1) begin
      wb_stage = wb_rotated;
      for (j = 0; j < ROT_W; j = j + 1) begin
        if (wb_turn[turn]) wb_rotated[j] = wb_stage[(j+ROT_W-(1<<turn))%ROT_W];
      end
    end
  end

  wire [WORD_W-1:0] wb_word = {(WORD_W / ROT_W) {wb_rotated}};

  always @(posedge clk) begin
    if (slot_start) held_wb_q <= wb_word[HELD_W-1:0];
  end

  // write-back region
  function automatic [WORD_W-1:0] thermo;
    input [WORD_BITS_W-1:0] value;
    reg [WORD_W-1:0] code;
    reg [WORD_W-1:0] next;
    integer lv;
    integer k;
    begin
      code = {WORD_W{1'b0}};
      next = {WORD_W{1'b0}};
      for (lv = 0; lv < WORD_BITS_W; lv = lv + 1) begin
        for (k = 0; k < (1 << lv); k = k + 1) begin
          next[k] = value[lv] | code[k];
          next[k+(1<<lv)] = value[lv] & code[k];
        end
        code = next;
      end
      thermo = code;
    end
  endfunction
  wire [WORD_W-1:0] below_end_all = thermo(end_bits);
  wire [WORD_W-1:0] below_offset_all = thermo(offset_q);
  genvar b;

  generate
    for (b = 0; b < WORD_W; b = b + 1) begin : g_bit
      wire below_end = below_end_all[b];
      wire from_offset = !below_offset_all[b];
      wire in_start = slot_start & from_offset & (start_straddles | end_full | below_end);

      if (b < HELD_W) begin : g_held
        wire in_finish = word_payload & straddle_q & below_end;
        assign data_out[b] = in_finish ? held_wb_q[b] : (in_start ? wb_word[b] : ri_data[b]);
      end else begin : g_plain
        assign data_out[b] = in_start ? wb_word[b] : ri_data[b];
      end
    end
  endgenerate

  assign wo_data = data_out;

endmodule
