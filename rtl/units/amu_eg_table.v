// Banked e/gamma isolation limits with their configuration bus port.
module amu_eg_table (
    clk_i,
    rst_ni,
    read_i,
    read_bank_i,
    read_bin_i,
    limits_o,
    limits_uncorr_o,
    cfgbus_valid_i,
    cfgbus_ready_o,
    cfgbus_write_i,
    cfgbus_bank_i,
    cfgbus_addr_i,
    cfgbus_wdata_i,
    cfgbus_rvalid_o,
    cfgbus_rdata_o,
    cfgbus_rerr_o,
    clear_done_o,
    ecc_scrub_en_i,
    ecc_scrub_period_i,
    ecc_corrected_o,
    ecc_writeback_o,
    ecc_uncorr_count_o,
    ecc_uncorr_bank_o,
    ecc_uncorr_word_o
);

  `include "amu_defs.vh"
  `include "amu_ecc.vh"

  localparam integer BANKS = 2;
  localparam integer RAMS = BANKS * EG_ET_BINS;  // RAM 16 * bank + ET bin
  localparam integer RAM_SEL_W = $clog2(RAMS);
  localparam integer BIN_ADDR_W = $clog2(EG_ETA_BINS);
  localparam integer ET_BIN_W = $clog2(EG_ET_BINS);
  localparam integer ROW_W = EG_ET_BINS * EG_ISO_W;
  localparam integer CODE_W = ecc_word_w(EG_ISO_W);  // stored limit
  localparam integer CODE_ROW_W = EG_ET_BINS * CODE_W;
  localparam integer ETA_SEL_W = CFGBUS_ADDR_W - ET_BIN_W;
  localparam [ETA_SEL_W-1:0] ETA_BIN_END = EG_ETA_BINS[ETA_SEL_W-1:0];
  localparam integer LAST_BIN_INT = EG_ETA_BINS - 1;
  localparam [BIN_ADDR_W-1:0] LAST_BIN = LAST_BIN_INT[BIN_ADDR_W-1:0];
  localparam integer COUNT_PAD_W = ECC_COUNT_W - 1;

  input wire clk_i;
  input wire rst_ni;
  input wire read_i;  // pipeline read of one eta bin
  input wire read_bank_i;
  input wire [BIN_ADDR_W-1:0] read_bin_i;
  output wire [ROW_W-1:0] limits_o;  // limit of ET bin k at [k*EG_ISO_W], two cycles after read_i
  output wire limits_uncorr_o;  // some limit of the row before was uncorrectable
  input wire cfgbus_valid_i;
  output wire cfgbus_ready_o;
  input wire cfgbus_write_i;
  input wire cfgbus_bank_i;
  input wire [CFGBUS_ADDR_W-1:0] cfgbus_addr_i;
  // Only the limit field is stored
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [CFGBUS_DATA_W-1:0] cfgbus_wdata_i;
  /* verilator lint_on UNUSEDSIGNAL */
  output reg cfgbus_rvalid_o;
  output reg [CFGBUS_DATA_W-1:0] cfgbus_rdata_o;
  output reg cfgbus_rerr_o;
  output reg clear_done_o;
  input wire ecc_scrub_en_i;
  input wire [ECC_PERIOD_W-1:0] ecc_scrub_period_i;
  output reg ecc_corrected_o;
  output reg ecc_writeback_o;
  output reg [ECC_COUNT_W-1:0] ecc_uncorr_count_o;
  output reg ecc_uncorr_bank_o;
  output reg [ECC_WORD_NUM_W-1:0] ecc_uncorr_word_o;

  reg clearing_q;
  reg [BIN_ADDR_W-1:0] clear_bin_q;

  // REQUEST DECODE
  // The pipeline read wins its bank, and the host waits for it.
  wire [ETA_SEL_W-1:0] req_eta_full = cfgbus_addr_i[CFGBUS_ADDR_W-1:ET_BIN_W];
  wire [BIN_ADDR_W-1:0] req_eta = req_eta_full[BIN_ADDR_W-1:0];
  wire [ET_BIN_W-1:0] req_et_bin = cfgbus_addr_i[ET_BIN_W-1:0];
  wire req_in_range = req_eta_full < ETA_BIN_END;
  wire pipe_conflict = read_i & (read_bank_i == cfgbus_bank_i);

  assign cfgbus_ready_o = ~clearing_q & ~pipe_conflict;

  wire accept = cfgbus_valid_i & cfgbus_ready_o;
  // Only the bound checkers read this one
  /* verilator lint_off UNUSEDSIGNAL */
  wire host_read = accept & ~cfgbus_write_i & req_in_range;
  /* verilator lint_on UNUSEDSIGNAL */
  wire clear_write = clearing_q & ~read_i;
  wire clear_last = clear_write & (clear_bin_q == LAST_BIN);

  // The RAM controls take the request before the sweep gate, which each RAM
  // applies with its own copy of the sweep state.
  wire host_request = cfgbus_valid_i & ~pipe_conflict & req_in_range;

  // RAMS
  // Every ET bin has its own RAM, so a host write replaces one whole limit
  // and the pipeline reads all sixteen at one address.
  wire [RAMS-1:0] ram_en;
  wire [RAMS-1:0] ram_we;
  wire [RAMS*BIN_ADDR_W-1:0] ram_addr;
  wire [RAMS*EG_ISO_W-1:0] ram_wdata;
  wire [RAMS*CODE_W-1:0] ram_rdata;

  genvar bank;
  genvar et_bin;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire pipe_read = read_i & (read_bank_i == bank);
      wire own_request = cfgbus_bank_i == bank;

      for (et_bin = 0; et_bin < EG_ET_BINS; et_bin = et_bin + 1) begin : g_et_bin
        localparam integer RAM = bank * EG_ET_BINS + et_bin;
        localparam [ET_BIN_W-1:0] BIN_CODE = et_bin;
        wire own_bin = req_et_bin == BIN_CODE;
        wire host_bin = own_request & own_bin;
        reg ram_enable;
        reg ram_write;
        reg [BIN_ADDR_W-1:0] ram_bin;

        // Kept apart from clearing_q, so that the enable and address of
        // this RAM do not wait on the fan-out of one register. Synthesis
        // joins equal registers unless they are kept.
        (* keep *) reg ram_clearing_q;

        always @(posedge clk_i or negedge rst_ni) begin
          if (!rst_ni) begin
            ram_clearing_q <= 1'b1;
          end else if (clear_last) begin
            ram_clearing_q <= 1'b0;
          end
        end

        always @* begin
          ram_enable = 1'b0;
          ram_write  = 1'b0;
          ram_bin    = req_eta;
          if (pipe_read) begin
            ram_enable = 1'b1;
            ram_bin    = read_bin_i;
          end else if (ram_clearing_q) begin
            ram_enable = ~read_i;
            ram_write  = 1'b1;
            ram_bin    = clear_bin_q;
          end else begin
            ram_enable = host_request & host_bin;
            ram_write  = cfgbus_write_i;
          end
        end

        assign ram_en[RAM] = ram_enable;
        assign ram_we[RAM] = ram_write;
        assign ram_addr[RAM*BIN_ADDR_W+:BIN_ADDR_W] = ram_bin;
        assign ram_wdata[RAM*EG_ISO_W+:EG_ISO_W] =
            clearing_q ? {EG_ISO_W{1'b0}} : cfgbus_wdata_i[EG_ISO_W-1:0];
      end
    end
  endgenerate

  wire scrub_corrected;
  wire scrub_uncorrectable;
  wire [RAM_SEL_W-1:0] scrub_ram;
  wire [BIN_ADDR_W-1:0] scrub_bin;
  wire scrub_writeback;

  amu_ecc_ram_sp #(
      .RAMS  (RAMS),
      .DEPTH (EG_ETA_BINS),
      .DATA_W(EG_ISO_W)
  ) u_ecc (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .en_i                 (ram_en),
      .we_i                 (ram_we),
      .addr_i               (ram_addr),
      .wdata_i              (ram_wdata),
      .rdata_o              (ram_rdata),
      .scrub_start_i        (clear_done_o),
      .scrub_en_i           (ecc_scrub_en_i),
      .scrub_period_i       (ecc_scrub_period_i),
      .scrub_corrected_o    (scrub_corrected),
      .scrub_uncorrectable_o(scrub_uncorrectable),
      .scrub_ram_o          (scrub_ram),
      .scrub_addr_o         (scrub_bin),
      .writeback_o          (scrub_writeback)
  );

  // CLEAR
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clearing_q   <= 1'b1;
      clear_bin_q  <= {BIN_ADDR_W{1'b0}};
      clear_done_o <= 1'b0;
    end else if (clear_write) begin
      clear_bin_q <= clear_bin_q + 1'b1;
      if (clear_last) begin
        clearing_q   <= 1'b0;
        clear_done_o <= 1'b1;
      end
    end
  end

  // HOST READ
  // The limit is decoded on its way into the response register.
  reg read_pending_q;
  reg read_in_range_q;
  reg read_bank_sel_q;
  reg [ET_BIN_W-1:0] read_et_bin_q;
  reg [BIN_ADDR_W-1:0] read_bin_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= accept & ~cfgbus_write_i;
    end
  end

  always @(posedge clk_i) begin
    if (accept) begin
      read_in_range_q <= req_in_range;
      read_bank_sel_q <= cfgbus_bank_i;
      read_et_bin_q   <= req_et_bin;
      read_bin_q      <= req_eta;
    end
  end

  wire [CODE_ROW_W-1:0] read_row = ram_rdata[read_bank_sel_q*CODE_ROW_W+:CODE_ROW_W];
  wire [EG_ISO_W-1:0] read_limit;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CODE_W-1:0] read_fixed_word;
  /* verilator lint_on UNUSEDSIGNAL */
  wire read_dec_corrected;
  wire read_dec_uncorrectable;

  amu_ecc_dec #(
      .DATA_W(EG_ISO_W)
  ) u_host_dec (
      .word_i         (read_row[read_et_bin_q*CODE_W+:CODE_W]),
      .data_o         (read_limit),
      .word_o         (read_fixed_word),
      .corrected_o    (read_dec_corrected),
      .uncorrectable_o(read_dec_uncorrectable)
  );

  wire read_decode = read_pending_q & read_in_range_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfgbus_rvalid_o <= 1'b0;
      cfgbus_rdata_o  <= {CFGBUS_DATA_W{1'b0}};
      cfgbus_rerr_o   <= 1'b0;
    end else begin
      cfgbus_rvalid_o <= read_pending_q;
      cfgbus_rdata_o <= read_decode ?
          {{(CFGBUS_DATA_W - EG_ISO_W) {1'b0}}, read_limit} : {CFGBUS_DATA_W{1'b0}};
      cfgbus_rerr_o <= read_decode & read_dec_uncorrectable;
    end
  end

  // PIPELINE READ DATA
  reg pipe_read_q;
  reg pipe_bank_q;
  reg [BIN_ADDR_W-1:0] pipe_bin_q;
  reg limits_valid_q;
  reg limits_bank_q;
  reg [BIN_ADDR_W-1:0] limits_bin_q;
  reg [CODE_ROW_W-1:0] limits_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_read_q    <= 1'b0;
      pipe_bank_q    <= 1'b0;
      limits_valid_q <= 1'b0;
      limits_bank_q  <= 1'b0;
    end else begin
      pipe_read_q    <= read_i;
      pipe_bank_q    <= read_bank_i;
      limits_valid_q <= pipe_read_q;
      limits_bank_q  <= pipe_bank_q;
    end
  end

  always @(posedge clk_i) begin
    pipe_bin_q   <= read_bin_i;
    limits_bin_q <= pipe_bin_q;
    if (pipe_read_q) begin
      limits_q <= ram_rdata[pipe_bank_q*CODE_ROW_W+:CODE_ROW_W];
    end
  end

  // PIPELINE DECODE
  // Each limit is its own codeword and reads as zero when uncorrectable.
  wire [EG_ET_BINS-1:0] limit_corrected;
  wire [EG_ET_BINS-1:0] limit_uncorrectable;

  generate
    for (et_bin = 0; et_bin < EG_ET_BINS; et_bin = et_bin + 1) begin : g_limit
      /* verilator lint_off UNUSEDSIGNAL */
      wire [CODE_W-1:0] fixed_word;
      /* verilator lint_on UNUSEDSIGNAL */

      amu_ecc_dec #(
          .DATA_W(EG_ISO_W)
      ) u_dec (
          .word_i         (limits_q[et_bin*CODE_W+:CODE_W]),
          .data_o         (limits_o[et_bin*EG_ISO_W+:EG_ISO_W]),
          .word_o         (fixed_word),
          .corrected_o    (limit_corrected[et_bin]),
          .uncorrectable_o(limit_uncorrectable[et_bin])
      );
    end
  endgenerate

  // READER RESULTS
  // The sixteen pipeline decodes are registered before they are counted.
  reg [EG_ET_BINS-1:0] pipe_uncorr_q;
  reg pipe_corrected_q;
  reg pipe_bank_seen_q;
  reg [BIN_ADDR_W-1:0] pipe_bin_seen_q;
  reg host_corrected_q;
  reg host_uncorr_q;
  reg [RAM_SEL_W-1:0] host_ram_q;
  reg [BIN_ADDR_W-1:0] host_bin_q;
  reg scrub_corrected_q;
  reg scrub_uncorr_q;
  reg [RAM_SEL_W-1:0] scrub_ram_q;
  reg [BIN_ADDR_W-1:0] scrub_bin_q;
  reg writeback_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pipe_uncorr_q     <= {EG_ET_BINS{1'b0}};
      pipe_corrected_q  <= 1'b0;
      host_corrected_q  <= 1'b0;
      host_uncorr_q     <= 1'b0;
      scrub_corrected_q <= 1'b0;
      scrub_uncorr_q    <= 1'b0;
      writeback_q       <= 1'b0;
    end else begin
      pipe_uncorr_q     <= {EG_ET_BINS{limits_valid_q}} & limit_uncorrectable;
      pipe_corrected_q  <= limits_valid_q & (|limit_corrected);
      host_corrected_q  <= read_decode & read_dec_corrected;
      host_uncorr_q     <= read_decode & read_dec_uncorrectable;
      scrub_corrected_q <= scrub_corrected;
      scrub_uncorr_q    <= scrub_uncorrectable;
      writeback_q       <= scrub_writeback;
    end
  end

  always @(posedge clk_i) begin
    pipe_bank_seen_q <= limits_bank_q;
    pipe_bin_seen_q  <= limits_bin_q;
    host_ram_q       <= {read_bank_sel_q, read_et_bin_q};
    host_bin_q       <= read_bin_q;
    scrub_ram_q      <= scrub_ram;
    scrub_bin_q      <= scrub_bin;
  end

  assign limits_uncorr_o = |pipe_uncorr_q;

  // ECC REPORT
  // The pipeline count is summed in groups of four to keep the adders short.
  localparam integer GROUP = 4;
  localparam integer GROUPS = EG_ET_BINS / GROUP;
  localparam integer GROUP_SUM_W = $clog2(GROUP + 1);

  reg [ECC_COUNT_W-1:0] uncorr_count;
  reg [GROUP_SUM_W-1:0] group_sum;
  reg [ET_BIN_W-1:0] pipe_first_bin;
  reg [RAM_SEL_W-1:0] uncorr_ram;
  reg [BIN_ADDR_W-1:0] uncorr_bin;
  integer group;
  integer member;
  integer et_bin_index;

  always @(*) begin
    uncorr_count = {{COUNT_PAD_W{1'b0}}, host_uncorr_q} + {{COUNT_PAD_W{1'b0}}, scrub_uncorr_q};
    for (group = 0; group < GROUPS; group = group + 1) begin
      group_sum = {GROUP_SUM_W{1'b0}};
      for (member = 0; member < GROUP; member = member + 1) begin
        group_sum = group_sum + {{(GROUP_SUM_W - 1) {1'b0}}, pipe_uncorr_q[group*GROUP+member]};
      end
      uncorr_count = uncorr_count + {{(ECC_COUNT_W - GROUP_SUM_W) {1'b0}}, group_sum};
    end
  end

  always @(*) begin
    pipe_first_bin = {ET_BIN_W{1'b0}};
    for (et_bin_index = EG_ET_BINS - 1; et_bin_index >= 0; et_bin_index = et_bin_index - 1) begin
      if (pipe_uncorr_q[et_bin_index]) begin
        pipe_first_bin = et_bin_index[ET_BIN_W-1:0];
      end
    end
  end

  always @(*) begin
    if (|pipe_uncorr_q) begin
      uncorr_ram = {pipe_bank_seen_q, pipe_first_bin};
      uncorr_bin = pipe_bin_seen_q;
    end else if (host_uncorr_q) begin
      uncorr_ram = host_ram_q;
      uncorr_bin = host_bin_q;
    end else begin
      uncorr_ram = scrub_ram_q;
      uncorr_bin = scrub_bin_q;
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ecc_corrected_o    <= 1'b0;
      ecc_writeback_o    <= 1'b0;
      ecc_uncorr_count_o <= {ECC_COUNT_W{1'b0}};
      ecc_uncorr_bank_o  <= 1'b0;
      ecc_uncorr_word_o  <= {ECC_WORD_NUM_W{1'b0}};
    end else begin
      ecc_corrected_o <= pipe_corrected_q | host_corrected_q | scrub_corrected_q;
      ecc_writeback_o <= writeback_q;
      ecc_uncorr_count_o <= uncorr_count;
      ecc_uncorr_bank_o <= uncorr_ram[RAM_SEL_W-1];
      ecc_uncorr_word_o <= {
        {(ECC_WORD_NUM_W - BIN_ADDR_W - ET_BIN_W) {1'b0}}, uncorr_bin, uncorr_ram[ET_BIN_W-1:0]
      };
    end
  end

endmodule
