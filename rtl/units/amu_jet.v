// Jet finder: 9x9 sums, seed rule, strips and compaction for one row per cycle

module amu_jet (
    clk_i,
    rst_ni,
    win_valid_i,
    win_first_i,
    win_last_i,
    win_eta_i,
    win_bank_i,
    win_full_i,
    win_outer_i,
    cfg_jet_seed_thr_i,
    jet_row_valid_o,
    jet_row_first_o,
    jet_row_last_o,
    jet_row_eta_o,
    jet_row_bank_o,
    jet_slot_valid_o,
    jet_slot_phi_o,
    jet_slot_sum_o,
    jet_slot_strips_o,
    jet_slot_sat_o
);

  `include "amu_defs.vh"

  localparam integer STAGES = 5;
  localparam integer PACK_STAGE = 3;  // seeds and block sums are ready after three stages
  localparam integer OUTER_W = CAL_ET_W + 4;
  localparam integer TOWERS = WIN_FULL_ROWS * NUM_PHI;

  input wire clk_i;
  input wire rst_ni;
  input wire win_valid_i;
  input wire win_first_i;
  input wire win_last_i;
  input wire [ETA_W-1:0] win_eta_i;
  input wire win_bank_i;
  // The hadronic code and fine-grain bit take no part in the jet finder
  /* verilator lint_off UNUSEDSIGNAL */
  input wire [WIN_FULL_W-1:0] win_full_i;
  /* verilator lint_on UNUSEDSIGNAL */
  input wire [WIN_OUTER_W-1:0] win_outer_i;
  input wire [2*JET_SEED_THR_W-1:0] cfg_jet_seed_thr_i;
  output wire jet_row_valid_o;
  output wire jet_row_first_o;
  output wire jet_row_last_o;
  output wire [ETA_W-1:0] jet_row_eta_o;
  output wire jet_row_bank_o;
  output wire [JET_SLOTS-1:0] jet_slot_valid_o;
  output wire [JET_SLOTS*PHI_W-1:0] jet_slot_phi_o;
  output wire [JET_SLOTS*JET_SUM_W-1:0] jet_slot_sum_o;
  output wire [JET_SLOTS*4*STRIP_SUM_W-1:0] jet_slot_strips_o;
  output wire [JET_SLOTS-1:0] jet_slot_sat_o;

  // SIDEBAND
  reg [STAGES-1:0] valid_q;
  reg [STAGES-1:0] first_q;
  reg [STAGES-1:0] last_q;
  reg [STAGES-1:0] bank_q;
  reg [STAGES*ETA_W-1:0] eta_q;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= {STAGES{1'b0}};
      first_q <= {STAGES{1'b0}};
      last_q  <= {STAGES{1'b0}};
      bank_q  <= {STAGES{1'b0}};
      eta_q   <= {(STAGES * ETA_W) {1'b0}};
    end else begin
      valid_q <= {valid_q[STAGES-2:0], win_valid_i};
      first_q <= {first_q[STAGES-2:0], win_valid_i & win_first_i};
      last_q  <= {last_q[STAGES-2:0], win_valid_i & win_last_i};
      bank_q  <= {bank_q[STAGES-2:0], win_bank_i};
      eta_q   <= {eta_q[(STAGES-1)*ETA_W-1:0], win_eta_i};
    end
  end

  assign jet_row_valid_o = valid_q[STAGES-1];
  assign jet_row_first_o = first_q[STAGES-1];
  assign jet_row_last_o  = last_q[STAGES-1];
  assign jet_row_bank_o  = bank_q[STAGES-1];
  assign jet_row_eta_o   = eta_q[(STAGES-1)*ETA_W+:ETA_W];

  // TOWER FIELDS
  wire [WIN_FULL_ROWS*ROW_ET_W-1:0] full_et;
  wire [TOWERS-1:0] full_sat;

  genvar tower;
  generate
    for (tower = 0; tower < TOWERS; tower = tower + 1) begin : g_tower
      assign full_et[tower*CAL_ET_W+:CAL_ET_W] = win_full_i[tower*CTW_W+CTW_ET_LSB+:CAL_ET_W];
      assign full_sat[tower] = win_full_i[tower*CTW_W+CTW_SAT_BIT];
    end
  endgenerate

  wire [JET_SEED_THR_W-1:0] seed_thr = cfg_jet_seed_thr_i[win_bank_i*JET_SEED_THR_W+:JET_SEED_THR_W];

  // SEEDS
  wire [NUM_PHI-1:0] seed;

  amu_jet_seed u_seed (
      .clk_i     (clk_i),
      .full_et_i (full_et),
      .seed_thr_i(seed_thr),
      .seed_o    (seed)
  );

  // SUMS
  wire [NUM_PHI*STRIP_SUM_W-1:0] block_sum;
  wire [NUM_PHI*OUTER_W-1:0] lower_sum;
  wire [NUM_PHI*OUTER_W-1:0] upper_sum;
  wire [NUM_PHI-1:0] block_sat;

  amu_jet_sums u_sums (
      .clk_i      (clk_i),
      .full_et_i  (full_et),
      .full_sat_i (full_sat),
      .outer_et_i (win_outer_i),
      .block_sum_o(block_sum),
      .lower_sum_o(lower_sum),
      .upper_sum_o(upper_sum),
      .block_sat_o(block_sat)
  );

  // COMPACTION
  amu_jet_pack u_pack (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .row_valid_i  (valid_q[PACK_STAGE-1]),
      .seed_i       (seed),
      .block_sum_i  (block_sum),
      .lower_sum_i  (lower_sum),
      .upper_sum_i  (upper_sum),
      .block_sat_i  (block_sat),
      .slot_valid_o (jet_slot_valid_o),
      .slot_phi_o   (jet_slot_phi_o),
      .slot_sum_o   (jet_slot_sum_o),
      .slot_strips_o(jet_slot_strips_o),
      .slot_sat_o   (jet_slot_sat_o)
  );

endmodule
