// Core-boundary wrapper, placed by the integrator around one core's functional
// ports. Its cells sit in 64 segments in front of the core's chains, cell k in
// segment k mod 64 at depth k div 64, inputs first, and they shift and capture
// with the core's own chains. The mode from the node picks what drives the core
// inputs and the fabric outputs and which cells capture.
module fr_wrap (
    clk,
    shift,
    capture,
    mode,
    si,
    so,
    fabric_in,
    core_in,
    core_out,
    fabric_out
);

  `include "fr_pkt.vh"

  parameter NUM_IN = 64;
  parameter NUM_OUT = 64;
  parameter [NUM_IN-1:0] SAFE_IN = {NUM_IN{1'b0}};
  parameter [NUM_OUT-1:0] SAFE_OUT = {NUM_OUT{1'b0}};

  localparam CELLS = NUM_IN + NUM_OUT;
  localparam SEGMENTS = FR_CHAINS;

  input wire clk;
  input wire shift;
  input wire capture;
  input wire [1:0] mode;

  // wrapper segments
  input wire [SEGMENTS-1:0] si;
  output wire [SEGMENTS-1:0] so;

  // functional ports
  input wire [NUM_IN-1:0] fabric_in;
  output wire [NUM_IN-1:0] core_in;
  input wire [NUM_OUT-1:0] core_out;
  output wire [NUM_OUT-1:0] fabric_out;

  // mode decode, shared by every cell
  wire mode_functional = mode == FR_MODE_FUNCTIONAL;
  wire mode_inward = mode == FR_MODE_INWARD;
  wire mode_outward = mode == FR_MODE_OUTWARD;
  wire in_capture = !shift & capture & mode_outward;
  wire out_capture = !shift & capture & mode_inward;
  wire in_hold = !shift & !in_capture;
  wire out_hold = !shift & !out_capture;
  wire in_safe = !mode_functional & !mode_inward;
  wire out_safe = !mode_functional & !mode_outward;

  // cell flops in wrapper cell order, and the scan input of each
  wire [CELLS-1:0] cell_q;
  wire [CELLS-1:0] cell_si;

  genvar k;
  genvar c;

  generate
    for (k = 0; k < CELLS; k = k + 1) begin : g_cell
      if (k < SEGMENTS) begin : g_first
        assign cell_si[k] = si[k];
      end else begin : g_deeper
        assign cell_si[k] = cell_q[k-SEGMENTS];
      end

      if (k < NUM_IN) begin : g_in
        fr_wrap_cell #(
            .SAFE(SAFE_IN[k])
        ) u_cell (
            .clk       (clk),
            .load_scan (shift),
            .load_func (in_capture),
            .hold      (in_hold),
            .pass      (mode_functional),
            .drive     (mode_inward),
            .force_safe(in_safe),
            .scan_in   (cell_si[k]),
            .func_in   (fabric_in[k]),
            .scan_out  (cell_q[k]),
            .func_out  (core_in[k])
        );
      end else begin : g_out
        fr_wrap_cell #(
            .SAFE(SAFE_OUT[k-NUM_IN])
        ) u_cell (
            .clk       (clk),
            .load_scan (shift),
            .load_func (out_capture),
            .hold      (out_hold),
            .pass      (mode_functional),
            .drive     (mode_outward),
            .force_safe(out_safe),
            .scan_in   (cell_si[k]),
            .func_in   (core_out[k-NUM_IN]),
            .scan_out  (cell_q[k]),
            .func_out  (fabric_out[k-NUM_IN])
        );
      end
    end

    // segment outputs, from the deepest cell or straight through
    for (c = 0; c < SEGMENTS; c = c + 1) begin : g_segment
      if (c < CELLS) begin : g_cells
        assign so[c] = cell_q[c+SEGMENTS*((CELLS-1-c)/SEGMENTS)];
      end else begin : g_wire
        assign so[c] = si[c];
      end
    end
  endgenerate

endmodule
