// Banked jet calibration table with its configuration bus port

module amu_pus_table (
    clk_i,
    rst_ni,
    read_i,
    read_bank_i,
    read_ring_i,
    table_o,
    table_uncorr_o,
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
  localparam integer SEG_W = JCAL_BP_W + JCAL_SLOPE_W + JCAL_OFS_W;
  localparam integer SEG_OFS_LSB = JCAL_BP_W + JCAL_SLOPE_W;
  localparam integer WORD0_W = JCAL_SLOPE_LSB + JCAL_SLOPE_W;  // breakpoint and slope
  localparam integer RING_W = JCAL_SEGMENTS * SEG_W;
  localparam integer CODE_W = ecc_word_w(RING_W);  // stored ring word
  localparam integer RING_ADDR_W = $clog2(NUM_ROWS);
  localparam integer SEG_SEL_W = $clog2(JCAL_SEGMENTS);
  localparam integer RING_LSB = SEG_SEL_W + 1;  // address is ring*16 + seg*2 + word
  localparam integer RING_SEL_W = CFGBUS_ADDR_W - RING_LSB;
  localparam [RING_SEL_W-1:0] RING_END = NUM_ROWS[RING_SEL_W-1:0];
  localparam integer LAST_RING_INT = NUM_ROWS - 1;
  localparam [RING_ADDR_W-1:0] LAST_RING = LAST_RING_INT[RING_ADDR_W-1:0];

  localparam [1:0] ST_CLEAR = 2'd0;  // zeroing both banks after reset
  localparam [1:0] ST_IDLE = 2'd1;  // taking requests
  localparam [1:0] ST_FETCH = 2'd2;  // ring word of a write on the RAM output
  localparam [1:0] ST_MERGE = 2'd3;  // merged word waits for its bank

  input wire clk_i;
  input wire rst_ni;
  input wire read_i;  // pipeline row read
  input wire read_bank_i;
  input wire [RING_ADDR_W-1:0] read_ring_i;
  output wire [RING_W-1:0] table_o;  // decoded ring word, two cycles after read_i
  output wire table_uncorr_o;  // table_o comes from an uncorrectable word
  input wire cfgbus_valid_i;
  output wire cfgbus_ready_o;
  input wire cfgbus_write_i;
  input wire cfgbus_bank_i;
  input wire [CFGBUS_ADDR_W-1:0] cfgbus_addr_i;
  // Word 0 holds 29 field bits and word 1 holds 16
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

  reg [1:0] state_q;

  // REQUEST DECODE
  wire [RING_SEL_W-1:0] req_ring_full = cfgbus_addr_i[CFGBUS_ADDR_W-1:RING_LSB];
  wire req_in_range = req_ring_full < RING_END;
  wire pipe_conflict = read_i & (read_bank_i == cfgbus_bank_i);

  assign cfgbus_ready_o = (state_q == ST_IDLE) & ~pipe_conflict;

  wire accept = cfgbus_valid_i & cfgbus_ready_o;
  wire host_access = accept & req_in_range;

  reg req_bank_q;
  reg [RING_ADDR_W-1:0] req_ring_q;
  reg [SEG_SEL_W-1:0] req_seg_q;
  reg req_word_q;
  reg req_in_range_q;
  reg [WORD0_W-1:0] req_wdata_q;
  reg read_pending_q;  // host read data leaves the RAM this cycle

  always @(posedge clk_i) begin
    if (accept) begin
      req_bank_q     <= cfgbus_bank_i;
      req_ring_q     <= req_ring_full[RING_ADDR_W-1:0];
      req_seg_q      <= cfgbus_addr_i[SEG_SEL_W:1];
      req_word_q     <= cfgbus_addr_i[0];
      req_in_range_q <= req_in_range;
      req_wdata_q    <= cfgbus_wdata_i[WORD0_W-1:0];
    end
  end

  // RAM PORTS
  // The pipeline read always wins. Host requests are refused for its bank,
  // and the write half of a host update waits while the pipeline holds the
  // bank. The corrected word is held, so it is not read again.
  wire merge_blocked = read_i & (read_bank_i == req_bank_q);
  reg [RING_ADDR_W-1:0] clear_ring_q;
  wire clear_write = (state_q == ST_CLEAR) & ~read_i;
  wire [BANKS-1:0] ram_en;
  wire [BANKS-1:0] ram_we;
  wire [BANKS*RING_ADDR_W-1:0] ram_addr;
  wire [BANKS*RING_W-1:0] ram_wdata;
  wire [BANKS*CODE_W-1:0] ram_rdata;
  reg [RING_W-1:0] update_base_q;
  reg [RING_W-1:0] update_word;

  integer seg;

  always @* begin
    update_word = update_base_q;
    for (seg = 0; seg < JCAL_SEGMENTS; seg = seg + 1) begin
      if (req_seg_q == seg[SEG_SEL_W-1:0]) begin
        if (req_word_q) begin
          update_word[seg*SEG_W+SEG_OFS_LSB+:JCAL_OFS_W] = req_wdata_q[JCAL_OFS_LSB+:JCAL_OFS_W];
        end else begin
          update_word[seg*SEG_W+:WORD0_W] = req_wdata_q;
        end
      end
    end
  end

  genvar bank;
  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      wire pipe_read = read_i & (read_bank_i == bank);
      wire own_request = cfgbus_bank_i == bank;
      wire own_update = req_bank_q == bank;
      wire host_read = (state_q == ST_IDLE) & host_access & own_request;
      wire host_write = (state_q == ST_MERGE) & ~merge_blocked & own_update;
      reg ram_write;
      reg [RING_ADDR_W-1:0] ram_ring;
      reg [RING_W-1:0] ram_word;

      always @* begin
        ram_write = 1'b0;
        ram_ring  = req_ring_q;
        ram_word  = update_word;
        if (pipe_read) begin
          ram_ring = read_ring_i;
        end else if (state_q == ST_CLEAR) begin
          ram_write = 1'b1;
          ram_ring  = clear_ring_q;
          ram_word  = {RING_W{1'b0}};
        end else if (state_q == ST_IDLE) begin
          ram_ring = req_ring_full[RING_ADDR_W-1:0];
        end else begin
          ram_write = host_write;
        end
      end

      assign ram_en[bank] = pipe_read | host_read | host_write | clear_write;
      assign ram_we[bank] = ram_write;
      assign ram_addr[bank*RING_ADDR_W+:RING_ADDR_W] = ram_ring;
      assign ram_wdata[bank*RING_W+:RING_W] = ram_word;
    end
  endgenerate

  wire scrub_corrected;
  wire scrub_uncorrectable;
  wire scrub_bank;
  wire [RING_ADDR_W-1:0] scrub_ring;
  wire scrub_writeback;

  amu_ecc_ram_sp #(
      .RAMS  (BANKS),
      .DEPTH (NUM_ROWS),
      .DATA_W(RING_W)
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
      .scrub_ram_o          (scrub_bank),
      .scrub_addr_o         (scrub_ring),
      .writeback_o          (scrub_writeback)
  );

  // CONTROL
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q        <= ST_CLEAR;
      clear_ring_q   <= {RING_ADDR_W{1'b0}};
      clear_done_o   <= 1'b0;
      read_pending_q <= 1'b0;
    end else begin
      read_pending_q <= accept & ~cfgbus_write_i;
      case (state_q)
        ST_CLEAR: begin
          if (clear_write) begin
            clear_ring_q <= clear_ring_q + 1'b1;
            if (clear_ring_q == LAST_RING) begin
              state_q      <= ST_IDLE;
              clear_done_o <= 1'b1;
            end
          end
        end
        ST_IDLE: begin
          if (host_access & cfgbus_write_i) begin
            state_q <= ST_FETCH;
          end
        end
        ST_FETCH: begin
          state_q <= ST_MERGE;
        end
        default: begin
          if (!merge_blocked) begin
            state_q <= ST_IDLE;
          end
        end
      endcase
    end
  end

  // HOST DECODE
  // A read decodes the RAM output into the response register, and a write
  // holds the decoded word, zero when uncorrectable, for its merge.
  wire [RING_W-1:0] host_ring;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CODE_W-1:0] host_fixed_word;
  /* verilator lint_on UNUSEDSIGNAL */
  wire host_dec_corrected;
  wire host_dec_uncorrectable;

  amu_ecc_dec #(
      .DATA_W(RING_W)
  ) u_host_dec (
      .word_i         (ram_rdata[req_bank_q*CODE_W+:CODE_W]),
      .data_o         (host_ring),
      .word_o         (host_fixed_word),
      .corrected_o    (host_dec_corrected),
      .uncorrectable_o(host_dec_uncorrectable)
  );

  wire host_fetch = state_q == ST_FETCH;
  wire host_read_decode = read_pending_q & req_in_range_q;
  wire host_decode = host_read_decode | host_fetch;
  wire host_corrected = host_decode & host_dec_corrected;
  wire host_uncorrectable = host_decode & host_dec_uncorrectable;

  always @(posedge clk_i) begin
    if (host_fetch) begin
      update_base_q <= host_ring;
    end
  end

  // HOST READ DATA
  // An uncorrectable word decodes to zero, so the data need no extra select.
  wire [SEG_W-1:0] read_seg = host_ring[req_seg_q*SEG_W+:SEG_W];
  wire [CFGBUS_DATA_W-1:0] read_field = req_word_q ?
      {{(CFGBUS_DATA_W - JCAL_OFS_W) {1'b0}}, read_seg[SEG_OFS_LSB+:JCAL_OFS_W]} :
      {{(CFGBUS_DATA_W - WORD0_W) {1'b0}}, read_seg[WORD0_W-1:0]};

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfgbus_rvalid_o <= 1'b0;
      cfgbus_rdata_o  <= {CFGBUS_DATA_W{1'b0}};
      cfgbus_rerr_o   <= 1'b0;
    end else begin
      cfgbus_rvalid_o <= read_pending_q;
      cfgbus_rdata_o  <= host_read_decode ? read_field : {CFGBUS_DATA_W{1'b0}};
      cfgbus_rerr_o   <= host_read_decode & host_dec_uncorrectable;
    end
  end

  // PIPELINE READ DATA
  reg read_q;
  reg read_bank_q;
  reg table_valid_q;
  reg table_bank_q;
  reg [RING_ADDR_W-1:0] read_ring_q;
  reg [RING_ADDR_W-1:0] table_ring_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_q        <= 1'b0;
      read_bank_q   <= 1'b0;
      table_valid_q <= 1'b0;
      table_bank_q  <= 1'b0;
    end else begin
      read_q        <= read_i;
      read_bank_q   <= read_bank_i;
      table_valid_q <= read_q;
      table_bank_q  <= read_bank_q;
    end
  end

  always @(posedge clk_i) begin
    read_ring_q  <= read_ring_i;
    table_ring_q <= read_ring_q;
  end

  // PIPELINE DECODE
  // The ring word is corrected on its way into table_q, with its two flags
  // beside it. Behind the register the decode left the breakpoint compares
  // of the slots short of the clock in synthesis of the large build.
  wire [RING_W-1:0] table_ring;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CODE_W-1:0] table_fixed_word;
  /* verilator lint_on UNUSEDSIGNAL */
  wire table_dec_corrected;
  wire table_dec_uncorrectable;

  amu_ecc_dec #(
      .DATA_W(RING_W)
  ) u_table_dec (
      .word_i         (ram_rdata[read_bank_q*CODE_W+:CODE_W]),
      .data_o         (table_ring),
      .word_o         (table_fixed_word),
      .corrected_o    (table_dec_corrected),
      .uncorrectable_o(table_dec_uncorrectable)
  );

  reg [RING_W-1:0] table_q;
  reg table_corrected_q;
  reg table_uncorrectable_q;

  always @(posedge clk_i) begin
    if (read_q) begin
      table_q               <= table_ring;
      table_corrected_q     <= table_dec_corrected;
      table_uncorrectable_q <= table_dec_uncorrectable;
    end
  end

  wire table_corrected = table_valid_q & table_corrected_q;
  wire table_uncorrectable = table_valid_q & table_uncorrectable_q;

  assign table_o = table_q;
  assign table_uncorr_o = table_uncorrectable;

  // ECC REPORT
  // Every reader's result is registered once before it leaves the unit.
  wire [ECC_COUNT_W-1:0] uncorr_count = {{(ECC_COUNT_W - 1) {1'b0}}, table_uncorrectable}
      + {{(ECC_COUNT_W - 1) {1'b0}}, host_uncorrectable}
      + {{(ECC_COUNT_W - 1) {1'b0}}, scrub_uncorrectable};
  reg uncorr_bank;
  reg [RING_ADDR_W-1:0] uncorr_ring;

  always @(*) begin
    if (table_uncorrectable) begin
      uncorr_bank = table_bank_q;
      uncorr_ring = table_ring_q;
    end else if (host_uncorrectable) begin
      uncorr_bank = req_bank_q;
      uncorr_ring = req_ring_q;
    end else begin
      uncorr_bank = scrub_bank;
      uncorr_ring = scrub_ring;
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
      ecc_corrected_o    <= table_corrected | host_corrected | scrub_corrected;
      ecc_writeback_o    <= scrub_writeback;
      ecc_uncorr_count_o <= uncorr_count;
      ecc_uncorr_bank_o  <= uncorr_bank;
      ecc_uncorr_word_o  <= {{(ECC_WORD_NUM_W - RING_ADDR_W) {1'b0}}, uncorr_ring};
    end
  end

endmodule
