module tb_crc32;

  import amu_dpi_pkg::*;

  localparam int CRC_W = 32;
  localparam int STREAM_WORDS = 4000;
  localparam int BUFFER_32 = 0;
  localparam int BUFFER_64 = 1;

  logic [CRC_W-1:0] crc32_in;
  logic [     31:0] data32;
  logic [CRC_W-1:0] crc32_out;
  logic [CRC_W-1:0] crc64_in;
  logic [     63:0] data64;
  logic [CRC_W-1:0] crc64_out;
  int               errors;
  int               words;

  amu_crc32 #(
      .DATA_W(32)
  ) u_crc32 (
      .crc_i (crc32_in),
      .data_i(data32),
      .crc_o (crc32_out)
  );

  amu_crc32 #(
      .DATA_W(64)
  ) u_crc64 (
      .crc_i (crc64_in),
      .data_i(data64),
      .crc_o (crc64_out)
  );

  // SERIAL REFERENCE
  // The inputs change on whole nanoseconds, so the half-period clock samples
  // every step once.
  logic             clk = 1'b0;
  always #0.5 clk = ~clk;

  crc32_serial_chk #(
      .DATA_W(32)
  ) u_serial32 (
      .clk_i (clk),
      .crc_i (crc32_in),
      .data_i(data32),
      .crc_o (crc32_out)
  );

  crc32_serial_chk #(
      .DATA_W(64)
  ) u_serial64 (
      .clk_i (clk),
      .crc_i (crc64_in),
      .data_i(data64),
      .crc_o (crc64_out)
  );

  function automatic logic [63:0] random_word(input int kind);
    case (kind)
      0: return '0;
      1: return '1;
      2: return 64'h1 << $urandom_range(63);
      default: return {$urandom, $urandom};
    endcase
  endfunction

  task automatic check(input string what, input logic [CRC_W-1:0] actual,
                       input logic [CRC_W-1:0] expected);
    if (actual !== expected) begin
      errors++;
      $error("%s: got %08h, zlib gives %08h", what, actual, expected);
    end
  endtask

  initial begin
    errors = 0;
    if (!$value$plusargs("words=%d", words)) begin
      words = STREAM_WORDS;
    end

    // REFERENCE SANITY
    amu_dpi_buffer_clear(BUFFER_32);
    void'(amu_dpi_buffer_push_word(BUFFER_32, 64'h3837_3635_3433_3231, 8));
    void'(amu_dpi_buffer_push(BUFFER_32, 8'h39));
    check("zlib check value", amu_dpi_buffer_crc32(BUFFER_32), 32'hCBF4_3926);

    // SINGLE STEPS FROM RANDOM STATES
    for (int step = 0; step < words; step++) begin
      logic [63:0] word;
      word = random_word($urandom_range(7));
      crc32_in = $urandom;
      crc64_in = $urandom;
      data32 = word[31:0];
      data64 = word;
      #1;
      check("32-bit step", crc32_out, amu_dpi_crc32_state(crc32_in, 64'(data32), 4));
      check("64-bit step", crc64_out, amu_dpi_crc32_state(crc64_in, data64, 8));
    end

    // STREAMS AGAINST ONE ZLIB CALL
    amu_dpi_buffer_clear(BUFFER_32);
    amu_dpi_buffer_clear(BUFFER_64);
    crc32_in = '1;
    crc64_in = '1;
    for (int step = 0; step < words; step++) begin
      data32 = $urandom;
      data64 = {$urandom, $urandom};
      #1;
      void'(amu_dpi_buffer_push_word(BUFFER_32, 64'(data32), 4));
      void'(amu_dpi_buffer_push_word(BUFFER_64, data64, 8));
      crc32_in = crc32_out;
      crc64_in = crc64_out;
    end
    check("32-bit stream", ~crc32_in, amu_dpi_buffer_crc32(BUFFER_32));
    check("64-bit stream", ~crc64_in, amu_dpi_buffer_crc32(BUFFER_64));

    if (errors == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", errors);
    end
    $finish;
  end

endmodule
