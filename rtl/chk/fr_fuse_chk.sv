// Assertions for fr_fuse: OTP strobe rules, chain ownership and the step end handshake
module fr_fuse_chk #(
    parameter NUM_MEMS = 8,
    parameter [32*16-1:0] MEM_LIST = {32 * 16{1'b0}}
) (
    input wire clk,
    input wire rst_n,
    input wire [6:0] otp_addr,
    input wire [4:0] otp_bit,
    input wire otp_prog,
    input wire otp_sense,
    input wire [31:0] otp_rdata,
    input wire rc_shift,
    input wire mbist_busy,
    input wire [3:0] br_done,
    input wire fu_step_done,
    input wire [7:0] pulse_width_q,
    input wire [3:0] sense_width_q,
    input wire repair_done,
    input wire reload_start,
    input wire tap_wr_fuse,
    input wire [13:0] tap_wr_fuse_data,
    input wire [63:0] seg_fuse_rd,
    input wire tap_wr_bira,
    input wire [3:0] tap_wr_bira_data,
    input wire [95:0] seg_bira_rd
);

  `include "fr_mem.vh"
  `include "fr_build.vh"
  `include "fr_seg.vh"
  `include "fr_axi.vh"
  `include "fr_mem_fn.vh"

  localparam CHAIN_LEN = fr_rep_offset(NUM_MEMS, FR_HAS_ROW_REPAIR);
  localparam integer STEP_END_LIMIT = CHAIN_LEN + 8;
  localparam [9:0] STEP_END_BOUND = STEP_END_LIMIT[9:0];

  // Checks start once a clock edge has been seen in reset, because the state
  // before it is random. Edges at time zero do not count. They come from
  // initial values settling, and a reset net that starts low leaves the flops
  // behind it unreset until a real clock edge.
  logic reset_seen_q;
  initial reset_seen_q = 1'b0;
  always @(posedge clk) begin
    if (!rst_n && $time != 0) reset_seen_q <= 1'b1;
  end
  wire checking = rst_n && reset_seen_q;

  // The OTP line rules hold across rst_n as well. They look two samples back,
  // so they start two edges after the first edge in reset.
  logic [1:0] otp_seen_q;
  initial otp_seen_q = 2'b00;
  always @(posedge clk) otp_seen_q <= {otp_seen_q[0], reset_seen_q};
  wire otp_checking = otp_seen_q[1];

  // Edges since rst_n was sampled low, held at 4 while it stays low. A reset
  // clears the lines at the third or fourth of them.
  logic [2:0] reset_edges_q;
  logic zero_due_q;
  initial begin
    reset_edges_q = 3'd0;
    zero_due_q = 1'b0;
  end
  always @(posedge clk) begin
    if (reset_edges_q == 3'd4) reset_edges_q <= rst_n ? 3'd0 : 3'd4;
    else if (reset_edges_q != 3'd0) reset_edges_q <= reset_edges_q + 3'd1;
    else if (!rst_n && $time != 0) reset_edges_q <= 3'd1;
    zero_due_q <= (reset_edges_q == 3'd3);
  end
  wire reset_clear = (reset_edges_q >= 3'd3) && (otp_addr == '0) && (otp_bit == '0);

  // previous samples of the OTP lines, [1] two samples back
  logic [6:0] last_addr_q;
  logic [4:0] last_bit_q;
  logic [1:0] last_prog_q;
  logic [1:0] last_sense_q;
  logic last_rst_n_q;
  always @(posedge clk) begin
    last_addr_q  <= otp_addr;
    last_bit_q   <= otp_bit;
    last_prog_q  <= {last_prog_q[0], otp_prog};
    last_sense_q <= {last_sense_q[0], otp_sense};
    last_rst_n_q <= rst_n;
  end

  // A strobe that rst_n drops falls between edges, so when the first sample
  // after a fall is in reset the window runs one sample longer.
  wire lines_moved = (otp_addr != last_addr_q) || (otp_bit != last_bit_q);
  wire prog_window = otp_prog || last_prog_q[0] || (last_prog_q[1] && !last_rst_n_q);
  wire sense_window = otp_sense || last_sense_q[0] || (last_sense_q[1] && !last_rst_n_q);
  wire strobe_rise = (otp_prog && !last_prog_q[0]) || (otp_sense && !last_sense_q[0]);

  // strobe lengths
  logic [8:0] prog_len_q;
  logic [8:0] sense_len_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prog_len_q  <= '0;
      sense_len_q <= '0;
    end else begin
      prog_len_q  <= otp_prog ? prog_len_q + 1'b1 : '0;
      sense_len_q <= otp_sense ? sense_len_q + 1'b1 : '0;
    end
  end

  wire [8:0] sense_expected = (sense_width_q < 2) ? 9'd2 : {5'd0, sense_width_q};

  // last sensed value of every word, and bits pulsed since
  logic [31:0] sensed[128];
  logic [31:0] pulsed[128];
  logic [127:0] sensed_valid;
  logic [6:0] sense_addr_q;
  logic sense_fell_q;
  initial begin
    sensed_valid = '0;
    for (int w = 0; w < 128; w++) pulsed[w] = '0;
  end
  always @(posedge clk) begin
    if (otp_sense) sense_addr_q <= otp_addr;
    sense_fell_q <= !otp_sense && $past(otp_sense);
    if (sense_fell_q) begin
      sensed[sense_addr_q] <= otp_rdata;
      sensed_valid[sense_addr_q] <= 1'b1;
      pulsed[sense_addr_q] <= '0;
    end
    if (otp_prog && !$past(otp_prog)) pulsed[otp_addr][otp_bit] <= 1'b1;
  end

  // step end bookkeeping
  logic [3:0] collected_q;
  logic [9:0] step_wait_q;
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collected_q <= '0;
      step_wait_q <= '0;
    end else begin
      collected_q <= fu_step_done ? '0 : collected_q | br_done;
      step_wait_q <= (&collected_q && !fu_step_done) ? step_wait_q + 1'b1 : '0;
    end
  end

  a_strobe_exclusive :
  assert property (@(posedge clk) disable iff (!checking) !(otp_prog && otp_sense));

  a_idle_between :
  assert property (@(posedge clk) disable iff (!checking) (otp_prog && !$past(
      otp_prog
  ) |-> !$past(
      otp_sense
  )) and(otp_sense && !$past(
      otp_sense
  ) |-> !$past(
      otp_prog
  )));

  // lines held from the cycle before a strobe rises until one cycle after it falls
  a_prog_address_stable :
  assert property (@(posedge clk) disable iff (!otp_checking) prog_window |-> !lines_moved);

  a_sense_address_stable :
  assert property (@(posedge clk) disable iff (!otp_checking) sense_window |-> otp_addr == last_addr_q);

  // Between operations the lines move only in the cycle before a strobe
  // rises, or to zero when a reset clears them.
  a_idle_lines :
  assert property (@(posedge clk) disable iff (!otp_checking)
      lines_moved && !reset_clear |=> strobe_rise || !rst_n);

  // zero from the fourth edge after a reset until the first operation
  a_reset_zero :
  assert property (@(posedge clk) disable iff (!otp_checking)
      zero_due_q |-> reset_clear || lines_moved || otp_prog || otp_sense);

  a_pulse_width :
  assert property (@(posedge clk) disable iff (!checking) (!otp_prog && $past(
      otp_prog
  )) |-> prog_len_q == {1'b0, pulse_width_q});

  a_sense_width :
  assert property (@(posedge clk) disable iff (!checking) (!otp_sense && $past(
      otp_sense
  )) |-> sense_len_q == sense_expected);

  a_pulse_reads_zero :
  assert property (@(posedge clk) disable iff (!checking) (otp_prog && !$past(
      otp_prog
  )) |-> sensed_valid[otp_addr] && !sensed[otp_addr][otp_bit] && !pulsed[otp_addr][otp_bit]);

  if (FR_HAS_PROGRAM == 0) begin : g_reload_only
    a_no_program :
    assert property (@(posedge clk) disable iff (!checking) !otp_prog);
  end

  // chain ownership
  a_chain_owner :
  assert property (@(posedge clk) disable iff (!checking) rc_shift |-> !repair_done || mbist_busy);

  a_run_with_repair :
  assert property (@(posedge clk) disable iff (!checking) mbist_busy |-> repair_done);

  a_reload_drops_done :
  assert property (@(posedge clk) disable iff (!checking) reload_start |=> !repair_done);

  a_chain_between_steps :
  assert property (@(posedge clk) disable iff (!checking) (rc_shift && mbist_busy) |-> &collected_q);

  a_group_done_once :
  assert property (@(posedge clk) disable iff (!checking) (br_done & collected_q) == 4'b0);

  a_step_done_once :
  assert property (@(posedge clk) disable iff (!checking) fu_step_done |-> &collected_q);

  a_step_done_bound :
  assert property (@(posedge clk) disable iff (!checking) step_wait_q <= STEP_END_BOUND);

  // Update timing. The read views must show an update's effect FR_UPD_GAP
  // cycles after its pulse at the latest, where the first read after an AXI
  // UPDATE response samples them. The refusal may be decided in the pulse cycle
  // or the one after, so the busy flags of both are recorded.
  wire [FR_FU_PULSE_W-1:0] view_pulse = seg_fuse_rd[FR_FU_PULSE_LSB+:FR_FU_PULSE_W];
  wire [FR_FU_SENSE_W-1:0] view_sense = seg_fuse_rd[FR_FU_SENSE_LSB+:FR_FU_SENSE_W];
  wire view_busy = seg_fuse_rd[FR_FU_BUSY];
  wire view_full = seg_fuse_rd[FR_FU_FULL];
  wire view_prog_err = seg_fuse_rd[FR_FU_PROG_ERR];
  wire view_refused = seg_fuse_rd[FR_FU_REFUSED];
  wire view_repair_done = seg_fuse_rd[FR_FU_REPAIR_DONE];
  wire [FR_FU_FLAGS_W-1:0] view_flags = seg_fuse_rd[FR_FU_FLAGS_LSB+:FR_FU_FLAGS_W];

  wire [FR_FU_PULSE_W-1:0] write_pulse = tap_wr_fuse_data[FR_FU_PULSE_LSB+:FR_FU_PULSE_W];
  wire [FR_FU_SENSE_W-1:0] write_sense = tap_wr_fuse_data[FR_FU_SENSE_LSB+:FR_FU_SENSE_W];
  wire write_program = tap_wr_fuse_data[FR_FU_PROGRAM];
  wire write_reload = tap_wr_fuse_data[FR_FU_RELOAD];
  wire write_ignored = !write_program && !write_reload && (write_pulse == view_pulse) &&
      (write_sense == view_sense);

  logic [FR_UPD_GAP-1:0] fuse_age_q;
  logic [FR_UPD_GAP-1:0] bira_age_q;
  logic ignored_q;
  logic program_q;
  logic reload_q;
  logic [FR_FU_PULSE_W-1:0] pulse_q;
  logic [FR_FU_SENSE_W-1:0] sense_q;
  logic [FR_FU_PULSE_W-1:0] old_pulse_q;
  logic [FR_FU_SENSE_W-1:0] old_sense_q;
  logic old_refused_q;
  logic [1:0] busy_seen_q;
  logic [1:0] mbist_seen_q;
  logic busy_next_q;
  logic results_cleared_q;
  logic [FR_BR_MEM_SEL_W-1:0] mem_sel_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fuse_age_q <= '0;
      bira_age_q <= '0;
      ignored_q <= 1'b0;
      program_q <= 1'b0;
      reload_q <= 1'b0;
      pulse_q <= '0;
      sense_q <= '0;
      old_pulse_q <= '0;
      old_sense_q <= '0;
      old_refused_q <= 1'b0;
      busy_seen_q <= '0;
      mbist_seen_q <= '0;
      busy_next_q <= 1'b0;
      results_cleared_q <= 1'b0;
      mem_sel_q <= '0;
    end else begin
      fuse_age_q <= {fuse_age_q[FR_UPD_GAP-2:0], tap_wr_fuse};
      bira_age_q <= {bira_age_q[FR_UPD_GAP-2:0], tap_wr_bira};
      if (tap_wr_fuse) begin
        ignored_q <= write_ignored;
        program_q <= write_program;
        reload_q <= write_reload;
        pulse_q <= write_pulse;
        sense_q <= write_sense;
        old_pulse_q <= view_pulse;
        old_sense_q <= view_sense;
        old_refused_q <= view_refused;
        busy_seen_q <= {1'b0, view_busy};
        mbist_seen_q <= {1'b0, mbist_busy};
        results_cleared_q <= 1'b0;
      end else begin
        if (fuse_age_q[0]) begin
          busy_seen_q[1] <= view_busy;
          mbist_seen_q[1] <= mbist_busy;
          busy_next_q <= view_busy;
        end
        if (!view_full && !view_prog_err) results_cleared_q <= 1'b1;
      end
      if (tap_wr_bira) mem_sel_q <= tap_wr_bira_data[FR_BR_MEM_SEL_LSB+:FR_BR_MEM_SEL_W];
    end
  end

  wire fuse_due = fuse_age_q[FR_UPD_GAP-1];
  wire program_missing = program_q && (FR_HAS_PROGRAM == 0);
  wire may_refuse = (|busy_seen_q) || (|mbist_seen_q) || program_missing;
  wire must_refuse = (&busy_seen_q) || (&mbist_seen_q) || program_missing;
  wire fields_kept = (view_pulse == old_pulse_q) && (view_sense == old_sense_q);

  a_update_spacing :
  assert property (@(posedge clk) disable iff (!checking)
      (tap_wr_fuse || tap_wr_bira) |=> !(tap_wr_fuse || tap_wr_bira) [* FR_UPD_GAP - 1]);

  a_ignored_update :
  assert property (@(posedge clk) disable iff (!checking)
      fuse_due && ignored_q |-> view_refused == old_refused_q && fields_kept);

  a_refused_update :
  assert property (@(posedge clk) disable iff (!checking)
      fuse_due && !ignored_q && view_refused |-> may_refuse && fields_kept);

  a_accepted_update :
  assert property (@(posedge clk) disable iff (!checking)
      fuse_due && !ignored_q && !view_refused |-> !must_refuse && view_pulse == pulse_q &&
      view_sense == sense_q);

  // BUSY rises in the cycle after an accepted PROGRAM or RELOAD.
  a_action_busy :
  assert property (@(posedge clk) disable iff (!checking)
      fuse_due && (program_q || reload_q) && !view_refused |-> busy_next_q);

  a_reload_drops_repair_done :
  assert property (@(posedge clk) disable iff (!checking)
      fuse_due && reload_q && !view_refused |-> !view_repair_done);

  a_program_clears_results :
  assert property (@(posedge clk) disable iff (!checking)
      fuse_due && program_q && !view_refused |-> results_cleared_q || (!view_full && !view_prog_err));

  // BIRA view: MEM_SEL as written, and the memory it selects shown at once
  wire [FR_BR_MEM_SEL_W-1:0] view_mem_sel = seg_bira_rd[FR_BR_MEM_SEL_LSB+:FR_BR_MEM_SEL_W];
  wire view_flag = seg_bira_rd[FR_BR_FLAG];

  a_mem_sel_shown :
  assert property (@(posedge clk) disable iff (!checking)
      bira_age_q[FR_UPD_GAP-1] |-> view_mem_sel == mem_sel_q);

  a_selected_memory_view :
  assert property (@(posedge clk) disable iff (!checking)
      (view_mem_sel < NUM_MEMS) ? (view_flag == view_flags[view_mem_sel]) :
      (seg_bira_rd[FR_BR_FLAG:FR_BR_REPAIR_LSB] == '0));

endmodule

bind fr_fuse fr_fuse_chk #(
    .NUM_MEMS(NUM_MEMS),
    .MEM_LIST(MEM_LIST)
) u_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .otp_addr        (otp_addr),
    .otp_bit         (otp_bit),
    .otp_prog        (otp_prog),
    .otp_sense       (otp_sense),
    .otp_rdata       (otp_rdata),
    .rc_shift        (rc_shift),
    .mbist_busy      (mbist_busy),
    .br_done         (br_done),
    .fu_step_done    (fu_step_done),
    .pulse_width_q   (pulse_width_q),
    .sense_width_q   (sense_width_q),
    .repair_done     (repair_done),
    .reload_start    (reload_start),
    .tap_wr_fuse     (tap_wr_fuse),
    .tap_wr_fuse_data(tap_wr_fuse_data),
    .seg_fuse_rd     (seg_fuse_rd),
    .tap_wr_bira     (tap_wr_bira),
    .tap_wr_bira_data(tap_wr_bira_data),
    .seg_bira_rd     (seg_bira_rd)
);
