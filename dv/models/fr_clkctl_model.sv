// Clock controller stand-in: four-phase request and acknowledge around 1 to 4 capture pulses
module fr_clkctl_model (
    input  wire       clk,
    input  wire       rst_n,
    input  wire       req,
    input  wire [1:0] pulses,
    output reg        ack,
    output reg        capture
);

  // behaviour, set by the tests
  localparam MODE_NORMAL = 0;  // pulse and acknowledge after delay cycles
  localparam MODE_NEVER = 1;  // never pulses, never acknowledges
  localparam MODE_STUCK = 2;  // acknowledges and then holds ack high
  reg [1:0] mode = MODE_NORMAL;
  reg [15:0] delay = 0;

  localparam IDLE = 0;
  localparam WAIT = 1;
  localparam PULSE = 2;
  localparam GAP = 3;
  localparam ACK = 4;
  localparam DONE = 5;

  reg [2:0] state;
  reg [15:0] count;
  reg [2:0] pulses_left;
  reg [1:0] pulses_seen;
  reg req_q;

  // counters read by the tests
  integer requests = 0;
  integer pulse_total = 0;
  integer raise_with_ack = 0;
  integer pulses_changed = 0;
  integer withdrawn = 0;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= IDLE;
      ack <= 1'b0;
      capture <= 1'b0;
      count <= 16'd0;
      pulses_left <= 3'd0;
      pulses_seen <= 2'd0;
      req_q <= 1'b0;
    end else begin
      req_q <= req;
      capture <= 1'b0;

      // handshake checks
      if (req && !req_q) begin
        requests <= requests + 1;
        pulses_seen <= pulses;
        if (ack) raise_with_ack <= raise_with_ack + 1;
      end
      if (req && req_q && pulses != pulses_seen) pulses_changed <= pulses_changed + 1;
      if (!req && req_q && !ack) withdrawn <= withdrawn + 1;

      case (state)
        IDLE:
        if (req && !ack && mode != MODE_NEVER) begin
          pulses_left <= {1'b0, pulses} + 3'd1;
          count <= delay;
          state <= WAIT;
        end
        WAIT:
        if (count != 0) count <= count - 16'd1;
        else state <= PULSE;
        PULSE: begin
          capture <= 1'b1;
          pulse_total <= pulse_total + 1;
          pulses_left <= pulses_left - 3'd1;
          state <= (pulses_left == 3'd1) ? ACK : GAP;
        end
        GAP: state <= PULSE;
        ACK: begin
          ack <= 1'b1;
          state <= DONE;
        end
        DONE:
        if (!req && mode != MODE_STUCK) begin
          ack <= 1'b0;
          state <= IDLE;
        end
        default: state <= IDLE;
      endcase
    end
  end

endmodule
