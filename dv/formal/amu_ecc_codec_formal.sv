module amu_ecc_codec_formal #(
    parameter int DATA_W = 64,
    parameter int ERRORS = 1,  // 1: no flip or one, 2: two flips in different bits
    parameter int FIRST_LOW = 0,  // bits the first flip is taken from
    parameter int FIRST_END = 72
) (
    input logic [DATA_W-1:0] data_i,
    input logic              first_en_i,
    input logic [       7:0] first_i,
    input logic [       7:0] second_i
);

  `include "amu_defs.vh"
  `include "amu_ecc.vh"

  localparam int WORD_W = ecc_word_w(DATA_W);
  localparam int REF_DATA_W = DATA_W;
  localparam int REF_CHECK_W = ecc_granule_check_w(DATA_W) - 1;
  localparam int REF_WORD_W = WORD_W;

  `include "amu_ecc_ref.svh"

  logic [WORD_W-1:0] codeword;
  logic [WORD_W-1:0] flips;
  logic [WORD_W-1:0] stored;
  logic [DATA_W-1:0] data;
  logic [WORD_W-1:0] corrected_word;
  logic              corrected;
  logic              uncorrectable;

  amu_ecc_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i(data_i),
      .word_o(codeword)
  );

  amu_ecc_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .word_i         (stored),
      .data_o         (data),
      .word_o         (corrected_word),
      .corrected_o    (corrected),
      .uncorrectable_o(uncorrectable)
  );

  always_comb begin
    flips = '0;
    if (ERRORS == 2 || first_en_i) flips[first_i] = 1'b1;
    if (ERRORS == 2) flips[second_i] = 1'b1;
    stored = codeword ^ flips;
  end

  always_comb begin
    assume (32'(first_i) < WORD_W);
    assume (32'(second_i) < WORD_W);
    if (ERRORS == 2) assume (first_i < second_i);
    assume (32'(first_i) >= FIRST_LOW && 32'(first_i) < FIRST_END);

    p_encode_layout : assert (codeword == reference_encode(data_i));
    if (ERRORS == 1 && !first_en_i) begin
      p_clean : assert (!corrected && !uncorrectable && data == data_i && corrected_word == codeword);
    end
    if (ERRORS == 1 && first_en_i) begin
      p_single : assert (corrected && !uncorrectable && data == data_i && corrected_word == codeword);
    end
    if (ERRORS == 2) begin
      p_double : assert (uncorrectable && !corrected && data == '0);
    end
  end

endmodule
