// PKT_IN queue in front of the head, and the count of words the head took
module fr_axi_in (
    clk,
    rst_n,
    store,
    push,
    push_data,
    flush,
    room_next,
    held,
    pk_in_valid,
    pk_in_ready,
    pk_in_data,
    in_taken
);

  `include "fr_pkt.vh"
  `include "fr_axi.vh"

  localparam DEPTH = FR_AXI_IN_DEPTH;
  localparam PTR_W = $clog2(DEPTH);
  localparam COUNT_W = $clog2(DEPTH + 1);
  localparam integer LAST = DEPTH - 1;
  localparam [PTR_W-1:0] PTR_LAST = LAST[PTR_W-1:0];
  localparam integer FULL = DEPTH;
  localparam [COUNT_W-1:0] COUNT_FULL = FULL[COUNT_W-1:0];

  input wire clk;
  input wire rst_n;

  // write port
  input wire store;
  input wire push;
  input wire [FR_WORD_W-1:0] push_data;
  input wire flush;
  output wire room_next;
  output wire [COUNT_W-1:0] held;

  // head
  output wire pk_in_valid;
  input wire pk_in_ready;
  output wire [FR_WORD_W-1:0] pk_in_data;
  output wire [FR_AXI_IN_TAKEN_W-1:0] in_taken;

  reg [PTR_W-1:0] write_ptr_q;
  reg [PTR_W-1:0] read_ptr_q;
  reg [COUNT_W-1:0] count_q;
  reg valid_q;
  reg [FR_AXI_IN_TAKEN_W-1:0] taken_q;

  wire pop = valid_q && pk_in_ready;
  wire write = push && !flush;

  // occupancy
  reg [COUNT_W-1:0] count_next;

  always @(*) begin
    count_next = count_q;
    if (flush) count_next = {COUNT_W{1'b0}};
    else if (write && !pop) count_next = count_q + 1'b1;
    else if (pop && !write) count_next = count_q - 1'b1;
  end

  assign room_next = (count_next != COUNT_FULL);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_ptr_q <= {PTR_W{1'b0}};
      read_ptr_q <= {PTR_W{1'b0}};
      count_q <= {COUNT_W{1'b0}};
      valid_q <= 1'b0;
    end else begin
      count_q <= count_next;
      valid_q <= (count_next != {COUNT_W{1'b0}});
      if (flush) begin
        write_ptr_q <= {PTR_W{1'b0}};
        read_ptr_q  <= {PTR_W{1'b0}};
      end else begin
        if (write) write_ptr_q <= (write_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : write_ptr_q + 1'b1;
        if (pop) read_ptr_q <= (read_ptr_q == PTR_LAST) ? {PTR_W{1'b0}} : read_ptr_q + 1'b1;
      end
    end
  end

  // IN_TAKEN
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) taken_q <= {FR_AXI_IN_TAKEN_W{1'b0}};
    else if (pop) taken_q <= taken_q + 1'b1;
  end

  // Storage, one gated entry per word. An entry takes every beat that may be
  // pushed, which keeps the strobes and the cut out of the clock enable. A beat
  // that is not pushed writes only the free entry at the write pointer, or its
  // queue is being emptied.
  wire [DEPTH*FR_WORD_W-1:0] entries;

  genvar k;
  generate
    for (k = 0; k < DEPTH; k = k + 1) begin : g_entry
      wire entry_clk;
      reg [FR_WORD_W-1:0] word_q;

      fr_cg u_entry_cg (
          .clk        (clk),
          .enable     (store && (write_ptr_q == k)),
          .test_enable(1'b0),
          .gclk       (entry_clk)
      );

      always @(posedge entry_clk) word_q <= push_data;

      assign entries[FR_WORD_W*k+:FR_WORD_W] = word_q;
    end
  endgenerate

  // head word
  reg [FR_WORD_W-1:0] head;
  integer e;

  always @(*) begin
    head = {FR_WORD_W{1'b0}};
    for (e = 0; e < DEPTH; e = e + 1)
    if (read_ptr_q == e[PTR_W-1:0]) head = head | entries[FR_WORD_W*e+:FR_WORD_W];
  end

  assign pk_in_valid = valid_q;
  assign pk_in_data = head;
  assign held = count_q;
  assign in_taken = taken_q;

endmodule
