// Wrapper testbench: fr_top with two wrapped cores wired to each other, a small and a largest wrapped core
// with fixed inputs, and plain cores on the other nodes
module fr_wrap_tb #(
    parameter NUM_NODES = 4,
    parameter NUM_DOMAINS = 4,
    parameter CHAIN_LEN = 16,
    parameter NUM_MEMS = 4,
    parameter [32*16-1:0] MEM_LIST = {32 * 16{1'b0}},
    parameter CORE_A = 1,
    parameter CORE_B = 2,
    // wires from A's outputs to B's inputs, and back
    parameter A_TO_B = 72,
    parameter B_TO_A = 40,
    parameter [B_TO_A-1:0] SAFE_IN_A = {B_TO_A{1'b0}},
    parameter [A_TO_B-1:0] SAFE_OUT_A = {A_TO_B{1'b0}},
    parameter [A_TO_B-1:0] SAFE_IN_B = {A_TO_B{1'b0}},
    parameter [B_TO_A-1:0] SAFE_OUT_B = {B_TO_A{1'b0}},
    // core C has fewer cells than segments
    parameter CORE_C = 0,
    parameter C_IN = 1,
    parameter C_OUT = 2,
    parameter [C_IN-1:0] SAFE_IN_C = {C_IN{1'b0}},
    parameter [C_OUT-1:0] SAFE_OUT_C = {C_OUT{1'b0}},
    // core D has the most cells a wrapper takes
    parameter CORE_D = 4,
    parameter D_IN = 512,
    parameter D_OUT = 512,
    parameter [D_IN-1:0] SAFE_IN_D = {D_IN{1'b0}},
    parameter [D_OUT-1:0] SAFE_OUT_D = {D_OUT{1'b0}}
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
    output wire                    sts_lbist_fail,
    input  wire                    axi_rst_n,
    input  wire                    axi_en,
    input  wire [             3:0] axi_awid,
    input  wire [            11:0] axi_awaddr,
    input  wire [             7:0] axi_awlen,
    input  wire [             2:0] axi_awsize,
    input  wire [             1:0] axi_awburst,
    input  wire                    axi_awlock,
    input  wire [             3:0] axi_awcache,
    input  wire [             2:0] axi_awprot,
    input  wire [             3:0] axi_awqos,
    input  wire                    axi_awvalid,
    output wire                    axi_awready,
    input  wire [            31:0] axi_wdata,
    input  wire [             3:0] axi_wstrb,
    input  wire                    axi_wlast,
    input  wire                    axi_wvalid,
    output wire                    axi_wready,
    output wire [             3:0] axi_bid,
    output wire [             1:0] axi_bresp,
    output wire                    axi_bvalid,
    input  wire                    axi_bready,
    input  wire [             3:0] axi_arid,
    input  wire [            11:0] axi_araddr,
    input  wire [             7:0] axi_arlen,
    input  wire [             2:0] axi_arsize,
    input  wire [             1:0] axi_arburst,
    input  wire                    axi_arlock,
    input  wire [             3:0] axi_arcache,
    input  wire [             2:0] axi_arprot,
    input  wire [             3:0] axi_arqos,
    input  wire                    axi_arvalid,
    output wire                    axi_arready,
    output wire [             3:0] axi_rid,
    output wire [            31:0] axi_rdata,
    output wire [             1:0] axi_rresp,
    output wire                    axi_rlast,
    output wire                    axi_rvalid,
    input  wire                    axi_rready
);

  // The AXI inputs reach fr_top only once a test attaches its master (axi_attach), so every other test
  // sees the port idle and in reset instead of the random values of undriven inputs.
  reg axi_attach = 1'b0;
  wire dut_axi_rst_n = axi_attach ? axi_rst_n : '0;
  wire dut_axi_en = axi_attach ? axi_en : '0;
  wire [3:0] dut_axi_awid = axi_attach ? axi_awid : '0;
  wire [11:0] dut_axi_awaddr = axi_attach ? axi_awaddr : '0;
  wire [7:0] dut_axi_awlen = axi_attach ? axi_awlen : '0;
  wire [2:0] dut_axi_awsize = axi_attach ? axi_awsize : '0;
  wire [1:0] dut_axi_awburst = axi_attach ? axi_awburst : '0;
  wire dut_axi_awlock = axi_attach ? axi_awlock : '0;
  wire [3:0] dut_axi_awcache = axi_attach ? axi_awcache : '0;
  wire [2:0] dut_axi_awprot = axi_attach ? axi_awprot : '0;
  wire [3:0] dut_axi_awqos = axi_attach ? axi_awqos : '0;
  wire dut_axi_awvalid = axi_attach ? axi_awvalid : '0;
  wire [31:0] dut_axi_wdata = axi_attach ? axi_wdata : '0;
  wire [3:0] dut_axi_wstrb = axi_attach ? axi_wstrb : '0;
  wire dut_axi_wlast = axi_attach ? axi_wlast : '0;
  wire dut_axi_wvalid = axi_attach ? axi_wvalid : '0;
  wire dut_axi_bready = axi_attach ? axi_bready : '0;
  wire [3:0] dut_axi_arid = axi_attach ? axi_arid : '0;
  wire [11:0] dut_axi_araddr = axi_attach ? axi_araddr : '0;
  wire [7:0] dut_axi_arlen = axi_attach ? axi_arlen : '0;
  wire [2:0] dut_axi_arsize = axi_attach ? axi_arsize : '0;
  wire [1:0] dut_axi_arburst = axi_attach ? axi_arburst : '0;
  wire dut_axi_arlock = axi_attach ? axi_arlock : '0;
  wire [3:0] dut_axi_arcache = axi_attach ? axi_arcache : '0;
  wire [2:0] dut_axi_arprot = axi_attach ? axi_arprot : '0;
  wire [3:0] dut_axi_arqos = axi_attach ? axi_arqos : '0;
  wire dut_axi_arvalid = axi_attach ? axi_arvalid : '0;
  wire dut_axi_rready = axi_attach ? axi_rready : '0;

  localparam WIRES = A_TO_B + B_TO_A;

  // wire faults
  localparam FAULT_NONE = 0;
  localparam FAULT_STUCK_0 = 1;
  localparam FAULT_STUCK_1 = 2;
  localparam FAULT_BRIDGE_AND = 3;
  localparam FAULT_BRIDGE_OR = 4;

  wire [    NUM_NODES-1:0] core_shift;
  wire [ 64*NUM_NODES-1:0] core_si;
  wire [ 64*NUM_NODES-1:0] core_so;
  wire [    NUM_NODES-1:0] core_se;
  wire [  2*NUM_NODES-1:0] core_mode;
  wire [  NUM_DOMAINS-1:0] cap_req;
  wire [2*NUM_DOMAINS-1:0] cap_pulses;
  wire [  NUM_DOMAINS-1:0] cap_ack;
  wire [  NUM_DOMAINS-1:0] capture_clock;
  wire [              6:0] otp_addr;
  wire [              4:0] otp_bit;
  wire                     otp_prog;
  wire                     otp_sense;
  wire [             31:0] otp_rdata;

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
      .core_se        (core_se),
      .core_mode      (core_mode),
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
      .sts_lbist_fail (sts_lbist_fail),
      .axi_rst_n      (dut_axi_rst_n),
      .axi_en         (dut_axi_en),
      .axi_awid       (dut_axi_awid),
      .axi_awaddr     (dut_axi_awaddr),
      .axi_awlen      (dut_axi_awlen),
      .axi_awsize     (dut_axi_awsize),
      .axi_awburst    (dut_axi_awburst),
      .axi_awlock     (dut_axi_awlock),
      .axi_awcache    (dut_axi_awcache),
      .axi_awprot     (dut_axi_awprot),
      .axi_awqos      (dut_axi_awqos),
      .axi_awvalid    (dut_axi_awvalid),
      .axi_awready    (axi_awready),
      .axi_wdata      (dut_axi_wdata),
      .axi_wstrb      (dut_axi_wstrb),
      .axi_wlast      (dut_axi_wlast),
      .axi_wvalid     (dut_axi_wvalid),
      .axi_wready     (axi_wready),
      .axi_bid        (axi_bid),
      .axi_bresp      (axi_bresp),
      .axi_bvalid     (axi_bvalid),
      .axi_bready     (dut_axi_bready),
      .axi_arid       (dut_axi_arid),
      .axi_araddr     (dut_axi_araddr),
      .axi_arlen      (dut_axi_arlen),
      .axi_arsize     (dut_axi_arsize),
      .axi_arburst    (dut_axi_arburst),
      .axi_arlock     (dut_axi_arlock),
      .axi_arcache    (dut_axi_arcache),
      .axi_arprot     (dut_axi_arprot),
      .axi_arqos      (dut_axi_arqos),
      .axi_arvalid    (dut_axi_arvalid),
      .axi_arready    (axi_arready),
      .axi_rid        (axi_rid),
      .axi_rdata      (axi_rdata),
      .axi_rresp      (axi_rresp),
      .axi_rlast      (axi_rlast),
      .axi_rvalid     (axi_rvalid),
      .axi_rready     (dut_axi_rready)
  );

  // clk cycles since time 0, shared by the logs below and the monitors
  integer cycle = 0;
  always @(posedge clk) cycle <= cycle + 1;

  // functional clocks, set by the tests: the core's function runs in every cycle they are high
  reg run_a = 1'b0;
  reg run_b = 1'b0;

  // Fault table, set by the tests: entry i applies during capture sequence i counted from the last
  // restart, and no fault applies past fault_count. The second fault of an entry acts on the wires as
  // the first leaves them.
  reg [2:0] fault_kind[0:1023];
  integer fault_wire[0:1023];
  integer fault_other[0:1023];
  reg [2:0] second_kind[0:1023];
  integer second_wire[0:1023];
  integer second_other[0:1023];
  integer fault_count = 0;
  integer fault_sequence = 0;
  reg fault_restart = 1'b0;
  reg scan_en_q = 1'b1;

  reg [2:0] kind_now;
  integer wire_now;
  integer other_now;
  reg [2:0] second_kind_now;
  integer second_wire_now;
  integer second_other_now;
  always @* begin
    kind_now = FAULT_NONE;
    wire_now = 0;
    other_now = 0;
    second_kind_now = FAULT_NONE;
    second_wire_now = 0;
    second_other_now = 0;
    if (fault_sequence < fault_count) begin
      kind_now = fault_kind[fault_sequence];
      wire_now = fault_wire[fault_sequence];
      other_now = fault_other[fault_sequence];
      second_kind_now = second_kind[fault_sequence];
      second_wire_now = second_wire[fault_sequence];
      second_other_now = second_other[fault_sequence];
    end
  end

  always @(posedge clk) begin
    scan_en_q <= scan_en;
    if (fault_restart) begin
      fault_sequence <= 0;
      fault_restart  <= 1'b0;
    end else if (rst_n && scan_en && !scan_en_q) fault_sequence <= fault_sequence + 1;
  end

  // fabric wires, A's outputs first
  wire [A_TO_B-1:0] a_fabric_out;
  wire [B_TO_A-1:0] b_fabric_out;
  wire [ WIRES-1:0] wire_driven = {b_fabric_out, a_fabric_out};
  reg  [ WIRES-1:0] wire_seen;
  reg               bridged;
  wire [B_TO_A-1:0] a_fabric_in = wire_seen[WIRES-1:A_TO_B];
  wire [A_TO_B-1:0] b_fabric_in = wire_seen[A_TO_B-1:0];

  always @* begin
    wire_seen = wire_driven;
    case (kind_now)
      FAULT_STUCK_0: wire_seen[wire_now] = 1'b0;
      FAULT_STUCK_1: wire_seen[wire_now] = 1'b1;
      FAULT_BRIDGE_AND: begin
        wire_seen[wire_now]  = wire_driven[wire_now] & wire_driven[other_now];
        wire_seen[other_now] = wire_driven[wire_now] & wire_driven[other_now];
      end
      FAULT_BRIDGE_OR: begin
        wire_seen[wire_now]  = wire_driven[wire_now] | wire_driven[other_now];
        wire_seen[other_now] = wire_driven[wire_now] | wire_driven[other_now];
      end
      default: ;
    endcase
    bridged = 1'b0;
    case (second_kind_now)
      FAULT_STUCK_0: wire_seen[second_wire_now] = 1'b0;
      FAULT_STUCK_1: wire_seen[second_wire_now] = 1'b1;
      FAULT_BRIDGE_AND: begin
        bridged = wire_seen[second_wire_now] & wire_seen[second_other_now];
        wire_seen[second_wire_now] = bridged;
        wire_seen[second_other_now] = bridged;
      end
      FAULT_BRIDGE_OR: begin
        bridged = wire_seen[second_wire_now] | wire_seen[second_other_now];
        wire_seen[second_wire_now] = bridged;
        wire_seen[second_other_now] = bridged;
      end
      default: ;
    endcase
  end

  // core A, its wrapper on exactly the core's clock, shift strobe and capture enable
  wire              a_capture = capture_clock[CORE_A%NUM_DOMAINS] | run_a;
  wire [      63:0] a_scan;
  wire [B_TO_A-1:0] a_core_in;
  wire [A_TO_B-1:0] a_core_out;

  fr_wrap #(
      .NUM_IN  (B_TO_A),
      .NUM_OUT (A_TO_B),
      .SAFE_IN (SAFE_IN_A),
      .SAFE_OUT(SAFE_OUT_A)
  ) u_wrap_a (
      .clk       (clk),
      .shift     (core_shift[CORE_A]),
      .capture   (a_capture),
      .mode      (core_mode[2*CORE_A+:2]),
      .si        (core_si[64*CORE_A+:64]),
      .so        (a_scan),
      .fabric_in (a_fabric_in),
      .core_in   (a_core_in),
      .core_out  (a_core_out),
      .fabric_out(a_fabric_out)
  );

  fr_wcore_model #(
      .CHAIN_LEN (CHAIN_LEN),
      .CORE_INDEX(CORE_A),
      .NUM_IN    (B_TO_A),
      .NUM_OUT   (A_TO_B)
  ) u_core_a (
      .clk     (clk),
      .shift   (core_shift[CORE_A]),
      .se      (core_se[CORE_A]),
      .capture (a_capture),
      .si      (a_scan),
      .so      (core_so[64*CORE_A+:64]),
      .core_in (a_core_in),
      .core_out(a_core_out)
  );

  fr_wrap_monitor #(
      .NUM_IN  (B_TO_A),
      .NUM_OUT (A_TO_B),
      .SAFE_IN (SAFE_IN_A),
      .SAFE_OUT(SAFE_OUT_A)
  ) u_monitor_a (
      .clk       (clk),
      .rst_n     (rst_n),
      .cycle     (cycle),
      .scan_en   (scan_en),
      .se        (core_se[CORE_A]),
      .mode      (core_mode[2*CORE_A+:2]),
      .fabric_in (a_fabric_in),
      .core_in   (a_core_in),
      .core_out  (a_core_out),
      .fabric_out(a_fabric_out)
  );

  // core B
  wire              b_capture = capture_clock[CORE_B%NUM_DOMAINS] | run_b;
  wire [      63:0] b_scan;
  wire [A_TO_B-1:0] b_core_in;
  wire [B_TO_A-1:0] b_core_out;

  fr_wrap #(
      .NUM_IN  (A_TO_B),
      .NUM_OUT (B_TO_A),
      .SAFE_IN (SAFE_IN_B),
      .SAFE_OUT(SAFE_OUT_B)
  ) u_wrap_b (
      .clk       (clk),
      .shift     (core_shift[CORE_B]),
      .capture   (b_capture),
      .mode      (core_mode[2*CORE_B+:2]),
      .si        (core_si[64*CORE_B+:64]),
      .so        (b_scan),
      .fabric_in (b_fabric_in),
      .core_in   (b_core_in),
      .core_out  (b_core_out),
      .fabric_out(b_fabric_out)
  );

  fr_wcore_model #(
      .CHAIN_LEN (CHAIN_LEN),
      .CORE_INDEX(CORE_B),
      .NUM_IN    (A_TO_B),
      .NUM_OUT   (B_TO_A)
  ) u_core_b (
      .clk     (clk),
      .shift   (core_shift[CORE_B]),
      .se      (core_se[CORE_B]),
      .capture (b_capture),
      .si      (b_scan),
      .so      (core_so[64*CORE_B+:64]),
      .core_in (b_core_in),
      .core_out(b_core_out)
  );

  fr_wrap_monitor #(
      .NUM_IN  (A_TO_B),
      .NUM_OUT (B_TO_A),
      .SAFE_IN (SAFE_IN_B),
      .SAFE_OUT(SAFE_OUT_B)
  ) u_monitor_b (
      .clk       (clk),
      .rst_n     (rst_n),
      .cycle     (cycle),
      .scan_en   (scan_en),
      .se        (core_se[CORE_B]),
      .mode      (core_mode[2*CORE_B+:2]),
      .fabric_in (b_fabric_in),
      .core_in   (b_core_in),
      .core_out  (b_core_out),
      .fabric_out(b_fabric_out)
  );

  // core C, its fabric inputs set by the tests
  reg  [ C_IN-1:0] c_fabric_in = {C_IN{1'b0}};
  wire             c_capture = capture_clock[CORE_C%NUM_DOMAINS];
  wire [     63:0] c_scan;
  wire [ C_IN-1:0] c_core_in;
  wire [C_OUT-1:0] c_core_out;
  wire [C_OUT-1:0] c_fabric_out;

  fr_wrap #(
      .NUM_IN  (C_IN),
      .NUM_OUT (C_OUT),
      .SAFE_IN (SAFE_IN_C),
      .SAFE_OUT(SAFE_OUT_C)
  ) u_wrap_c (
      .clk       (clk),
      .shift     (core_shift[CORE_C]),
      .capture   (c_capture),
      .mode      (core_mode[2*CORE_C+:2]),
      .si        (core_si[64*CORE_C+:64]),
      .so        (c_scan),
      .fabric_in (c_fabric_in),
      .core_in   (c_core_in),
      .core_out  (c_core_out),
      .fabric_out(c_fabric_out)
  );

  fr_wcore_model #(
      .CHAIN_LEN (CHAIN_LEN),
      .CORE_INDEX(CORE_C),
      .NUM_IN    (C_IN),
      .NUM_OUT   (C_OUT)
  ) u_core_c (
      .clk     (clk),
      .shift   (core_shift[CORE_C]),
      .se      (core_se[CORE_C]),
      .capture (c_capture),
      .si      (c_scan),
      .so      (core_so[64*CORE_C+:64]),
      .core_in (c_core_in),
      .core_out(c_core_out)
  );

  fr_wrap_monitor #(
      .NUM_IN  (C_IN),
      .NUM_OUT (C_OUT),
      .SAFE_IN (SAFE_IN_C),
      .SAFE_OUT(SAFE_OUT_C)
  ) u_monitor_c (
      .clk       (clk),
      .rst_n     (rst_n),
      .cycle     (cycle),
      .scan_en   (scan_en),
      .se        (core_se[CORE_C]),
      .mode      (core_mode[2*CORE_C+:2]),
      .fabric_in (c_fabric_in),
      .core_in   (c_core_in),
      .core_out  (c_core_out),
      .fabric_out(c_fabric_out)
  );

  // core D, the largest wrapper, its fabric inputs set by the tests; only builds with a node for it have it
  generate
    if (CORE_D < NUM_NODES) begin : g_wrap_d
      reg  [ D_IN-1:0] d_fabric_in = {D_IN{1'b0}};
      wire             d_capture = capture_clock[CORE_D%NUM_DOMAINS];
      wire [     63:0] d_scan;
      wire [ D_IN-1:0] d_core_in;
      wire [D_OUT-1:0] d_core_out;
      wire [D_OUT-1:0] d_fabric_out;

      fr_wrap #(
          .NUM_IN  (D_IN),
          .NUM_OUT (D_OUT),
          .SAFE_IN (SAFE_IN_D),
          .SAFE_OUT(SAFE_OUT_D)
      ) u_wrap_d (
          .clk       (clk),
          .shift     (core_shift[CORE_D]),
          .capture   (d_capture),
          .mode      (core_mode[2*CORE_D+:2]),
          .si        (core_si[64*CORE_D+:64]),
          .so        (d_scan),
          .fabric_in (d_fabric_in),
          .core_in   (d_core_in),
          .core_out  (d_core_out),
          .fabric_out(d_fabric_out)
      );

      fr_wcore_model #(
          .CHAIN_LEN (CHAIN_LEN),
          .CORE_INDEX(CORE_D),
          .NUM_IN    (D_IN),
          .NUM_OUT   (D_OUT)
      ) u_core_d (
          .clk     (clk),
          .shift   (core_shift[CORE_D]),
          .se      (core_se[CORE_D]),
          .capture (d_capture),
          .si      (d_scan),
          .so      (core_so[64*CORE_D+:64]),
          .core_in (d_core_in),
          .core_out(d_core_out)
      );

      fr_wrap_monitor #(
          .NUM_IN  (D_IN),
          .NUM_OUT (D_OUT),
          .SAFE_IN (SAFE_IN_D),
          .SAFE_OUT(SAFE_OUT_D)
      ) u_monitor_d (
          .clk       (clk),
          .rst_n     (rst_n),
          .cycle     (cycle),
          .scan_en   (scan_en),
          .se        (core_se[CORE_D]),
          .mode      (core_mode[2*CORE_D+:2]),
          .fabric_in (d_fabric_in),
          .core_in   (d_core_in),
          .core_out  (d_core_out),
          .fabric_out(d_fabric_out)
      );
    end
  endgenerate

  // plain cores on the other nodes, node n in capture domain n mod NUM_DOMAINS
  genvar n;
  generate
    for (n = 0; n < NUM_NODES; n = n + 1) begin : g_core
      if (n != CORE_A && n != CORE_B && n != CORE_C && n != CORE_D) begin : g_plain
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

  // cycle of every returned word, kept in step with the pad model's log
  integer out_count = 0;
  integer out_cycle[0:65535];
  always @(posedge clk) begin
    if (out_valid && rst_n) begin
      out_cycle[out_count[15:0]] <= cycle;
      out_count <= out_count + 1;
    end
  end

  // per-node rules of the scan enables and modes, for the plain cores too
  integer se_errors = 0;
  integer reset_mode_errors = 0;
  reg armed = 1'b0;
  always @(posedge clk) begin
    if (!rst_n) armed <= 1'b1;
    if (armed && |(core_se & ~{NUM_NODES{scan_en}})) se_errors <= se_errors + 1;
    if (armed && !rst_n && (core_se !== {NUM_NODES{1'b0}} || core_mode !== {2 * NUM_NODES{1'b0}}))
      reset_mode_errors <= reset_mode_errors + 1;
  end

  // Every change of core_mode, and of core_se with scan_en high in both cycles, with the first cycle
  // of the new values. The tests clear the count.
  integer change_count = 0;
  integer change_cycle[0:1023];
  reg [2*NUM_NODES-1:0] change_mode[0:1023];
  reg [NUM_NODES-1:0] change_se[0:1023];
  reg [2*NUM_NODES-1:0] mode_q = {2 * NUM_NODES{1'b0}};
  reg [NUM_NODES-1:0] se_q = {NUM_NODES{1'b0}};
  always @(posedge clk) begin
    mode_q <= core_mode;
    se_q   <= core_se;
    if (armed && (core_mode != mode_q || (core_se != se_q && scan_en && scan_en_q))) begin
      change_cycle[change_count[9:0]] <= cycle;
      change_mode[change_count[9:0]] <= core_mode;
      change_se[change_count[9:0]] <= core_se;
      change_count <= change_count + 1;
    end
  end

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
