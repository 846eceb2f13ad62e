module tb_ecc_ram;

  localparam int SHAPES = 4;
  localparam int DEFAULT_CYCLES = 20000;
  localparam int WATCHDOG = 2000000;

  logic              clk = 1'b0;
  logic              start = 1'b0;
  logic [SHAPES-1:0] done;
  int                errors  [SHAPES];
  string             test;
  int                cycles;
  int                watchdog = 0;

  always #1 clk = ~clk;

  // Two flop shapes, the shape of the tower-mask word in flops, and the CAL
  // table in macros
  ecc_ram_harness #(
      .RAMS  (2),
      .DEPTH (4),
      .DATA_W(8)
  ) u_ram_2x4x8 (
      .clk   (clk),
      .test  (test),
      .cycles(cycles),
      .start (start),
      .done  (done[0]),
      .errors(errors[0])
  );

  ecc_ram_harness #(
      .RAMS  (3),
      .DEPTH (16),
      .DATA_W(16)
  ) u_ram_3x16x16 (
      .clk   (clk),
      .test  (test),
      .cycles(cycles),
      .start (start),
      .done  (done[1]),
      .errors(errors[1])
  );

  ecc_ram_harness #(
      .RAMS  (1),
      .DEPTH (8),
      .DATA_W(360)
  ) u_ram_1x8x360 (
      .clk   (clk),
      .test  (test),
      .cycles(cycles),
      .start (start),
      .done  (done[2]),
      .errors(errors[2])
  );

  ecc_ram_harness #(
      .RAMS  (2),
      .DEPTH (64),
      .DATA_W(320)
  ) u_ram_2x64x320 (
      .clk   (clk),
      .test  (test),
      .cycles(cycles),
      .start (start),
      .done  (done[3]),
      .errors(errors[3])
  );

  initial begin
    if (!$value$plusargs("test=%s", test)) test = "traffic";
    if (!$value$plusargs("cycles=%d", cycles)) cycles = DEFAULT_CYCLES;
    @(negedge clk);
    start = 1'b1;
  end

  // WATCHDOG AND VERDICT
  always @(posedge clk) begin
    int total;
    watchdog <= watchdog + 1;
    if (&done) begin
      total = 0;
      for (int shape = 0; shape < SHAPES; shape++) total += errors[shape];
      if (total == 0) begin
        $display("TEST PASSED");
      end else begin
        $display("TEST FAILED: %0d errors", total);
      end
      $finish;
    end else if (watchdog > cycles + WATCHDOG) begin
      $error("watchdog: %0d cycles without completion", watchdog);
      $display("TEST FAILED: watchdog");
      $finish;
    end
  end

endmodule
