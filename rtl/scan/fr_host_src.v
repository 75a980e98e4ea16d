// Word source of the head.
// The head loads its next word from the pad input queue, or from the logic
// BIST generator while a run is active. A generated word comes with its header
// CRC-8 and format taken as good, and its length is checked like a pad word.
// The quiet point for a pending start and the figures that the generator takes
// at the grant are formed here as well.
module fr_host_src (
    clk,
    rst_n,
    queue_valid,
    queue_word,
    queue_crc_ok,
    queue_format_ok,
    queue_opened,
    queue_pop,
    word_room,
    src_load,
    src_word,
    src_crc_ok,
    src_format_ok,
    src_length_ok,
    src_opened,
    geo_enabled,
    geo_pattern_len,
    geo_flush_len,
    unconfigured_next,
    compare_next,
    head_quiet,
    host_pending,
    cap_upd_pending,
    cap_hs_idle,
    lb_pending,
    lb_quiet,
    lb_geo_ok,
    lb_pattern_len,
    lb_flush_len,
    lb_active,
    lb_valid,
    lb_data,
    lb_pop
);

  `include "fr_pkt.vh"

  parameter NUM_NODES = 16;

  localparam ENABLED_W = FR_NODE_IDX_W + 1;
  localparam FLUSH_LEN_W = 6;
  localparam integer NODE_COUNT = NUM_NODES;
  localparam [FR_HDR_LEN_W-1:0] NODE_WORDS = NODE_COUNT[FR_HDR_LEN_W-1:0];

  input wire clk;
  input wire rst_n;

  // pad input queue
  input wire queue_valid;
  input wire [FR_WORD_W-1:0] queue_word;
  input wire queue_crc_ok;
  input wire queue_format_ok;
  input wire queue_opened;
  output wire queue_pop;

  // head word register
  input wire word_room;
  output wire src_load;
  output wire [FR_WORD_W-1:0] src_word;
  output wire src_crc_ok;
  output wire src_format_ok;
  output wire src_length_ok;
  output wire src_opened;

  // geometry in use
  input wire [ENABLED_W-1:0] geo_enabled;
  input wire [FR_HDR_LEN_W-1:0] geo_pattern_len;
  input wire [FLUSH_LEN_W-1:0] geo_flush_len;
  input wire unconfigured_next;
  input wire compare_next;

  // quiet point
  input wire head_quiet;
  input wire host_pending;
  input wire cap_upd_pending;
  input wire cap_hs_idle;

  // logic BIST generator
  input wire lb_pending;
  output wire lb_quiet;
  output wire lb_geo_ok;
  output wire [FR_HDR_LEN_W-1:0] lb_pattern_len;
  output wire [FR_HDR_LEN_W-1:0] lb_flush_len;
  input wire lb_active;
  input wire lb_valid;
  input wire [FR_WORD_W-1:0] lb_data;
  output wire lb_pop;

  // source select
  wire src_valid = lb_active ? lb_valid : queue_valid;
  assign src_load = src_valid && word_room;
  assign queue_pop = src_load && !lb_active;
  assign lb_pop = src_load && lb_active;
  assign src_word = lb_active ? lb_data : queue_word;
  assign src_crc_ok = lb_active || queue_crc_ok;
  assign src_format_ok = lb_active || queue_format_ok;
  assign src_opened = !lb_active && queue_opened;

  // length check against the geometry
  wire [FR_HDR_OP_W-1:0] src_opcode = src_word[FR_HDR_OP_LSB+:FR_HDR_OP_W];
  wire [FR_HDR_LEN_W-1:0] src_length = src_word[FR_HDR_LEN_LSB+:FR_HDR_LEN_W];
  reg length_ok;

  always @(*) begin
    case (src_opcode)
      FR_OP_CONFIG, FR_OP_STATUS: length_ok = (src_length == NODE_WORDS);
      FR_OP_MASK:
      length_ok = (src_length == {{(FR_HDR_LEN_W - ENABLED_W - 1) {1'b0}}, geo_enabled, 1'b0});
      FR_OP_PATTERN: length_ok = (src_length == geo_pattern_len);
      FR_OP_FLUSH:
      length_ok = (src_length == {{(FR_HDR_LEN_W - FLUSH_LEN_W) {1'b0}}, geo_flush_len});
      default: length_ok = (src_length == {FR_HDR_LEN_W{1'b0}});
    endcase
  end

  assign src_length_ok = length_ok;

  // A run may start only on a configuration without compare mode, because
  // the generated expected and mask fields would be random. The flop follows
  // the head state of the same cycle, so the grant sees any update applied
  // just before it.
  reg geo_ok_q;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      geo_ok_q <= 1'b0;
    end else begin
      geo_ok_q <= !unconfigured_next && !compare_next;
    end
  end

  // Every pending host and capture update is applied at the quiet point
  // before the start is decided there.
  assign lb_quiet = head_quiet && lb_pending && cap_hs_idle && !host_pending && !cap_upd_pending;
  assign lb_geo_ok = geo_ok_q;
  assign lb_pattern_len = geo_pattern_len;
  assign lb_flush_len = {{(FR_HDR_LEN_W - FLUSH_LEN_W) {1'b0}}, geo_flush_len};

endmodule
