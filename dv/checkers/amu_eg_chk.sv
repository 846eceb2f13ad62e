// Assertions on the rows, seeds, candidates, tau slots, bank clear and bus port of amu_eg

module amu_eg_chk (
    clk_i,
    rst_ni,
    win_valid_i,
    win_first_i,
    win_last_i,
    win_eta_i,
    win_bank_i,
    win_full_i,
    cfg_eg_seed_thr_i,
    cfg_eg_cluster_thr_i,
    cfg_eg_had_max_i,
    cfgbus_valid_i,
    cfgbus_ready_o,
    cfgbus_write_i,
    cfgbus_bank_i,
    cfgbus_addr_i,
    cfgbus_wdata_i,
    cfgbus_rvalid_o,
    cfgbus_rdata_o,
    clear_done_o,
    eg_row_valid_o,
    eg_row_first_o,
    eg_row_last_o,
    eg_row_eta_o,
    eg_row_cand_o,
    tau_valid_o,
    tau_first_o,
    tau_last_o,
    tau_eta_o,
    tau_bank_o,
    tau_slot_o,
    seed,
    tau_max,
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

  localparam int SEED_LAG = 3;  // window to seeds
  localparam int CAND_LAG = EG_DLY - SEED_LAG;  // seeds to candidate words
  localparam int TABLE_LAG = 2;  // table read to limits
  localparam int ET_BIN_W = $clog2(EG_ET_BINS);
  localparam int BIN_ADDR_W = $clog2(EG_ETA_BINS);
  localparam logic [CAND_ET_W-1:0] ET_FULL = '1;

  input logic clk_i;
  input logic rst_ni;
  input logic win_valid_i;
  input logic win_first_i;
  input logic win_last_i;
  input logic [ETA_W-1:0] win_eta_i;
  input logic win_bank_i;
  // The bind passes every port of the unit, and no assertion reads these
  /* verilator lint_off UNUSEDSIGNAL */
  input logic [WIN_FULL_W-1:0] win_full_i;
  input logic [2*EG_SEED_THR_W-1:0] cfg_eg_seed_thr_i;
  input logic [2*EG_CLUSTER_THR_W-1:0] cfg_eg_cluster_thr_i;
  input logic [2*EG_HAD_MAX_W-1:0] cfg_eg_had_max_i;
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
  input logic eg_row_valid_o;
  input logic eg_row_first_o;
  input logic eg_row_last_o;
  input logic [ETA_W-1:0] eg_row_eta_o;
  input logic [EG_SLOTS*CAND_W-1:0] eg_row_cand_o;
  input logic tau_valid_o;
  input logic tau_first_o;
  input logic tau_last_o;
  input logic [ETA_W-1:0] tau_eta_o;
  input logic tau_bank_o;
  input logic [TAU_SLOTS*TAU_SLOT_W-1:0] tau_slot_o;
  // internal
  input logic [NUM_PHI-1:0] seed;
  input logic [NUM_PHI-1:0] tau_max;  // tau local maxima, one cycle before the slots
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

  // ROW AND SEED HISTORY
  localparam int SIDE_W = 3 + ETA_W;  // valid, first, last, eta

  logic [SIDE_W-1:0] side_in;
  logic [SIDE_W-1:0] side_out;
  logic [SIDE_W-1:0] side_hist_q[EG_DLY];
  logic [NUM_PHI-1:0] seed_hist_q[CAND_LAG];

  assign side_in  = {win_valid_i, win_first_i, win_last_i, win_eta_i};
  assign side_out = {eg_row_valid_o, eg_row_first_o, eg_row_last_o, eg_row_eta_o};

  always_ff @(posedge clk_i) begin
    side_hist_q[0] <= side_in;
    seed_hist_q[0] <= seed;
    for (int stage = 1; stage < EG_DLY; stage++) begin
      side_hist_q[stage] <= side_hist_q[stage-1];
    end
    for (int stage = 1; stage < CAND_LAG; stage++) begin
      seed_hist_q[stage] <= seed_hist_q[stage-1];
    end
  end

  // Seeds are judged only for rows of an event
  logic seed_row;
  assign seed_row = side_hist_q[SEED_LAG-1][SIDE_W-1];

  // SEED INVARIANTS
  logic [NUM_PHI-1:0] seed_next;  // seed at phi+1
  logic [EG_SLOTS-1:0] slot_double;
  assign seed_next = {seed[0], seed[NUM_PHI-1:1]};

  always_comb begin
    for (int slot = 0; slot < EG_SLOTS; slot++) begin
      slot_double[slot] = seed[2*slot] && seed[2*slot+1];
    end
  end

  a_seed_known :
  assert property (@(posedge clk_i) disable iff (in_reset) seed_row |-> !$isunknown(seed))
  else $error("amu_eg: seed vector unknown");

  a_seed_apart :
  assert property (@(posedge clk_i) disable iff (in_reset) seed_row |-> (seed & seed_next) == '0)
  else $error("amu_eg: seeds in two adjacent columns of a row");

  a_slot_single :
  assert property (@(posedge clk_i) disable iff (in_reset) seed_row |-> slot_double == '0)
  else $error("amu_eg: two seeds for one candidate slot");

  a_seed_count :
  assert property (@(posedge clk_i) disable iff (in_reset)
      seed_row |-> $countones(seed) <= EG_SLOTS)
  else $error("amu_eg: more seeds in a row than candidate slots");

  // CANDIDATE FIELDS
  logic [EG_SLOTS-1:0] filled;
  logic [EG_SLOTS-1:0] bad_shape;  // zero ET, bit 31, eta or phi pair wrong
  logic [EG_SLOTS-1:0] flag_mismatch;  // saturated flag differs from ET == 0xFFFF
  logic [EG_SLOTS-1:0] no_seed;

  always_comb begin
    for (int slot = 0; slot < EG_SLOTS; slot++) begin
      logic [CAND_W-1:0] cand;
      logic [CAND_ET_W-1:0] et;
      logic [PHI_W-1:0] phi;
      cand = eg_row_cand_o[slot*CAND_W+:CAND_W];
      et = cand[CAND_ET_LSB+:CAND_ET_W];
      phi = cand[CAND_PHI_LSB+:PHI_W];
      filled[slot] = cand != '0;
      bad_shape[slot] = filled[slot] && (et == '0 || cand[CAND_W-1] != 1'b0
          || cand[CAND_ETA_LSB+:ETA_W] != eg_row_eta_o || int'(phi) / 2 != slot);
      flag_mismatch[slot] = filled[slot] && (cand[CAND_SAT_BIT] != (et == ET_FULL));
      no_seed[slot] = filled[slot] && !seed_hist_q[CAND_LAG-1][phi];
    end
  end

  // ROW TIMING
  a_row_in_known :
  assert property (@(posedge clk_i) disable iff (in_reset) !$isunknown(win_valid_i))
  else $error("amu_eg: win_valid_i unknown");

  a_row_after_clear :
  assert property (@(posedge clk_i) disable iff (in_reset) win_valid_i |-> clear_done_o)
  else $error("amu_eg: row arrived before the bank clear ended");

  a_row_out :
  assert property (@(posedge clk_i) disable iff (in_reset) win_valid_i |-> ##EG_DLY eg_row_valid_o)
  else $error("amu_eg: no row %0d cycles after the window", EG_DLY);

  a_row_sideband :
  assert property (@(posedge clk_i) disable iff (in_reset)
      eg_row_valid_o |-> side_out == side_hist_q[EG_DLY-1])
  else $error("amu_eg: row out without the window's sideband %0d cycles before", EG_DLY);

  a_row_valid_known :
  assert property (@(posedge clk_i) disable iff (in_reset) !$isunknown(eg_row_valid_o))
  else $error("amu_eg: eg_row_valid_o unknown");

  logic cand_known;
  assign cand_known = !$isunknown(eg_row_cand_o);

  a_row_cand_known :
  assert property (@(posedge clk_i) disable iff (in_reset) eg_row_valid_o |-> cand_known)
  else $error("amu_eg: unknown candidate in a row");

  a_idle_cand_zero :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !eg_row_valid_o && cand_known |-> eg_row_cand_o == '0)
  else $error("amu_eg: candidate outside a row");

  // CANDIDATES
  a_cand_shape :
  assert property (@(posedge clk_i) disable iff (in_reset) eg_row_valid_o |-> bad_shape == '0)
  else $error("amu_eg: candidate fields malformed (slots %b)", bad_shape);

  a_cand_flag :
  assert property (@(posedge clk_i) disable iff (in_reset) eg_row_valid_o |-> flag_mismatch == '0)
  else $error("amu_eg: saturated flag disagrees with ET (slots %b)", flag_mismatch);

  a_cand_needs_seed :
  assert property (@(posedge clk_i) disable iff (in_reset) eg_row_valid_o |-> no_seed == '0)
  else $error("amu_eg: candidate without a seed at its phi (slots %b)", no_seed);

  // TAU SLOTS
  localparam int TAU_SIDE_W = SIDE_W + 1;  // and bank

  logic [TAU_SIDE_W-1:0] tau_side_hist_q[TAU_PORT_DLY];
  logic [NUM_PHI-1:0] tau_max_q;
  logic [NUM_PHI-1:0] tau_max_next;  // at phi+1
  logic [NUM_PHI-1:0] tau_max_next2;  // at phi+2
  logic tau_max_row;

  always_ff @(posedge clk_i) begin
    tau_side_hist_q[0] <= {side_in, win_bank_i};
    for (int stage = 1; stage < TAU_PORT_DLY; stage++) begin
      tau_side_hist_q[stage] <= tau_side_hist_q[stage-1];
    end
    tau_max_q <= tau_max;
  end

  assign tau_max_row = tau_side_hist_q[TAU_PORT_DLY-2][TAU_SIDE_W-1];
  assign tau_max_next = {tau_max[0], tau_max[NUM_PHI-1:1]};
  assign tau_max_next2 = {tau_max[1:0], tau_max[NUM_PHI-1:2]};

  logic [TAU_SLOTS-1:0] tau_bad_slot;  // zero padding, column or its local maximum wrong
  logic [TAU_SLOTS-1:0] tau_lost_max;  // a local maximum of the triple without a slot

  always_comb begin
    for (int slot = 0; slot < TAU_SLOTS; slot++) begin
      logic [TAU_SLOT_W-1:0] word;
      int column;
      logic triple_max;
      word = tau_slot_o[slot*TAU_SLOT_W+:TAU_SLOT_W];
      column = int'(word[TAU_SLOT_COL_LSB+:TAU_SLOT_COL_W]);
      triple_max = 1'b0;
      for (int offset = 0; offset < 3; offset++) begin
        if (3 * slot + offset < NUM_PHI) triple_max |= tau_max_q[3*slot+offset];
      end
      if (!word[TAU_SLOT_VALID_BIT]) begin
        tau_bad_slot[slot] = word != '0;
      end else begin
        tau_bad_slot[slot] = column > 2 || 3 * slot + column >= NUM_PHI
            || !tau_max_q[(3*slot+column)%NUM_PHI];
      end
      tau_lost_max[slot] = triple_max && !word[TAU_SLOT_VALID_BIT];
    end
  end

  a_tau_max_apart :
  assert property (@(posedge clk_i) disable iff (in_reset)
      tau_max_row |-> (tau_max & (tau_max_next | tau_max_next2)) == '0)
  else $error("amu_eg: tau local maxima less than three columns apart");

  a_tau_row_out :
  assert property (@(posedge clk_i) disable iff (in_reset)
      win_valid_i |-> ##TAU_PORT_DLY tau_valid_o)
  else $error("amu_eg: no tau row %0d cycles after the window", TAU_PORT_DLY);

  a_tau_sideband :
  assert property (@(posedge clk_i) disable iff (in_reset)
      tau_valid_o |-> {tau_valid_o, tau_first_o, tau_last_o, tau_eta_o, tau_bank_o}
          == tau_side_hist_q[TAU_PORT_DLY-1])
  else $error("amu_eg: tau row out without the window's sideband %0d cycles before",
              TAU_PORT_DLY);

  logic tau_slot_known;
  assign tau_slot_known = !$isunknown(tau_slot_o);

  a_tau_slot_known :
  assert property (@(posedge clk_i) disable iff (in_reset) tau_valid_o |-> tau_slot_known)
  else $error("amu_eg: unknown tau slot in a row");

  a_tau_idle_zero :
  assert property (@(posedge clk_i) disable iff (in_reset)
      !tau_valid_o && tau_slot_known |-> tau_slot_o == '0)
  else $error("amu_eg: tau slot outside a row");

  a_tau_slot_shape :
  assert property (@(posedge clk_i) disable iff (in_reset) tau_valid_o |-> tau_bad_slot == '0)
  else $error("amu_eg: tau slot malformed (slots %b)", tau_bad_slot);

  a_tau_slot_complete :
  assert property (@(posedge clk_i) disable iff (in_reset) tau_valid_o |-> tau_lost_max == '0)
  else $error("amu_eg: tau local maximum without its slot (slots %b)", tau_lost_max);

  // BANK CLEAR
  a_clear_known :
  assert property (@(posedge clk_i) disable iff (in_reset) !$isunknown(clear_done_o))
  else $error("amu_eg: clear_done_o unknown");

  a_clear_stays :
  assert property (@(posedge clk_i) disable iff (in_reset) clear_done_o |=> clear_done_o)
  else $error("amu_eg: clear_done_o fell");

  // CONFIGURATION BUS
  a_pipeline_first :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cfgbus_valid_i && table_read && cfgbus_bank_i == table_read_bank |-> !cfgbus_ready_o)
  else $error("amu_eg: request taken for the bank the pipeline reads");

  a_rdata_reserved :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cfgbus_rvalid_o |-> cfgbus_rdata_o[CFGBUS_DATA_W-1:EG_ISO_W] == '0)
  else $error("amu_eg: reserved bits of EG_ISO read as set");

  // TABLE READS INSIDE THE RAMS
  // Each RAM holds EG_ETA_BINS entries, fewer than its address reaches.
  a_table_read_bin :
  assert property (@(posedge clk_i) disable iff (in_reset)
      table_read |-> int'(table_read_bin) < EG_ETA_BINS)
  else $error("amu_eg: pipeline reads eta bin %0d of %0d", table_read_bin, EG_ETA_BINS);

  a_table_host_bin :
  assert property (@(posedge clk_i) disable iff (in_reset)
      table_host_read |-> int'(table_host_bin) < EG_ETA_BINS)
  else $error("amu_eg: host reads eta bin %0d of %0d", table_host_bin, EG_ETA_BINS);

  // TABLE CONTENT
  // A shadow of both banks, cleared with the RAMs, predicts every host read
  // and every row of limits the pipeline reads.
  logic [EG_ISO_W-1:0] shadow_q[2][EG_ISO_WORDS];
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
        for (int word = 0; word < EG_ISO_WORDS; word++) begin
          shadow_q[bank][word] <= '0;
        end
      end
      limits_due_q <= '0;
    end else begin
      if (write_accept && int'(cfgbus_addr_i) < EG_ISO_WORDS) begin
        shadow_q[cfgbus_bank_i][cfgbus_addr_i] <= cfgbus_wdata_i[EG_ISO_W-1:0];
      end
      limits_due_q <= {limits_due_q[TABLE_LAG-2:0], table_read};
    end
  end

  always_ff @(posedge clk_i) begin
    read_want_q[0] <= int'(cfgbus_addr_i) < EG_ISO_WORDS ?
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
  else $error("amu_eg: read error without read data valid and zero data");

  a_evt_err_last_row :
  assert property (@(posedge clk_i) disable iff (in_reset) ecc_evt_err_o |-> eg_row_last_o)
  else $error("amu_eg: event table error outside the last row");

  a_read_data :
  assert property (@(posedge clk_i) disable iff (in_reset)
      cfgbus_rvalid_o && !cfgbus_rerr_o |->
          cfgbus_rdata_o[EG_ISO_W-1:0] == read_want_q[CFGBUS_RD_LAT-1])
  else $error("amu_eg: EG_ISO read returned %h, last written %h", cfgbus_rdata_o,
              read_want_q[CFGBUS_RD_LAT-1]);

  a_table_row :
  assert property (@(posedge clk_i) disable iff (in_reset)
      limits_due_q[TABLE_LAG-1] |-> limits == limits_expected)
  else $error("amu_eg: pipeline limits differ from the last writes of their bank and eta bin");

endmodule
