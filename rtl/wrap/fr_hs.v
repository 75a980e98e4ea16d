// Multi-bit crossing by four-phase request and acknowledge.
// The source holds the data stable from request to acknowledge, and the destination
// takes it once on the synchronized request edge. After a destination reset a request
// that is already high is acknowledged but not delivered, so a transfer cut by a reset
// on either side is lost or delivered whole, never half applied.
module fr_hs #(
    parameter WIDTH = 8
) (
    input  wire             src_clk,
    input  wire             src_rst_n,
    input  wire             src_valid,
    output wire             src_ready,
    input  wire [WIDTH-1:0] src_data,
    input  wire             dst_clk,
    input  wire             dst_rst_n,
    output wire             dst_valid,
    output wire [WIDTH-1:0] dst_data
);

  localparam [1:0] SRC_IDLE = 2'd0;
  localparam [1:0] SRC_REQ = 2'd1;
  localparam [1:0] SRC_RELEASE = 2'd2;

  reg  [      1:0] src_state_q;
  reg              src_req_q;
  reg  [WIDTH-1:0] src_hold_q;
  wire             src_ack_sync;

  reg              dst_ack_q;
  reg  [      1:0] dst_live_q;
  reg              dst_armed_q;
  reg              dst_valid_q;
  reg  [WIDTH-1:0] dst_data_q;
  wire             dst_req_sync;

  // source side
  fr_sync2 u_sync_ack (
      .clk  (src_clk),
      .rst_n(src_rst_n),
      .d    (dst_ack_q),
      .q    (src_ack_sync)
  );

  assign src_ready = (src_state_q == SRC_IDLE) && !src_ack_sync;

  always @(posedge src_clk or negedge src_rst_n) begin
    if (!src_rst_n) begin
      src_state_q <= SRC_IDLE;
      src_req_q   <= 1'b0;
    end else begin
      case (src_state_q)
        SRC_IDLE: begin
          if (src_valid && !src_ack_sync) begin
            src_req_q   <= 1'b1;
            src_state_q <= SRC_REQ;
          end
        end
        SRC_REQ: begin
          if (src_ack_sync) begin
            src_req_q   <= 1'b0;
            src_state_q <= SRC_RELEASE;
          end
        end
        default: begin
          if (!src_ack_sync) src_state_q <= SRC_IDLE;
        end
      endcase
    end
  end

  // Data is held without reset so that a source reset cannot change it under a
  // request that the destination is already synchronizing.
  always @(posedge src_clk) begin
    if (src_state_q == SRC_IDLE && src_valid && !src_ack_sync) src_hold_q <= src_data;
  end

  // destination side
  fr_sync2 u_sync_req (
      .clk  (dst_clk),
      .rst_n(dst_rst_n),
      .d    (src_req_q),
      .q    (dst_req_sync)
  );

  always @(posedge dst_clk or negedge dst_rst_n) begin
    if (!dst_rst_n) begin
      dst_ack_q   <= 1'b0;
      dst_live_q  <= 2'b00;
      dst_armed_q <= 1'b0;
      dst_valid_q <= 1'b0;
    end else begin
      dst_live_q  <= {dst_live_q[0], 1'b1};
      dst_valid_q <= 1'b0;
      // The synchronizer shows its reset value for two cycles, so nothing is
      // decided until it shows the real request.
      if (!dst_live_q[1]) begin
        dst_ack_q <= 1'b0;
      end else if (!dst_req_sync) begin
        dst_ack_q   <= 1'b0;
        dst_armed_q <= 1'b1;
      end else if (!dst_ack_q) begin
        dst_ack_q   <= 1'b1;
        dst_valid_q <= dst_armed_q;
      end
    end
  end

  always @(posedge dst_clk) begin
    if (dst_live_q[1] && dst_req_sync && !dst_ack_q && dst_armed_q) dst_data_q <= src_hold_q;
  end

  assign dst_valid = dst_valid_q;
  assign dst_data  = dst_data_q;

endmodule
