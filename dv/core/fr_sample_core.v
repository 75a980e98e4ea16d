// Stand-in for the team's sample core, which is not in this repository, for the stuck-at coverage
// measurement. It has 64 scan chains of 16 cells, each chain one 16-bit register of two ALU lanes, a
// CRC unit, a counter, a small register file or a trace buffer. Two status cells capture an unscanned
// sensor input, so they hold unknown values after a capture whenever lane 0 enables the sensor.
module fr_sample_core (
    input  wire        clk,
    input  wire        scan_en,
    input  wire [63:0] scan_in,
    output wire [63:0] scan_out,
    input  wire [ 1:0] sensor
);

  localparam CHAINS = 64;
  localparam CHAIN_LEN = 16;
  localparam CELLS = CHAINS * CHAIN_LEN;

  // register map, one register per chain
  localparam REG_A0 = 0;
  localparam REG_B0 = 1;
  localparam REG_CTL0 = 2;
  localparam REG_ACC0 = 3;
  localparam REG_RES0 = 4;
  localparam REG_HIST0 = 5;
  localparam REG_A1 = 8;
  localparam REG_B1 = 9;
  localparam REG_CTL1 = 10;
  localparam REG_ACC1 = 11;
  localparam REG_RES1 = 12;
  localparam REG_HIST1 = 13;
  localparam HIST_DEPTH = 3;
  localparam REG_CRC = 16;
  localparam REG_DATA = 17;
  localparam REG_FIFO = 18;
  localparam FIFO_DEPTH = 6;
  localparam REG_COUNT = 24;
  localparam REG_LIMIT = 25;
  localparam REG_FLAGS = 26;
  localparam REG_EVENTS = 27;
  localparam REG_FILE = 28;
  localparam FILE_DEPTH = 4;
  localparam REG_TRACE = 32;
  localparam TRACE_DEPTH = 32;

  localparam CRC_POLY = 16'h1021;

  wire [CELLS-1:0] state_q;
  reg  [CELLS-1:0] state_d;

  // scan chains
  genvar chain;
  genvar position;
  generate
    for (chain = 0; chain < CHAINS; chain = chain + 1) begin : g_chain
      for (position = 0; position < CHAIN_LEN; position = position + 1) begin : g_cell
        fr_sample_scan_cell u_cell (
            .clk    (clk),
            .scan_en(scan_en),
            .scan_in(position == 0 ? scan_in[chain] : state_q[chain*CHAIN_LEN+position-1]),
            .d      (state_d[chain*CHAIN_LEN+position]),
            .q      (state_q[chain*CHAIN_LEN+position])
        );
      end
      assign scan_out[chain] = state_q[chain*CHAIN_LEN+CHAIN_LEN-1];
    end
  endgenerate

  function [15:0] register_q;
    input integer index;
    begin
      register_q = state_q[index*CHAIN_LEN+:CHAIN_LEN];
    end
  endfunction

  function [15:0] crc_update;
    input [15:0] crc;
    input [15:0] data;
    integer bit_index;
    reg feedback;
    begin
      crc_update = crc;
      for (bit_index = 15; bit_index >= 0; bit_index = bit_index - 1) begin
        feedback   = crc_update[15] ^ data[bit_index];
        crc_update = {crc_update[14:0], 1'b0} ^ (feedback ? CRC_POLY : 16'd0);
      end
    end
  endfunction

  // lanes
  wire [15:0] ctl0_q = register_q(REG_CTL0);
  wire [15:0] ctl1_q = register_q(REG_CTL1);
  wire [15:0] reload0 = register_q(REG_FILE + {30'd0, ctl0_q[9:8]});
  wire [15:0] reload1 = register_q(REG_FILE + {30'd0, ctl1_q[7:6]});
  wire [15:0] result0;
  wire [15:0] result1;
  wire [15:0] a0_d;
  wire [15:0] b0_d;
  wire [15:0] ctl0_d;
  wire [15:0] acc0_d;
  wire [15:0] a1_d;
  wire [15:0] b1_d;
  wire [15:0] ctl1_d;
  wire [15:0] acc1_d;

  fr_sample_lane u_lane0 (
      .a_q   (register_q(REG_A0)),
      .b_q   (register_q(REG_B0)),
      .ctl_q (ctl0_q),
      .acc_q (register_q(REG_ACC0)),
      .reload(reload0),
      .result(result0),
      .a_d   (a0_d),
      .b_d   (b0_d),
      .ctl_d (ctl0_d),
      .acc_d (acc0_d)
  );

  fr_sample_lane u_lane1 (
      .a_q   (register_q(REG_A1)),
      .b_q   (register_q(REG_B1)),
      .ctl_q (ctl1_q),
      .acc_q (register_q(REG_ACC1)),
      .reload(reload1),
      .result(result1),
      .a_d   (a1_d),
      .b_d   (b1_d),
      .ctl_d (ctl1_d),
      .acc_d (acc1_d)
  );

  // counter and flags
  wire    [15:0] count_q = register_q(REG_COUNT);
  wire    [15:0] events_q = register_q(REG_EVENTS);
  wire    [15:0] crc_q = register_q(REG_CRC);
  wire    [15:0] flags_q = register_q(REG_FLAGS);
  wire           count_hit = count_q == register_q(REG_LIMIT);
  wire    [ 1:0] sensor_d = ctl0_q[15] ? sensor : flags_q[5:4];

  integer        index;
  always @(*) begin
    state_d = state_q;

    state_d[REG_A0*CHAIN_LEN+:CHAIN_LEN] = a0_d;
    state_d[REG_B0*CHAIN_LEN+:CHAIN_LEN] = b0_d;
    state_d[REG_CTL0*CHAIN_LEN+:CHAIN_LEN] = ctl0_d;
    state_d[REG_ACC0*CHAIN_LEN+:CHAIN_LEN] = acc0_d;
    state_d[REG_RES0*CHAIN_LEN+:CHAIN_LEN] = result0;
    state_d[REG_A1*CHAIN_LEN+:CHAIN_LEN] = a1_d;
    state_d[REG_B1*CHAIN_LEN+:CHAIN_LEN] = b1_d;
    state_d[REG_CTL1*CHAIN_LEN+:CHAIN_LEN] = ctl1_d;
    state_d[REG_ACC1*CHAIN_LEN+:CHAIN_LEN] = acc1_d;
    state_d[REG_RES1*CHAIN_LEN+:CHAIN_LEN] = result1;

    // result history
    state_d[REG_HIST0*CHAIN_LEN+:CHAIN_LEN] = register_q(REG_RES0);
    state_d[REG_HIST1*CHAIN_LEN+:CHAIN_LEN] = register_q(REG_RES1);
    for (index = 1; index < HIST_DEPTH; index = index + 1) begin
      state_d[(REG_HIST0+index)*CHAIN_LEN+:CHAIN_LEN] = register_q(REG_HIST0 + index - 1);
      state_d[(REG_HIST1+index)*CHAIN_LEN+:CHAIN_LEN] = register_q(REG_HIST1 + index - 1);
    end

    // CRC over the combined results
    state_d[REG_DATA*CHAIN_LEN+:CHAIN_LEN] = register_q(REG_RES0) ^ register_q(REG_RES1);
    state_d[REG_CRC*CHAIN_LEN+:CHAIN_LEN]  = crc_update(crc_q, register_q(REG_DATA));
    state_d[REG_FIFO*CHAIN_LEN+:CHAIN_LEN] = register_q(REG_DATA);
    for (index = 1; index < FIFO_DEPTH; index = index + 1) begin
      state_d[(REG_FIFO+index)*CHAIN_LEN+:CHAIN_LEN] = register_q(REG_FIFO + index - 1);
    end

    // counter, events and flags
    state_d[REG_COUNT*CHAIN_LEN+:CHAIN_LEN] = count_hit ? 16'd0 : count_q + 16'd1;
    state_d[REG_EVENTS*CHAIN_LEN+:CHAIN_LEN] = events_q + {15'd0, count_hit};
    // the low four flags are sticky
    state_d[REG_FLAGS*CHAIN_LEN+:CHAIN_LEN] = {
      flags_q[15:6],
      sensor_d,
      flags_q[3:0] | {crc_q == 16'd0, result1 == 16'd0, result0 == 16'd0, count_hit}
    };

    // register file written by lane 0
    for (index = 0; index < FILE_DEPTH; index = index + 1) begin
      if (ctl0_q[5] && ctl0_q[7:6] == index[1:0]) begin
        state_d[(REG_FILE+index)*CHAIN_LEN+:CHAIN_LEN] = result0;
      end
    end

    // trace buffer
    state_d[REG_TRACE*CHAIN_LEN+:CHAIN_LEN] = {events_q[7:0] ^ count_q[7:0], crc_q[15:8]};
    for (index = 1; index < TRACE_DEPTH; index = index + 1) begin
      state_d[(REG_TRACE+index)*CHAIN_LEN+:CHAIN_LEN] = register_q(REG_TRACE + index - 1);
    end
  end

endmodule
