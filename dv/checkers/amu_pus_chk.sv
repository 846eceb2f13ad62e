// Assertions on the rows, candidates, bank clear and bus port of amu_pus

module amu_pus_chk (
    clk_i,
    rst_ni,
    jet_row_valid_i,
    jet_row_first_i,
    jet_row_last_i,
    jet_row_eta_i,
    jet_row_bank_i,
    jet_slot_valid_i,
    jet_slot_phi_i,
    jet_slot_sum_i,
    jet_slot_strips_i,
    jet_slot_sat_i,
    cfg_pus_mode_i,
    cfgbus_valid_i,
    cfgbus_ready_o,
    cfgbus_write_i,
    cfgbus_bank_i,
    cfgbus_addr_i,
    cfgbus_wdata_i,
    cfgbus_rvalid_o,
    cfgbus_rdata_o,
    clear_done_o,
    pus_row_valid_o,
    pus_row_first_o,
    pus_row_last_o,
    pus_row_eta_o,
    pus_row_cand_o,
    cfgbus_rerr_o,
    ecc_evt_err_o
);

  `include "amu_defs.vh"

  input logic clk_i;
  input logic rst_ni;
  input logic jet_row_valid_i;
  input logic jet_row_first_i;
  input logic jet_row_last_i;
  input logic [ETA_W-1:0] jet_row_eta_i;
  input logic jet_row_bank_i;
  input logic [JET_SLOTS-1:0] jet_slot_valid_i;
  input logic [JET_SLOTS*PHI_W-1:0] jet_slot_phi_i;
  input logic [JET_SLOTS-1:0] jet_slot_sat_i;
  input logic cfgbus_valid_i;
  input logic cfgbus_ready_o;
  input logic cfgbus_write_i;
  input logic cfgbus_bank_i;
  input logic [CFGBUS_ADDR_W-1:0] cfgbus_addr_i;
  // The bind passes every port of the unit, and no assertion reads these
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [JET_SLOTS*JET_SUM_W-1:0] jet_slot_sum_i;
  input logic [JET_SLOTS*4*STRIP_SUM_W-1:0] jet_slot_strips_i;
  input logic [1:0] cfg_pus_mode_i;
  input logic [CFGBUS_DATA_W-1:0] cfgbus_wdata_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input logic cfgbus_rvalid_o;
  input logic [CFGBUS_DATA_W-1:0] cfgbus_rdata_o;
  input logic clear_done_o;
  input logic pus_row_valid_o;
  input logic pus_row_first_o;
  input logic pus_row_last_o;
  input logic [ETA_W-1:0] pus_row_eta_o;
  input logic [JET_SLOTS*CAND_W-1:0] pus_row_cand_o;
  input logic cfgbus_rerr_o;
  input logic ecc_evt_err_o;

  localparam int GROUP = NUM_PHI / JET_SLOTS;
  localparam logic [CAND_ET_W-1:0] ET_MAX = '1;
  localparam int WORD1_BITS = JCAL_OFS_W;  // implemented bits of JCAL_SEG1
  localparam int WORD0_BITS = JCAL_SLOPE_LSB + JCAL_SLOPE_W;  // of JCAL_SEG0

  logic in_reset;
  assign in_reset = !rst_ni;

  // ROW AND READ HISTORY
  localparam int SIDE_W = 3 + ETA_W;  // valid, first, last, eta

  logic [SIDE_W-1:0] side_in;
  logic [SIDE_W-1:0] side_out;
  logic [SIDE_W-1:0] side_hist_q[PUS_DLY];
  logic [JET_SLOTS-1:0] jet_hist_q[PUS_DLY];  // slot holds a jet
  logic [JET_SLOTS-1:0] sat_hist_q[PUS_DLY];  // slot holds a saturated jet
  logic [JET_SLOTS*PHI_W-1:0] phi_hist_q[PUS_DLY];
  logic [CFGBUS_RD_LAT-1:0] word_hist_q;  // JCAL_SEG1 read

  assign side_in  = {jet_row_valid_i, jet_row_first_i, jet_row_last_i, jet_row_eta_i};
  assign side_out = {pus_row_valid_o, pus_row_first_o, pus_row_last_o, pus_row_eta_o};

  always_ff @(posedge clk_i) begin
    side_hist_q[0] <= side_in;
    jet_hist_q[0]  <= jet_slot_valid_i & {JET_SLOTS{jet_row_valid_i}};
    sat_hist_q[0]  <= jet_slot_valid_i & jet_slot_sat_i & {JET_SLOTS{jet_row_valid_i}};
    phi_hist_q[0]  <= jet_slot_phi_i;
    for (int stage = 1; stage < PUS_DLY; stage++) begin
      side_hist_q[stage] <= side_hist_q[stage-1];
      jet_hist_q[stage]  <= jet_hist_q[stage-1];
      sat_hist_q[stage]  <= sat_hist_q[stage-1];
      phi_hist_q[stage]  <= phi_hist_q[stage-1];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      word_hist_q <= '0;
    end else begin
      word_hist_q <= {word_hist_q[CFGBUS_RD_LAT-2:0], cfgbus_addr_i[0]};
    end
  end

  // CANDIDATE FIELDS
  logic [JET_SLOTS-1:0] bad_shape;  // flag bits, eta or phi group wrong
  logic [JET_SLOTS-1:0] flag_mismatch;  // saturated flag differs from ET == 0xFFFF
  logic [JET_SLOTS-1:0] filled;

  always_comb begin
    for (int slot = 0; slot < JET_SLOTS; slot++) begin
      logic [CAND_W-1:0] cand;
      logic [CAND_ET_W-1:0] et;
      cand = pus_row_cand_o[slot*CAND_W+:CAND_W];
      et = cand[CAND_ET_LSB+:CAND_ET_W];
      filled[slot] = cand != '0;
      bad_shape[slot] = filled[slot] && (et == '0 || cand[CAND_W-1:CAND_ISO_BIT] != '0
          || cand[CAND_ETA_LSB+:ETA_W] != pus_row_eta_o
          || int'(cand[CAND_PHI_LSB+:PHI_W]) / GROUP != slot);
      flag_mismatch[slot] = filled[slot] && (cand[CAND_SAT_BIT] != (et == ET_MAX));
    end
  end

  // INPUT ROWS
  a_row_in_known :
  assert property (@(posedge clk_i) disable iff (in_reset) !$isunknown(jet_row_valid_i))
  else $error("amu_pus: jet_row_valid_i unknown");

  a_row_after_clear :
  assert property (@(posedge clk_i) disable iff (in_reset) jet_row_valid_i |-> clear_done_o)
  else $error("amu_pus: row arrived before the bank clear ended");

  // ROW TIMING
  a_row_out :
  assert property (@(posedge clk_i) disable iff (in_reset)
      jet_row_valid_i |-> ##PUS_DLY pus_row_valid_o)
  else $error("amu_pus: no row %0d cycles after the input row", PUS_DLY);

  a_row_sideband :
  assert property (@(posedge clk_i) disable iff (in_reset)
      pus_row_valid_o |-> side_out == side_hist_q[PUS_DLY-1])
  else $error("amu_pus: row out without the input row's sideband %0d cycles before", PUS_DLY);

  a_row_valid_known :
  assert property (@(posedge clk_i) disable iff (in_reset) !$isunknown(pus_row_valid_o))
  else $error("amu_pus: pus_row_valid_o unknown");

  logic cand_known;
  assign cand_known = !$isunknown(pus_row_cand_o);

  a_row_cand_known :
  assert property (@(posedge clk_i) disable iff (in_reset) pus_row_valid_o |-> cand_known)
  else $error("amu_pus: unknown candidate in a row");

  // CANDIDATES
  for (genvar slot = 0; slot < JET_SLOTS; slot++) begin : g_slot
    logic [CAND_W-1:0] cand;
    assign cand = pus_row_cand_o[slot*CAND_W+:CAND_W];

    a_cand_shape :
    assert property (@(posedge clk_i) disable iff (in_reset) pus_row_valid_o |-> !bad_shape[slot])
    else $error("amu_pus: slot %0d candidate fields malformed", slot);

    a_cand_flag :
    assert property (@(posedge clk_i) disable iff (in_reset)
        pus_row_valid_o |-> !flag_mismatch[slot])
    else $error("amu_pus: slot %0d saturated flag disagrees with ET", slot);

    a_cand_needs_jet :
    assert property (@(posedge clk_i) disable iff (in_reset)
        pus_row_valid_o && !jet_hist_q[PUS_DLY-1][slot] |-> !filled[slot])
    else $error("amu_pus: slot %0d candidate without a jet", slot);

    a_cand_phi :
    assert property (@(posedge clk_i) disable iff (in_reset)
        pus_row_valid_o && filled[slot] |->
            cand[CAND_PHI_LSB+:PHI_W] == phi_hist_q[PUS_DLY-1][slot*PHI_W+:PHI_W])
    else $error("amu_pus: slot %0d candidate phi differs from its seed", slot);

    a_cand_sat :
    assert property (@(posedge clk_i) disable iff (in_reset)
        pus_row_valid_o && sat_hist_q[PUS_DLY-1][slot] |->
            cand[CAND_ET_LSB+:CAND_ET_W] == ET_MAX && cand[CAND_SAT_BIT])
    else $error("amu_pus: slot %0d saturated jet without ET 0xFFFF and its flag", slot);
  end

  // BANK CLEAR
  a_clear_known :
  assert property (@(posedge clk_i) disable iff (in_reset) !$isunknown(clear_done_o))
  else $error("amu_pus: clear_done_o unknown");

  a_clear_stays :
  assert property (@(posedge clk_i) disable iff (in_reset) clear_done_o |=> clear_done_o)
  else $error("amu_pus: clear_done_o fell");

  // CONFIGURATION BUS
  a_pipeline_first :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cfgbus_valid_i && jet_row_valid_i && cfgbus_bank_i == jet_row_bank_i |-> !cfgbus_ready_o)
  else $error("amu_pus: request taken for the bank the pipeline reads");

  a_rdata_reserved_seg0 :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cfgbus_rvalid_o && !word_hist_q[CFGBUS_RD_LAT-1] |->
          cfgbus_rdata_o[CFGBUS_DATA_W-1:WORD0_BITS] == '0)
  else $error("amu_pus: reserved bits of JCAL_SEG0 read as set");

  a_rdata_reserved_seg1 :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cfgbus_rvalid_o && word_hist_q[CFGBUS_RD_LAT-1] |->
          cfgbus_rdata_o[CFGBUS_DATA_W-1:WORD1_BITS] == '0)
  else $error("amu_pus: reserved bits of JCAL_SEG1 read as set");

  // TABLE ERRORS
  a_rerr_with_rvalid :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cfgbus_rerr_o |-> cfgbus_rvalid_o && cfgbus_rdata_o == '0)
  else $error("amu_pus: read error without read data valid and zero data");

  a_evt_err_last_row :
  assert property (@(posedge clk_i) disable iff (in_reset) ecc_evt_err_o |-> pus_row_last_o)
  else $error("amu_pus: event table error outside the last row");

endmodule
