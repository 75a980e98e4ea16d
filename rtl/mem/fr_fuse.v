// Fuse controller. It keeps the repair image of every memory, merges the BIRA
// results into it at each step end and then reloads the whole repair chain
// from it. After reset and on RELOAD it rebuilds the image from the OTP
// records, and on PROGRAM it appends the changed repairs to the array as one
// pass. The OTP work runs in fr_fuse_seq and the chain shift in fr_fuse_chain.
module fr_fuse (
    clk,
    rst_n,
    otp_addr,
    otp_bit,
    otp_prog,
    otp_sense,
    otp_rdata,
    rc_shift,
    rc_si,
    rc_so,
    mb_step,
    mbist_busy,
    br_done,
    br_status,
    br_repair,
    br_changed,
    cur_repair,
    fu_step_done,
    repair_done,
    tap_wr_fuse,
    tap_wr_fuse_data,
    seg_fuse_rd,
    tap_wr_bira,
    tap_wr_bira_data,
    seg_bira_rd,
    fuse_full,
    fuse_prog_err,
    fuse_flag_any,
    unrepairable_any
);

  `include "fr_mem.vh"
  `include "fr_seg.vh"
  `include "fr_build.vh"

  parameter NUM_MEMS = 8;
  parameter [32*16-1:0] MEM_LIST = {32 * 16{1'b0}};

  `include "fr_mem_fn.vh"

  input wire clk;
  input wire rst_n;

  // OTP macro
  output wire [FR_OTP_ADDR_W-1:0] otp_addr;
  output wire [FR_OTP_BIT_W-1:0] otp_bit;
  output wire otp_prog;
  output wire otp_sense;
  input wire [FR_OTP_WORD_W-1:0] otp_rdata;

  // repair chain
  output wire rc_shift;
  output wire rc_si;
  // The chain return and the BIRA changed flag carry nothing the image needs.
  /* verilator lint_off UNUSEDSIGNAL */
  input wire rc_so;
  /* verilator lint_on UNUSEDSIGNAL */

  // MBIST steps and BIRA results
  input wire [FR_STEP_W-1:0] mb_step;
  input wire mbist_busy;
  input wire [FR_NUM_GROUPS-1:0] br_done;
  input wire [2*FR_NUM_GROUPS-1:0] br_status;
  input wire [FR_REP_W*FR_NUM_GROUPS-1:0] br_repair;
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [FR_NUM_GROUPS-1:0] br_changed;
  /* verilator lint_on UNUSEDSIGNAL */
  output wire [FR_REP_W*FR_NUM_GROUPS-1:0] cur_repair;
  output wire fu_step_done;
  output wire repair_done;

  // segment network
  input wire tap_wr_fuse;
  input wire [FR_SEG_FUSE_WR_W-1:0] tap_wr_fuse_data;
  output wire [FR_SEG_FUSE_W-1:0] seg_fuse_rd;
  input wire tap_wr_bira;
  input wire [FR_SEG_BIRA_WR_W-1:0] tap_wr_bira_data;
  output wire [FR_SEG_BIRA_W-1:0] seg_bira_rd;

  output wire fuse_full;
  output wire fuse_prog_err;
  output wire fuse_flag_any;
  output wire unrepairable_any;

  localparam GROUP_REP_W = FR_REP_W * FR_NUM_GROUPS;
  localparam STATUS_W = 2;

  // segment fields
  reg [FR_OTP_PULSE_W-1:0] pulse_width_q;
  reg [FR_OTP_SENSE_W-1:0] sense_width_q;
  reg refused_q;
  reg [FR_BR_MEM_SEL_W-1:0] mem_sel_q;

  // step end
  reg [FR_NUM_GROUPS-1:0] step_done_q;
  reg step_end_q;
  reg step_shift_q;

  wire seq_busy;
  wire seq_repair_done;
  wire [FR_REC_SLOT_W-1:0] seq_records;
  wire seq_full;
  wire seq_prog_err;
  wire seq_chain_start;
  wire [FR_MEM_IDX_W-1:0] seq_rd_mem;
  wire seq_img_clear;
  wire [NUM_MEMS-1:0] seq_rep_we;
  wire [FR_REP_W-1:0] seq_rep_wdata;
  wire [NUM_MEMS-1:0] seq_flag_set;
  wire [NUM_MEMS-1:0] seq_flag_clr;
  wire [NUM_MEMS-1:0] seq_changed_clr;

  wire chain_busy;
  wire chain_done;
  wire [FR_MEM_IDX_W-1:0] chain_rd_mem;

  // image views
  wire [STATUS_W*NUM_MEMS-1:0] image_status;
  wire [NUM_MEMS-1:0] image_changed;
  wire [NUM_MEMS-1:0] image_flag;
  wire [NUM_MEMS-1:0] image_unrepairable;
  wire [GROUP_REP_W*NUM_MEMS-1:0] cur_select;
  wire [FR_REP_W*NUM_MEMS-1:0] port_select;
  wire [(FR_REP_W+2)*NUM_MEMS-1:0] view_select;

  wire [FR_MEM_IDX_W-1:0] rd_mem = chain_busy ? chain_rd_mem : seq_rd_mem;

  // repair image
  genvar m;
  generate
    for (m = 0; m < NUM_MEMS; m = m + 1) begin : g_image
      localparam GROUP = fr_ml_group(m);
      localparam integer STEP_INDEX = fr_ml_step(m);
      localparam [FR_STEP_W-1:0] STEP = STEP_INDEX[FR_STEP_W-1:0];

      wire in_step = (mb_step == STEP);
      wire result_we = br_done[GROUP] && in_step;
      wire [STATUS_W-1:0] result_status = br_status[STATUS_W*GROUP+:STATUS_W];
      wire result_repaired = result_we && (result_status == FR_BR_REPAIRED);

      reg [FR_REP_W-1:0] repair_q;
      reg [STATUS_W-1:0] status_q;
      reg changed_q;
      reg flag_q;

      always @(posedge clk) begin
        if (seq_img_clear) repair_q <= {FR_REP_W{1'b0}};
        else if (seq_rep_we[m]) repair_q <= seq_rep_wdata;
        else if (result_repaired) repair_q <= br_repair[FR_REP_W*GROUP+:FR_REP_W];
      end

      // A new repair from a step end wins over the clear of a pass in flight.
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          status_q <= FR_BR_UNTESTED;
          changed_q <= 1'b0;
          flag_q <= 1'b0;
        end else begin
          if (seq_img_clear) status_q <= FR_BR_UNTESTED;
          else if (result_we) status_q <= result_status;

          if (seq_img_clear) changed_q <= 1'b0;
          else if (result_repaired) changed_q <= 1'b1;
          else if (seq_changed_clr[m]) changed_q <= 1'b0;

          if (seq_img_clear || seq_flag_clr[m]) flag_q <= 1'b0;
          else if (seq_flag_set[m]) flag_q <= 1'b1;
        end
      end

      assign image_status[STATUS_W*m+:STATUS_W] = status_q;
      assign image_changed[m] = changed_q;
      assign image_flag[m] = flag_q;
      assign image_unrepairable[m] = (status_q == FR_BR_UNREPAIRABLE);

      assign cur_select[GROUP_REP_W*m+:GROUP_REP_W] =
          in_step ? ({{(GROUP_REP_W - FR_REP_W) {1'b0}}, repair_q} << (FR_REP_W * GROUP)) : {GROUP_REP_W{1'b0}};
      assign port_select[FR_REP_W*m+:FR_REP_W] = (rd_mem == m) ? repair_q : {FR_REP_W{1'b0}};
      assign view_select[(FR_REP_W+2)*m+:FR_REP_W+2] =
          (mem_sel_q == m) ? {flag_q, changed_q, repair_q} : {(FR_REP_W + 2) {1'b0}};
    end
  endgenerate

  // image read muxes
  reg [GROUP_REP_W-1:0] cur_repair_mux;
  reg [FR_REP_W-1:0] rd_repair;
  reg [FR_REP_W+1:0] view_mux;
  integer i;
  always @(*) begin
    cur_repair_mux = {GROUP_REP_W{1'b0}};
    rd_repair = {FR_REP_W{1'b0}};
    view_mux = {(FR_REP_W + 2) {1'b0}};
    for (i = 0; i < NUM_MEMS; i = i + 1) begin
      cur_repair_mux = cur_repair_mux | cur_select[GROUP_REP_W*i+:GROUP_REP_W];
      rd_repair = rd_repair | port_select[FR_REP_W*i+:FR_REP_W];
      view_mux = view_mux | view_select[(FR_REP_W+2)*i+:FR_REP_W+2];
    end
  end

  // segment writes
  wire write_program = tap_wr_fuse_data[FR_FU_PROGRAM];
  wire write_reload = tap_wr_fuse_data[FR_FU_RELOAD];
  wire [FR_OTP_PULSE_W-1:0] write_pulse = tap_wr_fuse_data[FR_FU_PULSE_LSB+:FR_FU_PULSE_W];
  wire [FR_OTP_SENSE_W-1:0] write_sense = tap_wr_fuse_data[FR_FU_SENSE_LSB+:FR_FU_SENSE_W];
  wire write_same = (write_pulse == pulse_width_q) && (write_sense == sense_width_q);
  wire write_ignored = !write_program && !write_reload && write_same;
  wire write_refused = seq_busy || mbist_busy || (write_program && (FR_HAS_PROGRAM == 0));
  wire write_accept = tap_wr_fuse && !write_ignored && !write_refused;
  wire program_start = write_accept && write_program && (FR_HAS_PROGRAM != 0);
  wire reload_start = write_accept && write_reload;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pulse_width_q <= FR_FU_PULSE_RESET;
      sense_width_q <= FR_FU_SENSE_RESET;
      refused_q <= 1'b0;
      mem_sel_q <= {FR_BR_MEM_SEL_W{1'b0}};
    end else begin
      if (write_accept) begin
        pulse_width_q <= write_pulse;
        sense_width_q <= write_sense;
        refused_q <= 1'b0;
      end else if (tap_wr_fuse && !write_ignored) begin
        refused_q <= 1'b1;
      end
      if (tap_wr_bira) mem_sel_q <= tap_wr_bira_data[FR_BR_MEM_SEL_LSB+:FR_BR_MEM_SEL_W];
    end
  end

  // step end: every group reports once, then the chain is reloaded
  wire [FR_NUM_GROUPS-1:0] step_done_all = step_done_q | br_done;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      step_done_q  <= {FR_NUM_GROUPS{1'b0}};
      step_end_q   <= 1'b0;
      step_shift_q <= 1'b0;
    end else begin
      step_end_q  <= &step_done_all;
      step_done_q <= (&step_done_all) ? {FR_NUM_GROUPS{1'b0}} : step_done_all;
      if (step_end_q) step_shift_q <= 1'b1;
      else if (chain_done) step_shift_q <= 1'b0;
    end
  end

  fr_fuse_seq #(
      .NUM_MEMS(NUM_MEMS)
  ) u_seq (
      .clk          (clk),
      .rst_n        (rst_n),
      .reload_start (reload_start),
      .program_start(program_start),
      .pulse_width  (pulse_width_q),
      .sense_width  (sense_width_q),
      .changed      (image_changed),
      .chain_busy   (chain_busy),
      .chain_done   (chain_done),
      .chain_start  (seq_chain_start),
      .rd_mem       (seq_rd_mem),
      .rd_repair    (rd_repair),
      .img_clear    (seq_img_clear),
      .rep_we       (seq_rep_we),
      .rep_wdata    (seq_rep_wdata),
      .flag_set     (seq_flag_set),
      .flag_clr     (seq_flag_clr),
      .changed_clr  (seq_changed_clr),
      .seq_busy     (seq_busy),
      .repair_done  (seq_repair_done),
      .records      (seq_records),
      .full         (seq_full),
      .prog_err     (seq_prog_err),
      .otp_addr     (otp_addr),
      .otp_bit      (otp_bit),
      .otp_prog     (otp_prog),
      .otp_sense    (otp_sense),
      .otp_rdata    (otp_rdata)
  );

  fr_fuse_chain #(
      .NUM_MEMS(NUM_MEMS),
      .MEM_LIST(MEM_LIST)
  ) u_chain (
      .clk        (clk),
      .rst_n      (rst_n),
      .chain_start(step_end_q || seq_chain_start),
      .chain_busy (chain_busy),
      .chain_done (chain_done),
      .rd_mem     (chain_rd_mem),
      .rd_repair  (rd_repair),
      .rc_shift   (rc_shift),
      .rc_si      (rc_si)
  );

  // segment read views
  wire [FR_MAX_MEMS-1:0] flags_wide;
  wire [STATUS_W*FR_MAX_MEMS-1:0] status_wide;

  generate
    for (m = 0; m < FR_MAX_MEMS; m = m + 1) begin : g_view
      if (m < NUM_MEMS) begin : g_mem
        assign flags_wide[m] = image_flag[m];
        assign status_wide[STATUS_W*m+:STATUS_W] = image_status[STATUS_W*m+:STATUS_W];
      end else begin : g_none
        assign flags_wide[m] = 1'b0;
        assign status_wide[STATUS_W*m+:STATUS_W] = {STATUS_W{1'b0}};
      end
    end
  endgenerate

  assign seg_fuse_rd = {
    {(FR_SEG_FUSE_W - FR_FU_FLAGS_LSB - FR_FU_FLAGS_W) {1'b0}},
    flags_wide,
    seq_records,
    seq_repair_done,
    refused_q,
    seq_prog_err,
    seq_full,
    seq_busy,
    sense_width_q,
    pulse_width_q,
    2'b00
  };

  assign seg_bira_rd = {
    {(FR_SEG_BIRA_W - FR_BR_FLAG - 1) {1'b0}}, view_mux, status_wide, mem_sel_q
  };

  assign cur_repair = cur_repair_mux;
  assign fu_step_done = chain_done && step_shift_q;
  assign repair_done = seq_repair_done;
  assign fuse_full = seq_full;
  assign fuse_prog_err = seq_prog_err;
  assign fuse_flag_any = |image_flag;
  assign unrepairable_any = |image_unrepairable;

endmodule
