// Plays one group's repair maps from $readmemh files into its fr_bira, one fail record per cycle.
module fr_bira_tb_player #(
    parameter GROUP = 0,
    parameter NUM_MEMS = 8,
    parameter [32*16-1:0] MEM_LIST = {32 * 16{1'b0}},
    parameter MAP_DEPTH = 8192,
    parameter RECORD_DEPTH = 1 << 20,
    parameter DONE_TIMEOUT = 4000
) (
    input  wire clk,
    input  wire rst_n,
    input  wire go,
    output reg  finished
);

  `include "fr_mem.vh"

  // map word: tail, lead, record count, first record, step, old repair
  localparam MAP_W = 128;
  localparam MAP_TAIL_LSB = 0;
  localparam MAP_LEAD_LSB = 4;
  localparam MAP_COUNT_LSB = 8;
  localparam MAP_FIRST_LSB = 32;
  localparam MAP_STEP_LSB = 56;
  localparam MAP_REPAIR_LSB = 60;

  // record word: failing bits, row, hit, idle cycles after it
  localparam RECORD_W = 168;
  localparam RECORD_ROW_LSB = 144;
  localparam RECORD_HIT_LSB = 155;
  localparam RECORD_GAP_LSB = 157;

  localparam [1:0] STATE_IDLE = 2'd0;
  localparam [1:0] STATE_PLAY = 2'd1;
  localparam [1:0] STATE_WAIT = 2'd2;
  localparam [1:0] STATE_NEXT = 2'd3;

  reg [MAP_W-1:0] maps[0:MAP_DEPTH-1];
  reg [RECORD_W-1:0] records[0:RECORD_DEPTH-1];

  reg [FR_STEP_W-1:0] mb_step;
  reg mb_step_start;
  reg mb_step_end;
  reg [FR_REP_W-1:0] cur_repair;
  reg gf_valid;
  reg [FR_ROW_W-1:0] gf_row;
  reg [FR_DATA_MAX-1:0] gf_bits;
  reg [1:0] gf_hit;
  wire br_done;
  wire [1:0] br_status;
  wire [FR_REP_W-1:0] br_repair;
  wire br_changed;

  fr_bira #(
      .GROUP   (GROUP),
      .NUM_MEMS(NUM_MEMS),
      .MEM_LIST(MEM_LIST)
  ) u_bira (
      .clk          (clk),
      .rst_n        (rst_n),
      .mb_step      (mb_step),
      .mb_step_start(mb_step_start),
      .mb_step_end  (mb_step_end),
      .cur_repair   (cur_repair),
      .gf_valid     (gf_valid),
      .gf_row       (gf_row),
      .gf_bits      (gf_bits),
      .gf_hit       (gf_hit),
      .br_done      (br_done),
      .br_status    (br_status),
      .br_repair    (br_repair),
      .br_changed   (br_changed)
  );

  // stimulus and result files
  string  map_file;
  string  record_file;
  string  result_file;
  integer map_count;
  integer result_fd;

  // A group with no +count plays nothing and finishes at once.
  initial begin
    map_count = 0;
    result_fd = 0;
    if ($value$plusargs($sformatf("count%0d=%%d", GROUP), map_count) && map_count > 0) begin
      if (map_count > MAP_DEPTH) $fatal(1, "too many maps");
      if (!$value$plusargs($sformatf("maps%0d=%%s", GROUP), map_file)) $fatal(1, "no +maps file");
      if (!$value$plusargs($sformatf("records%0d=%%s", GROUP), record_file))
        $fatal(1, "no +records file");
      if (!$value$plusargs($sformatf("results%0d=%%s", GROUP), result_file))
        $fatal(1, "no +results file");
      $readmemh(map_file, maps);
      $readmemh(record_file, records);
      result_fd = $fopen(result_file, "w");
      if (result_fd == 0) $fatal(1, "cannot open the result file");
    end
  end

  reg [1:0] state;
  integer map_index;
  integer record_index;
  integer records_left;
  integer idle;
  integer tail;
  integer waited;
  integer stray;
  reg [MAP_W-1:0] map_word;
  reg [RECORD_W-1:0] record_word;

  // One cycle of the step: an idle cycle, the next record, or the step end. The last record
  // is followed by tail idle cycles, and a tail of 0 ends the step in the record's own cycle.
  task automatic play_cycle;
    if (idle != 0) begin
      idle = idle - 1;
    end else if (records_left != 0) begin
      record_word = records[record_index];
      gf_valid <= 1'b1;
      gf_row   <= record_word[RECORD_ROW_LSB+:FR_ROW_W];
      gf_bits  <= record_word[FR_DATA_MAX-1:0];
      gf_hit   <= record_word[RECORD_HIT_LSB+:2];
      record_index = record_index + 1;
      records_left = records_left - 1;
      if (records_left != 0) begin
        idle = record_word[RECORD_GAP_LSB+:4];
      end else if (tail == 0) begin
        mb_step_end <= 1'b1;
        state <= STATE_WAIT;
      end else begin
        idle = tail - 1;
      end
    end else begin
      mb_step_end <= 1'b1;
      state <= STATE_WAIT;
    end
  endtask

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= STATE_IDLE;
      finished <= 1'b0;
      mb_step <= {FR_STEP_W{1'b0}};
      mb_step_start <= 1'b0;
      mb_step_end <= 1'b0;
      cur_repair <= {FR_REP_W{1'b0}};
      gf_valid <= 1'b0;
      gf_row <= {FR_ROW_W{1'b0}};
      gf_bits <= {FR_DATA_MAX{1'b0}};
      gf_hit <= 2'd0;
      map_index = 0;
      record_index = 0;
      records_left = 0;
      idle = 0;
      tail = 0;
      waited = 0;
      stray = 0;
    end else begin
      // a result outside the wait for it: a second pulse or one before the step end
      if (br_done && state != STATE_WAIT) stray = stray + 1;

      mb_step_start <= 1'b0;
      mb_step_end <= 1'b0;
      gf_valid <= 1'b0;
      gf_bits <= {FR_DATA_MAX{1'b0}};
      case (state)
        STATE_IDLE: begin
          if (go && map_index < map_count) begin
            map_word = maps[map_index];
            mb_step <= map_word[MAP_STEP_LSB+:FR_STEP_W];
            cur_repair <= map_word[MAP_REPAIR_LSB+:FR_REP_W];
            mb_step_start <= 1'b1;
            record_index = map_word[MAP_FIRST_LSB+:24];
            records_left = map_word[MAP_COUNT_LSB+:24];
            idle = map_word[MAP_LEAD_LSB+:4];
            tail = map_word[MAP_TAIL_LSB+:4];
            waited = 0;
            state <= STATE_PLAY;
            play_cycle();
          end else if (go && !finished) begin
            if (result_fd != 0) begin
              $fwrite(result_fd, "stray %0d\n", stray);
              $fclose(result_fd);
            end
            finished <= 1'b1;
          end
        end
        STATE_PLAY: play_cycle();
        STATE_WAIT: begin
          waited = waited + 1;
          if (br_done) begin
            $fwrite(result_fd, "%0h %0h %0h %0h %0h\n", map_index, br_status, br_repair,
                    br_changed, waited);
            idle = 2;
            state <= STATE_NEXT;
          end else if (waited > DONE_TIMEOUT) begin
            $fwrite(result_fd, "%0h ff 0 0 %0h\n", map_index, waited);
            idle = 2;
            state <= STATE_NEXT;
          end
        end
        default: begin
          if (idle != 0) begin
            idle = idle - 1;
          end else begin
            map_index = map_index + 1;
            state <= STATE_IDLE;
          end
        end
      endcase
    end
  end

endmodule
