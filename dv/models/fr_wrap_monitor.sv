// Wrapper port monitor: safe values and functional paths in every cycle, mode changes
module fr_wrap_monitor #(
    parameter               NUM_IN   = 64,
    parameter               NUM_OUT  = 64,
    parameter [ NUM_IN-1:0] SAFE_IN  = {NUM_IN{1'b0}},
    parameter [NUM_OUT-1:0] SAFE_OUT = {NUM_OUT{1'b0}}
) (
    input wire                  clk,
    input wire                  rst_n,
    input integer               cycle,
    input wire                  scan_en,
    input wire                  se,
    input wire    [        1:0] mode,
    input wire    [ NUM_IN-1:0] fabric_in,
    input wire    [ NUM_IN-1:0] core_in,
    input wire    [NUM_OUT-1:0] core_out,
    input wire    [NUM_OUT-1:0] fabric_out
);

  localparam FUNCTIONAL = 2'd0;
  localparam INWARD = 2'd1;
  localparam OUTWARD = 2'd2;
  localparam SAFE = 2'd3;

  // error kinds, one bit each in first_error_kind
  localparam SAFE_OUT_ERROR = 0;
  localparam SAFE_IN_ERROR = 1;
  localparam THROUGH_ERROR = 2;
  localparam MODE_X_ERROR = 3;
  localparam RESET_ERROR = 4;
  localparam SE_ERROR = 5;

  // counters read by the tests; each sample is the cycle that ends at the clock edge
  integer mode_cycles[0:3];
  integer safe_out_errors = 0;
  integer safe_in_errors = 0;
  integer through_errors = 0;
  integer other_errors = 0;
  integer first_error_cycle = -1;
  reg [5:0] first_error_kind = 6'd0;
  integer mode_changes = 0;
  integer mode_changes_in_capture = 0;
  integer mode_change_cycle = -1;
  integer se_change_cycle = -1;
  reg [1:0] mode_q = FUNCTIONAL;
  reg se_q = 1'b0;
  reg armed = 1'b0;

  initial for (int m = 0; m < 4; m++) mode_cycles[m] = 0;

  always @(posedge clk) begin : sample
    reg [5:0] kind;
    kind = 6'd0;
    if (!rst_n) armed <= 1'b1;
    if (armed) begin
      if (^mode === 1'bx) kind[MODE_X_ERROR] = 1'b1;
      else begin
        mode_cycles[mode] <= mode_cycles[mode] + 1;
        if ((mode == INWARD || mode == SAFE) && fabric_out !== SAFE_OUT)
          kind[SAFE_OUT_ERROR] = 1'b1;
        if ((mode == OUTWARD || mode == SAFE) && core_in !== SAFE_IN) kind[SAFE_IN_ERROR] = 1'b1;
        if (mode == FUNCTIONAL && (core_in !== fabric_in || fabric_out !== core_out))
          kind[THROUGH_ERROR] = 1'b1;
        if (mode != mode_q) begin
          mode_changes <= mode_changes + 1;
          mode_change_cycle <= cycle;
          if (!scan_en) mode_changes_in_capture <= mode_changes_in_capture + 1;
        end
        mode_q <= mode;
      end
      if (!rst_n && (mode !== FUNCTIONAL || se !== 1'b0)) kind[RESET_ERROR] = 1'b1;
      if (se === 1'b1 && scan_en !== 1'b1) kind[SE_ERROR] = 1'b1;
      if (se !== se_q) se_change_cycle <= cycle;
      se_q <= se;

      if (kind[SAFE_OUT_ERROR]) safe_out_errors <= safe_out_errors + 1;
      if (kind[SAFE_IN_ERROR]) safe_in_errors <= safe_in_errors + 1;
      if (kind[THROUGH_ERROR]) through_errors <= through_errors + 1;
      if (kind[MODE_X_ERROR] || kind[RESET_ERROR] || kind[SE_ERROR])
        other_errors <= other_errors + 1;
      if (kind != 6'd0 && first_error_cycle < 0) begin
        first_error_cycle <= cycle;
        first_error_kind  <= kind;
      end
    end
  end

endmodule
