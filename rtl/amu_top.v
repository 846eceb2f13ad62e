// Level-1 calorimeter trigger processor top level.
module amu_top (
    clk_i,
    rst_ni,
    tmg_bc_i,
    tmg_orbit_i,
    tmg_accept_i,
    tmg_resync_i,
    lnk_data_i,
    lnk_ctrl_i,
    ofm_data_o,
    ofm_valid_o,
    ofm_sof_o,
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
    s_axi_awid_i,
    s_axi_awaddr_i,
    s_axi_awlen_i,
    s_axi_awsize_i,
    s_axi_awburst_i,
    s_axi_awvalid_i,
    s_axi_awready_o,
    s_axi_wdata_i,
    s_axi_wstrb_i,
    s_axi_wlast_i,
    s_axi_wvalid_i,
    s_axi_wready_o,
    s_axi_bid_o,
    s_axi_bresp_o,
    s_axi_bvalid_o,
    s_axi_bready_i,
    s_axi_arid_i,
    s_axi_araddr_i,
    s_axi_arlen_i,
    s_axi_arsize_i,
    s_axi_arburst_i,
    s_axi_arvalid_i,
    s_axi_arready_o,
    s_axi_rid_o,
    s_axi_rdata_o,
    s_axi_rresp_o,
    s_axi_rlast_o,
    s_axi_rvalid_o,
    s_axi_rready_i,
    jtag_tck_i,
    jtag_trst_ni,
    jtag_tms_i,
    jtag_tdi_i,
    jtag_tdo_o,
    jtag_tdo_oe_o,
    dbg_disable_i,
    xtrig_req_o,
    xtrig_ack_i,
    xtrig_req_i,
    xtrig_ack_o,
    irq_o
);

  `include "amu_defs.vh"

  localparam integer AXIL_ADDR_W = 16;
  localparam integer AXIL_DATA_W = 32;
  localparam integer AXI_ADDR_W = 20;
  localparam integer AXI_DATA_W = 64;
  localparam integer AXI_ID_W = 4;
  localparam integer LIST_W = TOP_N * CAND_W;

  input wire clk_i;
  input wire rst_ni;
  input wire tmg_bc_i;
  input wire tmg_orbit_i;
  input wire tmg_accept_i;
  input wire tmg_resync_i;
  input wire [NUM_LINKS*LINK_W-1:0] lnk_data_i;
  input wire [NUM_LINKS-1:0] lnk_ctrl_i;
  output wire [OFM_LINKS*OFM_W-1:0] ofm_data_o;
  output wire [OFM_LINKS-1:0] ofm_valid_o;
  output wire [OFM_LINKS-1:0] ofm_sof_o;
  input wire s_axil_awvalid_i;
  output wire s_axil_awready_o;
  input wire [AXIL_ADDR_W-1:0] s_axil_awaddr_i;
  input wire [2:0] s_axil_awprot_i;
  input wire s_axil_wvalid_i;
  output wire s_axil_wready_o;
  input wire [AXIL_DATA_W-1:0] s_axil_wdata_i;
  input wire [AXIL_DATA_W/8-1:0] s_axil_wstrb_i;
  output wire s_axil_bvalid_o;
  input wire s_axil_bready_i;
  output wire [1:0] s_axil_bresp_o;
  input wire s_axil_arvalid_i;
  output wire s_axil_arready_o;
  input wire [AXIL_ADDR_W-1:0] s_axil_araddr_i;
  input wire [2:0] s_axil_arprot_i;
  output wire s_axil_rvalid_o;
  input wire s_axil_rready_i;
  output wire [AXIL_DATA_W-1:0] s_axil_rdata_o;
  output wire [1:0] s_axil_rresp_o;
  input wire jtag_tck_i;
  input wire jtag_trst_ni;
  input wire jtag_tms_i;
  input wire jtag_tdi_i;
  output wire jtag_tdo_o;
  output wire jtag_tdo_oe_o;
  input wire dbg_disable_i;

  input wire [AXI_ID_W-1:0] s_axi_awid_i;
  input wire [AXI_ADDR_W-1:0] s_axi_awaddr_i;
  input wire [7:0] s_axi_awlen_i;
  input wire [2:0] s_axi_awsize_i;
  input wire [1:0] s_axi_awburst_i;
  input wire s_axi_awvalid_i;
  output wire s_axi_awready_o;
  input wire [AXI_DATA_W-1:0] s_axi_wdata_i;
  input wire [AXI_DATA_W/8-1:0] s_axi_wstrb_i;
  input wire s_axi_wlast_i;
  input wire s_axi_wvalid_i;
  output wire s_axi_wready_o;
  output wire [AXI_ID_W-1:0] s_axi_bid_o;
  output wire [1:0] s_axi_bresp_o;
  output wire s_axi_bvalid_o;
  input wire s_axi_bready_i;
  input wire [AXI_ID_W-1:0] s_axi_arid_i;
  input wire [AXI_ADDR_W-1:0] s_axi_araddr_i;
  input wire [7:0] s_axi_arlen_i;
  input wire [2:0] s_axi_arsize_i;
  input wire [1:0] s_axi_arburst_i;
  input wire s_axi_arvalid_i;
  output wire s_axi_arready_o;
  output wire [AXI_ID_W-1:0] s_axi_rid_o;
  output wire [AXI_DATA_W-1:0] s_axi_rdata_o;
  output wire [1:0] s_axi_rresp_o;
  output wire s_axi_rlast_o;
  output wire s_axi_rvalid_o;
  input wire s_axi_rready_i;
  output wire [XTRIG_PORTS-1:0] xtrig_req_o;
  input wire [XTRIG_PORTS-1:0] xtrig_ack_i;
  input wire [XTRIG_PORTS-1:0] xtrig_req_i;
  output wire [XTRIG_PORTS-1:0] xtrig_ack_o;
  output wire irq_o;

  // RESET
  wire core_rst_n;

  // HOST PORT BEHIND THE DEBUG ARBITER
  wire cfg_axil_awvalid;
  wire cfg_axil_awready;
  wire [AXIL_ADDR_W-1:0] cfg_axil_awaddr;
  wire [2:0] cfg_axil_awprot;
  wire cfg_axil_wvalid;
  wire cfg_axil_wready;
  wire [AXIL_DATA_W-1:0] cfg_axil_wdata;
  wire [AXIL_DATA_W/8-1:0] cfg_axil_wstrb;
  wire cfg_axil_bvalid;
  wire cfg_axil_bready;
  wire [1:0] cfg_axil_bresp;
  wire cfg_axil_arvalid;
  wire cfg_axil_arready;
  wire [AXIL_ADDR_W-1:0] cfg_axil_araddr;
  wire [2:0] cfg_axil_arprot;
  wire cfg_axil_rvalid;
  wire cfg_axil_rready;
  wire [AXIL_DATA_W-1:0] cfg_axil_rdata;
  wire [1:0] cfg_axil_rresp;

  // TIMING
  wire [PHASE_W-1:0] tmg_phase;
  wire [BCID_W-1:0] tmg_bcid;
  wire tmg_run;
  wire tmg_resync;
  wire cnt_snapshot;

  // CONFIGURATION BUS
  wire cfgbus_write;
  wire cfgbus_bank;
  wire [CFGBUS_ADDR_W-1:0] cfgbus_addr;
  wire [CFGBUS_DATA_W-1:0] cfgbus_wdata;
  wire lnk_cfgbus_valid;
  wire lnk_cfgbus_ready;
  wire lnk_cfgbus_rvalid;
  wire [CFGBUS_DATA_W-1:0] lnk_cfgbus_rdata;
  wire cal_cfgbus_valid;
  wire cal_cfgbus_ready;
  wire cal_cfgbus_rvalid;
  wire [CFGBUS_DATA_W-1:0] cal_cfgbus_rdata;
  wire pus_cfgbus_valid;
  wire pus_cfgbus_ready;
  wire pus_cfgbus_rvalid;
  wire [CFGBUS_DATA_W-1:0] pus_cfgbus_rdata;
  wire eg_cfgbus_valid;
  wire eg_cfgbus_ready;
  wire eg_cfgbus_rvalid;
  wire [CFGBUS_DATA_W-1:0] eg_cfgbus_rdata;
  wire tau_cfgbus_valid;
  wire tau_cfgbus_ready;
  wire tau_cfgbus_rvalid;
  wire [CFGBUS_DATA_W-1:0] tau_cfgbus_rdata;
  wire cal_clear_done;
  wire pus_clear_done;
  wire eg_clear_done;
  wire tau_clear_done;
  wire [2*JET_SEED_THR_W-1:0] cfg_jet_seed_thr;
  wire [1:0] cfg_pus_mode;
  wire [2*EG_SEED_THR_W-1:0] cfg_eg_seed_thr;
  wire [2*EG_CLUSTER_THR_W-1:0] cfg_eg_cluster_thr;
  wire [2*EG_HAD_MAX_W-1:0] cfg_eg_had_max;
  wire [2*SUM_RANGE_W-1:0] cfg_sum_eta;
  wire [2*SUM_RANGE_W-1:0] cfg_ht_eta;
  wire [2*SUM_THR_W-1:0] cfg_ht_thr;
  wire [2*TAU_SEED_THR_W-1:0] cfg_tau_seed_thr;
  wire [2*TAU_THR_W-1:0] cfg_tau_thr;
  wire [2*TAU_HAD_MIN_W-1:0] cfg_tau_had_min;
  wire [2*LRJ_SEED_THR_W-1:0] cfg_lrj_seed_thr;
  wire [2*LRJ_THR_W-1:0] cfg_lrj_thr;

  wire cfg_commit_pulse;
  wire dbg_cfgbus_valid;
  wire dbg_cfgbus_ready;
  wire dbg_cfgbus_rvalid;
  wire [CFGBUS_DATA_W-1:0] dbg_cfgbus_rdata;
  wire dbg_snapshot;

  // TABLE PROTECTION
  wire ecc_scrub_en;
  wire [ECC_PERIOD_W-1:0] ecc_scrub_period;
  wire cal_cfgbus_rerr;
  wire cal_ecc_corrected;
  wire cal_ecc_writeback;
  wire [ECC_COUNT_W-1:0] cal_ecc_uncorr_count;
  wire cal_ecc_uncorr_bank;
  wire [ECC_WORD_NUM_W-1:0] cal_ecc_uncorr_word;
  wire cal_ecc_evt_err;
  wire pus_cfgbus_rerr;
  wire pus_ecc_corrected;
  wire pus_ecc_writeback;
  wire [ECC_COUNT_W-1:0] pus_ecc_uncorr_count;
  wire pus_ecc_uncorr_bank;
  wire [ECC_WORD_NUM_W-1:0] pus_ecc_uncorr_word;
  wire pus_ecc_evt_err;
  wire eg_cfgbus_rerr;
  wire eg_ecc_corrected;
  wire eg_ecc_writeback;
  wire [ECC_COUNT_W-1:0] eg_ecc_uncorr_count;
  wire eg_ecc_uncorr_bank;
  wire [ECC_WORD_NUM_W-1:0] eg_ecc_uncorr_word;
  wire eg_ecc_evt_err;
  wire tau_cfgbus_rerr;
  wire tau_ecc_corrected;
  wire tau_ecc_writeback;
  wire [ECC_COUNT_W-1:0] tau_ecc_uncorr_count;
  wire tau_ecc_uncorr_bank;
  wire [ECC_WORD_NUM_W-1:0] tau_ecc_uncorr_word;
  wire tau_ecc_evt_err;
  wire ecc_irq;

  // LINK RECORD AND ROWS
  wire lnk_evt_valid;
  wire [EVT_NUM_W-1:0] lnk_evt_num;
  wire [BCID_W-1:0] lnk_evt_bcid;
  wire [NUM_LINKS-1:0] lnk_evt_masked;
  wire lnk_evt_predicted;
  wire lnk_evt_restart;
  wire lnk_row_valid;
  wire lnk_row_first;
  wire lnk_row_last;
  wire [ETA_W-1:0] lnk_row_eta;
  wire [ROW_RAW_W-1:0] lnk_row_data;
  wire [ROW_RAW_W-1:0] lnk_raw_data;
  wire [NUM_LINKS-1:0] lnk_raw_ctrl;
  wire lnk_err_valid;
  wire [NUM_LINKS-1:0] lnk_err_links;
  wire lnk_err_cut;

  // TAGGED RECORD
  wire cfg_evt_valid;
  wire [EVT_NUM_W-1:0] cfg_evt_num;
  wire [BCID_W-1:0] cfg_evt_bcid;
  wire [NUM_LINKS-1:0] cfg_evt_masked;
  wire cfg_evt_predicted;
  wire cfg_evt_restart;
  wire cfg_evt_bank;
  wire [CFG_ID_W-1:0] cfg_evt_cfgid;

  // CALIBRATED ROWS
  wire cal_row_valid;
  wire cal_row_first;
  wire cal_row_last;
  wire [ETA_W-1:0] cal_row_eta;
  wire cal_row_bank;
  wire [ROW_CAL_W-1:0] cal_row_data;
  wire cal_row_satany;

  // WINDOW
  wire win_valid;
  wire win_first;
  wire win_last;
  wire [ETA_W-1:0] win_eta;
  wire win_bank;
  wire [WIN_FULL_W-1:0] win_full;
  wire [WIN_OUTER_W-1:0] win_outer;

  // JETS
  wire jet_row_valid;
  wire jet_row_first;
  wire jet_row_last;
  wire [ETA_W-1:0] jet_row_eta;
  wire jet_row_bank;
  wire [JET_SLOTS-1:0] jet_slot_valid;
  wire [JET_SLOTS*PHI_W-1:0] jet_slot_phi;
  wire [JET_SLOTS*JET_SUM_W-1:0] jet_slot_sum;
  wire [JET_SLOTS*4*STRIP_SUM_W-1:0] jet_slot_strips;
  wire [JET_SLOTS-1:0] jet_slot_sat;
  wire pus_row_valid;
  wire pus_row_first;
  wire pus_row_last;
  wire [ETA_W-1:0] pus_row_eta;
  wire [JET_SLOTS*CAND_W-1:0] pus_row_cand;
  wire jet_list_valid;
  wire [LIST_W-1:0] jet_list;

  // E/GAMMA
  wire eg_row_valid;
  wire eg_row_first;
  wire eg_row_last;
  // The candidate words carry their own η, so the sorter ignores the row's.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ETA_W-1:0] eg_row_eta;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [EG_SLOTS*CAND_W-1:0] eg_row_cand;
  wire eg_list_valid;
  wire [LIST_W-1:0] eg_list;

  // TAU
  wire tau_valid;
  wire tau_first;
  wire tau_last;
  wire [ETA_W-1:0] tau_eta;
  wire tau_bank;
  wire [TAU_SLOTS*TAU_SLOT_W-1:0] tau_slot;
  wire tau_row_valid;
  wire tau_row_first;
  wire tau_row_last;
  // The candidate words carry their own η, as for e/gamma.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ETA_W-1:0] tau_row_eta;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TAU_SLOTS*CAND_W-1:0] tau_row_cand;
  wire tau_list_valid;
  wire [LIST_W-1:0] tau_list;

  // LARGE-RADIUS JETS
  wire lrj_row_valid;
  wire lrj_row_first;
  wire lrj_row_last;
  // The candidate words carry their own η, as for e/gamma.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ETA_W-1:0] lrj_row_eta;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [LRJ_SLOTS*CAND_W-1:0] lrj_row_cand;
  wire [LRJ_SRT_SLOTS*CAND_W-1:0] lrj_srt_cand;
  wire lrj_list_valid;
  wire [LIST_W-1:0] lrj_list;

  // SUMS
  wire sum_valid;
  wire [OFM_SUM_SLOTS*CAND_W-1:0] sum_words;

  // FRAMER
  wire ofm_retire_valid;
  wire ofm_retire_bank;
  wire ofm_retire_sent;
  wire ofm_retire_sat;
  wire ofm_retire_cut;

  amu_reset_sync u_core_reset (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(core_rst_n)
  );

  // DEBUG ACCESS PATH
  amu_dbg_access u_dbg_access (
      .clk_i           (clk_i),
      .rst_ni          (core_rst_n),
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
      .m_axil_awvalid_o(cfg_axil_awvalid),
      .m_axil_awready_i(cfg_axil_awready),
      .m_axil_awaddr_o (cfg_axil_awaddr),
      .m_axil_awprot_o (cfg_axil_awprot),
      .m_axil_wvalid_o (cfg_axil_wvalid),
      .m_axil_wready_i (cfg_axil_wready),
      .m_axil_wdata_o  (cfg_axil_wdata),
      .m_axil_wstrb_o  (cfg_axil_wstrb),
      .m_axil_bvalid_i (cfg_axil_bvalid),
      .m_axil_bready_o (cfg_axil_bready),
      .m_axil_bresp_i  (cfg_axil_bresp),
      .m_axil_arvalid_o(cfg_axil_arvalid),
      .m_axil_arready_i(cfg_axil_arready),
      .m_axil_araddr_o (cfg_axil_araddr),
      .m_axil_arprot_o (cfg_axil_arprot),
      .m_axil_rvalid_i (cfg_axil_rvalid),
      .m_axil_rready_o (cfg_axil_rready),
      .m_axil_rdata_i  (cfg_axil_rdata),
      .m_axil_rresp_i  (cfg_axil_rresp),
      .jtag_tck_i      (jtag_tck_i),
      .jtag_trst_ni    (jtag_trst_ni),
      .jtag_tms_i      (jtag_tms_i),
      .jtag_tdi_i      (jtag_tdi_i),
      .jtag_tdo_o      (jtag_tdo_o),
      .jtag_tdo_oe_o   (jtag_tdo_oe_o),
      .dbg_disable_i   (dbg_disable_i)
  );

  // CONFIGURATION, TIMING AND COMMIT
  amu_cfg u_cfg (
      .clk_i                 (clk_i),
      .rst_ni                (core_rst_n),
      .s_axil_awvalid_i      (cfg_axil_awvalid),
      .s_axil_awready_o      (cfg_axil_awready),
      .s_axil_awaddr_i       (cfg_axil_awaddr),
      .s_axil_awprot_i       (cfg_axil_awprot),
      .s_axil_wvalid_i       (cfg_axil_wvalid),
      .s_axil_wready_o       (cfg_axil_wready),
      .s_axil_wdata_i        (cfg_axil_wdata),
      .s_axil_wstrb_i        (cfg_axil_wstrb),
      .s_axil_bvalid_o       (cfg_axil_bvalid),
      .s_axil_bready_i       (cfg_axil_bready),
      .s_axil_bresp_o        (cfg_axil_bresp),
      .s_axil_arvalid_i      (cfg_axil_arvalid),
      .s_axil_arready_o      (cfg_axil_arready),
      .s_axil_araddr_i       (cfg_axil_araddr),
      .s_axil_arprot_i       (cfg_axil_arprot),
      .s_axil_rvalid_o       (cfg_axil_rvalid),
      .s_axil_rready_i       (cfg_axil_rready),
      .s_axil_rdata_o        (cfg_axil_rdata),
      .s_axil_rresp_o        (cfg_axil_rresp),
      .tmg_bc_i              (tmg_bc_i),
      .tmg_orbit_i           (tmg_orbit_i),
      .tmg_accept_i          (tmg_accept_i),
      .tmg_resync_i          (tmg_resync_i),
      .tmg_phase_o           (tmg_phase),
      .tmg_bcid_o            (tmg_bcid),
      .tmg_run_o             (tmg_run),
      .tmg_resync_o          (tmg_resync),
      .cnt_snapshot_i        (dbg_snapshot),
      .cnt_snapshot_o        (cnt_snapshot),
      .lnk_evt_valid_i       (lnk_evt_valid),
      .lnk_evt_num_i         (lnk_evt_num),
      .lnk_evt_bcid_i        (lnk_evt_bcid),
      .lnk_evt_masked_i      (lnk_evt_masked),
      .lnk_evt_predicted_i   (lnk_evt_predicted),
      .lnk_evt_restart_i     (lnk_evt_restart),
      .cfg_evt_valid_o       (cfg_evt_valid),
      .cfg_evt_num_o         (cfg_evt_num),
      .cfg_evt_bcid_o        (cfg_evt_bcid),
      .cfg_evt_masked_o      (cfg_evt_masked),
      .cfg_evt_predicted_o   (cfg_evt_predicted),
      .cfg_evt_restart_o     (cfg_evt_restart),
      .cfg_evt_bank_o        (cfg_evt_bank),
      .cfg_evt_cfgid_o       (cfg_evt_cfgid),
      .cfgbus_write_o        (cfgbus_write),
      .cfgbus_bank_o         (cfgbus_bank),
      .cfgbus_addr_o         (cfgbus_addr),
      .cfgbus_wdata_o        (cfgbus_wdata),
      .lnk_cfgbus_valid_o    (lnk_cfgbus_valid),
      .lnk_cfgbus_ready_i    (lnk_cfgbus_ready),
      .lnk_cfgbus_rvalid_i   (lnk_cfgbus_rvalid),
      .lnk_cfgbus_rdata_i    (lnk_cfgbus_rdata),
      .cal_cfgbus_valid_o    (cal_cfgbus_valid),
      .cal_cfgbus_ready_i    (cal_cfgbus_ready),
      .cal_cfgbus_rvalid_i   (cal_cfgbus_rvalid),
      .cal_cfgbus_rerr_i     (cal_cfgbus_rerr),
      .cal_cfgbus_rdata_i    (cal_cfgbus_rdata),
      .pus_cfgbus_valid_o    (pus_cfgbus_valid),
      .pus_cfgbus_ready_i    (pus_cfgbus_ready),
      .pus_cfgbus_rvalid_i   (pus_cfgbus_rvalid),
      .pus_cfgbus_rerr_i     (pus_cfgbus_rerr),
      .pus_cfgbus_rdata_i    (pus_cfgbus_rdata),
      .eg_cfgbus_valid_o     (eg_cfgbus_valid),
      .eg_cfgbus_ready_i     (eg_cfgbus_ready),
      .eg_cfgbus_rvalid_i    (eg_cfgbus_rvalid),
      .eg_cfgbus_rerr_i      (eg_cfgbus_rerr),
      .eg_cfgbus_rdata_i     (eg_cfgbus_rdata),
      .dbg_cfgbus_valid_o    (dbg_cfgbus_valid),
      .dbg_cfgbus_ready_i    (dbg_cfgbus_ready),
      .dbg_cfgbus_rvalid_i   (dbg_cfgbus_rvalid),
      .dbg_cfgbus_rdata_i    (dbg_cfgbus_rdata),
      .tau_cfgbus_valid_o    (tau_cfgbus_valid),
      .tau_cfgbus_ready_i    (tau_cfgbus_ready),
      .tau_cfgbus_rvalid_i   (tau_cfgbus_rvalid),
      .tau_cfgbus_rerr_i     (tau_cfgbus_rerr),
      .tau_cfgbus_rdata_i    (tau_cfgbus_rdata),
      .cal_clear_done_i      (cal_clear_done),
      .pus_clear_done_i      (pus_clear_done),
      .eg_clear_done_i       (eg_clear_done),
      .tau_clear_done_i      (tau_clear_done),
      .ecc_scrub_en_o        (ecc_scrub_en),
      .ecc_scrub_period_o    (ecc_scrub_period),
      .cal_ecc_corrected_i   (cal_ecc_corrected),
      .cal_ecc_writeback_i   (cal_ecc_writeback),
      .cal_ecc_uncorr_count_i(cal_ecc_uncorr_count),
      .cal_ecc_uncorr_bank_i (cal_ecc_uncorr_bank),
      .cal_ecc_uncorr_word_i (cal_ecc_uncorr_word),
      .pus_ecc_corrected_i   (pus_ecc_corrected),
      .pus_ecc_writeback_i   (pus_ecc_writeback),
      .pus_ecc_uncorr_count_i(pus_ecc_uncorr_count),
      .pus_ecc_uncorr_bank_i (pus_ecc_uncorr_bank),
      .pus_ecc_uncorr_word_i (pus_ecc_uncorr_word),
      .eg_ecc_corrected_i    (eg_ecc_corrected),
      .eg_ecc_writeback_i    (eg_ecc_writeback),
      .eg_ecc_uncorr_count_i (eg_ecc_uncorr_count),
      .eg_ecc_uncorr_bank_i  (eg_ecc_uncorr_bank),
      .eg_ecc_uncorr_word_i  (eg_ecc_uncorr_word),
      .tau_ecc_corrected_i   (tau_ecc_corrected),
      .tau_ecc_writeback_i   (tau_ecc_writeback),
      .tau_ecc_uncorr_count_i(tau_ecc_uncorr_count),
      .tau_ecc_uncorr_bank_i (tau_ecc_uncorr_bank),
      .tau_ecc_uncorr_word_i (tau_ecc_uncorr_word),
      .ecc_irq_o             (ecc_irq),
      .cfg_jet_seed_thr_o    (cfg_jet_seed_thr),
      .cfg_pus_mode_o        (cfg_pus_mode),
      .cfg_eg_seed_thr_o     (cfg_eg_seed_thr),
      .cfg_eg_cluster_thr_o  (cfg_eg_cluster_thr),
      .cfg_eg_had_max_o      (cfg_eg_had_max),
      .cfg_sum_eta_o         (cfg_sum_eta),
      .cfg_ht_eta_o          (cfg_ht_eta),
      .cfg_ht_thr_o          (cfg_ht_thr),
      .cfg_tau_seed_thr_o    (cfg_tau_seed_thr),
      .cfg_tau_thr_o         (cfg_tau_thr),
      .cfg_tau_had_min_o     (cfg_tau_had_min),
      .cfg_lrj_seed_thr_o    (cfg_lrj_seed_thr),
      .cfg_lrj_thr_o         (cfg_lrj_thr),
      .ofm_retire_valid_i    (ofm_retire_valid),
      .ofm_retire_bank_i     (ofm_retire_bank),
      .ofm_retire_sent_i     (ofm_retire_sent),
      .ofm_retire_sat_i      (ofm_retire_sat),
      .ofm_retire_cut_i      (ofm_retire_cut),
      .cfg_commit_pulse_o    (cfg_commit_pulse)
  );

  // LINK INPUT
  amu_lnk u_lnk (
      .clk_i              (clk_i),
      .rst_ni             (core_rst_n),
      .lnk_data_i         (lnk_data_i),
      .lnk_ctrl_i         (lnk_ctrl_i),
      .tmg_phase_i        (tmg_phase),
      .tmg_bcid_i         (tmg_bcid),
      .tmg_run_i          (tmg_run),
      .tmg_resync_i       (tmg_resync),
      .cnt_snapshot_i     (cnt_snapshot),
      .cfgbus_valid_i     (lnk_cfgbus_valid),
      .cfgbus_ready_o     (lnk_cfgbus_ready),
      .cfgbus_write_i     (cfgbus_write),
      .cfgbus_addr_i      (cfgbus_addr),
      .cfgbus_wdata_i     (cfgbus_wdata),
      .cfgbus_rvalid_o    (lnk_cfgbus_rvalid),
      .cfgbus_rdata_o     (lnk_cfgbus_rdata),
      .lnk_evt_valid_o    (lnk_evt_valid),
      .lnk_evt_num_o      (lnk_evt_num),
      .lnk_evt_bcid_o     (lnk_evt_bcid),
      .lnk_evt_masked_o   (lnk_evt_masked),
      .lnk_evt_predicted_o(lnk_evt_predicted),
      .lnk_evt_restart_o  (lnk_evt_restart),
      .lnk_row_valid_o    (lnk_row_valid),
      .lnk_row_first_o    (lnk_row_first),
      .lnk_row_last_o     (lnk_row_last),
      .lnk_row_eta_o      (lnk_row_eta),
      .lnk_row_data_o     (lnk_row_data),
      .lnk_raw_data_o     (lnk_raw_data),
      .lnk_raw_ctrl_o     (lnk_raw_ctrl),
      .lnk_err_valid_o    (lnk_err_valid),
      .lnk_err_links_o    (lnk_err_links),
      .lnk_err_cut_o      (lnk_err_cut)
  );

  // CALIBRATION
  amu_cal u_cal (
      .clk_i             (clk_i),
      .rst_ni            (core_rst_n),
      .evt_valid_i       (cfg_evt_valid),
      .evt_bank_i        (cfg_evt_bank),
      .row_valid_i       (lnk_row_valid),
      .row_first_i       (lnk_row_first),
      .row_last_i        (lnk_row_last),
      .row_eta_i         (lnk_row_eta),
      .row_data_i        (lnk_row_data),
      .cfgbus_valid_i    (cal_cfgbus_valid),
      .cfgbus_ready_o    (cal_cfgbus_ready),
      .cfgbus_write_i    (cfgbus_write),
      .cfgbus_bank_i     (cfgbus_bank),
      .cfgbus_addr_i     (cfgbus_addr),
      .cfgbus_wdata_i    (cfgbus_wdata),
      .cfgbus_rvalid_o   (cal_cfgbus_rvalid),
      .cfgbus_rdata_o    (cal_cfgbus_rdata),
      .cfgbus_rerr_o     (cal_cfgbus_rerr),
      .ecc_scrub_en_i    (ecc_scrub_en),
      .ecc_scrub_period_i(ecc_scrub_period),
      .ecc_corrected_o   (cal_ecc_corrected),
      .ecc_writeback_o   (cal_ecc_writeback),
      .ecc_uncorr_count_o(cal_ecc_uncorr_count),
      .ecc_uncorr_bank_o (cal_ecc_uncorr_bank),
      .ecc_uncorr_word_o (cal_ecc_uncorr_word),
      .ecc_evt_err_o     (cal_ecc_evt_err),
      .clear_done_o      (cal_clear_done),
      .cal_row_valid_o   (cal_row_valid),
      .cal_row_first_o   (cal_row_first),
      .cal_row_last_o    (cal_row_last),
      .cal_row_eta_o     (cal_row_eta),
      .cal_row_bank_o    (cal_row_bank),
      .cal_row_data_o    (cal_row_data),
      .cal_row_satany_o  (cal_row_satany)
  );

  // WINDOW
  amu_lbf u_lbf (
      .clk_i      (clk_i),
      .rst_ni     (core_rst_n),
      .row_valid_i(cal_row_valid),
      .row_first_i(cal_row_first),
      .row_last_i (cal_row_last),
      .row_eta_i  (cal_row_eta),
      .row_bank_i (cal_row_bank),
      .row_data_i (cal_row_data),
      .win_valid_o(win_valid),
      .win_first_o(win_first),
      .win_last_o (win_last),
      .win_eta_o  (win_eta),
      .win_bank_o (win_bank),
      .win_full_o (win_full),
      .win_outer_o(win_outer)
  );

  // JET FINDER
  amu_jet u_jet (
      .clk_i             (clk_i),
      .rst_ni            (core_rst_n),
      .win_valid_i       (win_valid),
      .win_first_i       (win_first),
      .win_last_i        (win_last),
      .win_eta_i         (win_eta),
      .win_bank_i        (win_bank),
      .win_full_i        (win_full),
      .win_outer_i       (win_outer),
      .cfg_jet_seed_thr_i(cfg_jet_seed_thr),
      .jet_row_valid_o   (jet_row_valid),
      .jet_row_first_o   (jet_row_first),
      .jet_row_last_o    (jet_row_last),
      .jet_row_eta_o     (jet_row_eta),
      .jet_row_bank_o    (jet_row_bank),
      .jet_slot_valid_o  (jet_slot_valid),
      .jet_slot_phi_o    (jet_slot_phi),
      .jet_slot_sum_o    (jet_slot_sum),
      .jet_slot_strips_o (jet_slot_strips),
      .jet_slot_sat_o    (jet_slot_sat)
  );

  // PILE-UP AND JET CALIBRATION
  amu_pus u_pus (
      .clk_i             (clk_i),
      .rst_ni            (core_rst_n),
      .jet_row_valid_i   (jet_row_valid),
      .jet_row_first_i   (jet_row_first),
      .jet_row_last_i    (jet_row_last),
      .jet_row_eta_i     (jet_row_eta),
      .jet_row_bank_i    (jet_row_bank),
      .jet_slot_valid_i  (jet_slot_valid),
      .jet_slot_phi_i    (jet_slot_phi),
      .jet_slot_sum_i    (jet_slot_sum),
      .jet_slot_strips_i (jet_slot_strips),
      .jet_slot_sat_i    (jet_slot_sat),
      .cfg_pus_mode_i    (cfg_pus_mode),
      .cfgbus_valid_i    (pus_cfgbus_valid),
      .cfgbus_ready_o    (pus_cfgbus_ready),
      .cfgbus_write_i    (cfgbus_write),
      .cfgbus_bank_i     (cfgbus_bank),
      .cfgbus_addr_i     (cfgbus_addr),
      .cfgbus_wdata_i    (cfgbus_wdata),
      .cfgbus_rvalid_o   (pus_cfgbus_rvalid),
      .cfgbus_rdata_o    (pus_cfgbus_rdata),
      .cfgbus_rerr_o     (pus_cfgbus_rerr),
      .ecc_scrub_en_i    (ecc_scrub_en),
      .ecc_scrub_period_i(ecc_scrub_period),
      .ecc_corrected_o   (pus_ecc_corrected),
      .ecc_writeback_o   (pus_ecc_writeback),
      .ecc_uncorr_count_o(pus_ecc_uncorr_count),
      .ecc_uncorr_bank_o (pus_ecc_uncorr_bank),
      .ecc_uncorr_word_o (pus_ecc_uncorr_word),
      .ecc_evt_err_o     (pus_ecc_evt_err),
      .clear_done_o      (pus_clear_done),
      .pus_row_valid_o   (pus_row_valid),
      .pus_row_first_o   (pus_row_first),
      .pus_row_last_o    (pus_row_last),
      .pus_row_eta_o     (pus_row_eta),
      .pus_row_cand_o    (pus_row_cand)
  );

  // E/GAMMA FINDER
  amu_eg u_eg (
      .clk_i               (clk_i),
      .rst_ni              (core_rst_n),
      .win_valid_i         (win_valid),
      .win_first_i         (win_first),
      .win_last_i          (win_last),
      .win_eta_i           (win_eta),
      .win_bank_i          (win_bank),
      .win_full_i          (win_full),
      .cfg_eg_seed_thr_i   (cfg_eg_seed_thr),
      .cfg_eg_cluster_thr_i(cfg_eg_cluster_thr),
      .cfg_eg_had_max_i    (cfg_eg_had_max),
      .cfgbus_valid_i      (eg_cfgbus_valid),
      .cfgbus_ready_o      (eg_cfgbus_ready),
      .cfgbus_write_i      (cfgbus_write),
      .cfgbus_bank_i       (cfgbus_bank),
      .cfgbus_addr_i       (cfgbus_addr),
      .cfgbus_wdata_i      (cfgbus_wdata),
      .cfgbus_rvalid_o     (eg_cfgbus_rvalid),
      .cfgbus_rdata_o      (eg_cfgbus_rdata),
      .cfgbus_rerr_o       (eg_cfgbus_rerr),
      .ecc_scrub_en_i      (ecc_scrub_en),
      .ecc_scrub_period_i  (ecc_scrub_period),
      .ecc_corrected_o     (eg_ecc_corrected),
      .ecc_writeback_o     (eg_ecc_writeback),
      .ecc_uncorr_count_o  (eg_ecc_uncorr_count),
      .ecc_uncorr_bank_o   (eg_ecc_uncorr_bank),
      .ecc_uncorr_word_o   (eg_ecc_uncorr_word),
      .ecc_evt_err_o       (eg_ecc_evt_err),
      .clear_done_o        (eg_clear_done),
      .eg_row_valid_o      (eg_row_valid),
      .eg_row_first_o      (eg_row_first),
      .eg_row_last_o       (eg_row_last),
      .eg_row_eta_o        (eg_row_eta),
      .eg_row_cand_o       (eg_row_cand),
      .tau_valid_o         (tau_valid),
      .tau_first_o         (tau_first),
      .tau_last_o          (tau_last),
      .tau_eta_o           (tau_eta),
      .tau_bank_o          (tau_bank),
      .tau_slot_o          (tau_slot)
  );

  // E/GAMMA SORTER
  amu_srt #(
      .SLOTS (EG_SLOTS),
      .LIST_N(TOP_N)
  ) u_eg_srt (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_n),
      .row_valid_i (eg_row_valid),
      .row_first_i (eg_row_first),
      .row_last_i  (eg_row_last),
      .row_cand_i  (eg_row_cand),
      .list_valid_o(eg_list_valid),
      .list_o      (eg_list)
  );

  // TAU FINDER
  amu_tau u_tau (
      .clk_i             (clk_i),
      .rst_ni            (core_rst_n),
      .tau_valid_i       (tau_valid),
      .tau_first_i       (tau_first),
      .tau_last_i        (tau_last),
      .tau_eta_i         (tau_eta),
      .tau_bank_i        (tau_bank),
      .tau_slot_i        (tau_slot),
      .cfg_tau_seed_thr_i(cfg_tau_seed_thr),
      .cfg_tau_thr_i     (cfg_tau_thr),
      .cfg_tau_had_min_i (cfg_tau_had_min),
      .cfgbus_valid_i    (tau_cfgbus_valid),
      .cfgbus_ready_o    (tau_cfgbus_ready),
      .cfgbus_write_i    (cfgbus_write),
      .cfgbus_bank_i     (cfgbus_bank),
      .cfgbus_addr_i     (cfgbus_addr),
      .cfgbus_wdata_i    (cfgbus_wdata),
      .cfgbus_rvalid_o   (tau_cfgbus_rvalid),
      .cfgbus_rdata_o    (tau_cfgbus_rdata),
      .cfgbus_rerr_o     (tau_cfgbus_rerr),
      .ecc_scrub_en_i    (ecc_scrub_en),
      .ecc_scrub_period_i(ecc_scrub_period),
      .ecc_corrected_o   (tau_ecc_corrected),
      .ecc_writeback_o   (tau_ecc_writeback),
      .ecc_uncorr_count_o(tau_ecc_uncorr_count),
      .ecc_uncorr_bank_o (tau_ecc_uncorr_bank),
      .ecc_uncorr_word_o (tau_ecc_uncorr_word),
      .ecc_evt_err_o     (tau_ecc_evt_err),
      .clear_done_o      (tau_clear_done),
      .tau_row_valid_o   (tau_row_valid),
      .tau_row_first_o   (tau_row_first),
      .tau_row_last_o    (tau_row_last),
      .tau_row_eta_o     (tau_row_eta),
      .tau_row_cand_o    (tau_row_cand)
  );

  // TAU SORTER
  amu_srt #(
      .SLOTS (TAU_SLOTS),
      .LIST_N(TOP_N)
  ) u_tau_srt (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_n),
      .row_valid_i (tau_row_valid),
      .row_first_i (tau_row_first),
      .row_last_i  (tau_row_last),
      .row_cand_i  (tau_row_cand),
      .list_valid_o(tau_list_valid),
      .list_o      (tau_list)
  );

  // JET SORTER
  amu_srt #(
      .SLOTS (JET_SLOTS),
      .LIST_N(TOP_N)
  ) u_jet_srt (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_n),
      .row_valid_i (pus_row_valid),
      .row_first_i (pus_row_first),
      .row_last_i  (pus_row_last),
      .row_cand_i  (pus_row_cand),
      .list_valid_o(jet_list_valid),
      .list_o      (jet_list)
  );

  // LARGE-RADIUS FINDER
  amu_lrj u_lrj (
      .clk_i             (clk_i),
      .rst_ni            (core_rst_n),
      .cal_row_valid_i   (cal_row_valid),
      .cal_row_first_i   (cal_row_first),
      .cal_row_last_i    (cal_row_last),
      .cal_row_eta_i     (cal_row_eta),
      .cal_row_bank_i    (cal_row_bank),
      .cal_row_data_i    (cal_row_data),
      .tmg_resync_i      (tmg_resync),
      .cfg_lrj_seed_thr_i(cfg_lrj_seed_thr),
      .cfg_lrj_thr_i     (cfg_lrj_thr),
      .lrj_row_valid_o   (lrj_row_valid),
      .lrj_row_first_o   (lrj_row_first),
      .lrj_row_last_o    (lrj_row_last),
      .lrj_row_eta_o     (lrj_row_eta),
      .lrj_row_cand_o    (lrj_row_cand)
  );

  // LARGE-RADIUS SORTER
  // The row selection of the sorter takes TOP_N of its slots, so rows with
  // fewer slots are padded with empty words.
  generate
    if (LRJ_SRT_SLOTS > LRJ_SLOTS) begin : g_lrj_pad
      assign lrj_srt_cand = {{((LRJ_SRT_SLOTS - LRJ_SLOTS) * CAND_W) {1'b0}}, lrj_row_cand};
    end else begin : g_lrj_full
      assign lrj_srt_cand = lrj_row_cand;
    end
  endgenerate

  amu_srt #(
      .SLOTS (LRJ_SRT_SLOTS),
      .LIST_N(TOP_N)
  ) u_lrj_srt (
      .clk_i       (clk_i),
      .rst_ni      (core_rst_n),
      .row_valid_i (lrj_row_valid),
      .row_first_i (lrj_row_first),
      .row_last_i  (lrj_row_last),
      .row_cand_i  (lrj_srt_cand),
      .list_valid_o(lrj_list_valid),
      .list_o      (lrj_list)
  );

  // ENERGY SUMS
  amu_sum u_sum (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_n),
      .cal_row_valid_i(cal_row_valid),
      .cal_row_first_i(cal_row_first),
      .cal_row_last_i (cal_row_last),
      .cal_row_eta_i  (cal_row_eta),
      .cal_row_bank_i (cal_row_bank),
      .cal_row_data_i (cal_row_data),
      .pus_row_valid_i(pus_row_valid),
      .pus_row_first_i(pus_row_first),
      .pus_row_last_i (pus_row_last),
      .pus_row_eta_i  (pus_row_eta),
      .pus_row_cand_i (pus_row_cand),
      .cfg_sum_eta_i  (cfg_sum_eta),
      .cfg_ht_eta_i   (cfg_ht_eta),
      .cfg_ht_thr_i   (cfg_ht_thr),
      .sum_valid_o    (sum_valid),
      .sum_words_o    (sum_words)
  );

  // OUTPUT FRAMER
  amu_ofm u_ofm (
      .clk_i             (clk_i),
      .rst_ni            (core_rst_n),
      .evt_valid_i       (cfg_evt_valid),
      .evt_num_i         (cfg_evt_num),
      .evt_bcid_i        (cfg_evt_bcid),
      .evt_masked_i      (cfg_evt_masked),
      .evt_predicted_i   (cfg_evt_predicted),
      .evt_restart_i     (cfg_evt_restart),
      .evt_bank_i        (cfg_evt_bank),
      .evt_cfgid_i       (cfg_evt_cfgid),
      .lnk_err_valid_i   (lnk_err_valid),
      .lnk_err_links_i   (lnk_err_links),
      .lnk_err_cut_i     (lnk_err_cut),
      .cal_row_valid_i   (cal_row_valid),
      .cal_row_satany_i  (cal_row_satany),
      .cal_ecc_evt_err_i (cal_ecc_evt_err),
      .pus_ecc_evt_err_i (pus_ecc_evt_err),
      .eg_ecc_evt_err_i  (eg_ecc_evt_err),
      .tau_ecc_evt_err_i (tau_ecc_evt_err),
      .jet_list_valid_i  (jet_list_valid),
      .jet_list_i        (jet_list),
      .eg_list_valid_i   (eg_list_valid),
      .eg_list_i         (eg_list),
      .tau_list_valid_i  (tau_list_valid),
      .tau_list_i        (tau_list),
      .lrj_list_valid_i  (lrj_list_valid),
      .lrj_list_i        (lrj_list),
      .sum_valid_i       (sum_valid),
      .sum_words_i       (sum_words),
      .tmg_resync_i      (tmg_resync),
      .ofm_data_o        (ofm_data_o),
      .ofm_valid_o       (ofm_valid_o),
      .ofm_sof_o         (ofm_sof_o),
      .ofm_retire_valid_o(ofm_retire_valid),
      .ofm_retire_bank_o (ofm_retire_bank),
      .ofm_retire_sent_o (ofm_retire_sent),
      .ofm_retire_sat_o  (ofm_retire_sat),
      .ofm_retire_cut_o  (ofm_retire_cut)
  );

  // CROSS-TRIGGER AND SPY
  amu_dbg u_dbg (
      .clk_i          (clk_i),
      .rst_ni         (core_rst_n),
      .cfgbus_valid_i (dbg_cfgbus_valid),
      .cfgbus_ready_o (dbg_cfgbus_ready),
      .cfgbus_write_i (cfgbus_write),
      .cfgbus_addr_i  (cfgbus_addr),
      .cfgbus_wdata_i (cfgbus_wdata),
      .cfgbus_rvalid_o(dbg_cfgbus_rvalid),
      .cfgbus_rdata_o (dbg_cfgbus_rdata),
      .evt_valid_i    (cfg_evt_valid),
      .evt_num_i      (cfg_evt_num),
      .evt_bcid_i     (cfg_evt_bcid),
      .evt_masked_i   (cfg_evt_masked),
      .evt_predicted_i(cfg_evt_predicted),
      .evt_restart_i  (cfg_evt_restart),
      .evt_bank_i     (cfg_evt_bank),
      .evt_cfgid_i    (cfg_evt_cfgid),
      .row_valid_i    (lnk_row_valid),
      .raw_data_i     (lnk_raw_data),
      .raw_ctrl_i     (lnk_raw_ctrl),
      .lnk_err_valid_i(lnk_err_valid),
      .lnk_err_links_i(lnk_err_links),
      .lnk_err_cut_i  (lnk_err_cut),
      .commit_pulse_i (cfg_commit_pulse),
      .retire_valid_i (ofm_retire_valid),
      .retire_sent_i  (ofm_retire_sent),
      .retire_sat_i   (ofm_retire_sat),
      .tmg_accept_i   (tmg_accept_i),
      .ecc_irq_i      (ecc_irq),
      .ofm_data_i     (ofm_data_o),
      .ofm_valid_i    (ofm_valid_o[0]),
      .ofm_sof_i      (ofm_sof_o[0]),
      .cnt_snapshot_o (dbg_snapshot),
      .s_axi_awid_i   (s_axi_awid_i),
      .s_axi_awaddr_i (s_axi_awaddr_i),
      .s_axi_awlen_i  (s_axi_awlen_i),
      .s_axi_awsize_i (s_axi_awsize_i),
      .s_axi_awburst_i(s_axi_awburst_i),
      .s_axi_awvalid_i(s_axi_awvalid_i),
      .s_axi_awready_o(s_axi_awready_o),
      .s_axi_wdata_i  (s_axi_wdata_i),
      .s_axi_wstrb_i  (s_axi_wstrb_i),
      .s_axi_wlast_i  (s_axi_wlast_i),
      .s_axi_wvalid_i (s_axi_wvalid_i),
      .s_axi_wready_o (s_axi_wready_o),
      .s_axi_bid_o    (s_axi_bid_o),
      .s_axi_bresp_o  (s_axi_bresp_o),
      .s_axi_bvalid_o (s_axi_bvalid_o),
      .s_axi_bready_i (s_axi_bready_i),
      .s_axi_arid_i   (s_axi_arid_i),
      .s_axi_araddr_i (s_axi_araddr_i),
      .s_axi_arlen_i  (s_axi_arlen_i),
      .s_axi_arsize_i (s_axi_arsize_i),
      .s_axi_arburst_i(s_axi_arburst_i),
      .s_axi_arvalid_i(s_axi_arvalid_i),
      .s_axi_arready_o(s_axi_arready_o),
      .s_axi_rid_o    (s_axi_rid_o),
      .s_axi_rdata_o  (s_axi_rdata_o),
      .s_axi_rresp_o  (s_axi_rresp_o),
      .s_axi_rlast_o  (s_axi_rlast_o),
      .s_axi_rvalid_o (s_axi_rvalid_o),
      .s_axi_rready_i (s_axi_rready_i),
      .xtrig_req_o    (xtrig_req_o),
      .xtrig_ack_i    (xtrig_ack_i),
      .xtrig_req_i    (xtrig_req_i),
      .xtrig_ack_o    (xtrig_ack_o),
      .irq_o          (irq_o)
  );

endmodule
