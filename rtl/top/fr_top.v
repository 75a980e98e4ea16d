// Froe-DFT top: scan delivery ring, capture sequencer, memory test and repair, TAP.
// Holds only wiring and the status aggregation for the top segment.
module fr_top (
    clk,
    rst_n,
    in_valid,
    in_ready,
    in_data,
    out_valid,
    out_data,
    scan_en,
    core_shift,
    core_si,
    core_so,
    core_se,
    core_mode,
    cap_req,
    cap_pulses,
    cap_ack,
    mem_en,
    mem_we,
    mem_addr,
    mem_wdata,
    mem_rdata,
    otp_addr,
    otp_bit,
    otp_prog,
    otp_sense,
    otp_rdata,
    tck,
    trst_n,
    tms,
    tdi,
    tdo,
    tdo_en,
    sts_repair_done,
    sts_mbist_busy,
    sts_mbist_fail,
    sts_scan_fail,
    sts_cap_fault,
    sts_lbist_busy,
    sts_lbist_fail,
    axi_rst_n,
    axi_en,
    axi_awid,
    axi_awaddr,
    axi_awlen,
    axi_awsize,
    axi_awburst,
    axi_awlock,
    axi_awcache,
    axi_awprot,
    axi_awqos,
    axi_awvalid,
    axi_awready,
    axi_wdata,
    axi_wstrb,
    axi_wlast,
    axi_wvalid,
    axi_wready,
    axi_bid,
    axi_bresp,
    axi_bvalid,
    axi_bready,
    axi_arid,
    axi_araddr,
    axi_arlen,
    axi_arsize,
    axi_arburst,
    axi_arlock,
    axi_arcache,
    axi_arprot,
    axi_arqos,
    axi_arvalid,
    axi_arready,
    axi_rid,
    axi_rdata,
    axi_rresp,
    axi_rlast,
    axi_rvalid,
    axi_rready
);

  `include "fr_pkt.vh"
  `include "fr_mem.vh"
  `include "fr_seg.vh"
  `include "fr_build.vh"
  `include "fr_axi.vh"

  parameter NUM_NODES = 16;
  parameter NUM_DOMAINS = 4;
  parameter NUM_MEMS = 8;
  // memory list, one 32-bit entry per memory (see fr_mem.vh)
  parameter [32*16-1:0] MEM_LIST = {
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0000_0000,
    32'h0608_2020,  // 7: 128 x 8, 32 rows x 4, latency 1, group 3
    32'h0710_4100,  // 6: 4,096 x 16, 256 rows x 16, latency 2, group 3
    32'h0548_2040,  // 5: 256 x 72, 64 rows x 4, latency 2, group 2
    32'h0420_2200,  // 4: 2,048 x 32, 512 rows x 4, latency 1, group 2
    32'h0290_2080,  // 3: 512 x 144, 128 rows x 4, latency 1, group 1
    32'h0320_3400,  // 2: 8,192 x 32, 1,024 rows x 8, latency 2, group 1
    32'h0120_2010,  // 1: 64 x 32, 16 rows x 4, latency 2, group 0
    32'h0040_2100  // 0: 1,024 x 64, 256 rows x 4, latency 1, group 0
  };
  parameter [31:0] IDCODE = 32'h1F0D_F001;
  parameter AXI_ID_W = 4;
  parameter RET_DEPTH = FR_AXI_RET_DEPTH;

  `include "fr_mem_fn.vh"

  localparam NUM_STEPS = fr_ml_num_steps(0);

  input wire clk;
  input wire rst_n;

  // pad deserializer and serializer
  input wire in_valid;
  output wire in_ready;
  input wire [FR_WORD_W-1:0] in_data;
  output wire out_valid;
  output wire [FR_WORD_W-1:0] out_data;

  // core scan chains
  output wire scan_en;
  output wire [NUM_NODES-1:0] core_shift;
  output wire [FR_CHAINS*NUM_NODES-1:0] core_si;
  input wire [FR_CHAINS*NUM_NODES-1:0] core_so;

  // per-core scan enable and wrapper mode
  output wire [NUM_NODES-1:0] core_se;
  output wire [FR_CFG_MODE_W*NUM_NODES-1:0] core_mode;

  // clock controllers
  output wire [NUM_DOMAINS-1:0] cap_req;
  output wire [FR_CAP_PULSE_W*NUM_DOMAINS-1:0] cap_pulses;
  input wire [NUM_DOMAINS-1:0] cap_ack;

  // functional memory ports
  input wire [NUM_MEMS-1:0] mem_en;
  input wire [NUM_MEMS-1:0] mem_we;
  input wire [FR_ADDR_W*NUM_MEMS-1:0] mem_addr;
  input wire [FR_DATA_MAX*NUM_MEMS-1:0] mem_wdata;
  output wire [FR_DATA_MAX*NUM_MEMS-1:0] mem_rdata;

  // OTP macro
  output wire [FR_OTP_ADDR_W-1:0] otp_addr;
  output wire [FR_OTP_BIT_W-1:0] otp_bit;
  output wire otp_prog;
  output wire otp_sense;
  input wire [FR_OTP_WORD_W-1:0] otp_rdata;

  // test access port
  input wire tck;
  input wire trst_n;
  input wire tms;
  input wire tdi;
  output wire tdo;
  output wire tdo_en;

  // status
  output wire sts_repair_done;
  output wire sts_mbist_busy;
  output wire sts_mbist_fail;
  output wire sts_scan_fail;
  output wire sts_cap_fault;
  output wire sts_lbist_busy;
  output wire sts_lbist_fail;

  // AXI4 subordinate for in-field access
  input wire axi_rst_n;
  input wire axi_en;
  input wire [AXI_ID_W-1:0] axi_awid;
  input wire [FR_AXI_ADDR_W-1:0] axi_awaddr;
  input wire [7:0] axi_awlen;
  input wire [2:0] axi_awsize;
  input wire [1:0] axi_awburst;
  input wire axi_awlock;
  input wire [3:0] axi_awcache;
  input wire [2:0] axi_awprot;
  input wire [3:0] axi_awqos;
  input wire axi_awvalid;
  output wire axi_awready;
  input wire [FR_WORD_W-1:0] axi_wdata;
  input wire [3:0] axi_wstrb;
  input wire axi_wlast;
  input wire axi_wvalid;
  output wire axi_wready;
  output wire [AXI_ID_W-1:0] axi_bid;
  output wire [1:0] axi_bresp;
  output wire axi_bvalid;
  input wire axi_bready;
  input wire [AXI_ID_W-1:0] axi_arid;
  input wire [FR_AXI_ADDR_W-1:0] axi_araddr;
  input wire [7:0] axi_arlen;
  input wire [2:0] axi_arsize;
  input wire [1:0] axi_arburst;
  input wire axi_arlock;
  input wire [3:0] axi_arcache;
  input wire [2:0] axi_arprot;
  input wire [3:0] axi_arqos;
  input wire axi_arvalid;
  output wire axi_arready;
  output wire [AXI_ID_W-1:0] axi_rid;
  output wire [FR_WORD_W-1:0] axi_rdata;
  output wire [1:0] axi_rresp;
  output wire axi_rlast;
  output wire axi_rvalid;
  input wire axi_rready;

  // ring
  wire [NUM_NODES:0] ring_valid;
  wire [NUM_NODES:0] ring_sop;
  wire [NUM_NODES:0] ring_eop;
  wire [NUM_NODES:0] ring_commit;
  wire [FR_WORD_W*(NUM_NODES+1)-1:0] ring_data;
  wire [NUM_NODES-1:0] node_fail;

  // capture handshake with the host
  wire cap_start;
  wire cap_done;
  wire cap_fault_event;
  wire cap_busy;
  wire cap_upd_pending;
  wire cap_fault_any;
  wire host_quiet;
  wire host_unconfigured;
  wire host_resync;
  wire cap_hs_idle;

  // logic BIST source at the head and signature at the tail
  wire lb_pending;
  wire lb_quiet;
  wire lb_geo_ok;
  wire [FR_HDR_LEN_W-1:0] lb_pattern_len;
  wire [FR_HDR_LEN_W-1:0] lb_flush_len;
  wire lb_active;
  wire lb_valid;
  wire [FR_WORD_W-1:0] lb_data;
  wire lb_pop;
  wire out_sop;
  wire out_eop;
  wire lbist_busy;
  wire lbist_fail;

  // packet path to and from the AXI queues
  wire pk_in_valid;
  wire pk_in_ready;
  wire [FR_WORD_W-1:0] pk_in_data;
  wire pk_cut;
  wire pk_keep;
  wire [FR_AXI_RET_W-1:0] pk_out_free;

  // segment network: TAP updates, and the merged update bus that every unit decodes
  wire [FR_NUM_SEGS-1:0] tap_wr_valid;
  wire [FR_SEG_WR_MAX-1:0] tap_wr_data;
  wire [FR_NUM_SEGS-1:0] upd_valid;
  wire [FR_SEG_WR_MAX-1:0] upd_data;
  wire [FR_TOP_UPD_COUNT_W-1:0] tap_upd_count;
  wire [FR_SEG_TOP_W-1:0] seg_top_rd;
  wire [FR_SEG_HOST_W-1:0] seg_host_rd;
  wire [FR_SEG_CAP_W-1:0] seg_cap_rd;
  wire [FR_SEG_MBIST_W-1:0] seg_mbist_rd;
  wire [FR_SEG_BIRA_W-1:0] seg_bira_rd;
  wire [FR_SEG_FUSE_W-1:0] seg_fuse_rd;
  wire [FR_SEG_LBIST_W-1:0] seg_lbist_rd;

  // MBIST broadcast
  wire mb_test;
  wire mb_run_start;
  wire [FR_STEP_W-1:0] mb_step;
  wire mb_step_start;
  wire mb_step_end;
  wire mb_cmd_en;
  wire mb_cmd_we;
  wire [FR_ROW_W-1:0] mb_cmd_row;
  wire [FR_COL_W-1:0] mb_cmd_col;
  wire [FR_DATA_MAX-1:0] mb_cmd_data;
  wire mb_rd1_en;
  wire [FR_ROW_W-1:0] mb_rd1_row;
  wire [FR_COL_W-1:0] mb_rd1_col;
  wire [FR_DATA_MAX-1:0] mb_rd1_exp;
  wire mb_rd2_en;
  wire [FR_ROW_W-1:0] mb_rd2_row;
  wire [FR_COL_W-1:0] mb_rd2_col;
  wire [FR_DATA_MAX-1:0] mb_rd2_exp;
  wire mbist_busy;
  wire mbist_done;
  wire mbist_fail;

  // collar fail capture
  wire [NUM_MEMS-1:0] cf_valid;
  wire [FR_DATA_MAX*NUM_MEMS-1:0] cf_bits;
  wire [2*NUM_MEMS-1:0] cf_hit;

  // group fail records to BIRA
  wire [FR_NUM_GROUPS-1:0] gf_valid;
  wire [FR_ROW_W*FR_NUM_GROUPS-1:0] gf_row;
  wire [FR_DATA_MAX*FR_NUM_GROUPS-1:0] gf_bits;
  wire [2*FR_NUM_GROUPS-1:0] gf_hit;
  wire [FR_MAX_MEMS*FR_NUM_GROUPS-1:0] grp_mem_fail;
  reg [FR_MAX_MEMS-1:0] mem_fail;

  // BIRA results and current repairs
  wire [FR_NUM_GROUPS-1:0] br_done;
  wire [2*FR_NUM_GROUPS-1:0] br_status;
  wire [FR_REP_W*FR_NUM_GROUPS-1:0] br_repair;
  wire [FR_NUM_GROUPS-1:0] br_changed;
  wire [FR_REP_W*FR_NUM_GROUPS-1:0] cur_repair;
  wire fu_step_done;
  wire repair_done;
  wire fuse_full;
  wire fuse_prog_err;
  wire fuse_flag_any;
  wire unrepairable_any;

  // repair chain, fuse controller through every collar and back
  wire rc_shift;
  wire [NUM_MEMS:0] rc_chain;

  wire clk_rst_n;
  reg clk_reset_seen_q;

  genvar n;
  genvar m;
  genvar g;

  fr_rst_sync u_rst_sync (
      .clk      (clk),
      .rst_n_in (rst_n),
      .rst_n_out(clk_rst_n)
  );

  // scan delivery
  fr_host #(
      .NUM_NODES(NUM_NODES)
  ) u_host (
      .clk              (clk),
      .rst_n            (clk_rst_n),
      .in_valid         (in_valid),
      .in_ready         (in_ready),
      .in_data          (in_data),
      .out_valid        (out_valid),
      .out_data         (out_data),
      .out_sop          (out_sop),
      .out_eop          (out_eop),
      .rh_valid         (ring_valid[0]),
      .rh_sop           (ring_sop[0]),
      .rh_eop           (ring_eop[0]),
      .rh_commit        (ring_commit[0]),
      .rh_data          (ring_data[0+:FR_WORD_W]),
      .rt_valid         (ring_valid[NUM_NODES]),
      .rt_sop           (ring_sop[NUM_NODES]),
      .rt_eop           (ring_eop[NUM_NODES]),
      .rt_commit        (ring_commit[NUM_NODES]),
      .rt_data          (ring_data[FR_WORD_W*NUM_NODES+:FR_WORD_W]),
      .cap_start        (cap_start),
      .cap_done         (cap_done),
      .cap_fault        (cap_fault_event),
      .cap_upd_pending  (cap_upd_pending),
      .cap_hs_idle      (cap_hs_idle),
      .host_quiet       (host_quiet),
      .lb_pending       (lb_pending),
      .lb_quiet         (lb_quiet),
      .lb_geo_ok        (lb_geo_ok),
      .lb_pattern_len   (lb_pattern_len),
      .lb_flush_len     (lb_flush_len),
      .lb_active        (lb_active),
      .lb_valid         (lb_valid),
      .lb_data          (lb_data),
      .lb_pop           (lb_pop),
      .pk_in_valid      (pk_in_valid),
      .pk_in_ready      (pk_in_ready),
      .pk_in_data       (pk_in_data),
      .pk_cut           (pk_cut),
      .pk_keep          (pk_keep),
      .pk_out_free      (pk_out_free),
      .tap_wr_host      (upd_valid[FR_SEG_HOST]),
      .tap_wr_host_data (upd_data[FR_SEG_HOST_WR_W-1:0]),
      .seg_host_rd      (seg_host_rd),
      .host_unconfigured(host_unconfigured),
      .host_resync      (host_resync)
  );

  generate
    for (n = 0; n < NUM_NODES; n = n + 1) begin : g_node
      fr_node u_node (
          .clk       (clk),
          .rst_n     (clk_rst_n),
          .node_index(n[FR_NODE_IDX_W-1:0]),
          .ri_valid  (ring_valid[n]),
          .ri_sop    (ring_sop[n]),
          .ri_eop    (ring_eop[n]),
          .ri_commit (ring_commit[n]),
          .ri_data   (ring_data[FR_WORD_W*n+:FR_WORD_W]),
          .ro_valid  (ring_valid[n+1]),
          .ro_sop    (ring_sop[n+1]),
          .ro_eop    (ring_eop[n+1]),
          .ro_commit (ring_commit[n+1]),
          .ro_data   (ring_data[FR_WORD_W*(n+1)+:FR_WORD_W]),
          .core_shift(core_shift[n]),
          .core_si   (core_si[FR_CHAINS*n+:FR_CHAINS]),
          .core_so   (core_so[FR_CHAINS*n+:FR_CHAINS]),
          .scan_en   (scan_en),
          .core_se   (core_se[n]),
          .core_mode (core_mode[FR_CFG_MODE_W*n+:FR_CFG_MODE_W]),
          .node_fail (node_fail[n])
      );
    end
  endgenerate

  fr_cap #(
      .NUM_DOMAINS(NUM_DOMAINS)
  ) u_cap (
      .clk            (clk),
      .rst_n          (clk_rst_n),
      .cap_start      (cap_start),
      .cap_done       (cap_done),
      .cap_fault      (cap_fault_event),
      .cap_busy       (cap_busy),
      .scan_en        (scan_en),
      .cap_req        (cap_req),
      .cap_pulses     (cap_pulses),
      .cap_ack        (cap_ack),
      .tap_wr_cap     (upd_valid[FR_SEG_CAP]),
      .tap_wr_cap_data(upd_data[FR_SEG_CAP_WR_W-1:0]),
      .seg_cap_rd     (seg_cap_rd),
      .cap_upd_pending(cap_upd_pending),
      .host_quiet     (host_quiet),
      .cap_hs_idle    (cap_hs_idle),
      .cap_fault_any  (cap_fault_any)
  );

  fr_lbist u_lbist (
      .clk              (clk),
      .rst_n            (clk_rst_n),
      .tap_wr_lbist     (upd_valid[FR_SEG_LBIST]),
      .tap_wr_lbist_data(upd_data[FR_SEG_LBIST_WR_W-1:0]),
      .seg_lbist_rd     (seg_lbist_rd),
      .lb_pending       (lb_pending),
      .lb_quiet         (lb_quiet),
      .lb_geo_ok        (lb_geo_ok),
      .lb_pattern_len   (lb_pattern_len),
      .lb_flush_len     (lb_flush_len),
      .lb_active        (lb_active),
      .lb_valid         (lb_valid),
      .lb_data          (lb_data),
      .lb_pop           (lb_pop),
      .ret_valid        (out_valid),
      .ret_data         (out_data),
      .ret_sop          (out_sop),
      .ret_eop          (out_eop),
      .cap_fault        (cap_fault_event),
      .lbist_busy       (lbist_busy),
      .lbist_fail       (lbist_fail)
  );

  // memory test and repair
  fr_mbist #(
      .NUM_MEMS(NUM_MEMS),
      .MEM_LIST(MEM_LIST)
  ) u_mbist (
      .clk              (clk),
      .rst_n            (clk_rst_n),
      .repair_done      (repair_done),
      .tap_wr_mbist     (upd_valid[FR_SEG_MBIST]),
      .tap_wr_mbist_data(upd_data[FR_SEG_MBIST_WR_W-1:0]),
      .seg_mbist_rd     (seg_mbist_rd),
      .mem_fail         (mem_fail),
      .mb_test          (mb_test),
      .mb_run_start     (mb_run_start),
      .mb_step          (mb_step),
      .mb_step_start    (mb_step_start),
      .mb_step_end      (mb_step_end),
      .mb_cmd_en        (mb_cmd_en),
      .mb_cmd_we        (mb_cmd_we),
      .mb_cmd_row       (mb_cmd_row),
      .mb_cmd_col       (mb_cmd_col),
      .mb_cmd_data      (mb_cmd_data),
      .mb_rd1_en        (mb_rd1_en),
      .mb_rd1_row       (mb_rd1_row),
      .mb_rd1_col       (mb_rd1_col),
      .mb_rd1_exp       (mb_rd1_exp),
      .mb_rd2_en        (mb_rd2_en),
      .mb_rd2_row       (mb_rd2_row),
      .mb_rd2_col       (mb_rd2_col),
      .mb_rd2_exp       (mb_rd2_exp),
      .fu_step_done     (fu_step_done),
      .mbist_busy       (mbist_busy),
      .mbist_done       (mbist_done),
      .mbist_fail       (mbist_fail)
  );

  generate
    for (m = 0; m < NUM_MEMS; m = m + 1) begin : g_mem
      fr_coll #(
          .ROWS     (fr_ml_rows(m)),
          .ROW_BITS (fr_rep_row_w(m)),
          .COL_BITS (fr_ml_colb(m)),
          .WIDTH    (fr_ml_width(m)),
          .PCOL_BITS(fr_rep_col_w(m)),
          .LATENCY  (fr_ml_lat2(m) + 1),
          .GROUP    (fr_ml_group(m)),
          .STEP     (fr_ml_step(m))
      ) u_coll (
          .clk        (clk),
          .rst_n      (clk_rst_n),
          .fn_en      (mem_en[m]),
          .fn_we      (mem_we[m]),
          .fn_addr    (mem_addr[FR_ADDR_W*m+:FR_ADDR_W]),
          .fn_wdata   (mem_wdata[FR_DATA_MAX*m+:fr_ml_width(m)]),
          .fn_rdata   (mem_rdata[FR_DATA_MAX*m+:fr_ml_width(m)]),
          .mb_test    (mb_test),
          .mb_step    (mb_step),
          .mb_cmd_en  (mb_cmd_en),
          .mb_cmd_we  (mb_cmd_we),
          .mb_cmd_row (mb_cmd_row),
          .mb_cmd_col (mb_cmd_col),
          .mb_cmd_data(mb_cmd_data[fr_ml_width(m)-1:0]),
          .mb_rd1_en  (mb_rd1_en),
          .mb_rd1_row (mb_rd1_row),
          .mb_rd1_col (mb_rd1_col),
          .mb_rd1_exp (mb_rd1_exp[fr_ml_width(m)-1:0]),
          .mb_rd2_en  (mb_rd2_en),
          .mb_rd2_row (mb_rd2_row),
          .mb_rd2_col (mb_rd2_col),
          .mb_rd2_exp (mb_rd2_exp[fr_ml_width(m)-1:0]),
          .cf_valid   (cf_valid[m]),
          .cf_bits    (cf_bits[FR_DATA_MAX*m+:fr_ml_width(m)]),
          .cf_hit     (cf_hit[2*m+:2]),
          .rc_shift   (rc_shift),
          .rc_si      (rc_chain[m]),
          .rc_so      (rc_chain[m+1])
      );

      if (fr_ml_width(m) < FR_DATA_MAX) begin : g_pad
        assign mem_rdata[FR_DATA_MAX*m+fr_ml_width(
            m
        )+:FR_DATA_MAX-fr_ml_width(
            m
        )] = {(FR_DATA_MAX - fr_ml_width(
            m
        )) {1'b0}};
        assign cf_bits[FR_DATA_MAX*m+fr_ml_width(
            m
        )+:FR_DATA_MAX-fr_ml_width(
            m
        )] = {(FR_DATA_MAX - fr_ml_width(
            m
        )) {1'b0}};
      end
    end
  endgenerate

  generate
    for (g = 0; g < FR_NUM_GROUPS; g = g + 1) begin : g_group
      fr_grp #(
          .GROUP   (g),
          .NUM_MEMS(NUM_MEMS),
          .MEM_LIST(MEM_LIST)
      ) u_grp (
          .clk         (clk),
          .rst_n       (clk_rst_n),
          .mb_test     (mb_test),
          .mb_run_start(mb_run_start),
          .mb_step     (mb_step),
          .mb_rd1_row  (mb_rd1_row),
          .mb_rd2_row  (mb_rd2_row),
          .cf_valid    (cf_valid),
          .cf_bits     (cf_bits),
          .cf_hit      (cf_hit),
          .gf_valid    (gf_valid[g]),
          .gf_row      (gf_row[FR_ROW_W*g+:FR_ROW_W]),
          .gf_bits     (gf_bits[FR_DATA_MAX*g+:FR_DATA_MAX]),
          .gf_hit      (gf_hit[2*g+:2]),
          .mem_fail    (grp_mem_fail[FR_MAX_MEMS*g+:FR_MAX_MEMS])
      );

      fr_bira #(
          .GROUP   (g),
          .NUM_MEMS(NUM_MEMS),
          .MEM_LIST(MEM_LIST)
      ) u_bira (
          .clk          (clk),
          .rst_n        (clk_rst_n),
          .mb_step      (mb_step),
          .mb_step_start(mb_step_start),
          .mb_step_end  (mb_step_end),
          .cur_repair   (cur_repair[FR_REP_W*g+:FR_REP_W]),
          .gf_valid     (gf_valid[g]),
          .gf_row       (gf_row[FR_ROW_W*g+:FR_ROW_W]),
          .gf_bits      (gf_bits[FR_DATA_MAX*g+:FR_DATA_MAX]),
          .gf_hit       (gf_hit[2*g+:2]),
          .br_done      (br_done[g]),
          .br_status    (br_status[2*g+:2]),
          .br_repair    (br_repair[FR_REP_W*g+:FR_REP_W]),
          .br_changed   (br_changed[g])
      );
    end
  endgenerate

  integer group_index;
  always @(*) begin
    mem_fail = {FR_MAX_MEMS{1'b0}};
    for (group_index = 0; group_index < FR_NUM_GROUPS; group_index = group_index + 1)
    mem_fail = mem_fail | grp_mem_fail[FR_MAX_MEMS*group_index+:FR_MAX_MEMS];
  end

  fr_fuse #(
      .NUM_MEMS(NUM_MEMS),
      .MEM_LIST(MEM_LIST)
  ) u_fuse (
      .clk             (clk),
      .rst_n           (clk_rst_n),
      .otp_addr        (otp_addr),
      .otp_bit         (otp_bit),
      .otp_prog        (otp_prog),
      .otp_sense       (otp_sense),
      .otp_rdata       (otp_rdata),
      .rc_shift        (rc_shift),
      .rc_si           (rc_chain[0]),
      .rc_so           (rc_chain[NUM_MEMS]),
      .mb_step         (mb_step),
      .mbist_busy      (mbist_busy),
      .br_done         (br_done),
      .br_status       (br_status),
      .br_repair       (br_repair),
      .br_changed      (br_changed),
      .cur_repair      (cur_repair),
      .fu_step_done    (fu_step_done),
      .repair_done     (repair_done),
      .tap_wr_fuse     (upd_valid[FR_SEG_FUSE]),
      .tap_wr_fuse_data(upd_data[FR_SEG_FUSE_WR_W-1:0]),
      .seg_fuse_rd     (seg_fuse_rd),
      .tap_wr_bira     (upd_valid[FR_SEG_BIRA]),
      .tap_wr_bira_data(upd_data[FR_SEG_BIRA_WR_W-1:0]),
      .seg_bira_rd     (seg_bira_rd),
      .fuse_full       (fuse_full),
      .fuse_prog_err   (fuse_prog_err),
      .fuse_flag_any   (fuse_flag_any),
      .unrepairable_any(unrepairable_any)
  );

  // test access port and segment network
  fr_tap #(
      .IDCODE(IDCODE)
  ) u_tap (
      .tck          (tck),
      .trst_n       (trst_n),
      .tms          (tms),
      .tdi          (tdi),
      .tdo          (tdo),
      .tdo_en       (tdo_en),
      .clk          (clk),
      .rst_n        (clk_rst_n),
      .tap_wr_valid (tap_wr_valid),
      .tap_wr_data  (tap_wr_data),
      .tap_upd_count(tap_upd_count),
      .seg_top_rd   (seg_top_rd),
      .seg_host_rd  (seg_host_rd),
      .seg_cap_rd   (seg_cap_rd),
      .seg_mbist_rd (seg_mbist_rd),
      .seg_bira_rd  (seg_bira_rd),
      .seg_fuse_rd  (seg_fuse_rd),
      .seg_lbist_rd (seg_lbist_rd)
  );

  // AXI access: register map, packet queues and the update bus
  fr_axi #(
      .AXI_ID_W (AXI_ID_W),
      .RET_DEPTH(RET_DEPTH),
      .IDCODE   (IDCODE)
  ) u_axi (
      .clk         (clk),
      .rst_n       (clk_rst_n),
      .axi_rst_n   (axi_rst_n),
      .axi_en      (axi_en),
      .axi_awid    (axi_awid),
      .axi_awaddr  (axi_awaddr),
      .axi_awlen   (axi_awlen),
      .axi_awsize  (axi_awsize),
      .axi_awburst (axi_awburst),
      .axi_awvalid (axi_awvalid),
      .axi_awready (axi_awready),
      .axi_wdata   (axi_wdata),
      .axi_wstrb   (axi_wstrb),
      .axi_wlast   (axi_wlast),
      .axi_wvalid  (axi_wvalid),
      .axi_wready  (axi_wready),
      .axi_bid     (axi_bid),
      .axi_bresp   (axi_bresp),
      .axi_bvalid  (axi_bvalid),
      .axi_bready  (axi_bready),
      .axi_arid    (axi_arid),
      .axi_araddr  (axi_araddr),
      .axi_arlen   (axi_arlen),
      .axi_arsize  (axi_arsize),
      .axi_arburst (axi_arburst),
      .axi_arvalid (axi_arvalid),
      .axi_arready (axi_arready),
      .axi_rid     (axi_rid),
      .axi_rdata   (axi_rdata),
      .axi_rresp   (axi_rresp),
      .axi_rlast   (axi_rlast),
      .axi_rvalid  (axi_rvalid),
      .axi_rready  (axi_rready),
      .tap_wr_valid(tap_wr_valid),
      .tap_wr_data (tap_wr_data),
      .upd_valid   (upd_valid),
      .upd_data    (upd_data),
      .seg_top_rd  (seg_top_rd),
      .seg_host_rd (seg_host_rd),
      .seg_cap_rd  (seg_cap_rd),
      .seg_mbist_rd(seg_mbist_rd),
      .seg_bira_rd (seg_bira_rd),
      .seg_fuse_rd (seg_fuse_rd),
      .seg_lbist_rd(seg_lbist_rd),
      .pk_in_valid (pk_in_valid),
      .pk_in_ready (pk_in_ready),
      .pk_in_data  (pk_in_data),
      .pk_cut      (pk_cut),
      .pk_keep     (pk_keep),
      .pk_ret_valid(out_valid),
      .pk_ret_data (out_data),
      .pk_out_free (pk_out_free)
  );

  // status aggregation
  always @(posedge clk or negedge clk_rst_n) begin
    if (!clk_rst_n) clk_reset_seen_q <= 1'b1;
    else if (upd_valid[FR_SEG_TOP] && upd_data[FR_TOP_CLEAR]) clk_reset_seen_q <= 1'b0;
  end

  wire scan_fail_any = |node_fail;

  assign seg_top_rd = {
    {(FR_SEG_TOP_W - FR_TOP_LBIST_FAIL - 1) {1'b0}},
    lbist_fail,
    lbist_busy,
    seg_host_rd[FR_HOST_PENDING] | seg_cap_rd[FR_CAP_PENDING],
    seg_mbist_rd[FR_MB_REFUSED] | seg_fuse_rd[FR_FU_REFUSED],
    host_resync,
    host_unconfigured,
    cap_fault_any,
    scan_fail_any,
    fuse_flag_any,
    fuse_prog_err,
    fuse_full,
    unrepairable_any,
    mbist_fail,
    mbist_done,
    mbist_busy,
    repair_done,
    clk_reset_seen_q,
    tap_upd_count,
    {(FR_TOP_UPD_COUNT_LSB - FR_TOP_CLEAR - 1) {1'b0}},
    1'b0
  };

  assign sts_repair_done = repair_done;
  assign sts_mbist_busy = mbist_busy;
  assign sts_mbist_fail = mbist_fail;
  assign sts_scan_fail = scan_fail_any;
  assign sts_cap_fault = cap_fault_any;
  assign sts_lbist_busy = lbist_busy;
  assign sts_lbist_fail = lbist_fail;

endmodule
