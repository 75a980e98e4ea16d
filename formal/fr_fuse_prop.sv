// Fuse controller with a free OTP array and a free MBIST and BIRA side.
// One tracked fuse bit is modelled exactly: it may start burned, a pulse may
// or may not burn it, and a sense of its word returns its state. No pulse may
// reach it while it is burned. The repair chain may shift only while the fuse
// controller owns it: during a reload, or between the last BIRA result of a
// step and the step-done strobe. A run never sees repair-done low.
module fr_fuse_prop #(
    parameter PROPERTY = 0,
    parameter NUM_MEMS = 1,
    parameter [32*16-1:0] MEM_LIST = {{15{32'h0}}, 32'h0001_2010}
) (
    input wire         clk,
    input wire [ 31:0] otp_free_data,
    input wire [  6:0] track_addr,
    input wire [  4:0] track_bit,
    input wire         burned_at_start,
    input wire         pulse_burns,
    input wire         rc_so,
    input wire [  3:0] mb_step,
    input wire         mbist_busy,
    input wire [  3:0] br_done,
    input wire [  7:0] br_status,
    input wire [175:0] br_repair,
    input wire [  3:0] br_changed,
    input wire         tap_wr_fuse,
    input wire [ 13:0] tap_wr_fuse_data,
    input wire         tap_wr_bira,
    input wire [  3:0] tap_wr_bira_data
);

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire [ 6:0] otp_addr;
  wire [ 4:0] otp_bit;
  wire        otp_prog;
  wire        otp_sense;
  wire [31:0] otp_rdata;
  wire        rc_shift;
  wire        rc_si;
  wire        fu_step_done;
  wire        repair_done;

  fr_fuse #(
      .NUM_MEMS(NUM_MEMS),
      .MEM_LIST(MEM_LIST)
  ) u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .otp_addr        (otp_addr),
      .otp_bit         (otp_bit),
      .otp_prog        (otp_prog),
      .otp_sense       (otp_sense),
      .otp_rdata       (otp_rdata),
      .rc_shift        (rc_shift),
      .rc_si           (rc_si),
      .rc_so           (rc_so),
      .mb_step         (mb_step),
      .mbist_busy      (mbist_busy),
      .br_done         (br_done),
      .br_status       (br_status),
      .br_repair       (br_repair),
      .br_changed      (br_changed),
      .cur_repair      (),
      .fu_step_done    (fu_step_done),
      .repair_done     (repair_done),
      .tap_wr_fuse     (tap_wr_fuse),
      .tap_wr_fuse_data(tap_wr_fuse_data),
      .seg_fuse_rd     (),
      .tap_wr_bira     (tap_wr_bira),
      .tap_wr_bira_data(tap_wr_bira_data),
      .seg_bira_rd     (),
      .fuse_full       (),
      .fuse_prog_err   (),
      .fuse_flag_any   (),
      .unrepairable_any()
  );

  // tracked fuse bit, constant position
  reg [6:0] addr_q;
  reg [4:0] bit_q;
  reg       burned;
  reg       prog_q;
  reg       sense_q;
  reg       read_valid;
  reg       read_burned;
  reg [6:0] sense_addr;
  reg       first = 1'b1;
  always @(posedge clk) begin
    first   <= 1'b0;
    addr_q  <= track_addr;
    bit_q   <= track_bit;
    prog_q  <= otp_prog;
    sense_q <= otp_sense;
    if (otp_sense) sense_addr <= otp_addr;
    if (first) burned <= burned_at_start;
    else if (prog_q && !otp_prog && otp_addr == track_addr && otp_bit == track_bit && pulse_burns)
      burned <= 1'b1;
    if (first) read_valid <= 1'b0;
    else if (sense_q && !otp_sense) begin
      read_valid  <= sense_addr == track_addr;
      read_burned <= burned;
    end
  end

  always @* begin
    if (!first) begin
      assume (track_addr == addr_q);
      assume (track_bit == bit_q);
    end
  end

  // every other bit and word reads free data
  assign otp_rdata = (read_valid && !otp_sense) ?
      ((otp_free_data & ~(32'd1 << track_bit)) | ({31'd0, read_burned} << track_bit)) :
      otp_free_data;

  // no pulse on a burned bit
  always @* begin
    if (PROPERTY == 0 && rst_n && otp_prog && !prog_q && otp_addr == track_addr && otp_bit == track_bit)
      assert (!burned);
  end

  // Helper invariants that make the OTP rule inductive: the macro sequencer
  // runs exactly the operation the fuse sequencer waits for, at the word under
  // the stream position, and a held word shows the tracked bit as it is until
  // the stream has passed it.
  localparam [2:0] OP_IDLE = 3'd0;
  localparam [2:0] OP_ACTIVE = 3'd2;
  localparam [2:0] OP_HOLD = 3'd3;
  localparam [2:0] OP_READ = 3'd4;
  localparam [3:0] SEQ_STREAM = 4'd2;
  localparam [3:0] SEQ_BURN = 4'd11;

  wire [2:0] op_state = u_dut.u_seq.u_otp.state_q;
  wire [3:0] seq_state = u_dut.u_seq.state_q;
  wire op_prog_mode = u_dut.u_seq.u_otp.prog_mode_q;
  wire [6:0] op_addr = u_dut.u_seq.u_otp.addr_q;
  wire [4:0] op_bit = u_dut.u_seq.u_otp.bit_q;
  wire seq_sense_wait = u_dut.u_seq.sense_wait_q;
  wire seq_pulse_wait = u_dut.u_seq.pulse_wait_q;
  wire seq_word_valid = u_dut.u_seq.word_valid_q;
  wire [31:0] seq_word = u_dut.u_seq.word_q;
  wire [6:0] seq_word_addr = u_dut.u_seq.array_bit_q[11:5];
  wire [4:0] seq_bit = u_dut.u_seq.array_bit_q[4:0];

  always @* begin
    if (PROPERTY == 0 && rst_n && !first) begin
      assert (op_state <= OP_READ);
      assert ((op_state != OP_IDLE) == (seq_sense_wait || seq_pulse_wait));
      assert (!(seq_sense_wait && seq_pulse_wait));
      assert (u_dut.u_seq.u_otp.prog_q == (op_state == OP_ACTIVE && op_prog_mode));
      assert (u_dut.u_seq.u_otp.sense_q == (op_state == OP_ACTIVE && !op_prog_mode));
      if (prog_q) assert ((op_state == OP_ACTIVE || op_state == OP_HOLD) && op_prog_mode);
      if (sense_q) assert ((op_state == OP_ACTIVE || op_state == OP_HOLD) && !op_prog_mode);
      if (op_state == OP_HOLD && !op_prog_mode) assert (sense_q);
      if (op_state == OP_READ) assert (!op_prog_mode);
      if (op_state == OP_READ || sense_q) assert (sense_addr == op_addr);
      if (op_state == OP_READ) assert (read_valid == (op_addr == track_addr));
      if (op_state == OP_READ && read_valid) assert (read_burned == burned);
      if (seq_sense_wait) begin
        assert (!op_prog_mode && op_addr == seq_word_addr && !seq_word_valid);
        assert (seq_state == SEQ_STREAM || seq_state == SEQ_BURN);
      end
      // A zero-width pulse goes straight to its hold cycle and leaves the
      // macro's address and bit as they were, so only a hold cycle right
      // after a strobe needs them to match.
      if (seq_pulse_wait) begin
        assert (op_prog_mode);
        if (op_state != OP_HOLD || prog_q) assert (op_addr == seq_word_addr && op_bit == seq_bit);
        assert (seq_word_valid && !seq_word[seq_bit] && seq_state == SEQ_BURN);
      end
      if (seq_word_valid && seq_word_addr == track_addr && seq_bit <= track_bit)
        assert (seq_word[track_bit] == burned);
    end
  end

  // MBIST side: a run starts only after the reload and not within three
  // cycles of a fuse segment write, because segment updates reach the units
  // one at a time through the handshake crossing. Each group reports once per
  // step, and a run ends only between steps.
  reg       busy_q;
  reg [3:0] collected;
  reg [1:0] fuse_quiet;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy_q     <= 1'b0;
      collected  <= 4'd0;
      fuse_quiet <= 2'd0;
    end else begin
      busy_q <= mbist_busy;
      if (fu_step_done) collected <= 4'd0;
      else collected <= collected | br_done;
      if (tap_wr_fuse) fuse_quiet <= 2'd0;
      else if (fuse_quiet != 2'd3) fuse_quiet <= fuse_quiet + 2'd1;
    end
  end

  always @* begin
    if (rst_n) begin
      if (mbist_busy && !busy_q) assume (repair_done && fuse_quiet == 2'd3 && !tap_wr_fuse);
      if (!mbist_busy) assume (br_done == 4'd0);
      assume ((br_done & collected) == 4'd0);
      if (!mbist_busy && busy_q) assume (collected == 4'd0);
      // Only the variant that checks PROGRAM and RELOAD in one write keeps
      // such writes, so the plain chain proof stays small.
      if (PROPERTY == 1) assume (!(tap_wr_fuse && tap_wr_fuse_data[1:0] == 2'b11));
    end
  end

  // reachability of a pulse and of a chain shift during a run
  always @* begin
    if (rst_n) begin
      cover (otp_prog && !prog_q);
      cover (rc_shift && mbist_busy);
    end
  end

  // chain ownership
  always @* begin
    if ((PROPERTY == 1 || PROPERTY == 3) && rst_n && rc_shift) begin
      assert (!mbist_busy || collected == 4'hf);
      assert (!repair_done || mbist_busy);
    end
    if ((PROPERTY == 1 || PROPERTY == 3) && rst_n && mbist_busy) assert (repair_done);
  end

endmodule
