// OTP macro model: 128 x 32 fuse bits with program and sense timing checks
module fr_otp_model (
    clk,
    addr,
    bit_,
    prog,
    sense,
    rdata
);

  parameter WORDS = 128;
  parameter PULSE_MIN = 10;
  parameter PULSE_MAX = 40;
  parameter SENSE_MIN = 2;

  input wire clk;
  input wire [6:0] addr;
  input wire [4:0] bit_;
  input wire prog;
  input wire sense;
  output reg [31:0] rdata;

  // array state, preloaded and inspected from the testbench
  reg [31:0] fuse[0:WORDS-1];
  reg [31:0] weak_bits[0:WORDS-1];

  // error counters
  integer err_repulse;
  integer err_pulse_width;
  integer err_both;
  integer err_addr_change;
  integer err_no_idle;
  integer err_sense_width;

  // activity counters
  integer burn_count;
  integer pulse_count;
  integer sense_count;

  // set to 0 to silence the error messages
  reg verbose;

  reg prog_q;
  reg sense_q;
  reg [6:0] addr_q;
  reg [4:0] bit_q;
  reg [6:0] op_addr;
  reg [4:0] op_bit;
  reg op_bad_addr;
  reg op_repulse;
  reg [6:0] idle_addr;
  reg [4:0] idle_bit;
  reg idle_moved;
  reg idle_known;
  integer prog_len;
  integer sense_len;
  integer w;

  initial begin
    for (w = 0; w < WORDS; w = w + 1) begin
      fuse[w] = 32'd0;
      weak_bits[w] = 32'd0;
    end
    err_repulse = 0;
    err_pulse_width = 0;
    err_both = 0;
    err_addr_change = 0;
    err_no_idle = 0;
    err_sense_width = 0;
    burn_count = 0;
    pulse_count = 0;
    sense_count = 0;
    verbose = 1'b1;
    prog_q = 1'b0;
    sense_q = 1'b0;
    addr_q = 7'd0;
    bit_q = 5'd0;
    op_addr = 7'd0;
    op_bit = 5'd0;
    op_bad_addr = 1'b0;
    op_repulse = 1'b0;
    idle_addr = 7'd0;
    idle_bit = 5'd0;
    idle_moved = 1'b0;
    idle_known = 1'b0;
    prog_len = 0;
    sense_len = 0;
    rdata = 32'd0;
  end

  always @(posedge clk) begin
    if (prog && sense) begin
      err_both = err_both + 1;
      if (verbose) $display("%t fr_otp_model: prog and sense together", $time);
    end

    // program pulse
    if (prog && !prog_q) begin
      pulse_count = pulse_count + 1;
      prog_len = 1;
      op_addr = addr;
      op_bit = bit_;
      op_bad_addr = (addr != addr_q) || (bit_ != bit_q);
      op_repulse = fuse[addr][bit_] & ~weak_bits[addr][bit_];
      if (sense_q) begin
        err_no_idle = err_no_idle + 1;
        if (verbose) $display("%t fr_otp_model: prog starts without an idle cycle", $time);
      end
      if (op_repulse) begin
        err_repulse = err_repulse + 1;
        if (verbose) $display("%t fr_otp_model: re-pulse of burned bit %0d.%0d", $time, addr, bit_);
      end
    end else if (prog) begin
      prog_len = prog_len + 1;
      if (addr != op_addr || bit_ != op_bit) op_bad_addr = 1'b1;
    end else if (prog_q) begin
      // address and bit must hold one cycle past the pulse
      if (addr != op_addr || bit_ != op_bit) op_bad_addr = 1'b1;
      if (op_bad_addr) begin
        err_addr_change = err_addr_change + 1;
        if (verbose) $display("%t fr_otp_model: address or bit moved around a pulse", $time);
      end
      if (prog_len < PULSE_MIN || prog_len > PULSE_MAX) begin
        err_pulse_width = err_pulse_width + 1;
        if (verbose) $display("%t fr_otp_model: pulse of %0d cycles", $time, prog_len);
      end else if (!op_bad_addr) begin
        if (!fuse[op_addr][op_bit]) burn_count = burn_count + 1;
        fuse[op_addr][op_bit] = 1'b1;
      end
    end

    // sense
    if (sense && !sense_q) begin
      sense_count = sense_count + 1;
      sense_len = 1;
      op_addr = addr;
      op_bad_addr = (addr != addr_q);
      if (prog_q) begin
        err_no_idle = err_no_idle + 1;
        if (verbose) $display("%t fr_otp_model: sense starts without an idle cycle", $time);
      end
      // read data is undefined while sensing
      rdata <= $random;
    end else if (sense) begin
      sense_len = sense_len + 1;
      if (addr != op_addr) op_bad_addr = 1'b1;
      rdata <= $random;
    end else if (sense_q) begin
      if (op_bad_addr) begin
        err_addr_change = err_addr_change + 1;
        if (verbose) $display("%t fr_otp_model: address moved during a sense", $time);
        rdata <= $random;
      end else if (sense_len < SENSE_MIN) begin
        err_sense_width = err_sense_width + 1;
        if (verbose) $display("%t fr_otp_model: sense of %0d cycles", $time, sense_len);
        rdata <= $random;
      end else begin
        rdata <= fuse[op_addr] & ~weak_bits[op_addr];
      end
    end

    // Idle lines. Address and bit may only move in the cycle before a strobe
    // rises. The model sees no reset, so a return of both to zero is taken as
    // one and allowed, also right after the setup cycle of an operation. The
    // lines are unknown from power-up until the first reset clears them.
    if (idle_known && idle_moved && !(prog && !prog_q) && !(sense && !sense_q) && ((addr != 7'd0) || (bit_ != 5'd0))) begin
      err_addr_change = err_addr_change + 1;
      if (verbose) $display("%t fr_otp_model: address or bit moved with no operation", $time);
    end
    if ((prog_q && !prog) || (sense_q && !sense)) begin
      idle_addr = addr;
      idle_bit  = bit_;
    end else if (!prog && !sense && (addr == 7'd0) && (bit_ == 5'd0)) begin
      idle_addr = 7'd0;
      idle_bit  = 5'd0;
    end
    idle_moved = !prog && !sense && !prog_q && !sense_q && ((addr != idle_addr) || (bit_ != idle_bit));
    if (!prog && !sense && (addr == 7'd0) && (bit_ == 5'd0)) idle_known = 1'b1;

    prog_q  = prog;
    sense_q = sense;
    addr_q  = addr;
    bit_q   = bit_;
  end

endmodule
