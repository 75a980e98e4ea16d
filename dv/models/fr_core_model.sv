// Core stand-in: 64 scan chains, a fixed capture function and two X-source cells
module fr_core_model #(
    parameter CHAIN_LEN  = 16,
    parameter CORE_INDEX = 0
) (
    input  wire        clk,
    input  wire        shift,
    input  wire [63:0] si,
    output wire [63:0] so,
    input  wire        capture
);

  localparam CHAINS = 64;
  localparam X_CHAIN_A = (CORE_INDEX * 5 + 9) % CHAINS;
  localparam X_CELL_A = (CORE_INDEX * 3 + 2) % CHAIN_LEN;
  localparam X_CHAIN_B = (CORE_INDEX * 5 + 41) % CHAINS;
  localparam X_CELL_B = (CORE_INDEX * 3 + 7) % CHAIN_LEN;

  // planted defect, set by the tests: the cell captures the inverse of its good value
  reg defect = 1'b0;
  reg [5:0] defect_chain = 6'd0;
  reg [7:0] defect_position = 8'd0;

  // planted capture-function fault, set by the tests: the AND term of one cell is stuck at stuck_value
  reg stuck = 1'b0;
  reg [5:0] stuck_chain = 6'd0;
  reg [7:0] stuck_position = 8'd0;
  reg stuck_value = 1'b0;

  reg [CHAIN_LEN-1:0] cells[0:CHAINS-1];

  // flat view for the tests, chain c at bits c * CHAIN_LEN up
  wire [CHAINS*CHAIN_LEN-1:0] contents;

  // counters read by the tests
  integer shift_count = 0;
  integer capture_count = 0;
  integer spacing_errors = 0;
  integer collision_errors = 0;
  integer cycle = 0;
  integer last_shift = -100;
  integer last_capture = -100;
  integer capture_gap = 1000;
  integer shift_gap = 1000;
  realtime first_violation = 0;

  genvar c;
  generate
    for (c = 0; c < CHAINS; c = c + 1) begin : g_chain
      assign so[c] = cells[c][CHAIN_LEN-1];
      assign contents[c*CHAIN_LEN+:CHAIN_LEN] = cells[c];
    end
  endgenerate

  function automatic bit capture_constant(input integer chain, input integer position);
    capture_constant = ((CORE_INDEX * 13 + chain * 7 + position * 3) % 5) < 2;
  endfunction

  // capture function, mirrored by the transaction model; evaluated only at a capture, since a
  // combinational copy of all 1,024 cells costs more simulation time than the whole design
  function automatic bit captured(input integer chain, input integer position);
    bit term;
    term = cells[(chain+5)%CHAINS][(position+3)%CHAIN_LEN] & cells[(chain+17)%CHAINS][position];
    if (stuck && chain == stuck_chain && position == stuck_position) term = stuck_value;
    captured = cells[chain][position] ^ cells[(chain+1)%CHAINS][(position+1)%CHAIN_LEN] ^ term
        ^ capture_constant(chain, position);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (shift) begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        for (int position = CHAIN_LEN - 1; position > 0; position--) cells[chain][position] <= cells[chain][position-1];
        cells[chain][0] <= si[chain];
      end
      shift_count <= shift_count + 1;
      last_shift <= cycle;
      if (cycle - last_shift < 4) begin
        spacing_errors <= spacing_errors + 1;
        if (spacing_errors == 0) first_violation <= $realtime;
        $display("%t fr_core_model %0d: shifts %0d cycles apart", $realtime, CORE_INDEX, cycle - last_shift);
      end
      if (cycle - last_shift < shift_gap) shift_gap <= cycle - last_shift;
      // scan out must have been stable for 3 cycles, so no capture just before a shift
      if (capture || cycle - last_capture < 4) collision_errors <= collision_errors + 1;
      if (cycle - last_capture < capture_gap) capture_gap <= cycle - last_capture;
    end else if (capture) begin
      for (int chain = 0; chain < CHAINS; chain++)
      for (int position = 0; position < CHAIN_LEN; position++)
      cells[chain][position] <= captured(chain, position);
      if (defect) cells[defect_chain][defect_position] <= !captured(defect_chain, defect_position);
      // X sources take a value nobody can predict
      cells[X_CHAIN_A][X_CELL_A] <= 1'($urandom);
      cells[X_CHAIN_B][X_CELL_B] <= 1'($urandom);
      capture_count <= capture_count + 1;
      last_capture <= cycle;
    end
  end

endmodule
