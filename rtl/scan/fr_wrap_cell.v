// Core wrapper cell: one scan flop and the mode mux of its functional path
module fr_wrap_cell (
    clk,
    load_scan,
    load_func,
    hold,
    pass,
    drive,
    force_safe,
    scan_in,
    func_in,
    scan_out,
    func_out
);

  parameter SAFE = 1'b0;

  input wire clk;

  // one-hot flop selects and functional path selects, decoded once per wrapper
  input wire load_scan;
  input wire load_func;
  input wire hold;
  input wire pass;
  input wire drive;
  input wire force_safe;

  input wire scan_in;
  input wire func_in;
  output wire scan_out;
  output wire func_out;

  // The cell is a scan cell of the core and has no reset, like the core's own
  // chain cells. The selects are one-hot, so each mux is a single AND-OR gate.
  reg cell_q;

  always @(posedge clk) begin
    cell_q <= (load_scan & scan_in) | (load_func & func_in) | (hold & cell_q);
  end

  assign scan_out = cell_q;
  assign func_out = (pass & func_in) | (drive & cell_q) | (force_safe & SAFE);

endmodule
