module crc32_serial_chk #(
    parameter int DATA_W = 32
) (
    input logic              clk_i,
    input logic [      31:0] crc_i,
    input logic [DATA_W-1:0] data_i,
    input logic [      31:0] crc_o
);

  logic [31:0] crc_serial;

  amu_crc32_serial #(
      .DATA_W(DATA_W)
  ) u_serial (
      .crc_i (crc_i),
      .data_i(data_i),
      .crc_o (crc_serial)
  );

  p_crc32_serial :
  assert property (@(posedge clk_i) crc_o == crc_serial)
  else $error("crc32 %0d-bit: XOR form %08h, serial form %08h", DATA_W, crc_o, crc_serial);

endmodule
