`timescale 1ns / 1ps

module tb_cfg;

  `include "amu_defs.vh"

  import amu_dpi_pkg::*;

  import "DPI-C" function int unsigned cfg_tb_offset(input string name);
  import "DPI-C" function int unsigned cfg_tb_counter(input int index);
  import "DPI-C" function int unsigned cfg_tb_cal_seg(input int ring, input int segment);
  import "DPI-C" function int unsigned cfg_tb_tower_mask(input int ring, input int word);
  import "DPI-C" function int unsigned cfg_tb_jcal_seg0(input int ring, input int segment);
  import "DPI-C" function int unsigned cfg_tb_jcal_seg1(input int ring, input int segment);
  import "DPI-C" function int unsigned cfg_tb_eg_iso(input int bin, input int k);
  import "DPI-C" function int unsigned cfg_tb_tau_iso(input int bin, input int k);
  import "DPI-C" function int unsigned cfg_tb_link_live(input int link);
  import "DPI-C" function int unsigned cfg_tb_link_snap(input int link);

  localparam int COUNTERS = 22;
  localparam int C_EVENTS = 0;
  localparam int C_FRAMES = 1;
  localparam int C_COMMITS = 2;
  localparam int C_REFUSED_PENDING = 3;
  localparam int C_REFUSED_BUSY = 4;
  localparam int C_REFUSED_LATE = 5;
  localparam int C_REFUSED_CRC = 6;
  localparam int C_ACCEPTS = 7;
  localparam int C_RESYNCS = 8;
  localparam int C_ORBIT_ERRORS = 9;
  localparam int C_SATURATIONS = 10;
  localparam int C_DROPPED = 11;
  localparam int C_ROWS_CUT = 12;
  localparam int C_REFUSED_UNCORR = 13;
  localparam int C_ECC_CORRECTED = 14;  // group g at 14 + 2g
  localparam int C_ECC_UNCORR = 15;  // group g at 15 + 2g

  localparam int S_IDLE = 0;
  localparam int S_CHECKING = 1;
  localparam int S_ARMED = 2;

  localparam int O_NONE = 0;
  localparam int O_CHECKING = 1;
  localparam int O_ARMED = 2;
  localparam int O_SWITCHED = 3;
  localparam int O_WRITE_PENDING = 4;
  localparam int O_BUSY = 5;
  localparam int O_TOO_LATE = 6;
  localparam int O_CRC_MISMATCH = 7;
  localparam int O_UNCORRECTABLE = 8;

  localparam bit [1:0] OKAY = 2'b00;
  localparam bit [1:0] SLVERR = 2'b10;

  localparam int K_BAD = 0;
  localparam int K_CFG = 1;
  localparam int K_LNK = 2;
  localparam int K_SCALAR = 3;
  localparam int K_TABLE = 4;

  localparam int U_LNK = 0;
  localparam int U_CAL = 1;
  localparam int U_PUS = 2;
  localparam int U_EG = 3;
  localparam int U_TAU = 4;
  localparam int UNITS = 5;
  localparam int UNIT_WORDS = 1024;
  localparam int GROUPS = ECC_GROUPS;
  localparam bit [31:0] ECC_CTRL_FIELDS = 32'h00FF_FF01;
  localparam int MAX_ERRORS = 25;

  typedef struct {
    int kind;
    int unit;
    int unsigned unit_address;
    int index;  // scalar index or cfg register address
    bit [31:0] implemented;
    bit read_only;
    bit active_view;
  } decode_t;

  typedef struct {
    bit [31:0] num;
    bit [BCID_W-1:0] bcid;
    bit [NUM_LINKS-1:0] masked;
    bit predicted;
    bit restart;
  } record_t;

  typedef struct {
    record_t record;
    bit bank;
    bit [CFG_ID_W-1:0] cfgid;
    bit pulse;
  } tagged_t;

  typedef struct {
    bit bank;
    bit sent;
    bit sat;
    bit cut;
  } retire_t;

  // CLOCK AND RESET
  logic clk = 1'b0;
  logic rst_n = 1'b1;
  always #1.25 clk = ~clk;
  // the reset falls before the first clock edge, so that it acts asynchronously
  initial #1 rst_n = 1'b0;

  // DUT PORTS
  logic awvalid = 0;
  wire awready;
  logic [15:0] awaddr = 0;
  logic wvalid = 0;
  wire wready;
  logic [31:0] wdata = 0;
  logic [3:0] wstrb = 0;
  wire bvalid;
  logic bready = 0;
  wire [1:0] bresp;
  logic arvalid = 0;
  wire arready;
  logic [15:0] araddr = 0;
  wire rvalid;
  logic rready = 0;
  wire [31:0] rdata;
  wire [1:0] rresp;

  logic tmg_bc = 0;
  logic tmg_orbit = 0;
  logic tmg_accept = 0;
  logic tmg_resync_in = 0;
  wire [PHASE_W-1:0] tmg_phase;
  wire [BCID_W-1:0] tmg_bcid;
  wire tmg_run;
  wire tmg_resync_out;
  logic snapshot_in = 0;
  wire snapshot_out;

  logic lnk_evt_valid = 0;
  logic [EVT_NUM_W-1:0] lnk_evt_num = 0;
  logic [BCID_W-1:0] lnk_evt_bcid = 0;
  logic [NUM_LINKS-1:0] lnk_evt_masked = 0;
  logic lnk_evt_predicted = 0;
  logic lnk_evt_restart = 0;
  wire cfg_evt_valid;
  wire [EVT_NUM_W-1:0] cfg_evt_num;
  wire [BCID_W-1:0] cfg_evt_bcid;
  wire [NUM_LINKS-1:0] cfg_evt_masked;
  wire cfg_evt_predicted;
  wire cfg_evt_restart;
  wire cfg_evt_bank;
  wire [CFG_ID_W-1:0] cfg_evt_cfgid;

  wire bus_write;
  wire bus_bank;
  wire [CFGBUS_ADDR_W-1:0] bus_addr;
  wire [CFGBUS_DATA_W-1:0] bus_wdata;
  wire [UNITS-1:0] unit_valid;
  logic [UNITS-1:0] unit_ready;
  logic [UNITS-1:0] unit_rvalid = '0;
  logic [CFGBUS_DATA_W-1:0] unit_rdata[UNITS];
  logic cal_clear_done = 0;
  logic pus_clear_done = 0;
  logic eg_clear_done = 0;
  logic tau_clear_done = 0;

  // Table protection reports. The bench drives its own reports beside those
  // of the fake units, which count every bus read of a word marked bad.
  logic [UNITS-1:0] unit_rerr = '0;
  logic [GROUPS-1:0] ecc_corrected = '0;
  logic [GROUPS-1:0] ecc_writeback = '0;
  logic [ECC_COUNT_W-1:0] ecc_test_count[GROUPS] = '{default: '0};
  logic [GROUPS-1:0] ecc_test_bank = '0;
  logic [ECC_WORD_NUM_W-1:0] ecc_test_word[GROUPS] = '{default: '0};
  logic [GROUPS-1:0] ecc_bus_uncorr = '0;
  logic [GROUPS-1:0] ecc_bus_bank = '0;
  logic [ECC_WORD_NUM_W-1:0] ecc_bus_word[GROUPS] = '{default: '0};
  logic [ECC_COUNT_W-1:0] ecc_count[GROUPS];
  logic [GROUPS-1:0] ecc_bank;
  logic [ECC_WORD_NUM_W-1:0] ecc_word[GROUPS];
  wire ecc_scrub_en;
  wire [ECC_PERIOD_W-1:0] ecc_scrub_period;
  wire ecc_irq;

  always_comb begin
    for (int group = 0; group < GROUPS; group++) begin
      ecc_count[group] = ecc_test_count[group] + ECC_COUNT_W'(ecc_bus_uncorr[group]);
      ecc_bank[group] = ecc_test_count[group] != 0 ? ecc_test_bank[group] : ecc_bus_bank[group];
      ecc_word[group] = ecc_test_count[group] != 0 ? ecc_test_word[group] : ecc_bus_word[group];
    end
  end

  // The debug block is not modelled here. It takes every request and reads
  // as zero, and the bench touches its range only in the SLVERR test.
  wire dbg_valid;
  logic [CFGBUS_RD_LAT-1:0] dbg_read_pipe;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) dbg_read_pipe <= '0;
    else dbg_read_pipe <= {dbg_read_pipe[CFGBUS_RD_LAT-2:0], dbg_valid & !bus_write};
  end

  wire [2*JET_SEED_THR_W-1:0] jet_seed_thr;
  wire [1:0] pus_mode;
  wire [19:0] eg_seed_thr;
  wire [27:0] eg_cluster_thr;
  wire [5:0] eg_had_max;
  wire [4*ETA_W-1:0] sum_eta;
  wire [4*ETA_W-1:0] ht_eta;
  wire [31:0] ht_thr;
  wire [2*TAU_SEED_THR_W-1:0] tau_seed_thr;
  wire [2*TAU_THR_W-1:0] tau_thr;
  wire [2*TAU_HAD_MIN_W-1:0] tau_had_min;
  wire [2*LRJ_SEED_THR_W-1:0] lrj_seed_thr;
  wire [2*LRJ_THR_W-1:0] lrj_thr;

  logic retire_valid = 0;
  logic retire_bank = 0;
  logic retire_sent = 0;
  logic retire_sat = 0;
  logic retire_cut = 0;
  wire commit_pulse;

  amu_cfg u_dut (
      .clk_i              (clk),
      .rst_ni             (rst_n),
      .s_axil_awvalid_i   (awvalid),
      .s_axil_awready_o   (awready),
      .s_axil_awaddr_i    (awaddr),
      .s_axil_awprot_i    (3'd0),
      .s_axil_wvalid_i    (wvalid),
      .s_axil_wready_o    (wready),
      .s_axil_wdata_i     (wdata),
      .s_axil_wstrb_i     (wstrb),
      .s_axil_bvalid_o    (bvalid),
      .s_axil_bready_i    (bready),
      .s_axil_bresp_o     (bresp),
      .s_axil_arvalid_i   (arvalid),
      .s_axil_arready_o   (arready),
      .s_axil_araddr_i    (araddr),
      .s_axil_arprot_i    (3'd0),
      .s_axil_rvalid_o    (rvalid),
      .s_axil_rready_i    (rready),
      .s_axil_rdata_o     (rdata),
      .s_axil_rresp_o     (rresp),
      .tmg_bc_i           (tmg_bc),
      .tmg_orbit_i        (tmg_orbit),
      .tmg_accept_i       (tmg_accept),
      .tmg_resync_i       (tmg_resync_in),
      .tmg_phase_o        (tmg_phase),
      .tmg_bcid_o         (tmg_bcid),
      .tmg_run_o          (tmg_run),
      .tmg_resync_o       (tmg_resync_out),
      .cnt_snapshot_i     (snapshot_in),
      .cnt_snapshot_o     (snapshot_out),
      .lnk_evt_valid_i    (lnk_evt_valid),
      .lnk_evt_num_i      (lnk_evt_num),
      .lnk_evt_bcid_i     (lnk_evt_bcid),
      .lnk_evt_masked_i   (lnk_evt_masked),
      .lnk_evt_predicted_i(lnk_evt_predicted),
      .lnk_evt_restart_i  (lnk_evt_restart),
      .cfg_evt_valid_o    (cfg_evt_valid),
      .cfg_evt_num_o      (cfg_evt_num),
      .cfg_evt_bcid_o     (cfg_evt_bcid),
      .cfg_evt_masked_o   (cfg_evt_masked),
      .cfg_evt_predicted_o(cfg_evt_predicted),
      .cfg_evt_restart_o  (cfg_evt_restart),
      .cfg_evt_bank_o     (cfg_evt_bank),
      .cfg_evt_cfgid_o    (cfg_evt_cfgid),
      .cfgbus_write_o     (bus_write),
      .cfgbus_bank_o      (bus_bank),
      .cfgbus_addr_o      (bus_addr),
      .cfgbus_wdata_o     (bus_wdata),
      .lnk_cfgbus_valid_o (unit_valid[U_LNK]),
      .lnk_cfgbus_ready_i (unit_ready[U_LNK]),
      .lnk_cfgbus_rvalid_i(unit_rvalid[U_LNK]),
      .lnk_cfgbus_rdata_i (unit_rdata[U_LNK]),
      .cal_cfgbus_valid_o (unit_valid[U_CAL]),
      .cal_cfgbus_ready_i (unit_ready[U_CAL]),
      .cal_cfgbus_rvalid_i(unit_rvalid[U_CAL]),
      .cal_cfgbus_rerr_i(unit_rerr[U_CAL]),
      .cal_cfgbus_rdata_i (unit_rdata[U_CAL]),
      .pus_cfgbus_valid_o (unit_valid[U_PUS]),
      .pus_cfgbus_ready_i (unit_ready[U_PUS]),
      .pus_cfgbus_rvalid_i(unit_rvalid[U_PUS]),
      .pus_cfgbus_rerr_i(unit_rerr[U_PUS]),
      .pus_cfgbus_rdata_i (unit_rdata[U_PUS]),
      .eg_cfgbus_valid_o  (unit_valid[U_EG]),
      .eg_cfgbus_ready_i  (unit_ready[U_EG]),
      .eg_cfgbus_rvalid_i (unit_rvalid[U_EG]),
      .eg_cfgbus_rerr_i(unit_rerr[U_EG]),
      .eg_cfgbus_rdata_i  (unit_rdata[U_EG]),
      .tau_cfgbus_valid_o (unit_valid[U_TAU]),
      .tau_cfgbus_ready_i (unit_ready[U_TAU]),
      .tau_cfgbus_rvalid_i(unit_rvalid[U_TAU]),
      .tau_cfgbus_rerr_i(unit_rerr[U_TAU]),
      .tau_cfgbus_rdata_i (unit_rdata[U_TAU]),
      .dbg_cfgbus_valid_o (dbg_valid),
      .dbg_cfgbus_ready_i (1'b1),
      .dbg_cfgbus_rvalid_i(dbg_read_pipe[CFGBUS_RD_LAT-1]),
      .dbg_cfgbus_rdata_i ('0),
      .cal_clear_done_i   (cal_clear_done),
      .pus_clear_done_i   (pus_clear_done),
      .eg_clear_done_i    (eg_clear_done),
      .tau_clear_done_i   (tau_clear_done),
      .ecc_scrub_en_o(ecc_scrub_en),
      .ecc_scrub_period_o(ecc_scrub_period),
      .cal_ecc_corrected_i(ecc_corrected[0]),
      .cal_ecc_writeback_i(ecc_writeback[0]),
      .cal_ecc_uncorr_count_i(ecc_count[0]),
      .cal_ecc_uncorr_bank_i(ecc_bank[0]),
      .cal_ecc_uncorr_word_i(ecc_word[0]),
      .pus_ecc_corrected_i(ecc_corrected[1]),
      .pus_ecc_writeback_i(ecc_writeback[1]),
      .pus_ecc_uncorr_count_i(ecc_count[1]),
      .pus_ecc_uncorr_bank_i(ecc_bank[1]),
      .pus_ecc_uncorr_word_i(ecc_word[1]),
      .eg_ecc_corrected_i(ecc_corrected[2]),
      .eg_ecc_writeback_i(ecc_writeback[2]),
      .eg_ecc_uncorr_count_i(ecc_count[2]),
      .eg_ecc_uncorr_bank_i(ecc_bank[2]),
      .eg_ecc_uncorr_word_i(ecc_word[2]),
      .tau_ecc_corrected_i(ecc_corrected[3]),
      .tau_ecc_writeback_i(ecc_writeback[3]),
      .tau_ecc_uncorr_count_i(ecc_count[3]),
      .tau_ecc_uncorr_bank_i(ecc_bank[3]),
      .tau_ecc_uncorr_word_i(ecc_word[3]),
      .ecc_irq_o(ecc_irq),
      .cfg_jet_seed_thr_o (jet_seed_thr),
      .cfg_pus_mode_o     (pus_mode),
      .cfg_eg_seed_thr_o  (eg_seed_thr),
      .cfg_eg_cluster_thr_o(eg_cluster_thr),
      .cfg_eg_had_max_o   (eg_had_max),
      .cfg_sum_eta_o      (sum_eta),
      .cfg_ht_eta_o       (ht_eta),
      .cfg_ht_thr_o       (ht_thr),
      .cfg_tau_seed_thr_o (tau_seed_thr),
      .cfg_tau_thr_o      (tau_thr),
      .cfg_tau_had_min_o  (tau_had_min),
      .cfg_lrj_seed_thr_o (lrj_seed_thr),
      .cfg_lrj_thr_o      (lrj_thr),
      .ofm_retire_valid_i (retire_valid),
      .ofm_retire_bank_i  (retire_bank),
      .ofm_retire_sent_i  (retire_sent),
      .ofm_retire_sat_i   (retire_sat),
      .ofm_retire_cut_i   (retire_cut),
      .cfg_commit_pulse_o (commit_pulse)
  );

  // BENCH STATE
  string test_name;
  int errors = 0;
  int checks = 0;
  longint cycle = 0;
  longint watchdog = 2000000;
  longint reset_cycle = 0;

  // fake units
  bit [31:0] unit_mem[UNITS][2][UNIT_WORDS];
  bit bad_mem[UNITS][2][UNIT_WORDS];  // word placed as uncorrectable, cleared by a write
  bit [31:0] lnk_init[UNIT_WORDS];
  bit [UNITS-1:0] read_pipe[CFGBUS_RD_LAT-1];
  bit [31:0] read_data_pipe[CFGBUS_RD_LAT-1];
  bit read_err_pipe[CFGBUS_RD_LAT-1];
  bit [ECC_WORD_NUM_W:0] read_word_pipe[CFGBUS_RD_LAT-1];  // bank and word
  bit stall_writes[UNITS];
  bit stall_active_reads = 1'b1;
  bit stall_random[UNITS];
  bit pipe_bank = 1'b0;  // bank the fake pipeline reads
  longint unit_write_taken[UNITS];
  int clear_delay = 40;
  longint last_scalar_write = -100;
  localparam int PARAM_SETTLE = 2;

  // host port bookkeeping
  int aw_count = 0;
  int w_count = 0;
  int b_count = 0;
  int ar_count = 0;
  int r_count = 0;
  bit aw_open = 0;
  bit w_open = 0;
  bit [15:0] aw_addr_q;
  bit [31:0] w_data_q;
  bit [3:0] w_strb_q;
  longint last_accept = -1;
  bit [1:0] b_expect[$];
  bit [1:0] last_bresp;
  bit [31:0] last_rdata;
  bit [1:0] last_rresp;
  bit [15:0] ar_addr_q[$];
  longint ar_cycle_q[$];
  bit read_dont_care = 1'b0;
  int unit_writes_accepted = 0;
  int unit_writes_taken = 0;
  int barrier_need[$];  // unit writes accepted before each open read
  int b_ready_percent = 70;
  int r_ready_percent = 70;
  int host_delay_max = 3;

  // stimulus schedules
  record_t record_at[longint];
  retire_t retire_at[longint];
  bit accept_at[longint];
  bit resync_at[longint];
  bit orbit_at[longint];
  bit snapshot_at[longint];
  bit bc_enable = 1'b1;
  int retire_lag = 120;
  int sat_percent = 30;
  int cut_percent = 20;
  bit retire_drop = 1'b0;
  bit auto_records = 1'b0;
  bit [31:0] auto_number = 0;
  bit auto_predicted = 1'b0;
  int auto_phase = LNK_WINDOW_RESET + LNK_DLY;

  // REFERENCE STATE
  bit [31:0] ref_mem[UNITS][2][UNIT_WORDS];
  bit [31:0] scalar[2][CFG_SCALAR_WORDS];
  bit active;
  int state;
  int outcome;
  bit [31:0] commit_event;
  bit [31:0] commit_reg;
  bit commit_reg_known;  // COMMIT readback after a refused write is not specified
  bit read_free;
  bit [31:0] bank_crc;
  bit [31:0] computed_crc;
  bit [31:0] check_crc;
  bit check_uncorr;
  bit [31:0] ecc_ctrl;
  bit [2*GROUPS-1:0] ecc_status;
  bit ecc_addr_valid;
  bit [31:0] ecc_addr;
  bit ecc_irq_due;
  longint last_ctrl_write = -100;
  longint check_end;
  int inflight[2];
  bit [31:0] counter[COUNTERS];
  bit [31:0] snap[COUNTERS];
  bit entered_valid;
  bit [31:0] entered_num;
  int pending_banked;
  bit sweep_done;
  bit running;
  longint run_from;  // cycle from which tmg_run is due
  longint run_until;
  bit timing_known;
  int phase;
  int bcid;
  int strobes_since;
  bit orbit_first;
  tagged_t tag_expect[longint];
  int refusal_at[longint];
  int snapshot_requests = 0;
  int snapshot_pulses = 0;
  longint snapshot_due[$];

  // HELPERS
  function automatic void fail(string text);
    errors++;
    if (errors <= MAX_ERRORS) $error("cycle %0d: %s", cycle, text);
  endfunction

  function automatic bit serial_ge(bit [31:0] a, bit [31:0] b);
    bit [31:0] difference = a - b;
    return difference[31] == 1'b0;
  endfunction

  function automatic void bump(int index);
    if (counter[index] != '1) counter[index]++;
  endfunction

  function automatic void add_count(int index, int amount);
    longint sum = longint'(counter[index]) + amount;
    counter[index] = sum > 32'hFFFF_FFFF ? 32'hFFFF_FFFF : 32'(sum);
  endfunction

  function automatic int unit_group(int unit);
    case (unit)
      U_CAL: return 0;
      U_PUS: return 1;
      U_EG: return 2;
      default: return 3;
    endcase
  endfunction

  function automatic bit [31:0] scalar_implemented(int index);
    case (index)
      0: return 32'h7FFF;
      1: return 32'h1;
      2, 3: return 32'h3FF;
      4: return 32'h3FFF;
      5: return 32'h7;
      6, 7: return 32'h3F3F;
      8: return 32'hFFFF;
      9: return 32'h3FF;
      10: return 32'h3FFF;
      11: return 32'h7;
      12: return 32'h3FFF;
      default: return 32'hFFFF;
    endcase
  endfunction

  function automatic decode_t decode(int unsigned address);
    decode_t d;
    int unsigned offset;
    d = '{kind: K_BAD, default: 0};
    d.implemented = '1;
    if (address < 'h400) begin
      d.kind = K_CFG;
      d.index = address;
      if (address == cfg_tb_offset("COMMIT") || address == cfg_tb_offset("BANK_CRC")
          || address == cfg_tb_offset("SNAPSHOT") || address == cfg_tb_offset("ECC_CTRL")
          || address == cfg_tb_offset("ECC_STATUS") || address == cfg_tb_offset("ECC_ERROR_ADDR"))
        d.read_only = 1'b0;
      else d.read_only = 1'b1;
      if (address <= cfg_tb_offset("ECC_ERROR_ADDR")) return d;
      for (int index = 0; index < COUNTERS; index++) begin
        if (address == cfg_tb_offset("CNT_LIVE") + cfg_tb_counter(index)) return d;
        if (address == cfg_tb_offset("CNT_SNAP") + cfg_tb_counter(index)) return d;
      end
      d.kind = K_BAD;
      return d;
    end
    if (address < 'h1000) begin
      bit ok = 1'b0;
      if (address >= cfg_tb_offset("LNK_WINDOW") && address <= cfg_tb_offset("LNK_LAST_EVENT")) ok = 1;
      for (int link = 0; link < NUM_LINKS; link++) begin
        if (address >= cfg_tb_link_live(link) && address < cfg_tb_link_live(link) + 16) ok = 1;
        if (address >= cfg_tb_link_snap(link) && address < cfg_tb_link_snap(link) + 12) ok = 1;
      end
      if (!ok) return d;
      d.kind = K_LNK;
      d.unit = U_LNK;
      d.unit_address = (address - 'h400) >> 2;
      d.read_only = address != cfg_tb_offset("LNK_WINDOW");
      return d;
    end
    if (address < cfg_tb_offset("BANK_SHADOW")) return d;
    d.active_view = address >= cfg_tb_offset("BANK_ACTIVE");
    d.read_only = d.active_view;
    offset = address & 'h3FFF;
    if (offset <= cfg_tb_offset("B_LRJ_THR")) begin
      d.kind = K_SCALAR;
      d.index = offset >> 2;
      d.implemented = scalar_implemented(d.index);
    end else if (offset >= cfg_tb_cal_seg(0, 0) && offset < cfg_tb_cal_seg(NUM_ROWS, 0)) begin
      d.kind = K_TABLE;
      d.unit = U_CAL;
      d.unit_address = (offset - cfg_tb_cal_seg(0, 0)) >> 2;
      d.implemented = 32'h7FFF_FFFF;
    end else if (offset >= cfg_tb_tower_mask(0, 0) && offset < cfg_tb_tower_mask(NUM_ROWS, 0)) begin
      if (((offset >> 2) & 3) == 3) return d;
      d.kind = K_TABLE;
      d.unit = U_CAL;
      d.unit_address = 'h200 + ((offset - cfg_tb_tower_mask(0, 0)) >> 2);
      d.implemented = ((offset >> 2) & 3) == 2 ? 32'hFF : '1;
    end else if (offset >= cfg_tb_jcal_seg0(0, 0) && offset < cfg_tb_jcal_seg0(NUM_ROWS, 0)) begin
      d.kind = K_TABLE;
      d.unit = U_PUS;
      d.unit_address = (offset - cfg_tb_jcal_seg0(0, 0)) >> 2;
      d.implemented = d.unit_address[0] ? 32'hFFFF : 32'h1FFF_FFFF;
    end else if (offset >= cfg_tb_eg_iso(0, 0) && offset < cfg_tb_eg_iso(EG_ETA_BINS, 0)) begin
      d.kind = K_TABLE;
      d.unit = U_EG;
      d.unit_address = (offset - cfg_tb_eg_iso(0, 0)) >> 2;
      d.implemented = 32'hFFFF;
    end else if (offset >= cfg_tb_tau_iso(0, 0) && offset < cfg_tb_tau_iso(EG_ETA_BINS, 0)) begin
      d.kind = K_TABLE;
      d.unit = U_TAU;
      d.unit_address = (offset - cfg_tb_tau_iso(0, 0)) >> 2;
      d.implemented = 32'hFFFF;
    end
    return d;
  endfunction

  // Shadow words in CRC order, host offsets
  function automatic void crc_order(ref int unsigned order[$]);
    order.delete();
    for (int unsigned offset = cfg_tb_offset("B_CONFIG_ID"); offset <= cfg_tb_offset("B_LRJ_THR");
         offset += 4)
      order.push_back(offset);
    for (int ring = 0; ring < NUM_ROWS; ring++)
      for (int segment = 0; segment < CAL_SEGMENTS; segment++) order.push_back(cfg_tb_cal_seg(ring, segment));
    for (int ring = 0; ring < NUM_ROWS; ring++)
      for (int word = 0; word < CAL_MASK_WORDS; word++) order.push_back(cfg_tb_tower_mask(ring, word));
    for (int ring = 0; ring < NUM_ROWS; ring++)
      for (int segment = 0; segment < JCAL_SEGMENTS; segment++) begin
        order.push_back(cfg_tb_jcal_seg0(ring, segment));
        order.push_back(cfg_tb_jcal_seg1(ring, segment));
      end
    for (int bin = 0; bin < EG_ETA_BINS; bin++)
      for (int k = 0; k < EG_ET_BINS; k++) order.push_back(cfg_tb_eg_iso(bin, k));
    for (int bin = 0; bin < EG_ETA_BINS; bin++)
      for (int k = 0; k < EG_ET_BINS; k++) order.push_back(cfg_tb_tau_iso(bin, k));
  endfunction

  function automatic bit [31:0] bank_word(bit bank, int unsigned offset);
    decode_t d = decode(cfg_tb_offset("BANK_SHADOW") + offset);
    if (d.kind == K_SCALAR) return scalar[bank][d.index];
    if (bad_mem[d.unit][bank][d.unit_address]) return 0;
    return ref_mem[d.unit][bank][d.unit_address];
  endfunction

  function automatic bit bank_uncorr_of(bit bank);
    int unsigned order[$];
    crc_order(order);
    foreach (order[index]) begin
      decode_t d = decode(cfg_tb_offset("BANK_SHADOW") + order[index]);
      if (d.kind == K_TABLE && bad_mem[d.unit][bank][d.unit_address]) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit [31:0] bank_crc_of(bit bank);
    int unsigned order[$];
    bit [31:0] crc = 0;
    crc_order(order);
    if (order.size() != CFG_CRC_WORDS) fail($sformatf("CRC order has %0d words", order.size()));
    foreach (order[index]) crc = amu_dpi_crc32_word(crc, 64'(bank_word(bank, order[index])), 4);
    return crc;
  endfunction

  function automatic bit shadow_locked();
    return state != S_IDLE || inflight[!active] != 0;
  endfunction

  // The lock and BUSY of a write are those of the cycle's start. A retire,
  // check end or switch in the cycle of acceptance acts from the next cycle.
  bit locked_at_start;

  function automatic bit [31:0] status_value();
    bit [31:0] value = 0;
    value[0] = sweep_done;
    value[1] = running;
    value[2] = active;
    value[3] = !shadow_locked();
    value[5:4] = state;
    return value;
  endfunction

  // REFERENCE: HOST ACCESSES
  function automatic bit [31:0] reference_read(int unsigned address, output bit [1:0] resp);
    decode_t d = decode(address);
    resp = OKAY;
    case (d.kind)
      K_BAD: begin
        resp = SLVERR;
        return 0;
      end
      K_LNK: return ref_mem[U_LNK][0][d.unit_address];
      K_SCALAR: return scalar[d.active_view ? active : !active][d.index];
      K_TABLE: begin
        if (bad_mem[d.unit][d.active_view ? active : !active][d.unit_address]) begin
          resp = SLVERR;
          return 0;
        end
        return ref_mem[d.unit][d.active_view ? active : !active][d.unit_address];
      end
      default: begin
        for (int index = 0; index < COUNTERS; index++) begin
          if (address == cfg_tb_offset("CNT_LIVE") + cfg_tb_counter(index)) return counter[index];
          if (address == cfg_tb_offset("CNT_SNAP") + cfg_tb_counter(index)) return snap[index];
        end
        if (address == cfg_tb_offset("ID")) return cfg_tb_offset("ID_VALUE");
        if (address == cfg_tb_offset("BUILD")) return NUM_ROWS | (SLOT_CYCLES << 8) | (TOP_N << 16);
        if (address == cfg_tb_offset("STATUS")) return status_value();
        if (address == cfg_tb_offset("COMMIT_STATUS")) return outcome;
        if (address == cfg_tb_offset("COMMIT")) begin
          if (!commit_reg_known) read_free = 1'b1;
          return commit_reg;
        end
        if (address == cfg_tb_offset("BANK_CRC")) return bank_crc;
        if (address == cfg_tb_offset("COMPUTED_CRC")) return computed_crc;
        if (address == cfg_tb_offset("INFLIGHT")) return inflight[0] | (inflight[1] << 8);
        if (address == cfg_tb_offset("ECC_CTRL")) return ecc_ctrl;
        if (address == cfg_tb_offset("ECC_STATUS")) return 32'(ecc_status);
        if (address == cfg_tb_offset("ECC_ERROR_ADDR")) return ecc_addr_valid ? ecc_addr | 32'h8000_0000 : 0;
        return 0;  // SNAPSHOT
      end
    endcase
  endfunction

  function automatic void take_snapshot(longint at);
    snap = counter;
    snapshot_requests++;
    snapshot_due.push_back(at);
  endfunction

  function automatic void refuse(int code);
    outcome = code;
    commit_reg_known = 1'b0;
    case (code)
      O_WRITE_PENDING: bump(C_REFUSED_PENDING);
      O_BUSY: bump(C_REFUSED_BUSY);
      O_TOO_LATE: bump(C_REFUSED_LATE);
      O_UNCORRECTABLE: bump(C_REFUSED_UNCORR);
      default: bump(C_REFUSED_CRC);
    endcase
  endfunction

  // A refusal at acceptance shows from cycle a + 3 like any other write, so
  // it is entered at the end of cycle a + 2, ahead of that cycle's decision.
  function automatic void refuse_later(int code, longint at);
    commit_reg_known = 1'b0;
    refusal_at[at+2] = code;
  endfunction

  function automatic bit [1:0] reference_write(int unsigned address, bit [31:0] data, bit [3:0] strb,
                                               longint at);
    decode_t d = decode(address);
    if (d.kind == K_BAD || strb != 4'hF || d.read_only) return SLVERR;
    case (d.kind)
      K_LNK: begin
        ref_mem[U_LNK][0][d.unit_address] = data;
        unit_writes_accepted++;
      end
      K_SCALAR: begin
        if (locked_at_start) return SLVERR;
        scalar[!active][d.index] = data & d.implemented;
        last_scalar_write = at;
      end
      K_TABLE: begin
        if (locked_at_start) return SLVERR;
        ref_mem[d.unit][!active][d.unit_address] = data & d.implemented;
        pending_banked++;
        unit_writes_accepted++;
      end
      default: begin
        if (address == cfg_tb_offset("BANK_CRC")) begin
          if (locked_at_start) return SLVERR;
          bank_crc = data;
        end else if (address == cfg_tb_offset("SNAPSHOT")) begin
          if (data[0]) take_snapshot(at);
        end else if (address == cfg_tb_offset("ECC_CTRL")) begin
          ecc_ctrl = data & ECC_CTRL_FIELDS;
          last_ctrl_write = at;
        end else if (address == cfg_tb_offset("ECC_STATUS")) begin
          ecc_status &= ~data[2*GROUPS-1:0];
        end else if (address == cfg_tb_offset("ECC_ERROR_ADDR")) begin
          if (data[31]) ecc_addr_valid = 1'b0;
        end else begin
          commit_reg = data;
          commit_reg_known = 1'b1;
          if (pending_banked > 0) refuse_later(O_WRITE_PENDING, at);
          else if (locked_at_start) refuse_later(O_BUSY, at);
          else if (entered_valid && serial_ge(entered_num, data)) refuse_later(O_TOO_LATE, at);
          else begin
            state = S_CHECKING;
            outcome = O_CHECKING;
            commit_event = data;
            check_end = at + CFG_CHECK_CYCLES;
            check_crc = bank_crc_of(!active);
            check_uncorr = bank_uncorr_of(!active);
          end
        end
      end
    endcase
    return OKAY;
  endfunction

  // REFERENCE: EVENTS AND TIMING
  function automatic void reference_tag(record_t record, longint at);
    tagged_t entry;
    entry.pulse = 1'b0;
    if (!record.predicted) begin
      if (state == S_ARMED && serial_ge(record.num, commit_event)) begin
        active = !active;
        state = S_IDLE;
        outcome = O_SWITCHED;
        bump(C_COMMITS);
        entry.pulse = 1'b1;
      end
      entered_valid = 1'b1;
      entered_num = record.num;
    end
    bump(C_EVENTS);
    inflight[active]++;
    entry.record = record;
    entry.bank = active;
    entry.cfgid = CFG_ID_W'(scalar[active][0]);
    tag_expect[at+CFG_TAG_DLY] = entry;
  endfunction

  function automatic void reference_reset();
    foreach (ref_mem[unit, bank, address]) ref_mem[unit][bank][address] = 0;
    foreach (lnk_init[address]) ref_mem[U_LNK][0][address] = lnk_init[address];
    foreach (scalar[bank, index]) scalar[bank][index] = 0;
    active = 1'b0;
    state = S_IDLE;
    outcome = O_NONE;
    commit_event = 0;
    commit_reg = 0;
    commit_reg_known = 1'b1;
    bank_crc = 0;
    computed_crc = 0;
    check_end = -1;
    check_uncorr = 1'b0;
    ecc_ctrl = cfg_tb_offset("ECC_CTRL_RESET");
    ecc_status = '0;
    ecc_addr_valid = 1'b0;
    ecc_addr = 0;
    ecc_irq_due = 1'b0;
    last_ctrl_write = -100;
    inflight = '{0, 0};
    foreach (counter[index]) begin
      counter[index] = 0;
      snap[index] = 0;
    end
    entered_valid = 1'b0;
    entered_num = 0;
    pending_banked = 0;
    unit_writes_accepted = 0;
    unit_writes_taken = 0;
    barrier_need.delete();
    sweep_done = 1'b0;
    running = 1'b0;
    run_from = -1;
    run_until = -1;
    timing_known = 1'b0;
    orbit_first = 1'b1;
    strobes_since = 0;
    tag_expect.delete();
    refusal_at.delete();
    b_expect.delete();
    ar_addr_q.delete();
    ar_cycle_q.delete();
    snapshot_due.delete();
    snapshot_requests = 0;
    snapshot_pulses = 0;
    aw_open = 0;
    w_open = 0;
  endfunction

  // FAKE UNIT READY
  always_comb begin
    for (int unit = 0; unit < UNITS; unit++) begin
      unit_ready[unit] = 1'b1;
      if (unit_valid[unit] && bus_write && stall_writes[unit]) unit_ready[unit] = 1'b0;
      if (unit != U_LNK && unit_valid[unit] && !bus_write && bus_bank == pipe_bank
          && stall_active_reads && stall_random[unit])
        unit_ready[unit] = 1'b0;
    end
  end

  // CYCLE LOOP
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      unit_rvalid <= '0;
      foreach (unit_rdata[unit]) unit_rdata[unit] <= '0;
      foreach (read_pipe[stage]) read_pipe[stage] = '0;
      cal_clear_done <= 1'b0;
      pus_clear_done <= 1'b0;
      eg_clear_done <= 1'b0;
      tau_clear_done <= 1'b0;
      foreach (unit_mem[unit, bank, address]) begin
        unit_mem[unit][bank][address] = unit == U_LNK && bank == 0 ? lnk_init[address] : 0;
        bad_mem[unit][bank][address] = 1'b0;
      end
      unit_rerr <= '0;
      ecc_bus_uncorr <= '0;
      cycle <= cycle + 1;
    end else begin
      automatic longint now = cycle;
      automatic longint next = now + 1;
      automatic bit clear_done = cal_clear_done && pus_clear_done && tau_clear_done;

      locked_at_start = shadow_locked();

      // SWEEP AND HANDSHAKES CLOSED
      if (!clear_done && (awready || wready || arready)) fail("host ready before clear_done");
      if (clear_done && !sweep_done) sweep_done = 1'b1;

      // OUTPUT CHECKS OF THIS CYCLE
      if (tag_expect.exists(now)) begin
        automatic tagged_t want = tag_expect[now];
        checks++;
        if (cfg_evt_valid !== 1'b1) fail($sformatf("no tagged record for event %0d", want.record.num));
        else if (cfg_evt_num !== want.record.num || cfg_evt_bcid !== want.record.bcid
                 || cfg_evt_masked !== want.record.masked
                 || cfg_evt_predicted !== want.record.predicted
                 || cfg_evt_restart !== want.record.restart || cfg_evt_bank !== want.bank
                 || cfg_evt_cfgid !== want.cfgid)
          fail($sformatf(
               "tagged record: seen num %0d bank %0d cfgid %0h pred %0d, expected num %0d bank %0d cfgid %0h pred %0d",
               cfg_evt_num, cfg_evt_bank, cfg_evt_cfgid, cfg_evt_predicted, want.record.num,
               want.bank, want.cfgid, want.record.predicted));
        if (commit_pulse !== want.pulse)
          fail($sformatf("commit pulse %b with event %0d, expected %b", commit_pulse,
                         want.record.num, want.pulse));
        if (cfg_evt_valid === 1'b1) pipe_bank <= cfg_evt_bank;
        tag_expect.delete(now);
      end else begin
        if (cfg_evt_valid !== 1'b0) fail("unexpected tagged record");
        if (commit_pulse !== 1'b0) fail("commit pulse without a tagged record");
      end
      // A write accepted in cycle a shows on the parameter ports from cycle
      // a + 3, so they are compared from then on.
      if (now - last_scalar_write > PARAM_SETTLE) for (int bank = 0; bank < 2; bank++) begin
        if (jet_seed_thr[bank*JET_SEED_THR_W+:JET_SEED_THR_W] !== scalar[bank][2][JET_SEED_THR_W-1:0]
            || pus_mode[bank] !== scalar[bank][1][0]
            || eg_seed_thr[bank*10+:10] !== scalar[bank][3][9:0]
            || eg_cluster_thr[bank*14+:14] !== scalar[bank][4][13:0]
            || eg_had_max[bank*3+:3] !== scalar[bank][5][2:0]
            || ht_thr[bank*16+:16] !== scalar[bank][8][15:0]
            || tau_seed_thr[bank*TAU_SEED_THR_W+:TAU_SEED_THR_W] !== scalar[bank][9][9:0]
            || tau_thr[bank*TAU_THR_W+:TAU_THR_W] !== scalar[bank][10][13:0]
            || tau_had_min[bank*TAU_HAD_MIN_W+:TAU_HAD_MIN_W] !== scalar[bank][11][2:0]
            || lrj_seed_thr[bank*14+:14] !== scalar[bank][12][13:0]
            || lrj_thr[bank*16+:16] !== scalar[bank][13][15:0]) begin
          fail($sformatf("bank %0d parameter outputs differ from the registers", bank));
        end
        if (sum_eta[bank*2*ETA_W+:2*ETA_W] !== {scalar[bank][6][13:8], scalar[bank][6][5:0]}
            || ht_eta[bank*2*ETA_W+:2*ETA_W] !== {scalar[bank][7][13:8], scalar[bank][7][5:0]})
          fail($sformatf("bank %0d ring range outputs differ from the registers", bank));
      end
      if (now - last_ctrl_write > PARAM_SETTLE
          && (ecc_scrub_en !== ecc_ctrl[0] || ecc_scrub_period !== ecc_ctrl[8+:ECC_PERIOD_W]))
        fail($sformatf("scrub controls %b %0d, expected %b %0d", ecc_scrub_en, ecc_scrub_period,
                       ecc_ctrl[0], ecc_ctrl[8+:ECC_PERIOD_W]));
      checks++;
      if (ecc_irq !== ecc_irq_due) fail($sformatf("ecc_irq_o %b, expected %b", ecc_irq, ecc_irq_due));
      if (timing_known) begin
        if (tmg_phase !== PHASE_W'(phase) || tmg_bcid !== BCID_W'(bcid))
          fail($sformatf("timing: seen phase %0d bcid %0d, expected %0d %0d", tmg_phase, tmg_bcid,
                         phase, bcid));
      end
      if (tmg_run !== running) fail($sformatf("tmg_run %b, expected %b", tmg_run, running));
      if (tmg_resync_out !== (resync_at.exists(now - 1)))
        fail($sformatf("tmg_resync_o %b in cycle %0d", tmg_resync_out, now));
      if (snapshot_out === 1'b1) begin
        snapshot_pulses++;
        if (snapshot_due.size() == 0 || now - snapshot_due[0] > 3) fail("snapshot pulse not asked for");
        else void'(snapshot_due.pop_front());
      end
      if (snapshot_due.size() > 0 && now - snapshot_due[0] > 3) begin
        fail("no snapshot pulse within three cycles");
        void'(snapshot_due.pop_front());
      end

      // FAKE UNITS
      for (int unit = 0; unit < UNITS; unit++) begin
        if (unit_valid[unit] && unit_ready[unit]) begin
          if (bus_write) begin
            automatic decode_t d;
            automatic bit [31:0] mask = '1;
            if (unit == U_CAL) mask = bus_addr >= 'h200 ? (bus_addr[1:0] == 2 ? 32'hFF : '1) : 32'h7FFF_FFFF;
            if (unit == U_PUS) mask = bus_addr[0] ? 32'hFFFF : 32'h1FFF_FFFF;
            if (unit == U_EG || unit == U_TAU) mask = 32'hFFFF;
            unit_mem[unit][unit == U_LNK ? 0 : bus_bank][bus_addr] = bus_wdata & mask;
            bad_mem[unit][unit == U_LNK ? 0 : bus_bank][bus_addr] = 1'b0;
            unit_write_taken[unit] = now;
            if (unit != U_LNK) pending_banked--;
            unit_writes_taken++;
          end
        end
      end
      // The fake ready depends on stall_random and pipe_bank, so both change
      // after the edge. The design must never sample the ready of the next cycle.
      for (int unit = 0; unit < UNITS; unit++) stall_random[unit] <= $urandom_range(99, 0) < 30;
      begin
        automatic bit [UNITS-1:0] taken = unit_valid & unit_ready & {UNITS{!bus_write}};
        automatic bit [31:0] value = 0;
        automatic bit error = 1'b0;
        for (int unit = 0; unit < UNITS; unit++)
          if (taken[unit]) begin
            value = unit_mem[unit][unit == U_LNK ? 0 : bus_bank][bus_addr];
            error = bad_mem[unit][unit == U_LNK ? 0 : bus_bank][bus_addr];
            if (error) value = 0;
          end
        // data leaves CFGBUS_RD_LAT cycles after the cycle of acceptance, and
        // an uncorrectable word is also counted by its unit then
        unit_rvalid <= read_pipe[CFGBUS_RD_LAT-2];
        for (int unit = 0; unit < UNITS; unit++) begin
          unit_rdata[unit] <= read_pipe[CFGBUS_RD_LAT-2][unit] ? read_data_pipe[CFGBUS_RD_LAT-2] : '0;
          unit_rerr[unit] <= read_pipe[CFGBUS_RD_LAT-2][unit] && read_err_pipe[CFGBUS_RD_LAT-2];
        end
        for (int group = 0; group < GROUPS; group++) begin
          automatic int unit = group == 0 ? U_CAL : (group == 1 ? U_PUS : (group == 2 ? U_EG : U_TAU));
          ecc_bus_uncorr[group] <= read_pipe[CFGBUS_RD_LAT-2][unit] && read_err_pipe[CFGBUS_RD_LAT-2];
          ecc_bus_bank[group] <= read_word_pipe[CFGBUS_RD_LAT-2][ECC_WORD_NUM_W];
          ecc_bus_word[group] <= read_word_pipe[CFGBUS_RD_LAT-2][ECC_WORD_NUM_W-1:0];
        end
        for (int stage = CFGBUS_RD_LAT - 2; stage > 0; stage--) begin
          read_pipe[stage] = read_pipe[stage-1];
          read_data_pipe[stage] = read_data_pipe[stage-1];
          read_err_pipe[stage] = read_err_pipe[stage-1];
          read_word_pipe[stage] = read_word_pipe[stage-1];
        end
        read_pipe[0] = taken;
        read_data_pipe[0] = value;
        read_err_pipe[0] = error;
        read_word_pipe[0] = {bus_bank, ECC_WORD_NUM_W'(bus_addr)};
      end

      // TIMING INPUTS OF THIS CYCLE
      if (timing_known) begin
        phase++;
        if (phase == SLOT_CYCLES) begin
          phase = 0;
          bcid = (bcid + SLOT_CROSSINGS) % ORBIT_CROSSINGS;
        end
      end
      if (tmg_bc) strobes_since++;
      if (tmg_orbit && sweep_done) begin
        if (!orbit_first && (!tmg_bc || strobes_since != ORBIT_CROSSINGS)) bump(C_ORBIT_ERRORS);
        orbit_first = 1'b0;
        strobes_since = 0;
        phase = 0;
        bcid = 0;
        if (sweep_done) begin
          timing_known = 1'b1;
          if (!running) begin
            running = 1'b1;
          end
        end
      end
      if (tmg_accept) bump(C_ACCEPTS);
      if (tmg_resync_in) begin
        bump(C_RESYNCS);
        running = 1'b0;
        orbit_first = 1'b1;
      end
      if (snapshot_in) take_snapshot(now);
      if (refusal_at.exists(now)) begin
        refuse(refusal_at[now]);
        refusal_at.delete(now);
      end
      if (lnk_evt_valid) reference_tag('{lnk_evt_num, lnk_evt_bcid, lnk_evt_masked,
                                         lnk_evt_predicted, lnk_evt_restart}, now);
      if (retire_valid) begin
        inflight[retire_bank]--;
        if (retire_sent) begin
          bump(C_FRAMES);
          if (retire_sat) bump(C_SATURATIONS);
          if (retire_cut) bump(C_ROWS_CUT);
        end else begin
          bump(C_DROPPED);
        end
      end
      // TABLE PROTECTION REPORTS OF THIS CYCLE
      begin
        automatic bit any_uncorr = 1'b0;
        for (int group = 0; group < GROUPS; group++) begin
          if (ecc_corrected[group]) ecc_status[2*group] = 1'b1;
          if (ecc_writeback[group]) bump(C_ECC_CORRECTED + 2 * group);
          if (ecc_count[group] != 0) begin
            ecc_status[2*group+1] = 1'b1;
            add_count(C_ECC_UNCORR + 2 * group, int'(ecc_count[group]));
            if (!ecc_addr_valid && !any_uncorr)
              ecc_addr = (group << 24) | (ecc_bank[group] << 20) | ecc_word[group];
            any_uncorr = 1'b1;
          end
        end
        if (any_uncorr) ecc_addr_valid = 1'b1;
        ecc_irq_due = any_uncorr;
      end
      if (now == check_end && state == S_CHECKING) begin
        computed_crc = check_crc;
        if (check_uncorr) begin
          state = S_IDLE;
          refuse(O_UNCORRECTABLE);
        end else if (check_crc != bank_crc) begin
          state = S_IDLE;
          refuse(O_CRC_MISMATCH);
        end else if (entered_valid && serial_ge(entered_num, commit_event)) begin
          state = S_IDLE;
          refuse(O_TOO_LATE);
        end else begin
          state = S_ARMED;
          outcome = O_ARMED;
        end
      end

      // HOST PORT
      if (arvalid && arready) barrier_need.push_back(unit_writes_accepted);
      if (awvalid && awready) begin
        aw_count++;
        aw_open = 1'b1;
        aw_addr_q = awaddr;
      end
      if (wvalid && wready) begin
        w_count++;
        w_open = 1'b1;
        w_data_q = wdata;
        w_strb_q = wstrb;
      end
      if (aw_open && w_open) begin
        aw_open = 1'b0;
        w_open = 1'b0;
        last_accept = now;
        b_expect.push_back(reference_write(aw_addr_q, w_data_q, w_strb_q, now));
      end
      if (bvalid && bready) begin
        b_count++;
        last_bresp = bresp;
        checks++;
        if (b_expect.size() == 0) fail("write response without a write");
        else begin
          automatic bit [1:0] want = b_expect.pop_front();
          if (bresp !== want) fail($sformatf("write to %h answered %0d, expected %0d", aw_addr_q, bresp, want));
        end
      end
      if (arvalid && arready) begin
        ar_count++;
        ar_addr_q.push_back(araddr);
        ar_cycle_q.push_back(now);
      end
      if (rvalid && rready) begin
        r_count++;
        last_rdata = rdata;
        last_rresp = rresp;
        checks++;
        if (ar_addr_q.size() == 0) fail("read data without a read");
        else begin
          automatic bit [15:0] address = ar_addr_q.pop_front();
          automatic longint ar_at = ar_cycle_q.pop_front();
          automatic bit [1:0] want_resp;
          automatic bit [31:0] want;
          read_free = 1'b0;
          want = reference_read(address, want_resp);
          if (rresp !== want_resp) fail($sformatf("read of %h answered %0d, expected %0d", address, rresp, want_resp));
          else if (!read_dont_care && !read_free && want_resp == OKAY && rdata !== want)
            fail($sformatf("read of %h: seen %h expected %h", address, rdata, want));
          if (barrier_need.size() > 0 && unit_writes_taken < barrier_need.pop_front() && want_resp == OKAY)
            fail($sformatf("read of %h answered before the posted writes reached the units", address));
        end
      end

      // INPUTS OF THE NEXT CYCLE
      cycle <= next;
      tmg_bc <= bc_enable && (next % CYCLES_PER_CROSSING == 0);
      tmg_orbit <= orbit_at.exists(next);
      tmg_accept <= accept_at.exists(next);
      tmg_resync_in <= resync_at.exists(next);
      snapshot_in <= snapshot_at.exists(next);
      if (auto_records && running && timing_known && phase == auto_phase
          && !record_at.exists(next)) begin
        record_at[next] = '{auto_number, BCID_W'(bcid), NUM_LINKS'($urandom()), auto_predicted, 1'b0};
        auto_number++;
      end
      lnk_evt_valid <= record_at.exists(next);
      if (record_at.exists(next)) begin
        lnk_evt_num <= record_at[next].num;
        lnk_evt_bcid <= record_at[next].bcid;
        lnk_evt_masked <= record_at[next].masked;
        lnk_evt_predicted <= record_at[next].predicted;
        lnk_evt_restart <= record_at[next].restart;
        record_at.delete(next);
      end
      if (cfg_evt_valid === 1'b1 && retire_lag > 0) begin
        retire_at[now+retire_lag] = '{cfg_evt_bank, !retire_drop, $urandom_range(99, 0) < sat_percent,
                                      $urandom_range(99, 0) < cut_percent};
      end
      retire_valid <= retire_at.exists(next);
      if (retire_at.exists(next)) begin
        retire_bank <= retire_at[next].bank;
        retire_sent <= retire_at[next].sent;
        retire_sat  <= retire_at[next].sat;
        retire_cut  <= retire_at[next].cut;
        retire_at.delete(next);
      end
      bready <= $urandom_range(99, 0) < b_ready_percent;
      rready <= $urandom_range(99, 0) < r_ready_percent;
      if (next - reset_cycle == clear_delay) cal_clear_done <= 1'b1;
      if (next - reset_cycle == clear_delay + 7) pus_clear_done <= 1'b1;
      if (next - reset_cycle == clear_delay + 3) eg_clear_done <= 1'b1;
      if (next - reset_cycle == clear_delay + 9) tau_clear_done <= 1'b1;
      if (next > watchdog) begin
        $error("cycle watchdog expired at %0d", next);
        $display("TEST FAILED");
        $finish;
      end
    end
  end

  // HOST TASKS
  task automatic host_write(int unsigned address, bit [31:0] data, output bit [1:0] resp,
                            input bit [3:0] strb = 4'hF, input bit tight = 1'b0);
    int aw_delay = tight ? 0 : $urandom_range(host_delay_max, 0);
    int w_delay = tight ? 0 : $urandom_range(host_delay_max, 0);
    int aw_seen = aw_count;
    int w_seen = w_count;
    int b_seen = b_count;
    fork
      begin
        repeat (aw_delay) @(negedge clk);
        awvalid = 1'b1;
        awaddr  = 16'(address);
        while (aw_count == aw_seen) @(negedge clk);
        awvalid = 1'b0;
      end
      begin
        repeat (w_delay) @(negedge clk);
        wvalid = 1'b1;
        wdata  = data;
        wstrb  = strb;
        while (w_count == w_seen) @(negedge clk);
        wvalid = 1'b0;
      end
    join
    while (b_count == b_seen) @(negedge clk);
    resp = last_bresp;
  endtask

  task automatic host_read(int unsigned address, output bit [31:0] data, output bit [1:0] resp);
    int ar_seen = ar_count;
    int r_seen = r_count;
    repeat ($urandom_range(host_delay_max, 0)) @(negedge clk);
    arvalid = 1'b1;
    araddr  = 16'(address);
    while (ar_count == ar_seen) @(negedge clk);
    arvalid = 1'b0;
    while (r_count == r_seen) @(negedge clk);
    data = last_rdata;
    resp = last_rresp;
  endtask

  task automatic write_ok(int unsigned address, bit [31:0] data);
    bit [1:0] resp;
    host_write(address, data, resp);
  endtask

  task automatic read_check(int unsigned address);
    bit [31:0] data;
    bit [1:0] resp;
    host_read(address, data, resp);
  endtask

  task automatic read_value(int unsigned address, output bit [31:0] data);
    bit [1:0] resp;
    read_dont_care = 1'b1;
    host_read(address, data, resp);
    read_dont_care = 1'b0;
  endtask

  task automatic wait_cycles(int count);
    repeat (count) @(negedge clk);
  endtask

  task automatic wait_until(longint at);
    while (cycle < at) @(negedge clk);
  endtask

  task automatic expect_outcome(int code, string where);
    bit [31:0] data;
    checks++;
    if (outcome != code) fail($sformatf("%s: reference outcome %0d, hand %0d", where, outcome, code));
    read_check(cfg_tb_offset("COMMIT_STATUS"));
  endtask

  // Reads every plain register and counter and compares with the reference
  task automatic check_plain_registers();
    int unsigned names[$] = '{
        cfg_tb_offset("ID"),
        cfg_tb_offset("BUILD"),
        cfg_tb_offset("STATUS"),
        cfg_tb_offset("COMMIT_STATUS"),
        cfg_tb_offset("COMMIT"),
        cfg_tb_offset("BANK_CRC"),
        cfg_tb_offset("COMPUTED_CRC"),
        cfg_tb_offset("INFLIGHT"),
        cfg_tb_offset("SNAPSHOT"),
        cfg_tb_offset("ECC_CTRL"),
        cfg_tb_offset("ECC_STATUS"),
        cfg_tb_offset("ECC_ERROR_ADDR")
    };
    for (int index = 0; index < COUNTERS; index++) begin
      names.push_back(cfg_tb_offset("CNT_LIVE") + cfg_tb_counter(index));
      names.push_back(cfg_tb_offset("CNT_SNAP") + cfg_tb_counter(index));
    end
    foreach (names[index]) read_check(names[index]);
  endtask

  task automatic compare_units();
    read_check(cfg_tb_offset("ID"));  // barrier
    for (int unit = 0; unit < UNITS; unit++)
      for (int bank = 0; bank < 2; bank++)
        for (int address = 0; address < UNIT_WORDS; address++) begin
          if (unit == U_LNK && bank == 1) continue;
          if (unit_mem[unit][bank][address] != ref_mem[unit][bank][address]) begin
            fail($sformatf("unit %0d bank %0d word %0h holds %h, expected %h", unit, bank, address,
                           unit_mem[unit][bank][address], ref_mem[unit][bank][address]));
            return;
          end
        end
    checks++;
  endtask

  // Fills the shadow with random words, writes BANK_CRC, reads as a barrier
  task automatic fill_shadow(int words, bit good_crc = 1'b1);
    int unsigned order[$];
    crc_order(order);
    order.shuffle();
    for (int index = 0; index < words && index < order.size(); index++) begin
      write_ok(cfg_tb_offset("BANK_SHADOW") + order[index], $urandom());
    end
    write_ok(cfg_tb_offset("BANK_CRC"), bank_crc_of(!active) ^ (good_crc ? 0 : 32'h100));
    read_check(cfg_tb_offset("ID"));
  endtask

  task automatic start_running();
    longint at = cycle + CYCLES_PER_CROSSING * 3;
    at = at - (at % CYCLES_PER_CROSSING);
    orbit_at[at] = 1'b1;
    wait_until(at + 2);
  endtask

  // Commit of event E, returns the acceptance cycle
  task automatic commit(bit [31:0] event_number, output longint accepted, input bit tight = 1'b0);
    bit [1:0] resp;
    host_write(cfg_tb_offset("COMMIT"), event_number, resp, 4'hF, tight);
    accepted = last_accept;
  endtask

  task automatic place_record(longint at, bit [31:0] number, bit predicted = 1'b0);
    record_at[at] = '{number, BCID_W'($urandom()), NUM_LINKS'($urandom()), predicted, 1'b0};
  endtask

  task automatic quiet_events();
    auto_records = 1'b0;
    wait_cycles(retire_lag + 20);
  endtask

  task automatic retire_by_hand(longint at, bit bank);
    retire_at[at] = '{bank, 1'b1, 1'b0, 1'b0};
  endtask

  // Tight write to be accepted in cycle at, from an idle port
  int accept_delay = 0;
  int meetings = 0;  // writes accepted in the cycle they were meant to meet

  task automatic write_in(longint at, int unsigned address, bit [31:0] data, longint meet);
    bit [1:0] resp;
    wait_until(at - accept_delay);
    host_write(address, data, resp, 4'hF, 1'b1);
    if (last_accept == meet) meetings++;
  endtask

  // Commit of a good shadow for event number, armed on return
  task automatic arm(bit [31:0] number);
    longint accepted;
    fill_shadow(3);
    commit(number, accepted, 1'b1);
    wait_until(accepted + CFG_CHECK_CYCLES + 4);
  endtask

  // One cycle of table protection reports from the bench, driven after the
  // falling edge so that the cycle that follows carries them
  task automatic ecc_reports(int percent);
    @(negedge clk);
    for (int group = 0; group < GROUPS; group++) begin
      ecc_corrected[group] = $urandom_range(99, 0) < percent;
      ecc_writeback[group] = $urandom_range(99, 0) < percent;
      ecc_test_count[group] = $urandom_range(99, 0) < percent ? ECC_COUNT_W'($urandom_range(3, 1)) : '0;
      if ($urandom_range(99, 0) < 2) ecc_test_count[group] = '1;
      ecc_test_bank[group] = 1'($urandom());
      ecc_test_word[group] = ECC_WORD_NUM_W'($urandom());
    end
  endtask

  task automatic ecc_quiet();
    @(negedge clk);
    ecc_corrected = '0;
    ecc_writeback = '0;
    ecc_test_count = '{default: '0};
  endtask

  // Marks a random table word of the bank as uncorrectable, returns its host offset
  task automatic place_bad_word(bit bank, output int unsigned offset);
    int unsigned order[$];
    decode_t d;
    crc_order(order);
    do begin
      offset = order[$urandom_range(order.size() - 1, 0)];
      d = decode(cfg_tb_offset("BANK_SHADOW") + offset);
    end while (d.kind != K_TABLE);
    bad_mem[d.unit][bank][d.unit_address] = 1'b1;
  endtask

  // TESTS
  initial begin
    longint accepted;
    longint first_accept;
    bit [31:0] value;
    bit [1:0] resp;
    int sweep;

    if (!$value$plusargs("test=%s", test_name)) test_name = "registers";
    foreach (lnk_init[address]) lnk_init[address] = $urandom();
    foreach (unit_mem[unit, bank, address]) unit_mem[unit][bank][address] = unit == U_LNK ? lnk_init[address] : 0;
    foreach (stall_writes[unit]) stall_writes[unit] = 1'b0;
    reference_reset();
    clear_delay = $urandom_range(60, 20);

    // host valid held during reset and the sweep, must not be taken
    awvalid = 1'b1;
    awaddr = 16'(cfg_tb_offset("BANK_CRC"));
    wvalid = 1'b1;
    wdata = 32'h1234_5678;
    wstrb = 4'hF;
    arvalid = 1'b1;
    araddr = 16'(cfg_tb_offset("ID"));
    repeat (5) @(negedge clk);
    rst_n = 1'b1;
    reset_cycle = cycle;
    // Orbit marker in the sweep is ignored
    orbit_at[cycle+10] = 1'b1;
    while (!(cal_clear_done && pus_clear_done && tau_clear_done)) begin
      @(negedge clk);
      if (aw_count + w_count + ar_count != 0) fail("host handshake before clear_done");
    end
    while (b_count == 0 || r_count == 0) begin
      @(negedge clk);
      if (aw_count != 0) awvalid = 1'b0;
      if (w_count != 0) wvalid = 1'b0;
      if (ar_count != 0) arvalid = 1'b0;
    end
    wait_cycles(4);

    case (test_name)
      "registers": begin
        check_plain_registers();
        read_check(cfg_tb_offset("LNK_WINDOW"));
        for (int link = 0; link < NUM_LINKS; link += 7) begin
          for (int field = 0; field < 16; field += 4) read_check(cfg_tb_link_live(link) + field);
          for (int field = 0; field < 12; field += 4) read_check(cfg_tb_link_snap(link) + field);
        end
        // every scalar, both views, and a sample of every table
        for (int index = 0; index < CFG_SCALAR_WORDS; index++) begin
          write_ok(cfg_tb_offset("BANK_SHADOW") + 4 * index, $urandom());
          read_check(cfg_tb_offset("BANK_SHADOW") + 4 * index);
          read_check(cfg_tb_offset("BANK_ACTIVE") + 4 * index);
        end
        for (int ring = 0; ring < NUM_ROWS; ring += 5) begin
          for (int segment = 0; segment < CAL_SEGMENTS; segment += 3) begin
            write_ok(cfg_tb_offset("BANK_SHADOW") + cfg_tb_cal_seg(ring, segment), $urandom());
            write_ok(cfg_tb_offset("BANK_SHADOW") + cfg_tb_jcal_seg0(ring, segment), $urandom());
            write_ok(cfg_tb_offset("BANK_SHADOW") + cfg_tb_jcal_seg1(ring, segment), $urandom());
            read_check(cfg_tb_offset("BANK_SHADOW") + cfg_tb_cal_seg(ring, segment));
            read_check(cfg_tb_offset("BANK_ACTIVE") + cfg_tb_jcal_seg0(ring, segment));
            read_check(cfg_tb_offset("BANK_SHADOW") + cfg_tb_jcal_seg1(ring, segment));
          end
          for (int word = 0; word < CAL_MASK_WORDS; word++) begin
            write_ok(cfg_tb_offset("BANK_SHADOW") + cfg_tb_tower_mask(ring, word), $urandom());
            read_check(cfg_tb_offset("BANK_SHADOW") + cfg_tb_tower_mask(ring, word));
          end
        end
        for (int bin = 0; bin < EG_ETA_BINS; bin++)
          for (int k = bin % 3; k < EG_ET_BINS; k += 5) begin
            write_ok(cfg_tb_offset("BANK_SHADOW") + cfg_tb_eg_iso(bin, k), $urandom());
            read_check(cfg_tb_offset("BANK_SHADOW") + cfg_tb_eg_iso(bin, k));
            read_check(cfg_tb_offset("BANK_ACTIVE") + cfg_tb_eg_iso(bin, k));
            write_ok(cfg_tb_offset("BANK_SHADOW") + cfg_tb_tau_iso(bin, k), $urandom());
            read_check(cfg_tb_offset("BANK_SHADOW") + cfg_tb_tau_iso(bin, k));
            read_check(cfg_tb_offset("BANK_ACTIVE") + cfg_tb_tau_iso(bin, k));
          end
        write_ok(cfg_tb_offset("BANK_SHADOW") + cfg_tb_tau_iso(EG_ETA_BINS - 1, EG_ET_BINS - 1),
                 $urandom());
        read_check(cfg_tb_offset("BANK_SHADOW") + cfg_tb_tau_iso(EG_ETA_BINS - 1, EG_ET_BINS - 1));
        checks++;
        if (CFG_CRC_WORDS != ((NUM_ROWS == 56) ? 1974 : 854)
            || CFG_CHECK_CYCLES != ((NUM_ROWS == 56) ? 1982 : 862))
          fail($sformatf("CRC words %0d and check cycles %0d differ from the interface figures",
                         CFG_CRC_WORDS, CFG_CHECK_CYCLES));
        write_ok(cfg_tb_offset("LNK_WINDOW"), 32'd40);
        read_check(cfg_tb_offset("LNK_WINDOW"));
        write_ok(cfg_tb_offset("BANK_CRC"), 32'hCAFE_F00D);
        write_ok(cfg_tb_offset("COMMIT"), 32'd7);  // refused or checking, both are modelled
        wait_cycles(CFG_CHECK_CYCLES + 10);
        write_ok(cfg_tb_offset("SNAPSHOT"), 32'h1);
        write_ok(cfg_tb_offset("SNAPSHOT"), 32'h0);
        check_plain_registers();
        compare_units();
      end

      "slverr": begin
        automatic int unsigned bad[$] = '{
            'h030, 'h03C, 'h098, 'h0BC, 'h118, 'h3FC, 'h41C, 'h7FC, 'h80C + 16 * NUM_LINKS,
            'hC0C, 'hC00 + 16 * NUM_LINKS, 'hFFC, 'h1058, 'h1FFC, 'h2000, 'h7FFC, 'h8038, 'h87FC,
            'hBFFC, 'hC038, 'hFFFC
        };
        bad.push_back(cfg_tb_offset("BANK_SHADOW") + cfg_tb_cal_seg(NUM_ROWS, 0));
        bad.push_back(cfg_tb_offset("BANK_SHADOW") + cfg_tb_tower_mask(0, 3));
        bad.push_back(cfg_tb_offset("BANK_SHADOW") + cfg_tb_jcal_seg0(NUM_ROWS, 0));
        bad.push_back(cfg_tb_offset("BANK_SHADOW") + cfg_tb_eg_iso(EG_ETA_BINS, 0));
        bad.push_back(cfg_tb_offset("BANK_SHADOW") + cfg_tb_eg_iso(0, 0) - 4);
        bad.push_back(cfg_tb_offset("BANK_ACTIVE") + cfg_tb_eg_iso(2, 5));
        bad.push_back(cfg_tb_offset("BANK_SHADOW") + cfg_tb_tau_iso(EG_ETA_BINS, 0));
        bad.push_back(cfg_tb_offset("BANK_SHADOW") + cfg_tb_tau_iso(0, 0) - 4);
        bad.push_back(cfg_tb_offset("BANK_ACTIVE") + cfg_tb_tau_iso(1, 7));
        bad.push_back(cfg_tb_offset("BANK_ACTIVE") + cfg_tb_offset("B_TAU_HAD_MIN"));
        bad.push_back(cfg_tb_offset("BANK_ACTIVE") + cfg_tb_offset("B_LRJ_THR"));
        foreach (bad[index]) begin
          host_write(bad[index], 32'hFFFF_FFFF, resp);
          read_check(bad[index]);
        end
        // strobes not all ones
        for (int strb = 0; strb < 15; strb++) begin
          host_write(cfg_tb_offset("BANK_SHADOW") + 8, $urandom(), resp, 4'(strb));
          host_write(cfg_tb_offset("BANK_CRC"), $urandom(), resp, 4'(strb));
          host_write(cfg_tb_offset("LNK_WINDOW"), $urandom(), resp, 4'(strb));
        end
        // read-only registers
        host_write(cfg_tb_offset("ID"), 0, resp);
        host_write(cfg_tb_offset("STATUS"), '1, resp);
        host_write(cfg_tb_offset("COMPUTED_CRC"), '1, resp);
        host_write(cfg_tb_offset("INFLIGHT"), '1, resp);
        host_write(cfg_tb_offset("CNT_LIVE"), '1, resp);
        host_write(cfg_tb_offset("CNT_SNAP") + 4, '1, resp);
        host_write(cfg_tb_offset("LNK_LAST_EVENT"), '1, resp);
        host_write(cfg_tb_link_live(3) + 12, '1, resp);
        host_write(cfg_tb_link_snap(35), '1, resp);
        // active view
        host_write(cfg_tb_offset("BANK_ACTIVE"), '1, resp);
        host_write(cfg_tb_offset("BANK_ACTIVE") + cfg_tb_cal_seg(1, 1), '1, resp);
        host_write(cfg_tb_offset("BANK_ACTIVE") + cfg_tb_jcal_seg1(2, 7), '1, resp);
        // locked shadow and BANK_CRC during a check
        fill_shadow(20);
        commit(32'd1000, accepted);
        host_write(cfg_tb_offset("BANK_SHADOW") + 4, '1, resp);
        host_write(cfg_tb_offset("BANK_SHADOW") + cfg_tb_cal_seg(0, 0), '1, resp);
        host_write(cfg_tb_offset("BANK_SHADOW") + cfg_tb_offset("B_TAU_HAD_MIN"), '1, resp);
        host_write(cfg_tb_offset("BANK_SHADOW") + cfg_tb_offset("B_LRJ_SEED_THR"), '1, resp);
        host_write(cfg_tb_offset("BANK_SHADOW") + cfg_tb_tau_iso(1, 3), '1, resp);
        host_write(cfg_tb_offset("BANK_CRC"), '1, resp);
        read_check(cfg_tb_offset("STATUS"));
        wait_until(accepted + CFG_CHECK_CYCLES + 5);
        host_write(cfg_tb_offset("BANK_SHADOW") + cfg_tb_tower_mask(0, 0), '1, resp);  // armed
        host_write(cfg_tb_offset("BANK_SHADOW") + cfg_tb_tau_iso(0, 0), '1, resp);
        host_write(cfg_tb_offset("BANK_CRC"), '1, resp);
        check_plain_registers();
        compare_units();
        checks++;
        if (counter[C_REFUSED_BUSY] != 0 || outcome != O_ARMED) fail("reference: commit not armed");
      end

      "ecc_registers": begin
        check_plain_registers();
        // control fields reach the unit ports
        for (int round = 0; round < 6; round++) begin
          write_ok(cfg_tb_offset("ECC_CTRL"), $urandom());
          read_check(cfg_tb_offset("ECC_CTRL"));
        end
        // Reports in most cycles while the host clears status bits and the
        // error address, then a quiet read of everything. The reference takes
        // a report and a clear of the same edge in either order as set.
        for (int round = 0; round < 40; round++) begin
          host_delay_max = 0;
          fork
            begin
              for (int step = 0; step < 30; step++) ecc_reports(round % 4 == 0 ? 60 : 15);
              ecc_quiet();
            end
            begin
              for (int write = 0; write < 4; write++) begin
                if ($urandom_range(1, 0)) write_ok(cfg_tb_offset("ECC_STATUS"), $urandom());
                else write_ok(cfg_tb_offset("ECC_ERROR_ADDR"), $urandom());
              end
            end
          join
          host_delay_max = 3;
          wait_cycles(4);
          read_check(cfg_tb_offset("ECC_STATUS"));
          read_check(cfg_tb_offset("ECC_ERROR_ADDR"));
          if (round % 8 == 7) check_plain_registers();
        end
        write_ok(cfg_tb_offset("SNAPSHOT"), 32'h1);
        write_ok(cfg_tb_offset("ECC_STATUS"), '1);
        write_ok(cfg_tb_offset("ECC_ERROR_ADDR"), 32'h8000_0000);
        check_plain_registers();
      end

      "ecc_bus": begin
        int unsigned offset;
        retire_lag = 1500;
        start_running();
        // host reads of marked words, both views
        fill_shadow(40);
        for (int round = 0; round < 12; round++) begin
          place_bad_word(round[0] ? active : !active, offset);
          read_check(cfg_tb_offset(round[0] ? "BANK_ACTIVE" : "BANK_SHADOW") + offset);
          read_check(cfg_tb_offset("BANK_SHADOW") + offset);
          read_check(cfg_tb_offset("BANK_ACTIVE") + offset);
        end
        check_plain_registers();
        // a marked shadow word refuses the commit, ahead of a CRC mismatch
        // and of TOO_LATE, and counts as zero in COMPUTED_CRC
        place_bad_word(!active, offset);
        write_ok(cfg_tb_offset("BANK_CRC"), bank_crc_of(!active));
        commit(32'd300, accepted);
        wait_until(accepted + CFG_CHECK_CYCLES + 4);
        expect_outcome(O_UNCORRECTABLE, "uncorrectable");
        read_check(cfg_tb_offset("COMPUTED_CRC"));
        write_ok(cfg_tb_offset("BANK_CRC"), bank_crc_of(!active) ^ 32'h10);
        commit(32'd300, accepted);
        wait_until(accepted + CFG_CHECK_CYCLES + 4);
        expect_outcome(O_UNCORRECTABLE, "uncorrectable before crc");
        write_ok(cfg_tb_offset("BANK_CRC"), bank_crc_of(!active));
        commit(32'd300, accepted);
        place_record(accepted + 200, 32'd300);
        wait_until(accepted + CFG_CHECK_CYCLES + 4);
        expect_outcome(O_UNCORRECTABLE, "uncorrectable before too late");
        // every marked shadow word rewritten, so the next commit arms
        begin
          automatic int unsigned order[$];
          crc_order(order);
          foreach (order[index]) begin
            automatic decode_t d = decode(cfg_tb_offset("BANK_SHADOW") + order[index]);
            if (d.kind == K_TABLE && bad_mem[d.unit][!active][d.unit_address])
              write_ok(cfg_tb_offset("BANK_SHADOW") + order[index], $urandom());
          end
        end
        read_check(cfg_tb_offset("ID"));  // barrier, the units have taken the rewrites
        write_ok(cfg_tb_offset("BANK_CRC"), bank_crc_of(!active));
        commit(32'd900, accepted);
        wait_until(accepted + CFG_CHECK_CYCLES + 4);
        expect_outcome(O_ARMED, "armed after rewrite");
        checks++;
        if (counter[C_REFUSED_UNCORR] != 3) fail("reference: three uncorrectable refusals expected");
        check_plain_registers();
      end

      "barrier": begin
        // posted writes held back by the unit, then a read
        for (int round = 0; round < 6; round++) begin
          stall_writes[U_CAL] = 1'b1;
          stall_writes[U_PUS] = round[0];
          fork
            begin
              wait_cycles(20 + 10 * round);
              stall_writes[U_CAL] = 1'b0;
              stall_writes[U_PUS] = 1'b0;
            end
          join_none
          // the fifth write waits for room in the queue
          for (int index = 0; index < 5; index++) begin
            write_ok(cfg_tb_offset("BANK_SHADOW") + (index[0] ? cfg_tb_jcal_seg0(round, index)
                                                              : cfg_tb_cal_seg(round, index)), $urandom());
          end
          wait fork;
          read_check(cfg_tb_offset("BANK_SHADOW") + cfg_tb_cal_seg(round, 4));
          read_check(cfg_tb_offset("ID"));
          write_ok(cfg_tb_offset("LNK_WINDOW"), $urandom());
          read_check(cfg_tb_offset("LNK_WINDOW"));
        end
        // back-to-back traffic with a concurrent reader
        host_delay_max = 1;
        fork
          for (int index = 0; index < 200; index++) begin
            automatic int unsigned order[$];
            crc_order(order);
            write_ok(cfg_tb_offset("BANK_SHADOW") + order[$urandom_range(order.size() - 1, 0)], $urandom());
          end
          for (int index = 0; index < 100; index++) begin
            read_check(cfg_tb_offset("INFLIGHT"));
          end
        join
        host_delay_max = 3;
        compare_units();
      end

      // commit_precedence names events that have already entered where the
      // other refusal applies too: a bad CRC must win as CRC_MISMATCH, and a
      // draining shadow as BUSY.
      "commit_refusals", "commit_precedence": begin
        retire_lag = 1500;
        start_running();
        // WRITE_PENDING: a banked write held in the queue
        fill_shadow(30);
        stall_writes[U_PUS] = 1'b1;
        write_ok(cfg_tb_offset("BANK_SHADOW") + cfg_tb_jcal_seg1(0, 0), 32'h55);
        wait_cycles(3);
        commit(32'd500, accepted);
        stall_writes[U_PUS] = 1'b0;
        expect_outcome(O_WRITE_PENDING, "pending");
        fill_shadow(1);
        // CRC_MISMATCH
        write_ok(cfg_tb_offset("BANK_CRC"), bank_crc_of(!active) ^ 1);
        if (test_name == "commit_precedence") begin
          commit(32'd450, accepted);
          place_record(accepted + 100, 32'd450);
        end else begin
          commit(32'd500, accepted);
        end
        read_check(cfg_tb_offset("STATUS"));
        read_check(cfg_tb_offset("COMMIT_STATUS"));
        wait_until(accepted + CFG_CHECK_CYCLES + 2);
        expect_outcome(O_CRC_MISMATCH, "crc");
        read_check(cfg_tb_offset("COMPUTED_CRC"));
        // success, then BUSY while checking and while armed
        write_ok(cfg_tb_offset("BANK_CRC"), bank_crc_of(!active));
        commit(32'd500, accepted);
        first_accept = accepted;
        commit(32'd600, accepted);
        expect_outcome(O_BUSY, "busy checking");
        read_check(cfg_tb_offset("STATUS"));
        wait_until(first_accept + CFG_CHECK_CYCLES + 2);
        read_check(cfg_tb_offset("STATUS"));
        expect_outcome(O_ARMED, "armed after busy");
        commit(32'd600, accepted);
        expect_outcome(O_BUSY, "busy armed");
        // events below E keep the bank, E switches it
        auto_number = 495;
        auto_records = 1'b1;
        while (auto_number < 505) @(negedge clk);
        auto_records = 1'b0;
        wait_cycles(20);
        checks++;
        if (active != 1'b1 || outcome != O_SWITCHED) fail("reference: no switch at 500");
        read_check(cfg_tb_offset("STATUS"));
        expect_outcome(O_SWITCHED, "switched");
        // BUSY while the old bank drains, then TOO_LATE
        fill_shadow(0);
        commit((test_name == "commit_precedence") ? 32'd502 : 32'd800, accepted);
        expect_outcome(O_BUSY, "draining");
        wait_cycles(retire_lag + 10);
        read_check(cfg_tb_offset("INFLIGHT"));
        fill_shadow(5);
        commit(32'd504, accepted);
        expect_outcome(O_TOO_LATE, "too late");
        commit(32'd503, accepted);
        expect_outcome(O_TOO_LATE, "too late, older");
        quiet_events();
        check_plain_registers();
        compare_units();
      end

      "commit_tie": begin
        // acceptance a with a + CFG_CHECK_CYCLES before, at and after the tag of E
        if (!$value$plusargs("sweep=%d", sweep)) sweep = 0;
        retire_lag = 60;
        start_running();
        for (int offset = -3; offset <= 3; offset++) begin
          automatic bit [31:0] number = 32'(1000 * (offset + 5));
          bit switched;
          fill_shadow(4);
          write_ok(cfg_tb_offset("BANK_SHADOW"), 32'(offset + 100));  // CONFIG_ID
          write_ok(cfg_tb_offset("BANK_CRC"), bank_crc_of(!active));
          read_check(cfg_tb_offset("ID"));
          commit(number, accepted, 1'b1);
          // event E at tag cycle t = a + CFG_CHECK_CYCLES + offset, E - 1 before it
          place_record(accepted + CFG_CHECK_CYCLES + offset - 40, number - 1);
          place_record(accepted + CFG_CHECK_CYCLES + offset, number);
          place_record(accepted + CFG_CHECK_CYCLES + offset + 40, number + 1);
          wait_until(accepted + CFG_CHECK_CYCLES + 60);
          switched = offset > 0;
          checks++;
          if ((outcome == O_SWITCHED) != switched || (!switched && outcome != O_TOO_LATE))
            fail($sformatf("reference: offset %0d gives outcome %0d", offset, outcome));
          expect_outcome(switched ? O_SWITCHED : O_TOO_LATE, $sformatf("tie offset %0d", offset));
          wait_cycles(retire_lag + 10);
        end
        quiet_events();
        check_plain_registers();
      end

      "commit_tagged": begin
        // a commit named for an event already tagged, and predicted records
        retire_lag = 60;
        start_running();
        auto_number = 0;
        auto_predicted = 1'b1;
        auto_records = 1'b1;
        wait_cycles(4 * SLOT_CYCLES);
        fill_shadow(10);
        commit(32'd3, accepted);  // predicted numbers never make a commit late
        wait_until(accepted + CFG_CHECK_CYCLES + 4);
        expect_outcome(O_ARMED, "armed past predicted events");
        wait_cycles(4 * SLOT_CYCLES);
        checks++;
        if (active != 0) fail("reference: a predicted event switched the bank");
        read_check(cfg_tb_offset("STATUS"));
        auto_predicted = 1'b0;
        auto_number = 2;
        while (auto_number < 5) @(negedge clk);
        wait_cycles(SLOT_CYCLES);
        expect_outcome(O_SWITCHED, "switched at the loaded count");
        quiet_events();
        fill_shadow(10);
        auto_number = 40;
        auto_records = 1'b1;
        wait_cycles(3 * SLOT_CYCLES);
        commit(auto_number - 2, accepted);
        expect_outcome(O_TOO_LATE, "already tagged");
        commit(auto_number - 1, accepted);
        commit(auto_number + 100, accepted);
        wait_until(accepted + CFG_CHECK_CYCLES + 4);
        quiet_events();
        check_plain_registers();
        compare_units();
      end

      "commit_reload": begin
        // the count goes back 50 numbers, then a commit names an event after
        // the most recent entered one but before the older, higher ones
        automatic bit [31:0] highest;
        automatic bit [31:0] number;
        retire_lag = 60;
        start_running();
        auto_number = 32'hFFFF_FFF0;
        auto_records = 1'b1;
        wait_cycles(6 * SLOT_CYCLES);
        highest = auto_number - 1;
        auto_number = auto_number - 50;
        wait_cycles(3 * SLOT_CYCLES);
        fill_shadow(10);
        number = entered_num - 1;
        commit(number, accepted);
        expect_outcome(O_TOO_LATE, "older than the most recent event");
        number = entered_num + 26;
        checks++;
        if (serial_ge(number, highest)) fail("reload left no older, higher number");
        commit(number, accepted);
        expect_outcome(O_CHECKING, "after the most recent event");
        read_check(cfg_tb_offset("STATUS"));
        wait_until(accepted + CFG_CHECK_CYCLES + 4);
        expect_outcome(O_ARMED, "armed below the older numbers");
        read_check(cfg_tb_offset("STATUS"));
        while (serial_ge(number + 2, auto_number)) @(negedge clk);
        wait_cycles(SLOT_CYCLES);
        checks++;
        if (active != 1'b1) fail("reference: no switch at the commit's event");
        expect_outcome(O_SWITCHED, "switched at the commit's event");
        read_check(cfg_tb_offset("STATUS"));
        quiet_events();
        check_plain_registers();
        compare_units();
      end

      "drain": begin
        retire_lag = 700;
        start_running();
        fill_shadow(20);
        commit(32'd10, accepted);
        wait_until(accepted + CFG_CHECK_CYCLES + 4);
        auto_number = 5;
        auto_records = 1'b1;
        while (auto_number < 14) @(negedge clk);
        auto_records = 1'b0;
        // old bank events still in flight: every shadow write refused
        for (int index = 0; index < 30; index++) begin
          host_write(cfg_tb_offset("BANK_SHADOW") + cfg_tb_cal_seg(1, 1), $urandom(), resp);
          host_write(cfg_tb_offset("BANK_CRC"), $urandom(), resp);
          read_value(cfg_tb_offset("INFLIGHT"), value);
          read_value(cfg_tb_offset("STATUS"), value);
          wait_cycles(10);
          if (inflight[!active] == 0) break;
        end
        wait_cycles(retire_lag);
        host_write(cfg_tb_offset("BANK_SHADOW") + cfg_tb_cal_seg(1, 1), $urandom(), resp);
        checks++;
        if (resp != OKAY) fail("shadow still locked after the drain");
        quiet_events();
        check_plain_registers();
        compare_units();
      end

      "lock_meet": begin
        // Writes accepted from two cycles before to two cycles after the
        // change that unlocks the shadow. Kinds 0 and 1 meet the old bank's
        // last retire, 2 and 3 a check end that refuses, 4 and 5 a switch
        // with nothing in flight on the old bank. Odd kinds write COMMIT.
        automatic bit [31:0] number = 100;
        automatic int unsigned crc_address = cfg_tb_offset("BANK_CRC");
        automatic int unsigned commit_address = cfg_tb_offset("COMMIT");
        automatic int unsigned shadow_address = cfg_tb_offset("BANK_SHADOW") + cfg_tb_cal_seg(1, 1);
        automatic int expected_meetings = 0;
        retire_lag = 0;
        start_running();
        wait_cycles(8);
        begin
          automatic longint start = cycle;
          host_write(cfg_tb_offset("SNAPSHOT"), 32'h0, resp, 4'hF, 1'b1);
          accept_delay = int'(last_accept - start);
        end
        for (int kind = 0; kind < 6; kind++)
          for (int offset = -2; offset <= 2; offset++) begin
            automatic int unsigned address = kind[0] ? commit_address
                                                     : (kind == 4 ? shadow_address : crc_address);
            automatic longint target;
            automatic bit old_bank;
            if (offset == 0) expected_meetings++;
            $display("cycle %0d: kind %0d, write %0d cycles after the change", cycle, kind, offset);
            number += 10;
            wait_cycles(8);
            case (kind)
              // last retire of the old bank
              0, 1: begin
                arm(number);
                old_bank = active;
                place_record(cycle + 10, number - 1);
                place_record(cycle + 10 + SLOT_CYCLES, number);
                wait_cycles(20 + SLOT_CYCLES);
                target = cycle + 20;
                retire_by_hand(target - offset, old_bank);
                retire_by_hand(target + 5, !old_bank);
                write_in(target, address, kind[0] ? number + 1000 : $urandom(), target - offset);
              end
              // check end that refuses for a CRC mismatch
              2, 3: begin
                longint accepted;
                fill_shadow(3, 1'b0);
                commit(number, accepted, 1'b1);
                target = accepted + CFG_CHECK_CYCLES + offset;
                write_in(target, address, kind[0] ? number + 1000 : $urandom(),
                         accepted + CFG_CHECK_CYCLES);
              end
              // switch with nothing in flight on the old bank
              default: begin
                arm(number);
                target = cycle + 20;
                place_record(target - offset, number);
                write_in(target, address, kind[0] ? number + 1000 : $urandom(), target - offset);
                wait_cycles(10);
                retire_by_hand(cycle + 5, active);
              end
            endcase
            wait_cycles(10);
            if (state == S_CHECKING) wait_until(check_end + 4);
            check_plain_registers();
          end
        checks++;
        if (meetings != expected_meetings)
          fail($sformatf("%0d of %0d writes met the change", meetings, expected_meetings));
        compare_units();
      end

      "resync": begin
        retire_lag = 100;
        start_running();
        auto_number = 100;
        auto_records = 1'b1;
        fill_shadow(10);
        commit(32'd140, accepted);
        // resync while checking
        resync_at[cycle+200] = 1'b1;
        wait_cycles(400);
        checks++;
        if (running) fail("reference still running after the resync");
        start_running();
        auto_predicted = 1'b1;
        auto_number = 0;
        wait_until(accepted + CFG_CHECK_CYCLES + 4);
        expect_outcome(O_ARMED, "armed across the resync");
        // armed, another resync, predicted events do not switch
        resync_at[cycle+50] = 1'b1;
        wait_cycles(300);
        start_running();
        wait_cycles(5 * SLOT_CYCLES);
        checks++;
        if (active != 0) fail("reference switched on a predicted event");
        auto_predicted = 1'b0;
        auto_number = 139;
        while (auto_number < 142) @(negedge clk);
        wait_cycles(SLOT_CYCLES);
        expect_outcome(O_SWITCHED, "switched after the count loaded");
        quiet_events();
        check_plain_registers();
      end

      "timing": begin
        // orbit markers in and out of place, accepts, snapshots
        start_running();
        accept_at[cycle+5] = 1'b1;
        accept_at[cycle+6] = 1'b1;
        accept_at[cycle+100] = 1'b1;
        snapshot_at[cycle+150] = 1'b1;
        wait_cycles(200);
        check_plain_registers();
        begin
          automatic longint marker = cycle - cycle % CYCLES_PER_CROSSING + 40 * CYCLES_PER_CROSSING + 3;  // off the strobe
          orbit_at[marker] = 1'b1;
          marker = marker - 3 + 100 * CYCLES_PER_CROSSING;  // early
          orbit_at[marker] = 1'b1;
          marker += ORBIT_CROSSINGS * CYCLES_PER_CROSSING;  // in place
          orbit_at[marker] = 1'b1;
          wait_until(marker + 50);
          resync_at[cycle+10] = 1'b1;
          marker = cycle - cycle % CYCLES_PER_CROSSING + 333 * CYCLES_PER_CROSSING;  // first after the resync
          orbit_at[marker] = 1'b1;
          wait_until(marker + 3 * SLOT_CYCLES);
        end
        write_ok(cfg_tb_offset("SNAPSHOT"), 32'h1);
        check_plain_registers();
        checks++;
        if (counter[C_ORBIT_ERRORS] != 2 || counter[C_RESYNCS] != 1 || counter[C_ACCEPTS] != 3)
          fail($sformatf("reference counters: orbit errors %0d resyncs %0d accepts %0d",
                         counter[C_ORBIT_ERRORS], counter[C_RESYNCS], counter[C_ACCEPTS]));
      end

      "orbit_missing": begin
        // no marker for more than an orbit, so the slot crossing ID must wrap
        // from its last slot to 0 by itself
        start_running();
        wait_cycles(ORBIT_CROSSINGS * CYCLES_PER_CROSSING + 3 * SLOT_CYCLES);
        check_plain_registers();
      end

      "reset_midway": begin
        start_running();
        auto_records = 1'b1;
        fill_shadow(5);
        fork
          write_ok(cfg_tb_offset("BANK_SHADOW") + cfg_tb_cal_seg(2, 2), 32'h1);
          read_value(cfg_tb_offset("BANK_ACTIVE") + cfg_tb_cal_seg(2, 2), value);
        join_none
        wait_cycles(1);
        rst_n = 1'b0;
        disable fork;
        auto_records = 1'b0;
        record_at.delete();
        retire_at.delete();
        reference_reset();
        awvalid = 1'b0;
        wvalid = 1'b0;
        arvalid = 1'b0;
        aw_count = 0;
        w_count = 0;
        b_count = 0;
        ar_count = 0;
        r_count = 0;
        wait_cycles(3);
        // request present in the first cycle after reset
        arvalid = 1'b1;
        araddr = 16'(cfg_tb_offset("STATUS"));
        rst_n = 1'b1;
        reset_cycle = cycle;
        while (ar_count == 0) @(negedge clk);
        arvalid = 1'b0;
        while (r_count == 0) @(negedge clk);
        checks++;
        if (cycle - reset_cycle < clear_delay) fail("read answered inside the sweep");
        check_plain_registers();
        read_check(cfg_tb_offset("BANK_ACTIVE") + cfg_tb_cal_seg(2, 2));
        read_check(cfg_tb_offset("BANK_SHADOW") + cfg_tb_cal_seg(2, 2));
        compare_units();
      end

      default: fail($sformatf("unknown test %s", test_name));
    endcase

    wait_cycles(20);
    checks++;
    if (b_expect.size() != 0 || ar_addr_q.size() != 0) fail("host responses left over");
    if (snapshot_requests != snapshot_pulses) fail("snapshot pulses differ from requests");
    $display("%s: %0d checks, %0d errors", test_name, checks, errors);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED");
    $finish;
  end

endmodule
