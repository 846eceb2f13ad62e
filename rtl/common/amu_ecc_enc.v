// SECDED encoder of the table code, granule by granule.
module amu_ecc_enc (
    data_i,
    word_o
);

  parameter integer DATA_W = 64;

  `include "amu_defs.vh"
  `include "amu_ecc.vh"

  localparam integer WORD_W = ecc_word_w(DATA_W);
  localparam integer GRANULES = ecc_granules(DATA_W);

  input wire [DATA_W-1:0] data_i;
  output wire [WORD_W-1:0] word_o;

  // CODE POSITIONS
  // Data bit d takes the (d+1)-th Hamming position that is not a power of two.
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

  function [ECC_GRANULE_W-1:0] check_mask(input integer data_bits, input integer check);
    integer data_bit;
    begin
      check_mask = {ECC_GRANULE_W{1'b0}};
      for (data_bit = 0; data_bit < data_bits; data_bit = data_bit + 1) begin
        check_mask[data_bit] = ((data_position(data_bit) >> check) & 1) != 0;
      end
    end
  endfunction

  // The parity bit covers the check bits too, so a data bit enters it once
  // for itself and once for every check bit it feeds.
  function [ECC_GRANULE_W-1:0] parity_mask(input integer data_bits);
    integer data_bit;
    integer position;
    integer ones;
    begin
      parity_mask = {ECC_GRANULE_W{1'b0}};
      for (data_bit = 0; data_bit < data_bits; data_bit = data_bit + 1) begin
        ones = 0;
        for (position = data_position(data_bit); position != 0; position = position >> 1) begin
          ones = ones + (position & 1);
        end
        parity_mask[data_bit] = (ones % 2) == 0;
      end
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

  assign word_o[DATA_W-1:0] = data_i;

  // CHECK FIELDS
  genvar granule;
  genvar check;
  generate
    for (granule = 0; granule < GRANULES; granule = granule + 1) begin : g_granule
      localparam integer K = ecc_granule_data_w(DATA_W, granule);
      localparam integer FIELD_W = ecc_granule_check_w(K);
      localparam integer HAMMING_W = FIELD_W - 1;
      localparam integer LSB = field_lsb(granule);
      localparam [ECC_GRANULE_W-1:0] PARITY_MASK = parity_mask(K);

      wire [K-1:0] data = data_i[granule*ECC_GRANULE_W+:K];

      for (check = 0; check < HAMMING_W; check = check + 1) begin : g_check
        localparam [ECC_GRANULE_W-1:0] MASK = check_mask(K, check);
        assign word_o[LSB+check] = ^(data & MASK[K-1:0]);
      end

      assign word_o[LSB+HAMMING_W] = ^(data & PARITY_MASK[K-1:0]);
    end
  endgenerate

endmodule
