// Tower calibration with banked segment tables and tower masks
module amu_cal (
    clk_i,
    rst_ni,
    evt_valid_i,
    evt_bank_i,
    row_valid_i,
    row_first_i,
    row_last_i,
    row_eta_i,
    row_data_i,
    cal_row_valid_o,
    cal_row_first_o,
    cal_row_last_o,
    cal_row_eta_o,
    cal_row_bank_o,
    cal_row_data_o,
    cal_row_satany_o,
    clear_done_o,
    cfgbus_valid_i,
    cfgbus_ready_o,
    cfgbus_write_i,
    cfgbus_bank_i,
    cfgbus_addr_i,
    cfgbus_wdata_i,
    cfgbus_rvalid_o,
    cfgbus_rdata_o,
    cfgbus_rerr_o,
    ecc_scrub_en_i,
    ecc_scrub_period_i,
    ecc_corrected_o,
    ecc_writeback_o,
    ecc_uncorr_count_o,
    ecc_uncorr_bank_o,
    ecc_uncorr_word_o,
    ecc_evt_err_o
);

  `include "amu_defs.vh"
  `include "amu_ecc.vh"

  localparam integer BANKS = 2;
  localparam integer SEG_W = CAL_OFS_LSB + CAL_OFS_W;
  localparam integer SEGS_W = CAL_SEGMENTS * SEG_W;
  localparam integer MASK_LSB = SEGS_W;
  localparam integer WORD_W = SEGS_W + NUM_PHI;  // one ring
  localparam integer RAM_ADDR_W = $clog2(NUM_ROWS);
  localparam integer RAM_DEPTH = 1 << RAM_ADDR_W;
  localparam integer CODE_W = ecc_word_w(WORD_W);  // stored ring word
  localparam integer FIELDS = CAL_SEGMENTS + CAL_MASK_WORDS;
  localparam integer FIELD_W = $clog2(FIELDS);
  localparam integer FIELD_SLOTS = 1 << FIELD_W;
  localparam integer MASK_TOP_W = NUM_PHI - (CAL_MASK_WORDS - 1) * CFGBUS_DATA_W;
  localparam integer PIPE_STAGES = 4;  // input, compare, multiply, add
  localparam integer SIDE_W = ETA_W + 4;  // valid, first, last, eta, bank
  localparam [CFGBUS_ADDR_W-1:0] MASK_BASE = 12'h200;
  localparam integer MASK_WORD_TOP = CAL_MASK_WORDS - 1;
  localparam [FIELD_W-1:0] MASK_FIELD = CAL_SEGMENTS[FIELD_W-1:0];  // first mask word
  localparam [1:0] MASK_WORD_LAST = MASK_WORD_TOP[1:0];
  localparam [ETA_W-1:0] RING_COUNT = NUM_ROWS[ETA_W-1:0];

  input wire clk_i;
  input wire rst_ni;

  input wire evt_valid_i;
  input wire evt_bank_i;

  input wire row_valid_i;
  input wire row_first_i;
  input wire row_last_i;
  input wire [ETA_W-1:0] row_eta_i;
  // Quality bits of the raw towers are not used by the algorithms
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [ROW_RAW_W-1:0] row_data_i;
  /* verilator lint_on UNUSEDSIGNAL */

  output wire cal_row_valid_o;
  output wire cal_row_first_o;
  output wire cal_row_last_o;
  output wire [ETA_W-1:0] cal_row_eta_o;
  output wire cal_row_bank_o;
  output reg [ROW_CAL_W-1:0] cal_row_data_o;
  output reg cal_row_satany_o;
  output wire clear_done_o;

  input wire cfgbus_valid_i;
  output wire cfgbus_ready_o;
  input wire cfgbus_write_i;
  input wire cfgbus_bank_i;
  input wire [CFGBUS_ADDR_W-1:0] cfgbus_addr_i;
  input wire [CFGBUS_DATA_W-1:0] cfgbus_wdata_i;
  output reg cfgbus_rvalid_o;
  output reg [CFGBUS_DATA_W-1:0] cfgbus_rdata_o;
  output reg cfgbus_rerr_o;

  input wire ecc_scrub_en_i;
  input wire [ECC_PERIOD_W-1:0] ecc_scrub_period_i;
  output reg ecc_corrected_o;
  output reg ecc_writeback_o;
  output reg [ECC_COUNT_W-1:0] ecc_uncorr_count_o;
  output reg ecc_uncorr_bank_o;
  output reg [ECC_WORD_NUM_W-1:0] ecc_uncorr_word_o;
  output wire ecc_evt_err_o;

  genvar bank;
  genvar field;
  genvar phi;

  // BANK CLEAR AFTER RESET
  reg clear_done_q;
  reg [RAM_ADDR_W-1:0] clear_addr_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_done_q <= 1'b0;
      clear_addr_q <= {RAM_ADDR_W{1'b0}};
    end else if (!clear_done_q) begin
      clear_addr_q <= clear_addr_q + 1'b1;
      if (&clear_addr_q) begin
        clear_done_q <= 1'b1;
      end
    end
  end

  assign clear_done_o = clear_done_q;

  // PIPELINE READ
  // Ring 0 is read in the cycle of the tagged record and ring eta+1 in the
  // cycle row eta arrives, so the coefficients meet each row at the input.
  reg event_bank_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_bank_q <= 1'b0;
    end else if (evt_valid_i) begin
      event_bank_q <= evt_bank_i;
    end
  end

  wire pipe_read = clear_done_q & (evt_valid_i | (row_valid_i & ~row_last_i));
  wire pipe_bank = evt_valid_i ? evt_bank_i : event_bank_q;
  wire [RAM_ADDR_W-1:0] next_ring = row_eta_i[RAM_ADDR_W-1:0] + 1'b1;
  wire [RAM_ADDR_W-1:0] pipe_addr = evt_valid_i ? {RAM_ADDR_W{1'b0}} : next_ring;
  wire [BANKS-1:0] pipe_ram_en;

  assign pipe_ram_en[0] = pipe_read & ~pipe_bank;
  assign pipe_ram_en[1] = pipe_read & pipe_bank;

  // BUS ADDRESS DECODE
  wire [ETA_W-1:0] seg_ring = cfgbus_addr_i[3+:ETA_W];
  wire [ETA_W-1:0] mask_ring = cfgbus_addr_i[2+:ETA_W];
  wire [1:0] mask_word = cfgbus_addr_i[1:0];
  wire is_seg = cfgbus_addr_i < MASK_BASE;
  wire is_mask = cfgbus_addr_i[CFGBUS_ADDR_W-1:8] == MASK_BASE[CFGBUS_ADDR_W-1:8];
  wire [ETA_W-1:0] bus_ring = is_seg ? seg_ring : mask_ring;
  wire bus_mapped = (is_seg | (is_mask & (mask_word <= MASK_WORD_LAST))) & (bus_ring < RING_COUNT);
  wire [FIELD_W-1:0] bus_field = is_seg ? {1'b0, cfgbus_addr_i[2:0]} :
      MASK_FIELD + {{(FIELD_W - 2) {1'b0}}, mask_word};

  // BUS REQUESTS
  // A field write reads the ring word, registers it corrected and writes the
  // merged word from that register, waiting while the pipeline holds the
  // bank. The held word stays current because only the write itself can
  // change the shadow ring in between.
  reg [BANKS-1:0] bus_ram_en;
  reg bus_ram_we;
  reg [RAM_ADDR_W-1:0] bus_ram_addr;
  reg write_fetch_q;  // ring word on the RAM output, decode and hold
  reg write_merge_q;  // merged word waits for its bank
  reg read_q;  // read word on the RAM output
  reg req_bank_q;
  reg req_mapped_q;
  reg [RAM_ADDR_W-1:0] req_addr_q;
  reg [FIELD_W-1:0] req_field_q;
  // Below 32 columns no field is 32 bits wide, so the top bit goes unread
  /* verilator lint_off UNUSEDSIGNAL */
  reg [CFGBUS_DATA_W-1:0] req_wdata_q;
  /* verilator lint_on UNUSEDSIGNAL */
  wire bus_accept = cfgbus_valid_i & cfgbus_ready_o;
  wire write_busy = write_fetch_q | write_merge_q;
  wire req_bank_free = ~pipe_ram_en[req_bank_q];

  assign cfgbus_ready_o = clear_done_q & ~write_busy & ~pipe_ram_en[cfgbus_bank_i];

  always @(*) begin
    bus_ram_en   = {BANKS{1'b0}};
    bus_ram_we   = write_merge_q;
    bus_ram_addr = req_addr_q;
    if (write_merge_q) begin
      bus_ram_en[req_bank_q] = req_bank_free;
    end else if (!write_fetch_q) begin
      bus_ram_en[cfgbus_bank_i] = bus_accept & bus_mapped;
      bus_ram_addr = bus_ring[RAM_ADDR_W-1:0];
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      write_fetch_q <= 1'b0;
      write_merge_q <= 1'b0;
      read_q        <= 1'b0;
    end else begin
      read_q        <= bus_accept & ~cfgbus_write_i;
      write_fetch_q <= bus_accept & cfgbus_write_i & bus_mapped;
      if (write_fetch_q) begin
        write_merge_q <= 1'b1;
      end else if (req_bank_free) begin
        write_merge_q <= 1'b0;
      end
    end
  end

  always @(posedge clk_i) begin
    if (bus_accept) begin
      req_bank_q   <= cfgbus_bank_i;
      req_mapped_q <= bus_mapped;
      req_addr_q   <= bus_ring[RAM_ADDR_W-1:0];
      req_field_q  <= bus_field;
      req_wdata_q  <= cfgbus_wdata_i;
    end
  end

  // RING RAMS, ONE PER BANK
  // The sweep owns both RAMs until it ends, then the pipeline has priority
  // over the bus, whose requests were already held off for its bank.
  wire [BANKS-1:0] ram_en;
  wire [BANKS-1:0] ram_we;
  wire [BANKS*RAM_ADDR_W-1:0] ram_addr;
  wire [BANKS*WORD_W-1:0] ram_wdata;
  wire [BANKS*CODE_W-1:0] ram_rdata;
  wire [WORD_W-1:0] merged_word;
  wire scrub_corrected;
  wire scrub_uncorrectable;
  wire scrub_bank;
  wire [RAM_ADDR_W-1:0] scrub_ring;
  wire scrub_writeback;

  generate
    for (bank = 0; bank < BANKS; bank = bank + 1) begin : g_bank
      assign ram_en[bank] = ~clear_done_q | pipe_ram_en[bank] | bus_ram_en[bank];
      assign ram_we[bank] = ~clear_done_q | (~pipe_ram_en[bank] & bus_ram_we);
      assign ram_addr[bank*RAM_ADDR_W+:RAM_ADDR_W] = ~clear_done_q ? clear_addr_q :
          pipe_ram_en[bank] ? pipe_addr : bus_ram_addr;
      assign ram_wdata[bank*WORD_W+:WORD_W] = clear_done_q ? merged_word : {WORD_W{1'b0}};
    end
  endgenerate

  amu_ecc_ram_sp #(
      .RAMS  (BANKS),
      .DEPTH (RAM_DEPTH),
      .DATA_W(WORD_W)
  ) u_ecc (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .en_i                 (ram_en),
      .we_i                 (ram_we),
      .addr_i               (ram_addr),
      .wdata_i              (ram_wdata),
      .rdata_o              (ram_rdata),
      .scrub_start_i        (clear_done_q),
      .scrub_en_i           (ecc_scrub_en_i),
      .scrub_period_i       (ecc_scrub_period_i),
      .scrub_corrected_o    (scrub_corrected),
      .scrub_uncorrectable_o(scrub_uncorrectable),
      .scrub_ram_o          (scrub_bank),
      .scrub_addr_o         (scrub_ring),
      .writeback_o          (scrub_writeback)
  );

  // BUS DECODE
  // Reads decode the RAM output into the response register. A field write
  // holds the decoded word, which is zero when uncorrectable.
  wire [WORD_W-1:0] bus_word;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CODE_W-1:0] bus_fixed_word;
  /* verilator lint_on UNUSEDSIGNAL */
  wire bus_dec_corrected;
  wire bus_dec_uncorrectable;
  reg [WORD_W-1:0] merge_base_q;

  amu_ecc_dec #(
      .DATA_W(WORD_W)
  ) u_bus_dec (
      .word_i         (ram_rdata[req_bank_q*CODE_W+:CODE_W]),
      .data_o         (bus_word),
      .word_o         (bus_fixed_word),
      .corrected_o    (bus_dec_corrected),
      .uncorrectable_o(bus_dec_uncorrectable)
  );

  wire bus_read_decode = read_q & req_mapped_q;
  wire bus_decode = bus_read_decode | write_fetch_q;
  wire bus_corrected = bus_decode & bus_dec_corrected;
  wire bus_uncorrectable = bus_decode & bus_dec_uncorrectable;

  always @(posedge clk_i) begin
    if (write_fetch_q) begin
      merge_base_q <= bus_word;
    end
  end

  // BUS FIELDS
  // Each 32-bit field of the ring word is read out with reserved bits zero
  // and merged back from the write data.
  wire [FIELD_SLOTS*CFGBUS_DATA_W-1:0] bus_fields;

  generate
    for (field = 0; field < FIELDS; field = field + 1) begin : g_field
      localparam [FIELD_W-1:0] FIELD_ID = field;
      localparam integer MASK_INDEX = field - CAL_SEGMENTS;
      localparam integer LSB = (field < CAL_SEGMENTS) ? field * SEG_W :
          MASK_LSB + MASK_INDEX * CFGBUS_DATA_W;
      localparam integer WIDTH = (field < CAL_SEGMENTS) ? SEG_W :
          (field < FIELDS - 1) ? CFGBUS_DATA_W : MASK_TOP_W;
      wire hit = req_field_q == FIELD_ID;

      if (WIDTH < CFGBUS_DATA_W) begin : g_reserved
        assign bus_fields[field*CFGBUS_DATA_W+WIDTH+:CFGBUS_DATA_W-WIDTH] =
            {(CFGBUS_DATA_W - WIDTH) {1'b0}};
      end
      assign bus_fields[field*CFGBUS_DATA_W+:WIDTH] = bus_word[LSB+:WIDTH];
      assign merged_word[LSB+:WIDTH] = hit ? req_wdata_q[WIDTH-1:0] : merge_base_q[LSB+:WIDTH];
    end
  endgenerate

  assign bus_fields[FIELD_SLOTS*CFGBUS_DATA_W-1:FIELDS*CFGBUS_DATA_W] =
      {((FIELD_SLOTS - FIELDS) * CFGBUS_DATA_W) {1'b0}};

  // BUS READ RETURN
  // An uncorrectable word decodes to zero, so the data need no extra select.
  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cfgbus_rvalid_o <= 1'b0;
      cfgbus_rdata_o  <= {CFGBUS_DATA_W{1'b0}};
      cfgbus_rerr_o   <= 1'b0;
    end else begin
      cfgbus_rvalid_o <= read_q;
      cfgbus_rerr_o   <= bus_read_decode & bus_dec_uncorrectable;
      if (bus_read_decode) begin
        cfgbus_rdata_o <= bus_fields[req_field_q*CFGBUS_DATA_W+:CFGBUS_DATA_W];
      end else begin
        cfgbus_rdata_o <= {CFGBUS_DATA_W{1'b0}};
      end
    end
  end

  // ROW SIDEBAND
  reg [PIPE_STAGES*SIDE_W-1:0] side_q;
  wire [SIDE_W-1:0] side_in = {
    row_valid_i, row_valid_i & row_first_i, row_valid_i & row_last_i, row_eta_i, event_bank_q
  };
  wire [SIDE_W-1:0] side_out = side_q[(PIPE_STAGES-1)*SIDE_W+:SIDE_W];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      side_q <= {(PIPE_STAGES * SIDE_W) {1'b0}};
    end else begin
      side_q <= {side_q[(PIPE_STAGES-1)*SIDE_W-1:0], side_in};
    end
  end

  assign cal_row_valid_o = side_out[SIDE_W-1];
  assign cal_row_first_o = side_out[SIDE_W-2];
  assign cal_row_last_o  = side_out[SIDE_W-3];
  assign cal_row_eta_o   = side_out[1+:ETA_W];
  assign cal_row_bank_o  = side_out[0];

  // INPUT STAGE
  // The ring word is taken straight off the RAM, and only rows are
  // captured, so the datapath holds still between events.
  reg [NUM_PHI*TWR_ET_W-1:0] in_et_q;
  reg [NUM_PHI*TWR_HAD_W-1:0] in_had_q;
  reg [NUM_PHI-1:0] in_fg_q;
  reg [CODE_W-1:0] in_word_q;

  always @(posedge clk_i) begin
    if (row_valid_i) begin
      in_word_q <= ram_rdata[event_bank_q*CODE_W+:CODE_W];
    end
  end

  // RING DECODE
  // The towers take the corrected data without the zeroing of an
  // uncorrectable word, because every tower of such a ring is masked and a
  // masked tower ignores its segments. This keeps the zero select off the
  // compare path.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [WORD_W-1:0] ring_data;
  wire [CODE_W-1:0] ring_fixed_word;
  /* verilator lint_on UNUSEDSIGNAL */
  wire ring_dec_corrected;
  wire ring_dec_uncorrectable;

  amu_ecc_dec #(
      .DATA_W(WORD_W)
  ) u_ring_dec (
      .word_i         (in_word_q),
      .data_o         (ring_data),
      .word_o         (ring_fixed_word),
      .corrected_o    (ring_dec_corrected),
      .uncorrectable_o(ring_dec_uncorrectable)
  );

  wire [WORD_W-1:0] ring_word = ring_fixed_word[WORD_W-1:0];

  // TOWERS
  wire [ROW_CAL_W-1:0] tower_ctw;
  wire [NUM_PHI-1:0] tower_sat;

  generate
    for (phi = 0; phi < NUM_PHI; phi = phi + 1) begin : g_tower
      always @(posedge clk_i) begin
        if (row_valid_i) begin
          in_et_q[phi*TWR_ET_W+:TWR_ET_W] <= row_data_i[phi*TWR_W+TWR_ET_LSB+:TWR_ET_W];
          in_had_q[phi*TWR_HAD_W+:TWR_HAD_W] <= row_data_i[phi*TWR_W+TWR_HAD_LSB+:TWR_HAD_W];
          in_fg_q[phi] <= row_data_i[phi*TWR_W+TWR_FG_BIT];
        end
      end

      amu_cal_tower u_tower (
          .clk_i     (clk_i),
          .raw_et_i  (in_et_q[phi*TWR_ET_W+:TWR_ET_W]),
          .raw_had_i (in_had_q[phi*TWR_HAD_W+:TWR_HAD_W]),
          .raw_fg_i  (in_fg_q[phi]),
          .masked_i  (ring_word[MASK_LSB+phi] | ring_dec_uncorrectable),
          .segments_i(ring_word[SEGS_W-1:0]),
          .ctw_o     (tower_ctw[phi*CTW_W+:CTW_W])
      );

      assign tower_sat[phi] = tower_ctw[phi*CTW_W+CTW_SAT_BIT];
    end
  endgenerate

  // OUTPUT STAGE
  wire add_valid = side_q[(PIPE_STAGES-2)*SIDE_W+SIDE_W-1];

  always @(posedge clk_i) begin
    cal_row_data_o <= tower_ctw;
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cal_row_satany_o <= 1'b0;
    end else begin
      cal_row_satany_o <= add_valid & (|tower_sat);
    end
  end

  // EVENT ERROR FLAG
  // The flag gathers the ring decodes of an event's rows in the compare
  // stage and travels with the sideband to the last row out.
  wire [SIDE_W-1:0] side_compare = side_q[SIDE_W-1:0];
  wire ring_valid = side_compare[SIDE_W-1];
  wire ring_corrected = ring_valid & ring_dec_corrected;
  wire ring_uncorrectable = ring_valid & ring_dec_uncorrectable;
  reg [PIPE_STAGES-2:0] event_err_q;  // stage s + 1 of the sideband

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      event_err_q <= {(PIPE_STAGES - 1) {1'b0}};
    end else begin
      event_err_q[PIPE_STAGES-2:1] <= event_err_q[PIPE_STAGES-3:0];
      if (ring_valid) begin
        event_err_q[0] <= (event_err_q[0] & ~side_compare[SIDE_W-2]) | ring_dec_uncorrectable;
      end
    end
  end

  assign ecc_evt_err_o = cal_row_last_o & event_err_q[PIPE_STAGES-2];

  // ECC REPORT
  // Every reader's result is registered once before it leaves the unit.
  wire [ECC_COUNT_W-1:0] uncorr_count = {{(ECC_COUNT_W - 1) {1'b0}}, ring_uncorrectable}
      + {{(ECC_COUNT_W - 1) {1'b0}}, bus_uncorrectable}
      + {{(ECC_COUNT_W - 1) {1'b0}}, scrub_uncorrectable};
  reg uncorr_bank;
  reg [RAM_ADDR_W-1:0] uncorr_ring;

  always @(*) begin
    if (ring_uncorrectable) begin
      uncorr_bank = side_compare[0];
      uncorr_ring = side_compare[1+:RAM_ADDR_W];
    end else if (bus_uncorrectable) begin
      uncorr_bank = req_bank_q;
      uncorr_ring = req_addr_q;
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
      ecc_corrected_o    <= ring_corrected | bus_corrected | scrub_corrected;
      ecc_writeback_o    <= scrub_writeback;
      ecc_uncorr_count_o <= uncorr_count;
      ecc_uncorr_bank_o  <= uncorr_bank;
      ecc_uncorr_word_o  <= {{(ECC_WORD_NUM_W - RAM_ADDR_W) {1'b0}}, uncorr_ring};
    end
  end

endmodule
