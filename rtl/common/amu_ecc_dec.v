// SECDED decoder of the table code: syndrome, parity and the correcting flip per granule.
module amu_ecc_dec (
    word_i,
    data_o,
    word_o,
    corrected_o,
    uncorrectable_o
);

  parameter integer DATA_W = 64;

  `include "amu_defs.vh"
  `include "amu_ecc.vh"

  localparam integer WORD_W = ecc_word_w(DATA_W);
  localparam integer GRANULES = ecc_granules(DATA_W);

  input wire [WORD_W-1:0] word_i;
  output wire [DATA_W-1:0] data_o;
  output wire [WORD_W-1:0] word_o;
  output wire corrected_o;
  output wire uncorrectable_o;

  // CODE POSITIONS
  function integer data_position(input integer data_bit);
    integer position;
    integer seen;
    begin
      position = 2;
      seen = -1;
      while (seen < data_bit) begin
        position = position + 1;
        if ((position & (position - 1)) != 0) begin
          seen = seen + 1;
        end
      end
      data_position = position;
    end
  endfunction

  function integer field_lsb(input integer granule);
    integer previous;
    begin
      field_lsb = DATA_W;
      for (previous = 0; previous < granule; previous = previous + 1) begin
        field_lsb = field_lsb + ecc_granule_check_w(ecc_granule_data_w(DATA_W, previous));
      end
    end
  endfunction

  // CHECK BITS OF THE STORED DATA
  // Only the Hamming bits of the re-encoded word are compared.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_W-1:0] recomputed;
  /* verilator lint_on UNUSEDSIGNAL */

  amu_ecc_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i(word_i[DATA_W-1:0]),
      .word_o(recomputed)
  );

  // GRANULES
  wire [GRANULES-1:0] granule_corrected;
  wire [GRANULES-1:0] granule_uncorrectable;
  wire [  DATA_W-1:0] fixed_data;

  genvar granule;
  genvar bit_index;
  generate
    for (granule = 0; granule < GRANULES; granule = granule + 1) begin : g_granule
      localparam integer K = ecc_granule_data_w(DATA_W, granule);
      localparam integer DATA_LSB = granule * ECC_GRANULE_W;
      localparam integer FIELD_W = ecc_granule_check_w(K);
      localparam integer HAMMING_W = FIELD_W - 1;
      localparam integer LSB = field_lsb(granule);
      localparam integer LAST_POSITION = K + HAMMING_W;
      localparam [HAMMING_W-1:0] LAST_CODE = LAST_POSITION[HAMMING_W-1:0];

      wire [K-1:0] data = word_i[DATA_LSB+:K];
      wire [FIELD_W-1:0] field = word_i[LSB+:FIELD_W];
      wire [HAMMING_W-1:0] syndrome = field[HAMMING_W-1:0] ^ recomputed[LSB+:HAMMING_W];
      wire parity_error = ^{data, field};
      wire beyond = syndrome > LAST_CODE;

      assign granule_corrected[granule] = parity_error & ~beyond;
      assign granule_uncorrectable[granule] = parity_error ? beyond : (|syndrome);

      // CORRECTING FLIP
      for (bit_index = 0; bit_index < K; bit_index = bit_index + 1) begin : g_data
        localparam integer POSITION = data_position(bit_index);
        localparam [HAMMING_W-1:0] CODE = POSITION[HAMMING_W-1:0];
        assign fixed_data[DATA_LSB+bit_index] = data[bit_index] ^ (parity_error & (syndrome == CODE));
      end

      for (bit_index = 0; bit_index < HAMMING_W; bit_index = bit_index + 1) begin : g_check
        localparam [HAMMING_W-1:0] CODE = 1 << bit_index;
        assign word_o[LSB+bit_index] = field[bit_index] ^ (parity_error & (syndrome == CODE));
      end

      assign word_o[LSB+HAMMING_W] = field[HAMMING_W] ^ (parity_error & ~|syndrome);
    end
  endgenerate

  // WORD RESULT
  assign uncorrectable_o = |granule_uncorrectable;
  assign corrected_o = ~uncorrectable_o & (|granule_corrected);
  assign word_o[DATA_W-1:0] = fixed_data;
  assign data_o = uncorrectable_o ? {DATA_W{1'b0}} : fixed_data;

endmodule
