// PKT_OUT queue of returned words kept for software. A returned word is
// registered once before it is written to its entry, so the tail's output
// fans out to the entries from a flop of this unit. The free count takes the
// word as it arrives, so the head's credit sees no extra lag, and the queue
// reads empty until the word has reached its entry.
module fr_axi_out (
    clk,
    rst_n,
    keep,
    ret_valid,
    ret_data,
    pop,
    empty,
    head,
    free
);

  `include "fr_pkt.vh"
  `include "fr_axi.vh"

  parameter RET_DEPTH = FR_AXI_RET_DEPTH;

  localparam PTR_W = (RET_DEPTH > 1) ? $clog2(RET_DEPTH) : 1;
  localparam integer LAST = RET_DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = LAST[PTR_W-1:0];
  localparam integer DEPTH = RET_DEPTH;
  localparam [FR_AXI_RET_W-1:0] FREE_ALL = DEPTH[FR_AXI_RET_W-1:0];

  input wire clk;
  input wire rst_n;

  // returned words
  input wire keep;
  input wire ret_valid;
  input wire [FR_WORD_W-1:0] ret_data;

  // read port
  input wire pop;
  output wire empty;
  output wire [FR_WORD_W-1:0] head;
  output wire [FR_AXI_RET_W-1:0] free;

  reg [PTR_W-1:0] write_ptr_q;
  reg [PTR_W-1:0] read_ptr_q;
  reg [FR_AXI_RET_W-1:0] free_q;
  reg stage_valid_q;
  reg [FR_WORD_W-1:0] stage_data_q;

  // The head's credit keeps a returned word from finding the queue full, and
  // the checker asserts it.
  wire write = keep && ret_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= write;
    end
  end

  always @(posedge clk) begin
    stage_data_q <= ret_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= {PTR_W{1'b0}};
      read_ptr_q <= {PTR_W{1'b0}};
      free_q <= FREE_ALL;
    end else begin
      if (stage_valid_q)
        write_ptr_q <= (write_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : write_ptr_q + 1'b1;
      if (pop) read_ptr_q <= (read_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : read_ptr_q + 1'b1;
      if (write && !pop) free_q <= free_q - 1'b1;
      else if (pop && !write) free_q <= free_q + 1'b1;
    end
  end

  // storage, one gated entry per word
  wire [RET_DEPTH*FR_WORD_W-1:0] entries;

  genvar k;
  generate
    for (k = 0; k < RET_DEPTH; k = k + 1) begin : g_entry
      wire entry_clk;
      reg [FR_WORD_W-1:0] word_q;

      fr_cg u_entry_cg (
          .clk        (clk),
          .enable     (stage_valid_q && (write_ptr_q == k)),
          .test_enable(1'b0),
          .gclk       (entry_clk)
      );

      always @(posedge entry_clk) word_q <= stage_data_q;

      assign entries[FR_WORD_W*k+:FR_WORD_W] = word_q;
    end
  endgenerate

  // oldest word
  reg [FR_WORD_W-1:0] head_word;
  integer e;

  always @(*) begin
    head_word = {FR_WORD_W{1'b0}};
    for (e = 0; e < RET_DEPTH; e = e + 1)
    if (read_ptr_q == e[PTR_W-1:0]) head_word = head_word | entries[FR_WORD_W*e+:FR_WORD_W];
  end

  assign empty = stage_valid_q ? (free_q == FREE_ALL - 1'b1) : (free_q == FREE_ALL);
  assign head  = head_word;
  assign free  = free_q;

endmodule
