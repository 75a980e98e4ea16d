// AXI read channels. One burst is taken at a time, and each beat is fetched
// into the registered R channel as soon as the previous one has gone. A burst
// that starts in PKT_OUT takes one queue word per beat, and a register burst
// reads the address of each beat through the register decode.
module fr_axi_rd (
    clk,
    port_rst_n,
    port_open,
    core_rst_n,
    axi_en,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arvalid,
    axi_arready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_rvalid,
    axi_rready,
    reg_word,
    reg_data,
    reg_ok,
    out_empty,
    out_head,
    out_pop
);

  `include "fr_pkt.vh"
  `include "fr_axi.vh"

  parameter AXI_ID_W = 4;

  localparam WORD_ADDR_W = FR_AXI_ADDR_W - 2;
  localparam [WORD_ADDR_W-1:0] WORD_PKT_IN = FR_AXI_PKT_IN[FR_AXI_ADDR_W-1:2];
  localparam [WORD_ADDR_W-1:0] WORD_PKT_OUT = FR_AXI_PKT_OUT[FR_AXI_ADDR_W-1:2];

  input wire clk;
  input wire port_rst_n;
  input wire port_open;
  input wire core_rst_n;
  input wire axi_en;

  // AXI read address and data
  input wire [AXI_ID_W-1:0] axi_arid;
  input wire [FR_AXI_ADDR_W-1:0] axi_araddr;
  input wire [7:0] axi_arlen;
  input wire [2:0] axi_arsize;
  input wire [1:0] axi_arburst;
  input wire axi_arvalid;
  output wire axi_arready;
  output wire [AXI_ID_W-1:0] axi_rid;
  output wire [FR_WORD_W-1:0] axi_rdata;
  output wire [1:0] axi_rresp;
  output wire axi_rlast;
  output wire axi_rvalid;
  input wire axi_rready;

  // register decode
  output wire [WORD_ADDR_W-1:0] reg_word;
  input wire [FR_WORD_W-1:0] reg_data;
  input wire reg_ok;

  // PKT_OUT
  input wire out_empty;
  input wire [FR_WORD_W-1:0] out_head;
  output wire out_pop;

  reg busy_q;
  reg fetch_q;
  reg queue_q;
  reg fail_q;
  reg incr_q;
  reg [WORD_ADDR_W-1:0] word_q;
  reg [7:0] left_q;
  reg [AXI_ID_W-1:0] id_q;
  reg rvalid_q;
  reg [1:0] rresp_q;
  reg rlast_q;

  // handshakes, closed while the port sees rst_n low
  assign axi_arready = port_open && core_rst_n && !busy_q;
  wire ar_take = axi_arvalid && axi_arready;
  wire r_take = rvalid_q && axi_rready;
  wire fetch = fetch_q && (!rvalid_q || axi_rready);

  // first address
  wire [WORD_ADDR_W-1:0] ar_word = axi_araddr[FR_AXI_ADDR_W-1:2];
  wire ar_incr = (axi_arburst == FR_AXI_BURST_INCR);
  wire ar_form_ok = (ar_incr || axi_arburst == FR_AXI_BURST_FIXED) && (axi_arsize == FR_AXI_SIZE_WORD);
  wire ar_pkt_out = (ar_word >= WORD_PKT_OUT);
  wire ar_pkt_in = (ar_word >= WORD_PKT_IN) && !ar_pkt_out;
  wire ar_refused = !axi_en || !ar_form_ok || ar_pkt_in;

  // Beat. One fetched in the cycle in which rst_n falls can take some bits of
  // the register or queue word before the reset and some after it, which only
  // a cycle of read latency would avoid.
  wire beat_fail = fail_q || !core_rst_n || (queue_q ? out_empty : !reg_ok);
  wire [FR_WORD_W-1:0] beat_data = beat_fail ? {FR_WORD_W{1'b0}} : (queue_q ? out_head : reg_data);
  wire beat_last = (left_q == 8'd0);

  always @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      busy_q <= 1'b0;
      fetch_q <= 1'b0;
      queue_q <= 1'b0;
      fail_q <= 1'b0;
      incr_q <= 1'b0;
      word_q <= {WORD_ADDR_W{1'b0}};
      left_q <= 8'd0;
      id_q <= {AXI_ID_W{1'b0}};
      rvalid_q <= 1'b0;
      rresp_q <= FR_AXI_RESP_OKAY;
      rlast_q <= 1'b0;
    end else begin
      busy_q <= ar_take || (busy_q && !(r_take && rlast_q));

      if (ar_take) begin
        fetch_q <= 1'b1;
        queue_q <= ar_pkt_out;
        fail_q <= ar_refused;
        incr_q <= ar_incr;
        word_q <= ar_word;
        left_q <= axi_arlen;
        id_q <= axi_arid;
      end else begin
        if (busy_q && !core_rst_n) fail_q <= 1'b1;
        if (fetch) begin
          fetch_q <= !beat_last;
          left_q  <= left_q - 1'b1;
          if (incr_q) word_q <= word_q + 1'b1;
        end
      end

      if (fetch) begin
        rvalid_q <= 1'b1;
        rresp_q  <= beat_fail ? FR_AXI_RESP_SLVERR : FR_AXI_RESP_OKAY;
        rlast_q  <= beat_last;
      end else if (r_take) begin
        rvalid_q <= 1'b0;
        rlast_q  <= 1'b0;
      end
    end
  end

  // read data, loaded only with a beat
  wire data_clk;
  reg [FR_WORD_W-1:0] rdata_q;

  fr_cg u_rdata_cg (
      .clk        (clk),
      .enable     (fetch),
      .test_enable(1'b0),
      .gclk       (data_clk)
  );

  always @(posedge data_clk) rdata_q <= beat_data;

  assign out_pop = fetch && queue_q && !beat_fail;
  assign reg_word = word_q;
  assign axi_rid = id_q;
  assign axi_rdata = rdata_q;
  assign axi_rresp = rresp_q;
  assign axi_rlast = rlast_q;
  assign axi_rvalid = rvalid_q;

endmodule
