// AXI read channels. Beats are fetched one per edge into a buffer of four
// while it has room, whatever RREADY does, and the next address is taken on the
// edge that fetches the last beat of a burst, so the beats of several bursts can
// wait, each entry with its own RID and RLAST. A burst that starts in PKT_OUT
// takes one queue word per beat, and a register burst reads the address of each
// beat through the register decode. A beat is offered two edges after its
// fetch, so that a reset seen on either of those edges can still fail it,
// because its word may have been taken as rst_n fell.
module fr_axi_rd (
    clk,
    axi_rst_n,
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
  localparam BEATS = 4;
  localparam SLOT_W = 2;

  input wire clk;
  input wire axi_rst_n;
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

  reg fetch_q;
  reg queue_q;
  reg fail_q;
  reg incr_q;
  reg [WORD_ADDR_W-1:0] word_q;
  reg [7:0] left_q;
  reg [AXI_ID_W-1:0] id_q;

  // Beat buffer. The pointers carry a wrap bit: fetched beats run from
  // read_ptr to write_ptr_q, and those from read_ptr to ripe_ptr_q are
  // offered. young_q marks fetches on the last two edges, not yet offered.
  // The R take reaches one flop, read_taken_q, which the read pointer adds
  // to its base until the next edge folds it in, so a take that axi_rst_n
  // cuts short changes one flop or none.
  reg [SLOT_W:0] write_ptr_q;
  reg [SLOT_W:0] ripe_ptr_q;
  reg [SLOT_W:0] read_base_q;
  reg read_taken_q;
  wire [SLOT_W:0] read_ptr = read_base_q + {{SLOT_W{1'b0}}, read_taken_q};
  reg [1:0] young_q;
  reg [1:0] young_fail_q;
  reg [BEATS-1:0] beat_fail_q;
  wire head_last;

  wire [SLOT_W-1:0] write_slot = write_ptr_q[SLOT_W-1:0];
  wire [SLOT_W-1:0] ripe_slot = ripe_ptr_q[SLOT_W-1:0];
  wire [SLOT_W-1:0] read_slot = read_ptr[SLOT_W-1:0];
  wire full = (write_ptr_q == {~read_ptr[SLOT_W], read_slot});
  wire ripen = young_q[1];

  // Handshakes, closed while the port sees rst_n low. The next address can
  // come on the edge that fetches the last beat of the burst before it.
  wire beat_last = (left_q == 8'd0);
  assign axi_arready = port_open && core_rst_n && (!fetch_q || (beat_last && !full));
  assign axi_rvalid  = (ripe_ptr_q != read_ptr);
  wire ar_take = axi_arvalid && axi_arready && axi_rst_n;
  wire r_take = axi_rvalid && axi_rready && axi_rst_n;
  wire fetch = fetch_q && !full;

  // first address
  wire [WORD_ADDR_W-1:0] ar_word = axi_araddr[FR_AXI_ADDR_W-1:2];
  wire ar_incr = (axi_arburst == FR_AXI_BURST_INCR);
  wire ar_form_ok = (ar_incr || axi_arburst == FR_AXI_BURST_FIXED) && (axi_arsize == FR_AXI_SIZE_WORD);
  wire ar_pkt_out = (ar_word >= WORD_PKT_OUT);
  wire ar_pkt_in = (ar_word >= WORD_PKT_IN) && !ar_pkt_out;
  wire ar_refused = !axi_en || !ar_form_ok || ar_pkt_in;

  // Beat at the fetch edge. A queue burst keeps its first address, where the
  // register decode reads zero, so the two sources can simply be ORed.
  wire beat_fail = fail_q || !core_rst_n || (queue_q ? out_empty : !reg_ok);
  wire [FR_WORD_W-1:0] beat_data = reg_data | ({FR_WORD_W{queue_q}} & out_head);

  // The AR take reaches fetch_q alone. The burst fields load at every edge at
  // which ARREADY is high, taken or not, so a take that axi_rst_n cuts short
  // can never leave them with a different burst than fetch_q.
  always @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      fetch_q <= 1'b0;
      queue_q <= 1'b0;
      fail_q  <= 1'b0;
    end else begin
      if (ar_take) begin
        fetch_q <= 1'b1;
      end else if (fetch) begin
        fetch_q <= !beat_last;
      end

      if (axi_arready) begin
        queue_q <= ar_pkt_out;
        fail_q  <= ar_refused;
      end else if (!core_rst_n) begin
        fail_q <= 1'b1;
      end
    end
  end

  // burst address, length, ID and increment
  always @(posedge clk) begin
    if (axi_arready) begin
      incr_q <= ar_incr && !ar_pkt_out;
      word_q <= ar_word;
      left_q <= axi_arlen;
      id_q   <= axi_arid;
    end else if (fetch) begin
      left_q <= left_q - 1'b1;
      if (incr_q) word_q <= word_q + 1'b1;
    end
  end

  // A beat fails when the port sees rst_n low on either edge after its fetch,
  // and its flag is settled as it is offered.
  always @(posedge clk or negedge port_rst_n) begin
    if (!port_rst_n) begin
      write_ptr_q <= {(SLOT_W + 1) {1'b0}};
      ripe_ptr_q <= {(SLOT_W + 1) {1'b0}};
      read_base_q <= {(SLOT_W + 1) {1'b0}};
      read_taken_q <= 1'b0;
      young_q <= 2'b00;
      young_fail_q <= 2'b00;
      beat_fail_q <= {BEATS{1'b0}};
    end else begin
      young_q <= {young_q[0], fetch};
      young_fail_q[1] <= young_fail_q[0] || !core_rst_n;
      if (fetch) begin
        young_fail_q[0] <= beat_fail;
        write_ptr_q <= write_ptr_q + 1'b1;
      end
      if (ripen) begin
        beat_fail_q[ripe_slot] <= young_fail_q[1] || !core_rst_n;
        ripe_ptr_q <= ripe_ptr_q + 1'b1;
      end
      read_base_q  <= read_ptr;
      read_taken_q <= r_take;
    end
  end

  // beat words, last flags and RIDs, one gated entry each
  localparam ENTRY_W = AXI_ID_W + 1 + FR_WORD_W;
  wire [BEATS*ENTRY_W-1:0] entries;

  genvar k;
  generate
    for (k = 0; k < BEATS; k = k + 1) begin : g_beat
      wire beat_clk;
      reg [ENTRY_W-1:0] beat_q;

      fr_cg u_beat_cg (
          .clk        (clk),
          .enable     (fetch && (write_slot == k)),
          .test_enable(1'b0),
          .gclk       (beat_clk)
      );

      always @(posedge beat_clk) beat_q <= {id_q, beat_last, beat_data};

      assign entries[ENTRY_W*k+:ENTRY_W] = beat_q;
    end
  endgenerate

  // Head beat. A failed beat reads zero, so its word is masked here.
  reg [ENTRY_W-1:0] head;
  integer e;

  always @(*) begin
    head = {ENTRY_W{1'b0}};
    for (e = 0; e < BEATS; e = e + 1)
    if (read_slot == e[SLOT_W-1:0])
      head = head | (entries[ENTRY_W*e+:ENTRY_W] & {{(AXI_ID_W + 1) {1'b1}}, {FR_WORD_W{!beat_fail_q[e]}}});
  end

  assign head_last = head[FR_WORD_W];
  assign out_pop   = fetch && queue_q && !beat_fail;
  assign reg_word  = word_q;
  assign axi_rid   = head[ENTRY_W-1-:AXI_ID_W];
  assign axi_rdata = head[FR_WORD_W-1:0];
  assign axi_rresp = beat_fail_q[read_slot] ? FR_AXI_RESP_SLVERR : FR_AXI_RESP_OKAY;
  assign axi_rlast = axi_rvalid && head_last;

endmodule
