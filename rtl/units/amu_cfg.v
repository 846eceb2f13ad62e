// Host port, configuration banks, commit, tag point and timing of the processor.
module amu_cfg (
    clk_i,
    rst_ni,
    s_axil_awvalid_i,
    s_axil_awready_o,
    s_axil_awaddr_i,
    s_axil_awprot_i,
    s_axil_wvalid_i,
    s_axil_wready_o,
    s_axil_wdata_i,
    s_axil_wstrb_i,
    s_axil_bvalid_o,
    s_axil_bready_i,
    s_axil_bresp_o,
    s_axil_arvalid_i,
    s_axil_arready_o,
    s_axil_araddr_i,
    s_axil_arprot_i,
    s_axil_rvalid_o,
    s_axil_rready_i,
    s_axil_rdata_o,
    s_axil_rresp_o,
    tmg_bc_i,
    tmg_orbit_i,
    tmg_accept_i,
    tmg_resync_i,
    tmg_phase_o,
    tmg_bcid_o,
    tmg_run_o,
    tmg_resync_o,
    cnt_snapshot_i,
    cnt_snapshot_o,
    lnk_evt_valid_i,
    lnk_evt_num_i,
    lnk_evt_bcid_i,
    lnk_evt_masked_i,
    lnk_evt_predicted_i,
    lnk_evt_restart_i,
    cfg_evt_valid_o,
    cfg_evt_num_o,
    cfg_evt_bcid_o,
    cfg_evt_masked_o,
    cfg_evt_predicted_o,
    cfg_evt_restart_o,
    cfg_evt_bank_o,
    cfg_evt_cfgid_o,
    cfgbus_write_o,
    cfgbus_bank_o,
    cfgbus_addr_o,
    cfgbus_wdata_o,
    lnk_cfgbus_valid_o,
    lnk_cfgbus_ready_i,
    lnk_cfgbus_rvalid_i,
    lnk_cfgbus_rdata_i,
    cal_cfgbus_valid_o,
    cal_cfgbus_ready_i,
    cal_cfgbus_rvalid_i,
    cal_cfgbus_rerr_i,
    cal_cfgbus_rdata_i,
    pus_cfgbus_valid_o,
    pus_cfgbus_ready_i,
    pus_cfgbus_rvalid_i,
    pus_cfgbus_rerr_i,
    pus_cfgbus_rdata_i,
    eg_cfgbus_valid_o,
    eg_cfgbus_ready_i,
    eg_cfgbus_rvalid_i,
    eg_cfgbus_rerr_i,
    eg_cfgbus_rdata_i,
    dbg_cfgbus_valid_o,
    dbg_cfgbus_ready_i,
    dbg_cfgbus_rvalid_i,
    dbg_cfgbus_rdata_i,
    tau_cfgbus_valid_o,
    tau_cfgbus_ready_i,
    tau_cfgbus_rvalid_i,
    tau_cfgbus_rerr_i,
    tau_cfgbus_rdata_i,
    cal_clear_done_i,
    pus_clear_done_i,
    eg_clear_done_i,
    tau_clear_done_i,
    ecc_scrub_en_o,
    ecc_scrub_period_o,
    cal_ecc_corrected_i,
    cal_ecc_writeback_i,
    cal_ecc_uncorr_count_i,
    cal_ecc_uncorr_bank_i,
    cal_ecc_uncorr_word_i,
    pus_ecc_corrected_i,
    pus_ecc_writeback_i,
    pus_ecc_uncorr_count_i,
    pus_ecc_uncorr_bank_i,
    pus_ecc_uncorr_word_i,
    eg_ecc_corrected_i,
    eg_ecc_writeback_i,
    eg_ecc_uncorr_count_i,
    eg_ecc_uncorr_bank_i,
    eg_ecc_uncorr_word_i,
    tau_ecc_corrected_i,
    tau_ecc_writeback_i,
    tau_ecc_uncorr_count_i,
    tau_ecc_uncorr_bank_i,
    tau_ecc_uncorr_word_i,
    ecc_irq_o,
    cfg_jet_seed_thr_o,
    cfg_pus_mode_o,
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
    cfg_lrj_thr_o,
    ofm_retire_valid_i,
    ofm_retire_bank_i,
    ofm_retire_sent_i,
    ofm_retire_sat_i,
    ofm_retire_cut_i,
    cfg_commit_pulse_o
);

  `include "amu_defs.vh"

  localparam integer HOST_ADDR_W = 16;
  localparam integer HOST_DATA_W = 32;
  localparam integer KIND_W = 2;
  localparam integer INDEX_W = 7;
  localparam integer UNIT_W = CFGBUS_UNIT_W;
  localparam integer SCALAR_INDEX_W = 4;
  localparam integer INFLIGHT_W = 4;
  localparam integer ETA_RANGE_W = 2 * ETA_W;
  localparam integer HT_THR_W = 16;

  // A check spends RD_LAT + 4 cycles beyond one a word (two to start, one to
  // the first issue, one in the request register, one to fold), and the host
  // may take the bus from it for the rest of CFG_CHECK_CYCLES.
  localparam integer CHECK_STEAL_MAX = CFG_CHECK_CYCLES - CFG_CRC_WORDS - CFGBUS_RD_LAT - 4;

  // COUNTER INDICES
  localparam integer CNT_EVENTS = 0;
  localparam integer CNT_FRAMES = 1;
  localparam integer CNT_COMMITS = 2;
  localparam integer CNT_REFUSED_PENDING = 3;
  localparam integer CNT_REFUSED_BUSY = 4;
  localparam integer CNT_REFUSED_LATE = 5;
  localparam integer CNT_REFUSED_CRC = 6;
  localparam integer CNT_ACCEPTS = 7;
  localparam integer CNT_RESYNCS = 8;
  localparam integer CNT_ORBIT_ERRORS = 9;
  localparam integer CNT_SATURATIONS = 10;
  localparam integer CNT_DROPPED = 11;
  localparam integer CNT_ROWS_CUT = 12;
  localparam integer CNT_REFUSED_UNCORR = 13;
  localparam integer COUNTERS = 14;
  localparam integer OUTCOME_W = 4;

  input wire clk_i;
  input wire rst_ni;
  input wire s_axil_awvalid_i;
  output wire s_axil_awready_o;
  input wire [HOST_ADDR_W-1:0] s_axil_awaddr_i;
  input wire [2:0] s_axil_awprot_i;
  input wire s_axil_wvalid_i;
  output wire s_axil_wready_o;
  input wire [HOST_DATA_W-1:0] s_axil_wdata_i;
  input wire [HOST_DATA_W/8-1:0] s_axil_wstrb_i;
  output wire s_axil_bvalid_o;
  input wire s_axil_bready_i;
  output wire [1:0] s_axil_bresp_o;
  input wire s_axil_arvalid_i;
  output wire s_axil_arready_o;
  input wire [HOST_ADDR_W-1:0] s_axil_araddr_i;
  input wire [2:0] s_axil_arprot_i;
  output wire s_axil_rvalid_o;
  input wire s_axil_rready_i;
  output wire [HOST_DATA_W-1:0] s_axil_rdata_o;
  output wire [1:0] s_axil_rresp_o;
  input wire tmg_bc_i;
  input wire tmg_orbit_i;
  input wire tmg_accept_i;
  input wire tmg_resync_i;
  output wire [PHASE_W-1:0] tmg_phase_o;
  output wire [BCID_W-1:0] tmg_bcid_o;
  output wire tmg_run_o;
  output wire tmg_resync_o;
  input wire cnt_snapshot_i;
  output wire cnt_snapshot_o;
  input wire lnk_evt_valid_i;
  input wire [EVT_NUM_W-1:0] lnk_evt_num_i;
  input wire [BCID_W-1:0] lnk_evt_bcid_i;
  input wire [NUM_LINKS-1:0] lnk_evt_masked_i;
  input wire lnk_evt_predicted_i;
  input wire lnk_evt_restart_i;
  output wire cfg_evt_valid_o;
  output wire [EVT_NUM_W-1:0] cfg_evt_num_o;
  output wire [BCID_W-1:0] cfg_evt_bcid_o;
  output wire [NUM_LINKS-1:0] cfg_evt_masked_o;
  output wire cfg_evt_predicted_o;
  output wire cfg_evt_restart_o;
  output wire cfg_evt_bank_o;
  output wire [CFG_ID_W-1:0] cfg_evt_cfgid_o;
  output wire cfgbus_write_o;
  output wire cfgbus_bank_o;
  output wire [CFGBUS_ADDR_W-1:0] cfgbus_addr_o;
  output wire [CFGBUS_DATA_W-1:0] cfgbus_wdata_o;
  output wire lnk_cfgbus_valid_o;
  input wire lnk_cfgbus_ready_i;
  input wire lnk_cfgbus_rvalid_i;
  input wire [CFGBUS_DATA_W-1:0] lnk_cfgbus_rdata_i;
  output wire cal_cfgbus_valid_o;
  input wire cal_cfgbus_ready_i;
  input wire cal_cfgbus_rvalid_i;
  input wire cal_cfgbus_rerr_i;
  input wire [CFGBUS_DATA_W-1:0] cal_cfgbus_rdata_i;
  output wire pus_cfgbus_valid_o;
  input wire pus_cfgbus_ready_i;
  input wire pus_cfgbus_rvalid_i;
  input wire pus_cfgbus_rerr_i;
  input wire [CFGBUS_DATA_W-1:0] pus_cfgbus_rdata_i;
  output wire eg_cfgbus_valid_o;
  input wire eg_cfgbus_ready_i;
  input wire eg_cfgbus_rvalid_i;
  input wire eg_cfgbus_rerr_i;
  input wire [CFGBUS_DATA_W-1:0] eg_cfgbus_rdata_i;
  output wire dbg_cfgbus_valid_o;
  input wire dbg_cfgbus_ready_i;
  input wire dbg_cfgbus_rvalid_i;
  input wire [CFGBUS_DATA_W-1:0] dbg_cfgbus_rdata_i;
  output wire tau_cfgbus_valid_o;
  input wire tau_cfgbus_ready_i;
  input wire tau_cfgbus_rvalid_i;
  input wire tau_cfgbus_rerr_i;
  input wire [CFGBUS_DATA_W-1:0] tau_cfgbus_rdata_i;
  input wire cal_clear_done_i;
  input wire pus_clear_done_i;
  input wire eg_clear_done_i;
  input wire tau_clear_done_i;
  output wire ecc_scrub_en_o;
  output wire [ECC_PERIOD_W-1:0] ecc_scrub_period_o;
  input wire cal_ecc_corrected_i;
  input wire cal_ecc_writeback_i;
  input wire [ECC_COUNT_W-1:0] cal_ecc_uncorr_count_i;
  input wire cal_ecc_uncorr_bank_i;
  input wire [ECC_WORD_NUM_W-1:0] cal_ecc_uncorr_word_i;
  input wire pus_ecc_corrected_i;
  input wire pus_ecc_writeback_i;
  input wire [ECC_COUNT_W-1:0] pus_ecc_uncorr_count_i;
  input wire pus_ecc_uncorr_bank_i;
  input wire [ECC_WORD_NUM_W-1:0] pus_ecc_uncorr_word_i;
  input wire eg_ecc_corrected_i;
  input wire eg_ecc_writeback_i;
  input wire [ECC_COUNT_W-1:0] eg_ecc_uncorr_count_i;
  input wire eg_ecc_uncorr_bank_i;
  input wire [ECC_WORD_NUM_W-1:0] eg_ecc_uncorr_word_i;
  input wire tau_ecc_corrected_i;
  input wire tau_ecc_writeback_i;
  input wire [ECC_COUNT_W-1:0] tau_ecc_uncorr_count_i;
  input wire tau_ecc_uncorr_bank_i;
  input wire [ECC_WORD_NUM_W-1:0] tau_ecc_uncorr_word_i;
  output wire ecc_irq_o;
  output wire [2*JET_SEED_THR_W-1:0] cfg_jet_seed_thr_o;
  output wire [1:0] cfg_pus_mode_o;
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
  input wire ofm_retire_valid_i;
  input wire ofm_retire_bank_i;
  input wire ofm_retire_sent_i;
  input wire ofm_retire_sat_i;
  input wire ofm_retire_cut_i;
  output wire cfg_commit_pulse_o;

  // INTERNAL NETS
  wire                      sweep_done;
  wire                      active_bank;
  wire                      shadow_locked;
  wire [               1:0] commit_state;
  wire [     OUTCOME_W-1:0] commit_outcome;
  wire [     EVT_NUM_W-1:0] commit_event;
  wire [              31:0] computed_crc;
  wire [  2*INFLIGHT_W-1:0] inflight;
  wire [              31:0] bank_crc;
  wire [    2*CFG_ID_W-1:0] cfg_config_id;

  wire                      reg_csr_we;
  wire                      reg_scalar_we;
  wire [       INDEX_W-1:0] reg_wr_index;
  wire                      reg_wr_bank;
  wire [   HOST_DATA_W-1:0] reg_wr_data;
  wire [        KIND_W-1:0] reg_rd_kind;
  wire [       INDEX_W-1:0] reg_rd_index;
  wire                      reg_rd_bank;
  wire [   HOST_DATA_W-1:0] reg_rd_data;
  wire                      wr_decode;
  wire                      commit_start;

  wire                      push_valid;
  wire [        UNIT_W-1:0] push_unit;
  wire                      push_bank;
  wire                      push_banked;
  wire [ CFGBUS_ADDR_W-1:0] push_addr;
  wire                      queue_full;
  wire                      write_idle;
  wire                      banked_pending;
  wire                      hrd_valid;
  wire [        UNIT_W-1:0] hrd_unit;
  wire                      hrd_bank;
  wire [ CFGBUS_ADDR_W-1:0] hrd_addr;
  wire                      hrd_waitable;
  wire                      hrd_taken;
  wire                      hrd_rvalid;
  wire                      hrd_rerr;
  wire [ CFGBUS_DATA_W-1:0] hrd_rdata;

  wire [SCALAR_INDEX_W-1:0] chk_scalar_index;
  wire [ CFGBUS_DATA_W-1:0] chk_scalar_data;
  wire                      chk_start;
  wire                      chk_valid;
  wire [        UNIT_W-1:0] chk_unit;
  wire                      chk_bank;
  wire [ CFGBUS_ADDR_W-1:0] chk_addr;
  wire                      chk_load;
  wire                      chk_rvalid;
  wire                      chk_rerr;
  wire [ CFGBUS_DATA_W-1:0] chk_rdata;
  // Only the bound checker reads these three
  /* verilator lint_off UNUSEDSIGNAL */
  wire                      req_check;
  wire                      check_decide;
  wire                      check_complete;
  /* verilator lint_on UNUSEDSIGNAL */

  wire                      inc_events;
  wire                      inc_commits;
  wire                      inc_refused_pending;
  wire                      inc_refused_busy;
  wire                      inc_refused_late;
  wire                      inc_refused_crc;
  wire                      inc_refused_uncorr;
  wire                      inc_accepts;
  wire                      inc_resyncs;
  wire                      inc_orbit_errors;
  reg  [      COUNTERS-1:0] count_inc;

  // HOST PORT
  amu_cfg_axil u_axil (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .sweep_done_i    (sweep_done),
      .s_axil_awvalid_i(s_axil_awvalid_i),
      .s_axil_awready_o(s_axil_awready_o),
      .s_axil_awaddr_i (s_axil_awaddr_i),
      .s_axil_awprot_i (s_axil_awprot_i),
      .s_axil_wvalid_i (s_axil_wvalid_i),
      .s_axil_wready_o (s_axil_wready_o),
      .s_axil_wdata_i  (s_axil_wdata_i),
      .s_axil_wstrb_i  (s_axil_wstrb_i),
      .s_axil_bvalid_o (s_axil_bvalid_o),
      .s_axil_bready_i (s_axil_bready_i),
      .s_axil_bresp_o  (s_axil_bresp_o),
      .s_axil_arvalid_i(s_axil_arvalid_i),
      .s_axil_arready_o(s_axil_arready_o),
      .s_axil_araddr_i (s_axil_araddr_i),
      .s_axil_arprot_i (s_axil_arprot_i),
      .s_axil_rvalid_o (s_axil_rvalid_o),
      .s_axil_rready_i (s_axil_rready_i),
      .s_axil_rdata_o  (s_axil_rdata_o),
      .s_axil_rresp_o  (s_axil_rresp_o),
      .active_bank_i   (active_bank),
      .shadow_locked_i (shadow_locked),
      .reg_csr_we_o    (reg_csr_we),
      .reg_scalar_we_o (reg_scalar_we),
      .reg_wr_index_o  (reg_wr_index),
      .reg_wr_bank_o   (reg_wr_bank),
      .reg_wr_data_o   (reg_wr_data),
      .reg_rd_kind_o   (reg_rd_kind),
      .reg_rd_index_o  (reg_rd_index),
      .reg_rd_bank_o   (reg_rd_bank),
      .reg_rd_data_i   (reg_rd_data),
      .wr_decode_o     (wr_decode),
      .commit_start_o  (commit_start),
      .push_valid_o    (push_valid),
      .push_unit_o     (push_unit),
      .push_bank_o     (push_bank),
      .push_banked_o   (push_banked),
      .push_addr_o     (push_addr),
      .queue_full_i    (queue_full),
      .write_idle_i    (write_idle),
      .hrd_valid_o     (hrd_valid),
      .hrd_unit_o      (hrd_unit),
      .hrd_bank_o      (hrd_bank),
      .hrd_addr_o      (hrd_addr),
      .hrd_waitable_o  (hrd_waitable),
      .hrd_taken_i     (hrd_taken),
      .hrd_rvalid_i    (hrd_rvalid),
      .hrd_rerr_i      (hrd_rerr),
      .hrd_rdata_i     (hrd_rdata)
  );

  // CONFIGURATION BUS
  amu_cfg_bus #(
      .STEAL_MAX(CHECK_STEAL_MAX)
  ) u_bus (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .push_valid_i       (push_valid),
      .push_unit_i        (push_unit),
      .push_bank_i        (push_bank),
      .push_banked_i      (push_banked),
      .push_addr_i        (push_addr),
      .push_wdata_i       (reg_wr_data),
      .queue_full_o       (queue_full),
      .write_idle_o       (write_idle),
      .banked_pending_o   (banked_pending),
      .hrd_valid_i        (hrd_valid),
      .hrd_unit_i         (hrd_unit),
      .hrd_bank_i         (hrd_bank),
      .hrd_addr_i         (hrd_addr),
      .hrd_waitable_i     (hrd_waitable),
      .hrd_taken_o        (hrd_taken),
      .hrd_rvalid_o       (hrd_rvalid),
      .hrd_rerr_o         (hrd_rerr),
      .hrd_rdata_o        (hrd_rdata),
      .chk_start_i        (chk_start),
      .chk_valid_i        (chk_valid),
      .chk_unit_i         (chk_unit),
      .chk_bank_i         (chk_bank),
      .chk_addr_i         (chk_addr),
      .chk_load_o         (chk_load),
      .chk_rvalid_o       (chk_rvalid),
      .chk_rerr_o         (chk_rerr),
      .chk_rdata_o        (chk_rdata),
      .req_check_o        (req_check),
      .cfgbus_write_o     (cfgbus_write_o),
      .cfgbus_bank_o      (cfgbus_bank_o),
      .cfgbus_addr_o      (cfgbus_addr_o),
      .cfgbus_wdata_o     (cfgbus_wdata_o),
      .lnk_cfgbus_valid_o (lnk_cfgbus_valid_o),
      .lnk_cfgbus_ready_i (lnk_cfgbus_ready_i),
      .lnk_cfgbus_rvalid_i(lnk_cfgbus_rvalid_i),
      .lnk_cfgbus_rdata_i (lnk_cfgbus_rdata_i),
      .cal_cfgbus_valid_o (cal_cfgbus_valid_o),
      .cal_cfgbus_ready_i (cal_cfgbus_ready_i),
      .cal_cfgbus_rvalid_i(cal_cfgbus_rvalid_i),
      .cal_cfgbus_rerr_i  (cal_cfgbus_rerr_i),
      .cal_cfgbus_rdata_i (cal_cfgbus_rdata_i),
      .pus_cfgbus_valid_o (pus_cfgbus_valid_o),
      .pus_cfgbus_ready_i (pus_cfgbus_ready_i),
      .pus_cfgbus_rvalid_i(pus_cfgbus_rvalid_i),
      .pus_cfgbus_rerr_i  (pus_cfgbus_rerr_i),
      .pus_cfgbus_rdata_i (pus_cfgbus_rdata_i),
      .eg_cfgbus_valid_o  (eg_cfgbus_valid_o),
      .eg_cfgbus_ready_i  (eg_cfgbus_ready_i),
      .eg_cfgbus_rvalid_i (eg_cfgbus_rvalid_i),
      .eg_cfgbus_rerr_i   (eg_cfgbus_rerr_i),
      .eg_cfgbus_rdata_i  (eg_cfgbus_rdata_i),
      .dbg_cfgbus_valid_o (dbg_cfgbus_valid_o),
      .dbg_cfgbus_ready_i (dbg_cfgbus_ready_i),
      .dbg_cfgbus_rvalid_i(dbg_cfgbus_rvalid_i),
      .dbg_cfgbus_rdata_i (dbg_cfgbus_rdata_i),
      .tau_cfgbus_valid_o (tau_cfgbus_valid_o),
      .tau_cfgbus_ready_i (tau_cfgbus_ready_i),
      .tau_cfgbus_rvalid_i(tau_cfgbus_rvalid_i),
      .tau_cfgbus_rerr_i  (tau_cfgbus_rerr_i),
      .tau_cfgbus_rdata_i (tau_cfgbus_rdata_i)
  );

  // COMMIT AND TAG POINT
  amu_cfg_commit u_commit (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .wr_decode_i          (wr_decode),
      .wr_data_i            (reg_wr_data),
      .commit_start_i       (commit_start),
      .banked_pending_i     (banked_pending),
      .bank_crc_i           (bank_crc),
      .resync_i             (tmg_resync_o),
      .lnk_evt_valid_i      (lnk_evt_valid_i),
      .lnk_evt_num_i        (lnk_evt_num_i),
      .lnk_evt_bcid_i       (lnk_evt_bcid_i),
      .lnk_evt_masked_i     (lnk_evt_masked_i),
      .lnk_evt_predicted_i  (lnk_evt_predicted_i),
      .lnk_evt_restart_i    (lnk_evt_restart_i),
      .cfg_config_id_i      (cfg_config_id),
      .cfg_evt_valid_o      (cfg_evt_valid_o),
      .cfg_evt_num_o        (cfg_evt_num_o),
      .cfg_evt_bcid_o       (cfg_evt_bcid_o),
      .cfg_evt_masked_o     (cfg_evt_masked_o),
      .cfg_evt_predicted_o  (cfg_evt_predicted_o),
      .cfg_evt_restart_o    (cfg_evt_restart_o),
      .cfg_evt_bank_o       (cfg_evt_bank_o),
      .cfg_evt_cfgid_o      (cfg_evt_cfgid_o),
      .ofm_retire_valid_i   (ofm_retire_valid_i),
      .ofm_retire_bank_i    (ofm_retire_bank_i),
      .chk_scalar_index_o   (chk_scalar_index),
      .chk_scalar_data_i    (chk_scalar_data),
      .chk_start_o          (chk_start),
      .chk_valid_o          (chk_valid),
      .chk_unit_o           (chk_unit),
      .chk_bank_o           (chk_bank),
      .chk_addr_o           (chk_addr),
      .chk_load_i           (chk_load),
      .chk_rvalid_i         (chk_rvalid),
      .chk_rerr_i           (chk_rerr),
      .chk_rdata_i          (chk_rdata),
      .active_bank_o        (active_bank),
      .shadow_locked_o      (shadow_locked),
      .commit_state_o       (commit_state),
      .commit_outcome_o     (commit_outcome),
      .commit_event_o       (commit_event),
      .computed_crc_o       (computed_crc),
      .inflight_o           (inflight),
      .check_decide_o       (check_decide),
      .check_complete_o     (check_complete),
      .cfg_commit_pulse_o   (cfg_commit_pulse_o),
      .inc_events_o         (inc_events),
      .inc_commits_o        (inc_commits),
      .inc_refused_pending_o(inc_refused_pending),
      .inc_refused_busy_o   (inc_refused_busy),
      .inc_refused_late_o   (inc_refused_late),
      .inc_refused_crc_o    (inc_refused_crc),
      .inc_refused_uncorr_o (inc_refused_uncorr)
  );

  // TIMING
  amu_cfg_timing u_timing (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .tmg_bc_i          (tmg_bc_i),
      .tmg_orbit_i       (tmg_orbit_i),
      .tmg_accept_i      (tmg_accept_i),
      .tmg_resync_i      (tmg_resync_i),
      .cal_clear_done_i  (cal_clear_done_i),
      .pus_clear_done_i  (pus_clear_done_i),
      .eg_clear_done_i   (eg_clear_done_i),
      .tau_clear_done_i  (tau_clear_done_i),
      .tmg_phase_o       (tmg_phase_o),
      .tmg_bcid_o        (tmg_bcid_o),
      .tmg_run_o         (tmg_run_o),
      .tmg_resync_o      (tmg_resync_o),
      .sweep_done_o      (sweep_done),
      .inc_accepts_o     (inc_accepts),
      .inc_resyncs_o     (inc_resyncs),
      .inc_orbit_errors_o(inc_orbit_errors)
  );

  // COUNTER INCREMENTS
  always @(*) begin
    count_inc                      = {COUNTERS{1'b0}};
    count_inc[CNT_EVENTS]          = inc_events;
    count_inc[CNT_FRAMES]          = ofm_retire_valid_i & ofm_retire_sent_i;
    count_inc[CNT_COMMITS]         = inc_commits;
    count_inc[CNT_REFUSED_PENDING] = inc_refused_pending;
    count_inc[CNT_REFUSED_BUSY]    = inc_refused_busy;
    count_inc[CNT_REFUSED_LATE]    = inc_refused_late;
    count_inc[CNT_REFUSED_CRC]     = inc_refused_crc;
    count_inc[CNT_ACCEPTS]         = inc_accepts;
    count_inc[CNT_RESYNCS]         = inc_resyncs;
    count_inc[CNT_ORBIT_ERRORS]    = inc_orbit_errors;
    count_inc[CNT_SATURATIONS]     = ofm_retire_valid_i & ofm_retire_sent_i & ofm_retire_sat_i;
    count_inc[CNT_DROPPED]         = ofm_retire_valid_i & ~ofm_retire_sent_i;
    count_inc[CNT_ROWS_CUT]        = ofm_retire_valid_i & ofm_retire_sent_i & ofm_retire_cut_i;
    count_inc[CNT_REFUSED_UNCORR]  = inc_refused_uncorr;
  end

  // TABLE PROTECTION
  wire [ECC_GROUPS-1:0] ecc_writeback;
  wire [ECC_GROUPS*ECC_COUNT_W-1:0] ecc_uncorr_count;
  wire [HOST_DATA_W-1:0] ecc_ctrl_word;
  wire [HOST_DATA_W-1:0] ecc_status_word;
  wire [HOST_DATA_W-1:0] ecc_error_addr_word;
  wire [ECC_GROUPS-1:0] ecc_corrected = {
    tau_ecc_corrected_i, eg_ecc_corrected_i, pus_ecc_corrected_i, cal_ecc_corrected_i
  };
  wire [ECC_GROUPS-1:0] ecc_writeback_in = {
    tau_ecc_writeback_i, eg_ecc_writeback_i, pus_ecc_writeback_i, cal_ecc_writeback_i
  };
  wire [ECC_GROUPS*ECC_COUNT_W-1:0] ecc_uncorr_count_in = {
    tau_ecc_uncorr_count_i, eg_ecc_uncorr_count_i, pus_ecc_uncorr_count_i, cal_ecc_uncorr_count_i
  };
  wire [ECC_GROUPS-1:0] ecc_uncorr_bank = {
    tau_ecc_uncorr_bank_i, eg_ecc_uncorr_bank_i, pus_ecc_uncorr_bank_i, cal_ecc_uncorr_bank_i
  };
  wire [ECC_GROUPS*ECC_WORD_NUM_W-1:0] ecc_uncorr_word = {
    tau_ecc_uncorr_word_i, eg_ecc_uncorr_word_i, pus_ecc_uncorr_word_i, cal_ecc_uncorr_word_i
  };

  amu_cfg_ecc u_ecc (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .csr_we_i(reg_csr_we),
      .wr_index_i(reg_wr_index),
      .wr_data_i(reg_wr_data),
      .ecc_corrected_i(ecc_corrected),
      .ecc_writeback_i(ecc_writeback_in),
      .ecc_uncorr_count_i(ecc_uncorr_count_in),
      .ecc_uncorr_bank_i(ecc_uncorr_bank),
      .ecc_uncorr_word_i(ecc_uncorr_word),
      .ecc_scrub_en_o(ecc_scrub_en_o),
      .ecc_scrub_period_o(ecc_scrub_period_o),
      .ecc_irq_o(ecc_irq_o),
      .ctrl_word_o(ecc_ctrl_word),
      .status_word_o(ecc_status_word),
      .error_addr_word_o(ecc_error_addr_word),
      .writeback_o(ecc_writeback),
      .uncorr_count_o(ecc_uncorr_count)
  );

  // REGISTERS AND COUNTERS
  amu_cfg_regs u_regs (
      .clk_i                (clk_i),
      .rst_ni               (rst_ni),
      .csr_we_i             (reg_csr_we),
      .scalar_we_i          (reg_scalar_we),
      .wr_index_i           (reg_wr_index),
      .wr_bank_i            (reg_wr_bank),
      .wr_data_i            (reg_wr_data),
      .rd_kind_i            (reg_rd_kind),
      .rd_index_i           (reg_rd_index),
      .rd_bank_i            (reg_rd_bank),
      .rd_data_o            (reg_rd_data),
      .chk_index_i          (chk_scalar_index),
      .chk_bank_i           (chk_bank),
      .chk_data_o           (chk_scalar_data),
      .sweep_done_i         (sweep_done),
      .running_i            (tmg_run_o),
      .active_bank_i        (active_bank),
      .shadow_locked_i      (shadow_locked),
      .commit_state_i       (commit_state),
      .commit_outcome_i     (commit_outcome),
      .commit_event_i       (commit_event),
      .computed_crc_i       (computed_crc),
      .inflight_i           (inflight),
      .count_inc_i          (count_inc),
      .ecc_writeback_i      (ecc_writeback),
      .ecc_uncorr_count_i   (ecc_uncorr_count),
      .ecc_ctrl_word_i      (ecc_ctrl_word),
      .ecc_status_word_i    (ecc_status_word),
      .ecc_error_addr_word_i(ecc_error_addr_word),
      .cnt_snapshot_i       (cnt_snapshot_i),
      .cnt_snapshot_o       (cnt_snapshot_o),
      .bank_crc_o           (bank_crc),
      .cfg_config_id_o      (cfg_config_id),
      .cfg_pus_mode_o       (cfg_pus_mode_o),
      .cfg_jet_seed_thr_o   (cfg_jet_seed_thr_o),
      .cfg_eg_seed_thr_o    (cfg_eg_seed_thr_o),
      .cfg_eg_cluster_thr_o (cfg_eg_cluster_thr_o),
      .cfg_eg_had_max_o     (cfg_eg_had_max_o),
      .cfg_sum_eta_o        (cfg_sum_eta_o),
      .cfg_ht_eta_o         (cfg_ht_eta_o),
      .cfg_ht_thr_o         (cfg_ht_thr_o),
      .cfg_tau_seed_thr_o   (cfg_tau_seed_thr_o),
      .cfg_tau_thr_o        (cfg_tau_thr_o),
      .cfg_tau_had_min_o    (cfg_tau_had_min_o),
      .cfg_lrj_seed_thr_o   (cfg_lrj_seed_thr_o),
      .cfg_lrj_thr_o        (cfg_lrj_thr_o)
  );

endmodule
