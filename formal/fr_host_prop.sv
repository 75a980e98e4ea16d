// Bus head with free pads, PKT_IN queue, PKT_OUT free count, ring return,
// capture side and host updates. A PATTERN header may leave on the ring only
// while the head is configured, and only after a CONFIG has left on the ring
// with COMMIT on its trailer. The head is quiet for a segment update only
// between packets on the ring.
module fr_host_prop #(
    parameter NUM_NODES = 2
) (
    input wire        clk,
    input wire        in_valid,
    input wire [31:0] in_data,
    input wire        rt_valid,
    input wire        rt_sop,
    input wire        rt_eop,
    input wire        rt_commit,
    input wire [31:0] rt_data,
    input wire        cap_done,
    input wire        cap_fault,
    input wire        cap_upd_pending,
    input wire        tap_wr_host,
    input wire [ 3:0] tap_wr_host_data,
    input wire        pk_in_valid,
    input wire [31:0] pk_in_data,
    input wire [ 8:0] pk_out_free
);

  `include "fr_pkt.vh"

  reg rst_n = 1'b0;
  always @(posedge clk) rst_n <= 1'b1;

  wire        rh_valid;
  wire        rh_sop;
  wire        rh_eop;
  wire        rh_commit;
  wire [31:0] rh_data;
  wire        host_unconfigured;
  wire        host_quiet;

  // No logic BIST generator: its inputs are tied low, so the head takes pad
  // words only.
  fr_host #(
      .NUM_NODES(NUM_NODES)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (in_valid),
      .in_ready         (),
      .in_data          (in_data),
      .out_valid        (),
      .out_data         (),
      .out_sop          (),
      .out_eop          (),
      .rh_valid         (rh_valid),
      .rh_sop           (rh_sop),
      .rh_eop           (rh_eop),
      .rh_commit        (rh_commit),
      .rh_data          (rh_data),
      .rt_valid         (rt_valid),
      .rt_sop           (rt_sop),
      .rt_eop           (rt_eop),
      .rt_commit        (rt_commit),
      .rt_data          (rt_data),
      .cap_start        (),
      .cap_done         (cap_done),
      .cap_fault        (cap_fault),
      .cap_upd_pending  (cap_upd_pending),
      .cap_hs_idle      (1'b0),
      .host_quiet       (host_quiet),
      .lb_pending       (1'b0),
      .lb_quiet         (),
      .lb_geo_ok        (),
      .lb_pattern_len   (),
      .lb_flush_len     (),
      .lb_active        (1'b0),
      .lb_valid         (1'b0),
      .lb_data          (32'd0),
      .lb_pop           (),
      .pk_in_valid      (pk_in_valid),
      .pk_in_ready      (),
      .pk_in_data       (pk_in_data),
      .pk_cut           (),
      .pk_keep          (),
      .pk_out_free      (pk_out_free),
      .tap_wr_host      (tap_wr_host),
      .tap_wr_host_data (tap_wr_host_data),
      .seg_host_rd      (),
      .host_unconfigured(host_unconfigured),
      .host_resync      ()
  );

  // opcode of the packet on the ring, whether one is open or has ended, and
  // whether a committed CONFIG has left since the head was last unconfigured
  reg [3:0] ring_opcode;
  reg       config_committed;
  reg       ring_open;
  reg       ring_used;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_opcode      <= 4'd0;
      config_committed <= 1'b0;
      ring_open        <= 1'b0;
      ring_used        <= 1'b0;
    end else begin
      if (rh_valid && rh_sop) ring_opcode <= rh_data[31:28];
      if (rh_valid && rh_eop) ring_used <= 1'b1;
      if (rh_valid && rh_eop) ring_open <= 1'b0;
      else if (rh_valid && rh_sop) ring_open <= 1'b1;
      if (rh_valid && rh_eop && rh_commit && ring_opcode == FR_OP_CONFIG) config_committed <= 1'b1;
    end
  end

  wire pattern_header = rh_valid && rh_sop && rh_data[31:28] == FR_OP_PATTERN;
  wire ring_inside = (ring_open && !(rh_valid && rh_eop)) || (rh_valid && rh_sop && !rh_eop);

  always @* begin
    if (rst_n) cover (pattern_header);
    if (rst_n) cover (host_quiet && ring_used);
    if (rst_n && host_quiet) assert (!ring_inside);
    // Lemmas for PDR: while a CONFIG is stored, checked or waits for an idle
    // capture, no packet is open on the ring. Without it the proof above no
    // longer converges once a checked CONFIG can wait. The same holds between
    // packets and while one is skipped. Without that second lemma the quiet
    // check took from seconds to more than eight minutes, with the order of
    // the head's flops in the model as the only change.
    if (rst_n && (u_dut.state_q == 4'd6 || u_dut.state_q == 4'd7 || u_dut.state_q == 4'd8)) assert (!ring_inside);
    if (rst_n && (u_dut.state_q == 4'd0 || u_dut.state_q == 4'd1)) assert (!ring_inside);
    if (rst_n && pattern_header) begin
      assert (!host_unconfigured);
      assert (config_committed);
    end
  end

endmodule
