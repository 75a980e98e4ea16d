// Built-in repair analysis for the memory under test of one group. Fail
// records are mapped to physical columns and analyzed online by fr_bira_tab at
// one per cycle. At step end the pipeline drains, fr_bira_alloc covers what is
// left in the table, and the new repair is built from the old one, the online
// allocations and the final ones.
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

  localparam COLS = FR_DATA_MAX + FR_SPARE_COLS;
  localparam SLOTS = 6;
  localparam WIDTH_W = FR_ML_WIDTH_W;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_ACTIVE = 3'd1;
  localparam [2:0] ST_DRAIN = 3'd2;
  localparam [2:0] ST_ALLOC = 3'd3;
  localparam [2:0] ST_BUILD = 3'd4;
  localparam [2:0] ST_RESULT = 3'd5;

  // memory under test per step
  function [FR_MAX_STEPS-1:0] step_idle_table;
    input integer unused;
    integer s;
    begin
      for (s = 0; s < FR_MAX_STEPS; s = s + 1) begin
        step_idle_table[s] = (fr_ml_mem_at(GROUP, s) >= NUM_MEMS);
      end
    end
  endfunction

  function [WIDTH_W*FR_MAX_STEPS-1:0] step_width_table;
    input integer unused;
    integer s;
    integer m;
    integer w;
    integer b;
    begin
      step_width_table = {WIDTH_W * FR_MAX_STEPS{1'b0}};
      for (s = 0; s < FR_MAX_STEPS; s = s + 1) begin
        m = fr_ml_mem_at(GROUP, s);
        w = (m < NUM_MEMS) ? fr_ml_width(m) : 0;
        for (b = 0; b < WIDTH_W; b = b + 1) step_width_table[WIDTH_W*s+b] = ((w >> b) & 1) != 0;
      end
    end
  endfunction

  localparam [FR_MAX_STEPS-1:0] STEP_IDLE = step_idle_table(0);
  localparam [WIDTH_W*FR_MAX_STEPS-1:0] STEP_WIDTH = step_width_table(0);


  reg [2:0] state;
  reg idle;
  reg [WIDTH_W-1:0] width;
  reg [FR_REP_W-1:0] old_repair;
  reg [1:0] spare_bad;
  reg any_record;

  // old repair fields
  wire [FR_REP_W-1:0] shift_repair;
  wire old_c0_valid;
  wire old_c1_valid;
  wire [FR_PCOL_W-1:0] old_c0;
  wire [FR_PCOL_W-1:0] old_c1;
  wire [1:0] old_row_valid;
  wire [FR_ROW_W-1:0] old_row0;
  wire [FR_ROW_W-1:0] old_row1;
  assign shift_repair = mb_step_start ? cur_repair : old_repair;
  assign old_c0_valid = old_repair[FR_REP_C0_VALID];
  assign old_c1_valid = old_repair[FR_REP_C1_VALID];
  assign old_c0 = old_repair[FR_REP_C0_LSB+:FR_PCOL_W];
  assign old_c1 = old_repair[FR_REP_C1_LSB+:FR_PCOL_W];
  assign old_row_valid = (FR_HAS_ROW_REPAIR != 0) ?
      {old_repair[FR_REP_R1_VALID], old_repair[FR_REP_R0_VALID]} : 2'b00;
  assign old_row0 = old_repair[FR_REP_R0_LSB+:FR_ROW_W];
  assign old_row1 = old_repair[FR_REP_R1_LSB+:FR_ROW_W];

  // step start and record window
  wire [WIDTH_W-1:0] start_width;
  wire start_idle;
  wire accept;
  assign start_width = STEP_WIDTH[WIDTH_W*mb_step+:WIDTH_W];
  assign start_idle = STEP_IDLE[mb_step];
  assign accept = mb_step_start ? ~start_idle : (state == ST_ACTIVE) & ~idle;

  // physical column mapping
  wire shift_c0_valid;
  wire shift_c1_valid;
  wire [FR_PCOL_W-1:0] shift_c0;
  wire [FR_PCOL_W-1:0] shift_c1;
  wire [WIDTH_W-1:0] map_width;
  assign shift_c0_valid = shift_repair[FR_REP_C0_VALID];
  assign shift_c1_valid = shift_repair[FR_REP_C1_VALID];
  assign shift_c0 = shift_repair[FR_REP_C0_LSB+:FR_PCOL_W];
  assign shift_c1 = shift_repair[FR_REP_C1_LSB+:FR_PCOL_W];
  assign map_width = mb_step_start ? start_width : width;

  reg [COLS-1:0] logical_bits;
  reg [COLS-1:0] first_shift;
  reg [COLS-1:0] mapped_bits;

  always @(*) begin : c_logical_bits
    integer i;
    logical_bits = {COLS{1'b0}};
    for (i = 0; i < FR_DATA_MAX; i = i + 1) begin
      logical_bits[i] = gf_bits[i] & (i[WIDTH_W-1:0] < map_width);
    end
    for (i = 0; i < COLS; i = i + 1) begin
      if (!shift_c0_valid || i[FR_PCOL_W-1:0] < shift_c0) first_shift[i] = logical_bits[i];
      else if (i[FR_PCOL_W-1:0] == shift_c0) first_shift[i] = 1'b0;
      else if (i > 0) first_shift[i] = logical_bits[i-1];
      else first_shift[i] = 1'b0;
    end
    for (i = 0; i < COLS; i = i + 1) begin
      if (!shift_c1_valid || i[FR_PCOL_W-1:0] < shift_c1) mapped_bits[i] = first_shift[i];
      else if (i[FR_PCOL_W-1:0] == shift_c1) mapped_bits[i] = 1'b0;
      else if (i > 0) mapped_bits[i] = first_shift[i-1];
      else mapped_bits[i] = 1'b0;
    end
  end

  // mapped fail register
  reg fail_valid;
  reg [FR_ROW_W-1:0] fail_row;
  reg [COLS-1:0] fail_bits;
  reg [1:0] fail_hit;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_valid <= 1'b0;
      fail_hit   <= 2'd0;
    end else begin
      fail_valid <= gf_valid & accept;
      fail_hit   <= gf_hit;
    end
  end

  always @(posedge clk) begin
    fail_row  <= gf_row;
    fail_bits <= mapped_bits;
  end

  // spare bad marks, next value for the column threshold
  reg [1:0] spare_bad_next;
  always @(*) begin
    spare_bad_next = spare_bad;
    if (fail_valid && FR_HAS_ROW_REPAIR != 0) begin
      if (fail_hit == 2'd1) spare_bad_next[0] = 1'b1;
      if (fail_hit == 2'd2) spare_bad_next[1] = 1'b1;
    end
    if (mb_step_start) spare_bad_next = 2'b00;
  end

  // online analysis
  wire [SLOTS-1:0] slot_valid;
  wire [SLOTS*FR_ROW_W-1:0] slot_row;
  wire [SLOTS*COLS-1:0] slot_bits;
  wire [SLOTS*SLOTS-1:0] slot_older;
  wire [COLS-1:0] new_skip;
  wire [1:0] spare_new_valid;
  wire [2*FR_ROW_W-1:0] spare_new_row;
  wire [1:0] free_rows;
  wire [1:0] free_cols;
  wire online_unrepairable;
  wire settled;

  wire start_cur_c0;
  wire start_cur_c1;
  wire [1:0] start_free_cols;
  wire [1:0] start_spare_free;
  assign start_cur_c0 = cur_repair[FR_REP_C0_VALID];
  assign start_cur_c1 = cur_repair[FR_REP_C1_VALID];
  assign start_free_cols = 2'd2 - {1'b0, start_cur_c0} - {1'b0, start_cur_c1};
  assign start_spare_free = (FR_HAS_ROW_REPAIR != 0) ?
      ~{cur_repair[FR_REP_R1_VALID], cur_repair[FR_REP_R0_VALID]} : 2'b00;

  fr_bira_tab #(
      .SLOTS   (SLOTS),
      .COLS    (COLS),
      .ROW_W   (FR_ROW_W),
      .HAS_ROWS(FR_HAS_ROW_REPAIR)
  ) u_tab (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (mb_step_start),
      .spare_free_init(start_spare_free),
      .free_cols_init (start_free_cols),
      .spare_bad      (spare_bad),
      .spare_bad_next (spare_bad_next),
      .in_valid       (fail_valid),
      .in_row         (fail_row),
      .in_bits        (fail_bits),
      .slot_valid     (slot_valid),
      .slot_row       (slot_row),
      .slot_bits      (slot_bits),
      .slot_older     (slot_older),
      .new_skip       (new_skip),
      .spare_new_valid(spare_new_valid),
      .spare_new_row  (spare_new_row),
      .free_rows      (free_rows),
      .free_cols      (free_cols),
      .unrepairable   (online_unrepairable),
      .settled        (settled)
  );

  // final allocation
  wire alloc_start;
  wire alloc_done;
  wire alloc_success;
  wire [SLOTS-1:0] row_pick_first;
  wire [SLOTS-1:0] row_pick_second;
  wire [COLS-1:0] col_pick;
  assign alloc_start = (state == ST_DRAIN) & settled & ~idle;

  fr_bira_alloc #(
      .SLOTS   (SLOTS),
      .COLS    (COLS),
      .HAS_ROWS(FR_HAS_ROW_REPAIR)
  ) u_alloc (
      .clk            (clk),
      .rst_n          (rst_n),
      .start          (alloc_start),
      .slot_valid     (slot_valid),
      .slot_bits      (slot_bits),
      .slot_older     (slot_older),
      .free_rows      (free_rows),
      .free_cols      (free_cols),
      .done           (alloc_done),
      .success        (alloc_success),
      .row_pick_first (row_pick_first),
      .row_pick_second(row_pick_second),
      .col_pick       (col_pick)
  );

  // new skips, lowest and highest
  wire [COLS-1:0] skip_all;
  reg [COLS-1:0] skip_below;
  reg [COLS-1:0] skip_above;
  reg [FR_PCOL_W-1:0] skip_low;
  reg [FR_PCOL_W-1:0] skip_high;
  assign skip_all = new_skip | col_pick;

  always @(*) begin : c_skip_below
    integer i;
    integer step;
    skip_below = skip_all << 1;
    skip_above = skip_all >> 1;
    for (step = 1; step < COLS; step = step * 2) begin
      skip_below = skip_below | (skip_below << step);
      skip_above = skip_above | (skip_above >> step);
    end
    skip_low  = {FR_PCOL_W{1'b0}};
    skip_high = {FR_PCOL_W{1'b0}};
    for (i = 0; i < COLS; i = i + 1) begin
      if (skip_all[i] & ~skip_below[i]) skip_low = skip_low | i[FR_PCOL_W-1:0];
      if (skip_all[i] & ~skip_above[i]) skip_high = skip_high | i[FR_PCOL_W-1:0];
    end
  end

  // final picks take the lowest free good spares in pick order
  reg [FR_ROW_W-1:0] pick_row_first;
  reg [FR_ROW_W-1:0] pick_row_second;
  always @(*) begin : c_pick_row_first
    integer i;
    pick_row_first  = {FR_ROW_W{1'b0}};
    pick_row_second = {FR_ROW_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      pick_row_first = pick_row_first |
          ({FR_ROW_W{row_pick_first[i]}} & slot_row[i*FR_ROW_W+:FR_ROW_W]);
      pick_row_second = pick_row_second |
          ({FR_ROW_W{row_pick_second[i]}} & slot_row[i*FR_ROW_W+:FR_ROW_W]);
    end
  end

  wire [1:0] spare_good;
  wire pick_first_valid;
  wire pick_second_valid;
  assign spare_good = ~old_row_valid & ~spare_bad & ~spare_new_valid;
  assign pick_first_valid = |row_pick_first;
  assign pick_second_valid = |row_pick_second;

  wire fail_unrepairable;
  assign fail_unrepairable = online_unrepairable | ~alloc_success;

  // new repair, first half: registered skips and spare rows
  reg build_unrepairable;
  reg build_has_skip;
  reg build_two_skips;
  reg [FR_PCOL_W-1:0] build_skip_low;
  reg [FR_PCOL_W-1:0] build_skip_high;
  reg [1:0] build_row_valid;
  reg [2*FR_ROW_W-1:0] build_row;

  // new repair, second half
  reg [FR_REP_W-1:0] new_repair;
  reg [FR_PCOL_W-1:0] skip_list[0:3];
  reg [3:0] skip_list_valid;
  reg [FR_PCOL_W-1:0] skip_a;
  reg [FR_PCOL_W-1:0] skip_b;
  reg [1:0] skip_count;
  reg keep_row0;
  reg keep_row1;

  always @(*) begin : c_skip_list
    integer i;
    skip_list[0] = old_c0;
    skip_list[1] = old_c1;
    skip_list[2] = build_skip_low;
    skip_list[3] = build_skip_high;
    skip_list_valid = {build_two_skips, build_has_skip, old_c1_valid, old_c0_valid};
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

    new_repair = {FR_REP_W{1'b0}};
    new_repair[FR_REP_C0_VALID] = skip_count != 2'd0;
    new_repair[FR_REP_C1_VALID] = skip_count == 2'd2;
    if (skip_count == 2'd2 && skip_b < skip_a) begin
      new_repair[FR_REP_C0_LSB+:FR_PCOL_W] = skip_b;
      new_repair[FR_REP_C1_LSB+:FR_PCOL_W] = skip_a;
    end else begin
      new_repair[FR_REP_C0_LSB+:FR_PCOL_W] = skip_a;
      new_repair[FR_REP_C1_LSB+:FR_PCOL_W] = skip_b;
    end

    // a bad spare loses its entry when its row moved to the other spare
    keep_row0 = old_row_valid[0] &
        ~(spare_bad[0] & build_row_valid[1] & (build_row[FR_ROW_W+:FR_ROW_W] == old_row0));
    keep_row1 = old_row_valid[1] &
        ~(spare_bad[1] & build_row_valid[0] & (build_row[0+:FR_ROW_W] == old_row1));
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
      width <= {WIDTH_W{1'b0}};
      old_repair <= {FR_REP_W{1'b0}};
      spare_bad <= 2'b00;
      any_record <= 1'b0;
      build_unrepairable <= 1'b0;
      build_has_skip <= 1'b0;
      build_two_skips <= 1'b0;
      build_skip_low <= {FR_PCOL_W{1'b0}};
      build_skip_high <= {FR_PCOL_W{1'b0}};
      build_row_valid <= 2'b00;
      build_row <= {2 * FR_ROW_W{1'b0}};
      done_q <= 1'b0;
      status_q <= FR_BR_UNTESTED;
      repair_q <= {FR_REP_W{1'b0}};
      changed_q <= 1'b0;
    end else begin
      done_q <= 1'b0;

      if (fail_valid) any_record <= 1'b1;
      spare_bad <= spare_bad_next;

      if (mb_step_start) begin
        state <= ST_ACTIVE;
        idle <= start_idle;
        width <= start_width;
        old_repair <= cur_repair;
        any_record <= 1'b0;
      end else begin
        case (state)
          ST_ACTIVE: if (mb_step_end) state <= ST_DRAIN;
          ST_DRAIN:  if (idle) state <= ST_BUILD;
 else if (settled) state <= ST_ALLOC;
          ST_ALLOC:  if (alloc_done) state <= ST_BUILD;
          ST_BUILD: begin
            state <= ST_RESULT;
            build_unrepairable <= fail_unrepairable;
            build_has_skip <= |skip_all;
            build_two_skips <= skip_low != skip_high;
            build_skip_low <= skip_low;
            build_skip_high <= skip_high;
            build_row_valid <= spare_new_valid;
            build_row <= spare_new_row;
            if (pick_first_valid) begin
              if (spare_good[0]) begin
                build_row_valid[0] <= 1'b1;
                build_row[0+:FR_ROW_W] <= pick_row_first;
                if (pick_second_valid && spare_good[1]) begin
                  build_row_valid[1] <= 1'b1;
                  build_row[FR_ROW_W+:FR_ROW_W] <= pick_row_second;
                end
              end else begin
                build_row_valid[1] <= 1'b1;
                build_row[FR_ROW_W+:FR_ROW_W] <= pick_row_first;
              end
            end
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
          default:   state <= ST_IDLE;
        endcase
      end
    end
  end

  assign br_done = done_q;
  assign br_status = status_q;
  assign br_repair = repair_q;
  assign br_changed = changed_q;

endmodule
