// Slot invariant on a 4-bit ring with three nodes. The geometry is free and
// constant, and one payload bit position p is tracked in every packet. Each
// node must report the slot that holds p at the right word, index and bit,
// report no slot where none ends or starts, and replace p by the write-back
// bit of its slot when it owns p and leave it alone otherwise.
module fr_node_ring_prop #(
    parameter WORD_W = 4,
    parameter WORD_BITS_W = 2,
    parameter SLOT_W = 4,
    parameter SLOT_W_W = 3,
    parameter SKIP_W = 3,
    parameter COUNT_W = 4,
    parameter MAX_SLOTS = 2,
    parameter NODES = 3
) (
    input wire                      clk,
    input wire                      in_valid,
    input wire [        WORD_W-1:0] in_data,
    input wire [         NODES-1:0] cfg_en,
    input wire [NODES*SLOT_W_W-1:0] cfg_width,
    input wire                      cfg_aligned,
    input wire [       COUNT_W-1:0] cfg_slots,
    input wire [               6:0] track_pos,
    input wire [  NODES*SLOT_W-1:0] wb_data
);

  localparam POS_W = 7;

  // reset for the first cycle
  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  // geometry, constant over the run
  reg [NODES-1:0] en_q;
  reg [NODES*SLOT_W_W-1:0] width_q;
  reg aligned_q;
  reg [COUNT_W-1:0] slots_q;
  reg [POS_W-1:0] pos_q;
  reg init_done = 1'b0;
  always @(posedge clk) begin
    init_done <= 1'b1;
    en_q <= cfg_en;
    width_q <= cfg_width;
    aligned_q <= cfg_aligned;
    slots_q <= cfg_slots;
    pos_q <= track_pos;
  end

  always @* begin
    if (init_done) begin
      assume (cfg_en == en_q);
      assume (cfg_width == width_q);
      assume (cfg_aligned == aligned_q);
      assume (cfg_slots == slots_q);
      assume (track_pos == pos_q);
    end
  end

  wire [POS_W-1:0] track_word = track_pos >> WORD_BITS_W;
  wire [WORD_BITS_W-1:0] track_bit = track_pos[WORD_BITS_W-1:0];

  integer n;
  reg [POS_W-1:0] width[NODES];
  reg [POS_W-1:0] prefix[NODES];
  reg [POS_W-1:0] frame;
  reg [POS_W-1:0] stride;
  reg [POS_W-1:0] payload_words;

  always @* begin
    frame = 0;
    for (n = 0; n < NODES; n = n + 1) begin
      width[n]  = {{(POS_W - SLOT_W_W) {1'b0}}, cfg_width[n*SLOT_W_W+:SLOT_W_W]};
      prefix[n] = frame;
      if (cfg_en[n]) frame = frame + width[n];
    end
    if (cfg_aligned) stride = (frame + WORD_W - 1) & ~(WORD_W - 1);
    else stride = frame;
    payload_words = frame + WORD_W - 1;
    for (n = 1; n < MAX_SLOTS; n = n + 1) begin
      if (n < cfg_slots) payload_words = payload_words + stride;
    end
    payload_words = payload_words >> WORD_BITS_W;
  end

  always @* begin
    for (n = 0; n < NODES; n = n + 1) begin
      assume (width[n] >= 1 && width[n] <= SLOT_W);
    end
    assume (cfg_en != 0);
    assume (cfg_aligned || frame >= WORD_W);
    assume (cfg_slots >= 1 && cfg_slots <= MAX_SLOTS);
    assume (track_word < payload_words);
  end


  // packet source: header, payload_words payload words, trailer, with idle
  // cycles anywhere; header bit 0 marks a packet that carries slots
  reg src_in_pkt;
  reg [POS_W-1:0] src_left;
  wire src_sop = in_valid && !src_in_pkt;
  wire src_eop = in_valid && src_in_pkt && src_left == 0;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      src_in_pkt <= 1'b0;
      src_left   <= 0;
    end else if (in_valid) begin
      if (src_sop) begin
        src_in_pkt <= 1'b1;
        src_left   <= payload_words;
      end else if (src_eop) begin
        src_in_pkt <= 1'b0;
      end else begin
        src_left <= src_left - 1'b1;
      end
    end
  end

  // ring: node inputs, node outputs and the register stage after each node
  wire [NODES:0] ring_valid;
  wire [NODES:0] ring_sop;
  wire [NODES:0] ring_eop;
  wire [WORD_W-1:0] ring_data[NODES+1];
  wire [NODES:0] ring_expect;

  assign ring_valid[0] = in_valid;
  assign ring_sop[0] = src_sop;
  assign ring_eop[0] = src_eop;
  assign ring_data[0] = in_data;
  assign ring_expect[0] = in_data[track_bit];

  genvar g;
  generate
    for (g = 0; g < NODES; g = g + 1) begin : g_node
      wire slot_start;
      wire slot_done;
      wire [COUNT_W-1:0] slot_index;
      wire [SLOT_W-1:0] slot_data;
      wire [WORD_W-1:0] wo_data;
      wire [SLOT_W-1:0] node_wb = wb_data[g*SLOT_W+:SLOT_W];
      wire [POS_W-1:0] x = prefix[g];
      wire [POS_W-1:0] w = width[g];

      // the header's bit 0 says the packet carries slots
      wire live_in = cfg_en[g] && ring_data[g][0];

      fr_node_ring #(
          .WORD_W(WORD_W),
          .WORD_BITS_W(WORD_BITS_W),
          .SLOT_W(SLOT_W),
          .SLOT_W_W(SLOT_W_W),
          .SKIP_W(SKIP_W),
          .COUNT_W(COUNT_W)
      ) u_ring (
          .clk         (clk),
          .rst_n       (rst_n),
          .ri_valid    (ring_valid[g]),
          .ri_sop      (ring_sop[g]),
          .ri_eop      (ring_eop[g]),
          .ri_data     (ring_data[g]),
          .pkt_live    (live_in),
          .slot_count  (cfg_slots),
          .slot_width  (cfg_width[g*SLOT_W_W+:SLOT_W_W]),
          .prefix_words(x[WORD_BITS_W+:SKIP_W]),
          .prefix_bits (x[WORD_BITS_W-1:0]),
          .stride_words(stride[WORD_BITS_W+:SKIP_W]),
          .stride_bits (stride[WORD_BITS_W-1:0]),
          .wb_data     (node_wb),
          .slot_start  (slot_start),
          .slot_done   (slot_done),
          .slot_index  (slot_index),
          .slot_data   (slot_data),
          .wo_data     (wo_data)
      );

      // position of the word at the node input
      reg in_pkt;
      reg live;
      reg [POS_W-1:0] word;
      wire payload = ring_valid[g] && in_pkt && !ring_eop[g];
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          in_pkt <= 1'b0;
          live   <= 1'b0;
          word   <= 0;
        end else if (ring_valid[g]) begin
          if (ring_sop[g]) begin
            in_pkt <= 1'b1;
            live   <= live_in;
            word   <= 0;
          end else if (ring_eop[g]) begin
            in_pkt <= 1'b0;
          end else begin
            word <= word + 1'b1;
          end
        end
      end

      // slots of this node that touch the tracked word or hold the tracked bit
      reg start_hit;
      reg end_hit;
      reg [COUNT_W-1:0] end_index;
      reg owns;
      reg [COUNT_W-1:0] own_index;
      reg [POS_W-1:0] own_bit;
      reg [POS_W-1:0] own_start_word;
      reg [POS_W-1:0] own_end_word;
      reg [POS_W-1:0] first;
      reg [POS_W-1:0] last;
      integer j;
      reg [POS_W-1:0] start_at;
      always @* begin
        start_hit = 1'b0;
        end_hit = 1'b0;
        end_index = 0;
        owns = 1'b0;
        own_index = 0;
        own_bit = 0;
        own_start_word = 0;
        own_end_word = 0;
        start_at = x;
        for (j = 0; j < MAX_SLOTS; j = j + 1) begin
          first = start_at;
          last = first + w - 1;
          start_at = start_at + stride;
          if (cfg_en[g] && j < cfg_slots) begin
            if (first >> WORD_BITS_W == track_word) start_hit = 1'b1;
            if (last >> WORD_BITS_W == track_word) begin
              end_hit   = 1'b1;
              end_index = j;
            end
            if (track_pos >= first && track_pos <= last) begin
              owns = 1'b1;
              own_index = j;
              own_bit = track_pos - first;
              own_start_word = first >> WORD_BITS_W;
              own_end_word = last >> WORD_BITS_W;
            end
          end
        end
      end

      // the tracked bit as it entered this node, and the write-back bit of its slot
      wire at_track = payload && word == track_word;
      wire at_own_start = payload && word == own_start_word;
      wire at_own_end = payload && word == own_end_word;
      reg  seen_bit;
      reg  wb_bit;
      always @(posedge clk) begin
        if (at_track) seen_bit <= ring_data[g][track_bit];
        if (at_own_start) wb_bit <= node_wb[own_bit];
      end
      wire seen_now = at_track ? ring_data[g][track_bit] : seen_bit;
      wire wb_now = at_own_start ? node_wb[own_bit] : wb_bit;

      // slot reports
      always @* begin
        if (rst_n && !payload) begin
          assert (!slot_start);
          assert (!slot_done);
        end
        if (rst_n && payload && !live) begin
          assert (!slot_start);
          assert (!slot_done);
        end
        if (rst_n && at_track && live) begin
          assert (slot_start == start_hit);
          assert (slot_done == end_hit);
          if (end_hit) assert (slot_index == end_index);
        end
        if (rst_n && at_own_end && live && owns) begin
          assert (slot_done);
          assert (slot_index == own_index);
          assert (slot_data[own_bit] == seen_now);
        end
      end

      // write-back
      always @* begin
        if (rst_n && ring_valid[g] && !payload) assert (wo_data == ring_data[g]);
        if (rst_n && payload && !live) assert (wo_data == ring_data[g]);
        if (rst_n && at_track && live && owns) assert (wo_data[track_bit] == wb_now);
        if (rst_n && at_track && live && !owns)
          assert (wo_data[track_bit] == ring_data[g][track_bit]);
      end

      // register stage to the next node, with the expected tracked bit
      reg r_valid;
      reg r_sop;
      reg r_eop;
      reg [WORD_W-1:0] r_data;
      reg r_expect;
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          r_valid <= 1'b0;
          r_sop   <= 1'b0;
          r_eop   <= 1'b0;
        end else begin
          r_valid <= ring_valid[g];
          r_sop   <= ring_sop[g] && ring_valid[g];
          r_eop   <= ring_eop[g] && ring_valid[g];
        end
      end
      always @(posedge clk) begin
        r_data   <= wo_data;
        r_expect <= (at_track && live && owns) ? wb_now : ring_expect[g];
      end
      assign ring_valid[g+1] = r_valid;
      assign ring_sop[g+1] = r_sop;
      assign ring_eop[g+1] = r_eop;
      assign ring_data[g+1] = r_data;
      assign ring_expect[g+1] = r_expect;

`ifdef FR_NODE_RING_INDUCTION
      // Strengthening invariants for the unbounded proof. They tie the
      // node's position registers to the payload words counted at its input.

      // slots started and done before the next payload word
      reg [POS_W-1:0] slot_first[MAX_SLOTS+1];
      reg [COUNT_W-1:0] started;
      reg [COUNT_W-1:0] finished;
      reg [POS_W-1:0] next_first;
      reg [POS_W-1:0] open_first;
      reg [POS_W-1:0] next_word;
      integer k;
      always @* begin
        started  = 0;
        finished = 0;
        for (k = 0; k <= MAX_SLOTS; k = k + 1) begin
          slot_first[k] = x + k * stride;
        end
        for (k = 0; k < MAX_SLOTS; k = k + 1) begin
          if (live && k < cfg_slots) begin
            if (slot_first[k] >> WORD_BITS_W < word) started = started + 1'b1;
            if ((slot_first[k] + w - 1) >> WORD_BITS_W < word) finished = finished + 1'b1;
          end
        end
        next_first = slot_first[started];
        open_first = started == 0 ? slot_first[0] : slot_first[started-1];
        next_word  = next_first >> WORD_BITS_W;
      end

      // position registers
      always @* begin
        if (rst_n && live) assert (cfg_en[g]);
        if (rst_n && !in_pkt) begin
          assert (!u_ring.live_q);
          assert (!u_ring.straddle_q);
        end
        if (rst_n && in_pkt) begin
          assert (word <= payload_words);
          assert (u_ring.count_q == cfg_slots);
          assert (u_ring.index_q == finished);
          assert (u_ring.straddle_q == (started != finished));
          assert (u_ring.live_q == (live && finished < cfg_slots));
          assert (u_ring.offset_q == next_first[WORD_BITS_W-1:0]);
          assert (u_ring.skip_q == (next_word > word ? next_word - word : 0));
          if (u_ring.straddle_q) assert (u_ring.held_offset_q == open_first[WORD_BITS_W-1:0]);
        end
      end

      // held bits of a straddling slot
      always @* begin
        if (rst_n && in_pkt && word == track_word + 1 && track_bit != 0)
          assert (u_ring.held_data_q[track_bit-1] == seen_bit);
        if (rst_n && in_pkt && live && owns && word == track_word && word == own_end_word &&
            own_start_word != own_end_word && track_bit < SLOT_W - 1)
          assert (u_ring.held_wb_q[track_bit] == wb_bit);
      end

      // the tracked bit arriving from the previous node
      if (g > 0) begin : g_arrive
        always @* begin
          if (rst_n && at_track) assert (ring_data[g][track_bit] == ring_expect[g]);
        end
      end
`endif
    end
  endgenerate

  // ring output: the tracked bit carries its owner's write-back bit, or the
  // stimulus when no node owns it
  reg out_in_pkt;
  reg [POS_W-1:0] out_word;
  wire out_payload = ring_valid[NODES] && out_in_pkt && !ring_eop[NODES];
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_in_pkt <= 1'b0;
      out_word   <= 0;
    end else if (ring_valid[NODES]) begin
      if (ring_sop[NODES]) begin
        out_in_pkt <= 1'b1;
        out_word   <= 0;
      end else if (ring_eop[NODES]) begin
        out_in_pkt <= 1'b0;
      end else begin
        out_word <= out_word + 1'b1;
      end
    end
  end

  // the stimulus bit at the head, carried to the output for packets without slots
  // reachability: a packet with slots in every node reaches the output, and
  // a straddling second slot completes in the last node
  always @* begin
    if (rst_n) cover (out_payload && out_word == track_word && g_node[2].live && cfg_en == 3'b111);
    if (rst_n) cover (g_node[2].slot_done && !g_node[2].slot_start && g_node[2].slot_index == 1);
  end

  always @* begin
    if (rst_n && out_payload && out_word == track_word)
      assert (ring_data[NODES][track_bit] == ring_expect[NODES]);
  end

`ifdef FR_NODE_RING_INDUCTION
  // Strengthening invariants for the unbounded proof: the source and every
  // register stage agree with the word counts on both sides of it.
  always @* begin
    assert (init_done == rst_n);
    if (rst_n) begin
      assert (src_in_pkt == g_node[0].in_pkt);
      if (src_in_pkt) assert (src_left == payload_words - g_node[0].word);
    end
  end

  generate
    for (g = 0; g < NODES; g = g + 1) begin : g_stage
      wire ahead_in_pkt;
      wire [POS_W-1:0] ahead_word;
      wire behind_in_pkt = g_node[g].in_pkt;
      wire [POS_W-1:0] behind_word = g_node[g].word;
      wire stage_valid = g_node[g].r_valid;
      wire stage_sop = g_node[g].r_sop;
      wire stage_eop = g_node[g].r_eop;
      if (g + 1 < NODES) begin : g_node_ahead
        assign ahead_in_pkt = g_node[g+1].in_pkt;
        assign ahead_word   = g_node[g+1].word;
      end else begin : g_output_ahead
        assign ahead_in_pkt = out_in_pkt;
        assign ahead_word   = out_word;
      end

      always @* begin
        if (rst_n) begin
          if (stage_sop || stage_eop) assert (stage_valid);
          assert (!(stage_sop && stage_eop));
          if (!stage_valid) begin
            assert (ahead_in_pkt == behind_in_pkt);
            if (behind_in_pkt) assert (ahead_word == behind_word);
          end
          if (stage_sop) assert (behind_in_pkt && behind_word == 0 && !ahead_in_pkt);
          if (stage_eop) assert (!behind_in_pkt && ahead_in_pkt && ahead_word == payload_words);
          if (stage_valid && !stage_sop && !stage_eop)
            assert (behind_in_pkt && ahead_in_pkt && behind_word == ahead_word + 1);
        end
      end
    end
  endgenerate
`endif

endmodule
