// CRC-32 (zlib, reflected) next state over one data word, least significant byte first.
module amu_crc32 #(
    parameter integer DATA_W = 32
) (
    input  wire [      31:0] crc_i,
    input  wire [DATA_W-1:0] data_i,
    output wire [      31:0] crc_o
);

  localparam integer CRC_W = 32;
  localparam integer IN_W = CRC_W + DATA_W;
  localparam integer ROW_W = 5;
  localparam [CRC_W-1:0] POLY_REFLECTED = 32'hEDB8_8320;

  // Byte 0 is data_i[7:0] and each byte enters bit 0 first, so the bits
  // enter in the order data_i[0] upwards. The serial update runs only at
  // elaboration, on each unit vector of {data_i, crc_i}, and every output bit
  // is the XOR of the inputs it depends on. Written as a chain of DATA_W
  // steps, the update came out of synthesis about 27 gates deep.
  function [IN_W-1:0] row_mask;
    input [ROW_W-1:0] row;
    integer column;
    integer bit_index;
    reg [IN_W-1:0] unit;
    reg [CRC_W-1:0] state;
    reg feedback;
    begin
      for (column = 0; column < IN_W; column = column + 1) begin
        unit = {IN_W{1'b0}};
        unit[column] = 1'b1;
        state = unit[CRC_W-1:0];
        for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin
          feedback = state[0] ^ unit[CRC_W+bit_index];
          state = (state >> 1) ^ ({CRC_W{feedback}} & POLY_REFLECTED);
        end
        row_mask[column] = state[row];
      end
    end
  endfunction

  genvar row;
  generate
    for (row = 0; row < CRC_W; row = row + 1) begin : g_row
      localparam [IN_W-1:0] MASK = row_mask(row);
      assign crc_o[row] = ^({data_i, crc_i} & MASK);
    end
  endgenerate

endmodule
