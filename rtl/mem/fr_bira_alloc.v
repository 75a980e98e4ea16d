// Final spare allocation over the settled failing-row table. The six orders
// are tried in turn, two cycles per letter: one picks the first entry in table
// order that still has an uncovered column, the next covers it with its row
// or its lowest uncovered column. The first order that leaves nothing
// uncovered is kept.
module fr_bira_alloc (
    clk,
    rst_n,
    start,
    slot_valid,
    slot_bits,
    slot_older,
    free_rows,
    free_cols,
    done,
    success,
    row_pick_first,
    row_pick_second,
    col_pick
);

  parameter SLOTS = 7;
  parameter COLS = 146;
  parameter HAS_ROWS = 1;

  // letters of RRCC, RCRC, RCCR, CRRC, CRCR, CCRR, first letter in bit 3
  localparam [23:0] ORDERS = {4'b0011, 4'b0101, 4'b0110, 4'b1001, 4'b1010, 4'b1100};
  localparam [2:0] FIRST_ORDER = (HAS_ROWS != 0) ? 3'd0 : 3'd5;
  localparam [2:0] LAST_ORDER = 3'd5;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [SLOTS-1:0] slot_valid;
  input wire [SLOTS*COLS-1:0] slot_bits;
  input wire [SLOTS*SLOTS-1:0] slot_older;
  input wire [1:0] free_rows;
  input wire [1:0] free_cols;

  output reg done;
  output reg success;
  output reg [SLOTS-1:0] row_pick_first;
  output reg [SLOTS-1:0] row_pick_second;
  output reg [COLS-1:0] col_pick;


  reg busy;
  reg pick_phase;
  reg [2:0] order;
  reg [2:0] letter;
  reg [1:0] rows_used;
  reg [1:0] cols_used;
  reg [SLOTS-1:0] row_covered;
  reg [SLOTS-1:0] target;

  // first uncovered entry in table order
  reg [SLOTS-1:0] uncovered;
  reg [SLOTS-1:0] first_uncovered;
  reg older_uncovered;

  always @(*) begin : c_uncovered
    integer i;
    integer j;
    for (i = 0; i < SLOTS; i = i + 1) begin
      uncovered[i] = slot_valid[i] & ~row_covered[i] & (|(slot_bits[i*COLS+:COLS] & ~col_pick));
    end
    for (i = 0; i < SLOTS; i = i + 1) begin
      older_uncovered = 1'b0;
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (j != i) older_uncovered = older_uncovered | (uncovered[j] & slot_older[j*SLOTS+i]);
      end
      first_uncovered[i] = uncovered[i] & ~older_uncovered;
    end
  end

  // lowest uncovered column of the target entry
  reg [COLS-1:0] target_cols;
  reg [COLS-1:0] below;
  reg [COLS-1:0] lowest_col;

  always @(*) begin : c_target_cols
    integer i;
    integer step;
    target_cols = {COLS{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      target_cols = target_cols | ({COLS{target[i]}} & slot_bits[i*COLS+:COLS]);
    end
    target_cols = target_cols & ~col_pick;
    below = target_cols << 1;
    for (step = 1; step < COLS; step = step * 2) below = below | (below << step);
    lowest_col = target_cols & ~below;
  end

  wire letter_is_row;
  wire row_left;
  wire col_left;
  assign letter_is_row = ORDERS[4*order+3-letter[1:0]];
  assign row_left = rows_used < free_rows;
  assign col_left = cols_used < free_cols;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy <= 1'b0;
      pick_phase <= 1'b0;
      order <= 3'd0;
      letter <= 3'd0;
      rows_used <= 2'd0;
      cols_used <= 2'd0;
      row_covered <= {SLOTS{1'b0}};
      target <= {SLOTS{1'b0}};
      col_pick <= {COLS{1'b0}};
      row_pick_first <= {SLOTS{1'b0}};
      row_pick_second <= {SLOTS{1'b0}};
      done <= 1'b0;
      success <= 1'b0;
    end else begin
      done <= 1'b0;
      if (start) begin
        busy <= 1'b1;
        pick_phase <= 1'b0;
        order <= FIRST_ORDER;
        letter <= 3'd0;
        rows_used <= 2'd0;
        cols_used <= 2'd0;
        row_covered <= {SLOTS{1'b0}};
        col_pick <= {COLS{1'b0}};
        row_pick_first <= {SLOTS{1'b0}};
        row_pick_second <= {SLOTS{1'b0}};
        success <= 1'b0;
      end else if (busy && !pick_phase) begin
        target <= first_uncovered;
        if (uncovered == {SLOTS{1'b0}}) begin
          busy <= 1'b0;
          done <= 1'b1;
          success <= 1'b1;
        end else if (letter == 3'd4) begin
          if (order == LAST_ORDER) begin
            busy <= 1'b0;
            done <= 1'b1;
            success <= 1'b0;
          end else begin
            order <= order + 3'd1;
            letter <= 3'd0;
            rows_used <= 2'd0;
            cols_used <= 2'd0;
            row_covered <= {SLOTS{1'b0}};
            col_pick <= {COLS{1'b0}};
            row_pick_first <= {SLOTS{1'b0}};
            row_pick_second <= {SLOTS{1'b0}};
          end
        end else begin
          pick_phase <= 1'b1;
        end
      end else if (busy) begin
        pick_phase <= 1'b0;
        letter <= letter + 3'd1;
        if (letter_is_row && row_left) begin
          row_covered <= row_covered | target;
          rows_used   <= rows_used + 2'd1;
          if (rows_used == 2'd0) row_pick_first <= target;
          else row_pick_second <= target;
        end else if (!letter_is_row && col_left) begin
          col_pick  <= col_pick | lowest_col;
          cols_used <= cols_used + 2'd1;
        end
      end
    end
  end

endmodule
