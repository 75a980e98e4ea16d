// Memory collar. In test mode it takes the shared MBIST command when the
// command falls inside this memory in its step, otherwise it serves the
// functional port. Both modes go through the row CAM and the two-step column
// shift, and test reads are compared against the sequencer's delayed copy.
module fr_coll (
    clk,
    rst_n,
    fn_en,
    fn_we,
    fn_addr,
    fn_wdata,
    fn_rdata,
    mb_test,
    mb_step,
    mb_cmd_en,
    mb_cmd_we,
    mb_cmd_row,
    mb_cmd_col,
    mb_cmd_data,
    mb_rd1_en,
    mb_rd1_row,
    mb_rd1_col,
    mb_rd1_exp,
    mb_rd2_en,
    mb_rd2_row,
    mb_rd2_col,
    mb_rd2_exp,
    cf_valid,
    cf_bits,
    cf_hit,
    rc_shift,
    rc_si,
    rc_so
);

  `include "fr_mem.vh"
  `include "fr_build.vh"

  parameter ROWS = 256;
  parameter ROW_BITS = 8;
  parameter COL_BITS = 2;
  parameter WIDTH = 64;
  parameter PCOL_BITS = 7;
  parameter LATENCY = 1;
  parameter GROUP = 0;
  parameter STEP = 0;

  input wire clk;
  // The collar keeps no control state, and its repair register is reloaded
  // through the chain after every reset.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rst_n;
  /* verilator lint_on UNUSEDSIGNAL */

  // functional port
  input wire fn_en;
  input wire fn_we;
  input wire [FR_ADDR_W-1:0] fn_addr;
  input wire [WIDTH-1:0] fn_wdata;
  output wire [WIDTH-1:0] fn_rdata;

  // MBIST broadcast
  input wire mb_test;
  input wire [FR_STEP_W-1:0] mb_step;
  input wire mb_cmd_en;
  input wire mb_cmd_we;
  input wire [FR_ROW_W-1:0] mb_cmd_row;
  input wire [FR_COL_W-1:0] mb_cmd_col;
  input wire [WIDTH-1:0] mb_cmd_data;
  // a collar compares with the copy for its own latency only
  /* verilator lint_off UNUSEDSIGNAL */
  input wire mb_rd1_en;
  input wire [FR_ROW_W-1:0] mb_rd1_row;
  input wire [FR_COL_W-1:0] mb_rd1_col;
  input wire [WIDTH-1:0] mb_rd1_exp;
  input wire mb_rd2_en;
  input wire [FR_ROW_W-1:0] mb_rd2_row;
  input wire [FR_COL_W-1:0] mb_rd2_col;
  input wire [WIDTH-1:0] mb_rd2_exp;
  /* verilator lint_on UNUSEDSIGNAL */

  // fail capture
  output wire cf_valid;
  output wire [WIDTH-1:0] cf_bits;
  output wire [1:0] cf_hit;

  // repair chain
  input wire rc_shift;
  input wire rc_si;
  output wire rc_so;

  localparam PHYS_W = WIDTH + FR_SPARE_COLS;
  localparam PROW_W = ROW_BITS + 1;
  localparam RAM_ADDR_W = PROW_W + COL_BITS;
  localparam FN_ROW_W = FR_ADDR_W - COL_BITS;
  localparam [PROW_W-1:0] SPARE_ROW0 = ROWS[PROW_W-1:0];
  localparam [PROW_W-1:0] SPARE_ROW1 = SPARE_ROW0 + 1'b1;
  localparam [FR_STEP_W-1:0] STEP_INDEX = STEP[FR_STEP_W-1:0];
  localparam [FR_ROW_W:0] ROW_LIMIT = ROWS[FR_ROW_W:0];
  localparam [FR_COL_W:0] COL_LIMIT = 1 << COL_BITS;
  localparam [FN_ROW_W:0] FN_ROW_LIMIT = ROWS[FN_ROW_W:0];

  // repair register fields
  localparam C0_VALID = 0;
  localparam C0_LSB = 1;
  localparam C1_VALID = C0_LSB + PCOL_BITS;
  localparam C1_LSB = C1_VALID + 1;
  localparam R0_VALID = C1_LSB + PCOL_BITS;
  localparam R0_LSB = R0_VALID + 1;
  localparam R1_VALID = R0_LSB + ROW_BITS;
  localparam R1_LSB = R1_VALID + 1;
  localparam REP_LEN = R0_VALID + (FR_HAS_ROW_REPAIR != 0 ? 2 * (1 + ROW_BITS) : 0);

  // repair register, shifted towards bit 0
  // It has no reset because the fuse controller reloads the whole chain after
  // every reset, before any access is allowed. We gate its clock instead of
  // putting a hold mux in front of every bit.
  wire rep_clk;
  reg [REP_LEN-1:0] rep_q;

  fr_cg u_rep_cg (
      .clk        (clk),
      .enable     (rc_shift),
      .test_enable(1'b0),
      .gclk       (rep_clk)
  );

  always @(posedge rep_clk) rep_q <= {rc_si, rep_q[REP_LEN-1:1]};

  assign rc_so = rep_q[0];

  wire c0_valid = rep_q[C0_VALID];
  wire [PCOL_BITS-1:0] c0 = rep_q[C0_LSB+:PCOL_BITS];
  wire c1_valid = rep_q[C1_VALID];
  wire [PCOL_BITS-1:0] c1 = rep_q[C1_LSB+:PCOL_BITS];

  // test and functional access select
  // The functional side is also qualified by fn_en, so each data and address
  // bit becomes one AND-OR of two independent selects rather than a mux.
  wire test_here = mb_test && (mb_step == STEP_INDEX);
  wire cmd_inside = ({1'b0, mb_cmd_row} < ROW_LIMIT) && ({1'b0, mb_cmd_col} < COL_LIMIT);
  wire [FN_ROW_W-1:0] fn_row = fn_addr[FR_ADDR_W-1:COL_BITS];
  wire [COL_BITS-1:0] fn_col = fn_addr[COL_BITS-1:0];
  wire take_test = mb_test;
  wire take_fn = !mb_test && fn_en;

  wire ram_en = take_test ? (test_here && mb_cmd_en && cmd_inside) : (take_fn && ({1'b0, fn_row} < FN_ROW_LIMIT));
  wire ram_we = (take_test && mb_cmd_we) || (take_fn && fn_we);
  wire [ROW_BITS-1:0] row = ({ROW_BITS{take_test}} & mb_cmd_row[ROW_BITS-1:0]) |
      ({ROW_BITS{take_fn}} & fn_row[ROW_BITS-1:0]);
  wire [COL_BITS-1:0] col = ({COL_BITS{take_test}} & mb_cmd_col[COL_BITS-1:0]) |
      ({COL_BITS{take_fn}} & fn_col);
  wire [WIDTH-1:0] wdata = ({WIDTH{take_test}} & mb_cmd_data) | ({WIDTH{take_fn}} & fn_wdata);

  // compare side: the read issued LATENCY cycles ago
  wire rd_en;
  wire [FR_ROW_W-1:0] rd_row;
  wire [FR_COL_W-1:0] rd_col;
  wire [WIDTH-1:0] rd_exp;

  generate
    if (LATENCY == 2) begin : g_rd2
      assign rd_en  = mb_rd2_en;
      assign rd_row = mb_rd2_row;
      assign rd_col = mb_rd2_col;
      assign rd_exp = mb_rd2_exp;
    end else begin : g_rd1
      assign rd_en  = mb_rd1_en;
      assign rd_row = mb_rd1_row;
      assign rd_col = mb_rd1_col;
      assign rd_exp = mb_rd1_exp;
    end
  endgenerate

  // row CAM, entry 1 wins
  wire [PROW_W-1:0] ram_row;
  wire [1:0] hit;

  generate
    if (FR_HAS_ROW_REPAIR != 0) begin : g_cam
      wire r0_valid = rep_q[R0_VALID];
      wire [ROW_BITS-1:0] r0 = rep_q[R0_LSB+:ROW_BITS];
      wire r1_valid = rep_q[R1_VALID];
      wire [ROW_BITS-1:0] r1 = rep_q[R1_LSB+:ROW_BITS];

      wire hit0 = r0_valid && (row == r0);
      wire hit1 = r1_valid && (row == r1);
      assign hit = {hit1, hit0 && !hit1};
      assign ram_row = hit1 ? SPARE_ROW1 : hit0 ? SPARE_ROW0 : {1'b0, row};
    end else begin : g_no_cam
      assign hit = 2'b00;
      assign ram_row = {1'b0, row};
    end
  endgenerate

  // The repair register cannot change during a run, so the hit of the read
  // command carried to the compare equals the CAM hit of the delayed row, and
  // costs two flops per stage instead of a second CAM.
  reg  [1:0] hit_s1;
  wire [1:0] rd_hit;

  always @(posedge clk) hit_s1 <= hit;

  generate
    if (LATENCY == 2) begin : g_hit2
      reg [1:0] hit_s2;
      always @(posedge clk) hit_s2 <= hit_s1;
      assign rd_hit = hit_s2;
    end else begin : g_hit1
      assign rd_hit = hit_s1;
    end
  endgenerate

  // column shift decode, shared by both data paths
  wire [PHYS_W-1:1] skip_keep;
  wire [PHYS_W-1:1] skip_step1;
  wire [PHYS_W-1:1] skip_step2;

  fr_coll_skip #(
      .PHYS_W   (PHYS_W),
      .PCOL_BITS(PCOL_BITS)
  ) u_skip (
      .clk     (clk),
      .c0_valid(c0_valid),
      .c0      (c0),
      .c1_valid(c1_valid),
      .c1      (c1),
      .keep    (skip_keep),
      .step1   (skip_step1),
      .step2   (skip_step2)
  );

  wire [PHYS_W-1:0] keep = {skip_keep, 1'b1};
  wire [PHYS_W-1:0] step1 = {skip_step1, 1'b0};
  wire [PHYS_W-1:0] step2 = {skip_step2, 1'b0};

  genvar k;

  // write path
  wire [PHYS_W+1:0] wdata_ext = {2'b00, wdata, 2'b00};
  wire [PHYS_W-1:0] wphys;

  generate
    for (k = 0; k < PHYS_W; k = k + 1) begin : g_wphys
      assign wphys[k] = (keep[k] && wdata_ext[k+2]) || (step1[k] && wdata_ext[k+1]) ||
          (step2[k] && wdata_ext[k]);
    end
  endgenerate

  // memory
  wire [PHYS_W-1:0] rphys;

  fr_ram #(
      .DEPTH  ((ROWS + 2) << COL_BITS),
      .ADDR_W (RAM_ADDR_W),
      .WIDTH  (PHYS_W),
      .LATENCY(LATENCY)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr ({ram_row, col}),
      .wdata(wphys),
      .rdata(rphys)
  );

  // read path, logical bit i uses the selects of physical column i + 1
  wire [WIDTH-1:0] rdata;

  generate
    for (k = 0; k < WIDTH; k = k + 1) begin : g_rdata
      assign rdata[k] = (keep[k+1] && rphys[k]) || (step1[k+1] && rphys[k+1]) ||
          (step2[k+1] && rphys[k+2]);
    end
  endgenerate

  assign fn_rdata = rdata;

  // compare
  wire rd_inside = ({1'b0, rd_row} < ROW_LIMIT) && ({1'b0, rd_col} < COL_LIMIT);

  assign cf_valid = test_here && rd_en && rd_inside;
  assign cf_bits  = rdata ^ rd_exp;
  assign cf_hit   = rd_hit;

endmodule
