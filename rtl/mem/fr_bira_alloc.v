// Final spare allocation of one BIRA engine. While the table lists its columns
// (lowest first) each column is kept with the entries it fails in; after the
// must-repair rules every entry has at most two columns, so eight columns are
// enough. The six orders are then tried one letter per cycle: a letter covers
// the first uncovered entry in table order with its row or its lowest
// uncovered column, and the first order that covers every entry is kept.
module fr_bira_alloc (
    clk,
    rst_n,
    clear,
    ext_found,
    ext_col,
    ext_member,
    start,
    entry_valid,
    entry_older,
    free_rows,
    free_cols,
    done,
    success,
    row_pick_first,
    row_pick_second,
    col_picks,
    col_pick_list
);

  parameter ENTRIES = 5;
  parameter COL_W = 8;
  parameter HAS_ROWS = 1;

  localparam LIST = 8;
  localparam LIST_W = 4;

  // letters of RRCC, RCRC, RCCR, CRRC, CRCR, CCRR, first letter in bit 3
  localparam [23:0] ORDERS = {4'b0011, 4'b0101, 4'b0110, 4'b1001, 4'b1010, 4'b1100};
  localparam [2:0] FIRST_ORDER = (HAS_ROWS != 0) ? 3'd0 : 3'd5;
  localparam [2:0] LAST_ORDER = 3'd5;
  localparam [2:0] LETTERS = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire clear;

  // column list from the table
  input wire ext_found;
  input wire [COL_W-1:0] ext_col;
  input wire [ENTRIES-1:0] ext_member;

  input wire start;
  input wire [ENTRIES-1:0] entry_valid;
  input wire [ENTRIES*ENTRIES-1:0] entry_older;
  input wire [1:0] free_rows;
  input wire [1:0] free_cols;

  output reg done;
  output reg success;
  output reg [ENTRIES-1:0] row_pick_first;
  output reg [ENTRIES-1:0] row_pick_second;
  output reg [1:0] col_picks;
  output reg [2*COL_W-1:0] col_pick_list;

  // column list
  reg [LIST_W-1:0] list_count;
  reg member_due;
  reg [LIST*COL_W-1:0] list_col;
  reg [LIST*ENTRIES-1:0] list_member;

  // search state
  reg busy;
  reg [2:0] order;
  reg [2:0] letter;
  reg [1:0] rows_used;
  reg [LIST-1:0] col_taken;

  // uncovered entries and the first of them in table order
  reg [ENTRIES-1:0] uncovered;
  reg [ENTRIES-1:0] target;

  always @(*) begin : c_uncovered
    integer e;
    integer o;
    integer i;
    reg left;
    reg earlier;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      left = 1'b0;
      for (i = 0; i < LIST; i = i + 1) begin
        left = left | (list_member[i*ENTRIES+e] & ~col_taken[i] & (i < list_count));
      end
      uncovered[e] = entry_valid[e] & ~row_pick_first[e] & ~row_pick_second[e] & left;
    end
    for (e = 0; e < ENTRIES; e = e + 1) begin
      earlier = 1'b0;
      for (o = 0; o < ENTRIES; o = o + 1) begin
        if (o != e) earlier = earlier | (uncovered[o] & entry_older[o*ENTRIES+e]);
      end
      target[e] = uncovered[e] & ~earlier;
    end
  end

  // lowest uncovered column of the target
  reg [ LIST-1:0] target_col;
  reg [COL_W-1:0] target_addr;

  always @(*) begin : c_target_col
    integer i;
    reg seen;
    seen = 1'b0;
    target_addr = {COL_W{1'b0}};
    for (i = 0; i < LIST; i = i + 1) begin
      target_col[i] = ~seen & ~col_taken[i] & (i < list_count) &
          (|(list_member[i*ENTRIES+:ENTRIES] & target));
      seen = seen | target_col[i];
      target_addr = target_addr | ({COL_W{target_col[i]}} & list_col[i*COL_W+:COL_W]);
    end
  end

  wire letter_is_row;
  wire row_left;
  wire col_left;
  assign letter_is_row = ORDERS[4*order+3-{1'b0, letter[1:0]}];
  assign row_left = rows_used < free_rows;
  assign col_left = col_picks < free_cols;

  // column list capture
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_count <= {LIST_W{1'b0}};
      member_due <= 1'b0;
    end else if (clear) begin
      list_count <= {LIST_W{1'b0}};
      member_due <= 1'b0;
    end else begin
      member_due <= ext_found;
      if (ext_found && list_count < LIST[LIST_W-1:0]) list_count <= list_count + 1'b1;
    end
  end

  // list contents, read only below list_count
  always @(posedge clk) begin
    if (ext_found && list_count < LIST[LIST_W-1:0])
      list_col[list_count[2:0]*COL_W+:COL_W] <= ext_col;
    if (member_due) list_member[(list_count[2:0]-3'd1)*ENTRIES+:ENTRIES] <= ext_member;
  end

  // order search
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      order <= 3'd0;
      letter <= 3'd0;
      rows_used <= 2'd0;
      col_taken <= {LIST{1'b0}};
      row_pick_first <= {ENTRIES{1'b0}};
      row_pick_second <= {ENTRIES{1'b0}};
      col_picks <= 2'd0;
      col_pick_list <= {2 * COL_W{1'b0}};
      done <= 1'b0;
      success <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy <= 1'b1;
        order <= FIRST_ORDER;
        letter <= 3'd0;
        rows_used <= 2'd0;
        col_taken <= {LIST{1'b0}};
        row_pick_first <= {ENTRIES{1'b0}};
        row_pick_second <= {ENTRIES{1'b0}};
        col_picks <= 2'd0;
        success <= 1'b0;
      end else if (busy) begin
        if (uncovered == {ENTRIES{1'b0}}) begin
          busy <= 1'b0;
          done <= 1'b1;
          success <= 1'b1;
        end else if (letter == LETTERS) begin
          if (order == LAST_ORDER) begin
            busy <= 1'b0;
            done <= 1'b1;
          end else begin
            order <= order + 3'd1;
            letter <= 3'd0;
            rows_used <= 2'd0;
            col_taken <= {LIST{1'b0}};
            row_pick_first <= {ENTRIES{1'b0}};
            row_pick_second <= {ENTRIES{1'b0}};
            col_picks <= 2'd0;
          end
        end else begin
          letter <= letter + 3'd1;
          if (letter_is_row && row_left) begin
            rows_used <= rows_used + 2'd1;
            if (rows_used == 2'd0) row_pick_first <= target;
            else row_pick_second <= target;
          end else if (!letter_is_row && col_left) begin
            col_taken <= col_taken | target_col;
            col_picks <= col_picks + 2'd1;
            if (col_picks == 2'd0) col_pick_list[0+:COL_W] <= target_addr;
            else col_pick_list[COL_W+:COL_W] <= target_addr;
          end
        end
      end
    end
  end

endmodule
