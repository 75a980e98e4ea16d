// Final spare allocation of one BIRA engine, after the last round. Every
// entry left has at most two columns, kept as its lowest and highest, so the
// orders run on the entry summaries. One letter is tried per cycle: it covers
// the first uncovered entry in table order with its row or with its lowest
// uncovered column, and the table's comparators mark every entry that the
// column covers. The first order that covers every entry is kept.
module fr_bira_alloc (
    clk,
    rst_n,
    clear,
    start,
    entry_cnt,
    entry_older,
    entry_lo,
    entry_hi,
    free_rows,
    free_cols,
    probe_on,
    probe,
    probe_lo,
    probe_hi,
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

  // letters of RRCC, RCRC, RCCR, CRRC, CRCR, CCRR, first letter in bit 3
  localparam [23:0] ORDERS = {4'b0011, 4'b0101, 4'b0110, 4'b1001, 4'b1010, 4'b1100};
  localparam [2:0] FIRST_ORDER = (HAS_ROWS != 0) ? 3'd0 : 3'd5;
  localparam [2:0] LAST_ORDER = 3'd5;
  localparam [2:0] LETTERS = 3'd4;

  input wire clk;
  input wire rst_n;
  input wire clear;
  input wire start;

  input wire [2*ENTRIES-1:0] entry_cnt;
  input wire [ENTRIES*ENTRIES-1:0] entry_older;
  input wire [ENTRIES*COL_W-1:0] entry_lo;
  input wire [ENTRIES*COL_W-1:0] entry_hi;
  input wire [1:0] free_rows;
  input wire [1:0] free_cols;

  // column probe into the table
  output reg probe_on;
  output reg [COL_W-1:0] probe;
  input wire [ENTRIES-1:0] probe_lo;
  input wire [ENTRIES-1:0] probe_hi;

  output reg done;
  output reg success;
  output reg [ENTRIES-1:0] row_pick_first;
  output reg [ENTRIES-1:0] row_pick_second;
  output reg [1:0] col_picks;
  output reg [2*COL_W-1:0] col_pick_list;

  reg [2:0] order;
  reg [2:0] letter;
  reg [1:0] rows_used;
  reg [ENTRIES-1:0] lo_covered;
  reg [ENTRIES-1:0] hi_covered;

  // uncovered entries and the first of them in table order
  reg [ENTRIES-1:0] lo_open;
  reg [ENTRIES-1:0] uncovered;
  reg [ENTRIES-1:0] target;

  always @(*) begin : c_target
    integer e;
    integer o;
    reg earlier;
    for (e = 0; e < ENTRIES; e = e + 1) begin
      lo_open[e] = (entry_cnt[2*e+:2] != 2'd0) & ~lo_covered[e];
      uncovered[e] = ~row_pick_first[e] & ~row_pick_second[e] &
          (lo_open[e] | ((entry_cnt[2*e+:2] == 2'd2) & ~hi_covered[e]));
    end
    for (e = 0; e < ENTRIES; e = e + 1) begin
      earlier = 1'b0;
      for (o = 0; o < ENTRIES; o = o + 1) begin
        if (o != e) earlier = earlier | (uncovered[o] & entry_older[o*ENTRIES+e]);
      end
      target[e] = uncovered[e] & ~earlier;
    end
    probe = {COL_W{1'b0}};
    for (e = 0; e < ENTRIES; e = e + 1) begin
      probe = probe | ({COL_W{target[e]}} &
          (lo_open[e] ? entry_lo[e*COL_W+:COL_W] : entry_hi[e*COL_W+:COL_W]));
    end
  end

  wire letter_is_row;
  wire row_left;
  wire col_left;
  assign letter_is_row = ORDERS[4*order+3-{1'b0, letter[1:0]}];
  assign row_left = rows_used < free_rows;
  assign col_left = col_picks < free_cols;

  // a column letter with a spare column left, in an order still running
  wire take_column;
  assign take_column = probe_on & (letter != LETTERS) & ~letter_is_row & col_left &
      (uncovered != {ENTRIES{1'b0}});

  // order search
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      probe_on <= 1'b0;
      order <= 3'd0;
      letter <= 3'd0;
      rows_used <= 2'd0;
      lo_covered <= {ENTRIES{1'b0}};
      hi_covered <= {ENTRIES{1'b0}};
      row_pick_first <= {ENTRIES{1'b0}};
      row_pick_second <= {ENTRIES{1'b0}};
      col_picks <= 2'd0;
      done <= 1'b0;
      success <= 1'b0;
    end else begin
      done <= 1'b0;
      if (clear) begin
        probe_on <= 1'b0;
      end else if (start) begin
        probe_on <= 1'b1;
        order <= FIRST_ORDER;
        letter <= 3'd0;
        rows_used <= 2'd0;
        lo_covered <= {ENTRIES{1'b0}};
        hi_covered <= {ENTRIES{1'b0}};
        row_pick_first <= {ENTRIES{1'b0}};
        row_pick_second <= {ENTRIES{1'b0}};
        col_picks <= 2'd0;
        success <= 1'b0;
      end else if (probe_on) begin
        if (uncovered == {ENTRIES{1'b0}}) begin
          probe_on <= 1'b0;
          done <= 1'b1;
          success <= 1'b1;
        end else if (letter == LETTERS) begin
          if (order == LAST_ORDER) begin
            probe_on <= 1'b0;
            done <= 1'b1;
          end else begin
            order <= order + 3'd1;
            letter <= 3'd0;
            rows_used <= 2'd0;
            lo_covered <= {ENTRIES{1'b0}};
            hi_covered <= {ENTRIES{1'b0}};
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
          end else if (take_column) begin
            lo_covered <= lo_covered | probe_lo;
            hi_covered <= hi_covered | probe_hi;
            col_picks  <= col_picks + 2'd1;
          end
        end
      end
    end
  end

  // picked columns, read only below col_picks
  always @(posedge clk) begin
    if (take_column) begin
      if (col_picks == 2'd0) col_pick_list[0+:COL_W] <= probe;
      else col_pick_list[COL_W+:COL_W] <= probe;
    end
  end

endmodule
