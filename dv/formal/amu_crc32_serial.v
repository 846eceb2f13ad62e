// CRC-32 (zlib, reflected) next state, one data bit per loop step.
module amu_crc32_serial #(
    parameter integer DATA_W = 32
) (
    input  wire [      31:0] crc_i,
    input  wire [DATA_W-1:0] data_i,
    output reg  [      31:0] crc_o
);

  localparam [31:0] POLY_REFLECTED = 32'hEDB8_8320;

  integer bit_index;
  reg     feedback;

  // data_i[0] enters first
  always @* begin
    crc_o = crc_i;
    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin
      feedback = crc_o[0] ^ data_i[bit_index];
      crc_o    = (crc_o >> 1) ^ ({32{feedback}} & POLY_REFLECTED);
    end
  end

endmodule
