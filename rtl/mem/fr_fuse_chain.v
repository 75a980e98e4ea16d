// Repair chain loader. It walks the memories from the last to the first,
// reads each repair from the image and sends its fields bit 0 first, each
// field as its valid bit and then the low bits that the collar keeps. The
// shift is continuous across memories, one chain bit per cycle.
module fr_fuse_chain (
    clk,
    rst_n,
    chain_start,
    chain_busy,
    chain_done,
    rd_mem,
    rd_repair,
    rc_shift,
    rc_si
);

  `include "fr_mem.vh"
  `include "fr_build.vh"

  parameter NUM_MEMS = 8;
  parameter [32*16-1:0] MEM_LIST = {32 * 16{1'b0}};

  `include "fr_mem_fn.vh"

  input wire clk;
  input wire rst_n;

  input wire chain_start;
  output wire chain_busy;
  output wire chain_done;

  // image read port
  output wire [FR_MEM_IDX_W-1:0] rd_mem;
  input wire [FR_REP_W-1:0] rd_repair;

  output wire rc_shift;
  output wire rc_si;

  localparam FIELD_WIDTH_W = 4;
  localparam POINTER_W = 6;
  localparam [1:0] LAST_FIELD = (FR_HAS_ROW_REPAIR != 0) ? 2'd3 : 2'd1;
  localparam integer LAST_MEM_INDEX = NUM_MEMS - 1;
  localparam [FR_MEM_IDX_W-1:0] LAST_MEM = LAST_MEM_INDEX[FR_MEM_IDX_W-1:0];

  // field widths per memory
  wire [FIELD_WIDTH_W*FR_MAX_MEMS-1:0] col_width_table;
  wire [FIELD_WIDTH_W*FR_MAX_MEMS-1:0] row_width_table;

  genvar m;
  generate
    for (m = 0; m < FR_MAX_MEMS; m = m + 1) begin : g_table
      if (m < NUM_MEMS) begin : g_mem
        localparam integer COL_WIDTH = fr_rep_col_w(m);
        localparam integer ROW_WIDTH = fr_rep_row_w(m);
        assign col_width_table[FIELD_WIDTH_W*m+:FIELD_WIDTH_W] = COL_WIDTH[FIELD_WIDTH_W-1:0];
        assign row_width_table[FIELD_WIDTH_W*m+:FIELD_WIDTH_W] = ROW_WIDTH[FIELD_WIDTH_W-1:0];
      end else begin : g_none
        assign col_width_table[FIELD_WIDTH_W*m+:FIELD_WIDTH_W] = {FIELD_WIDTH_W{1'b0}};
        assign row_width_table[FIELD_WIDTH_W*m+:FIELD_WIDTH_W] = {FIELD_WIDTH_W{1'b0}};
      end
    end
  endgenerate

  reg load_q;
  reg active_q;
  reg [FR_MEM_IDX_W-1:0] mem_q;
  reg [1:0] field_q;
  reg [FIELD_WIDTH_W-1:0] bit_q;
  reg [POINTER_W-1:0] pointer_q;
  reg [FR_REP_W-1:0] repair_q;
  reg [FIELD_WIDTH_W-1:0] col_width_q;
  reg [FIELD_WIDTH_W-1:0] row_width_q;
  reg shift_q;
  reg serial_q;
  reg done_q;

  wire [FR_MEM_IDX_W-1:0] next_mem = load_q ? mem_q : mem_q - 1'b1;
  wire [FIELD_WIDTH_W-1:0] field_width = field_q[1] ? row_width_q : col_width_q;
  wire field_end = (bit_q == field_width);
  wire memory_end = field_end && (field_q == LAST_FIELD);
  wire chain_end = memory_end && (mem_q == {FR_MEM_IDX_W{1'b0}});

  reg [POINTER_W-1:0] next_field_base;
  always @(*) begin
    case (field_q)
      2'd0: next_field_base = FR_REP_C1_VALID;
      2'd1: next_field_base = FR_REP_R0_VALID;
      default: next_field_base = FR_REP_R1_VALID;
    endcase
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_q <= 1'b0;
      active_q <= 1'b0;
      mem_q <= {FR_MEM_IDX_W{1'b0}};
      field_q <= 2'd0;
      bit_q <= {FIELD_WIDTH_W{1'b0}};
      pointer_q <= {POINTER_W{1'b0}};
      col_width_q <= {FIELD_WIDTH_W{1'b0}};
      row_width_q <= {FIELD_WIDTH_W{1'b0}};
      shift_q <= 1'b0;
      serial_q <= 1'b0;
      done_q <= 1'b0;
    end else begin
      done_q   <= shift_q && !active_q;
      shift_q  <= active_q;
      serial_q <= active_q && repair_q[pointer_q];

      // next memory
      if (load_q || (active_q && memory_end && !chain_end)) begin
        col_width_q <= col_width_table[FIELD_WIDTH_W*next_mem+:FIELD_WIDTH_W];
        row_width_q <= row_width_table[FIELD_WIDTH_W*next_mem+:FIELD_WIDTH_W];
      end

      if (chain_start && !load_q && !active_q) begin
        load_q <= 1'b1;
        mem_q  <= LAST_MEM;
      end else if (load_q) begin
        load_q <= 1'b0;
        active_q <= 1'b1;
        field_q <= 2'd0;
        bit_q <= {FIELD_WIDTH_W{1'b0}};
        pointer_q <= FR_REP_C0_VALID;
      end else if (active_q) begin
        if (chain_end) begin
          active_q <= 1'b0;
        end else if (memory_end) begin
          mem_q <= next_mem;
          field_q <= 2'd0;
          bit_q <= {FIELD_WIDTH_W{1'b0}};
          pointer_q <= FR_REP_C0_VALID;
        end else if (field_end) begin
          field_q <= field_q + 1'b1;
          bit_q <= {FIELD_WIDTH_W{1'b0}};
          pointer_q <= next_field_base;
        end else begin
          bit_q <= bit_q + 1'b1;
          pointer_q <= pointer_q + 1'b1;
        end
      end
    end
  end

  // repair of the memory being sent, reloaded as its last bit leaves
  always @(posedge clk) begin
    if (load_q || (active_q && memory_end && !chain_end)) repair_q <= rd_repair;
  end

  assign rd_mem = next_mem;
  assign chain_busy = load_q || active_q;
  assign chain_done = done_q;
  assign rc_shift = shift_q;
  assign rc_si = serial_q;

endmodule
