// Shift/capture sequencer. On cap_start it lowers scan_en, waits SETTLE, raises a
// request to each enabled clock domain that is not dead, and once every request is
// acknowledged waits WINDOW, raises scan_en, waits SETTLE again and pulses cap_done.
// Each domain finishes its four-phase handshake on its own (request down, acknowledge
// down) while the next pattern shifts, under the TIMEOUT and RELEASE bounds. Segment
// writes are held as pending and applied only while the scan path is quiet, and the
// fields read back the last write, pending or applied.
module fr_cap (
    clk,
    rst_n,
    cap_start,
    cap_done,
    cap_fault,
    cap_busy,
    scan_en,
    cap_req,
    cap_pulses,
    cap_ack,
    tap_wr_cap,
    tap_wr_cap_data,
    seg_cap_rd,
    cap_upd_pending,
    host_quiet,
    cap_hs_idle,
    cap_fault_any
);

  `include "fr_pkt.vh"
  `include "fr_seg.vh"

  parameter NUM_DOMAINS = 4;

  input wire clk;
  input wire rst_n;

  // host
  input wire cap_start;
  output wire cap_done;
  output wire cap_fault;
  output wire cap_busy;

  // scan enable and clock controllers
  output wire scan_en;
  output wire [NUM_DOMAINS-1:0] cap_req;
  output wire [FR_CAP_PULSE_W*NUM_DOMAINS-1:0] cap_pulses;
  input wire [NUM_DOMAINS-1:0] cap_ack;

  // segment network
  input wire tap_wr_cap;
  input wire [FR_SEG_CAP_WR_W-1:0] tap_wr_cap_data;
  output wire [FR_SEG_CAP_W-1:0] seg_cap_rd;
  output wire cap_upd_pending;
  input wire host_quiet;
  output wire cap_hs_idle;

  output wire cap_fault_any;

  localparam SEQ_W = 3;
  localparam [SEQ_W-1:0] SEQ_IDLE = 3'd0;
  localparam [SEQ_W-1:0] SEQ_SETTLE_LOW = 3'd1;
  localparam [SEQ_W-1:0] SEQ_HANDSHAKE = 3'd2;
  localparam [SEQ_W-1:0] SEQ_WINDOW = 3'd3;
  localparam [SEQ_W-1:0] SEQ_SETTLE_HIGH = 3'd4;
  localparam [SEQ_W-1:0] SEQ_DONE = 3'd5;

  localparam DOM_W = 3;
  localparam [DOM_W-1:0] DOM_IDLE = 3'd0;
  localparam [DOM_W-1:0] DOM_WAIT_LOW = 3'd1;
  localparam [DOM_W-1:0] DOM_REQ = 3'd2;
  localparam [DOM_W-1:0] DOM_LATE = 3'd3;
  localparam [DOM_W-1:0] DOM_DROP = 3'd4;
  localparam [DOM_W-1:0] DOM_HELD = 3'd5;

  localparam CFG_W = FR_CAP_CLEAR;
  localparam BOUND_W = FR_CAP_TIMEOUT_W;
  localparam MAX_DOMAINS = FR_CAP_DOMAIN_EN_W;

  // segment fields
  reg [FR_CAP_SETTLE_W-1:0] settle_q;
  reg [FR_CAP_WINDOW_W-1:0] window_q;
  reg [FR_CAP_TIMEOUT_W-1:0] timeout_q;
  reg [FR_CAP_RELEASE_W-1:0] release_q;
  reg [NUM_DOMAINS-1:0] domain_en_q;
  reg [FR_CAP_PULSE_W*NUM_DOMAINS-1:0] pulses_cfg_q;
  wire [CFG_W-1:0] cfg_rd;
  wire [FR_CAP_DOMAIN_EN_W-1:0] domain_en_rd;
  wire [FR_CAP_PULSES_W-1:0] pulses_rd;
  wire [FR_CAP_DEAD_W-1:0] dead_rd;

  // last write, pending until applied
  reg pend_q;
  reg [FR_SEG_CAP_WR_W-1:0] pend_data_q;
  wire write_accept;
  wire apply;
  wire apply_clear;

  // sequencer
  reg [SEQ_W-1:0] seq_q;
  reg [FR_CAP_SETTLE_W-1:0] seq_count_q;
  reg scan_en_q;
  reg seq_fault_q;
  wire start_accept;
  wire launch;
  wire handshake_done;
  wire seq_open;
  wire fault_event;

  // domains
  wire [NUM_DOMAINS-1:0] ack_sync;
  reg [1:0] ack_live_q;
  wire [NUM_DOMAINS-1:0] req;
  wire [FR_CAP_PULSE_W*NUM_DOMAINS-1:0] pulses;
  wire [NUM_DOMAINS-1:0] dead;
  wire [NUM_DOMAINS-1:0] dom_running;
  wire [NUM_DOMAINS-1:0] dom_waiting;
  wire [NUM_DOMAINS-1:0] dom_timeout;
  wire [NUM_DOMAINS-1:0] dom_new_dead;
  reg timeout_sticky_q;

  genvar g;

  // field read-back, unused domain bits read zero
  generate
    for (g = 0; g < MAX_DOMAINS; g = g + 1) begin : g_rd
      localparam LSB = FR_CAP_PULSE_W * g;
      if (g < NUM_DOMAINS) begin : g_used
        assign domain_en_rd[g] = pend_data_q[FR_CAP_DOMAIN_EN_LSB+g];
        assign pulses_rd[LSB+:FR_CAP_PULSE_W] = pend_data_q[FR_CAP_PULSES_LSB+LSB+:FR_CAP_PULSE_W];
        assign dead_rd[g] = dead[g];
      end else begin : g_unused
        assign domain_en_rd[g] = 1'b0;
        assign pulses_rd[LSB+:FR_CAP_PULSE_W] = {FR_CAP_PULSE_W{1'b0}};
        assign dead_rd[g] = 1'b0;
      end
    end
  endgenerate

  assign cfg_rd = {
    pulses_rd,
    domain_en_rd,
    pend_data_q[FR_CAP_RELEASE_LSB+:FR_CAP_RELEASE_W],
    pend_data_q[FR_CAP_TIMEOUT_LSB+:FR_CAP_TIMEOUT_W],
    pend_data_q[FR_CAP_WINDOW_LSB+:FR_CAP_WINDOW_W],
    pend_data_q[FR_CAP_SETTLE_LSB+:FR_CAP_SETTLE_W]
  };

  // The write register holds the last write and is reset with the fields, so after
  // an apply it equals them and the read-back needs no mux. A write equal to it with
  // no CLEAR is ignored, so a read-back scan never disturbs a pending change, and
  // any other write replaces the pending one, even one that restores the applied
  // fields.
  assign write_accept = tap_wr_cap && (tap_wr_cap_data[FR_CAP_CLEAR] ||
      (tap_wr_cap_data[CFG_W-1:0] != cfg_rd));
  assign cap_hs_idle = (seq_q == SEQ_IDLE) && !(|dom_running);
  assign apply = pend_q && host_quiet && cap_hs_idle && !cap_start && !tap_wr_cap;
  assign apply_clear = apply && pend_data_q[FR_CAP_CLEAR];

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) pend_q <= 1'b0;
    else if (write_accept) pend_q <= 1'b1;
    else if (apply) pend_q <= 1'b0;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pend_data_q <= {FR_SEG_CAP_WR_W{1'b0}};
      pend_data_q[FR_CAP_SETTLE_LSB+:FR_CAP_SETTLE_W] <= FR_CAP_SETTLE_RESET;
      pend_data_q[FR_CAP_WINDOW_LSB+:FR_CAP_WINDOW_W] <= FR_CAP_WINDOW_RESET;
      pend_data_q[FR_CAP_TIMEOUT_LSB+:FR_CAP_TIMEOUT_W] <= FR_CAP_TIMEOUT_RESET;
      pend_data_q[FR_CAP_RELEASE_LSB+:FR_CAP_RELEASE_W] <= FR_CAP_RELEASE_RESET;
      pend_data_q[FR_CAP_DOMAIN_EN_LSB+:FR_CAP_DOMAIN_EN_W] <= FR_CAP_DOMAIN_EN_RESET;
    end else if (write_accept) begin
      pend_data_q <= tap_wr_cap_data;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      settle_q     <= FR_CAP_SETTLE_RESET;
      window_q     <= FR_CAP_WINDOW_RESET;
      timeout_q    <= FR_CAP_TIMEOUT_RESET;
      release_q    <= FR_CAP_RELEASE_RESET;
      domain_en_q  <= FR_CAP_DOMAIN_EN_RESET[NUM_DOMAINS-1:0];
      pulses_cfg_q <= {FR_CAP_PULSE_W * NUM_DOMAINS{1'b0}};
    end else if (apply) begin
      settle_q     <= pend_data_q[FR_CAP_SETTLE_LSB+:FR_CAP_SETTLE_W];
      window_q     <= pend_data_q[FR_CAP_WINDOW_LSB+:FR_CAP_WINDOW_W];
      timeout_q    <= pend_data_q[FR_CAP_TIMEOUT_LSB+:FR_CAP_TIMEOUT_W];
      release_q    <= pend_data_q[FR_CAP_RELEASE_LSB+:FR_CAP_RELEASE_W];
      domain_en_q  <= pend_data_q[FR_CAP_DOMAIN_EN_LSB+:NUM_DOMAINS];
      pulses_cfg_q <= pend_data_q[FR_CAP_PULSES_LSB+:FR_CAP_PULSE_W*NUM_DOMAINS];
    end
  end

  // sequencer
  // The acknowledge synchronizers show their reset value for two cycles after a
  // reset, so requests wait until they show the real acknowledges.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) ack_live_q <= 2'b00;
    else ack_live_q <= {ack_live_q[0], 1'b1};
  end

  assign launch = (seq_q == SEQ_SETTLE_LOW) && (seq_count_q <= 1) && ack_live_q[1];
  // A start in the cap_done cycle begins the next sequence at once.
  assign start_accept = cap_start && (seq_q == SEQ_IDLE || seq_q == SEQ_DONE);
  // The sequence goes on at the acknowledge; dropping the request and seeing the
  // acknowledge fall overlap with the window, settle and the next shifts.
  assign handshake_done = (seq_q == SEQ_HANDSHAKE) && !(|dom_waiting);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seq_q       <= SEQ_IDLE;
      seq_count_q <= {FR_CAP_SETTLE_W{1'b0}};
      scan_en_q   <= 1'b1;
    end else if (start_accept) begin
      seq_q       <= SEQ_SETTLE_LOW;
      seq_count_q <= settle_q;
      scan_en_q   <= 1'b0;
    end else begin
      case (seq_q)
        SEQ_SETTLE_LOW: begin
          if (launch) seq_q <= SEQ_HANDSHAKE;
          else if (seq_count_q > 1) seq_count_q <= seq_count_q - 1'b1;
        end
        // The acknowledge cycle is the first window cycle.
        SEQ_HANDSHAKE: begin
          if (handshake_done) begin
            if (window_q <= 1) begin
              seq_q       <= SEQ_SETTLE_HIGH;
              seq_count_q <= settle_q;
              scan_en_q   <= 1'b1;
            end else begin
              seq_q       <= SEQ_WINDOW;
              seq_count_q <= window_q - 1'b1;
            end
          end
        end
        SEQ_WINDOW: begin
          if (seq_count_q <= 1) begin
            seq_q       <= SEQ_SETTLE_HIGH;
            seq_count_q <= settle_q;
            scan_en_q   <= 1'b1;
          end else begin
            seq_count_q <= seq_count_q - 1'b1;
          end
        end
        SEQ_SETTLE_HIGH: begin
          if (seq_count_q <= 1) seq_q <= SEQ_DONE;
          else seq_count_q <= seq_count_q - 1'b1;
        end
        default: seq_q <= SEQ_IDLE;
      endcase
    end
  end

  // A fault inside a sequence is reported with its cap_done. A domain can also go
  // dead after the release, while its acknowledge should be falling, and that
  // fault is reported at once.
  assign fault_event = |dom_timeout || |dom_new_dead;
  assign seq_open = (seq_q != SEQ_IDLE) && (seq_q != SEQ_DONE);

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) seq_fault_q <= 1'b0;
    else if (start_accept) seq_fault_q <= 1'b0;
    else if (seq_open && fault_event) seq_fault_q <= 1'b1;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) timeout_sticky_q <= 1'b0;
    else if (|dom_timeout) timeout_sticky_q <= 1'b1;
    else if (apply_clear) timeout_sticky_q <= 1'b0;
  end

  // acknowledge synchronizers
  generate
    for (g = 0; g < NUM_DOMAINS; g = g + 1) begin : g_ack
      fr_sync2 u_ack_sync (
          .clk  (clk),
          .rst_n(rst_n),
          .d    (cap_ack[g]),
          .q    (ack_sync[g])
      );
    end
  endgenerate

  // per-domain handshake
  generate
    for (g = 0; g < NUM_DOMAINS; g = g + 1) begin : g_domain
      reg [DOM_W-1:0] state_q;
      reg [BOUND_W-1:0] count_q;
      reg request_q;
      reg [FR_CAP_PULSE_W-1:0] pulses_q;
      reg dead_q;
      reg revive_q;
      wire expired;
      wire launch_domain;

      assign expired = (count_q == {BOUND_W{1'b0}});
      assign launch_domain = launch && domain_en_q[g] && !dead_q;

      assign dom_running[g] = (state_q != DOM_IDLE) && (state_q != DOM_HELD);
      assign dom_waiting[g] = (state_q == DOM_WAIT_LOW) ||
          (((state_q == DOM_REQ) || (state_q == DOM_LATE)) && !ack_sync[g]);
      assign dom_timeout[g] = (state_q == DOM_REQ) && !ack_sync[g] && expired;
      assign dom_new_dead[g] = expired && (((state_q == DOM_WAIT_LOW) && ack_sync[g]) ||
          ((state_q == DOM_LATE) && !ack_sync[g]) || ((state_q == DOM_DROP) && ack_sync[g]));

      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          state_q   <= DOM_IDLE;
          count_q   <= {BOUND_W{1'b0}};
          request_q <= 1'b0;
          pulses_q  <= {FR_CAP_PULSE_W{1'b0}};
        end else begin
          case (state_q)
            DOM_IDLE: begin
              if (launch_domain) begin
                if (ack_sync[g]) begin
                  state_q <= DOM_WAIT_LOW;
                  count_q <= release_q;
                end else begin
                  state_q   <= DOM_REQ;
                  count_q   <= timeout_q;
                  request_q <= 1'b1;
                  pulses_q  <= pulses_cfg_q[FR_CAP_PULSE_W*g+:FR_CAP_PULSE_W];
                end
              end
            end

            // acknowledge still high from an earlier request
            DOM_WAIT_LOW: begin
              if (!ack_sync[g]) begin
                state_q   <= DOM_REQ;
                count_q   <= timeout_q;
                request_q <= 1'b1;
                pulses_q  <= pulses_cfg_q[FR_CAP_PULSE_W*g+:FR_CAP_PULSE_W];
              end else if (expired) begin
                state_q <= DOM_IDLE;
              end else begin
                count_q <= count_q - 1'b1;
              end
            end

            // The request stays high after the timeout because the controller
            // may have taken it and can still pulse.
            DOM_REQ, DOM_LATE: begin
              if (ack_sync[g]) begin
                state_q   <= DOM_DROP;
                count_q   <= release_q;
                request_q <= 1'b0;
              end else if (expired) begin
                state_q <= (state_q == DOM_REQ) ? DOM_LATE : DOM_HELD;
                count_q <= release_q;
              end else begin
                count_q <= count_q - 1'b1;
              end
            end

            // A request due while the acknowledge of the last one is still high
            // waits for it under the RELEASE bound already running.
            DOM_DROP: begin
              if (launch_domain && !ack_sync[g]) begin
                state_q   <= DOM_REQ;
                count_q   <= timeout_q;
                request_q <= 1'b1;
                pulses_q  <= pulses_cfg_q[FR_CAP_PULSE_W*g+:FR_CAP_PULSE_W];
              end else if (!ack_sync[g] || expired) begin
                state_q <= DOM_IDLE;
              end else begin
                state_q <= launch_domain ? DOM_WAIT_LOW : DOM_DROP;
                count_q <= count_q - 1'b1;
              end
            end

            // dead with its request still high
            default: begin
              if (ack_sync[g]) begin
                state_q   <= DOM_IDLE;
                request_q <= 1'b0;
              end
            end
          endcase
        end
      end

      // CLEAR re-enables a dead domain once its request and acknowledge are low
      always @(posedge clk or negedge rst_n) begin
        if (!rst_n) begin
          dead_q   <= 1'b0;
          revive_q <= 1'b0;
        end else if (dom_new_dead[g]) begin
          dead_q <= 1'b1;
        end else if (apply_clear) begin
          revive_q <= dead_q;
        end else if (revive_q && !request_q && !ack_sync[g]) begin
          dead_q   <= 1'b0;
          revive_q <= 1'b0;
        end
      end

      assign req[g] = request_q;
      assign dead[g] = dead_q;
      assign pulses[FR_CAP_PULSE_W*g+:FR_CAP_PULSE_W] = pulses_q;
    end
  endgenerate

  // outputs
  assign scan_en = scan_en_q;
  assign cap_req = req;
  assign cap_pulses = pulses;
  assign cap_busy = (seq_q != SEQ_IDLE);
  assign cap_done = (seq_q == SEQ_DONE);
  assign cap_fault = (cap_done && seq_fault_q) || (!seq_open && fault_event);
  assign cap_upd_pending = pend_q;
  assign cap_fault_any = timeout_sticky_q || (|dead);

  assign seg_cap_rd = {
    1'b0,
    cap_busy,
    pend_q,
    timeout_sticky_q,
    dead_rd,
    {(FR_CAP_DEAD_LSB - FR_CAP_CLEAR) {1'b0}},
    cfg_rd
  };

endmodule
