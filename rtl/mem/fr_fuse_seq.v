// Fuse sequencer: reload, programming and readback of the OTP record stream.
// Every pass over the array is bit serial. One sensed word and one record
// register feed serial CRC-4 and CRC-16 engines, and the record is
// judged once its last bit is in. Programming builds each record in the same
// register, burns its 1 bits that still read 0, then streams the new slots
// back through the reload path to check them.
module fr_fuse_seq (
    clk,
    rst_n,
    reload_start,
    program_start,
    pulse_width,
    sense_width,
    changed,
    chain_busy,
    chain_done,
    chain_start,
    rd_mem,
    rd_repair,
    img_clear,
    rep_we,
    rep_wdata,
    flag_set,
    flag_clr,
    changed_clr,
    seq_busy,
    repair_done,
    records,
    full,
    prog_err,
    otp_addr,
    otp_bit,
    otp_prog,
    otp_sense,
    otp_rdata
);

  `include "fr_mem.vh"
  `include "fr_build.vh"

  parameter NUM_MEMS = 8;

  input wire clk;
  input wire rst_n;

  // requests, already checked against busy
  input wire reload_start;
  input wire program_start;
  input wire [FR_OTP_PULSE_W-1:0] pulse_width;
  input wire [FR_OTP_SENSE_W-1:0] sense_width;

  // repair image
  input wire [NUM_MEMS-1:0] changed;
  input wire chain_busy;
  input wire chain_done;
  output wire chain_start;
  output wire [FR_MEM_IDX_W-1:0] rd_mem;
  input wire [FR_REP_W-1:0] rd_repair;
  output wire img_clear;
  output wire [NUM_MEMS-1:0] rep_we;
  output wire [FR_REP_W-1:0] rep_wdata;
  output wire [NUM_MEMS-1:0] flag_set;
  output wire [NUM_MEMS-1:0] flag_clr;
  output wire [NUM_MEMS-1:0] changed_clr;

  // status
  output wire seq_busy;
  output wire repair_done;
  output wire [FR_REC_SLOT_W-1:0] records;
  output wire full;
  output wire prog_err;

  // OTP macro
  output wire [FR_OTP_ADDR_W-1:0] otp_addr;
  output wire [FR_OTP_BIT_W-1:0] otp_bit;
  output wire otp_prog;
  output wire otp_sense;
  input wire [FR_OTP_WORD_W-1:0] otp_rdata;

  localparam [3:0] ST_IDLE = 4'd0;
  localparam [3:0] ST_INIT = 4'd1;
  localparam [3:0] ST_STREAM = 4'd2;
  localparam [3:0] ST_EVAL = 4'd3;
  localparam [3:0] ST_TRY = 4'd4;
  localparam [3:0] ST_END = 4'd5;
  localparam [3:0] ST_CHAIN = 4'd6;
  localparam [3:0] ST_COUNT = 4'd7;
  localparam [3:0] ST_FIT = 4'd8;
  localparam [3:0] ST_FIND = 4'd9;
  localparam [3:0] ST_ASSEMBLE = 4'd10;
  localparam [3:0] ST_BURN = 4'd11;
  localparam [3:0] ST_CHECK_FIND = 4'd12;
  localparam [3:0] ST_CHECK = 4'd13;
  localparam [3:0] ST_FINISH = 4'd14;

  localparam ARRAY_BIT_W = 12;
  localparam SLOT_BIT_W = 7;
  localparam BIT_IDX_W = 5;
  localparam CRC4_W = 4;
  localparam CRC16_W = 16;
  localparam MEM_COUNT_W = FR_MEM_IDX_W + 1;
  localparam SINCE_W = FR_REC_SLOT_W;
  localparam CANDIDATE_W = 7;
  localparam [SLOT_BIT_W-1:0] LAST_RECORD_BIT = FR_REC_W - 1;
  localparam [ARRAY_BIT_W-1:0] RECORD_BITS = FR_REC_W;
  localparam [FR_REC_SLOT_W-1:0] LAST_SLOT = FR_REC_SLOTS - 1;
  localparam PROGRAMMING = (FR_HAS_PROGRAM != 0);
  localparam integer LAST_MEM_INDEX = NUM_MEMS - 1;
  localparam integer MEM_TOTAL = NUM_MEMS;
  localparam [MEM_COUNT_W-1:0] LAST_MEM = LAST_MEM_INDEX[MEM_COUNT_W-1:0];
  localparam [CANDIDATE_W-1:0] MEM_LIMIT = MEM_TOTAL[CANDIDATE_W-1:0];

  // serial CRC steps
  function [CRC4_W-1:0] crc4_step;
    input [CRC4_W-1:0] crc;
    input data;
    begin
      crc4_step = {crc[CRC4_W-2:0], 1'b0} ^ ((crc[CRC4_W-1] ^ data) ? FR_CRC4_POLY : {CRC4_W{1'b0}});
    end
  endfunction

  function [CRC16_W-1:0] crc16_step;
    input [CRC16_W-1:0] crc;
    input data;
    begin
      crc16_step = {crc[CRC16_W-2:0], 1'b0} ^ ((crc[CRC16_W-1] ^ data) ? FR_REC_CRC_POLY : {CRC16_W{1'b0}});
    end
  endfunction

  // the CRC-16 over the record is finished with the 4 index bits in one cycle
  function [CRC16_W-1:0] crc16_index;
    input [CRC16_W-1:0] crc;
    input [FR_MEM_IDX_W-1:0] index;
    integer i;
    reg [CRC16_W-1:0] value;
    begin
      value = crc;
      for (i = 0; i < FR_MEM_IDX_W; i = i + 1) value = crc16_step(value, index[i]);
      crc16_index = value;
    end
  endfunction

  reg [3:0] state_q;
  reg clear_q;
  reg readback_q;
  reg reload_pending_q;
  reg repair_done_q;
  reg full_q;
  reg prog_err_q;
  reg [FR_REC_SLOT_W-1:0] records_q;

  // stream position
  reg [ARRAY_BIT_W-1:0] array_bit_q;
  reg [SLOT_BIT_W-1:0] slot_bit_q;
  reg [FR_REC_SLOT_W-1:0] slot_q;
  reg [FR_OTP_WORD_W-1:0] word_q;
  reg word_valid_q;
  reg sense_wait_q;
  reg pulse_wait_q;

  // record and its checks
  reg [FR_REC_W-1:0] record_q;
  reg [CRC4_W-1:0] crc4_q;
  reg [CRC16_W-1:0] crc16_q;
  reg nonblank_q;

  // Reload position. base_q is one past the last resolved index, since_q
  // counts records since then and since_failed_q records since the latest
  // failed header. good_q marks memories with a good record since the
  // position was last lost.
  reg lost_q;
  reg blank_q;
  reg [MEM_COUNT_W-1:0] base_q;
  reg [SINCE_W-1:0] since_q;
  reg [SINCE_W-1:0] since_failed_q;
  reg [NUM_MEMS-1:0] good_q;
  reg [CANDIDATE_W-1:0] candidate_q;
  reg known_q;

  // programming pass
  reg [FR_MAX_MEMS-1:0] members_q;
  reg [MEM_COUNT_W-1:0] mem_q;
  reg [MEM_COUNT_W-1:0] count_q;
  reg [MEM_COUNT_W-1:0] remaining_q;
  reg [MEM_COUNT_W-1:0] pass_used_q;
  reg [FR_REC_SKIP_W-1:0] skip_q;
  reg first_q;
  reg [ARRAY_BIT_W-1:0] pass_bit_q;

  wire op_idle;
  wire op_done;

  // current array bit
  wire [BIT_IDX_W-1:0] bit_index = array_bit_q[BIT_IDX_W-1:0];
  wire stream_bit = word_q[bit_index];
  wire word_last_bit = (bit_index == {BIT_IDX_W{1'b1}});
  wire record_last_bit = (slot_bit_q == LAST_RECORD_BIT);

  // record fields
  wire record_start = record_q[FR_REC_START];
  wire record_pass = record_q[FR_REC_PASS];
  wire [FR_REC_SKIP_W-1:0] record_skip = record_q[FR_REC_SKIP_LSB+:FR_REC_SKIP_W];
  wire [CRC4_W-1:0] record_check = record_q[FR_REC_HCHK_LSB+:FR_REC_HCHK_W];
  wire [CRC16_W-1:0] record_crc = record_q[FR_REC_CRC_LSB+:CRC16_W];
  wire header_ok = record_start && (crc4_q == record_check);

  wire [FR_MEM_IDX_W-1:0] crc_index = (state_q == ST_TRY) ? candidate_q[FR_MEM_IDX_W-1:0] : mem_q[FR_MEM_IDX_W-1:0];
  wire [CRC16_W-1:0] crc_final = crc16_index(crc16_q, crc_index);
  wire crc_ok = (crc_final == record_crc);

  // record judgement on reload
  wire lost_now = lost_q || blank_q;
  wire [NUM_MEMS-1:0] good_now = (blank_q && !lost_q) ? {NUM_MEMS{1'b0}} : good_q;
  wire [SINCE_W-1:0] since_failed_now = blank_q ? {SINCE_W{1'b0}} : since_failed_q;
  wire [CANDIDATE_W-1:0] base_wide = {{(CANDIDATE_W - MEM_COUNT_W) {1'b0}}, base_q};
  wire [CANDIDATE_W-1:0] skip_wide = {{(CANDIDATE_W - FR_REC_SKIP_W) {1'b0}}, record_skip};
  wire [CANDIDATE_W-1:0] since_wide = {{(CANDIDATE_W - SINCE_W) {1'b0}}, since_q};
  wire [CANDIDATE_W-1:0] since_failed_wide = {{(CANDIDATE_W - SINCE_W) {1'b0}}, since_failed_now};
  wire [CANDIDATE_W-1:0] known_index = (record_pass ? {CANDIDATE_W{1'b0}} : base_wide) + skip_wide;
  wire [CANDIDATE_W-1:0] least_after = base_wide + since_wide + skip_wide;
  wire [CANDIDATE_W-1:0] least_restart = since_failed_wide + skip_wide + 1'b1;
  wire [CANDIDATE_W-1:0] least_index = (least_restart < least_after) ? least_restart : least_after;
  wire eval_placed = record_pass || !lost_now;
  wire eval_lose = !header_ok || (eval_placed && (known_index >= MEM_LIMIT));
  wire eval_known = !eval_lose && eval_placed;
  wire eval_pass_end = header_ok && record_pass && lost_now;
  wire try_in_range = (candidate_q < MEM_LIMIT);
  wire try_hit = try_in_range && crc_ok;
  wire try_above = (candidate_q >= base_wide);
  wire last_slot = (slot_q == LAST_SLOT);

  // programming
  wire [FR_MAX_MEMS-1:0] changed_wide;
  wire member = members_q[mem_q[FR_MEM_IDX_W-1:0]];
  wire [FR_REC_W-1:0] record_preload = {
    {CRC16_W{1'b0}}, rd_repair, {CRC4_W{1'b0}}, skip_q, first_q, 1'b1
  };
  wire [ARRAY_BIT_W-1:0] records_bit = {{(ARRAY_BIT_W - FR_REC_SLOT_W) {1'b0}}, records_q} * RECORD_BITS;
  wire [CANDIDATE_W-1:0] pass_end = {1'b0, records_q} + {{(CANDIDATE_W - MEM_COUNT_W) {1'b0}}, count_q};
  wire fits = (pass_end <= FR_REC_SLOTS);
  wire need_pulse = record_q[0] && !stream_bit;

  reg assemble_bit;
  always @(*) begin
    if (slot_bit_q < FR_REC_HCHK_LSB) assemble_bit = record_q[0];
    else if (slot_bit_q < FR_REC_REP_LSB) assemble_bit = crc4_q[0];
    else if (slot_bit_q < FR_REC_CRC_LSB) assemble_bit = record_q[0];
    else if (slot_bit_q == FR_REC_CRC_LSB) assemble_bit = crc_final[0];
    else assemble_bit = crc16_q[0];
  end

  // OTP operations
  wire stream_active = (state_q == ST_STREAM) || (state_q == ST_BURN);
  wire sense_issue = stream_active && !word_valid_q && !sense_wait_q && op_idle;
  wire pulse_issue = PROGRAMMING && (state_q == ST_BURN) && word_valid_q && need_pulse && !pulse_wait_q && op_idle;
  wire consume = (state_q == ST_STREAM) && word_valid_q;
  wire burn_advance = PROGRAMMING && (state_q == ST_BURN) && word_valid_q && (pulse_wait_q ? op_done : !need_pulse);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_INIT;
      clear_q <= 1'b0;
      readback_q <= 1'b0;
      reload_pending_q <= 1'b0;
      repair_done_q <= 1'b0;
      full_q <= 1'b0;
      prog_err_q <= 1'b0;
      records_q <= {FR_REC_SLOT_W{1'b0}};
      array_bit_q <= {ARRAY_BIT_W{1'b0}};
      slot_bit_q <= {SLOT_BIT_W{1'b0}};
      slot_q <= {FR_REC_SLOT_W{1'b0}};
      word_valid_q <= 1'b0;
      sense_wait_q <= 1'b0;
      pulse_wait_q <= 1'b0;
      crc4_q <= FR_CRC4_INIT;
      crc16_q <= FR_REC_CRC_INIT;
      nonblank_q <= 1'b0;
      lost_q <= 1'b0;
      blank_q <= 1'b0;
      base_q <= {MEM_COUNT_W{1'b0}};
      since_q <= {SINCE_W{1'b0}};
      candidate_q <= {CANDIDATE_W{1'b0}};
      known_q <= 1'b0;
      since_failed_q <= {SINCE_W{1'b0}};
      good_q <= {NUM_MEMS{1'b0}};
      members_q <= {FR_MAX_MEMS{1'b0}};
      mem_q <= {MEM_COUNT_W{1'b0}};
      count_q <= {MEM_COUNT_W{1'b0}};
      remaining_q <= {MEM_COUNT_W{1'b0}};
      pass_used_q <= {MEM_COUNT_W{1'b0}};
      skip_q <= {FR_REC_SKIP_W{1'b0}};
      first_q <= 1'b0;
      pass_bit_q <= {ARRAY_BIT_W{1'b0}};
    end else begin

      // The image clear reaches every image flop, so it leaves from a flop of
      // its own one cycle after INIT, long before the first record is judged.
      clear_q <= (state_q == ST_INIT);

      // word fetch and pulse handshakes
      if (sense_issue) sense_wait_q <= 1'b1;
      if (sense_wait_q && op_done) begin
        sense_wait_q <= 1'b0;
        word_valid_q <= 1'b1;
      end
      if (pulse_issue) pulse_wait_q <= 1'b1;
      if (pulse_wait_q && op_done) pulse_wait_q <= 1'b0;

      // one array bit into the record
      if (consume) begin
        if (slot_bit_q < FR_REC_HDR_BITS) crc4_q <= crc4_step(crc4_q, stream_bit);
        if (slot_bit_q < FR_REC_CRC_LSB) crc16_q <= crc16_step(crc16_q, stream_bit);
        nonblank_q  <= nonblank_q || stream_bit;
        array_bit_q <= array_bit_q + 1'b1;
        slot_bit_q  <= record_last_bit ? {SLOT_BIT_W{1'b0}} : slot_bit_q + 1'b1;
        if (word_last_bit) word_valid_q <= 1'b0;
        if (record_last_bit) state_q <= readback_q ? ST_CHECK : ST_EVAL;
      end

      case (state_q)
        // A RELOAD drops repair-done at once, also behind a PROGRAM, so that
        // no MBIST run can start before the reload has shifted the chain.
        ST_IDLE: begin
          if (reload_start) repair_done_q <= 1'b0;
          if (PROGRAMMING && program_start) begin
            reload_pending_q <= reload_start;
            full_q <= 1'b0;
            prog_err_q <= 1'b0;
            members_q <= changed_wide;
            mem_q <= {MEM_COUNT_W{1'b0}};
            count_q <= {MEM_COUNT_W{1'b0}};
            state_q <= ST_COUNT;
          end else if (reload_start) begin
            state_q <= ST_INIT;
          end
        end

        // reload
        ST_INIT: begin
          repair_done_q <= 1'b0;
          readback_q <= 1'b0;
          records_q <= {FR_REC_SLOT_W{1'b0}};
          array_bit_q <= {ARRAY_BIT_W{1'b0}};
          slot_bit_q <= {SLOT_BIT_W{1'b0}};
          slot_q <= {FR_REC_SLOT_W{1'b0}};
          word_valid_q <= 1'b0;
          crc4_q <= FR_CRC4_INIT;
          crc16_q <= FR_REC_CRC_INIT;
          nonblank_q <= 1'b0;
          lost_q <= 1'b0;
          blank_q <= 1'b0;
          base_q <= {MEM_COUNT_W{1'b0}};
          since_q <= {SINCE_W{1'b0}};
          since_failed_q <= {SINCE_W{1'b0}};
          good_q <= {NUM_MEMS{1'b0}};
          state_q <= ST_STREAM;
        end

        // Blank slots count only once a later slot shows they were inside the image.
        ST_EVAL: begin
          if (!nonblank_q) begin
            since_q <= since_q + 1'b1;
            blank_q <= 1'b1;
          end else begin
            records_q <= slot_q + 1'b1;
            blank_q   <= 1'b0;
            if (eval_lose) begin
              lost_q <= 1'b1;
              good_q <= (!header_ok && lost_now) ? good_now : {NUM_MEMS{1'b0}};
              since_q <= since_q + 1'b1;
              since_failed_q <= {SINCE_W{1'b0}};
            end else if (eval_known) begin
              lost_q <= 1'b0;
              good_q <= good_now;
              candidate_q <= known_index;
              known_q <= 1'b1;
            end else begin
              lost_q <= 1'b1;
              good_q <= good_now;
              since_failed_q <= since_failed_now;
              candidate_q <= least_index;
              known_q <= 1'b0;
            end
          end

          if (!nonblank_q || eval_lose) begin
            if (last_slot) begin
              state_q <= ST_END;
            end else begin
              slot_q <= slot_q + 1'b1;
              crc4_q <= FR_CRC4_INIT;
              crc16_q <= FR_REC_CRC_INIT;
              nonblank_q <= 1'b0;
              state_q <= ST_STREAM;
            end
          end else begin
            state_q <= ST_TRY;
          end
        end

        // one candidate index per cycle
        ST_TRY: begin
          if (known_q || try_hit || !try_in_range) begin
            if (known_q || try_hit) begin
              lost_q  <= 1'b0;
              base_q  <= candidate_q[MEM_COUNT_W-1:0] + 1'b1;
              since_q <= {SINCE_W{1'b0}};
              good_q  <= good_q | rep_we;
            end else begin
              since_q <= since_q + 1'b1;
              since_failed_q <= since_failed_q + 1'b1;
            end

            if (last_slot) begin
              state_q <= ST_END;
            end else begin
              slot_q <= slot_q + 1'b1;
              crc4_q <= FR_CRC4_INIT;
              crc16_q <= FR_REC_CRC_INIT;
              nonblank_q <= 1'b0;
              state_q <= ST_STREAM;
            end
          end else begin
            candidate_q <= candidate_q + 1'b1;
          end
        end

        ST_END: begin
          state_q <= ST_CHAIN;
        end

        ST_CHAIN: begin
          if (chain_done) begin
            repair_done_q <= 1'b1;
            state_q <= ST_IDLE;
          end
        end

        // programming
        ST_COUNT: begin
          if (PROGRAMMING) begin
            count_q <= count_q + {{(MEM_COUNT_W - 1) {1'b0}}, member};
            mem_q   <= mem_q + 1'b1;
            if (mem_q == LAST_MEM) state_q <= ST_FIT;
          end
        end

        ST_FIT: begin
          if (PROGRAMMING) begin
            mem_q <= {MEM_COUNT_W{1'b0}};
            skip_q <= {FR_REC_SKIP_W{1'b0}};
            first_q <= 1'b1;
            remaining_q <= count_q;
            pass_used_q <= {MEM_COUNT_W{1'b0}};
            pass_bit_q <= records_bit;
            array_bit_q <= records_bit;
            word_valid_q <= 1'b0;
            if (count_q == {MEM_COUNT_W{1'b0}}) begin
              state_q <= ST_FINISH;
            end else if (!fits) begin
              full_q  <= 1'b1;
              count_q <= {MEM_COUNT_W{1'b0}};
              state_q <= ST_FINISH;
            end else begin
              state_q <= ST_FIND;
            end
          end
        end

        ST_FIND: begin
          if (PROGRAMMING) begin
            if (!member) begin
              mem_q  <= mem_q + 1'b1;
              skip_q <= skip_q + 1'b1;
            end else if (!chain_busy) begin
              crc4_q <= FR_CRC4_INIT;
              crc16_q <= FR_REC_CRC_INIT;
              slot_bit_q <= {SLOT_BIT_W{1'b0}};
              state_q <= ST_ASSEMBLE;
            end
          end
        end

        ST_ASSEMBLE: begin
          if (PROGRAMMING) begin
            if (slot_bit_q < FR_REC_HCHK_LSB) crc4_q <= crc4_step(crc4_q, assemble_bit);
            else if (slot_bit_q < FR_REC_REP_LSB) crc4_q <= crc4_q >> 1;
            if (slot_bit_q < FR_REC_CRC_LSB) crc16_q <= crc16_step(crc16_q, assemble_bit);
            else if (slot_bit_q == FR_REC_CRC_LSB) crc16_q <= crc_final >> 1;
            else crc16_q <= crc16_q >> 1;
            slot_bit_q <= record_last_bit ? {SLOT_BIT_W{1'b0}} : slot_bit_q + 1'b1;
            if (record_last_bit) state_q <= ST_BURN;
          end
        end

        // record_q rotates so that its bit 0 is the array bit under array_bit_q
        ST_BURN: begin
          if (PROGRAMMING) begin
            if (burn_advance) begin
              array_bit_q <= array_bit_q + 1'b1;
              if (word_last_bit) word_valid_q <= 1'b0;
              slot_bit_q <= record_last_bit ? {SLOT_BIT_W{1'b0}} : slot_bit_q + 1'b1;
              if (record_last_bit) begin
                mem_q <= mem_q + 1'b1;
                remaining_q <= remaining_q - 1'b1;
                skip_q <= {FR_REC_SKIP_W{1'b0}};
                first_q <= 1'b0;
                if (remaining_q == 1) begin
                  readback_q <= 1'b1;
                  array_bit_q <= pass_bit_q;
                  word_valid_q <= 1'b0;
                  mem_q <= {MEM_COUNT_W{1'b0}};
                  remaining_q <= count_q;
                  state_q <= ST_CHECK_FIND;
                end else begin
                  state_q <= ST_FIND;
                end
              end
            end
          end
        end

        // readback of the new records
        ST_CHECK_FIND: begin
          if (PROGRAMMING) begin
            if (!member) begin
              mem_q <= mem_q + 1'b1;
            end else begin
              crc4_q <= FR_CRC4_INIT;
              crc16_q <= FR_REC_CRC_INIT;
              nonblank_q <= 1'b0;
              slot_bit_q <= {SLOT_BIT_W{1'b0}};
              state_q <= ST_STREAM;
            end
          end
        end

        ST_CHECK: begin
          if (PROGRAMMING) begin
            if (!header_ok || !crc_ok) prog_err_q <= 1'b1;
            if (nonblank_q) pass_used_q <= count_q - remaining_q + 1'b1;
            mem_q <= mem_q + 1'b1;
            remaining_q <= remaining_q - 1'b1;
            state_q <= (remaining_q == 1) ? ST_FINISH : ST_CHECK_FIND;
          end
        end

        ST_FINISH: begin
          if (PROGRAMMING) begin
            // Slots that a pass left blank stay free for the next one
            records_q <= records_q + pass_used_q;
            readback_q <= 1'b0;
            reload_pending_q <= 1'b0;
            state_q <= reload_pending_q ? ST_INIT : ST_IDLE;
          end
        end

        default: begin
        end
      endcase
    end
  end

  // Judged records are written straight into the image, one memory at a time.
  // A search that lands at or below the last index takes the lost record for
  // a pass start, so the gap is counted from memory 0.
  wire lost_pass_en = ((state_q == ST_EVAL) && nonblank_q && eval_pass_end) || ((state_q == ST_END) && lost_q);
  wire [NUM_MEMS-1:0] lost_pass_set = (state_q == ST_EVAL) ? ~good_now : ~good_q;
  wire write_en = (state_q == ST_TRY) && (known_q ? crc_ok : try_hit);
  wire single_flag_en = (state_q == ST_TRY) && known_q && !crc_ok;
  wire gap_en = (state_q == ST_TRY) && !known_q && try_hit;
  wire [MEM_COUNT_W-1:0] gap_low = try_above ? base_q : {MEM_COUNT_W{1'b0}};

  genvar m;
  generate
    for (m = 0; m < FR_MAX_MEMS; m = m + 1) begin : g_changed
      if (m < NUM_MEMS) begin : g_mem
        assign changed_wide[m] = changed[m];
      end else begin : g_none
        assign changed_wide[m] = 1'b0;
      end
    end

    for (m = 0; m < NUM_MEMS; m = m + 1) begin : g_mem
      wire target = (candidate_q == m);
      wire in_gap = (gap_low <= m) && (candidate_q > m);
      assign rep_we[m] = write_en && target;
      assign flag_clr[m] = write_en && target;
      assign flag_set[m] = (lost_pass_en && lost_pass_set[m]) || (gap_en && in_gap) || (single_flag_en && target);
      assign changed_clr[m] = PROGRAMMING && (state_q == ST_FIND) && member && !chain_busy && (mem_q == m);
    end
  endgenerate

  fr_fuse_otp u_otp (
      .clk        (clk),
      .rst_n      (rst_n),
      .op_start   (sense_issue || pulse_issue),
      .op_prog    (pulse_issue),
      .op_addr    (array_bit_q[ARRAY_BIT_W-1:BIT_IDX_W]),
      .op_bit     (bit_index),
      .pulse_width(pulse_width),
      .sense_width(sense_width),
      .op_idle    (op_idle),
      .op_done    (op_done),
      .otp_addr   (otp_addr),
      .otp_bit    (otp_bit),
      .otp_prog   (otp_prog),
      .otp_sense  (otp_sense)
  );

  // the sensed word is kept while the pulses of its bits run
  always @(posedge clk) begin
    if (sense_wait_q && op_done) word_q <= otp_rdata;
  end

  // record register
  always @(posedge clk) begin
    if (consume) record_q <= {stream_bit, record_q[FR_REC_W-1:1]};
    else if (PROGRAMMING && (state_q == ST_FIND) && member && !chain_busy)
      record_q <= record_preload;
    else if (PROGRAMMING && (state_q == ST_ASSEMBLE))
      record_q <= {assemble_bit, record_q[FR_REC_W-1:1]};
    else if (burn_advance) record_q <= {record_q[0], record_q[FR_REC_W-1:1]};
  end

  assign chain_start = (state_q == ST_END);
  assign rd_mem = mem_q[FR_MEM_IDX_W-1:0];
  assign img_clear = clear_q;
  assign rep_wdata = record_q[FR_REC_REP_LSB+:FR_REP_W];
  assign seq_busy = (state_q != ST_IDLE);
  assign repair_done = repair_done_q;
  assign records = records_q;
  assign full = full_q;
  assign prog_err = prog_err_q;

endmodule
