// Chain compactor of one node.
//
// Each scan output is ANDed with its chain mask bit and the 64 results are
// XORed down to 8 and then folded to the configured 1, 2, 4 or 8 outputs.
// In compare mode the held response of a slot is checked against the
// expected and mask fields that arrive D slots later in the same node.
module fr_cmpt (
    clk,
    mask_load,
    mask_data,
    mask_all,
    mask_none,
    chain_out,
    outs_code,
    response,
    cmp_slot,
    cmp_stim_width,
    cmp_response,
    cmp_fail
);

  `include "fr_pkt.vh"
  `include "fr_build.vh"

  localparam HALF = FR_CHAINS / 2;

  // A compare slot holds I + 2 x O <= 16 bits with I >= 1, so it has at most
  // 4 outputs and at most 14 stimulus bits.
  localparam COMPARE_OUTS = 4;
  localparam STIM_W = 4;

  input wire clk;

  // chain mask load, one enable per 32-chain half
  input wire [1:0] mask_load;
  input wire [HALF-1:0] mask_data;
  input wire mask_all;
  input wire mask_none;

  input wire [FR_CHAINS-1:0] chain_out;
  input wire [FR_CFG_O_W-1:0] outs_code;
  output wire [FR_CMPT_OUTS-1:0] response;

  // compare of a held response against one slot
  input wire [FR_MAX_SLOT_W-1:0] cmp_slot;
  input wire [STIM_W-1:0] cmp_stim_width;
  input wire [COMPARE_OUTS-1:0] cmp_response;
  output wire cmp_fail;

  reg [HALF-1:0] mask_low_q;
  reg [HALF-1:0] mask_high_q;
  wire mask_low_clk;
  wire mask_high_clk;
  wire [FR_CHAINS-1:0] observed;
  reg [FR_CMPT_OUTS-1:0] group_x;
  wire [3:0] fold4;
  wire [1:0] fold2;
  wire fold1;
  integer c;

  // chain masks
  fr_cg u_mask_low_cg (
      .clk        (clk),
      .enable     (mask_load[0]),
      .test_enable(1'b0),
      .gclk       (mask_low_clk)
  );

  fr_cg u_mask_high_cg (
      .clk        (clk),
      .enable     (mask_load[1]),
      .test_enable(1'b0),
      .gclk       (mask_high_clk)
  );

  // The masks need no reset because mask_all hides them until the first good
  // MASK has loaded both halves.
  always @(posedge mask_low_clk) begin
    mask_low_q <= mask_data;
  end

  always @(posedge mask_high_clk) begin
    mask_high_q <= mask_data;
  end

  assign observed = chain_out & ({mask_high_q, mask_low_q} | {FR_CHAINS{mask_all}});

  // chain c goes to group c mod 8
  always @(*) begin
    group_x = {FR_CMPT_OUTS{1'b0}};
    for (c = 0; c < FR_CHAINS; c = c + 1) begin
      group_x[c%FR_CMPT_OUTS] = group_x[c%FR_CMPT_OUTS] ^ observed[c];
    end
  end

  // fold to O outputs
  assign fold4 = group_x[3:0] ^ group_x[7:4];
  assign fold2 = fold4[1:0] ^ fold4[3:2];
  assign fold1 = fold2[0] ^ fold2[1];

  // a failed MASK masks every chain
  assign response = {FR_CMPT_OUTS{!mask_none}} & (
      (outs_code == 2'd0) ? {7'd0, fold1} :
      (outs_code == 2'd1) ? {6'd0, fold2} :
      (outs_code == 2'd2) ? {4'd0, fold4} : group_x);

  generate
    if (FR_HAS_COMPARE) begin : g_compare
      wire [2*COMPARE_OUTS-1:0] fields;
      wire [FR_MAX_SLOT_W-2*COMPARE_OUTS-1:0] unused_fields;
      wire [COMPARE_OUTS-1:0] expected;
      reg [COMPARE_OUTS-1:0] care;

      // expected bits follow the stimulus, mask bits follow the expected
      assign {unused_fields, fields} = cmp_slot >> cmp_stim_width;
      assign expected = fields[COMPARE_OUTS-1:0];

      always @(*) begin
        case (outs_code)
          2'd0: care = {3'd0, fields[1]};
          2'd1: care = {2'd0, fields[3:2]};
          default: care = fields[7:4];
        endcase
      end

      assign cmp_fail = |((cmp_response ^ expected) & care);
    end else begin : g_no_compare
      wire unused_compare = ^{cmp_slot, cmp_stim_width, cmp_response};
      assign cmp_fail = 1'b0;
    end
  endgenerate

endmodule
