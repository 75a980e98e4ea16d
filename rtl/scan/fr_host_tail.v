// Packet bus tail.
// Packets come back off the ring one word per cycle. A CONFIG loses the common
// and geometry words that the head added, and paced PATTERN and FLUSH frames
// (F below FR_PACE_BITS) are packed back into the continuous layout with the
// padding after the last frame left at zero, so every packet leaves with its pad
// layout and length. The CRC-16 and the trailer status are formed as words
// are written to the output register.
module fr_host_tail (
    clk,
    rst_n,
    rt_valid,
    rt_sop,
    rt_eop,
    rt_commit,
    rt_data,
    geo_frame_bits,
    out_valid,
    out_data,
    out_sop,
    out_eop,
    cap_start,
    cap_fault,
    trailer_out,
    tail_held
);

  `include "fr_pkt.vh"

  localparam FRAME_LEFT_W = $clog2(FR_PACE_BITS);
  localparam TAKE_W = FR_WORD_BITS_W + 1;
  localparam [TAKE_W-1:0] WORD_TAKE = FR_WORD_W;
  localparam [FRAME_LEFT_W-1:0] WORD_STEP = FR_WORD_W;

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

  // pads
  output wire out_valid;
  output wire [FR_WORD_W-1:0] out_data;
  output wire out_sop;
  output wire out_eop;

  // capture sequencer
  output wire cap_start;
  input wire cap_fault;

  // packets out, and words held behind the output register
  output wire trailer_out;
  output wire [1:0] tail_held;

  // packet fields at the header
  wire [FR_HDR_OP_W-1:0] rt_opcode = rt_data[FR_HDR_OP_LSB+:FR_HDR_OP_W];
  wire [FR_HDR_FLAGS_W-1:0] rt_flags = rt_data[FR_HDR_FLAGS_LSB+:FR_HDR_FLAGS_W];
  wire rt_header = rt_valid && rt_sop;
  wire rt_trailer = rt_valid && rt_eop;
  wire rt_payload = rt_valid && !rt_sop && !rt_eop;

  reg [FR_FRAME_W_W-1:0] tail_bits_q;
  reg packet_config_q;
  reg config_keep_q;
  reg packet_paced_q;
  reg packet_capture_q;
  reg [FRAME_LEFT_W-1:0] frame_left_q;

  wire tail_paced = (tail_bits_q < FR_PACE_BITS);

  // Bits of each paced ring word that belong to its frame. The head sends
  // zeros in every bit outside the frames and the nodes write only their own
  // slots, so the words need no masking here.
  wire [TAKE_W-1:0] take_bits = (frame_left_q >= WORD_STEP) ? WORD_TAKE : frame_left_q[TAKE_W-1:0];

  // The common word and every geometry word of a CONFIG are the even payload
  // words on the ring, and none of them goes back to the pads.
  wire rt_drop = rt_payload && packet_config_q && !config_keep_q;

  // The head only decides a new CONFIG after the previous one has been forwarded
  // whole, so when a CONFIG header gets here the head geometry is still the one
  // it carries.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_bits_q <= {FR_FRAME_W_W{1'b0}};
      packet_config_q <= 1'b0;
      config_keep_q <= 1'b0;
      packet_paced_q <= 1'b0;
      packet_capture_q <= 1'b0;
      frame_left_q <= {FRAME_LEFT_W{1'b0}};
    end else begin
      if (rt_header) begin
        if (rt_opcode == FR_OP_CONFIG) tail_bits_q <= geo_frame_bits;
        packet_config_q <= (rt_opcode == FR_OP_CONFIG);
        config_keep_q <= 1'b0;
        packet_paced_q <= ((rt_opcode == FR_OP_PATTERN) || (rt_opcode == FR_OP_FLUSH)) && tail_paced;
        packet_capture_q <= (rt_opcode == FR_OP_PATTERN) && rt_flags[FR_FLAG_CAPTURE];
        frame_left_q <= tail_bits_q[FRAME_LEFT_W-1:0];
      end else if (rt_payload) begin
        config_keep_q <= !config_keep_q;
        if (packet_paced_q) begin
          if (frame_left_q > WORD_STEP) begin
            frame_left_q <= frame_left_q - WORD_STEP;
          end else begin
            frame_left_q <= tail_bits_q[FRAME_LEFT_W-1:0];
          end
        end
      end
    end
  end

  wire rt_keep = rt_valid && !rt_drop;
  wire rt_packed = rt_payload && packet_paced_q;

  // pack frames back into words
  reg [FR_WORD_W-1:0] pack_q;
  reg [FR_WORD_BITS_W-1:0] pack_bits_q;

  wire [2*FR_WORD_W-1:0] pack_shifted = {{FR_WORD_W{1'b0}}, rt_data} << pack_bits_q;
  wire [2*FR_WORD_W-1:0] pack_merged = pack_shifted | {{FR_WORD_W{1'b0}}, pack_q};
  wire [TAKE_W-1:0] pack_total = {1'b0, pack_bits_q} + take_bits;
  wire pack_full = pack_total[FR_WORD_BITS_W];
  wire pack_pending = (pack_bits_q != {FR_WORD_BITS_W{1'b0}});

  // A trailer behind a partial packed word makes two words in one cycle.
  reg push_first;
  reg push_second;
  reg first_header;
  reg first_trailer;
  reg [FR_WORD_W-1:0] first_data;

  always @(*) begin
    push_first = 1'b0;
    push_second = 1'b0;
    first_header = 1'b0;
    first_trailer = 1'b0;
    first_data = rt_data;
    if (rt_keep) begin
      if (rt_sop) begin
        push_first   = 1'b1;
        first_header = 1'b1;
      end else if (rt_eop) begin
        push_first = 1'b1;
        if (pack_pending) begin
          first_data  = pack_q;
          push_second = 1'b1;
        end else begin
          first_trailer = 1'b1;
        end
      end else if (rt_packed) begin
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
    end else if (rt_keep) begin
      if (rt_packed) begin
        pack_bits_q <= pack_total[FR_WORD_BITS_W-1:0];
      end else begin
        pack_bits_q <= {FR_WORD_BITS_W{1'b0}};
      end
    end
  end

  always @(posedge clk) begin
    if (rt_keep) begin
      if (!rt_packed) begin
        pack_q <= {FR_WORD_W{1'b0}};
      end else if (pack_full) begin
        pack_q <= pack_merged[2*FR_WORD_W-1:FR_WORD_W];
      end else begin
        pack_q <= pack_merged[FR_WORD_W-1:0];
      end
    end
  end

  // One skid word behind the output register is enough: a packed payload
  // with a partial last word always has a ring word that writes nothing out
  // before its trailer, and that empties the skid.
  reg skid_valid_q;
  reg skid_header_q;
  reg skid_trailer_q;
  reg skid_commit_q;
  reg [FR_WORD_W-1:0] skid_data_q;

  wire out_load = skid_valid_q || push_first;
  wire load_header = skid_valid_q ? skid_header_q : first_header;
  wire load_trailer = skid_valid_q ? skid_trailer_q : first_trailer;
  wire load_commit = skid_valid_q ? skid_commit_q : rt_commit;
  wire [FR_WORD_W-1:0] load_data = skid_valid_q ? skid_data_q : first_data;
  wire skid_fill = skid_valid_q ? push_first : push_second;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      skid_valid_q <= 1'b0;
    end else begin
      skid_valid_q <= skid_fill;
    end
  end

  always @(posedge clk) begin
    if (skid_fill) begin
      skid_header_q  <= skid_valid_q && first_header;
      skid_trailer_q <= !skid_valid_q || first_trailer;
      skid_commit_q  <= rt_commit;
      skid_data_q    <= skid_valid_q ? first_data : rt_data;
    end
  end

  // CRC-16 and trailer status. The CRC runs a word behind, on the output
  // register, which keeps it off the ring input path. The head puts its state
  // after the packet into the status field of the ring trailer, and the tail
  // adds the rest.
  reg [FR_TRL_CRC_W-1:0] crc_q;
  reg fault_q;
  reg out_valid_q;
  reg out_header_q;
  reg out_trailer_q;
  reg [FR_WORD_W-1:0] out_data_q;

  assign trailer_out = out_load && load_trailer;

  wire [FR_TRL_CRC_W-1:0] crc_next;
  fr_host_crc16 u_crc (
      .crc_in (out_header_q ? FR_CRC16_INIT : crc_q),
      .data_in(out_data_q),
      .crc_out(crc_next)
  );

  wire [FR_TRL_CRC_W-1:0] crc_live = (out_valid_q && !out_trailer_q) ? crc_next : crc_q;

  reg  [FR_TRL_STS_W-1:0] status;
  always @(*) begin
    status = {FR_TRL_STS_W{1'b0}};
    status[FR_TST_COMMIT] = load_commit;
    status[FR_TST_CRC_ERR] = !load_commit;
    status[FR_TST_DROPPED] = load_data[FR_TRL_STS_LSB+FR_TST_DROPPED];
    status[FR_TST_RESYNC] = load_data[FR_TRL_STS_LSB+FR_TST_RESYNC];
    status[FR_TST_UNCONFIGURED] = load_data[FR_TRL_STS_LSB+FR_TST_UNCONFIGURED];
    status[FR_TST_CAP_FAULT] = fault_q;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      crc_q <= FR_CRC16_INIT;
      fault_q <= 1'b0;
      out_valid_q <= 1'b0;
      out_header_q <= 1'b0;
      out_trailer_q <= 1'b0;
    end else begin
      crc_q <= crc_live;
      fault_q <= cap_fault || (fault_q && !trailer_out);
      out_valid_q <= out_load;
      out_header_q <= out_load && load_header;
      out_trailer_q <= out_load && load_trailer;
    end
  end

  // The data register loads every cycle, and out_valid qualifies it.
  always @(posedge clk) begin
    out_data_q <= load_trailer ? {status, crc_live} : load_data;
  end

  // A part-packed word leaves with its trailer, and the ring word that
  // brought its first bits wrote nothing out, so no packet returns more words
  // than it took on the ring.
  assign tail_held = {1'b0, skid_valid_q} + {1'b0, pack_pending};

  assign out_valid = out_valid_q;
  assign out_data  = out_data_q;
  assign out_sop   = out_header_q;
  assign out_eop   = out_trailer_q;

  // The capture starts in the cycle the trailer reaches the tail, which keeps
  // the capture hold at the head a cycle shorter.
  assign cap_start = rt_trailer && rt_commit && packet_capture_q;

endmodule
