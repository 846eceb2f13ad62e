// Assertions on the scrubber of amu_ecc_ram_sp: port sharing, read spacing, write-back and decode flags

module amu_ecc_ram_chk #(
    parameter int RAMS = 2,
    parameter int DEPTH = 64,
    parameter int DATA_W = 64,
    parameter int WORD_W = 72,
    parameter int RAM_W = 1,
    parameter int ADDR_W = 6
) (
    input logic clk_i,
    input logic rst_ni,
    input logic [RAMS-1:0] en_i,
    input logic [RAMS-1:0] we_i,
    input logic [RAMS*ADDR_W-1:0] addr_i,
    input logic scrub_start_i,
    input logic scrub_en_i,
    input logic [15:0] scrub_period_i,
    input logic scrub_corrected_o,
    input logic scrub_uncorrectable_o,
    input logic [RAM_W-1:0] scrub_ram_o,
    input logic [ADDR_W-1:0] scrub_addr_o,
    input logic writeback_o,
    input logic [RAMS-1:0] scrub_read_i,  // scrubber's read enable per RAM
    input logic [RAMS-1:0] scrub_write_i,  // scrubber's write-back enable per RAM
    input logic [ADDR_W-1:0] sweep_addr_i,  // address of a scrub read
    input logic check_live_i,  // registered codeword decoded this cycle
    input logic [RAM_W-1:0] check_ram_i,
    input logic [ADDR_W-1:0] check_addr_i,
    input logic [WORD_W-1:0] check_word_i,
    input logic [WORD_W-1:0] wb_word_i
);

  localparam int GRANULE_W = 64;

  logic in_reset;
  assign in_reset = !rst_ni;

  // INDEPENDENT RECOUNT
  // Syndrome and parity per granule from the position rule of the code,
  // with the classification of the code table.
  function automatic logic [1:0] classify(logic [WORD_W-1:0] word);
    int field_lsb = DATA_W;
    logic corrected = 1'b0;
    logic uncorrectable = 1'b0;
    for (int granule = 0; granule * GRANULE_W < DATA_W; granule++) begin
      int k = (DATA_W - granule * GRANULE_W < GRANULE_W) ? DATA_W - granule * GRANULE_W : GRANULE_W;
      int r = 1;
      int position = 2;
      int seen = 0;
      int syndrome = 0;
      logic parity = 1'b0;
      while ((1 << r) < k + r + 1) r++;
      while (seen < k) begin
        position++;
        if ((position & (position - 1)) != 0) begin
          if (word[granule*GRANULE_W+seen]) begin
            syndrome ^= position;
            parity ^= 1'b1;
          end
          seen++;
        end
      end
      for (int check = 0; check <= r; check++) begin
        if (word[field_lsb+check]) begin
          parity ^= 1'b1;
          if (check < r) syndrome ^= 1 << check;
        end
      end
      if (parity && syndrome <= k + r) corrected = 1'b1;
      else if (parity || syndrome != 0) uncorrectable = 1'b1;
      field_lsb += r + 1;
    end
    return {uncorrectable, corrected && !uncorrectable};
  endfunction

  // WORD HISTORY
  longint cycle;
  longint read_cycle[RAMS][DEPTH];
  longint write_cycle[RAMS][DEPTH];
  longint last_read;
  int last_period;
  int scrub_index;
  int wb_index;
  logic [1:0] expect_flags_q;
  logic expect_valid_q;
  logic [RAM_W-1:0] expect_ram_q;
  logic [ADDR_W-1:0] expect_addr_q;

  always_comb begin
    scrub_index = 0;
    wb_index = 0;
    for (int ram = 0; ram < RAMS; ram++) begin
      if (scrub_read_i[ram]) scrub_index = ram;
      if (scrub_write_i[ram]) wb_index = ram;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cycle <= 0;
      last_read <= -1;
      last_period <= 1;
      expect_valid_q <= 1'b0;
      expect_flags_q <= '0;
      for (int ram = 0; ram < RAMS; ram++) begin
        for (int addr = 0; addr < DEPTH; addr++) begin
          read_cycle[ram][addr] <= -1;
          write_cycle[ram][addr] <= -1;
        end
      end
    end else begin
      cycle <= cycle + 1;
      for (int ram = 0; ram < RAMS; ram++) begin
        if (en_i[ram] && we_i[ram] && int'(addr_i[ram*ADDR_W+:ADDR_W]) < DEPTH) begin
          write_cycle[ram][addr_i[ram*ADDR_W+:ADDR_W]] <= cycle;
        end
      end
      if (|scrub_read_i) begin
        read_cycle[scrub_index][sweep_addr_i] <= cycle;
        last_read <= cycle;
        last_period <= (scrub_period_i == 0) ? 1 : int'(scrub_period_i);
      end
      expect_valid_q <= check_live_i;
      expect_flags_q <= check_live_i ? classify(check_word_i) : 2'b00;
      expect_ram_q <= check_ram_i;
      expect_addr_q <= check_addr_i;
    end
  end

  // PORT SHARING
  assert property (@(posedge clk_i) disable iff (in_reset) ((scrub_read_i | scrub_write_i) & en_i) == '0)
  else $error("amu_ecc_ram_sp: scrubber takes a RAM its user enables");

  assert property (@(posedge clk_i) disable iff (in_reset) $onehot0(scrub_read_i | scrub_write_i))
  else $error("amu_ecc_ram_sp: scrubber on more than one RAM port");

  // READ SPACING AND GATING
  assert property (@(posedge clk_i) disable iff (in_reset)
      |scrub_read_i |-> scrub_start_i && scrub_en_i)
  else $error("amu_ecc_ram_sp: scrub read without start and enable");

  assert property (@(posedge clk_i) disable iff (in_reset)
      |scrub_read_i && last_read >= 0 |-> cycle - last_read >= last_period)
  else $error("amu_ecc_ram_sp: scrub read %0d cycles after the last, period %0d", cycle - last_read,
              last_period);

  // WRITE-BACK
  assert property (@(posedge clk_i) disable iff (in_reset) writeback_o == |scrub_write_i)
  else $error("amu_ecc_ram_sp: writeback_o differs from the write-back enables");

  assert property (@(posedge clk_i) disable iff (in_reset)
      |scrub_write_i |-> read_cycle[wb_index][scrub_addr_o] >= 0 &&
      write_cycle[wb_index][scrub_addr_o] < read_cycle[wb_index][scrub_addr_o])
  else $error("amu_ecc_ram_sp: write-back of RAM %0d word %0d after a user write since its scrub read",
              wb_index, scrub_addr_o);

  assert property (@(posedge clk_i) disable iff (in_reset)
      |scrub_write_i |-> classify(wb_word_i) == 2'b00)
  else $error("amu_ecc_ram_sp: write-back word is no clean codeword");

  // DECODE FLAGS
  assert property (@(posedge clk_i) disable iff (in_reset)
      {scrub_uncorrectable_o, scrub_corrected_o} == expect_flags_q)
  else $error("amu_ecc_ram_sp: scrub flags %b%b, recount %b", scrub_uncorrectable_o, scrub_corrected_o,
              expect_flags_q);

  assert property (@(posedge clk_i) disable iff (in_reset)
      expect_valid_q |-> scrub_ram_o == expect_ram_q && scrub_addr_o == expect_addr_q)
  else $error("amu_ecc_ram_sp: scrub report names RAM %0d word %0d, decoded RAM %0d word %0d",
              scrub_ram_o, scrub_addr_o, expect_ram_q, expect_addr_q);

endmodule
