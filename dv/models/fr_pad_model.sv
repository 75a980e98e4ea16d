// Pad deserializer and serializer stand-in: words queued by the tests, random gaps, every returned word
// kept, and the reset rules of the pads checked every cycle
module fr_pad_model #(
    parameter DEPTH       = 262144,
    parameter NUM_NODES   = 16,
    parameter NUM_DOMAINS = 4
) (
    input  wire                     clk,
    input  wire                     rst_n,
    output reg                      in_valid,
    output reg  [             31:0] in_data,
    input  wire                     in_ready,
    input  wire                     out_valid,
    input  wire [             31:0] out_data,
    input  wire                     scan_en,
    input  wire [    NUM_NODES-1:0] core_shift,
    input  wire [  NUM_DOMAINS-1:0] cap_req,
    input  wire [2*NUM_DOMAINS-1:0] cap_pulses
);

  // queue, written by the tests: words tx_next to tx_count - 1 are still to go
  reg     [31:0] tx_words     [0:DEPTH-1];
  integer        tx_count;
  integer        tx_next;

  // a new word is offered in a cycle whose draw, 0 to 65535, is at least gap_threshold
  integer        gap_threshold;
  reg     [31:0] draw_state;

  // the tests set drop at a reset release: the word on offer goes, and the queue restarts at drop_to
  reg            drop;
  integer        drop_to;

  // accepted words, with the cycle of each, and the cycle in which each queued word was first offered
  integer        accepted;
  integer        accept_cycle [0:DEPTH-1];
  integer        offer_cycle  [0:DEPTH-1];

  // returned words
  reg     [31:0] rx_words     [0:DEPTH-1];
  integer        rx_count;
  integer        rx_target;
  wire           rx_reached = rx_count >= rx_target;
  wire           tx_empty = tx_next >= tx_count;

  // cycles in a row with scan_en high and nothing returned; restart clears the count
  integer        quiet_run;
  integer        quiet_target;
  reg            quiet_restart;
  wire           quiet_reached = quiet_run >= quiet_target;

  // capture requests as they rise: cycle, domain and pulse count
  integer        req_count;
  integer        req_cycle    [0:4095];
  integer        req_domain   [0:4095];
  integer        req_pulses   [0:4095];
  reg     [NUM_DOMAINS-1:0] req_q;

  // reset rules: nothing moves while rst_n is low, in_ready stays low for two cycles after it rises.
  // The first edge of the simulation is not checked: a synchronized reset whose random initial value
  // is already low sees no falling edge, so its flops take the reset at that clock edge.
  reg            armed;
  integer        cycle;
  integer        high_samples;
  integer        ready_seen;
  integer        reset_violations;
  integer        first_violation;
  // what the first violation was: in_ready, out_valid, scan_en low, cap_req, core_shift, in_ready early
  reg     [5:0]  first_violation_kind;

  integer        d;
  integer        rising;

  function automatic [31:0] next_draw(input [31:0] state);
    reg [31:0] x;
    begin
      x = state;
      x = x ^ (x << 13);
      x = x ^ (x >> 17);
      x = x ^ (x << 5);
      next_draw = x;
    end
  endfunction

  initial begin
    in_valid = 1'b0;
    in_data = 32'd0;
    tx_count = 0;
    tx_next = 0;
    gap_threshold = 0;
    draw_state = 32'h1;
    drop = 1'b0;
    drop_to = 0;
    accepted = 0;
    rx_count = 0;
    rx_target = 0;
    quiet_run = 0;
    quiet_target = 1 << 30;
    quiet_restart = 1'b0;
    req_count = 0;
    req_q = {NUM_DOMAINS{1'b0}};
    armed = 1'b0;
    cycle = 0;
    high_samples = 0;
    ready_seen = 0;
    reset_violations = 0;
    first_violation = -1;
    first_violation_kind = 6'd0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;

    // reset rules, on the values of the cycle that ends here
    armed <= 1'b1;
    if (!rst_n) begin
      high_samples <= 0;
      ready_seen <= 0;
      if (armed && (in_ready || out_valid || !scan_en || |cap_req || |core_shift)) begin
        reset_violations <= reset_violations + 1;
        if (first_violation < 0) begin
          first_violation <= cycle;
          first_violation_kind <= {1'b0, |core_shift, |cap_req, !scan_en, out_valid, in_ready};
        end
      end
    end else begin
      high_samples <= high_samples + 1;
      if (in_ready && high_samples < 2) begin
        reset_violations <= reset_violations + 1;
        if (first_violation < 0) begin
          first_violation <= cycle;
          first_violation_kind <= 6'b100000;
        end
      end
      if (in_ready && ready_seen == 0) ready_seen <= high_samples + 1;
    end

    // returned words and quiet cycles
    if (out_valid && rst_n) begin
      rx_words[rx_count] <= out_data;
      rx_count <= rx_count + 1;
    end
    if (quiet_restart) begin
      quiet_run <= 0;
      quiet_restart <= 1'b0;
    end else if (scan_en && !(out_valid && rst_n)) quiet_run <= quiet_run + 1;
    else quiet_run <= 0;

    // capture requests
    req_q  <= cap_req;
    rising = 0;
    for (d = 0; d < NUM_DOMAINS; d = d + 1)
    if (cap_req[d] && !req_q[d]) begin
      if (req_count + rising < 4096) begin
        req_cycle[req_count+rising]  <= cycle;
        req_domain[req_count+rising] <= d;
        req_pulses[req_count+rising] <= {30'd0, cap_pulses[2*d+:2]} + 1;
      end
      rising = rising + 1;
    end
    req_count <= req_count + rising;

    // the word on offer moves when in_ready was high with it; the next offer waits for a draw
    draw_state <= next_draw(draw_state);
    if (drop) begin
      drop <= 1'b0;
      tx_next <= drop_to;
      in_valid <= 1'b0;
      if (drop_to < tx_count && {16'd0, draw_state[15:0]} >= gap_threshold) begin
        in_valid <= 1'b1;
        in_data <= tx_words[drop_to];
        offer_cycle[drop_to] <= cycle + 1;
      end
    end else if (in_valid && in_ready) begin
      accept_cycle[accepted] <= cycle;
      accepted <= accepted + 1;
      tx_next <= tx_next + 1;
      in_valid <= 1'b0;
      if (tx_next + 1 < tx_count && {16'd0, draw_state[15:0]} >= gap_threshold) begin
        in_valid <= 1'b1;
        in_data <= tx_words[tx_next+1];
        offer_cycle[tx_next+1] <= cycle + 1;
      end
    end else if (!in_valid && tx_next < tx_count && {16'd0, draw_state[15:0]} >= gap_threshold) begin
      in_valid <= 1'b1;
      in_data <= tx_words[tx_next];
      offer_cycle[tx_next] <= cycle + 1;
    end
  end

endmodule
