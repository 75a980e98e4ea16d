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
  reg                      axi_attach = 1'b0;
  wire                     dut_axi_rst_n = axi_attach ? axi_rst_n : '0;
  wire                     dut_axi_en = axi_attach ? axi_en : '0;
  wire [              3:0] dut_axi_awid = axi_attach ? axi_awid : '0;
  wire [             11:0] dut_axi_awaddr = axi_attach ? axi_awaddr : '0;
  wire [              7:0] dut_axi_awlen = axi_attach ? axi_awlen : '0;
  wire [              2:0] dut_axi_awsize = axi_attach ? axi_awsize : '0;
  wire [              1:0] dut_axi_awburst = axi_attach ? axi_awburst : '0;
  wire                     dut_axi_awlock = axi_attach ? axi_awlock : '0;
  wire [              3:0] dut_axi_awcache = axi_attach ? axi_awcache : '0;
  wire [              2:0] dut_axi_awprot = axi_attach ? axi_awprot : '0;
  wire [              3:0] dut_axi_awqos = axi_attach ? axi_awqos : '0;
  wire                     dut_axi_awvalid = axi_attach ? axi_awvalid : '0;
  wire [             31:0] dut_axi_wdata = axi_attach ? axi_wdata : '0;
  wire [              3:0] dut_axi_wstrb = axi_attach ? axi_wstrb : '0;
  wire                     dut_axi_wlast = axi_attach ? axi_wlast : '0;
  wire                     dut_axi_wvalid = axi_attach ? axi_wvalid : '0;
  wire                     dut_axi_bready = axi_attach ? axi_bready : '0;
  wire [              3:0] dut_axi_arid = axi_attach ? axi_arid : '0;
  wire [             11:0] dut_axi_araddr = axi_attach ? axi_araddr : '0;
  wire [              7:0] dut_axi_arlen = axi_attach ? axi_arlen : '0;
  wire [              2:0] dut_axi_arsize = axi_attach ? axi_arsize : '0;
  wire [              1:0] dut_axi_arburst = axi_attach ? axi_arburst : '0;
  wire                     dut_axi_arlock = axi_attach ? axi_arlock : '0;
  wire [              3:0] dut_axi_arcache = axi_attach ? axi_arcache : '0;
  wire [              2:0] dut_axi_arprot = axi_attach ? axi_arprot : '0;
  wire [              3:0] dut_axi_arqos = axi_attach ? axi_arqos : '0;
  wire                     dut_axi_arvalid = axi_attach ? axi_arvalid : '0;
  wire                     dut_axi_rready = axi_attach ? axi_rready : '0;

  wire [    NUM_NODES-1:0] core_shift;
  wire [ 64*NUM_NODES-1:0] core_si;
  wire [ 64*NUM_NODES-1:0] core_so;
  wire [  NUM_DOMAINS-1:0] cap_req;
  wire [2*NUM_DOMAINS-1:0] cap_pulses;
  wire [  NUM_DOMAINS-1:0] cap_ack;
  wire [  NUM_DOMAINS-1:0] capture_clock;
  wire [              6:0] otp_addr;
  wire [              4:0] otp_bit;
  wire                     otp_prog;
  wire                     otp_sense;
  wire [             31:0] otp_rdata;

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
