// Group fail logic. In each step it takes the compare of the group's memory
// under test, joins it to the row of that read and registers it as one fail
// record for the BIRA engine. It also keeps the sticky fail bit of every
// memory in the group, so the collars carry neither.
module fr_grp (
    clk,
    rst_n,
    mb_test,
    mb_run_start,
    mb_step,
    mb_rd1_row,
    mb_rd2_row,
    cf_valid,
    cf_bits,
    cf_hit,
    gf_valid,
    gf_row,
    gf_bits,
    gf_hit,
    mem_fail
);

  `include "fr_mem.vh"

  parameter GROUP = 0;
  parameter NUM_MEMS = 8;
  parameter [32*16-1:0] MEM_LIST = {32 * 16{1'b0}};

  `include "fr_mem_fn.vh"

  input wire clk;
  input wire rst_n;
  input wire mb_test;
  input wire mb_run_start;
  input wire [FR_STEP_W-1:0] mb_step;
  input wire [FR_ROW_W-1:0] mb_rd1_row;
  input wire [FR_ROW_W-1:0] mb_rd2_row;

  // every collar's fail capture, of which the group uses its own memories
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [NUM_MEMS-1:0] cf_valid;
  input wire [FR_DATA_MAX*NUM_MEMS-1:0] cf_bits;
  input wire [2*NUM_MEMS-1:0] cf_hit;
  /* verilator lint_on UNUSEDSIGNAL */

  // fail record to BIRA
  output wire gf_valid;
  output wire [FR_ROW_W-1:0] gf_row;
  output wire [FR_DATA_MAX-1:0] gf_bits;
  output wire [1:0] gf_hit;

  // sticky fail of this group's memories
  output wire [FR_MAX_MEMS-1:0] mem_fail;

  // select the memory under test; other memories of the list contribute zero
  wire [NUM_MEMS-1:0] under_test;
  wire [NUM_MEMS:0] valid_chain;
  wire [NUM_MEMS:0] lat2_chain;
  wire [2*(NUM_MEMS+1)-1:0] hit_chain;
  wire [FR_DATA_MAX*(NUM_MEMS+1)-1:0] bits_chain;

  assign valid_chain[0] = 1'b0;
  assign lat2_chain[0] = 1'b0;
  assign hit_chain[1:0] = 2'b00;
  assign bits_chain[FR_DATA_MAX-1:0] = {FR_DATA_MAX{1'b0}};

  genvar m;
  generate
    for (m = 0; m < NUM_MEMS; m = m + 1) begin : g_mem
      if (fr_ml_group(m) == GROUP) begin : g_member
        localparam integer MEM_STEP = fr_ml_step(m);
        localparam [FR_DATA_MAX-1:0] WIDTH_MASK = {FR_DATA_MAX{1'b1}} >> (FR_DATA_MAX - fr_ml_width(
            m
        ));
        localparam LAT2 = fr_ml_lat2(m) != 0;

        assign under_test[m] = mb_test && (mb_step == MEM_STEP[FR_STEP_W-1:0]);
        assign valid_chain[m+1] = valid_chain[m] || (under_test[m] && cf_valid[m]);
        assign lat2_chain[m+1] = lat2_chain[m] || (under_test[m] && LAT2);
        assign hit_chain[2*(m+1)+:2] = hit_chain[2*m+:2] | ({2{under_test[m]}} & cf_hit[2*m+:2]);
        assign bits_chain[FR_DATA_MAX*(m+1)+:FR_DATA_MAX] = bits_chain[FR_DATA_MAX*m+:FR_DATA_MAX] |
            ({FR_DATA_MAX{under_test[m]}} & WIDTH_MASK & cf_bits[FR_DATA_MAX*m+:FR_DATA_MAX]);
      end else begin : g_other
        assign under_test[m] = 1'b0;
        assign valid_chain[m+1] = valid_chain[m];
        assign lat2_chain[m+1] = lat2_chain[m];
        assign hit_chain[2*(m+1)+:2] = hit_chain[2*m+:2];
        assign bits_chain[FR_DATA_MAX*(m+1)+:FR_DATA_MAX] = bits_chain[FR_DATA_MAX*m+:FR_DATA_MAX];
      end
    end
  endgenerate

  wire [FR_DATA_MAX-1:0] test_bits = bits_chain[FR_DATA_MAX*NUM_MEMS+:FR_DATA_MAX];
  wire test_fail = valid_chain[NUM_MEMS] && (|test_bits);
  wire [FR_ROW_W-1:0] test_row = lat2_chain[NUM_MEMS] ? mb_rd2_row : mb_rd1_row;

  // fail record
  reg gf_valid_q;
  reg [FR_ROW_W-1:0] gf_row_q;
  reg [FR_DATA_MAX-1:0] gf_bits_q;
  reg [1:0] gf_hit_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) gf_valid_q <= 1'b0;
    else gf_valid_q <= test_fail;
  end

  always @(posedge clk) begin
    gf_row_q  <= test_row;
    gf_bits_q <= test_bits;
    gf_hit_q  <= hit_chain[2*NUM_MEMS+:2];
  end

  assign gf_valid = gf_valid_q;
  assign gf_row   = gf_row_q;
  assign gf_bits  = gf_bits_q;
  assign gf_hit   = gf_hit_q;

  // sticky fail per memory, cleared when a run starts
  reg [NUM_MEMS-1:0] mem_fail_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) mem_fail_q <= {NUM_MEMS{1'b0}};
    else if (mb_run_start) mem_fail_q <= {NUM_MEMS{1'b0}};
    else mem_fail_q <= mem_fail_q | ({NUM_MEMS{test_fail}} & under_test);
  end

  generate
    if (NUM_MEMS < FR_MAX_MEMS) begin : g_pad
      assign mem_fail = {{(FR_MAX_MEMS - NUM_MEMS) {1'b0}}, mem_fail_q};
    end else begin : g_full
      assign mem_fail = mem_fail_q;
    end
  endgenerate

endmodule
