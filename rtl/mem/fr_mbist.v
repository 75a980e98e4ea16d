// Microcoded March sequencer. A START runs the program once per step over the
// largest row and column range of the step's memories, one operation per cycle
// with no gap between operations, addresses or elements. Every command is sent
// again one and two cycles later, so collars compare without an address
// pipeline, and after each step we wait for the fuse controller.
module fr_mbist (
    clk,
    rst_n,
    repair_done,
    tap_wr_mbist,
    tap_wr_mbist_data,
    seg_mbist_rd,
    mem_fail,
    mb_test,
    mb_run_start,
    mb_step,
    mb_step_start,
    mb_step_end,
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
    fu_step_done,
    mbist_busy,
    mbist_done,
    mbist_fail
);

  `include "fr_mem.vh"
  `include "fr_seg.vh"

  parameter NUM_MEMS = 8;
  parameter [32*16-1:0] MEM_LIST = {32 * 16{1'b0}};

  `include "fr_mem_fn.vh"

  input wire clk;
  input wire rst_n;
  input wire repair_done;

  // segment network
  input wire tap_wr_mbist;
  input wire [FR_SEG_MBIST_WR_W-1:0] tap_wr_mbist_data;
  output wire [FR_SEG_MBIST_W-1:0] seg_mbist_rd;
  input wire [FR_MAX_MEMS-1:0] mem_fail;

  // step control
  output wire mb_test;
  output wire mb_run_start;
  output wire [FR_STEP_W-1:0] mb_step;
  output wire mb_step_start;
  output wire mb_step_end;

  // command broadcast
  output wire mb_cmd_en;
  output wire mb_cmd_we;
  output wire [FR_ROW_W-1:0] mb_cmd_row;
  output wire [FR_COL_W-1:0] mb_cmd_col;
  output wire [FR_DATA_MAX-1:0] mb_cmd_data;

  // read compare, delayed for latency 1 and 2
  output wire mb_rd1_en;
  output wire [FR_ROW_W-1:0] mb_rd1_row;
  output wire [FR_COL_W-1:0] mb_rd1_col;
  output wire [FR_DATA_MAX-1:0] mb_rd1_exp;
  output wire mb_rd2_en;
  output wire [FR_ROW_W-1:0] mb_rd2_row;
  output wire [FR_COL_W-1:0] mb_rd2_col;
  output wire [FR_DATA_MAX-1:0] mb_rd2_exp;

  input wire fu_step_done;
  output wire mbist_busy;
  output wire mbist_done;
  output wire mbist_fail;

  localparam NUM_STEPS = fr_ml_num_steps(0);
  localparam integer LAST_STEP_INT = NUM_STEPS - 1;
  localparam [FR_STEP_W-1:0] LAST_STEP = LAST_STEP_INT[FR_STEP_W-1:0];
  localparam [FR_INS_ADDR_W-1:0] LAST_INS = {FR_INS_ADDR_W{1'b1}};
  localparam BG_WORD_W = FR_MB_BG_DATA_W;
  localparam BG_TOP_W = FR_DATA_MAX - (FR_BG_WORDS - 1) * BG_WORD_W;

  // The last read of a step is compared at the collar three cycles after it
  // leaves the sequencer (command register, latency 2) and registered at the
  // group a cycle later, so the step end waits this long after the last issue.
  localparam DRAIN_W = 2;
  localparam [DRAIN_W-1:0] DRAIN_LAST = 2'd3;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_SETUP = 3'd1;
  localparam [2:0] ST_START = 3'd2;
  localparam [2:0] ST_RUN = 3'd3;
  localparam [2:0] ST_DRAIN = 3'd4;
  localparam [2:0] ST_WAIT = 3'd5;

  // Segment updates are taken in two cycles. The first registers the update
  // and whether it changes a field, the second refuses or applies it. The
  // update bus keeps pulses FR_UPD_GAP (4) apart, so nothing meets in between.
  reg upd_q;
  reg [FR_SEG_MBIST_WR_W-1:0] upd_data_q;
  reg upd_changed_q;

  wire wr_start = upd_data_q[FR_MB_START];
  wire wr_ins_write = upd_data_q[FR_MB_INS_WRITE];
  wire [FR_MB_INS_ADDR_W-1:0] wr_ins_addr = upd_data_q[FR_MB_INS_ADDR_LSB+:FR_MB_INS_ADDR_W];
  wire [FR_MB_INS_DATA_W-1:0] wr_ins_data = upd_data_q[FR_MB_INS_DATA_LSB+:FR_MB_INS_DATA_W];
  wire wr_bg_write = upd_data_q[FR_MB_BG_WRITE];
  wire [FR_MB_BG_INDEX_W-1:0] wr_bg_index = upd_data_q[FR_MB_BG_INDEX_LSB+:FR_MB_BG_INDEX_W];
  wire [FR_MB_BG_DATA_W-1:0] wr_bg_data = upd_data_q[FR_MB_BG_DATA_LSB+:FR_MB_BG_DATA_W];

  // instruction store, background and the segment's write fields
  reg [FR_INS_W*FR_INS_DEPTH-1:0] ins_store_q;
  reg [FR_DATA_MAX-1:0] bg_q;
  reg [FR_MB_INS_ADDR_W-1:0] ins_addr_q;
  reg [FR_MB_BG_INDEX_W-1:0] bg_index_q;
  reg refused_q;

  // run state
  reg [2:0] state_q;
  reg busy_q;
  reg done_q;
  reg fail_q;
  reg [FR_STEP_W-1:0] step_q;
  reg run_start_q;
  reg step_start_q;
  reg step_end_q;
  reg [DRAIN_W-1:0] drain_q;

  // INS_DATA and BG_DATA read the addressed words, so they count as changed
  // when the update differs from those words.
  wire [FR_INS_W-1:0] ins_view = ins_store_q[FR_INS_W*ins_addr_q+:FR_INS_W];
  reg [BG_WORD_W-1:0] bg_view;

  always @(*) begin
    case (bg_index_q)
      3'd0: bg_view = bg_q[0+:BG_WORD_W];
      3'd1: bg_view = bg_q[BG_WORD_W+:BG_WORD_W];
      3'd2: bg_view = bg_q[2*BG_WORD_W+:BG_WORD_W];
      3'd3: bg_view = bg_q[3*BG_WORD_W+:BG_WORD_W];
      3'd4: bg_view = {{(BG_WORD_W - BG_TOP_W) {1'b0}}, bg_q[FR_DATA_MAX-1:4*BG_WORD_W]};
      default: bg_view = {BG_WORD_W{1'b0}};
    endcase
  end

  wire [FR_MB_INS_ADDR_W-1:0] tap_ins_addr = tap_wr_mbist_data[FR_MB_INS_ADDR_LSB+:FR_MB_INS_ADDR_W];
  wire [FR_MB_INS_DATA_W-1:0] tap_ins_data = tap_wr_mbist_data[FR_MB_INS_DATA_LSB+:FR_MB_INS_DATA_W];
  wire [FR_MB_BG_INDEX_W-1:0] tap_bg_index = tap_wr_mbist_data[FR_MB_BG_INDEX_LSB+:FR_MB_BG_INDEX_W];
  wire [FR_MB_BG_DATA_W-1:0] tap_bg_data = tap_wr_mbist_data[FR_MB_BG_DATA_LSB+:FR_MB_BG_DATA_W];
  wire tap_changed = (tap_ins_addr != ins_addr_q) || (tap_ins_data != ins_view) ||
      (tap_bg_index != bg_index_q) || (tap_bg_data != bg_view);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      upd_q <= 1'b0;
      upd_data_q <= {FR_SEG_MBIST_WR_W{1'b0}};
      upd_changed_q <= 1'b0;
    end else begin
      upd_q <= tap_wr_mbist;
      if (tap_wr_mbist) begin
        upd_data_q <= tap_wr_mbist_data;
        upd_changed_q <= tap_changed;
      end
    end
  end

  wire wr_action = wr_start || wr_ins_write || wr_bg_write;
  wire wr_update = upd_q && (wr_action || upd_changed_q);
  wire wr_refuse = wr_update && (busy_q || (wr_start && !repair_done));
  wire wr_accept = wr_update && !wr_refuse;
  wire run_go = wr_accept && wr_start;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ins_store_q <= {FR_INS_W * FR_INS_DEPTH{1'b0}};
      bg_q <= {FR_DATA_MAX{1'b0}};
      ins_addr_q <= {FR_MB_INS_ADDR_W{1'b0}};
      bg_index_q <= {FR_MB_BG_INDEX_W{1'b0}};
      refused_q <= 1'b0;
    end else begin
      if (wr_refuse) refused_q <= 1'b1;
      if (wr_accept) begin
        refused_q  <= 1'b0;
        ins_addr_q <= wr_ins_addr;
        bg_index_q <= wr_bg_index;
        if (wr_ins_write) ins_store_q[FR_INS_W*wr_ins_addr+:FR_INS_W] <= wr_ins_data;
        if (wr_bg_write) begin
          case (wr_bg_index)
            3'd0: bg_q[0+:BG_WORD_W] <= wr_bg_data;
            3'd1: bg_q[BG_WORD_W+:BG_WORD_W] <= wr_bg_data;
            3'd2: bg_q[2*BG_WORD_W+:BG_WORD_W] <= wr_bg_data;
            3'd3: bg_q[3*BG_WORD_W+:BG_WORD_W] <= wr_bg_data;
            3'd4: bg_q[FR_DATA_MAX-1:4*BG_WORD_W] <= wr_bg_data[BG_TOP_W-1:0];
            default: ;
          endcase
        end
      end
    end
  end

  // step ranges, constants per step
  wire [FR_ROW_W*FR_MAX_STEPS-1:0] row_last_table;
  wire [FR_COL_W*FR_MAX_STEPS-1:0] col_last_table;

  genvar s;
  generate
    for (s = 0; s < FR_MAX_STEPS; s = s + 1) begin : g_step
      localparam integer STEP_ROWS = s < NUM_STEPS ? fr_ml_step_rows(s) : 2;
      localparam integer STEP_COLS = s < NUM_STEPS ? 1 << fr_ml_step_colb(s) : 2;
      localparam integer ROW_LAST = STEP_ROWS - 1;
      localparam integer COL_LAST = STEP_COLS - 1;
      assign row_last_table[FR_ROW_W*s+:FR_ROW_W] = ROW_LAST[FR_ROW_W-1:0];
      assign col_last_table[FR_COL_W*s+:FR_COL_W] = COL_LAST[FR_COL_W-1:0];
    end
  endgenerate

  reg [FR_ROW_W-1:0] row_last_q;
  reg [FR_ROW_W-1:0] row_penult_q;
  reg [FR_COL_W-1:0] col_last_q;
  reg [FR_COL_W-1:0] col_penult_q;

  // program and address state
  reg [FR_INS_ADDR_W-1:0] pc_q;
  reg [FR_INS_W-1:0] ins_q;
  reg [FR_INS_W-1:0] ins_next_q;
  reg [1:0] op_q;
  reg op_last_q;
  reg [FR_ROW_W-1:0] row_q;
  reg [FR_COL_W-1:0] col_q;
  reg row_end_q;
  reg col_end_q;

  wire [FR_INS_NOPS_W-1:0] ins_ops = ins_q[FR_INS_NOPS_LSB+:FR_INS_NOPS_W];
  wire ins_down = ins_q[FR_INS_DOWN];
  wire ins_colfast = ins_q[FR_INS_COLFAST];
  wire [FR_INS_BG_W-1:0] ins_bg = ins_q[FR_INS_BG_LSB+:FR_INS_BG_W];
  wire ins_final = ins_q[FR_INS_END] || (pc_q == LAST_INS);
  wire op_read = ins_q[FR_INS_OPS_LSB+2*op_q+FR_INS_OP_READ];
  wire op_inv = ins_q[FR_INS_OPS_LSB+2*op_q+FR_INS_OP_INV];

  wire [FR_INS_ADDR_W-1:0] pc_next = pc_q + 1'b1;
  wire [FR_INS_W-1:0] ins_first = ins_store_q[0+:FR_INS_W];
  wire [FR_INS_W-1:0] ins_load = state_q == ST_START ? ins_first : ins_next_q;
  wire load_down = ins_load[FR_INS_DOWN];

  // one operation per cycle while running
  wire issue = state_q == ST_RUN;
  wire addr_step = issue && op_last_q;
  wire inner_end = ins_colfast ? col_end_q : row_end_q;
  wire outer_end = ins_colfast ? row_end_q : col_end_q;
  wire element_done = addr_step && inner_end && outer_end;
  wire program_done = element_done && ins_final;
  wire element_load = (state_q == ST_START) || (element_done && !ins_final);

  wire row_step = addr_step && (ins_colfast ? col_end_q : 1'b1);
  wire col_step = addr_step && (ins_colfast ? 1'b1 : row_end_q);
  wire row_wrap = row_end_q;
  wire col_wrap = col_end_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_last_q <= {FR_ROW_W{1'b0}};
      row_penult_q <= {FR_ROW_W{1'b0}};
      col_last_q <= {FR_COL_W{1'b0}};
      col_penult_q <= {FR_COL_W{1'b0}};
      pc_q <= {FR_INS_ADDR_W{1'b0}};
      ins_q <= {FR_INS_W{1'b0}};
      ins_next_q <= {FR_INS_W{1'b0}};
      op_q <= 2'd0;
      op_last_q <= 1'b0;
      row_q <= {FR_ROW_W{1'b0}};
      col_q <= {FR_COL_W{1'b0}};
      row_end_q <= 1'b0;
      col_end_q <= 1'b0;
    end else begin
      ins_next_q <= ins_store_q[FR_INS_W*pc_next+:FR_INS_W];

      if (state_q == ST_SETUP) begin
        row_last_q <= row_last_table[FR_ROW_W*step_q+:FR_ROW_W];
        row_penult_q <= row_last_table[FR_ROW_W*step_q+:FR_ROW_W] - 1'b1;
        col_last_q <= col_last_table[FR_COL_W*step_q+:FR_COL_W];
        col_penult_q <= col_last_table[FR_COL_W*step_q+:FR_COL_W] - 1'b1;
        pc_q <= {FR_INS_ADDR_W{1'b0}};
      end

      // new element: first address of its direction
      if (element_load) begin
        if (state_q != ST_START) pc_q <= pc_next;
        ins_q <= ins_load;
        op_q <= 2'd0;
        op_last_q <= ins_load[FR_INS_NOPS_LSB+:FR_INS_NOPS_W] == 2'd0;
        row_q <= load_down ? row_last_q : {FR_ROW_W{1'b0}};
        col_q <= load_down ? col_last_q : {FR_COL_W{1'b0}};
        row_end_q <= 1'b0;
        col_end_q <= 1'b0;
      end else if (issue && !program_done) begin
        // next operation at this address
        if (op_last_q) begin
          op_q <= 2'd0;
          op_last_q <= ins_ops == 2'd0;
        end else begin
          op_q <= op_q + 1'b1;
          op_last_q <= op_q + 1'b1 == ins_ops;
        end

        // next address, inner counter first
        if (row_step) begin
          if (row_wrap) begin
            row_q <= ins_down ? row_last_q : {FR_ROW_W{1'b0}};
            row_end_q <= 1'b0;
          end else begin
            row_q <= ins_down ? row_q - 1'b1 : row_q + 1'b1;
            row_end_q <= ins_down ? row_q == {{(FR_ROW_W - 1) {1'b0}}, 1'b1} : row_q == row_penult_q;
          end
        end
        if (col_step) begin
          if (col_wrap) begin
            col_q <= ins_down ? col_last_q : {FR_COL_W{1'b0}};
            col_end_q <= 1'b0;
          end else begin
            col_q <= ins_down ? col_q - 1'b1 : col_q + 1'b1;
            col_end_q <= ins_down ? col_q == {{(FR_COL_W - 1) {1'b0}}, 1'b1} : col_q == col_penult_q;
          end
        end
      end
    end
  end

  // background pattern of this address
  reg bg_flip;

  always @(*) begin
    case (ins_bg)
      FR_BG_CHECKER: bg_flip = row_q[0] ^ col_q[0];
      FR_BG_ROW_STRIPE: bg_flip = row_q[0];
      FR_BG_COL_STRIPE: bg_flip = col_q[0];
      default: bg_flip = 1'b0;
    endcase
  end

  // command register and its two delayed copies
  // The background cannot change during a run, so the command carries only
  // the inversion bit and the data is the background XOR that bit.
  reg cmd_en_q;
  reg cmd_we_q;
  reg [FR_ROW_W-1:0] cmd_row_q;
  reg [FR_COL_W-1:0] cmd_col_q;
  reg cmd_flip_q;
  reg rd1_en_q;
  reg [FR_ROW_W-1:0] rd1_row_q;
  reg [FR_COL_W-1:0] rd1_col_q;
  reg rd1_flip_q;
  reg rd2_en_q;
  reg [FR_ROW_W-1:0] rd2_row_q;
  reg [FR_COL_W-1:0] rd2_col_q;
  reg rd2_flip_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cmd_en_q   <= 1'b0;
      cmd_we_q   <= 1'b0;
      cmd_row_q  <= {FR_ROW_W{1'b0}};
      cmd_col_q  <= {FR_COL_W{1'b0}};
      cmd_flip_q <= 1'b0;
      rd1_en_q   <= 1'b0;
      rd1_row_q  <= {FR_ROW_W{1'b0}};
      rd1_col_q  <= {FR_COL_W{1'b0}};
      rd1_flip_q <= 1'b0;
      rd2_en_q   <= 1'b0;
      rd2_row_q  <= {FR_ROW_W{1'b0}};
      rd2_col_q  <= {FR_COL_W{1'b0}};
      rd2_flip_q <= 1'b0;
    end else begin
      cmd_en_q   <= issue;
      cmd_we_q   <= issue && !op_read;
      cmd_row_q  <= row_q;
      cmd_col_q  <= col_q;
      cmd_flip_q <= bg_flip ^ op_inv;

      rd1_en_q   <= cmd_en_q && !cmd_we_q;
      rd1_row_q  <= cmd_row_q;
      rd1_col_q  <= cmd_col_q;
      rd1_flip_q <= cmd_flip_q;

      rd2_en_q   <= rd1_en_q;
      rd2_row_q  <= rd1_row_q;
      rd2_col_q  <= rd1_col_q;
      rd2_flip_q <= rd1_flip_q;
    end
  end

  assign mb_cmd_en   = cmd_en_q;
  assign mb_cmd_we   = cmd_we_q;
  assign mb_cmd_row  = cmd_row_q;
  assign mb_cmd_col  = cmd_col_q;
  assign mb_cmd_data = bg_q ^ {FR_DATA_MAX{cmd_flip_q}};
  assign mb_rd1_en   = rd1_en_q;
  assign mb_rd1_row  = rd1_row_q;
  assign mb_rd1_col  = rd1_col_q;
  assign mb_rd1_exp  = bg_q ^ {FR_DATA_MAX{rd1_flip_q}};
  assign mb_rd2_en   = rd2_en_q;
  assign mb_rd2_row  = rd2_row_q;
  assign mb_rd2_col  = rd2_col_q;
  assign mb_rd2_exp  = bg_q ^ {FR_DATA_MAX{rd2_flip_q}};

  // run control
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q <= ST_IDLE;
      busy_q <= 1'b0;
      done_q <= 1'b0;
      fail_q <= 1'b0;
      step_q <= {FR_STEP_W{1'b0}};
      run_start_q <= 1'b0;
      step_start_q <= 1'b0;
      step_end_q <= 1'b0;
      drain_q <= {DRAIN_W{1'b0}};
    end else begin
      run_start_q  <= 1'b0;
      step_start_q <= 1'b0;
      step_end_q   <= 1'b0;

      case (state_q)
        ST_IDLE: begin
          if (run_go) begin
            state_q <= ST_SETUP;
            busy_q <= 1'b1;
            done_q <= 1'b0;
            fail_q <= 1'b0;
            step_q <= {FR_STEP_W{1'b0}};
            run_start_q <= 1'b1;
          end
        end

        ST_SETUP: begin
          state_q <= ST_START;
          step_start_q <= 1'b1;
        end

        ST_START: state_q <= ST_RUN;

        ST_RUN: begin
          if (program_done) begin
            state_q <= ST_DRAIN;
            drain_q <= {DRAIN_W{1'b0}};
          end
        end

        ST_DRAIN: begin
          drain_q <= drain_q + 1'b1;
          if (drain_q == DRAIN_LAST) begin
            state_q <= ST_WAIT;
            step_end_q <= 1'b1;
          end
        end

        ST_WAIT: begin
          // the fuse controller answers the step end, never the same cycle
          if (fu_step_done && !step_end_q) begin
            if (step_q == LAST_STEP) begin
              state_q <= ST_IDLE;
              busy_q  <= 1'b0;
              done_q  <= 1'b1;
              fail_q  <= |mem_fail;
            end else begin
              state_q <= ST_SETUP;
              step_q  <= step_q + 1'b1;
            end
          end
        end

        default: state_q <= ST_IDLE;
      endcase
    end
  end

  assign mb_test = busy_q;
  assign mb_run_start = run_start_q;
  assign mb_step = step_q;
  assign mb_step_start = step_start_q;
  assign mb_step_end = step_end_q;
  assign mbist_busy = busy_q;
  assign mbist_done = done_q;
  assign mbist_fail = fail_q;

  // read view
  reg [FR_SEG_MBIST_W-1:0] read_view;

  always @(*) begin
    read_view = {FR_SEG_MBIST_W{1'b0}};
    read_view[FR_MB_INS_ADDR_LSB+:FR_MB_INS_ADDR_W] = ins_addr_q;
    read_view[FR_MB_INS_DATA_LSB+:FR_MB_INS_DATA_W] = ins_view;
    read_view[FR_MB_BG_INDEX_LSB+:FR_MB_BG_INDEX_W] = bg_index_q;
    read_view[FR_MB_BG_DATA_LSB+:FR_MB_BG_DATA_W] = bg_view;
    read_view[FR_MB_BUSY] = busy_q;
    read_view[FR_MB_DONE] = done_q;
    read_view[FR_MB_FAIL] = fail_q;
    read_view[FR_MB_REFUSED] = refused_q;
    read_view[FR_MB_STEP_LSB+:FR_MB_STEP_W] = step_q;
    read_view[FR_MB_MEM_FAIL_LSB+:FR_MB_MEM_FAIL_W] = mem_fail;
  end

  assign seg_mbist_rd = read_view;

endmodule
