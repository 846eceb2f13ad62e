module ecc_ram_harness #(
    parameter int RAMS   = 2,
    parameter int DEPTH  = 4,
    parameter int DATA_W = 8
) (
    input  logic  clk,
    input  var string test,
    input  int    cycles,
    input  logic  start,
    output logic  done,
    output int    errors
);

  import ecc_ref_pkg::*;

  `include "amu_defs.vh"
  `include "amu_ecc.vh"

  localparam int WORD_W = ecc_word_w(DATA_W);
  localparam int ADDR_W = $clog2(DEPTH);
  localparam int RAM_W = (RAMS > 1) ? $clog2(RAMS) : 1;
  localparam int WORDS = RAMS * DEPTH;
  localparam int REPORT_LAG_MAX = 8;  // scrub read to its report, at most
  localparam int SETTLE = 32;

  // DUT
  logic                         rst;
  logic [             RAMS-1:0] en;
  logic [             RAMS-1:0] we;
  logic [      RAMS*ADDR_W-1:0] addr;
  logic [      RAMS*DATA_W-1:0] wdata;
  logic [      RAMS*WORD_W-1:0] rdata;
  logic                         scrub_start;
  logic                         scrub_en;
  logic [     ECC_PERIOD_W-1:0] scrub_period;
  logic                         scrub_corrected;
  logic                         scrub_uncorrectable;
  logic [            RAM_W-1:0] scrub_ram;
  logic [           ADDR_W-1:0] scrub_addr;
  logic                         writeback;

  amu_ecc_ram_sp #(
      .RAMS  (RAMS),
      .DEPTH (DEPTH),
      .DATA_W(DATA_W)
  ) u_dut (
      .clk_i                (clk),
      .rst_ni               (!rst),
      .en_i                 (en),
      .we_i                 (we),
      .addr_i               (addr),
      .wdata_i              (wdata),
      .rdata_o              (rdata),
      .scrub_start_i        (scrub_start),
      .scrub_en_i           (scrub_en),
      .scrub_period_i       (scrub_period),
      .scrub_corrected_o    (scrub_corrected),
      .scrub_uncorrectable_o(scrub_uncorrectable),
      .scrub_ram_o          (scrub_ram),
      .scrub_addr_o         (scrub_addr),
      .writeback_o          (writeback)
  );

  `include "ecc_ram_storage.svh"

  // MODEL
  // The stored codeword of every word as the bench expects it, the flip in
  // flight, and logs of the scrub reports and write-backs.
  typedef struct {
    int  cycle;
    int  ram;
    int  addr;
    bit  uncorrectable;
  } report_t;

  word_t   model          [RAMS][DEPTH];
  bit      written        [RAMS][DEPTH];
  int      cycle = 0;
  int      busy_cycles;  // cycles with some user access
  bit      flip_active;
  int      flip_ram;
  int      flip_addr;
  int      flip_cycle;
  bit      flip_reported;
  bit      flip_wiped;
  int      flip_wipe_cycle;
  int      flips;
  int      flips_written_back;
  int      flips_wiped;
  bit      expect_uncorrectable;
  bit      expect_read_valid [RAMS];
  word_t   expect_read       [RAMS];
  report_t reports[$];
  int      writebacks[$];
  int      reads_checked;

  function automatic void fail(string text);
    errors++;
    if (errors <= 30) $error("%0dx%0dx%0d cycle %0d: %s", RAMS, DEPTH, DATA_W, cycle, text);
  endfunction

  function automatic data_t random_data();
    data_t value;
    for (int chunk = 0; chunk < MAX_DATA_W / 32; chunk++) value[chunk*32+:32] = $urandom;
    for (int index = DATA_W; index < MAX_DATA_W; index++) value[index] = 1'b0;
    return value;
  endfunction

  function automatic int period_of(logic [ECC_PERIOD_W-1:0] period);
    return period == 0 ? 1 : int'(period);
  endfunction

  // MONITOR
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (rst) begin
      for (int ram = 0; ram < RAMS; ram++) expect_read_valid[ram] = 1'b0;
    end else begin
      if (|en) busy_cycles++;

      // read data of the previous cycle's reads
      for (int ram = 0; ram < RAMS; ram++) begin
        if (expect_read_valid[ram]) begin
          reads_checked++;
          if (rdata[ram*WORD_W+:WORD_W] !== expect_read[ram][WORD_W-1:0]) begin
            fail($sformatf("RAM %0d rdata %h, expected %h", ram, rdata[ram*WORD_W+:WORD_W],
                           expect_read[ram][WORD_W-1:0]));
          end
        end
      end

      // scrub reports
      if (scrub_corrected || scrub_uncorrectable) begin
        reports.push_back('{cycle, int'(scrub_ram), int'(scrub_addr), scrub_uncorrectable});
      end
      if (scrub_uncorrectable && !expect_uncorrectable) begin
        fail($sformatf("uncorrectable report of RAM %0d word %0d", scrub_ram, scrub_addr));
      end
      if (scrub_corrected) begin
        if (!flip_active || flip_reported || int'(scrub_ram) != flip_ram
            || int'(scrub_addr) != flip_addr) begin
          fail($sformatf("corrected report of RAM %0d word %0d, which holds no flip", scrub_ram,
                         scrub_addr));
        end
        flip_reported = 1'b1;
      end

      // write-backs
      if (writeback) begin
        writebacks.push_back(cycle);
        if (!flip_active || !flip_reported) begin
          fail("write-back without a corrected report");
        end else if (flip_wiped) begin
          fail($sformatf("write-back of RAM %0d word %0d after the user write in cycle %0d",
                         flip_ram, flip_addr, flip_wipe_cycle));
        end else begin
          model[flip_ram][flip_addr] = encode(decode(model[flip_ram][flip_addr], DATA_W).data,
                                              DATA_W);
          flips_written_back++;
          flip_active = 1'b0;
        end
      end

      // user accesses
      for (int ram = 0; ram < RAMS; ram++) begin
        automatic int word = int'(addr[ram*ADDR_W+:ADDR_W]);
        expect_read_valid[ram] = en[ram] && !we[ram] && written[ram][word];
        expect_read[ram] = model[ram][word];
        if (en[ram] && we[ram]) begin
          model[ram][word] = encode(data_t'(wdata[ram*DATA_W+:DATA_W]), DATA_W);
          written[ram][word] = 1'b1;
          if (flip_active && !flip_wiped && ram == flip_ram && word == flip_addr) begin
            flip_wiped = 1'b1;
            flip_wipe_cycle = cycle;
          end
        end
      end
    end
  end

  // DRIVER TASKS
  // Inputs change at the falling edge and are taken at the next rising edge.
  task automatic idle(int count = 1);
    en <= '0;
    we <= '0;
    repeat (count) @(negedge clk);
  endtask

  task automatic reset_core(int count = 2);
    rst <= 1'b1;
    scrub_start <= 1'b0;
    en <= '0;
    we <= '0;
    repeat (count) @(negedge clk);
    rst <= 1'b0;
    flip_active = 1'b0;
  endtask

  // The access stays on the port until the caller drives the next cycle. A
  // clear at the end of one access and the next access in the same time
  // step were seen to lose the second access in the Verilator build.
  task automatic write_word(int ram, int word, data_t data);
    logic [RAMS-1:0] select = '0;
    select[ram] = 1'b1;
    en <= select;
    we <= select;
    addr[ram*ADDR_W+:ADDR_W] <= ADDR_W'(word);
    wdata[ram*DATA_W+:DATA_W] <= data[DATA_W-1:0];
    @(negedge clk);
  endtask

  task automatic read_word(int ram, int word);
    logic [RAMS-1:0] select = '0;
    select[ram] = 1'b1;
    en <= select;
    we <= '0;
    addr[ram*ADDR_W+:ADDR_W] <= ADDR_W'(word);
    @(negedge clk);
  endtask

  // Writes every word, the way the unit's bank-clear sweep does.
  task automatic fill();
    for (int ram = 0; ram < RAMS; ram++) begin
      for (int word = 0; word < DEPTH; word++) write_word(ram, word, random_data());
    end
    en <= '0;
    we <= '0;
  endtask

  task automatic flip(int ram, int word, int position);
    store_flip(ram, word, position);
    model[ram][word][position] ^= 1'b1;
  endtask

  task automatic start_flip(int ram, int word);
    flip_active = 1'b1;
    flip_reported = 1'b0;
    flip_wiped = 1'b0;
    flip_ram = ram;
    flip_addr = word;
    flip_cycle = cycle;
    flips++;
    flip(ram, word, $urandom_range(WORD_W - 1));
  endtask

  task automatic check_storage(string what);
    for (int ram = 0; ram < RAMS; ram++) begin
      for (int word = 0; word < DEPTH; word++) begin
        word_t stored = store_peek(ram, word);
        if (stored[WORD_W-1:0] !== model[ram][word][WORD_W-1:0]) begin
          fail($sformatf("%s: RAM %0d word %0d holds %h, expected %h", what, ram, word,
                         stored[WORD_W-1:0], model[ram][word][WORD_W-1:0]));
        end
      end
    end
  endtask

  `include "ecc_ram_tests.svh"

  initial begin
    rst = 1'b1;
    en = '0;
    we = '0;
    addr = '0;
    wdata = '0;
    scrub_start = 1'b0;
    scrub_en = 1'b1;
    scrub_period = '0;
    done = 1'b0;
    errors = 0;
    flips = 0;
    flips_written_back = 0;
    flips_wiped = 0;
    busy_cycles = 0;
    reads_checked = 0;
    expect_uncorrectable = 1'b0;
    flip_active = 1'b0;
    foreach (written[ram, word]) written[ram][word] = 1'b0;
    wait (start);
    @(negedge clk);
    case (test)
      "traffic": test_traffic();
      "cancel": test_cancel();
      "reset": test_reset();
      "period": test_period();
      "hold": test_hold();
      default: fail($sformatf("unknown test %s", test));
    endcase

    // The scrubber is held while the other shapes finish.
    reset_core();
    expect_uncorrectable = 1'b0;
    $display("%0dx%0dx%0d %s: %0d flips, %0d written back, %0d overwritten, %0d reads, %0d errors",
             RAMS, DEPTH, DATA_W, test, flips, flips_written_back, flips_wiped, reads_checked,
             errors);
    done = 1'b1;
  end

endmodule
