// Built-in repair analysis for the memory under test of one group. Fail
// records go straight into fr_bira_tab, one per cycle, where the must-repair
// rules act one record late. At step end the decision rounds run out, the
// table lists its columns for fr_bira_alloc, which tries the six spare
// orders, and the new repair is built from the old one and both allocations.
// The engine works in logical columns and maps new skips to physical ones only
// at the end, which is the same search because the mapping is increasing.
module fr_bira (
    clk,
    rst_n,
    mb_step,
    mb_step_start,
    mb_step_end,
    cur_repair,
    gf_valid,
    gf_row,
    gf_bits,
    gf_hit,
    br_done,
    br_status,
    br_repair,
    br_changed
);

  `include "fr_mem.vh"
  `include "fr_build.vh"

  parameter GROUP = 0;
  parameter NUM_MEMS = 8;
  parameter [32*16-1:0] MEM_LIST = {32 * 16{1'b0}};

  `include "fr_mem_fn.vh"

  input wire clk;
  input wire rst_n;
  input wire [FR_STEP_W-1:0] mb_step;
  input wire mb_step_start;
  input wire mb_step_end;
  input wire [FR_REP_W-1:0] cur_repair;

  // fail record
  input wire gf_valid;
  input wire [FR_ROW_W-1:0] gf_row;
  input wire [FR_DATA_MAX-1:0] gf_bits;
  input wire [1:0] gf_hit;

  // result
  output wire br_done;
  output wire [1:0] br_status;
  output wire [FR_REP_W-1:0] br_repair;
  output wire br_changed;

  // engine size from the widest and tallest memory of the group
  function integer group_width;
    input integer unused;
    integer m;
    begin
      group_width = 1;
      for (m = 0; m < NUM_MEMS; m = m + 1)
      if (fr_ml_group(m) == GROUP && fr_ml_width(m) > group_width) group_width = fr_ml_width(m);
    end
  endfunction

  function integer group_rows;
    input integer unused;
    integer m;
    begin
      group_rows = 2;
      for (m = 0; m < NUM_MEMS; m = m + 1)
      if (fr_ml_group(m) == GROUP && fr_ml_rows(m) > group_rows) group_rows = fr_ml_rows(m);
    end
  endfunction

  function [FR_MAX_STEPS-1:0] step_idle_table;
    input integer unused;
    integer s;
    begin
      for (s = 0; s < FR_MAX_STEPS; s = s + 1)
      step_idle_table[s] = (fr_ml_mem_at(GROUP, s) >= NUM_MEMS);
    end
  endfunction

  localparam COLS = group_width(0);
  localparam COL_W = (COLS > 1) ? fr_clog2(COLS) : 1;
  localparam ROW_W = fr_clog2(group_rows(0));
  localparam ENTRIES = 5;
  localparam [FR_MAX_STEPS-1:0] STEP_IDLE = step_idle_table(0);

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ACTIVE = 3'd1;
  localparam [2:0] ST_DRAIN = 3'd2;
  localparam [2:0] ST_EXTRACT = 3'd3;
  localparam [2:0] ST_ALLOC = 3'd4;
  localparam [2:0] ST_BUILD = 3'd5;
  localparam [2:0] ST_RESULT = 3'd6;

  reg [2:0] state;
  reg idle;
  reg any_record;
  reg [FR_REP_W-1:0] old_repair;

  // old repair fields
  wire old_c0_valid;
  wire old_c1_valid;
  wire [FR_PCOL_W-1:0] old_c0;
  wire [FR_PCOL_W-1:0] old_c1;
  wire [1:0] old_row_valid;
  wire [FR_ROW_W-1:0] old_row0;
  wire [FR_ROW_W-1:0] old_row1;
  assign old_c0_valid = old_repair[FR_REP_C0_VALID];
  assign old_c1_valid = old_repair[FR_REP_C1_VALID];
  assign old_c0 = old_repair[FR_REP_C0_LSB+:FR_PCOL_W];
  assign old_c1 = old_repair[FR_REP_C1_LSB+:FR_PCOL_W];
  assign old_row_valid = (FR_HAS_ROW_REPAIR != 0) ?
      {old_repair[FR_REP_R1_VALID], old_repair[FR_REP_R0_VALID]} : 2'b00;
  assign old_row0 = old_repair[FR_REP_R0_LSB+:FR_ROW_W];
  assign old_row1 = old_repair[FR_REP_R1_LSB+:FR_ROW_W];

  // Rows and bits beyond the group's largest memory are never set.
  wire [ FR_ROW_W-1:0] unused_row;
  wire [FR_DATA_MAX:0] unused_bits;
  assign unused_row  = gf_row >> ROW_W;
  assign unused_bits = {1'b0, gf_bits} >> COLS;

  // record window
  wire accept;
  wire rec_valid;
  assign accept = mb_step_start ? ~STEP_IDLE[mb_step] : (state == ST_ACTIVE) & ~idle;
  assign rec_valid = gf_valid & accept;

  // A start that finds the engine busy aborts the old analysis.
  wire clear;
  assign clear = (state == ST_RESULT) | (mb_step_start & (state != ST_IDLE));

  // online analysis
  wire round;
  wire extract;
  wire decided;
  wire unrepairable;
  wire [1:0] spare_good;
  wire [1:0] spare_bad;
  wire [1:0] free_cols;
  wire [1:0] new_row_valid;
  wire [2*ROW_W-1:0] new_row;
  wire [1:0] new_skips;
  wire [2*COL_W-1:0] new_skip_list;
  wire [ENTRIES-1:0] entry_valid;
  wire [ENTRIES*ENTRIES-1:0] entry_older;
  wire [ENTRIES*ROW_W-1:0] entry_row;
  wire ext_found;
  wire [COL_W-1:0] ext_col;
  wire [ENTRIES-1:0] ext_member;
  assign round   = rec_valid | (state == ST_DRAIN);
  assign extract = state == ST_EXTRACT;

  fr_bira_tab #(
      .COLS    (COLS),
      .COL_W   (COL_W),
      .ROW_W   (ROW_W),
      .HAS_ROWS(FR_HAS_ROW_REPAIR)
  ) u_tab (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .hold         (state > ST_DRAIN),
      .old_row_valid(old_row_valid),
      .old_skips    ({1'b0, old_c0_valid} + {1'b0, old_c1_valid}),
      .rec_valid    (rec_valid),
      .rec_row      (gf_row[ROW_W-1:0]),
      .rec_bits     (gf_bits[COLS-1:0]),
      .rec_hit      (gf_hit),
      .round        (round),
      .extract      (extract),
      .decided      (decided),
      .unrepairable (unrepairable),
      .spare_good   (spare_good),
      .spare_bad    (spare_bad),
      .free_cols    (free_cols),
      .new_row_valid(new_row_valid),
      .new_row      (new_row),
      .new_skips    (new_skips),
      .new_skip_list(new_skip_list),
      .entry_valid  (entry_valid),
      .entry_older  (entry_older),
      .entry_row    (entry_row),
      .ext_found    (ext_found),
      .ext_col      (ext_col),
      .ext_member   (ext_member)
  );

  // final allocation
  wire alloc_start;
  wire alloc_done;
  wire alloc_success;
  wire [ENTRIES-1:0] row_pick_first;
  wire [ENTRIES-1:0] row_pick_second;
  wire [1:0] col_picks;
  wire [2*COL_W-1:0] col_pick_list;
  assign alloc_start = (state == ST_EXTRACT) & ~ext_found;

  fr_bira_alloc #(
      .ENTRIES (ENTRIES),
      .COL_W   (COL_W),
      .HAS_ROWS(FR_HAS_ROW_REPAIR)
  ) u_alloc (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear | (state == ST_DRAIN)),
      .ext_found      (ext_found),
      .ext_col        (ext_col),
      .ext_member     (ext_member),
      .start          (alloc_start),
      .entry_valid    (entry_valid),
      .entry_older    (entry_older),
      .free_rows      ({1'b0, spare_good[0]} + {1'b0, spare_good[1]}),
      .free_cols      (free_cols),
      .done           (alloc_done),
      .success        (alloc_success),
      .row_pick_first (row_pick_first),
      .row_pick_second(row_pick_second),
      .col_picks      (col_picks),
      .col_pick_list  (col_pick_list)
  );

  // zero extension to the repair layout
  function [FR_ROW_W-1:0] row_wide;
    input [ROW_W-1:0] value;
    reg [FR_ROW_W+ROW_W-1:0] unused_pad;
    begin
      unused_pad = {{FR_ROW_W{1'b0}}, value};
      row_wide   = unused_pad[FR_ROW_W-1:0];
    end
  endfunction

  function [FR_PCOL_W-1:0] col_wide;
    input [COL_W-1:0] value;
    reg [FR_PCOL_W+COL_W-1:0] unused_pad;
    begin
      unused_pad = {{FR_PCOL_W{1'b0}}, value};
      col_wide   = unused_pad[FR_PCOL_W-1:0];
    end
  endfunction

  // new skips in physical columns, through the old column shift
  function [FR_PCOL_W-1:0] physical;
    input [COL_W-1:0] logical;
    input c0_valid;
    input [FR_PCOL_W-1:0] c0;
    input c1_valid;
    input [FR_PCOL_W-1:0] c1;
    reg [FR_PCOL_W-1:0] shifted;
    begin
      shifted = col_wide(logical);
      if (c0_valid && shifted >= c0) shifted = shifted + 1'b1;
      if (c1_valid && shifted >= c1) shifted = shifted + 1'b1;
      physical = shifted;
    end
  endfunction

  reg [FR_PCOL_W-1:0] skip_list[0:3];
  reg [3:0] skip_list_valid;
  reg [FR_PCOL_W-1:0] skip_a;
  reg [FR_PCOL_W-1:0] skip_b;
  reg [1:0] skip_count;

  always @(*) begin : c_skip_list
    integer i;
    skip_list[0] = old_c0;
    skip_list[1] = old_c1;
    skip_list[2] = physical(
      (new_skips != 2'd0) ? new_skip_list[0+:COL_W] : col_pick_list[0+:COL_W],
      old_c0_valid,
      old_c0,
      old_c1_valid,
      old_c1
    );
    skip_list[3] = physical(
      (new_skips == 2'd2) ? new_skip_list[COL_W+:COL_W] :
        (new_skips == 2'd1) ? col_pick_list[0+:COL_W] : col_pick_list[COL_W+:COL_W],
      old_c0_valid,
      old_c0,
      old_c1_valid,
      old_c1
    );
    skip_list_valid = {
      ({1'b0, new_skips} + {1'b0, col_picks}) >= 3'd2,
      (new_skips != 2'd0) | (col_picks != 2'd0),
      old_c1_valid,
      old_c0_valid
    };
    skip_a = {FR_PCOL_W{1'b0}};
    skip_b = {FR_PCOL_W{1'b0}};
    skip_count = 2'd0;
    for (i = 0; i < 4; i = i + 1) begin
      if (skip_list_valid[i]) begin
        if (skip_count == 2'd0) skip_a = skip_list[i];
        else skip_b = skip_list[i];
        skip_count = skip_count + 2'd1;
      end
    end
  end

  // final rows, each taking the lowest free good spare row left
  reg [ROW_W-1:0] pick_row_first;
  reg [ROW_W-1:0] pick_row_second;

  always @(*) begin : c_pick_rows
    integer e;
    pick_row_first  = {ROW_W{1'b0}};
    pick_row_second = {ROW_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      pick_row_first = pick_row_first | ({ROW_W{row_pick_first[e]}} & entry_row[e*ROW_W+:ROW_W]);
      pick_row_second = pick_row_second | ({ROW_W{row_pick_second[e]}} & entry_row[e*ROW_W+:ROW_W]);
    end
  end

  reg [1:0] final_row_valid;
  reg [2*ROW_W-1:0] final_row;

  always @(*) begin
    final_row_valid = new_row_valid;
    final_row = new_row;
    if (|row_pick_first) begin
      if (spare_good[0]) begin
        final_row_valid[0]  = 1'b1;
        final_row[0+:ROW_W] = pick_row_first;
        if (|row_pick_second) begin
          final_row_valid[1] = 1'b1;
          final_row[ROW_W+:ROW_W] = pick_row_second;
        end
      end else begin
        final_row_valid[1] = 1'b1;
        final_row[ROW_W+:ROW_W] = pick_row_first;
      end
    end
  end

  // new repair, registered in two halves
  reg build_unrepairable;
  reg build_two_skips;
  reg build_one_skip;
  reg [FR_PCOL_W-1:0] build_skip_a;
  reg [FR_PCOL_W-1:0] build_skip_b;
  reg [1:0] build_row_valid;
  reg [2*FR_ROW_W-1:0] build_row;
  reg [1:0] build_bad;

  reg [FR_REP_W-1:0] new_repair;
  reg keep_row0;
  reg keep_row1;

  always @(*) begin
    new_repair = {FR_REP_W{1'b0}};
    new_repair[FR_REP_C0_VALID] = build_one_skip | build_two_skips;
    new_repair[FR_REP_C1_VALID] = build_two_skips;
    if (build_two_skips && build_skip_b < build_skip_a) begin
      new_repair[FR_REP_C0_LSB+:FR_PCOL_W] = build_skip_b;
      new_repair[FR_REP_C1_LSB+:FR_PCOL_W] = build_skip_a;
    end else begin
      new_repair[FR_REP_C0_LSB+:FR_PCOL_W] = build_skip_a;
      new_repair[FR_REP_C1_LSB+:FR_PCOL_W] = build_skip_b;
    end

    // a bad spare loses its entry when its row moved to the other spare
    keep_row0 = old_row_valid[0] &
        ~(build_bad[0] & build_row_valid[1] & (build_row[FR_ROW_W+:FR_ROW_W] == old_row0));
    keep_row1 = old_row_valid[1] &
        ~(build_bad[1] & build_row_valid[0] & (build_row[0+:FR_ROW_W] == old_row1));
    if (build_row_valid[0]) begin
      new_repair[FR_REP_R0_VALID] = 1'b1;
      new_repair[FR_REP_R0_LSB+:FR_ROW_W] = build_row[0+:FR_ROW_W];
    end else if (keep_row0) begin
      new_repair[FR_REP_R0_VALID] = 1'b1;
      new_repair[FR_REP_R0_LSB+:FR_ROW_W] = old_row0;
    end
    if (build_row_valid[1]) begin
      new_repair[FR_REP_R1_VALID] = 1'b1;
      new_repair[FR_REP_R1_LSB+:FR_ROW_W] = build_row[FR_ROW_W+:FR_ROW_W];
    end else if (keep_row1) begin
      new_repair[FR_REP_R1_VALID] = 1'b1;
      new_repair[FR_REP_R1_LSB+:FR_ROW_W] = old_row1;
    end
  end

  // sequencing
  reg done_q;
  reg [1:0] status_q;
  reg [FR_REP_W-1:0] repair_q;
  reg changed_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      idle <= 1'b1;
      any_record <= 1'b0;
      old_repair <= {FR_REP_W{1'b0}};
      build_unrepairable <= 1'b0;
      build_two_skips <= 1'b0;
      build_one_skip <= 1'b0;
      build_skip_a <= {FR_PCOL_W{1'b0}};
      build_skip_b <= {FR_PCOL_W{1'b0}};
      build_row_valid <= 2'b00;
      build_row <= {2 * FR_ROW_W{1'b0}};
      build_bad <= 2'b00;
      done_q <= 1'b0;
      status_q <= FR_BR_UNTESTED;
      repair_q <= {FR_REP_W{1'b0}};
      changed_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (rec_valid) any_record <= 1'b1;

      if (mb_step_start) begin
        state <= ST_ACTIVE;
        idle <= STEP_IDLE[mb_step];
        old_repair <= cur_repair;
        any_record <= rec_valid;
      end else begin
        case (state)
          ST_ACTIVE: if (mb_step_end) state <= ST_DRAIN;
          ST_DRAIN: begin
            if (unrepairable) state <= ST_BUILD;
            else if (!decided) state <= ST_EXTRACT;
          end
          ST_EXTRACT: if (!ext_found) state <= ST_ALLOC;
          ST_ALLOC: if (alloc_done) state <= ST_BUILD;
          ST_BUILD: begin
            state <= ST_RESULT;
            build_unrepairable <= unrepairable | ~alloc_success;
            build_two_skips <= skip_count == 2'd2;
            build_one_skip <= skip_count == 2'd1;
            build_skip_a <= skip_a;
            build_skip_b <= skip_b;
            build_row_valid <= final_row_valid & {2{FR_HAS_ROW_REPAIR != 0}};
            build_row <= {row_wide(final_row[ROW_W+:ROW_W]), row_wide(final_row[0+:ROW_W])};
            build_bad <= spare_bad;
          end
          ST_RESULT: begin
            state  <= ST_IDLE;
            done_q <= 1'b1;
            if (idle) begin
              status_q  <= FR_BR_UNTESTED;
              repair_q  <= old_repair;
              changed_q <= 1'b0;
            end else if (!any_record) begin
              status_q  <= FR_BR_CLEAN;
              repair_q  <= old_repair;
              changed_q <= 1'b0;
            end else if (build_unrepairable) begin
              status_q  <= FR_BR_UNREPAIRABLE;
              repair_q  <= old_repair;
              changed_q <= 1'b0;
            end else begin
              status_q  <= (new_repair != old_repair) ? FR_BR_REPAIRED : FR_BR_CLEAN;
              repair_q  <= new_repair;
              changed_q <= new_repair != old_repair;
            end
          end
          default: state <= ST_IDLE;
        endcase
      end
    end
  end

  assign br_done = done_q;
  assign br_status = status_q;
  assign br_repair = repair_q;
  assign br_changed = changed_q;

endmodule
