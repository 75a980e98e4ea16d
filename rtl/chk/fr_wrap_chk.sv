// Bound checks for the core wrapper and for the wrapper modes at the top

module fr_wrap_chk #(
    parameter int NUM_IN = 64,
    parameter int NUM_OUT = 64,
    parameter logic [NUM_IN-1:0] SAFE_IN = '0,
    parameter logic [NUM_OUT-1:0] SAFE_OUT = '0
) (
    input logic clk,
    input logic shift,
    input logic capture,
    input logic [1:0] mode,
    input logic [63:0] si,
    input logic [63:0] so,
    input logic [NUM_IN-1:0] fabric_in,
    input logic [NUM_IN-1:0] core_in,
    input logic [NUM_OUT-1:0] core_out,
    input logic [NUM_OUT-1:0] fabric_out,
    input logic [NUM_IN+NUM_OUT-1:0] cell_q
);

  `include "fr_pkt.vh"

  localparam int CELLS = NUM_IN + NUM_OUT;

  initial begin
    a_size_in : assert (NUM_IN >= 1 && NUM_IN <= FR_WRAP_MAX_PORTS);
    a_size_out : assert (NUM_OUT >= 1 && NUM_OUT <= FR_WRAP_MAX_PORTS);
  end

  // The wrapper has no reset, so its checks hold from the first edge. Only the
  // cell update needs one edge of history, and an edge at time zero does not
  // count, because it comes from initial values settling and the cells need not
  // see it.
  logic seen_q;

  initial seen_q = 1'b0;

  always @(posedge clk) begin
    if ($time != 0) seen_q <= 1'b1;
  end

  // cell values split by side
  wire [ NUM_IN-1:0] in_cells = cell_q[NUM_IN-1:0];
  wire [NUM_OUT-1:0] out_cells = cell_q[CELLS-1:NUM_IN];

  // functional paths per mode
  a_core_in_functional :
  assert property (@(posedge clk) mode == FR_MODE_FUNCTIONAL |-> core_in == fabric_in);

  a_core_in_inward :
  assert property (@(posedge clk) mode == FR_MODE_INWARD |-> core_in == in_cells);

  a_core_in_safe :
  assert property (@(posedge clk)
      mode == FR_MODE_OUTWARD || mode == FR_MODE_SAFE |-> core_in == SAFE_IN);

  a_fabric_out_functional :
  assert property (@(posedge clk) mode == FR_MODE_FUNCTIONAL |-> fabric_out == core_out);

  a_fabric_out_outward :
  assert property (@(posedge clk) mode == FR_MODE_OUTWARD |-> fabric_out == out_cells);

  a_fabric_out_safe :
  assert property (@(posedge clk)
      mode == FR_MODE_INWARD || mode == FR_MODE_SAFE |-> fabric_out == SAFE_OUT);

  // segment order: cell k takes cell k - 64, or si[k] at depth 0
  logic [CELLS-1:0] cell_prev;
  logic [CELLS-1:0] cell_func;
  logic [CELLS-1:0] cell_next;
  logic [CELLS-1:0] next_q;
  logic [63:0] so_expect;

  always_comb begin
    for (int k = 0; k < CELLS; k++) begin
      cell_prev[k] = (k < 64) ? si[k] : cell_q[k-64];
      cell_func[k] = (k < NUM_IN) ? fabric_in[k] : core_out[k-NUM_IN];
      if (shift) cell_next[k] = cell_prev[k];
      else if (capture && (k < NUM_IN ? mode == FR_MODE_OUTWARD : mode == FR_MODE_INWARD))
        cell_next[k] = cell_func[k];
      else cell_next[k] = cell_q[k];
    end
    for (int c = 0; c < 64; c++) begin
      so_expect[c] = si[c];
      for (int k = c; k < CELLS; k += 64) so_expect[c] = cell_q[k];
    end
  end

  always_ff @(posedge clk) next_q <= cell_next;

  a_cell_update :
  assert property (@(posedge clk) seen_q |-> cell_q == next_q);

  a_segment_out :
  assert property (@(posedge clk) so == so_expect);

  // captures of both test modes
  cov_wrap_capture_inward :
  cover property (@(posedge clk) capture && !shift && mode == FR_MODE_INWARD);

  cov_wrap_capture_outward :
  cover property (@(posedge clk) capture && !shift && mode == FR_MODE_OUTWARD);

endmodule

// Wrapper modes and per-core scan enables at the top: a CONFIG reaches the
// ring only while no capture is armed or running, and no mode or scan-enable
// gate changes inside a capture. It lives here with the wrapper checks, so its
// name does not match the file.
/* verilator lint_off DECLFILENAME */
module fr_wrap_mode_chk #(
    parameter int NUM_NODES = 16
) (
    input logic clk,
    input logic clk_rst_n,
    input logic cap_busy,
    input logic hold_armed,
    input logic config_waiting,
    input logic scan_en,
    input logic head_valid,
    input logic head_sop,
    input logic [3:0] head_opcode,
    input logic [NUM_NODES-1:0] core_se,
    input logic [2*NUM_NODES-1:0] core_mode
);

  `include "fr_pkt.vh"

  logic armed;

  initial armed = 1'b0;

  always @(posedge clk) begin
    if (!clk_rst_n && $time != 0) armed <= 1'b1;
  end

  wire checking = clk_rst_n && armed;
  wire config_header = head_valid && head_sop && (head_opcode == FR_OP_CONFIG);

  a_config_capture_idle :
  assert property (@(posedge clk) disable iff (!checking)
      config_header |-> !cap_busy && !hold_armed);

  a_mode_stable_in_capture :
  assert property (@(posedge clk) disable iff (!checking) cap_busy |-> $stable(core_mode));

  // values at the previous edge
  logic scan_en_last_q;
  logic [NUM_NODES-1:0] core_se_last_q;

  always @(posedge clk) begin
    scan_en_last_q <= scan_en;
    core_se_last_q <= core_se;
  end

  a_se_gate_stable_in_capture :
  assert property (@(posedge clk) disable iff (!checking)
      cap_busy && (scan_en == scan_en_last_q) |-> core_se == core_se_last_q);

  cov_config_waits_capture :
  cover property (@(posedge clk) disable iff (!checking) config_waiting);

  a_reset_functional :
  assert property (@(posedge clk) disable iff (!armed)
      !clk_rst_n |-> core_mode == '0 && core_se == '0);

endmodule

bind fr_wrap fr_wrap_chk #(
    .NUM_IN  (NUM_IN),
    .NUM_OUT (NUM_OUT),
    .SAFE_IN (SAFE_IN),
    .SAFE_OUT(SAFE_OUT)
) u_chk (.*);

bind fr_top fr_wrap_mode_chk #(
    .NUM_NODES(NUM_NODES)
) u_mode_chk (
    .clk           (clk),
    .clk_rst_n     (clk_rst_n),
    .cap_busy      (cap_busy),
    .hold_armed    (u_host.hold_armed_q),
    .config_waiting(u_host.cfg_decide && u_host.cfg_good && u_host.hold_armed_q),
    .scan_en       (scan_en),
    .head_valid    (ring_valid[0]),
    .head_sop      (ring_sop[0]),
    .head_opcode   (ring_data[FR_HDR_OP_LSB+:FR_HDR_OP_W]),
    .core_se       (core_se),
    .core_mode     (core_mode)
);
