module amu_crc32_formal #(
    parameter int DATA_W = 32
) (
    input logic [      31:0] crc_i,
    input logic [DATA_W-1:0] data_i
);

  logic [31:0] crc_xor;
  logic [31:0] crc_serial;

  amu_crc32 #(
      .DATA_W(DATA_W)
  ) u_crc32 (
      .crc_i (crc_i),
      .data_i(data_i),
      .crc_o (crc_xor)
  );

  amu_crc32_serial #(
      .DATA_W(DATA_W)
  ) u_serial (
      .crc_i (crc_i),
      .data_i(data_i),
      .crc_o (crc_serial)
  );

  always_comb begin
    p_crc32_serial : assert (crc_xor == crc_serial);
  end

endmodule
