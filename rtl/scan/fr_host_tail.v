// Packet bus tail.
// Packets come back off the ring one word per cycle. Paced PATTERN and FLUSH
// frames (F below 128) are packed back into the continuous layout with the
// padding after the last frame zeroed, and every packet then leaves through a
// short queue that recomputes the CRC-16 and fills the trailer status. The
// queue is needed because the last partial word of a packed payload and its
// trailer are written in the same cycle.
module fr_host_tail (
    clk,
    rst_n,
    rt_valid,
    rt_sop,
    rt_eop,
    rt_commit,
    rt_data,
    geo_frame_bits,
    geo_pattern_tail,
    out_valid,
    out_data,
    cap_start,
    cap_fault,
    drop_event,
    trailer_resync,
    trailer_unconfigured,
    trailer_out
);

  `include "fr_pkt.vh"

  localparam FRAME_LEFT_W = 7;
  localparam TAKE_W = FR_WORD_BITS_W + 1;
  localparam QUEUE_DEPTH = 4;
  localparam QUEUE_PTR_W = 2;
  localparam [TAKE_W-1:0] WORD_TAKE = FR_WORD_W;
  localparam [FRAME_LEFT_W-1:0] WORD_STEP = FR_WORD_W;
  localparam KIND_W = 2;
  localparam [KIND_W-1:0] KIND_PAYLOAD = 2'd0;
  localparam [KIND_W-1:0] KIND_HEADER = 2'd1;
  localparam [KIND_W-1:0] KIND_TRAILER = 2'd2;

  input wire clk;
  input wire rst_n;

  // ring tail
  input wire rt_valid;
  input wire rt_sop;
  input wire rt_eop;
  input wire rt_commit;
  input wire [FR_WORD_W-1:0] rt_data;

  // geometry of the last accepted CONFIG
  input wire [FR_FRAME_W_W-1:0] geo_frame_bits;
  input wire [FR_WORD_BITS_W-1:0] geo_pattern_tail;

  // pads
  output wire out_valid;
  output wire [FR_WORD_W-1:0] out_data;

  // capture sequencer
  output wire cap_start;
  input wire cap_fault;

  // trailer status
  input wire drop_event;
  input wire trailer_resync;
  input wire trailer_unconfigured;
  output wire trailer_out;

  // packet fields at the header
  wire [FR_HDR_OP_W-1:0] rt_opcode = rt_data[FR_HDR_OP_LSB+:FR_HDR_OP_W];
  wire [FR_HDR_FLAGS_W-1:0] rt_flags = rt_data[FR_HDR_FLAGS_LSB+:FR_HDR_FLAGS_W];
  wire rt_header = rt_valid && rt_sop;
  wire rt_trailer = rt_valid && rt_eop;
  wire rt_payload = rt_valid && !rt_sop && !rt_eop;

  reg [FR_FRAME_W_W-1:0] tail_bits_q;
  reg [FR_WORD_BITS_W-1:0] tail_pattern_tail_q;
  reg packet_framed_q;
  reg packet_paced_q;
  reg packet_capture_q;
  reg [FR_WORD_BITS_W-1:0] packet_tail_q;
  reg [FR_HDR_LEN_W-1:0] words_left_q;
  reg [FRAME_LEFT_W-1:0] frame_left_q;
  reg cap_start_q;

  wire tail_paced = (tail_bits_q < FR_PACE_BITS);
  wire [FR_WORD_BITS_W-1:0] flush_tail = {tail_bits_q[FR_WORD_BITS_W-2:0], 1'b0};
  wire last_word = (words_left_q == {{(FR_HDR_LEN_W - 1) {1'b0}}, 1'b1});

  // Paced words keep the frame bits they carry. Streamed PATTERN and FLUSH
  // payloads lose the padding after the last frame in their last word.
  wire [TAKE_W-1:0] take_bits = (frame_left_q >= FR_WORD_W) ? WORD_TAKE : frame_left_q[TAKE_W-1:0];
  wire [TAKE_W-1:0] keep_bits = packet_paced_q ? take_bits :
      (last_word && (packet_tail_q != {FR_WORD_BITS_W{1'b0}})) ? {1'b0, packet_tail_q} : WORD_TAKE;
  wire [FR_WORD_W-1:0] keep_mask = (keep_bits == WORD_TAKE) ? {FR_WORD_W{1'b1}} :
      ~({FR_WORD_W{1'b1}} << keep_bits);

  // The head only decides a new CONFIG after the previous one has been forwarded
  // whole, so when a CONFIG header gets here the head geometry is still the one
  // it carries.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_bits_q <= {FR_FRAME_W_W{1'b0}};
      tail_pattern_tail_q <= {FR_WORD_BITS_W{1'b0}};
      packet_framed_q <= 1'b0;
      packet_paced_q <= 1'b0;
      packet_capture_q <= 1'b0;
      packet_tail_q <= {FR_WORD_BITS_W{1'b0}};
      words_left_q <= {FR_HDR_LEN_W{1'b0}};
      frame_left_q <= {FRAME_LEFT_W{1'b0}};
      cap_start_q <= 1'b0;
    end else begin
      cap_start_q <= rt_trailer && rt_commit && packet_capture_q;
      if (rt_header) begin
        if (rt_opcode == FR_OP_CONFIG) begin
          tail_bits_q <= geo_frame_bits;
          tail_pattern_tail_q <= geo_pattern_tail;
        end
        packet_framed_q <= (rt_opcode == FR_OP_PATTERN) || (rt_opcode == FR_OP_FLUSH);
        packet_paced_q <= ((rt_opcode == FR_OP_PATTERN) || (rt_opcode == FR_OP_FLUSH)) && tail_paced;
        packet_capture_q <= (rt_opcode == FR_OP_PATTERN) && rt_flags[FR_FLAG_CAPTURE];
        packet_tail_q <= (rt_opcode == FR_OP_PATTERN) ? tail_pattern_tail_q : flush_tail;
        words_left_q <= rt_data[FR_HDR_LEN_LSB+:FR_HDR_LEN_W];
        frame_left_q <= tail_bits_q[FRAME_LEFT_W-1:0];
      end else if (rt_payload) begin
        words_left_q <= words_left_q - 1'b1;
        if (packet_paced_q) begin
          if (frame_left_q > FR_WORD_W) begin
            frame_left_q <= frame_left_q - WORD_STEP;
          end else begin
            frame_left_q <= tail_bits_q[FRAME_LEFT_W-1:0];
          end
        end
      end
    end
  end

  // stage 1: frame bits of each ring word
  reg valid_s1;
  reg sop_s1;
  reg eop_s1;
  reg commit_s1;
  reg packed_s1;
  reg [TAKE_W-1:0] bits_s1;
  reg [FR_WORD_W-1:0] data_s1;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
    end else begin
      valid_s1 <= rt_valid;
    end
  end

  always @(posedge clk) begin
    if (rt_valid) begin
      sop_s1 <= rt_sop;
      eop_s1 <= rt_eop;
      commit_s1 <= rt_commit;
      packed_s1 <= rt_payload && packet_paced_q;
      bits_s1 <= take_bits;
      data_s1 <= (rt_payload && packet_framed_q) ? (rt_data & keep_mask) : rt_data;
    end
  end

  // stage 2: pack frames back into words
  reg [FR_WORD_W-1:0] pack_q;
  reg [FR_WORD_BITS_W-1:0] pack_bits_q;

  wire [2*FR_WORD_W-1:0] pack_shifted = {{FR_WORD_W{1'b0}}, data_s1} << pack_bits_q;
  wire [2*FR_WORD_W-1:0] pack_merged = pack_shifted | {{FR_WORD_W{1'b0}}, pack_q};
  wire [TAKE_W-1:0] pack_total = {1'b0, pack_bits_q} + bits_s1;
  wire pack_full = pack_total[FR_WORD_BITS_W];
  wire pack_pending = (pack_bits_q != {FR_WORD_BITS_W{1'b0}});

  reg push_first;
  reg push_second;
  reg [KIND_W-1:0] first_kind;
  reg [FR_WORD_W-1:0] first_data;

  always @(*) begin
    push_first  = 1'b0;
    push_second = 1'b0;
    first_kind  = KIND_PAYLOAD;
    first_data  = data_s1;
    if (valid_s1) begin
      if (sop_s1) begin
        push_first = 1'b1;
        first_kind = KIND_HEADER;
      end else if (eop_s1) begin
        push_first = 1'b1;
        if (pack_pending) begin
          first_data  = pack_q;
          push_second = 1'b1;
        end else begin
          first_kind = KIND_TRAILER;
        end
      end else if (packed_s1) begin
        push_first = pack_full;
        first_data = pack_merged[FR_WORD_W-1:0];
      end else begin
        push_first = 1'b1;
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pack_bits_q <= {FR_WORD_BITS_W{1'b0}};
    end else if (valid_s1) begin
      if (packed_s1) begin
        pack_bits_q <= pack_total[FR_WORD_BITS_W-1:0];
      end else begin
        pack_bits_q <= {FR_WORD_BITS_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (valid_s1) begin
      if (!packed_s1) begin
        pack_q <= {FR_WORD_W{1'b0}};
      end else if (pack_full) begin
        pack_q <= pack_merged[2*FR_WORD_W-1:FR_WORD_W];
      end else begin
        pack_q <= pack_merged[FR_WORD_W-1:0];
      end
    end
  end

  // output queue
  reg [FR_WORD_W-1:0] queue_data_q[0:QUEUE_DEPTH-1];
  reg [KIND_W-1:0] queue_kind_q[0:QUEUE_DEPTH-1];
  reg queue_commit_q[0:QUEUE_DEPTH-1];
  reg [QUEUE_PTR_W-1:0] queue_wr_q;
  reg [QUEUE_PTR_W-1:0] queue_rd_q;
  reg [QUEUE_PTR_W:0] queue_count_q;

  wire [QUEUE_PTR_W-1:0] queue_wr_next = queue_wr_q + 1'b1;
  wire queue_pop = (queue_count_q != {(QUEUE_PTR_W + 1) {1'b0}});
  wire [1:0] queue_pushes = {1'b0, push_first} + {1'b0, push_second};

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      queue_wr_q <= {QUEUE_PTR_W{1'b0}};
      queue_rd_q <= {QUEUE_PTR_W{1'b0}};
      queue_count_q <= {(QUEUE_PTR_W + 1) {1'b0}};
    end else begin
      queue_wr_q <= queue_wr_q + queue_pushes;
      queue_rd_q <= queue_rd_q + {{(QUEUE_PTR_W - 1) {1'b0}}, queue_pop};
      queue_count_q <= queue_count_q + {1'b0, queue_pushes} - {{QUEUE_PTR_W{1'b0}}, queue_pop};
    end
  end

  always @(posedge clk) begin
    if (push_first) begin
      queue_data_q[queue_wr_q]   <= first_data;
      queue_kind_q[queue_wr_q]   <= first_kind;
      queue_commit_q[queue_wr_q] <= commit_s1;
    end
    if (push_second) begin
      queue_data_q[queue_wr_next]   <= data_s1;
      queue_kind_q[queue_wr_next]   <= KIND_TRAILER;
      queue_commit_q[queue_wr_next] <= commit_s1;
    end
  end

  // CRC and trailer status
  wire [FR_WORD_W-1:0] head_data = queue_data_q[queue_rd_q];
  wire [KIND_W-1:0] head_kind = queue_kind_q[queue_rd_q];
  wire head_commit = queue_commit_q[queue_rd_q];
  wire head_trailer = (head_kind == KIND_TRAILER);

  reg [FR_TRL_CRC_W-1:0] crc_q;
  reg dropped_q;
  reg fault_q;
  reg out_valid_q;
  reg [FR_WORD_W-1:0] out_data_q;

  wire [FR_TRL_CRC_W-1:0] crc_next;
  fr_host_crc16 u_crc (
      .crc_in (head_kind == KIND_HEADER ? FR_CRC16_INIT : crc_q),
      .data_in(head_data),
      .crc_out(crc_next)
  );

  reg [FR_TRL_STS_W-1:0] status;
  always @(*) begin
    status = {FR_TRL_STS_W{1'b0}};
    status[FR_TST_COMMIT] = head_commit;
    status[FR_TST_CRC_ERR] = !head_commit;
    status[FR_TST_DROPPED] = dropped_q;
    status[FR_TST_RESYNC] = trailer_resync;
    status[FR_TST_UNCONFIGURED] = trailer_unconfigured;
    status[FR_TST_CAP_FAULT] = fault_q;
  end

  assign trailer_out = queue_pop && head_trailer;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= FR_CRC16_INIT;
      dropped_q <= 1'b0;
      fault_q <= 1'b0;
      out_valid_q <= 1'b0;
    end else begin
      if (queue_pop && !head_trailer) crc_q <= crc_next;
      dropped_q <= drop_event || (dropped_q && !trailer_out);
      fault_q <= cap_fault || (fault_q && !trailer_out);
      out_valid_q <= queue_pop;
    end
  end

  always @(posedge clk) begin
    if (queue_pop) out_data_q <= head_trailer ? {status, crc_q} : head_data;
  end

  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;
  assign cap_start = cap_start_q;

endmodule
