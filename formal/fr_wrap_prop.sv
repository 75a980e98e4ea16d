// fr_wrap against its mode table and segment order, from any cell state
module fr_wrap_prop #(
    parameter SIZE = 0
) (
    input wire         clk,
    input wire         shift,
    input wire         capture,
    input wire [  1:0] mode,
    input wire [ 63:0] si,
    input wire [131:0] fabric_in,
    input wire [131:0] core_out
);

  genvar i;

  generate
    if (SIZE == 0) begin : g_small
      // 3 inputs and 2 outputs under every one of the 32 safe value sets
      for (i = 0; i < 32; i = i + 1) begin : g_safe
        fr_wrap_ref #(
            .NUM_IN  (3),
            .NUM_OUT (2),
            .SAFE_IN (i % 8),
            .SAFE_OUT(i / 8)
        ) u_ref (
            .clk      (clk),
            .shift    (shift),
            .capture  (capture),
            .mode     (mode),
            .si       (si),
            .fabric_in(fabric_in[2:0]),
            .core_out (core_out[1:0])
        );
      end
    end else begin : g_deep
      // Segments three cells deep, with input and output cells at depth 1 and
      // output cells at depth 2, and the interface example of 66 inputs and 3
      // outputs. The example takes the complement of the first safe pattern.
      localparam [65:0] SAFE_IN = 66'h2_9C35_E0F1_5A6D_4B87;
      localparam [66:0] SAFE_OUT = 67'h5_C3A9_1E6F_07B2_D458;

      fr_wrap_ref #(
          .NUM_IN  (66),
          .NUM_OUT (67),
          .SAFE_IN (SAFE_IN),
          .SAFE_OUT(SAFE_OUT)
      ) u_three (
          .clk      (clk),
          .shift    (shift),
          .capture  (capture),
          .mode     (mode),
          .si       (si),
          .fabric_in(fabric_in[65:0]),
          .core_out (core_out[66:0])
      );

      fr_wrap_ref #(
          .NUM_IN  (66),
          .NUM_OUT (3),
          .SAFE_IN (~SAFE_IN),
          .SAFE_OUT(~SAFE_OUT[2:0])
      ) u_example (
          .clk      (clk),
          .shift    (shift),
          .capture  (capture),
          .mode     (mode),
          .si       (si),
          .fabric_in(fabric_in[131:66]),
          .core_out (core_out[131:129])
      );
    end
  endgenerate

endmodule
