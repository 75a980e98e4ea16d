// Online repair analysis of one BIRA engine: failing-row table, must-repair
// rules and spare state. The row match and bitmap merge are the only
// single-cycle loop; counts and column votes are taken on a registered copy
// and decided one cycle after the merge. A fail that merged while the
// decision on the fails before it was still open is taken back when that
// decision allocates a spare, and merges again once no rule applies, so every
// fail sees the table exactly as the one-at-a-time algorithm leaves it. A
// fifth row may sit in the table while its own rules run, and one more slot
// holds the fail merged behind it.
module fr_bira_tab (
    clk,
    rst_n,
    start,
    spare_free_init,
    free_cols_init,
    spare_bad,
    spare_bad_next,
    in_valid,
    in_row,
    in_bits,
    slot_valid,
    slot_row,
    slot_bits,
    slot_older,
    new_skip,
    spare_new_valid,
    spare_new_row,
    free_rows,
    free_cols,
    unrepairable,
    settled
);

  parameter SLOTS = 6;
  parameter COLS = 146;
  parameter ROW_W = 11;
  parameter HAS_ROWS = 1;
  parameter QUEUE_DEPTH = 8;

  localparam QUEUE_PTR_W = $clog2(QUEUE_DEPTH);
  localparam QUEUE_W = ROW_W + COLS;
  localparam TABLE_ROWS = 4;

  input wire clk;
  input wire rst_n;
  input wire start;
  input wire [1:0] spare_free_init;
  input wire [1:0] free_cols_init;
  input wire [1:0] spare_bad;
  input wire [1:0] spare_bad_next;

  // mapped fail
  input wire in_valid;
  input wire [ROW_W-1:0] in_row;
  input wire [COLS-1:0] in_bits;

  // table and spare state
  output reg [SLOTS-1:0] slot_valid;
  output reg [SLOTS*ROW_W-1:0] slot_row;
  output reg [SLOTS*COLS-1:0] slot_bits;
  output reg [SLOTS*SLOTS-1:0] slot_older;
  output reg [COLS-1:0] new_skip;
  output reg [1:0] spare_new_valid;
  output reg [2*ROW_W-1:0] spare_new_row;
  output wire [1:0] free_rows;
  output reg [1:0] free_cols;
  output reg unrepairable;
  output wire settled;

  genvar g;

  // fail merged last cycle, not yet confirmed
  reg ev_valid;
  reg [SLOTS-1:0] ev_slot;
  reg ev_created;
  reg [ROW_W-1:0] ev_row;
  reg [COLS-1:0] ev_bits;
  reg [COLS-1:0] ev_pre;

  // fail taken back, merged again first
  reg retry_valid;
  reg [ROW_W-1:0] retry_row;
  reg [COLS-1:0] retry_bits;

  // fails that arrived while the merge was held
  reg [QUEUE_W-1:0] queue[0:QUEUE_DEPTH-1];
  reg [QUEUE_PTR_W-1:0] queue_head;
  reg [QUEUE_PTR_W-1:0] queue_tail;
  reg [QUEUE_PTR_W:0] queue_count;

  // counts of the table copy, and whether (and where first) a column fails
  // in more rows than there are free good spare rows
  reg [2*SLOTS-1:0] count_q;
  reg col_violate;
  reg [COLS-1:0] col_lowest;

  reg [1:0] spare_free;

  // free good spare rows
  wire [1:0] spare_good;
  assign spare_good = (HAS_ROWS != 0) ? (spare_free & ~spare_bad & ~spare_new_valid) : 2'b00;
  assign free_rows  = {1'b0, spare_good[0]} + {1'b0, spare_good[1]};

  // must-repair decision: every violating row, else the lowest violating column
  wire [SLOTS-1:0] row_take;
  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_row_take
      assign row_take[g] = slot_valid[g] & (count_q[2*g+:2] > free_cols);
    end
  endgenerate

  wire [COLS-1:0] col_take;
  wire [1:0] row_take_count;
  assign col_take = col_lowest & {COLS{~(|row_take)}};

  fr_bira_cnt #(
      .WIDTH(SLOTS)
  ) u_row_take_count (
      .bits (row_take),
      .count(row_take_count)
  );

  wire take;
  wire over;
  assign take = col_violate | (|row_take);
  assign over = ((|col_take) & (free_cols == 2'd0)) | (row_take_count > free_rows);

  // rows taken together get spares in table order
  reg [SLOTS-1:0] row_take_first;
  reg [SLOTS-1:0] row_take_second;
  reg [ROW_W-1:0] row_first;
  reg [ROW_W-1:0] row_second;
  reg older_taken;

  always @(*) begin : c_take_order
    integer i;
    integer j;
    for (i = 0; i < SLOTS; i = i + 1) begin
      older_taken = 1'b0;
      for (j = 0; j < SLOTS; j = j + 1) begin
        if (j != i) older_taken = older_taken | (row_take[j] & slot_older[j*SLOTS+i]);
      end
      row_take_first[i] = row_take[i] & ~older_taken;
    end
    row_take_second = row_take & ~row_take_first;
    row_first = {ROW_W{1'b0}};
    row_second = {ROW_W{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      row_first  = row_first | ({ROW_W{row_take_first[i]}} & slot_row[i*ROW_W+:ROW_W]);
      row_second = row_second | ({ROW_W{row_take_second[i]}} & slot_row[i*ROW_W+:ROW_W]);
    end
  end

  // spare rows after this decision
  reg [1:0] spare_new_valid_d;
  always @(*) begin
    spare_new_valid_d = spare_new_valid;
    if (HAS_ROWS != 0 && take && !over && row_take != {SLOTS{1'b0}}) begin
      if (spare_good[0]) begin
        spare_new_valid_d[0] = 1'b1;
        if (row_take_second != {SLOTS{1'b0}}) spare_new_valid_d[1] = 1'b1;
      end else begin
        spare_new_valid_d[1] = 1'b1;
      end
    end
  end

  wire [1:0] spare_good_d;
  wire [1:0] free_rows_d;
  assign spare_good_d = (HAS_ROWS != 0) ? (spare_free & ~spare_bad_next & ~spare_new_valid_d) : 2'b00;
  assign free_rows_d = {1'b0, spare_good_d[0]} + {1'b0, spare_good_d[1]};

  // merge source: the fail taken back, then the queue, then the input
  wire queue_empty;
  wire queue_full;
  wire from_retry;
  wire from_queue;
  wire from_input;
  assign queue_empty = queue_count == {(QUEUE_PTR_W + 1) {1'b0}};
  assign queue_full  = queue_count == QUEUE_DEPTH[QUEUE_PTR_W:0];
  assign from_retry  = retry_valid;
  assign from_queue  = ~retry_valid & ~queue_empty;
  assign from_input  = ~retry_valid & queue_empty & in_valid;

  wire [ROW_W-1:0] source_row;
  wire [COLS-1:0] source_bits;
  wire [QUEUE_W-1:0] queue_out;
  assign queue_out   = queue[queue_head];
  assign source_row  = from_retry ? retry_row : from_queue ? queue_out[COLS+:ROW_W] : in_row;
  assign source_bits = from_retry ? retry_bits : from_queue ? queue_out[0+:COLS] : in_bits;

  wire merge_go;
  wire pop;
  wire push;
  assign merge_go = ~take & ~unrepairable & (from_retry | from_queue | from_input);
  assign pop = merge_go & from_queue;
  assign push = in_valid & ~unrepairable & ~(take & over) & ~(merge_go & from_input);

  // row match and merge
  wire [COLS-1:0] merge_cols;
  assign merge_cols = source_bits & ~new_skip;

  reg [SLOTS-1:0] match;
  reg [SLOTS-1:0] free_first;
  reg seen_free;
  reg [COLS-1:0] match_bits;

  always @(*) begin : c_row_match
    integer i;
    seen_free  = 1'b0;
    match_bits = {COLS{1'b0}};
    for (i = 0; i < SLOTS; i = i + 1) begin
      match[i] = slot_valid[i] & (slot_row[i*ROW_W+:ROW_W] == source_row);
      free_first[i] = ~slot_valid[i] & ~seen_free;
      seen_free = seen_free | ~slot_valid[i];
      match_bits = match_bits | ({COLS{match[i]}} & slot_bits[i*COLS+:COLS]);
    end
  end

  wire row_has_spare;
  assign row_has_spare = (HAS_ROWS != 0) &
      ((spare_new_valid[0] & (spare_new_row[0+:ROW_W] == source_row)) |
       (spare_new_valid[1] & (spare_new_row[ROW_W+:ROW_W] == source_row)));

  wire merge_en;
  wire create;
  wire [SLOTS-1:0] merge_slot;
  wire [SLOTS-1:0] create_slot;
  wire no_slot;
  assign merge_en = merge_go & ~row_has_spare & (|merge_cols);
  assign merge_slot = match & {SLOTS{merge_en}};
  assign create = merge_en & ~(|match);
  assign create_slot = free_first & {SLOTS{create}};
  assign no_slot = create & (&slot_valid);

  // Rows confirmed by a decision with nothing left to take; a row added by the
  // fail merged last cycle is not one of them yet. Five rows left are a loss.
  reg [2:0] others_count;
  wire overflow;
  wire back_out;

  always @(*) begin : c_others
    integer i;
    others_count = 3'd0;
    for (i = 0; i < SLOTS; i = i + 1) begin
      others_count = others_count + {2'b00, slot_valid[i] & ~(ev_valid & ev_created & ev_slot[i])};
    end
  end

  assign overflow = ~take & (others_count > TABLE_ROWS[2:0]);
  assign back_out = ev_valid & take;

  // table after this cycle's decision, with a taken-back fail removed
  wire [SLOTS-1:0] restore;
  wire [SLOTS-1:0] keep;
  wire [ COLS-1:0] ev_added;
  assign restore = ev_slot & {SLOTS{back_out}};
  assign keep = slot_valid & ~row_take & ~(restore &{SLOTS{ev_created}});
  assign ev_added = ev_bits & ~ev_pre;

  reg [SLOTS*COLS-1:0] kept_bits;
  reg [SLOTS-1:0] kept_any;

  always @(*) begin : c_kept
    integer i;
    for (i = 0; i < SLOTS; i = i + 1) begin
      kept_bits[i*COLS+:COLS] = slot_bits[i*COLS+:COLS] & ~({COLS{restore[i]}} & ev_added) &
          ~col_take;
      kept_any[i] = |kept_bits[i*COLS+:COLS];
    end
  end

  // next counts and votes; which slots are kept and the taken-back fail are
  // applied after the count trees so the decision stays off their inputs
  wire [SLOTS*COLS-1:0] count_cols;
  wire [2*SLOTS-1:0] count_plain;
  wire [1:0] count_restored;
  wire [2*SLOTS-1:0] count_d;
  wire [COLS-1:0] col_violate_d;
  reg [COLS-1:0] col_below_d;
  wire ev_kept;
  assign ev_kept = |(restore & keep);

  fr_bira_cnt #(
      .WIDTH(COLS)
  ) u_count_restored (
      .bits (ev_pre & ~col_take),
      .count(count_restored)
  );

  generate
    for (g = 0; g < SLOTS; g = g + 1) begin : g_count
      assign count_cols[g*COLS+:COLS] = slot_bits[g*COLS+:COLS] & ~col_take;
      fr_bira_cnt #(
          .WIDTH(COLS)
      ) u_count (
          .bits (count_cols[g*COLS+:COLS]),
          .count(count_plain[2*g+:2])
      );
      assign count_d[2*g+:2] = ~keep[g] ? 2'd0 : restore[g] ? count_restored : count_plain[2*g+:2];
    end
    for (g = 0; g < COLS; g = g + 1) begin : g_vote
      reg [2:0] votes;
      always @(*) begin : c_votes
        integer i;
        votes = 3'd0;
        for (i = 0; i < SLOTS; i = i + 1) votes = votes + {2'b00, count_cols[i*COLS+g] & keep[i]};
        if (ev_kept && ev_added[g] && !col_take[g]) votes = votes - 3'd1;
      end
      assign col_violate_d[g] = votes > {1'b0, free_rows_d};
    end
  endgenerate

  // lowest violating column, ready for the next decision
  always @(*) begin : c_col_below
    integer step;
    col_below_d = col_violate_d << 1;
    for (step = 1; step < COLS; step = step * 2) col_below_d = col_below_d | (col_below_d << step);
  end

  assign settled = unrepairable | (~in_valid & ~ev_valid & ~retry_valid & queue_empty & ~take);

  // control state
  always @(posedge clk or negedge rst_n) begin : s_control
    integer i;
    integer j;
    if (!rst_n) begin
      slot_valid <= {SLOTS{1'b0}};
      slot_older <= {SLOTS * SLOTS{1'b0}};
      ev_valid <= 1'b0;
      ev_slot <= {SLOTS{1'b0}};
      ev_created <= 1'b0;
      retry_valid <= 1'b0;
      queue_head <= {QUEUE_PTR_W{1'b0}};
      queue_tail <= {QUEUE_PTR_W{1'b0}};
      queue_count <= {(QUEUE_PTR_W + 1) {1'b0}};
      count_q <= {2 * SLOTS{1'b0}};
      col_violate <= 1'b0;
      col_lowest <= {COLS{1'b0}};
      new_skip <= {COLS{1'b0}};
      spare_free <= 2'b00;
      spare_new_valid <= 2'b00;
      spare_new_row <= {2 * ROW_W{1'b0}};
      free_cols <= 2'd0;
      unrepairable <= 1'b0;
    end else if (start) begin
      slot_valid <= {SLOTS{1'b0}};
      ev_valid <= 1'b0;
      retry_valid <= 1'b0;
      queue_head <= {QUEUE_PTR_W{1'b0}};
      queue_tail <= {QUEUE_PTR_W{1'b0}};
      queue_count <= {(QUEUE_PTR_W + 1) {1'b0}};
      count_q <= {2 * SLOTS{1'b0}};
      col_violate <= 1'b0;
      col_lowest <= {COLS{1'b0}};
      new_skip <= {COLS{1'b0}};
      spare_free <= spare_free_init;
      spare_new_valid <= 2'b00;
      spare_new_row <= {2 * ROW_W{1'b0}};
      free_cols <= free_cols_init;
      unrepairable <= 1'b0;
    end else begin
      slot_valid <= (keep & kept_any) | create_slot;

      for (i = 0; i < SLOTS; i = i + 1) begin
        for (j = 0; j < SLOTS; j = j + 1) begin
          if (i != j) begin
            if (create_slot[j]) slot_older[i*SLOTS+j] <= 1'b1;
            else if (create_slot[i]) slot_older[i*SLOTS+j] <= 1'b0;
          end
        end
      end

      ev_valid <= merge_en;
      ev_slot <= merge_slot | create_slot;
      ev_created <= create;
      if (back_out) retry_valid <= 1'b1;
      else if (merge_go && from_retry) retry_valid <= 1'b0;

      if (push && !pop) queue_count <= queue_count + 1'b1;
      else if (pop && !push) queue_count <= queue_count - 1'b1;
      if (push) queue_tail <= queue_tail + 1'b1;
      if (pop) queue_head <= queue_head + 1'b1;

      count_q <= count_d;
      col_violate <= |col_violate_d;
      col_lowest <= col_violate_d & ~col_below_d;

      if (take && !over) begin
        new_skip  <= new_skip | col_take;
        free_cols <= free_cols - {1'b0, |col_take};
        if (HAS_ROWS != 0 && row_take != {SLOTS{1'b0}}) begin
          if (spare_good[0]) begin
            spare_new_valid[0] <= 1'b1;
            spare_new_row[0+:ROW_W] <= row_first;
            if (row_take_second != {SLOTS{1'b0}}) begin
              spare_new_valid[1] <= 1'b1;
              spare_new_row[ROW_W+:ROW_W] <= row_second;
            end
          end else begin
            spare_new_valid[1] <= 1'b1;
            spare_new_row[ROW_W+:ROW_W] <= row_first;
          end
        end
      end

      // Each allocation holds back at most two fails (the one taken back and the
      // one that could not merge), so eight entries cover all four spares. A
      // full queue would still end the analysis as unrepairable.
      unrepairable <= unrepairable | (take & over) | overflow | no_slot |
          (push & queue_full & ~pop);
    end
  end

  // table contents
  always @(posedge clk) begin : s_contents
    integer i;
    for (i = 0; i < SLOTS; i = i + 1) begin
      if (create_slot[i]) begin
        slot_bits[i*COLS+:COLS]  <= merge_cols;
        slot_row[i*ROW_W+:ROW_W] <= source_row;
      end else begin
        slot_bits[i*COLS+:COLS] <= kept_bits[i*COLS+:COLS] | ({COLS{merge_slot[i]}} & merge_cols);
      end
    end
    if (merge_go) begin
      ev_row  <= source_row;
      ev_bits <= merge_cols;
      ev_pre  <= match_bits;
    end
    if (back_out) begin
      retry_row  <= ev_row;
      retry_bits <= ev_bits;
    end
    if (push) queue[queue_tail] <= {in_row, in_bits};
  end

endmodule
