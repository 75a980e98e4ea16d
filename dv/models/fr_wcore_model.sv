// Wrapped-core stand-in: the chains of fr_core_model with functional inputs and outputs, and a clock
// that also runs the core's function
module fr_wcore_model #(
    parameter CHAIN_LEN  = 16,
    parameter CORE_INDEX = 0,
    parameter NUM_IN     = 64,
    parameter NUM_OUT    = 64
) (
    input  wire               clk,
    input  wire               shift,
    input  wire               se,
    // functional clock enable: a capture pulse of the core's domain or a free-running clock
    input  wire               capture,
    input  wire [       63:0] si,
    output wire [       63:0] so,
    input  wire [ NUM_IN-1:0] core_in,
    output wire [NUM_OUT-1:0] core_out
);

  localparam CHAINS = 64;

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
  reg [CHAIN_LEN-1:0] next_cells[0:CHAINS-1];

  // flat view for the tests, chain c at bits c * CHAIN_LEN up
  wire [CHAINS*CHAIN_LEN-1:0] contents;

  // counters read by the tests
  integer shift_count = 0;
  integer capture_count = 0;
  integer scan_clock_count = 0;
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

  // output 64g + c reads chain c and two chains further on, at positions set by g
  genvar j;
  generate
    for (j = 0; j < NUM_OUT; j = j + 1) begin : g_out
      localparam G = j / CHAINS;
      localparam C = j % CHAINS;
      assign core_out[j] = cells[C][(5*G+1)%CHAIN_LEN]
          ^ (cells[(C+7)%CHAINS][(5*G+8)%CHAIN_LEN] & cells[(C+29)%CHAINS][(5*G+13)%CHAIN_LEN]);
    end
  endgenerate

  function automatic bit capture_constant(input integer chain, input integer position);
    capture_constant = ((CORE_INDEX * 13 + chain * 7 + position * 3) % 5) < 2;
  endfunction

  function automatic bit captured(input integer chain, input integer position);
    bit term;
    term = cells[(chain+5)%CHAINS][(position+3)%CHAIN_LEN] & cells[(chain+17)%CHAINS][position];
    if (stuck && chain == stuck_chain && position == stuck_position) term = stuck_value;
    captured = cells[chain][position] ^ cells[(chain+1)%CHAINS][(position+1)%CHAIN_LEN] ^ term
        ^ capture_constant(chain, position);
  endfunction

  always @(posedge clk) begin
    cycle <= cycle + 1;

    // A clock edge with the scan enable high loads scan data, as a mux-D scan flop does, so a core
    // clocked during another core's shifts is counted and scrambled.
    if (shift || (capture && se)) begin
      for (int chain = 0; chain < CHAINS; chain++) begin
        for (int position = CHAIN_LEN - 1; position > 0; position--)
        cells[chain][position] <= cells[chain][position-1];
        cells[chain][0] <= si[chain];
      end
      if (shift) begin
        shift_count <= shift_count + 1;
        last_shift  <= cycle;
        if (cycle - last_shift < 4) begin
          spacing_errors <= spacing_errors + 1;
          if (spacing_errors == 0) first_violation <= $realtime;
          $display("%t fr_wcore_model %0d: shifts %0d cycles apart", $realtime, CORE_INDEX,
                   cycle - last_shift);
        end
        if (cycle - last_shift < shift_gap) shift_gap <= cycle - last_shift;
        if (capture || cycle - last_capture < 4) collision_errors <= collision_errors + 1;
        if (cycle - last_capture < capture_gap) capture_gap <= cycle - last_capture;
      end else begin
        scan_clock_count <= scan_clock_count + 1;
      end
    end else if (capture) begin
      // function, then input 64g + c into chain c at a position set by g
      for (int chain = 0; chain < CHAINS; chain++)
      for (int position = 0; position < CHAIN_LEN; position++)
      next_cells[chain][position] = captured(chain, position);
      for (int input_index = 0; input_index < NUM_IN; input_index++)
      next_cells[input_index%CHAINS][(3*(input_index/CHAINS)+4)%CHAIN_LEN] ^= core_in[input_index];
      if (defect)
        next_cells[defect_chain][defect_position] = !next_cells[defect_chain][defect_position];
      for (int chain = 0; chain < CHAINS; chain++) cells[chain] <= next_cells[chain];
      capture_count <= capture_count + 1;
      last_capture  <= cycle;
    end
  end

endmodule
