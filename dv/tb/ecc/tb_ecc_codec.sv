module tb_ecc_codec;

  localparam int SHAPES = 5;
  localparam int DEFAULT_SINGLE_WORDS = 20;
  localparam int DEFAULT_DOUBLE_WORDS = 2;
  localparam int DEFAULT_RANDOM_WORDS = 2000;

  logic               start = 1'b0;
  logic [SHAPES-1:0]  done;
  int                 errors      [SHAPES];
  int                 single_words;
  int                 double_words;
  int                 random_words;

  // Granule shapes of the four tables: 64, 40 and 16 alone, CAL and JCAL whole
  ecc_codec_harness #(
      .DATA_W(64)
  ) u_codec_64 (
      .single_words(single_words),
      .double_words(double_words),
      .random_words(random_words),
      .start       (start),
      .done        (done[0]),
      .errors      (errors[0])
  );

  ecc_codec_harness #(
      .DATA_W(40)
  ) u_codec_40 (
      .single_words(single_words),
      .double_words(double_words),
      .random_words(random_words),
      .start       (start),
      .done        (done[1]),
      .errors      (errors[1])
  );

  ecc_codec_harness #(
      .DATA_W(16)
  ) u_codec_16 (
      .single_words(single_words),
      .double_words(double_words),
      .random_words(random_words),
      .start       (start),
      .done        (done[2]),
      .errors      (errors[2])
  );

  ecc_codec_harness #(
      .DATA_W(320)
  ) u_codec_320 (
      .single_words(single_words),
      .double_words(double_words),
      .random_words(random_words),
      .start       (start),
      .done        (done[3]),
      .errors      (errors[3])
  );

  ecc_codec_harness #(
      .DATA_W(360)
  ) u_codec_360 (
      .single_words(single_words),
      .double_words(double_words),
      .random_words(random_words),
      .start       (start),
      .done        (done[4]),
      .errors      (errors[4])
  );

  initial begin
    int total;
    if (!$value$plusargs("single_words=%d", single_words)) single_words = DEFAULT_SINGLE_WORDS;
    if (!$value$plusargs("double_words=%d", double_words)) double_words = DEFAULT_DOUBLE_WORDS;
    if (!$value$plusargs("random_words=%d", random_words)) random_words = DEFAULT_RANDOM_WORDS;
    #1 start = 1'b1;
    wait (&done);
    total = 0;
    for (int shape = 0; shape < SHAPES; shape++) total += errors[shape];
    if (total == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", total);
    end
    $finish;
  end

endmodule
