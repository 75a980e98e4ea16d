// OTP macro sequencer for one sense or one program pulse at a time.
// The address and bit are set in a cycle of their own before the strobe rises
// and held for one cycle after it falls, and a sense hands back its word one
// cycle later still, when the macro drives otp_rdata. A reset drops the strobe
// at once, but clears the address and bit only at the third clk edge after it.
module fr_fuse_otp (
    clk,
    rst_n,
    op_start,
    op_prog,
    op_addr,
    op_bit,
    pulse_width,
    sense_width,
    op_idle,
    op_done,
    otp_addr,
    otp_bit,
    otp_prog,
    otp_sense
);

  `include "fr_mem.vh"
  `include "fr_build.vh"

  input wire clk;
  input wire rst_n;

  input wire op_start;
  input wire op_prog;
  input wire [FR_OTP_ADDR_W-1:0] op_addr;
  input wire [FR_OTP_BIT_W-1:0] op_bit;
  input wire [FR_OTP_PULSE_W-1:0] pulse_width;
  input wire [FR_OTP_SENSE_W-1:0] sense_width;
  output wire op_idle;
  output wire op_done;

  output wire [FR_OTP_ADDR_W-1:0] otp_addr;
  output wire [FR_OTP_BIT_W-1:0] otp_bit;
  output wire otp_prog;
  output wire otp_sense;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP = 3'd1;
  localparam [2:0] ST_ACTIVE = 3'd2;
  localparam [2:0] ST_HOLD = 3'd3;
  localparam [2:0] ST_READ = 3'd4;

  localparam SENSE_MIN = 2;

  reg [2:0] state_q;
  reg prog_mode_q;
  reg [FR_OTP_ADDR_W-1:0] addr_q;
  reg [FR_OTP_BIT_W-1:0] bit_q;
  reg [FR_OTP_PULSE_W-1:0] count_q;
  reg prog_q;
  reg sense_q;
  wire reset_caught_n;
  wire reset_late_n;

  // A sense shorter than the macro minimum is stretched to it. A pulse width
  // of zero leaves the strobe low, so nothing burns and the readback fails.
  wire [FR_OTP_PULSE_W-1:0] sense_cycles =
      (sense_width < SENSE_MIN) ? SENSE_MIN : {{(FR_OTP_PULSE_W - FR_OTP_SENSE_W) {1'b0}}, sense_width};
  wire [FR_OTP_PULSE_W-1:0] strobe_cycles = prog_mode_q ? pulse_width : sense_cycles;
  wire prog_allowed = op_prog && (FR_HAS_PROGRAM != 0);
  wire no_strobe = prog_allowed && (pulse_width == {FR_OTP_PULSE_W{1'b0}});
  wire line_load = (state_q == ST_IDLE) && op_start && !no_strobe;
  wire line_clear = (state_q == ST_IDLE) && !op_start && !reset_late_n;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      prog_mode_q <= 1'b0;
      count_q <= {FR_OTP_PULSE_W{1'b0}};
      prog_q <= 1'b0;
      sense_q <= 1'b0;
    end else begin
      case (state_q)
        ST_IDLE: begin
          // A program pulse of zero raises no strobe, so it goes straight to
          // its hold cycle and the macro inputs stay put.
          if (op_start) begin
            prog_mode_q <= prog_allowed;
            state_q <= no_strobe ? ST_HOLD : ST_SETUP;
          end
        end

        ST_SETUP: begin
          count_q <= strobe_cycles - 1'b1;
          if (strobe_cycles == {FR_OTP_PULSE_W{1'b0}}) begin
            state_q <= ST_HOLD;
          end else begin
            state_q <= ST_ACTIVE;
            prog_q  <= prog_mode_q;
            sense_q <= !prog_mode_q;
          end
        end

        ST_ACTIVE: begin
          count_q <= count_q - 1'b1;
          if (count_q == {FR_OTP_PULSE_W{1'b0}}) begin
            state_q <= ST_HOLD;
            prog_q  <= 1'b0;
            sense_q <= 1'b0;
          end
        end

        ST_HOLD: begin
          state_q <= prog_mode_q ? ST_IDLE : ST_READ;
        end

        default: begin
          state_q <= ST_IDLE;
        end
      endcase
    end
  end

  // The macro has no reset and burns the bit it sees under a high strobe, so
  // rst_n must drop the strobe a full cycle before the address and bit move.
  // We keep them out of the reset and clear them at the third clk edge after
  // rst_n falls instead. The reset synchronizer holds a reset of any width,
  // and the fr_sync2 after it, which has no reset so that it cannot fall
  // early, passes it on two edges later.
  fr_rst_sync u_reset_catch (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(reset_caught_n)
  );

  fr_sync2 u_reset_delay (
      .clk  (clk),
      .rst_n(1'b1),
      .d    (reset_caught_n),
      .q    (reset_late_n)
  );

  // The clear waits for IDLE with no request, because the first sense after a
  // short reset is set up while the delayed reset still lasts.
  always @(posedge clk) begin
    if (line_load) begin
      addr_q <= op_addr;
      bit_q  <= op_bit;
    end else if (line_clear) begin
      addr_q <= {FR_OTP_ADDR_W{1'b0}};
      bit_q  <= {FR_OTP_BIT_W{1'b0}};
    end
  end

  assign op_idle   = (state_q == ST_IDLE);
  assign op_done   = prog_mode_q ? (state_q == ST_HOLD) : (state_q == ST_READ);

  assign otp_addr  = addr_q;
  assign otp_bit   = bit_q;
  assign otp_prog  = prog_q;
  assign otp_sense = sense_q;

endmodule
