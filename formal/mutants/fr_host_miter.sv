// Original and mutated bus head side by side on the same inputs
module fr_host_miter #(
    parameter NUM_NODES = 2
) (
    input wire        clk,
    input wire        rst_in_n,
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
    input wire [ 1:0] tap_wr_host_data
);

  // Both copies start in reset, and later resets come from the free input.
  reg started = 1'b0;
  always @(posedge clk) started <= 1'b1;
  wire rst_n = started && rst_in_n;

  wire        gold_in_ready;
  wire        gold_out_valid;
  wire [31:0] gold_out_data;
  wire        gold_rh_valid;
  wire        gold_rh_sop;
  wire        gold_rh_eop;
  wire        gold_rh_commit;
  wire [31:0] gold_rh_data;
  wire        gold_cap_start;
  wire        gold_host_quiet;
  wire [63:0] gold_seg_host_rd;
  wire        gold_host_unconfigured;
  wire        gold_host_resync;

  wire        gate_in_ready;
  wire        gate_out_valid;
  wire [31:0] gate_out_data;
  wire        gate_rh_valid;
  wire        gate_rh_sop;
  wire        gate_rh_eop;
  wire        gate_rh_commit;
  wire [31:0] gate_rh_data;
  wire        gate_cap_start;
  wire        gate_host_quiet;
  wire [63:0] gate_seg_host_rd;
  wire        gate_host_unconfigured;
  wire        gate_host_resync;

  fr_host #(
      .NUM_NODES(NUM_NODES)
  ) u_gold (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (in_valid),
      .in_ready         (gold_in_ready),
      .in_data          (in_data),
      .out_valid        (gold_out_valid),
      .out_data         (gold_out_data),
      .rh_valid         (gold_rh_valid),
      .rh_sop           (gold_rh_sop),
      .rh_eop           (gold_rh_eop),
      .rh_commit        (gold_rh_commit),
      .rh_data          (gold_rh_data),
      .rt_valid         (rt_valid),
      .rt_sop           (rt_sop),
      .rt_eop           (rt_eop),
      .rt_commit        (rt_commit),
      .rt_data          (rt_data),
      .cap_start        (gold_cap_start),
      .cap_done         (cap_done),
      .cap_fault        (cap_fault),
      .cap_upd_pending  (cap_upd_pending),
      .host_quiet       (gold_host_quiet),
      .tap_wr_host      (tap_wr_host),
      .tap_wr_host_data (tap_wr_host_data),
      .seg_host_rd      (gold_seg_host_rd),
      .host_unconfigured(gold_host_unconfigured),
      .host_resync      (gold_host_resync)
  );

  fr_host_mutant #(
      .NUM_NODES(NUM_NODES)
  ) u_gate (
      .clk              (clk),
      .rst_n            (rst_n),
      .in_valid         (in_valid),
      .in_ready         (gate_in_ready),
      .in_data          (in_data),
      .out_valid        (gate_out_valid),
      .out_data         (gate_out_data),
      .rh_valid         (gate_rh_valid),
      .rh_sop           (gate_rh_sop),
      .rh_eop           (gate_rh_eop),
      .rh_commit        (gate_rh_commit),
      .rh_data          (gate_rh_data),
      .rt_valid         (rt_valid),
      .rt_sop           (rt_sop),
      .rt_eop           (rt_eop),
      .rt_commit        (rt_commit),
      .rt_data          (rt_data),
      .cap_start        (gate_cap_start),
      .cap_done         (cap_done),
      .cap_fault        (cap_fault),
      .cap_upd_pending  (cap_upd_pending),
      .host_quiet       (gate_host_quiet),
      .tap_wr_host      (tap_wr_host),
      .tap_wr_host_data (tap_wr_host_data),
      .seg_host_rd      (gate_seg_host_rd),
      .host_unconfigured(gate_host_unconfigured),
      .host_resync      (gate_host_resync)
  );

`ifdef RING_RETURN
  // The ring only returns what the head sent, so a CONFIG header can reach
  // the tail only after the head has sent one since reset.
  reg head_sent_config;
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) head_sent_config <= 1'b0;
    else if (gold_rh_valid && gold_rh_sop && (gold_rh_data[31:28] == 4'd1)) head_sent_config <= 1'b1;
  end

  always @* begin
    if (rst_n && rt_valid && rt_sop && (rt_data[31:28] == 4'd1)) assume (head_sent_config);
  end
`endif

  // every output port, every cycle
  always @* begin
    assert (gold_in_ready == gate_in_ready);
    assert (gold_out_valid == gate_out_valid);
    assert (gold_out_data == gate_out_data);
    assert (gold_rh_valid == gate_rh_valid);
    assert (gold_rh_sop == gate_rh_sop);
    assert (gold_rh_eop == gate_rh_eop);
    assert (gold_rh_commit == gate_rh_commit);
    assert (gold_rh_data == gate_rh_data);
    assert (gold_cap_start == gate_cap_start);
    assert (gold_host_quiet == gate_host_quiet);
    assert (gold_seg_host_rd == gate_seg_host_rd);
    assert (gold_host_unconfigured == gate_host_unconfigured);
    assert (gold_host_resync == gate_host_resync);
  end

endmodule
