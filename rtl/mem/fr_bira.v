// Built-in repair analysis for the memory under test of one group. A fail
// record is registered with a summary of its columns, and in the next cycle
// it merges into the failing-row table of fr_bira_tab while the round for it
// decides on the table. At step end the rounds run out, fr_bira_alloc tries
// the six spare orders on what is left, and the new repair is built from the
// old one. The engine works in logical columns and maps new skips to physical
// ones only at the end, which is the same search because the mapping is
// increasing.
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
  localparam [2:0] ST_ALLOC = 3'd3;
  localparam [2:0] ST_BUILD = 3'd4;

  // result kinds, set with the result
  localparam [1:0] KIND_UNTESTED = 2'd0;
  localparam [1:0] KIND_CLEAN = 2'd1;
  localparam [1:0] KIND_NEW = 2'd2;
  localparam [1:0] KIND_LOST = 2'd3;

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
  wire rec_in;
  assign accept = mb_step_start ? ~STEP_IDLE[mb_step] : (state == ST_ACTIVE) & ~idle;
  assign rec_in = gf_valid & accept;

  // A step start clears the analysis. It comes only to an idle engine, after
  // the result of the step before.
  wire clear;
  assign clear = mb_step_start;

  // input stage
  wire [COLS-1:0] skip_mask;
  wire rec_valid;
  wire [ROW_W-1:0] rec_row;
  wire [COLS-1:0] rec_bits;
  wire [1:0] rec_hit;
  wire [COL_W-1:0] rec_lo;
  wire [COL_W-1:0] rec_hi;
  wire [1:0] rec_cnt;

  fr_bira_rec #(
      .COLS (COLS),
      .COL_W(COL_W),
      .ROW_W(ROW_W)
  ) u_rec (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (rec_in),
      .in_row   (gf_row[ROW_W-1:0]),
      .in_bits  (gf_bits[COLS-1:0]),
      .in_hit   (gf_hit),
      .skip_mask(skip_mask),
      .rec_valid(rec_valid),
      .rec_row  (rec_row),
      .rec_bits (rec_bits),
      .rec_hit  (rec_hit),
      .rec_lo   (rec_lo),
      .rec_hi   (rec_hi),
      .rec_cnt  (rec_cnt)
  );

  // online analysis
  wire decided;
  wire unrepairable;
  wire [1:0] spare_good;
  wire [1:0] spare_bad;
  wire [1:0] free_rows;
  wire [1:0] free_cols;
  wire [1:0] new_row_valid;
  wire [2*ROW_W-1:0] new_row;
  wire [1:0] new_skips;
  wire [2*COL_W-1:0] new_skip_list;
  wire [2*ENTRIES-1:0] entry_cnt;
  wire [ENTRIES*ENTRIES-1:0] entry_older;
  wire [ENTRIES*ROW_W-1:0] entry_row;
  wire [ENTRIES*COL_W-1:0] entry_lo;
  wire [ENTRIES*COL_W-1:0] entry_hi;
  wire probe_on;
  wire [COL_W-1:0] probe;
  wire [ENTRIES-1:0] probe_lo;
  wire [ENTRIES-1:0] probe_hi;

  fr_bira_tab #(
      .COLS    (COLS),
      .COL_W   (COL_W),
      .ROW_W   (ROW_W),
      .HAS_ROWS(FR_HAS_ROW_REPAIR)
  ) u_tab (
      .clk          (clk),
      .rst_n        (rst_n),
      .clear        (clear),
      .active       (state == ST_ACTIVE),
      .start_bad    ({cur_repair[FR_REP_R1_BAD], cur_repair[FR_REP_R0_BAD]}),
      .old_row_valid(old_row_valid),
      .old_skips    ({1'b0, old_c0_valid} + {1'b0, old_c1_valid}),
      .rec_valid    (rec_valid),
      .rec_row      (rec_row),
      .rec_bits     (rec_bits),
      .rec_hit      (rec_hit),
      .rec_lo       (rec_lo),
      .rec_hi       (rec_hi),
      .rec_cnt      (rec_cnt),
      .drain        (state == ST_DRAIN),
      .skip_mask    (skip_mask),
      .decided      (decided),
      .unrepairable (unrepairable),
      .spare_good   (spare_good),
      .spare_bad    (spare_bad),
      .free_rows    (free_rows),
      .free_cols    (free_cols),
      .new_row_valid(new_row_valid),
      .new_row      (new_row),
      .new_skips    (new_skips),
      .new_skip_list(new_skip_list),
      .entry_cnt    (entry_cnt),
      .entry_older  (entry_older),
      .entry_row    (entry_row),
      .entry_lo     (entry_lo),
      .entry_hi     (entry_hi),
      .probe_on     (probe_on),
      .probe        (probe),
      .probe_lo     (probe_lo),
      .probe_hi     (probe_hi)
  );

  // Final allocation, once a round without a record decides nothing. Its
  // start is registered to keep the round's decision off the allocator's
  // flops, which costs one cycle at step end.
  wire alloc_ready;
  reg alloc_start;
  wire alloc_done;
  wire alloc_success;
  wire [ENTRIES-1:0] row_pick_first;
  wire [ENTRIES-1:0] row_pick_second;
  wire [1:0] col_picks;
  wire [2*COL_W-1:0] col_pick_list;
  assign alloc_ready = (state == ST_DRAIN) & ~rec_valid & ~decided & ~unrepairable;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) alloc_start <= 1'b0;
    else alloc_start <= alloc_ready & ~clear;
  end

  fr_bira_alloc #(
      .ENTRIES (ENTRIES),
      .COL_W   (COL_W),
      .HAS_ROWS(FR_HAS_ROW_REPAIR)
  ) u_alloc (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .start          (alloc_start),
      .entry_cnt      (entry_cnt),
      .entry_older    (entry_older),
      .entry_lo       (entry_lo),
      .entry_hi       (entry_hi),
      .free_rows      (free_rows),
      .free_cols      (free_cols),
      .probe_on       (probe_on),
      .probe          (probe),
      .probe_lo       (probe_lo),
      .probe_hi       (probe_hi),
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

  // New skips in logical columns, online ones first. With no old skip a
  // logical column is its physical one; with one old skip there is room for
  // one new skip, which moves up past it. One comparison both maps and sorts.
  wire [1:0] old_skips;
  wire [1:0] added;
  wire [FR_PCOL_W-1:0] old_one;
  wire [FR_PCOL_W-1:0] first_new;
  wire [FR_PCOL_W-1:0] second_new;
  wire [FR_PCOL_W-1:0] other;
  wire first_above;
  wire [FR_PCOL_W-1:0] first_moved;
  assign old_skips = {1'b0, old_c0_valid} + {1'b0, old_c1_valid};
  assign added = new_skips + col_picks;
  assign old_one = old_c0_valid ? old_c0 : old_c1;
  assign first_new = col_wide(
      (new_skips != 2'd0) ? new_skip_list[0+:COL_W] : col_pick_list[0+:COL_W]
  );
  assign second_new = col_wide(
      (new_skips == 2'd2) ? new_skip_list[COL_W+:COL_W] :
                               (new_skips == 2'd1) ? col_pick_list[0+:COL_W] :
                                                     col_pick_list[COL_W+:COL_W]
  );
  assign other = (old_skips != 2'd0) ? old_one : second_new;
  assign first_above = first_new >= other;
  assign first_moved = first_new + {{(FR_PCOL_W - 1) {1'b0}}, first_above};

  reg [1:0] skip_valid;
  reg [FR_PCOL_W-1:0] skip_low;
  reg [FR_PCOL_W-1:0] skip_high;

  always @(*) begin
    skip_valid = 2'b00;
    skip_low   = {FR_PCOL_W{1'b0}};
    skip_high  = {FR_PCOL_W{1'b0}};
    if (old_skips == 2'd2) begin
      skip_valid = 2'b11;
      skip_low   = old_c0;
      skip_high  = old_c1;
    end else if (old_skips == 2'd1) begin
      skip_valid[0] = 1'b1;
      skip_low = old_one;
      if (added != 2'd0) begin
        skip_valid[1] = 1'b1;
        skip_low = first_above ? old_one : first_moved;
        skip_high = first_above ? first_moved : old_one;
      end
    end else if (added == 2'd1) begin
      skip_valid[0] = 1'b1;
      skip_low = first_new;
    end else if (added == 2'd2) begin
      skip_valid = 2'b11;
      skip_low   = first_above ? second_new : first_new;
      skip_high  = first_above ? first_new : second_new;
    end
  end

  // rows of the final allocation, each taking the lowest free good spare row left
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

  // new repair
  reg [FR_REP_W-1:0] new_repair;
  reg keep_row0;
  reg keep_row1;

  always @(*) begin
    new_repair = old_repair;
    new_repair[FR_REP_C0_VALID] = skip_valid[0];
    new_repair[FR_REP_C0_LSB+:FR_PCOL_W] = skip_low;
    new_repair[FR_REP_C1_VALID] = skip_valid[1];
    new_repair[FR_REP_C1_LSB+:FR_PCOL_W] = skip_high;

    // Without row repair the row entries and bad bits stay as they were. A
    // bad spare loses its entry when its row moved to the other spare.
    if (FR_HAS_ROW_REPAIR != 0) begin
      keep_row0 = old_row_valid[0] & ~(spare_bad[0] & final_row_valid[1] &
                                       (row_wide(final_row[ROW_W+:ROW_W]) == old_row0));
      keep_row1 = old_row_valid[1] & ~(spare_bad[1] & final_row_valid[0] &
                                       (row_wide(final_row[0+:ROW_W]) == old_row1));
      new_repair[FR_REP_R0_VALID] = final_row_valid[0] | keep_row0;
      new_repair[FR_REP_R0_LSB+:FR_ROW_W] = final_row_valid[0] ? row_wide(final_row[0+:ROW_W]) :
          keep_row0 ? old_row0 : {FR_ROW_W{1'b0}};
      new_repair[FR_REP_R1_VALID] = final_row_valid[1] | keep_row1;
      new_repair[FR_REP_R1_LSB+:FR_ROW_W] = final_row_valid[1] ? row_wide(final_row[ROW_W+:ROW_W]) :
          keep_row1 ? old_row1 : {FR_ROW_W{1'b0}};
      new_repair[FR_REP_R0_BAD] = spare_bad[0];
      new_repair[FR_REP_R1_BAD] = spare_bad[1];
    end else begin
      keep_row0 = 1'b0;
      keep_row1 = 1'b0;
    end
  end

  // sequencing
  reg [1:0] kind;
  reg done_q;
  reg [1:0] status_q;
  reg changed_q;

  wire lost;
  wire differs;
  assign lost = unrepairable | ~alloc_success;
  assign differs = new_repair != old_repair;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
      idle <= 1'b1;
      any_record <= 1'b0;
      old_repair <= {FR_REP_W{1'b0}};
      kind <= KIND_UNTESTED;
      done_q <= 1'b0;
      status_q <= FR_BR_UNTESTED;
      changed_q <= 1'b0;
    end else begin
      done_q <= 1'b0;
      if (rec_in) any_record <= 1'b1;

      if (mb_step_start) begin
        state <= ST_ACTIVE;
        idle <= STEP_IDLE[mb_step];
        old_repair <= cur_repair;
        any_record <= rec_in;
      end else begin
        case (state)
          ST_ACTIVE: if (mb_step_end) state <= ST_DRAIN;
          ST_DRAIN: begin
            if (unrepairable) state <= ST_BUILD;
            else if (alloc_ready) state <= ST_ALLOC;
          end
          ST_ALLOC:  if (alloc_done) state <= ST_BUILD;
          ST_BUILD: begin
            state  <= ST_IDLE;
            done_q <= 1'b1;
            if (idle) begin
              kind <= KIND_UNTESTED;
              status_q <= FR_BR_UNTESTED;
            end else if (!any_record) begin
              kind <= KIND_CLEAN;
              status_q <= FR_BR_CLEAN;
            end else if (lost) begin
              kind <= KIND_LOST;
              status_q <= FR_BR_UNREPAIRABLE;
            end else begin
              kind <= KIND_NEW;
              status_q <= differs ? FR_BR_REPAIRED : FR_BR_CLEAN;
            end
            changed_q <= ~idle & any_record & ~lost & differs;
          end
          default:   state <= ST_IDLE;
        endcase
      end
    end
  end

  // The table and the allocation hold still until the next step start, so
  // the new repair needs no register of its own.
  assign br_done = done_q;
  assign br_status = status_q;
  assign br_repair = (kind == KIND_NEW) ? new_repair : old_repair;
  assign br_changed = changed_q;

  // a second row of the final allocation always finds spare row 1 good
  wire unused_spare_good;
  assign unused_spare_good = spare_good[1];

endmodule
