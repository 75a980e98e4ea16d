// One wrapper and the reference for it. The cells have no reset, so the first
// step starts from any cell values, and every later step is checked against
// the cell values of the step before.
module fr_wrap_ref #(
    parameter NUM_IN = 3,
    parameter NUM_OUT = 2,
    parameter [NUM_IN-1:0] SAFE_IN = 0,
    parameter [NUM_OUT-1:0] SAFE_OUT = 0
) (
    input wire               clk,
    input wire               shift,
    input wire               capture,
    input wire [        1:0] mode,
    input wire [       63:0] si,
    input wire [ NUM_IN-1:0] fabric_in,
    input wire [NUM_OUT-1:0] core_out
);

  localparam CELLS = NUM_IN + NUM_OUT;

  wire [NUM_IN-1:0] core_in;
  wire [NUM_OUT-1:0] fabric_out;
  wire [63:0] so;

  fr_wrap #(
      .NUM_IN  (NUM_IN),
      .NUM_OUT (NUM_OUT),
      .SAFE_IN (SAFE_IN),
      .SAFE_OUT(SAFE_OUT)
  ) u_dut (
      .clk       (clk),
      .shift     (shift),
      .capture   (capture),
      .mode      (mode),
      .si        (si),
      .so        (so),
      .fabric_in (fabric_in),
      .core_in   (core_in),
      .core_out  (core_out),
      .fabric_out(fabric_out)
  );

  wire [CELLS-1:0] cells = u_dut.cell_q;

  // mode table
  wire functional = mode == 2'd0;
  wire inward = mode == 2'd1;
  wire outward = mode == 2'd2;
  wire safe = mode == 2'd3;

  always @* begin
    if (functional) assert (core_in == fabric_in);
    if (inward) assert (core_in == cells[NUM_IN-1:0]);
    if (outward || safe) assert (core_in == SAFE_IN);

    if (functional) assert (fabric_out == core_out);
    if (outward) assert (fabric_out == cells[CELLS-1:NUM_IN]);
    if (inward || safe) assert (fabric_out == SAFE_OUT);
  end

  // cell updates, one reference flop per cell
  reg past = 1'b0;

  always @(posedge clk) past <= 1'b1;

  genvar k;
  genvar c;

  generate
    for (k = 0; k < CELLS; k = k + 1) begin : g_cell
      localparam SEGMENT = k % 64;
      localparam DEPTH = k / 64;
      localparam INPUT = k < NUM_IN;

      wire scan_source;
      wire func_source;

      if (DEPTH == 0) begin : g_top
        assign scan_source = si[SEGMENT];
      end else begin : g_chain
        assign scan_source = cells[(DEPTH-1)*64+SEGMENT];
      end

      if (INPUT) begin : g_in
        assign func_source = fabric_in[k];
      end else begin : g_out
        assign func_source = core_out[k-NUM_IN];
      end

      wire captures = INPUT ? outward : inward;

      reg  shifted_q;
      reg  captured_q;
      reg  held_q;
      reg  scan_q;
      reg  func_q;
      reg  cell_last_q;

      always @(posedge clk) begin
        shifted_q <= shift;
        captured_q <= !shift && capture && captures;
        held_q <= !shift && !(capture && captures);
        scan_q <= scan_source;
        func_q <= func_source;
        cell_last_q <= cells[k];
      end

      always @* begin
        if (past && shifted_q) assert (cells[k] == scan_q);
        if (past && captured_q) assert (cells[k] == func_q);
        if (past && held_q) assert (cells[k] == cell_last_q);
      end
    end

    // segment outputs from the deepest cell, or si where a segment is empty
    for (c = 0; c < 64; c = c + 1) begin : g_segment
      if (c < CELLS) begin : g_cells
        localparam LENGTH = (CELLS - c + 63) / 64;

        always @* assert (so[c] == cells[c+64*(LENGTH-1)]);
      end else begin : g_wire
        always @* assert (so[c] == si[c]);
      end
    end
  endgenerate

endmodule
