// CRC-32 (zlib, reflected) next state over one data word, least significant byte first.
module amu_crc32 #(
    parameter integer DATA_W = 32
) (
    input  wire [      31:0] crc_i,
    input  wire [DATA_W-1:0] data_i,
    output wire [      31:0] crc_o
);

  localparam integer CRC_W = 32;
  localparam [CRC_W-1:0] POLY_REFLECTED = 32'hEDB8_8320;

  reg     [CRC_W-1:0] crc_next;
  reg                 feedback;
  integer             bit_index;

  // Byte 0 is data_i[7:0] and each byte enters bit 0 first, so the bits
  // enter in the order data_i[0] upwards.
  always @(*) begin
    crc_next = crc_i;
    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin
      feedback = crc_next[0] ^ data_i[bit_index];
      crc_next = (crc_next >> 1) ^ ({CRC_W{feedback}} & POLY_REFLECTED);
    end
  end

  assign crc_o = crc_next;

endmodule
