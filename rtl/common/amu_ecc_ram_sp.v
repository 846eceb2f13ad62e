// Single-port RAMs holding SECDED codewords, with one scrubber over all of them.
module amu_ecc_ram_sp (
    clk_i,
    rst_ni,
    en_i,
    we_i,
    addr_i,
    wdata_i,
    rdata_o,
    scrub_start_i,
    scrub_en_i,
    scrub_period_i,
    scrub_corrected_o,
    scrub_uncorrectable_o,
    scrub_ram_o,
    scrub_addr_o,
    writeback_o
);

  parameter integer RAMS = 2;
  parameter integer DEPTH = 64;
  parameter integer DATA_W = 64;

  `include "amu_defs.vh"
  `include "amu_ecc.vh"

  localparam integer WORD_W = ecc_word_w(DATA_W);
  localparam integer ADDR_W = $clog2(DEPTH);
  localparam integer RAM_W = (RAMS > 1) ? $clog2(RAMS) : 1;
  localparam integer LAST_ADDR_NUM = DEPTH - 1;
  localparam integer LAST_RAM_NUM = RAMS - 1;
  localparam [ADDR_W-1:0] LAST_ADDR = LAST_ADDR_NUM[ADDR_W-1:0];
  localparam [RAM_W-1:0] LAST_RAM = LAST_RAM_NUM[RAM_W-1:0];

  input wire clk_i;
  input wire rst_ni;

  input wire [RAMS-1:0] en_i;
  input wire [RAMS-1:0] we_i;
  input wire [RAMS*ADDR_W-1:0] addr_i;
  input wire [RAMS*DATA_W-1:0] wdata_i;
  output wire [RAMS*WORD_W-1:0] rdata_o;

  input wire scrub_start_i;
  input wire scrub_en_i;
  input wire [ECC_PERIOD_W-1:0] scrub_period_i;
  output wire scrub_corrected_o;
  output wire scrub_uncorrectable_o;
  output wire [RAM_W-1:0] scrub_ram_o;
  output wire [ADDR_W-1:0] scrub_addr_o;
  output wire writeback_o;

  genvar ram;

  // SCRUB STATE
  reg [RAM_W-1:0] scrub_sweep_ram_q;  // next word to read
  reg [ADDR_W-1:0] scrub_sweep_addr_q;
  reg [ECC_PERIOD_W-1:0] scrub_wait_q;
  reg scrub_fetch_valid_q;  // RAM output of a scrub read
  reg [RAM_W-1:0] scrub_fetch_ram_q;
  reg [ADDR_W-1:0] scrub_fetch_addr_q;
  reg scrub_check_valid_q;  // registered codeword under decode
  reg [RAM_W-1:0] scrub_check_ram_q;
  reg [ADDR_W-1:0] scrub_check_addr_q;
  reg scrub_check_written_q;
  reg [WORD_W-1:0] scrub_check_word_q;
  reg scrub_corrected_q;
  reg scrub_uncorrectable_q;
  reg [RAM_W-1:0] scrub_ram_q;
  reg [ADDR_W-1:0] scrub_addr_q;
  reg scrub_wb_pending_q;
  reg [WORD_W-1:0] scrub_wb_word_q;

  wire scrub_issue;
  wire [RAMS-1:0] scrub_read;
  wire [RAMS-1:0] scrub_write;
  wire [RAMS-1:0] fetch_hit;
  wire [RAMS-1:0] check_hit;
  wire [RAMS-1:0] wb_hit;
  wire [RAMS*WORD_W-1:0] ram_rdata;

  // RAMS
  generate
    for (ram = 0; ram < RAMS; ram = ram + 1) begin : g_ram
      localparam [RAM_W-1:0] RAM_ID = ram;

      wire [ADDR_W-1:0] user_addr = addr_i[ram*ADDR_W+:ADDR_W];
      wire user_write = en_i[ram] & we_i[ram];
      wire [WORD_W-1:0] user_word;
      wire [WORD_W-1:0] rdata;
      reg user_read_q;
      reg [WORD_W-1:0] hold_q;

      amu_ecc_enc #(
          .DATA_W(DATA_W)
      ) u_enc (
          .data_i(wdata_i[ram*DATA_W+:DATA_W]),
          .word_o(user_word)
      );

      // The user keeps the port. The scrubber takes only cycles without en_i.
      wire ram_en = en_i[ram] | scrub_read[ram] | scrub_write[ram];
      wire ram_we = en_i[ram] ? we_i[ram] : scrub_write[ram];
      wire [ADDR_W-1:0] ram_addr = en_i[ram] ? user_addr :
          scrub_write[ram] ? scrub_addr_q : scrub_sweep_addr_q;
      wire [WORD_W-1:0] ram_wdata = en_i[ram] ? user_word : scrub_wb_word_q;

      amu_ram_sp #(
          .DEPTH(DEPTH),
          .WIDTH(WORD_W)
      ) u_ram (
          .clk_i  (clk_i),
          .rst_ni (rst_ni),
          .en_i   (ram_en),
          .we_i   (ram_we),
          .addr_i (ram_addr),
          .wdata_i(ram_wdata),
          .rdata_o(rdata)
      );

      assign ram_rdata[ram*WORD_W+:WORD_W] = rdata;

      // USER READ HOLD
      // A scrub read changes the RAM output, so the word of the last user
      // read is kept here.
      always @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          user_read_q <= 1'b0;
        end else begin
          user_read_q <= en_i[ram] & ~we_i[ram];
        end
      end

      always @(posedge clk_i) begin
        if (user_read_q) begin
          hold_q <= rdata;
        end
      end

      assign rdata_o[ram*WORD_W+:WORD_W] = user_read_q ? rdata : hold_q;

      // SCRUB PORT
      assign scrub_read[ram] = scrub_issue & (scrub_sweep_ram_q == RAM_ID);
      assign scrub_write[ram] = scrub_wb_pending_q & (scrub_ram_q == RAM_ID) & ~en_i[ram];

      // USER WRITES TO THE SCRUBBED WORDS
      assign fetch_hit[ram] = user_write & (scrub_fetch_ram_q == RAM_ID) &
          (user_addr == scrub_fetch_addr_q);
      assign check_hit[ram] = user_write & (scrub_check_ram_q == RAM_ID) &
          (user_addr == scrub_check_addr_q);
      assign wb_hit[ram] = user_write & (scrub_ram_q == RAM_ID) & (user_addr == scrub_addr_q);
    end
  endgenerate

  // SCRUB READ
  // The sweep pauses while a write-back is pending, and at most one read is
  // made in every scrub_period_i cycles.
  wire sweep_ram_busy = en_i[scrub_sweep_ram_q];
  assign scrub_issue = scrub_start_i & scrub_en_i & ~scrub_wb_pending_q &
      (scrub_wait_q == {ECC_PERIOD_W{1'b0}}) & ~sweep_ram_busy;
  wire sweep_addr_last = scrub_sweep_addr_q == LAST_ADDR;
  wire sweep_ram_last = scrub_sweep_ram_q == LAST_RAM;
  wire [ECC_PERIOD_W-1:0] period_wait = (scrub_period_i == {ECC_PERIOD_W{1'b0}}) ?
      {ECC_PERIOD_W{1'b0}} : scrub_period_i - 1'b1;

  // A period shorter than the decode lets reads follow a word that turns out
  // to need a write-back. They are dropped when the write-back is set, and
  // the sweep returns to the oldest of them.
  wire scrub_squash = scrub_wb_pending_q & (scrub_fetch_valid_q | scrub_check_valid_q);

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_sweep_ram_q <= {RAM_W{1'b0}};
      scrub_sweep_addr_q <= {ADDR_W{1'b0}};
      scrub_wait_q <= {ECC_PERIOD_W{1'b0}};
    end else begin
      if (scrub_squash) begin
        scrub_sweep_ram_q <= scrub_check_valid_q ? scrub_check_ram_q : scrub_fetch_ram_q;
        scrub_sweep_addr_q <= scrub_check_valid_q ? scrub_check_addr_q : scrub_fetch_addr_q;
      end else if (scrub_issue) begin
        scrub_sweep_addr_q <= sweep_addr_last ? {ADDR_W{1'b0}} : scrub_sweep_addr_q + 1'b1;
        if (sweep_addr_last) begin
          scrub_sweep_ram_q <= sweep_ram_last ? {RAM_W{1'b0}} : scrub_sweep_ram_q + 1'b1;
        end
      end
      if (scrub_issue) begin
        scrub_wait_q <= period_wait;
      end else if (scrub_wait_q != {ECC_PERIOD_W{1'b0}}) begin
        scrub_wait_q <= scrub_wait_q - 1'b1;
      end
    end
  end

  // FETCH AND CHECK STAGES
  wire fetch_written = |fetch_hit;
  wire check_written = scrub_check_written_q | (|check_hit);
  wire [WORD_W-1:0] fetch_word = ram_rdata[scrub_fetch_ram_q*WORD_W+:WORD_W];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_fetch_valid_q <= 1'b0;
      scrub_fetch_ram_q <= {RAM_W{1'b0}};
      scrub_fetch_addr_q <= {ADDR_W{1'b0}};
      scrub_check_valid_q <= 1'b0;
      scrub_check_ram_q <= {RAM_W{1'b0}};
      scrub_check_addr_q <= {ADDR_W{1'b0}};
      scrub_check_written_q <= 1'b0;
    end else begin
      scrub_fetch_valid_q <= scrub_issue;
      if (scrub_issue) begin
        scrub_fetch_ram_q <= scrub_sweep_ram_q;
        scrub_fetch_addr_q <= scrub_sweep_addr_q;
      end
      scrub_check_valid_q <= scrub_fetch_valid_q & ~scrub_wb_pending_q;
      if (scrub_fetch_valid_q) begin
        scrub_check_ram_q <= scrub_fetch_ram_q;
        scrub_check_addr_q <= scrub_fetch_addr_q;
        scrub_check_written_q <= fetch_written;
      end
    end
  end

  always @(posedge clk_i) begin
    if (scrub_fetch_valid_q) begin
      scrub_check_word_q <= fetch_word;
    end
  end

  // DECODE
  // The scrubber writes back the codeword and needs no data.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [DATA_W-1:0] check_data;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [WORD_W-1:0] check_fixed_word;
  wire check_corrected;
  wire check_uncorrectable;

  amu_ecc_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .word_i         (scrub_check_word_q),
      .data_o         (check_data),
      .word_o         (check_fixed_word),
      .corrected_o    (check_corrected),
      .uncorrectable_o(check_uncorrectable)
  );

  // RESULT AND WRITE-BACK
  // A user write to the word since its scrub read cancels the write-back, so
  // old data never return.
  wire check_live = scrub_check_valid_q & ~scrub_wb_pending_q;
  wire wb_written = |scrub_write;
  wire wb_cancel = |wb_hit;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_corrected_q <= 1'b0;
      scrub_uncorrectable_q <= 1'b0;
      scrub_ram_q <= {RAM_W{1'b0}};
      scrub_addr_q <= {ADDR_W{1'b0}};
      scrub_wb_pending_q <= 1'b0;
    end else begin
      scrub_corrected_q <= check_live & check_corrected;
      scrub_uncorrectable_q <= check_live & check_uncorrectable;
      if (check_live) begin
        scrub_ram_q <= scrub_check_ram_q;
        scrub_addr_q <= scrub_check_addr_q;
      end
      if (scrub_wb_pending_q) begin
        scrub_wb_pending_q <= ~wb_written & ~wb_cancel;
      end else begin
        scrub_wb_pending_q <= check_live & check_corrected & ~check_written;
      end
    end
  end

  always @(posedge clk_i) begin
    if (check_live) begin
      scrub_wb_word_q <= check_fixed_word;
    end
  end

  assign scrub_corrected_o = scrub_corrected_q;
  assign scrub_uncorrectable_o = scrub_uncorrectable_q;
  assign scrub_ram_o = scrub_ram_q;
  assign scrub_addr_o = scrub_addr_q;
  assign writeback_o = wb_written;

endmodule
