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
    input wire reload_start
);

  `include "fr_mem.vh"
  `include "fr_build.vh"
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

  a_prog_address_stable :
  assert property (@(posedge clk) disable iff (!checking) (otp_prog || $past(
      otp_prog
  )) |-> $stable(
      otp_addr
  ) && $stable(
      otp_bit
  ));

  a_sense_address_stable :
  assert property (@(posedge clk) disable iff (!checking) otp_sense |-> $stable(otp_addr));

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

endmodule

bind fr_fuse fr_fuse_chk #(
    .NUM_MEMS(NUM_MEMS),
    .MEM_LIST(MEM_LIST)
) u_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .otp_addr     (otp_addr),
    .otp_bit      (otp_bit),
    .otp_prog     (otp_prog),
    .otp_sense    (otp_sense),
    .otp_rdata    (otp_rdata),
    .rc_shift     (rc_shift),
    .mbist_busy   (mbist_busy),
    .br_done      (br_done),
    .fu_step_done (fu_step_done),
    .pulse_width_q(pulse_width_q),
    .sense_width_q(sense_width_q),
    .repair_done  (repair_done),
    .reload_start (reload_start)
);
