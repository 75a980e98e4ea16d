// One 16-bit ALU lane of the sample core with its accumulator and operand steering
module fr_sample_lane (
    input  wire [15:0] a_q,
    input  wire [15:0] b_q,
    input  wire [15:0] ctl_q,
    input  wire [15:0] acc_q,
    input  wire [15:0] reload,
    output reg  [15:0] result,
    output wire [15:0] a_d,
    output wire [15:0] b_d,
    output wire [15:0] ctl_d,
    output wire [15:0] acc_d
);

  localparam OP_ADD = 3'd0;
  localparam OP_SUB = 3'd1;
  localparam OP_AND = 3'd2;
  localparam OP_OR = 3'd3;
  localparam OP_XOR = 3'd4;
  localparam OP_SHL = 3'd5;
  localparam OP_SHR = 3'd6;
  localparam OP_LESS = 3'd7;

  wire [ 2:0] op = ctl_q[2:0];
  wire        accumulate = ctl_q[3];
  wire        take_reload = ctl_q[4];
  wire        subtract = (op == OP_SUB) || (op == OP_LESS);

  // shared adder for add, subtract and compare
  wire [16:0] sum = {1'b0, a_q} + {1'b0, b_q ^ {16{subtract}}} + {16'd0, subtract};

  always @(*) begin
    case (op)
      OP_ADD, OP_SUB: result = sum[15:0];
      OP_AND: result = a_q & b_q;
      OP_OR: result = a_q | b_q;
      OP_XOR: result = a_q ^ b_q;
      OP_SHL: result = {a_q[14:0], b_q[15]};
      OP_SHR: result = {b_q[0], a_q[15:1]};
      default: result = {15'd0, !sum[16]};
    endcase
  end

  // next state
  assign acc_d = accumulate ? acc_q + result : acc_q;
  assign a_d   = take_reload ? reload : b_q;
  assign b_d   = a_q;
  assign ctl_d = {ctl_q[12:0], ctl_q[15:13]};

endmodule
