// Configuration block registers, banked scalar parameters and event counters.
module amu_cfg_regs (
    clk_i,
    rst_ni,
    csr_we_i,
    scalar_we_i,
    wr_index_i,
    wr_bank_i,
    wr_data_i,
    rd_kind_i,
    rd_index_i,
    rd_bank_i,
    rd_data_o,
    chk_index_i,
    chk_bank_i,
    chk_data_o,
    sweep_done_i,
    running_i,
    active_bank_i,
    shadow_locked_i,
    commit_state_i,
    commit_outcome_i,
    commit_event_i,
    computed_crc_i,
    inflight_i,
    count_inc_i,
    ecc_writeback_i,
    ecc_uncorr_count_i,
    ecc_ctrl_word_i,
    ecc_status_word_i,
    ecc_error_addr_word_i,
    cnt_snapshot_i,
    cnt_snapshot_o,
    bank_crc_o,
    cfg_config_id_o,
    cfg_pus_mode_o,
    cfg_jet_seed_thr_o,
    cfg_eg_seed_thr_o,
    cfg_eg_cluster_thr_o,
    cfg_eg_had_max_o,
    cfg_sum_eta_o,
    cfg_ht_eta_o,
    cfg_ht_thr_o,
    cfg_tau_seed_thr_o,
    cfg_tau_thr_o,
    cfg_tau_had_min_o,
    cfg_lrj_seed_thr_o,
    cfg_lrj_thr_o
);

  `include "amu_defs.vh"

  localparam integer DATA_W = 32;
  localparam integer KIND_W = 2;
  localparam integer INDEX_W = 7;
  localparam integer SCALAR_INDEX_W = 4;
  localparam integer STATE_W = 2;
  localparam integer OUTCOME_W = 4;
  localparam integer INFLIGHT_W = 4;
  localparam integer COUNTERS = 14;  // counters that count one at a time
  localparam integer ECC_COUNTER_FIRST = COUNTERS;  // ECC_CORRECTED(g), ECC_UNCORRECTABLE(g)
  localparam integer ALL_COUNTERS = COUNTERS + 2 * ECC_GROUPS;
  localparam integer COUNTER_SEL_W = 5;
  localparam integer PAGE_W = 3;

  localparam [KIND_W-1:0] KIND_SCALAR = 2'd1;

  // CSR WORD INDICES
  localparam [INDEX_W-1:0] CSR_ID = 7'h00;
  localparam [INDEX_W-1:0] CSR_BUILD = 7'h01;
  localparam [INDEX_W-1:0] CSR_STATUS = 7'h02;
  localparam [INDEX_W-1:0] CSR_COMMIT_STATUS = 7'h03;
  localparam [INDEX_W-1:0] CSR_COMMIT = 7'h04;
  localparam [INDEX_W-1:0] CSR_BANK_CRC = 7'h05;
  localparam [INDEX_W-1:0] CSR_COMPUTED_CRC = 7'h06;
  localparam [INDEX_W-1:0] CSR_INFLIGHT = 7'h07;
  localparam [INDEX_W-1:0] CSR_SNAPSHOT = 7'h08;
  localparam [INDEX_W-1:0] CSR_ECC_CTRL = 7'h09;
  localparam [INDEX_W-1:0] CSR_ECC_STATUS = 7'h0A;
  localparam [INDEX_W-1:0] CSR_ECC_ERROR_ADDR = 7'h0B;

  // Live counters sit at words 0x10 to 0x25 and snapshots at 0x30 to 0x45,
  // so bits 6:4 of the word name the range.
  localparam [PAGE_W-1:0] CSR_PAGE_LIVE_LOW = 3'd1;
  localparam [PAGE_W-1:0] CSR_PAGE_LIVE_HIGH = 3'd2;
  localparam [PAGE_W-1:0] CSR_PAGE_SNAP_LOW = 3'd3;
  localparam [PAGE_W-1:0] CSR_PAGE_SNAP_HIGH = 3'd4;

  localparam [DATA_W-1:0] ID_VALUE = 32'h414D_5543;
  localparam [7:0] BUILD_ROWS = NUM_ROWS[7:0];
  localparam [7:0] BUILD_SLOT = SLOT_CYCLES[7:0];
  localparam [7:0] BUILD_TOP_N = TOP_N[7:0];

  // SCALAR FIELDS
  localparam [SCALAR_INDEX_W-1:0] SC_CONFIG_ID = 4'd0;
  localparam [SCALAR_INDEX_W-1:0] SC_PUS_MODE = 4'd1;
  localparam [SCALAR_INDEX_W-1:0] SC_JET_SEED_THR = 4'd2;
  localparam [SCALAR_INDEX_W-1:0] SC_EG_SEED_THR = 4'd3;
  localparam [SCALAR_INDEX_W-1:0] SC_EG_CLUSTER_THR = 4'd4;
  localparam [SCALAR_INDEX_W-1:0] SC_EG_HAD_MAX = 4'd5;
  localparam [SCALAR_INDEX_W-1:0] SC_SUM_ETA = 4'd6;
  localparam [SCALAR_INDEX_W-1:0] SC_HT_ETA = 4'd7;
  localparam [SCALAR_INDEX_W-1:0] SC_HT_THR = 4'd8;
  localparam [SCALAR_INDEX_W-1:0] SC_TAU_SEED_THR = 4'd9;
  localparam [SCALAR_INDEX_W-1:0] SC_TAU_THR = 4'd10;
  localparam [SCALAR_INDEX_W-1:0] SC_TAU_HAD_MIN = 4'd11;
  localparam [SCALAR_INDEX_W-1:0] SC_LRJ_SEED_THR = 4'd12;
  localparam [SCALAR_INDEX_W-1:0] SC_LRJ_THR = 4'd13;
  localparam integer ETA_RANGE_W = 2 * ETA_W;  // last ring, first ring
  localparam integer HT_THR_W = 16;
  localparam integer ETA_LAST_LSB = 8;

  input wire clk_i;
  input wire rst_ni;
  input wire csr_we_i;
  input wire scalar_we_i;
  input wire [INDEX_W-1:0] wr_index_i;
  input wire wr_bank_i;
  input wire [DATA_W-1:0] wr_data_i;
  input wire [KIND_W-1:0] rd_kind_i;
  input wire [INDEX_W-1:0] rd_index_i;
  input wire rd_bank_i;
  output reg [DATA_W-1:0] rd_data_o;
  input wire [SCALAR_INDEX_W-1:0] chk_index_i;
  input wire chk_bank_i;
  output wire [DATA_W-1:0] chk_data_o;
  input wire sweep_done_i;
  input wire running_i;
  input wire active_bank_i;
  input wire shadow_locked_i;
  input wire [STATE_W-1:0] commit_state_i;
  input wire [OUTCOME_W-1:0] commit_outcome_i;
  input wire [EVT_NUM_W-1:0] commit_event_i;
  input wire [DATA_W-1:0] computed_crc_i;
  input wire [2*INFLIGHT_W-1:0] inflight_i;
  input wire [COUNTERS-1:0] count_inc_i;
  input wire [ECC_GROUPS-1:0] ecc_writeback_i;
  input wire [ECC_GROUPS*ECC_COUNT_W-1:0] ecc_uncorr_count_i;
  input wire [DATA_W-1:0] ecc_ctrl_word_i;
  input wire [DATA_W-1:0] ecc_status_word_i;
  input wire [DATA_W-1:0] ecc_error_addr_word_i;
  input wire cnt_snapshot_i;
  output wire cnt_snapshot_o;
  output wire [DATA_W-1:0] bank_crc_o;
  output wire [2*CFG_ID_W-1:0] cfg_config_id_o;
  output wire [1:0] cfg_pus_mode_o;
  output wire [2*JET_SEED_THR_W-1:0] cfg_jet_seed_thr_o;
  output wire [2*EG_SEED_THR_W-1:0] cfg_eg_seed_thr_o;
  output wire [2*EG_CLUSTER_THR_W-1:0] cfg_eg_cluster_thr_o;
  output wire [2*EG_HAD_MAX_W-1:0] cfg_eg_had_max_o;
  output wire [2*ETA_RANGE_W-1:0] cfg_sum_eta_o;
  output wire [2*ETA_RANGE_W-1:0] cfg_ht_eta_o;
  output wire [2*HT_THR_W-1:0] cfg_ht_thr_o;
  output wire [2*TAU_SEED_THR_W-1:0] cfg_tau_seed_thr_o;
  output wire [2*TAU_THR_W-1:0] cfg_tau_thr_o;
  output wire [2*TAU_HAD_MIN_W-1:0] cfg_tau_had_min_o;
  output wire [2*LRJ_SEED_THR_W-1:0] cfg_lrj_seed_thr_o;
  output wire [2*LRJ_THR_W-1:0] cfg_lrj_thr_o;

  // BANKED SCALARS
  reg [CFG_ID_W-1:0] config_id_q[0:1];
  reg pus_mode_q[0:1];
  reg [JET_SEED_THR_W-1:0] jet_seed_thr_q[0:1];
  reg [EG_SEED_THR_W-1:0] eg_seed_thr_q[0:1];
  reg [EG_CLUSTER_THR_W-1:0] eg_cluster_thr_q[0:1];
  reg [EG_HAD_MAX_W-1:0] eg_had_max_q[0:1];
  reg [ETA_RANGE_W-1:0] sum_eta_q[0:1];
  reg [ETA_RANGE_W-1:0] ht_eta_q[0:1];
  reg [HT_THR_W-1:0] ht_thr_q[0:1];
  reg [TAU_SEED_THR_W-1:0] tau_seed_thr_q[0:1];
  reg [TAU_THR_W-1:0] tau_thr_q[0:1];
  reg [TAU_HAD_MIN_W-1:0] tau_had_min_q[0:1];
  reg [LRJ_SEED_THR_W-1:0] lrj_seed_thr_q[0:1];
  reg [LRJ_THR_W-1:0] lrj_thr_q[0:1];

  wire [ETA_RANGE_W-1:0] wr_eta_range = {wr_data_i[ETA_LAST_LSB+:ETA_W], wr_data_i[ETA_W-1:0]};
  wire [SCALAR_INDEX_W-1:0] wr_scalar = wr_index_i[SCALAR_INDEX_W-1:0];
  integer bank;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (bank = 0; bank < 2; bank = bank + 1) begin
        config_id_q[bank]      <= {CFG_ID_W{1'b0}};
        pus_mode_q[bank]       <= 1'b0;
        jet_seed_thr_q[bank]   <= {JET_SEED_THR_W{1'b0}};
        eg_seed_thr_q[bank]    <= {EG_SEED_THR_W{1'b0}};
        eg_cluster_thr_q[bank] <= {EG_CLUSTER_THR_W{1'b0}};
        eg_had_max_q[bank]     <= {EG_HAD_MAX_W{1'b0}};
        sum_eta_q[bank]        <= {ETA_RANGE_W{1'b0}};
        ht_eta_q[bank]         <= {ETA_RANGE_W{1'b0}};
        ht_thr_q[bank]         <= {HT_THR_W{1'b0}};
        tau_seed_thr_q[bank]   <= {TAU_SEED_THR_W{1'b0}};
        tau_thr_q[bank]        <= {TAU_THR_W{1'b0}};
        tau_had_min_q[bank]    <= {TAU_HAD_MIN_W{1'b0}};
        lrj_seed_thr_q[bank]   <= {LRJ_SEED_THR_W{1'b0}};
        lrj_thr_q[bank]        <= {LRJ_THR_W{1'b0}};
      end
    end else if (scalar_we_i) begin
      case (wr_scalar)
        SC_CONFIG_ID: config_id_q[wr_bank_i] <= wr_data_i[CFG_ID_W-1:0];
        SC_PUS_MODE: pus_mode_q[wr_bank_i] <= wr_data_i[0];
        SC_JET_SEED_THR: jet_seed_thr_q[wr_bank_i] <= wr_data_i[JET_SEED_THR_W-1:0];
        SC_EG_SEED_THR: eg_seed_thr_q[wr_bank_i] <= wr_data_i[EG_SEED_THR_W-1:0];
        SC_EG_CLUSTER_THR: eg_cluster_thr_q[wr_bank_i] <= wr_data_i[EG_CLUSTER_THR_W-1:0];
        SC_EG_HAD_MAX: eg_had_max_q[wr_bank_i] <= wr_data_i[EG_HAD_MAX_W-1:0];
        SC_SUM_ETA: sum_eta_q[wr_bank_i] <= wr_eta_range;
        SC_HT_ETA: ht_eta_q[wr_bank_i] <= wr_eta_range;
        SC_HT_THR: ht_thr_q[wr_bank_i] <= wr_data_i[HT_THR_W-1:0];
        SC_TAU_SEED_THR: tau_seed_thr_q[wr_bank_i] <= wr_data_i[TAU_SEED_THR_W-1:0];
        SC_TAU_THR: tau_thr_q[wr_bank_i] <= wr_data_i[TAU_THR_W-1:0];
        SC_TAU_HAD_MIN: tau_had_min_q[wr_bank_i] <= wr_data_i[TAU_HAD_MIN_W-1:0];
        SC_LRJ_SEED_THR: lrj_seed_thr_q[wr_bank_i] <= wr_data_i[LRJ_SEED_THR_W-1:0];
        SC_LRJ_THR: lrj_thr_q[wr_bank_i] <= wr_data_i[LRJ_THR_W-1:0];
        default: ;
      endcase
    end
  end

  // SCALAR WORDS
  // Both banks as read, reserved bits zero, for the host and the check
  reg [DATA_W-1:0] scalar_word[0:1][0:CFG_SCALAR_WORDS-1];

  always @(*) begin
    for (bank = 0; bank < 2; bank = bank + 1) begin
      scalar_word[bank][SC_CONFIG_ID] = {{(DATA_W - CFG_ID_W) {1'b0}}, config_id_q[bank]};
      scalar_word[bank][SC_PUS_MODE] = {{(DATA_W - 1) {1'b0}}, pus_mode_q[bank]};
      scalar_word[bank][SC_JET_SEED_THR] = {
        {(DATA_W - JET_SEED_THR_W) {1'b0}}, jet_seed_thr_q[bank]
      };
      scalar_word[bank][SC_EG_SEED_THR] = {{(DATA_W - EG_SEED_THR_W) {1'b0}}, eg_seed_thr_q[bank]};
      scalar_word[bank][SC_EG_CLUSTER_THR] = {
        {(DATA_W - EG_CLUSTER_THR_W) {1'b0}}, eg_cluster_thr_q[bank]
      };
      scalar_word[bank][SC_EG_HAD_MAX] = {{(DATA_W - EG_HAD_MAX_W) {1'b0}}, eg_had_max_q[bank]};
      scalar_word[bank][SC_SUM_ETA] = {
        {(DATA_W - ETA_LAST_LSB - ETA_W) {1'b0}},
        sum_eta_q[bank][ETA_RANGE_W-1:ETA_W],
        {(ETA_LAST_LSB - ETA_W) {1'b0}},
        sum_eta_q[bank][ETA_W-1:0]
      };
      scalar_word[bank][SC_HT_ETA] = {
        {(DATA_W - ETA_LAST_LSB - ETA_W) {1'b0}},
        ht_eta_q[bank][ETA_RANGE_W-1:ETA_W],
        {(ETA_LAST_LSB - ETA_W) {1'b0}},
        ht_eta_q[bank][ETA_W-1:0]
      };
      scalar_word[bank][SC_HT_THR] = {{(DATA_W - HT_THR_W) {1'b0}}, ht_thr_q[bank]};
      scalar_word[bank][SC_TAU_SEED_THR] = {
        {(DATA_W - TAU_SEED_THR_W) {1'b0}}, tau_seed_thr_q[bank]
      };
      scalar_word[bank][SC_TAU_THR] = {{(DATA_W - TAU_THR_W) {1'b0}}, tau_thr_q[bank]};
      scalar_word[bank][SC_TAU_HAD_MIN] = {{(DATA_W - TAU_HAD_MIN_W) {1'b0}}, tau_had_min_q[bank]};
      scalar_word[bank][SC_LRJ_SEED_THR] = {
        {(DATA_W - LRJ_SEED_THR_W) {1'b0}}, lrj_seed_thr_q[bank]
      };
      scalar_word[bank][SC_LRJ_THR] = {{(DATA_W - LRJ_THR_W) {1'b0}}, lrj_thr_q[bank]};
    end
  end

  // Indices past the last scalar read as zero
  function [DATA_W-1:0] pick_scalar;
    input [CFG_SCALAR_WORDS*DATA_W-1:0] words;
    input [SCALAR_INDEX_W-1:0] index;
    integer word;
    begin
      pick_scalar = {DATA_W{1'b0}};
      for (word = 0; word < CFG_SCALAR_WORDS; word = word + 1) begin
        if (index == word[SCALAR_INDEX_W-1:0]) begin
          pick_scalar = words[word*DATA_W+:DATA_W];
        end
      end
    end
  endfunction

  reg [CFG_SCALAR_WORDS*DATA_W-1:0] chk_bank_words;
  reg [CFG_SCALAR_WORDS*DATA_W-1:0] rd_bank_words;
  integer scalar;

  always @(*) begin
    for (scalar = 0; scalar < CFG_SCALAR_WORDS; scalar = scalar + 1) begin
      chk_bank_words[scalar*DATA_W+:DATA_W] = scalar_word[chk_bank_i][scalar];
      rd_bank_words[scalar*DATA_W+:DATA_W]  = scalar_word[rd_bank_i][scalar];
    end
  end

  assign chk_data_o = pick_scalar(chk_bank_words, chk_index_i);

  assign cfg_config_id_o = {config_id_q[1], config_id_q[0]};
  assign cfg_pus_mode_o = {pus_mode_q[1], pus_mode_q[0]};
  assign cfg_jet_seed_thr_o = {jet_seed_thr_q[1], jet_seed_thr_q[0]};
  assign cfg_eg_seed_thr_o = {eg_seed_thr_q[1], eg_seed_thr_q[0]};
  assign cfg_eg_cluster_thr_o = {eg_cluster_thr_q[1], eg_cluster_thr_q[0]};
  assign cfg_eg_had_max_o = {eg_had_max_q[1], eg_had_max_q[0]};
  assign cfg_sum_eta_o = {sum_eta_q[1], sum_eta_q[0]};
  assign cfg_ht_eta_o = {ht_eta_q[1], ht_eta_q[0]};
  assign cfg_ht_thr_o = {ht_thr_q[1], ht_thr_q[0]};
  assign cfg_tau_seed_thr_o = {tau_seed_thr_q[1], tau_seed_thr_q[0]};
  assign cfg_tau_thr_o = {tau_thr_q[1], tau_thr_q[0]};
  assign cfg_tau_had_min_o = {tau_had_min_q[1], tau_had_min_q[0]};
  assign cfg_lrj_seed_thr_o = {lrj_seed_thr_q[1], lrj_seed_thr_q[0]};
  assign cfg_lrj_thr_o = {lrj_thr_q[1], lrj_thr_q[0]};

  // BANK CRC AND SNAPSHOT REQUEST
  reg  [DATA_W-1:0] bank_crc_q;
  reg               snapshot_q;
  wire              csr_write_crc = csr_we_i & (wr_index_i == CSR_BANK_CRC);
  wire              csr_snapshot = csr_we_i & (wr_index_i == CSR_SNAPSHOT) & wr_data_i[0];

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      bank_crc_q <= {DATA_W{1'b0}};
      snapshot_q <= 1'b0;
    end else begin
      if (csr_write_crc) begin
        bank_crc_q <= wr_data_i;
      end
      snapshot_q <= csr_snapshot | cnt_snapshot_i;
    end
  end

  assign bank_crc_o     = bank_crc_q;
  assign cnt_snapshot_o = snapshot_q;

  // COUNTERS
  // Increments are registered once, so a counter reads one cycle behind its
  // source. The ECC counts come registered from amu_cfg_ecc. The snapshot
  // copies every counter in the cycle of the pulse.
  reg     [   COUNTERS-1:0] count_inc_q;
  reg     [ECC_COUNT_W-1:0] count_add   [0:ALL_COUNTERS-1];
  reg     [     DATA_W-1:0] count_q     [0:ALL_COUNTERS-1];
  reg     [     DATA_W-1:0] snap_q      [0:ALL_COUNTERS-1];
  reg     [       DATA_W:0] count_sum   [0:ALL_COUNTERS-1];
  integer                   counter;
  integer                   group;

  always @(*) begin
    for (counter = 0; counter < COUNTERS; counter = counter + 1) begin
      count_add[counter] = {{(ECC_COUNT_W - 1) {1'b0}}, count_inc_q[counter]};
    end
    for (group = 0; group < ECC_GROUPS; group = group + 1) begin
      count_add[ECC_COUNTER_FIRST+2*group]   = {{(ECC_COUNT_W - 1) {1'b0}}, ecc_writeback_i[group]};
      count_add[ECC_COUNTER_FIRST+2*group+1] = ecc_uncorr_count_i[group*ECC_COUNT_W+:ECC_COUNT_W];
    end
    for (counter = 0; counter < ALL_COUNTERS; counter = counter + 1) begin
      count_sum[counter] = {1'b0, count_q[counter]}
          + {{(DATA_W + 1 - ECC_COUNT_W) {1'b0}}, count_add[counter]};
    end
  end

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_inc_q <= {COUNTERS{1'b0}};
      for (counter = 0; counter < ALL_COUNTERS; counter = counter + 1) begin
        count_q[counter] <= {DATA_W{1'b0}};
        snap_q[counter]  <= {DATA_W{1'b0}};
      end
    end else begin
      count_inc_q <= count_inc_i;
      for (counter = 0; counter < ALL_COUNTERS; counter = counter + 1) begin
        if (count_sum[counter][DATA_W]) begin
          count_q[counter] <= {DATA_W{1'b1}};
        end else begin
          count_q[counter] <= count_sum[counter][DATA_W-1:0];
        end
        if (snapshot_q) begin
          snap_q[counter] <= count_q[counter];
        end
      end
    end
  end

  // HOST READ MUX
  wire [PAGE_W-1:0] rd_page = rd_index_i[INDEX_W-1:INDEX_W-PAGE_W];
  wire [COUNTER_SEL_W-1:0] rd_counter = {~rd_index_i[4], rd_index_i[3:0]};
  wire rd_live = (rd_page == CSR_PAGE_LIVE_LOW) | (rd_page == CSR_PAGE_LIVE_HIGH);
  wire rd_snap = (rd_page == CSR_PAGE_SNAP_LOW) | (rd_page == CSR_PAGE_SNAP_HIGH);
  wire [DATA_W-1:0] status_word = {
    {(DATA_W - 6) {1'b0}}, commit_state_i, ~shadow_locked_i, active_bank_i, running_i, sweep_done_i
  };
  wire [DATA_W-1:0] inflight_word = {
    {(DATA_W - 12) {1'b0}}, inflight_i[2*INFLIGHT_W-1:INFLIGHT_W], 4'd0, inflight_i[INFLIGHT_W-1:0]
  };

  reg [DATA_W-1:0] live_word;
  reg [DATA_W-1:0] snap_word;

  always @(*) begin
    live_word = {DATA_W{1'b0}};
    snap_word = {DATA_W{1'b0}};
    for (counter = 0; counter < ALL_COUNTERS; counter = counter + 1) begin
      if (rd_counter == counter[COUNTER_SEL_W-1:0]) begin
        live_word = count_q[counter];
        snap_word = snap_q[counter];
      end
    end
  end

  always @(*) begin
    rd_data_o = {DATA_W{1'b0}};
    if (rd_kind_i == KIND_SCALAR) begin
      rd_data_o = pick_scalar(rd_bank_words, rd_index_i[SCALAR_INDEX_W-1:0]);
    end else if (rd_live) begin
      rd_data_o = live_word;
    end else if (rd_snap) begin
      rd_data_o = snap_word;
    end else begin
      case (rd_index_i)
        CSR_ID: rd_data_o = ID_VALUE;
        CSR_BUILD: rd_data_o = {8'd0, BUILD_TOP_N, BUILD_SLOT, BUILD_ROWS};
        CSR_STATUS: rd_data_o = status_word;
        CSR_COMMIT_STATUS: rd_data_o = {{(DATA_W - OUTCOME_W) {1'b0}}, commit_outcome_i};
        CSR_COMMIT: rd_data_o = commit_event_i;
        CSR_BANK_CRC: rd_data_o = bank_crc_q;
        CSR_COMPUTED_CRC: rd_data_o = computed_crc_i;
        CSR_INFLIGHT: rd_data_o = inflight_word;
        CSR_ECC_CTRL: rd_data_o = ecc_ctrl_word_i;
        CSR_ECC_STATUS: rd_data_o = ecc_status_word_i;
        CSR_ECC_ERROR_ADDR: rd_data_o = ecc_error_addr_word_i;
        default: rd_data_o = {DATA_W{1'b0}};
      endcase
    end
  end

endmodule
