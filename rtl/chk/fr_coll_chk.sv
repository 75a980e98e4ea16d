// Assertions of the memory collar
module fr_coll_chk #(
    parameter ROWS = 256,
    parameter ROW_BITS = 8,
    parameter COL_BITS = 2,
    parameter WIDTH = 64,
    parameter PCOL_BITS = 7,
    parameter STEP = 0,
    parameter REP_LEN = 34
) (
    input wire clk,
    input wire rst_n,
    input wire ram_en,
    input wire [ROW_BITS:0] ram_row,
    input wire [ROW_BITS-1:0] row,
    input wire mb_test,
    input wire [3:0] mb_step,
    input wire [10:0] mb_cmd_row,
    input wire [3:0] mb_cmd_col,
    input wire [12:0] fn_addr,
    input wire rc_shift,
    input wire [REP_LEN-1:0] rep_q,
    input wire c0_valid,
    input wire [PCOL_BITS-1:0] c0,
    input wire c1_valid,
    input wire [PCOL_BITS-1:0] c1,
    input wire [WIDTH+1:1] skip_keep,
    input wire [WIDTH+1:1] skip_step1,
    input wire [WIDTH+1:1] skip_step2
);

  // Checks start once a clock edge has been seen in reset, because the state
  // before it is random. Edges at time zero do not count. They come from
  // initial values settling, and a reset net that starts low leaves the flops
  // behind it unreset until a real clock edge.
  logic reset_seen_q;
  initial reset_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && $time != 0) reset_seen_q <= 1'b1;
  end
  wire checking = rst_n && reset_seen_q;

  `include "fr_build.vh"

  localparam R0_VALID = 2 + 2 * PCOL_BITS;

  // no access outside this memory
  a_test_inside :
  assert property (@(posedge clk) disable iff (!checking)
      ram_en && mb_test |->
      int'(mb_step) == STEP && int'(mb_cmd_row) < ROWS && int'(mb_cmd_col) < (1 << COL_BITS));
  a_fn_inside :
  assert property (@(posedge clk) disable iff (!checking)
      ram_en && !mb_test |-> int'(fn_addr) < (ROWS << COL_BITS));
  a_phys_row :
  assert property (@(posedge clk) disable iff (!checking) ram_en |-> int'(ram_row) <= ROWS + 1);

  // the one-hot column selects need c0 < c1, and c1 only with c0
  a_skip_order :
  assert property (@(posedge clk) disable iff (!checking)
      ram_en && !rc_shift |-> !c1_valid || (c0_valid && c0 < c1));

  // repair register moves only when the chain shifts
  a_rep_stable :
  assert property (@(posedge clk) disable iff (!checking) !rc_shift |=> $stable(rep_q));

  // the column decode flags lag the repair register by one cycle
  a_no_access_after_shift :
  assert property (@(posedge clk) disable iff (!checking) rc_shift |=> !ram_en);

  // column selects against the shift rule of the specification, for every
  // allowed register content
  logic [WIDTH+1:1] keep_exp;
  logic [WIDTH+1:1] step2_exp;
  wire skip_allowed = int'(c0) < WIDTH + 2 && (!c1_valid || (c0_valid && c0 < c1 && int'(c1) < WIDTH + 2));

  always_comb begin
    for (int k = 1; k <= WIDTH + 1; k++) begin
      keep_exp[k]  = !c0_valid || (k <= int'(c0));
      step2_exp[k] = c1_valid && (k >= int'(c1));
    end
  end

  a_skip_decode :
  assert property (@(posedge clk) disable iff (!checking)
      ram_en && skip_allowed && !$past(rc_shift) |->
      skip_keep == keep_exp && skip_step2 == step2_exp && skip_step1 == ~(keep_exp | step2_exp));

  // BIRA never leaves both entries on one row, but a chain loaded by hand can.
  // Entry 1 must then win.
  generate
    if (FR_HAS_ROW_REPAIR != 0) begin : g_cam
      wire r0_valid = rep_q[R0_VALID];
      wire [ROW_BITS-1:0] r0 = rep_q[R0_VALID+1+:ROW_BITS];
      wire r1_valid = rep_q[R0_VALID+1+ROW_BITS];
      wire [ROW_BITS-1:0] r1 = rep_q[R0_VALID+2+ROW_BITS+:ROW_BITS];

      a_cam_entry1_wins :
      assert property (@(posedge clk) disable iff (!checking)
          ram_en && r0_valid && r1_valid && r0 == row && r1 == row |-> int'(ram_row) == ROWS + 1);
      a_cam_entry0 :
      assert property (@(posedge clk) disable iff (!checking)
          ram_en && r0_valid && r0 == row && !(r1_valid && r1 == row) |-> int'(ram_row) == ROWS);
    end else begin : g_no_cam
      a_row_direct :
      assert property (@(posedge clk) disable iff (!checking) ram_en |-> ram_row == {1'b0, row});
    end
  endgenerate

endmodule

bind fr_coll fr_coll_chk #(
    .ROWS     (ROWS),
    .ROW_BITS (ROW_BITS),
    .COL_BITS (COL_BITS),
    .WIDTH    (WIDTH),
    .PCOL_BITS(PCOL_BITS),
    .STEP     (STEP),
    .REP_LEN  (REP_LEN)
) u_chk (.*);
