// Slot engine checks against a reference that tracks slot positions in
// stream bits, and the slot cover points of the test plan
module fr_node_ring_chk #(
    parameter WORD_W = 32,
    parameter WORD_BITS_W = 5,
    parameter SLOT_W = 16,
    parameter SLOT_W_W = 5,
    parameter SKIP_W = 5,
    parameter COUNT_W = 17
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   ri_valid,
    input wire                   ri_sop,
    input wire                   ri_eop,
    input wire [     WORD_W-1:0] ri_data,
    input wire                   pkt_live,
    input wire [    COUNT_W-1:0] slot_count,
    input wire [   SLOT_W_W-1:0] slot_width,
    input wire [     SKIP_W-1:0] prefix_words,
    input wire [WORD_BITS_W-1:0] prefix_bits,
    input wire [     SKIP_W-1:0] stride_words,
    input wire [WORD_BITS_W-1:0] stride_bits,
    input wire [     SLOT_W-1:0] wb_data,
    input wire                   slot_start,
    input wire                   slot_done,
    input wire [    COUNT_W-1:0] slot_index,
    input wire [     SLOT_W-1:0] slot_data,
    input wire [     WORD_W-1:0] wo_data
);

  localparam [3:0] OP_PATTERN = 4'd3;
  localparam [3:0] OP_FLUSH = 4'd4;

  // Checks start once a clock edge has been seen in reset, because the state
  // before it is random. Edges at time zero do not count. They come from
  // initial values settling, and a reset net that starts low leaves the flops
  // behind it unreset until a real clock edge.
  logic reset_seen_q;
  initial reset_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && $time != 0) reset_seen_q <= 1'b1;
  end
  wire                checking = rst_n && reset_seen_q;

  // reference state: the oldest open slot by its first stream bit
  logic               in_pkt_q;
  logic               live_q;
  logic [        3:0] opcode_q;
  logic [       31:0] word_q;
  logic [       31:0] first_q;
  logic [COUNT_W-1:0] index_q;
  logic [COUNT_W-1:0] count_q;
  logic [ SLOT_W-1:0] held_q;
  logic [ SLOT_W-1:0] held_next_q;
  logic [ SLOT_W-1:0] wb_q;

  wire  [       31:0] stride = 32'(stride_words) * WORD_W + 32'(stride_bits);
  wire  [       31:0] width = 32'(slot_width);
  wire                payload = ri_valid && in_pkt_q && !ri_sop && !ri_eop;
  wire                live_word = payload && live_q;

  // expected outputs of this word
  wire                exp_start;
  logic               exp_done;
  logic               this_starts;
  logic               next_starts;
  logic [ SLOT_W-1:0] exp_data;
  logic [ SLOT_W-1:0] exp_next;
  logic [ WORD_W-1:0] exp_wo;
  logic [       31:0] pos;

  always_comb begin
    exp_data = held_q;
    exp_next = held_next_q;
    exp_wo = ri_data;
    this_starts = 1'b0;
    next_starts = 1'b0;
    exp_done = 1'b0;
    pos = '0;
    if (live_word) begin
      for (int b = 0; b < WORD_W; b++) begin
        pos = word_q * WORD_W + b;
        if (index_q < count_q && pos >= first_q && pos < first_q + width) begin
          exp_data[pos-first_q] = ri_data[b];
          if (pos == first_q) this_starts = 1'b1;
          if (pos == first_q + width - 1) exp_done = 1'b1;
        end
        if (index_q + 1 < count_q && pos >= first_q + stride && pos < first_q + stride + width) begin
          exp_next[pos-first_q-stride] = ri_data[b];
          if (pos == first_q + stride) next_starts = 1'b1;
        end
      end
      for (int b = 0; b < WORD_W; b++) begin
        pos = word_q * WORD_W + b;
        if (index_q < count_q && pos >= first_q && pos < first_q + width)
          exp_wo[b] = this_starts ? wb_data[pos-first_q] : wb_q[pos-first_q];
        if (index_q + 1 < count_q && pos >= first_q + stride && pos < first_q + stride + width)
          exp_wo[b] = wb_data[pos-first_q-stride];
      end
    end
  end

  assign exp_start = this_starts || next_starts;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_pkt_q <= 1'b0;
      live_q   <= 1'b0;
      opcode_q <= 4'd0;
      word_q   <= '0;
      first_q  <= '0;
      index_q  <= '0;
      count_q  <= '0;
    end else if (ri_valid) begin
      if (ri_sop) begin
        in_pkt_q <= 1'b1;
        live_q   <= pkt_live;
        opcode_q <= ri_data[WORD_W-1-:4];
        word_q   <= '0;
        first_q  <= 32'(prefix_words) * WORD_W + 32'(prefix_bits);
        index_q  <= '0;
        count_q  <= slot_count;
      end else if (ri_eop) begin
        in_pkt_q <= 1'b0;
      end else begin
        word_q <= word_q + 1;
        if (live_q) begin
          if (this_starts) wb_q <= wb_data;
          if (exp_done) begin
            index_q <= index_q + 1'b1;
            first_q <= first_q + stride;
            held_q  <= exp_next;
            if (next_starts) wb_q <= wb_data;
          end else begin
            held_q      <= exp_data;
            held_next_q <= exp_next;
          end
        end
      end
    end
  end

  wire [SLOT_W-1:0] width_mask = (SLOT_W'(1) << slot_width) - 1'b1;

  // slot reports
  a_no_slot_when_idle :
  assert property (@(posedge clk) disable iff (!checking) !live_word |-> !slot_start && !slot_done);

  a_slot_start :
  assert property (@(posedge clk) disable iff (!checking) live_word |-> slot_start == exp_start);

  a_slot_done :
  assert property (@(posedge clk) disable iff (!checking) live_word |-> slot_done == exp_done);

  a_slot_index :
  assert property (@(posedge clk) disable iff (!checking) live_word && exp_done |-> slot_index == index_q);

  a_slot_data :
  assert property (@(posedge clk) disable iff (!checking)
      live_word && exp_done |-> (slot_data & width_mask) == (exp_data & width_mask));

  // write-back: slot bits carry their own slot's value, every other bit passes
  a_write_back :
  assert property (@(posedge clk) disable iff (!checking) ri_valid |-> wo_data == exp_wo);

  // cover points
  logic open_q;
  logic prev_live_pattern_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_q <= 1'b0;
      prev_live_pattern_q <= 1'b0;
    end else begin
      if (live_word && (slot_start || slot_done)) open_q <= slot_start && !(slot_done && !open_q);
      if (ri_valid && ri_sop) open_q <= 1'b0;
      if (ri_valid && ri_eop) prev_live_pattern_q <= live_q && opcode_q == OP_PATTERN;
    end
  end

  wire straddle_done = live_word && slot_done && open_q;
  wire header_pattern = ri_valid && ri_sop && ri_data[WORD_W-1-:4] == OP_PATTERN;

  cov_straddle_last_shift :
  cover property (@(posedge clk) disable iff (!checking)
      straddle_done && opcode_q == OP_PATTERN && slot_index == count_q - 1'b1);

  cov_slot_width_00 :
  cover property (@(posedge clk) disable iff (!checking) header_pattern && !pkt_live);

  cov_slot_width_01 :
  cover property (@(posedge clk) disable iff (!checking) slot_done && live_q && slot_width == 1);

  cov_slot_width_02 :
  cover property (@(posedge clk) disable iff (!checking) slot_done && live_q && slot_width == 2);

  cov_slot_width_03 :
  cover property (@(posedge clk) disable iff (!checking) slot_done && live_q && slot_width == 3);

  cov_slot_width_04 :
  cover property (@(posedge clk) disable iff (!checking) slot_done && live_q && slot_width == 4);

  cov_slot_width_05 :
  cover property (@(posedge clk) disable iff (!checking) slot_done && live_q && slot_width == 5);

  cov_slot_width_06 :
  cover property (@(posedge clk) disable iff (!checking) slot_done && live_q && slot_width == 6);

  cov_slot_width_07 :
  cover property (@(posedge clk) disable iff (!checking) slot_done && live_q && slot_width == 7);

  cov_slot_width_08 :
  cover property (@(posedge clk) disable iff (!checking) slot_done && live_q && slot_width == 8);

  cov_slot_width_09 :
  cover property (@(posedge clk) disable iff (!checking) slot_done && live_q && slot_width == 9);

  cov_slot_width_10 :
  cover property (@(posedge clk) disable iff (!checking) slot_done && live_q && slot_width == 10);

  cov_slot_width_11 :
  cover property (@(posedge clk) disable iff (!checking) slot_done && live_q && slot_width == 11);

  cov_slot_width_12 :
  cover property (@(posedge clk) disable iff (!checking) slot_done && live_q && slot_width == 12);

  cov_slot_width_13 :
  cover property (@(posedge clk) disable iff (!checking) slot_done && live_q && slot_width == 13);

  cov_slot_width_14 :
  cover property (@(posedge clk) disable iff (!checking) slot_done && live_q && slot_width == 14);

  cov_slot_width_15 :
  cover property (@(posedge clk) disable iff (!checking) slot_done && live_q && slot_width == 15);

  cov_slot_width_16 :
  cover property (@(posedge clk) disable iff (!checking) slot_done && live_q && slot_width == 16);

  cov_lag_pattern_0 :
  cover property (@(posedge clk) disable iff (!checking)
      live_word && slot_start && slot_index == 0 && opcode_q == OP_PATTERN && prev_live_pattern_q);

  cov_lag_pattern_1 :
  cover property (@(posedge clk) disable iff (!checking)
      live_word && slot_start && slot_index == 1 && opcode_q == OP_PATTERN && prev_live_pattern_q);

  cov_lag_flush_0 :
  cover property (@(posedge clk) disable iff (!checking)
      live_word && slot_start && slot_index == 0 && opcode_q == OP_FLUSH && prev_live_pattern_q);

  cov_lag_flush_1 :
  cover property (@(posedge clk) disable iff (!checking)
      live_word && slot_start && slot_index == 1 && opcode_q == OP_FLUSH && prev_live_pattern_q);

endmodule

bind fr_node_ring fr_node_ring_chk #(
    .WORD_W(WORD_W),
    .WORD_BITS_W(WORD_BITS_W),
    .SLOT_W(SLOT_W),
    .SLOT_W_W(SLOT_W_W),
    .SKIP_W(SKIP_W),
    .COUNT_W(COUNT_W)
) u_chk (.*);
