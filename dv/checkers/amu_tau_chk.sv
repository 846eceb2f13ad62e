// Assertions on the rows, candidates, bank clear and isolation table of amu_tau

module amu_tau_chk (
    clk_i,
    rst_ni,
    tau_valid_i,
    tau_first_i,
    tau_last_i,
    tau_eta_i,
    tau_bank_i,
    tau_slot_i,
    cfg_tau_seed_thr_i,
    cfg_tau_thr_i,
    cfg_tau_had_min_i,
    cfgbus_valid_i,
    cfgbus_ready_o,
    cfgbus_write_i,
    cfgbus_bank_i,
    cfgbus_addr_i,
    cfgbus_wdata_i,
    cfgbus_rvalid_o,
    cfgbus_rdata_o,
    clear_done_o,
    tau_row_valid_o,
    tau_row_first_o,
    tau_row_last_o,
    tau_row_eta_o,
    tau_row_cand_o,
    table_read,
    table_read_bank,
    table_read_bin,
    table_host_read,
    table_host_bin,
    limits,
    cfgbus_rerr_o,
    ecc_evt_err_o,
    limits_uncorr
);

  `include "amu_defs.vh"

  localparam int TABLE_LAG = 2;  // table read to limits
  localparam int BIN_ADDR_W = $clog2(EG_ETA_BINS);
  localparam logic [CAND_ET_W-1:0] ET_FULL = '1;

  input logic clk_i;
  input logic rst_ni;
  input logic tau_valid_i;
  input logic tau_first_i;
  input logic tau_last_i;
  input logic [ETA_W-1:0] tau_eta_i;
  input logic tau_bank_i;
  input logic [TAU_SLOTS*TAU_SLOT_W-1:0] tau_slot_i;
  // The bind passes every port of the unit, and no assertion reads these
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [2*TAU_SEED_THR_W-1:0] cfg_tau_seed_thr_i;
  input logic [2*TAU_THR_W-1:0] cfg_tau_thr_i;
  input logic [2*TAU_HAD_MIN_W-1:0] cfg_tau_had_min_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic cfgbus_valid_i;
  input logic cfgbus_ready_o;
  input logic cfgbus_write_i;
  input logic cfgbus_bank_i;
  input logic [CFGBUS_ADDR_W-1:0] cfgbus_addr_i;
  input logic [CFGBUS_DATA_W-1:0] cfgbus_wdata_i;
  input logic cfgbus_rvalid_o;
  input logic [CFGBUS_DATA_W-1:0] cfgbus_rdata_o;
  input logic clear_done_o;
  input logic tau_row_valid_o;
  input logic tau_row_first_o;
  input logic tau_row_last_o;
  input logic [ETA_W-1:0] tau_row_eta_o;
  input logic [TAU_SLOTS*CAND_W-1:0] tau_row_cand_o;
  // internal
  input logic table_read;
  input logic table_read_bank;
  input logic [BIN_ADDR_W-1:0] table_read_bin;
  input logic table_host_read;  // host read of one limit, enabled at its RAM
  input logic [BIN_ADDR_W-1:0] table_host_bin;
  input logic [EG_ET_BINS*EG_ISO_W-1:0] limits;
  input logic cfgbus_rerr_o;
  input logic ecc_evt_err_o;
  input logic [EG_ET_BINS-1:0] limits_uncorr;  // limit k decoded as uncorrectable

  logic in_reset;
  assign in_reset = !rst_ni;

  logic write_accept;
  assign write_accept = cfgbus_valid_i && cfgbus_ready_o && cfgbus_write_i;

  // ROW AND SLOT HISTORY
  localparam int SIDE_W = 3 + ETA_W;  // valid, first, last, eta

  logic [SIDE_W-1:0] side_in;
  logic [SIDE_W-1:0] side_out;
  logic [SIDE_W-1:0] side_hist_q[TAU_DLY];
  logic [TAU_SLOTS*TAU_SLOT_W-1:0] slot_hist_q[TAU_DLY];

  assign side_in  = {tau_valid_i, tau_first_i, tau_last_i, tau_eta_i};
  assign side_out = {tau_row_valid_o, tau_row_first_o, tau_row_last_o, tau_row_eta_o};

  always_ff @(posedge clk_i) begin
    side_hist_q[0] <= side_in;
    slot_hist_q[0] <= tau_slot_i;
    for (int stage = 1; stage < TAU_DLY; stage++) begin
      side_hist_q[stage] <= side_hist_q[stage-1];
      slot_hist_q[stage] <= slot_hist_q[stage-1];
    end
  end

  // CANDIDATE FIELDS
  logic [TAU_SLOTS-1:0] filled;
  logic [TAU_SLOTS-1:0] bad_shape;  // zero ET, bit 31, eta or phi triple wrong
  logic [TAU_SLOTS-1:0] flag_mismatch;  // saturated flag differs from ET == 0xFFFF
  logic [TAU_SLOTS-1:0] no_slot;  // no local maximum at its phi in the input slot

  always_comb begin
    for (int slot = 0; slot < TAU_SLOTS; slot++) begin
      logic [CAND_W-1:0] cand;
      logic [CAND_ET_W-1:0] et;
      logic [PHI_W-1:0] phi;
      logic [TAU_SLOT_W-1:0] source;
      cand = tau_row_cand_o[slot*CAND_W+:CAND_W];
      et = cand[CAND_ET_LSB+:CAND_ET_W];
      phi = cand[CAND_PHI_LSB+:PHI_W];
      source = slot_hist_q[TAU_DLY-1][slot*TAU_SLOT_W+:TAU_SLOT_W];
      filled[slot] = cand != '0;
      bad_shape[slot] = filled[slot] && (et == '0 || cand[CAND_W-1] != 1'b0
          || cand[CAND_ETA_LSB+:ETA_W] != tau_row_eta_o || int'(phi) / 3 != slot
          || int'(phi) >= NUM_PHI);
      flag_mismatch[slot] = filled[slot] && (cand[CAND_SAT_BIT] != (et == ET_FULL));
      no_slot[slot] = filled[slot] && (!source[TAU_SLOT_VALID_BIT]
          || int'(source[TAU_SLOT_COL_LSB+:TAU_SLOT_COL_W]) != int'(phi) - 3 * slot
          || cand[CAND_SAT_BIT] != source[TAU_SLOT_SAT_BIT]);
    end
  end

  // ROW TIMING
  a_row_in_known :
  assert property (@(posedge clk_i) disable iff (in_reset) !$isunknown(tau_valid_i))
  else $error("amu_tau: tau_valid_i unknown");

  a_row_after_clear :
  assert property (@(posedge clk_i) disable iff (in_reset) tau_valid_i |-> clear_done_o)
  else $error("amu_tau: row arrived before the bank clear ended");

  a_row_out :
  assert property (@(posedge clk_i) disable iff (in_reset)
      tau_valid_i |-> ##TAU_DLY tau_row_valid_o)
  else $error("amu_tau: no row %0d cycles after the slots", TAU_DLY);

  a_row_sideband :
  assert property (@(posedge clk_i) disable iff (in_reset)
      tau_row_valid_o |-> side_out == side_hist_q[TAU_DLY-1])
  else $error("amu_tau: row out without the slots' sideband %0d cycles before", TAU_DLY);

  a_row_valid_known :
  assert property (@(posedge clk_i) disable iff (in_reset) !$isunknown(tau_row_valid_o))
  else $error("amu_tau: tau_row_valid_o unknown");

  logic cand_known;
  assign cand_known = !$isunknown(tau_row_cand_o);

  a_row_cand_known :
  assert property (@(posedge clk_i) disable iff (in_reset) tau_row_valid_o |-> cand_known)
  else $error("amu_tau: unknown candidate in a row");

  a_idle_cand_zero :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !tau_row_valid_o && cand_known |-> tau_row_cand_o == '0)
  else $error("amu_tau: candidate outside a row");

  // CANDIDATES
  a_cand_shape :
  assert property (@(posedge clk_i) disable iff (in_reset) tau_row_valid_o |-> bad_shape == '0)
  else $error("amu_tau: candidate fields malformed (slots %b)", bad_shape);

  a_cand_flag :
  assert property (@(posedge clk_i) disable iff (in_reset) tau_row_valid_o |-> flag_mismatch == '0)
  else $error("amu_tau: saturated flag disagrees with ET (slots %b)", flag_mismatch);

  a_cand_needs_slot :
  assert property (@(posedge clk_i) disable iff (in_reset) tau_row_valid_o |-> no_slot == '0)
  else $error("amu_tau: candidate without its local maximum in the input slot (slots %b)",
              no_slot);

  // BANK CLEAR
  a_clear_known :
  assert property (@(posedge clk_i) disable iff (in_reset) !$isunknown(clear_done_o))
  else $error("amu_tau: clear_done_o unknown");

  a_clear_stays :
  assert property (@(posedge clk_i) disable iff (in_reset) clear_done_o |=> clear_done_o)
  else $error("amu_tau: clear_done_o fell");

  // CONFIGURATION BUS
  a_pipeline_first :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cfgbus_valid_i && table_read && cfgbus_bank_i == table_read_bank |-> !cfgbus_ready_o)
  else $error("amu_tau: request taken for the bank the pipeline reads");

  a_rdata_reserved :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cfgbus_rvalid_o |-> cfgbus_rdata_o[CFGBUS_DATA_W-1:EG_ISO_W] == '0)
  else $error("amu_tau: reserved bits of TAU_ISO read as set");

  // TABLE READS INSIDE THE RAMS
  // Each RAM holds EG_ETA_BINS entries, fewer than its address reaches.
  a_table_read_bin :
  assert property (@(posedge clk_i) disable iff (in_reset)
      table_read |-> int'(table_read_bin) < EG_ETA_BINS)
  else $error("amu_tau: pipeline reads eta bin %0d of %0d", table_read_bin, EG_ETA_BINS);

  a_table_host_bin :
  assert property (@(posedge clk_i) disable iff (in_reset)
      table_host_read |-> int'(table_host_bin) < EG_ETA_BINS)
  else $error("amu_tau: host reads eta bin %0d of %0d", table_host_bin, EG_ETA_BINS);

  // TABLE CONTENT
  // A shadow of both banks, cleared with the RAMs, predicts every host read
  // and every row of limits the pipeline reads.
  logic [EG_ISO_W-1:0] shadow_q[2][TAU_ISO_WORDS];
  logic [EG_ISO_W-1:0] read_want_q[CFGBUS_RD_LAT];
  logic [EG_ET_BINS*EG_ISO_W-1:0] limits_want_q[TABLE_LAG];
  logic [TABLE_LAG-1:0] limits_due_q;
  logic [EG_ET_BINS*EG_ISO_W-1:0] limits_want_now;

  always_comb begin
    for (int et_bin = 0; et_bin < EG_ET_BINS; et_bin++) begin
      limits_want_now[et_bin*EG_ISO_W+:EG_ISO_W] =
          shadow_q[table_read_bank][int'(table_read_bin)*EG_ET_BINS+et_bin];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int word = 0; word < TAU_ISO_WORDS; word++) begin
          shadow_q[bank][word] <= '0;
        end
      end
      limits_due_q <= '0;
    end else begin
      if (write_accept && int'(cfgbus_addr_i) < TAU_ISO_WORDS) begin
        shadow_q[cfgbus_bank_i][cfgbus_addr_i] <= cfgbus_wdata_i[EG_ISO_W-1:0];
      end
      limits_due_q <= {limits_due_q[TABLE_LAG-2:0], table_read};
    end
  end

  always_ff @(posedge clk_i) begin
    read_want_q[0] <= int'(cfgbus_addr_i) < TAU_ISO_WORDS ?
        shadow_q[cfgbus_bank_i][cfgbus_addr_i] : '0;
    limits_want_q[0] <= limits_want_now;
    for (int stage = 1; stage < CFGBUS_RD_LAT; stage++) begin
      read_want_q[stage] <= read_want_q[stage-1];
    end
    for (int stage = 1; stage < TABLE_LAG; stage++) begin
      limits_want_q[stage] <= limits_want_q[stage-1];
    end
  end

  // An uncorrectable limit, as the table's decoder finds it, reads as zero.
  logic [EG_ET_BINS*EG_ISO_W-1:0] limits_expected;

  always_comb begin
    for (int et_bin = 0; et_bin < EG_ET_BINS; et_bin++) begin
      limits_expected[et_bin*EG_ISO_W+:EG_ISO_W] = limits_uncorr[et_bin] ? '0 :
          limits_want_q[TABLE_LAG-1][et_bin*EG_ISO_W+:EG_ISO_W];
    end
  end

  // TABLE ERRORS
  a_rerr_with_rvalid :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cfgbus_rerr_o |-> cfgbus_rvalid_o && cfgbus_rdata_o == '0)
  else $error("amu_tau: read error without read data valid and zero data");

  a_evt_err_last_row :
  assert property (@(posedge clk_i) disable iff (in_reset) ecc_evt_err_o |-> tau_row_last_o)
  else $error("amu_tau: event table error outside the last row");

  a_read_data :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cfgbus_rvalid_o && !cfgbus_rerr_o |->
          cfgbus_rdata_o[EG_ISO_W-1:0] == read_want_q[CFGBUS_RD_LAT-1])
  else $error("amu_tau: TAU_ISO read returned %h, last written %h", cfgbus_rdata_o,
              read_want_q[CFGBUS_RD_LAT-1]);

  a_table_row :
  assert property (@(posedge clk_i) disable iff (in_reset)
      limits_due_q[TABLE_LAG-1] |-> limits == limits_expected)
  else $error("amu_tau: pipeline limits differ from the last writes of their bank and eta bin");

endmodule
