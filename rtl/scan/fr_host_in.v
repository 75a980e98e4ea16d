// Pad input register, header pre-checks and a three-word input queue.
// The input is the pads or, while SOURCE is 1, the AXI PKT_IN queue, and the
// two are handled alike. Each accepted word is registered as it comes in,
// checked as if it were a header (CRC-8, opcode and flags) and queued with the
// results, so the head decides on registered flags. Ready is registered and
// counts the word in the input register, so a full queue never drops a word.
// The queue shifts towards its head entry, so the head reads a register and no
// read mux. While a segment update waits, ready also falls at the next packet
// boundary on the input, found by following the header lengths of the words
// taken. The head corrects that framing as it decides each header, and the
// buffered words behind the header are framed again from there.
module fr_host_in (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    pk_in_valid,
    pk_in_ready,
    pk_in_data,
    in_source,
    queue_pop,
    queue_valid,
    queue_word,
    queue_crc_ok,
    queue_format_ok,
    queue_opened,
    stop_request,
    head_starved,
    head_framed,
    head_single,
    head_length,
    pad_boundary
);

  `include "fr_pkt.vh"

  parameter NUM_NODES = 16;

  localparam IN_DEPTH = 3;
  localparam COUNT_W = 2;
  localparam ENTRY_W = FR_WORD_W + 3;
  localparam FRAMES_BIT = FR_WORD_W + 2;
  localparam integer NODE_COUNT = NUM_NODES;
  localparam [FR_HDR_LEN_W-1:0] NODE_WORDS = NODE_COUNT[FR_HDR_LEN_W-1:0];

  input wire clk;
  input wire rst_n;

  // pads
  input wire in_valid;
  output wire in_ready;
  input wire [FR_WORD_W-1:0] in_data;

  // AXI PKT_IN queue, taken in place of the pads while SOURCE is 1
  input wire pk_in_valid;
  output wire pk_in_ready;
  input wire [FR_WORD_W-1:0] pk_in_data;
  input wire in_source;

  // head side
  input wire queue_pop;
  output wire queue_valid;
  output wire [FR_WORD_W-1:0] queue_word;
  output wire queue_crc_ok;
  output wire queue_format_ok;
  output wire queue_opened;

  // update stop
  input wire stop_request;
  input wire head_starved;
  input wire head_framed;
  input wire head_single;
  input wire [FR_HDR_LEN_W-1:0] head_length;
  output wire pad_boundary;

  function [FR_HDR_CRC_W-1:0] header_crc;
    input [FR_WORD_W-FR_HDR_LEN_LSB-1:0] bits;
    reg [FR_HDR_CRC_W-1:0] state;
    reg feedback;
    integer i;
    begin
      state = FR_CRC8_INIT;
      for (i = FR_WORD_W - FR_HDR_LEN_LSB - 1; i >= 0; i = i - 1) begin
        feedback = state[FR_HDR_CRC_W-1] ^ bits[i];
        state = {state[FR_HDR_CRC_W-2:0], 1'b0} ^ (feedback ? FR_CRC8_POLY : {FR_HDR_CRC_W{1'b0}});
      end
      header_crc = state;
    end
  endfunction

  // Whether a word on the pads starts a packet framed by its header length.
  // The fixed lengths of CONFIG, STATUS and CLEAR are checked here because the
  // head checks them in every state and hunts on from a wrong one.
  function frames_by_length;
    input [FR_WORD_W-1:0] word;
    reg [FR_HDR_OP_W-1:0] opcode;
    reg [FR_HDR_FLAGS_W-1:0] flags;
    reg [FR_HDR_LEN_W-1:0] length;
    reg crc_ok;
    reg flags_ok;
    reg length_ok;
    begin
      opcode = word[FR_HDR_OP_LSB+:FR_HDR_OP_W];
      flags = word[FR_HDR_FLAGS_LSB+:FR_HDR_FLAGS_W];
      length = word[FR_HDR_LEN_LSB+:FR_HDR_LEN_W];
      crc_ok = (header_crc(word[FR_WORD_W-1:FR_HDR_LEN_LSB]) == word[FR_HDR_CRC_LSB+:FR_HDR_CRC_W]);
      flags_ok = (opcode == FR_OP_PATTERN) ?
          ((flags & ~FR_FLAGS_PATTERN_MASK) == {FR_HDR_FLAGS_W{1'b0}}) :
          (flags == {FR_HDR_FLAGS_W{1'b0}});
      case (opcode)
        FR_OP_CONFIG, FR_OP_STATUS: length_ok = (length == NODE_WORDS);
        FR_OP_CLEAR: length_ok = (length == {FR_HDR_LEN_W{1'b0}});
        default: length_ok = 1'b1;
      endcase
      frames_by_length = crc_ok && (opcode >= FR_OP_CONFIG) && (opcode <= FR_OP_CLEAR) && flags_ok &&
          length_ok;
    end
  endfunction

  // Input register. The ready flop counts for either source, and a copy of
  // it per port keeps both readies on flops. The source changes only at a
  // quiet point, where ready is low and is still low in the next cycle.
  reg in_ready_q;
  reg pad_ready_q;
  reg queue_ready_q;
  reg in_word_valid_q;
  reg [FR_WORD_W-1:0] in_word_q;

  wire word_in_valid = in_source ? pk_in_valid : in_valid;
  wire [FR_WORD_W-1:0] word_in_data = in_source ? pk_in_data : in_data;
  wire in_take = word_in_valid && in_ready_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_word_valid_q <= 1'b0;
    end else begin
      in_word_valid_q <= in_take;
    end
  end

  always @(posedge clk) begin
    in_word_q <= word_in_data;
  end

  // header checks that do not depend on the geometry
  wire [FR_HDR_OP_W-1:0] in_opcode = in_word_q[FR_HDR_OP_LSB+:FR_HDR_OP_W];
  wire [FR_HDR_FLAGS_W-1:0] in_flags = in_word_q[FR_HDR_FLAGS_LSB+:FR_HDR_FLAGS_W];
  wire in_crc_ok = (header_crc(
      in_word_q[FR_WORD_W-1:FR_HDR_LEN_LSB]
  ) == in_word_q[FR_HDR_CRC_LSB+:FR_HDR_CRC_W]);
  wire in_opcode_known = (in_opcode >= FR_OP_CONFIG) && (in_opcode <= FR_OP_CLEAR);
  wire in_flags_ok = (in_opcode == FR_OP_PATTERN) ?
      ((in_flags & ~FR_FLAGS_PATTERN_MASK) == {FR_HDR_FLAGS_W{1'b0}}) :
      (in_flags == {FR_HDR_FLAGS_W{1'b0}});
  wire in_format_ok = in_opcode_known && in_flags_ok;
  wire [FR_HDR_LEN_W-1:0] in_length = in_word_q[FR_HDR_LEN_LSB+:FR_HDR_LEN_W];

  // Pad framing, as it stands before the registered word: whether a packet is
  // open on the pads and how many of its payload words are still due before
  // the trailer. A word that fails the header checks, or a CONFIG, STATUS or
  // CLEAR header of the wrong length, is framed as a one-word packet, the way
  // the head hunts through it.
  reg frame_open_q;
  reg [FR_HDR_LEN_W-1:0] frame_left_q;
  wire frame_header_ok = frames_by_length(in_word_q);

  // queue, entry 0 at the head, with the pad framing's header check and
  // whether the framing opened a packet at the entry
  reg [ENTRY_W-1:0] fifo_q[0:IN_DEPTH-1];
  reg [IN_DEPTH-1:0] fifo_opened_q;
  reg [COUNT_W-1:0] fifo_count_q;
  integer e;
  integer o;

  wire [COUNT_W-1:0] fifo_count_d = fifo_count_q + {{(COUNT_W - 1) {1'b0}}, in_word_valid_q} -
      {{(COUNT_W - 1) {1'b0}}, queue_pop};
  wire [COUNT_W-1:0] fifo_fill = fifo_count_q - {{(COUNT_W - 1) {1'b0}}, queue_pop};
  wire [COUNT_W:0] fifo_used_d = {1'b0, fifo_count_d} + {{COUNT_W{1'b0}}, in_take};
  wire fifo_empty = (fifo_count_q == {COUNT_W{1'b0}});

  // Corrections from the head, in the cycle it decides a header. A header
  // taken by its length sets the framing to its packet. A header that opened a
  // packet here but that a hunt found and the head drops is a packet of one
  // word, because the head hunts on from the next word. The buffered words
  // behind the header are then framed again, so a packet that ends among them
  // leaves the right boundary behind it. The decision comes late in the
  // cycle, so we work out the next framing for each of its three outcomes side
  // by side and select with the decision last. Outcome KEEP is no correction,
  // TAKEN a header taken by its length and SINGLE a header dropped as one word.
  localparam OUTCOMES = 3;
  localparam integer KEEP = 0;
  localparam integer TAKEN = 1;
  localparam integer SINGLE = 2;

  wire frame_length_zero = (in_length == {FR_HDR_LEN_W{1'b0}});

  // A word taken at a boundary is a header, so it is checked straight off the
  // input to stop behind it without a pause when it is a packet of one word.
  wire pad_frames = frames_by_length(word_in_data);

  // next framing of each outcome
  wire [OUTCOMES-1:0] outcome_open;
  wire [OUTCOMES*FR_HDR_LEN_W-1:0] outcome_left;
  wire [OUTCOMES*IN_DEPTH-1:0] outcome_fixed_opened;
  wire [OUTCOMES-1:0] outcome_opened_now;
  wire [OUTCOMES-1:0] outcome_due_none;
  wire [OUTCOMES-1:0] outcome_due_one;

  genvar g;
  generate
    for (g = 0; g < OUTCOMES; g = g + 1) begin : g_outcome
      localparam FIX = (g != KEEP);

      // We frame the queue again from small compares made side by side, which
      // keeps the 16-bit counts off the serial path. Candidate 0 is the
      // framing as it stands for KEEP, or as the outcome sets it at the decided
      // header, and candidate 1 + r is queue entry r. Each is a possible packet
      // start with its open flag and payload count, and eq[j] says that it is
      // open with j payload words due.
      localparam CANDIDATES = IN_DEPTH + 1;
      localparam EQ_W = 5;
      reg [CANDIDATES-1:0] cand_open;
      reg [FR_HDR_LEN_W-1:0] cand_left[0:CANDIDATES-1];
      reg [EQ_W-1:0] cand_eq[0:CANDIDATES-1];
      integer r;
      integer j;

      always @(*) begin
        if (g == KEEP) begin
          cand_open[0] = frame_open_q;
          cand_left[0] = frame_left_q;
        end else begin
          cand_open[0] = (g == TAKEN);
          cand_left[0] = head_length;
        end
        for (r = 0; r < IN_DEPTH; r = r + 1) begin
          cand_open[r+1] = fifo_q[r][FRAMES_BIT];
          cand_left[r+1] = fifo_q[r][FR_HDR_LEN_LSB+:FR_HDR_LEN_W];
        end
        for (r = 0; r < CANDIDATES; r = r + 1) begin
          for (j = 0; j < EQ_W; j = j + 1) begin
            cand_eq[r][j] = cand_open[r] && (cand_left[r] == j[FR_HDR_LEN_W-1:0]);
          end
        end
      end

      // Which queue entries sit at a boundary, and the last packet start
      // among the entries held, with the words of it already behind (skip).
      reg [IN_DEPTH-1:0] at_boundary;
      reg [1:0] last_start;
      reg [1:0] skip;
      reg [IN_DEPTH-1:0] entry_opened;
      integer b;

      always @(*) begin
        at_boundary[0] = !cand_open[0];
        at_boundary[1] = at_boundary[0] ? !cand_open[1] : cand_eq[0][0];
        at_boundary[2] = at_boundary[1] ? !cand_open[2] : (at_boundary[0] ? cand_eq[1][0] : cand_eq[0][1]);

        last_start = 2'd0;
        skip = 2'd0;
        if (FIX) begin
          case (fifo_count_q)
            2'd1: begin
              last_start = at_boundary[0] ? 2'd1 : 2'd0;
              skip = at_boundary[0] ? 2'd0 : 2'd1;
            end
            2'd2: begin
              last_start = at_boundary[1] ? 2'd2 : (at_boundary[0] ? 2'd1 : 2'd0);
              skip = at_boundary[1] ? 2'd0 : (at_boundary[0] ? 2'd1 : 2'd2);
            end
            2'd3: begin
              last_start = at_boundary[2] ? 2'd3 : (at_boundary[1] ? 2'd2 : (at_boundary[0] ? 2'd1 : 2'd0));
              skip = at_boundary[2] ? 2'd0 : (at_boundary[1] ? 2'd1 : (at_boundary[0] ? 2'd2 : 2'd3));
            end
            default: begin
              last_start = 2'd0;
              skip = 2'd0;
            end
          endcase
        end

        entry_opened = fifo_opened_q;
        for (b = 0; b < IN_DEPTH; b = b + 1) begin
          if (FIX && (b[COUNT_W-1:0] < fifo_count_q))
            entry_opened[b] = at_boundary[b] && cand_open[b+1];
        end
      end

      // framing before the registered word
      wire start_open = cand_open[last_start];
      wire [FR_HDR_LEN_W-1:0] start_left = cand_left[last_start];
      wire [EQ_W-1:0] start_eq = cand_eq[last_start];
      wire base_open = (skip == 2'd0) ? start_open : !start_eq[{1'b0, skip}-3'd1];
      wire base_left_zero = start_eq[{1'b0, skip}];
      wire base_left_one = start_eq[{1'b0, skip}+3'd1];

      // framing after the registered word, with one subtract for the words
      // skipped and the word taken now
      wire next_open = in_word_valid_q ? (base_open ? !base_left_zero : frame_header_ok) : base_open;
      wire left_step = in_word_valid_q && base_open && !base_left_zero;
      wire [2:0] left_minus = {1'b0, skip} + {2'b00, left_step};
      wire [FR_HDR_LEN_W-1:0] next_left = (in_word_valid_q && !base_open) ? in_length :
          start_left - {{(FR_HDR_LEN_W - 3) {1'b0}}, left_minus};

      // Words still due after the registered word, as flags. The boundary
      // comes next when none is due, or when the word taken now is the last
      // one.
      reg next_due_none;
      reg next_due_one;
      always @(*) begin
        if (!in_word_valid_q) begin
          next_due_none = !base_open;
          next_due_one  = base_left_zero;
        end else if (!base_open) begin
          next_due_none = !frame_header_ok;
          next_due_one  = frame_length_zero;
        end else begin
          next_due_none = base_left_zero;
          next_due_one  = base_left_one;
        end
        if (next_due_none) next_due_one = !pad_frames;
      end

      assign outcome_open[g] = next_open;
      assign outcome_left[g*FR_HDR_LEN_W+:FR_HDR_LEN_W] = next_left;
      assign outcome_fixed_opened[g*IN_DEPTH+:IN_DEPTH] = entry_opened;
      assign outcome_opened_now[g] = !base_open && frame_header_ok;
      assign outcome_due_none[g] = next_due_none;
      assign outcome_due_one[g] = next_due_one;
    end
  endgenerate

  // head decision
  reg frame_open_d;
  reg [FR_HDR_LEN_W-1:0] frame_left_d;
  reg [IN_DEPTH-1:0] fixed_opened;
  reg opened_now;
  reg due_none;
  reg due_one;

  always @(*) begin
    if (head_framed) begin
      frame_open_d = outcome_open[TAKEN];
      frame_left_d = outcome_left[TAKEN*FR_HDR_LEN_W+:FR_HDR_LEN_W];
      fixed_opened = outcome_fixed_opened[TAKEN*IN_DEPTH+:IN_DEPTH];
      opened_now = outcome_opened_now[TAKEN];
      due_none = outcome_due_none[TAKEN];
      due_one = outcome_due_one[TAKEN];
    end else if (head_single) begin
      frame_open_d = outcome_open[SINGLE];
      frame_left_d = outcome_left[SINGLE*FR_HDR_LEN_W+:FR_HDR_LEN_W];
      fixed_opened = outcome_fixed_opened[SINGLE*IN_DEPTH+:IN_DEPTH];
      opened_now = outcome_opened_now[SINGLE];
      due_none = outcome_due_none[SINGLE];
      due_one = outcome_due_one[SINGLE];
    end else begin
      frame_open_d = outcome_open[KEEP];
      frame_left_d = outcome_left[KEEP*FR_HDR_LEN_W+:FR_HDR_LEN_W];
      fixed_opened = outcome_fixed_opened[KEEP*IN_DEPTH+:IN_DEPTH];
      opened_now = outcome_opened_now[KEEP];
      due_none = outcome_due_none[KEEP];
      due_one = outcome_due_one[KEEP];
    end
  end

  // The head framing can part from the pad framing after a length error, so a
  // head left inside a packet with nothing buffered takes words one at a time
  // regardless. A word taken now feeds it, so the pads stop behind that word
  // and the head gets no header beyond its own boundary. The update is applied
  // only once both framings are at a boundary and ready is low, so a header
  // taken in the cycle the update arrives is framed and its packet taken whole
  // first.
  wire boundary_next = in_take ? due_one : due_none;
  wire buffer_empty = fifo_empty && !in_word_valid_q;
  wire head_wants = head_starved && buffer_empty && !in_take;
  wire pad_stop = stop_request && boundary_next && !head_wants;
  wire ready_next = (fifo_used_d < IN_DEPTH) && !pad_stop;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_open_q <= 1'b0;
      frame_left_q <= {FR_HDR_LEN_W{1'b0}};
    end else begin
      frame_open_q <= frame_open_d;
      frame_left_q <= frame_left_d;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_count_q  <= {COUNT_W{1'b0}};
      in_ready_q    <= 1'b0;
      pad_ready_q   <= 1'b0;
      queue_ready_q <= 1'b0;
    end else begin
      fifo_count_q  <= fifo_count_d;
      in_ready_q    <= ready_next;
      pad_ready_q   <= ready_next && !in_source;
      queue_ready_q <= ready_next && in_source;
    end
  end

  always @(posedge clk) begin
    for (e = 0; e < IN_DEPTH; e = e + 1) begin
      if (in_word_valid_q && (fifo_fill == e[COUNT_W-1:0])) begin
        fifo_q[e] <= {frame_header_ok, in_format_ok, in_crc_ok, in_word_q};
      end else if (queue_pop && (e < IN_DEPTH - 1)) begin
        fifo_q[e] <= fifo_q[(e+1)%IN_DEPTH];
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fifo_opened_q <= {IN_DEPTH{1'b0}};
    end else begin
      for (o = 0; o < IN_DEPTH; o = o + 1) begin
        if (in_word_valid_q && (fifo_fill == o[COUNT_W-1:0])) begin
          fifo_opened_q[o] <= opened_now;
        end else if (queue_pop && (o < IN_DEPTH - 1)) begin
          fifo_opened_q[o] <= fixed_opened[(o+1)%IN_DEPTH];
        end else begin
          fifo_opened_q[o] <= fixed_opened[o];
        end
      end
    end
  end

  assign in_ready = pad_ready_q;
  assign pk_in_ready = queue_ready_q;
  assign queue_valid = (fifo_count_q != {COUNT_W{1'b0}});
  assign queue_word = fifo_q[0][FR_WORD_W-1:0];
  assign queue_crc_ok = fifo_q[0][FR_WORD_W];
  assign queue_format_ok = fifo_q[0][FR_WORD_W+1];
  assign queue_opened = fixed_opened[0];
  assign pad_boundary = buffer_empty && !frame_open_q && !in_ready_q;

endmodule
