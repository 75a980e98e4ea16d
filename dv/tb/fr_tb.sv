// Top-level testbench: fr_top with pad, core, clock-controller and OTP models.
// cocotb drives the clocks, resets, TAP and functional memory ports and fills the pad model.
module fr_tb #(
    parameter NUM_NODES   = 16,
    parameter NUM_DOMAINS = 4,
    parameter CHAIN_LEN   = 16,
    parameter NUM_MEMS    = 8,
    // zero keeps the default memory list of fr_top
    parameter [32*16-1:0] MEM_LIST = {32 * 16{1'b0}}
) (
    input  wire                    clk,
    input  wire                    rst_n,
    output wire                    in_valid,
    output wire                    in_ready,
    output wire [            31:0] in_data,
    output wire                    out_valid,
    output wire [            31:0] out_data,
    input  wire [    NUM_MEMS-1:0] mem_en,
    input  wire [    NUM_MEMS-1:0] mem_we,
    input  wire [ 13*NUM_MEMS-1:0] mem_addr,
    input  wire [144*NUM_MEMS-1:0] mem_wdata,
    output wire [144*NUM_MEMS-1:0] mem_rdata,
    input  wire                    tck,
    input  wire                    trst_n,
    input  wire                    tms,
    input  wire                    tdi,
    output wire                    tdo,
    output wire                    tdo_en,
    output wire                    scan_en,
    output wire                    sts_repair_done,
    output wire                    sts_mbist_busy,
    output wire                    sts_mbist_fail,
    output wire                    sts_scan_fail,
    output wire                    sts_cap_fault,
    output wire                    sts_lbist_busy,
    output wire                    sts_lbist_fail
);

  wire [     NUM_NODES-1:0] core_shift;
  wire [  64*NUM_NODES-1:0] core_si;
  wire [  64*NUM_NODES-1:0] core_so;
  wire [   NUM_DOMAINS-1:0] cap_req;
  wire [ 2*NUM_DOMAINS-1:0] cap_pulses;
  wire [   NUM_DOMAINS-1:0] cap_ack;
  wire [   NUM_DOMAINS-1:0] capture_clock;
  wire [               6:0] otp_addr;
  wire [               4:0] otp_bit;
  wire                      otp_prog;
  wire                      otp_sense;
  wire [              31:0] otp_rdata;

  // A zero MEM_LIST keeps fr_top's own default, which only an instance without the override does,
  // so the two instances share one block name.
  generate
    if (MEM_LIST == {32 * 16{1'b0}}) begin : g_top
      fr_top #(
          .NUM_NODES  (NUM_NODES),
          .NUM_DOMAINS(NUM_DOMAINS),
          .NUM_MEMS   (NUM_MEMS)
      ) u_dut (
          .clk            (clk),
          .rst_n          (rst_n),
          .in_valid       (in_valid),
          .in_ready       (in_ready),
          .in_data        (in_data),
          .out_valid      (out_valid),
          .out_data       (out_data),
          .scan_en        (scan_en),
          .core_shift     (core_shift),
          .core_si        (core_si),
          .core_so        (core_so),
          .cap_req        (cap_req),
          .cap_pulses     (cap_pulses),
          .cap_ack        (cap_ack),
          .mem_en         (mem_en),
          .mem_we         (mem_we),
          .mem_addr       (mem_addr),
          .mem_wdata      (mem_wdata),
          .mem_rdata      (mem_rdata),
          .otp_addr       (otp_addr),
          .otp_bit        (otp_bit),
          .otp_prog       (otp_prog),
          .otp_sense      (otp_sense),
          .otp_rdata      (otp_rdata),
          .tck            (tck),
          .trst_n         (trst_n),
          .tms            (tms),
          .tdi            (tdi),
          .tdo            (tdo),
          .tdo_en         (tdo_en),
          .sts_repair_done(sts_repair_done),
          .sts_mbist_busy (sts_mbist_busy),
          .sts_mbist_fail (sts_mbist_fail),
          .sts_scan_fail  (sts_scan_fail),
          .sts_cap_fault  (sts_cap_fault),
          .sts_lbist_busy (sts_lbist_busy),
          .sts_lbist_fail (sts_lbist_fail)
      );
    end else begin : g_top
      fr_top #(
          .NUM_NODES  (NUM_NODES),
          .NUM_DOMAINS(NUM_DOMAINS),
          .NUM_MEMS   (NUM_MEMS),
          .MEM_LIST   (MEM_LIST)
      ) u_dut (
          .clk            (clk),
          .rst_n          (rst_n),
          .in_valid       (in_valid),
          .in_ready       (in_ready),
          .in_data        (in_data),
          .out_valid      (out_valid),
          .out_data       (out_data),
          .scan_en        (scan_en),
          .core_shift     (core_shift),
          .core_si        (core_si),
          .core_so        (core_so),
          .cap_req        (cap_req),
          .cap_pulses     (cap_pulses),
          .cap_ack        (cap_ack),
          .mem_en         (mem_en),
          .mem_we         (mem_we),
          .mem_addr       (mem_addr),
          .mem_wdata      (mem_wdata),
          .mem_rdata      (mem_rdata),
          .otp_addr       (otp_addr),
          .otp_bit        (otp_bit),
          .otp_prog       (otp_prog),
          .otp_sense      (otp_sense),
          .otp_rdata      (otp_rdata),
          .tck            (tck),
          .trst_n         (trst_n),
          .tms            (tms),
          .tdi            (tdi),
          .tdo            (tdo),
          .tdo_en         (tdo_en),
          .sts_repair_done(sts_repair_done),
          .sts_mbist_busy (sts_mbist_busy),
          .sts_mbist_fail (sts_mbist_fail),
          .sts_scan_fail  (sts_scan_fail),
          .sts_cap_fault  (sts_cap_fault),
          .sts_lbist_busy (sts_lbist_busy),
          .sts_lbist_fail (sts_lbist_fail)
      );
    end
  endgenerate

  // cores, node n in capture domain n mod NUM_DOMAINS
  genvar n;
  generate
    for (n = 0; n < NUM_NODES; n = n + 1) begin : g_core
      fr_core_model #(
          .CHAIN_LEN (CHAIN_LEN),
          .CORE_INDEX(n)
      ) u_core (
          .clk    (clk),
          .shift  (core_shift[n]),
          .si     (core_si[64*n+:64]),
          .so     (core_so[64*n+:64]),
          .capture(capture_clock[n%NUM_DOMAINS])
      );
    end
  endgenerate

  genvar d;
  generate
    for (d = 0; d < NUM_DOMAINS; d = d + 1) begin : g_domain
      fr_clkctl_model u_clkctl (
          .clk    (clk),
          .rst_n  (rst_n),
          .req    (cap_req[d]),
          .pulses (cap_pulses[2*d+:2]),
          .ack    (cap_ack[d]),
          .capture(capture_clock[d])
      );
    end
  endgenerate

  // clk cycles since time 0, for run lengths seen from the tests
  integer cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  fr_pad_model #(
      .NUM_NODES  (NUM_NODES),
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_pads (
      .clk       (clk),
      .rst_n     (rst_n),
      .in_valid  (in_valid),
      .in_data   (in_data),
      .in_ready  (in_ready),
      .out_valid (out_valid),
      .out_data  (out_data),
      .scan_en   (scan_en),
      .core_shift(core_shift),
      .cap_req   (cap_req),
      .cap_pulses(cap_pulses)
  );

  fr_otp_model u_otp (
      .clk  (clk),
      .addr (otp_addr),
      .bit_ (otp_bit),
      .prog (otp_prog),
      .sense(otp_sense),
      .rdata(otp_rdata)
  );

endmodule
