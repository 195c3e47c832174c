`include "bcp_defines.vh"

// one 64-bit word of the reflected crc-32, bits taken lsb first
module bcp_crc32_d64 (
    input  wire [`BCP_CRC_W-1:0] crc_in,
    input  wire [`BCP_WORD_W-1:0] data,
    output reg  [`BCP_CRC_W-1:0] crc_out
);

  integer bit_index;
  reg feedback;

  always @(*) begin
    crc_out = crc_in;
    for (bit_index = 0; bit_index < `BCP_WORD_W; bit_index = bit_index + 1) begin
      feedback = crc_out[0] ^ data[bit_index];
      crc_out  = {1'b0, crc_out[`BCP_CRC_W-1:1]} ^ ({`BCP_CRC_W{feedback}} & `BCP_CRC_POLY);
    end
  end

endmodule
