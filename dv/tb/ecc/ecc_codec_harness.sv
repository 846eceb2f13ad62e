module ecc_codec_harness #(
    parameter int DATA_W = 64
) (
    input  int   single_words,  // random words whose every single error is tried
    input  int   double_words,  // random words whose every double error in a granule is tried
    input  int   random_words,  // arbitrary stored words against the reference decoder
    input  logic start,
    output logic done,
    output int   errors
);

  import ecc_ref_pkg::*;

  `include "amu_defs.vh"
  `include "amu_ecc.vh"

  localparam int WORD_W = ecc_word_w(DATA_W);

  logic [DATA_W-1:0] enc_data;
  logic [WORD_W-1:0] enc_word;
  logic [WORD_W-1:0] dec_word;
  logic [DATA_W-1:0] dec_data;
  logic [WORD_W-1:0] dec_corrected_word;
  logic              dec_corrected;
  logic              dec_uncorrectable;
  int                checks;

  amu_ecc_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i(enc_data),
      .word_o(enc_word)
  );

  amu_ecc_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .word_i         (dec_word),
      .data_o         (dec_data),
      .word_o         (dec_corrected_word),
      .corrected_o    (dec_corrected),
      .uncorrectable_o(dec_uncorrectable)
  );

  function automatic data_t random_data(int kind);
    data_t value;
    for (int chunk = 0; chunk < MAX_DATA_W / 32; chunk++) value[chunk*32+:32] = $urandom;
    case (kind)
      0: value = '0;
      1: value = '1;
      2: value = data_t'(1) << $urandom_range(DATA_W - 1);
      default: ;
    endcase
    for (int index = DATA_W; index < MAX_DATA_W; index++) value[index] = 1'b0;
    return value;
  endfunction

  function automatic void fail(string text);
    errors++;
    if (errors <= 20) $error("DATA_W %0d: %s", DATA_W, text);
  endfunction

  // Drives the decoder and compares every output with the reference.
  task automatic check_decode(word_t stored, string what);
    decoded_t expected = decode(stored, DATA_W);
    dec_word = stored[WORD_W-1:0];
    #1;
    checks++;
    if (dec_uncorrectable !== expected.uncorrectable || dec_corrected !== expected.corrected) begin
      fail($sformatf("%s: stored %h, flags corrected %b uncorrectable %b, expected %b %b", what,
                     stored[WORD_W-1:0], dec_corrected, dec_uncorrectable, expected.corrected,
                     expected.uncorrectable));
    end else if (dec_data !== expected.data[DATA_W-1:0]) begin
      fail($sformatf("%s: stored %h, data %h, expected %h", what, stored[WORD_W-1:0], dec_data,
                     expected.data[DATA_W-1:0]));
    end else if (!expected.uncorrectable && dec_corrected_word !== expected.word[WORD_W-1:0]) begin
      fail($sformatf("%s: stored %h, corrected word %h, expected %h", what, stored[WORD_W-1:0],
                     dec_corrected_word, expected.word[WORD_W-1:0]));
    end
  endtask

  task automatic check_encode(data_t data);
    word_t expected = encode(data, DATA_W);
    enc_data = data[DATA_W-1:0];
    #1;
    checks++;
    if (enc_word !== expected[WORD_W-1:0]) begin
      fail($sformatf("encode %h: word %h, expected %h", data[DATA_W-1:0], enc_word,
                     expected[WORD_W-1:0]));
    end
  endtask

  initial begin
    done = 1'b0;
    errors = 0;
    checks = 0;
    enc_data = '0;
    dec_word = '0;
    wait (start);

    // SHAPE
    if (word_w(DATA_W) != WORD_W) begin
      fail($sformatf("amu_ecc.vh gives %0d stored bits, the code gives %0d", WORD_W,
                     word_w(DATA_W)));
    end

    // ZERO WORD
    check_encode('0);
    check_decode('0, "zero word");
    if (dec_corrected_word !== '0) fail("zero word is not its own codeword");

    // ENCODER LAYOUT
    for (int word = 0; word < single_words + double_words + 8; word++) begin
      check_encode(random_data(word < 4 ? word : 4));
    end

    // CLEAN WORDS AND EVERY SINGLE ERROR
    for (int word = 0; word < single_words; word++) begin
      automatic data_t data = random_data(word < 4 ? word : 4);
      automatic word_t stored = encode(data, DATA_W);
      check_decode(stored, "clean word");
      if (dec_corrected || dec_uncorrectable) fail($sformatf("clean word %h flagged", stored));
      for (int position = 0; position < WORD_W; position++) begin
        automatic word_t flipped = stored;
        flipped[position] ^= 1'b1;
        check_decode(flipped, $sformatf("single error at bit %0d", position));
        if (!dec_corrected || dec_data !== data[DATA_W-1:0]) begin
          fail($sformatf("single error at bit %0d of %h not corrected", position, stored));
        end
      end
    end

    // EVERY DOUBLE ERROR IN A GRANULE
    for (int word = 0; word < double_words; word++) begin
      automatic data_t data = random_data(word < 4 ? word : 4);
      automatic word_t stored = encode(data, DATA_W);
      for (int granule = 0; granule < granules(DATA_W); granule++) begin
        for (int first = 0; first < granule_bits(DATA_W, granule); first++) begin
          for (int second = first + 1; second < granule_bits(DATA_W, granule); second++) begin
            automatic word_t flipped = stored;
            flipped[granule_bit(DATA_W, granule, first)] ^= 1'b1;
            flipped[granule_bit(DATA_W, granule, second)] ^= 1'b1;
            check_decode(flipped, $sformatf("double error in granule %0d", granule));
            if (!dec_uncorrectable || dec_corrected || dec_data !== '0) begin
              fail($sformatf("double error at bits %0d and %0d of %h not detected",
                             granule_bit(DATA_W, granule, first),
                             granule_bit(DATA_W, granule, second), stored));
            end
          end
        end
      end
    end

    // ARBITRARY STORED WORDS
    // Codewords with one to three flips spread over the word, and noise.
    for (int word = 0; word < random_words; word++) begin
      automatic word_t stored = encode(random_data(4), DATA_W);
      if (word % 4 == 3) begin
        for (int chunk = 0; chunk < MAX_WORD_W / 32; chunk++) stored[chunk*32+:32] = $urandom;
        for (int index = WORD_W; index < MAX_WORD_W; index++) stored[index] = 1'b0;
      end else begin
        for (int flip = 0; flip <= word % 4; flip++) stored[$urandom_range(WORD_W-1)] ^= 1'b1;
      end
      check_decode(stored, "arbitrary word");
    end

    $display("DATA_W %0d: %0d checks, %0d errors", DATA_W, checks, errors);
    done = 1'b1;
  end

endmodule
