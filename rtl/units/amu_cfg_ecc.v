// Table protection control, sticky status, first error address and interrupt pulse.
module amu_cfg_ecc (
    clk_i,
    rst_ni,
    csr_we_i,
    wr_index_i,
    wr_data_i,
    ecc_corrected_i,
    ecc_writeback_i,
    ecc_uncorr_count_i,
    ecc_uncorr_bank_i,
    ecc_uncorr_word_i,
    ecc_scrub_en_o,
    ecc_scrub_period_o,
    ecc_irq_o,
    ctrl_word_o,
    status_word_o,
    error_addr_word_o,
    writeback_o,
    uncorr_count_o
);

  `include "amu_defs.vh"

  localparam integer DATA_W = 32;
  localparam integer INDEX_W = 7;
  localparam integer STATUS_W = 2 * ECC_GROUPS;
  localparam integer COUNTS_W = ECC_GROUPS * ECC_COUNT_W;
  localparam integer WORDS_W = ECC_GROUPS * ECC_WORD_NUM_W;

  localparam [INDEX_W-1:0] CSR_ECC_CTRL = 7'h09;
  localparam [INDEX_W-1:0] CSR_ECC_STATUS = 7'h0A;
  localparam [INDEX_W-1:0] CSR_ECC_ERROR_ADDR = 7'h0B;

  // ECC_CTRL and ECC_ERROR_ADDR fields
  localparam integer CTRL_PERIOD_LSB = 8;
  localparam integer ADDR_VALID_BIT = 31;
  localparam integer ADDR_GROUP_LSB = 24;
  localparam integer ADDR_BANK_BIT = 20;
  localparam [ECC_PERIOD_W-1:0] PERIOD_RESET = ECC_PERIOD_RESET[ECC_PERIOD_W-1:0];

  input wire clk_i;
  input wire rst_ni;
  input wire csr_we_i;
  input wire [INDEX_W-1:0] wr_index_i;
  input wire [DATA_W-1:0] wr_data_i;
  input wire [ECC_GROUPS-1:0] ecc_corrected_i;
  input wire [ECC_GROUPS-1:0] ecc_writeback_i;
  input wire [COUNTS_W-1:0] ecc_uncorr_count_i;
  input wire [ECC_GROUPS-1:0] ecc_uncorr_bank_i;
  input wire [WORDS_W-1:0] ecc_uncorr_word_i;
  output wire ecc_scrub_en_o;
  output wire [ECC_PERIOD_W-1:0] ecc_scrub_period_o;
  output reg ecc_irq_o;
  output wire [DATA_W-1:0] ctrl_word_o;
  output wire [DATA_W-1:0] status_word_o;
  output wire [DATA_W-1:0] error_addr_word_o;
  output wire [ECC_GROUPS-1:0] writeback_o;
  output wire [COUNTS_W-1:0] uncorr_count_o;

  // UNIT REPORTS
  // Taken into flops first, because they come from four units across the core.
  reg [ECC_GROUPS-1:0] corrected_q;
  reg [ECC_GROUPS-1:0] writeback_q;
  reg [ECC_GROUPS-1:0] uncorr_q;
  reg [COUNTS_W-1:0] uncorr_count_q;
  reg [ECC_GROUPS-1:0] uncorr_bank_q;
  reg [WORDS_W-1:0] uncorr_word_q;
  reg [ECC_GROUPS-1:0] uncorr_now;
  integer group;

  always @(*) begin
    for (group = 0; group < ECC_GROUPS; group = group + 1) begin
      uncorr_now[group] = ecc_uncorr_count_i[group*ECC_COUNT_W+:ECC_COUNT_W] != {ECC_COUNT_W{1'b0}};
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      corrected_q    <= {ECC_GROUPS{1'b0}};
      writeback_q    <= {ECC_GROUPS{1'b0}};
      uncorr_q       <= {ECC_GROUPS{1'b0}};
      uncorr_count_q <= {COUNTS_W{1'b0}};
      ecc_irq_o      <= 1'b0;
    end else begin
      corrected_q    <= ecc_corrected_i;
      writeback_q    <= ecc_writeback_i;
      uncorr_q       <= uncorr_now;
      uncorr_count_q <= ecc_uncorr_count_i;
      ecc_irq_o      <= |uncorr_now;
    end
  end

  always @(posedge clk_i) begin
    uncorr_bank_q <= ecc_uncorr_bank_i;
    uncorr_word_q <= ecc_uncorr_word_i;
  end

  assign writeback_o    = writeback_q;
  assign uncorr_count_o = uncorr_count_q;

  // CONTROL
  wire write_ctrl = csr_we_i & (wr_index_i == CSR_ECC_CTRL);
  wire write_status = csr_we_i & (wr_index_i == CSR_ECC_STATUS);
  wire write_addr = csr_we_i & (wr_index_i == CSR_ECC_ERROR_ADDR);
  reg scrub_en_q;
  reg [ECC_PERIOD_W-1:0] scrub_period_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      scrub_en_q     <= 1'b1;
      scrub_period_q <= PERIOD_RESET;
    end else if (write_ctrl) begin
      scrub_en_q     <= wr_data_i[0];
      scrub_period_q <= wr_data_i[CTRL_PERIOD_LSB+:ECC_PERIOD_W];
    end
  end

  assign ecc_scrub_en_o = scrub_en_q;
  assign ecc_scrub_period_o = scrub_period_q;
  assign ctrl_word_o = {
    {(DATA_W - CTRL_PERIOD_LSB - ECC_PERIOD_W) {1'b0}},
    scrub_period_q,
    {(CTRL_PERIOD_LSB - 1) {1'b0}},
    scrub_en_q
  };

  // STICKY STATUS
  // A set and a clear in the same cycle leave the bit set.
  reg  [STATUS_W-1:0] status_q;
  reg  [STATUS_W-1:0] status_set;
  wire [STATUS_W-1:0] status_clear = wr_data_i[STATUS_W-1:0] & {STATUS_W{write_status}};

  always @(*) begin
    for (group = 0; group < ECC_GROUPS; group = group + 1) begin
      status_set[2*group]   = corrected_q[group];
      status_set[2*group+1] = uncorr_q[group];
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= {STATUS_W{1'b0}};
    end else begin
      status_q <= (status_q & ~status_clear) | status_set;
    end
  end

  assign status_word_o = {{(DATA_W - STATUS_W) {1'b0}}, status_q};

  // FIRST ERROR ADDRESS
  // The lowest group with an uncorrectable read in the cycle is recorded.
  reg addr_valid_q;
  reg [ECC_GROUP_W-1:0] addr_group_q;
  reg addr_bank_q;
  reg [ECC_WORD_NUM_W-1:0] addr_word_q;
  reg [ECC_GROUP_W-1:0] first_group;
  reg first_bank;
  reg [ECC_WORD_NUM_W-1:0] first_word;
  wire addr_clear = write_addr & wr_data_i[ADDR_VALID_BIT];
  wire addr_open = ~addr_valid_q | addr_clear;
  wire addr_take = addr_open & (|uncorr_q);

  always @(*) begin
    first_group = {ECC_GROUP_W{1'b0}};
    first_bank  = 1'b0;
    first_word  = {ECC_WORD_NUM_W{1'b0}};
    for (group = ECC_GROUPS - 1; group >= 0; group = group - 1) begin
      if (uncorr_q[group]) begin
        first_group = group[ECC_GROUP_W-1:0];
        first_bank  = uncorr_bank_q[group];
        first_word  = uncorr_word_q[group*ECC_WORD_NUM_W+:ECC_WORD_NUM_W];
      end
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      addr_valid_q <= 1'b0;
      addr_group_q <= {ECC_GROUP_W{1'b0}};
      addr_bank_q  <= 1'b0;
      addr_word_q  <= {ECC_WORD_NUM_W{1'b0}};
    end else if (addr_take) begin
      addr_valid_q <= 1'b1;
      addr_group_q <= first_group;
      addr_bank_q  <= first_bank;
      addr_word_q  <= first_word;
    end else if (addr_clear) begin
      addr_valid_q <= 1'b0;
    end
  end

  // The fields read as zero while the valid bit is clear
  assign error_addr_word_o = {
    addr_valid_q,
    {(ADDR_VALID_BIT - ADDR_GROUP_LSB - ECC_GROUP_W) {1'b0}},
    addr_group_q & {ECC_GROUP_W{addr_valid_q}},
    {(ADDR_GROUP_LSB - ADDR_BANK_BIT - 1) {1'b0}},
    addr_bank_q & addr_valid_q,
    {(ADDR_BANK_BIT - ECC_WORD_NUM_W) {1'b0}},
    addr_word_q & {ECC_WORD_NUM_W{addr_valid_q}}
  };

endmodule
