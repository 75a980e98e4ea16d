// CRC-16/CCITT advanced by one 32-bit word, bit 31 first
module fr_host_crc16 (
    crc_in,
    data_in,
    crc_out
);

  `include "fr_pkt.vh"

  input wire [FR_TRL_CRC_W-1:0] crc_in;
  input wire [FR_WORD_W-1:0] data_in;
  output wire [FR_TRL_CRC_W-1:0] crc_out;

  function [FR_TRL_CRC_W-1:0] crc_word;
    input [FR_TRL_CRC_W-1:0] crc;
    input [FR_WORD_W-1:0] data;
    reg [FR_TRL_CRC_W-1:0] state;
    reg feedback;
    integer i;
    begin
      state = crc;
      for (i = FR_WORD_W - 1; i >= 0; i = i - 1) begin
        feedback = state[FR_TRL_CRC_W-1] ^ data[i];
        state = {state[FR_TRL_CRC_W-2:0], 1'b0} ^ (feedback ? FR_CRC16_POLY : {FR_TRL_CRC_W{1'b0}});
      end
      crc_word = state;
    end
  endfunction

  assign crc_out = crc_word(crc_in, data_in);

endmodule
