// Assertions on the row timing and the jet slots of amu_jet

module amu_jet_chk (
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

  input logic clk_i;
  input logic rst_ni;
  input logic win_valid_i;
  input logic win_first_i;
  input logic win_last_i;
  input logic [ETA_W-1:0] win_eta_i;
  input logic win_bank_i;
  input logic [WIN_FULL_W-1:0] win_full_i;
  input logic [WIN_OUTER_W-1:0] win_outer_i;
  input logic [2*JET_SEED_THR_W-1:0] cfg_jet_seed_thr_i;
  input logic jet_row_valid_o;
  input logic jet_row_first_o;
  input logic jet_row_last_o;
  input logic [ETA_W-1:0] jet_row_eta_o;
  input logic jet_row_bank_o;
  input logic [JET_SLOTS-1:0] jet_slot_valid_o;
  input logic [JET_SLOTS*PHI_W-1:0] jet_slot_phi_o;
  input logic [JET_SLOTS*JET_SUM_W-1:0] jet_slot_sum_o;
  input logic [JET_SLOTS*4*STRIP_SUM_W-1:0] jet_slot_strips_o;
  input logic [JET_SLOTS-1:0] jet_slot_sat_o;

  localparam int GROUP = NUM_PHI / JET_SLOTS;
  localparam int SPACING = WIN_HALF + 1;  // least phi distance of two seeds in a row

  logic in_reset;
  assign in_reset = !rst_ni;

  function automatic int ring_distance(int a, int b);
    int d;
    d = (a > b) ? a - b : b - a;
    return (d > NUM_PHI - d) ? NUM_PHI - d : d;
  endfunction

  // WINDOW HISTORY
  // The sideband and window of each row are kept for JET_DLY cycles, so that
  // the row out and its seeds can be checked against them.
  localparam int SIDE_W = 3 + ETA_W + 1;  // valid, first, last, eta, bank

  logic [SIDE_W-1:0] side_in;
  logic [SIDE_W-1:0] side_out;
  logic [SIDE_W-1:0] side_hist_q[JET_DLY];
  logic [WIN_FULL_W-1:0] full_hist_q[JET_DLY];
  logic [JET_SEED_THR_W-1:0] thr_hist_q[JET_DLY];

  assign side_in = {win_valid_i, win_first_i, win_last_i, win_eta_i, win_bank_i};
  assign side_out = {
    jet_row_valid_o, jet_row_first_o, jet_row_last_o, jet_row_eta_o, jet_row_bank_o
  };

  always_ff @(posedge clk_i) begin
    side_hist_q[0] <= side_in;
    full_hist_q[0] <= win_full_i;
    thr_hist_q[0]  <= cfg_jet_seed_thr_i[win_bank_i*JET_SEED_THR_W+:JET_SEED_THR_W];
    for (int stage = 1; stage < JET_DLY; stage++) begin
      side_hist_q[stage] <= side_hist_q[stage-1];
      full_hist_q[stage] <= full_hist_q[stage-1];
      thr_hist_q[stage]  <= thr_hist_q[stage-1];
    end
  end

  function automatic logic [CTW_W-1:0] window_tower(int row, int phi);
    int column;
    column = (phi + NUM_PHI) % NUM_PHI;
    return full_hist_q[JET_DLY-1][(row*NUM_PHI+column)*CTW_W+:CTW_W];
  endfunction

  function automatic logic [CAL_ET_W-1:0] window_et(int row, int phi);
    int column;
    column = (phi + NUM_PHI) % NUM_PHI;
    return full_hist_q[JET_DLY-1][(row*NUM_PHI+column)*CTW_W+CTW_ET_LSB+:CAL_ET_W];
  endfunction

  // SLOT SHAPE
  logic [JET_SLOTS-1:0] off_group;  // phi outside the slot's group of four
  logic [JET_SLOTS-1:0] crowded;  // another seed of the row closer than SPACING
  logic [JET_SLOTS-1:0] below_thr;
  logic [JET_SLOTS-1:0] not_peak;  // some neighbour breaks the local maximum
  logic [JET_SLOTS-1:0] sat_wrong;  // flag differs from the window's saturated bits

  always_comb begin
    for (int slot = 0; slot < JET_SLOTS; slot++) begin
      int phi;
      logic [CAL_ET_W-1:0] centre;
      phi = int'(jet_slot_phi_o[slot*PHI_W+:PHI_W]);
      centre = window_et(WIN_HALF, phi);
      off_group[slot] = phi / GROUP != slot;
      crowded[slot] = 1'b0;
      for (int other = 0; other < JET_SLOTS; other++) begin
        int distance;
        distance = ring_distance(phi, int'(jet_slot_phi_o[other*PHI_W+:PHI_W]));
        if (other != slot && jet_slot_valid_o[other] && distance < SPACING) begin
          crowded[slot] = 1'b1;
        end
      end
      below_thr[slot] = centre[CAL_ET_W-1:CAL_FRAC_W] < thr_hist_q[JET_DLY-1];
      not_peak[slot]  = 1'b0;
      sat_wrong[slot] = jet_slot_sat_o[slot];
      for (int row = 0; row < WIN_FULL_ROWS; row++) begin
        for (int offset = -WIN_HALF; offset <= WIN_HALF; offset++) begin
          logic [CTW_W-1:0] tower;
          tower = window_tower(row, phi + offset);
          if (tower[CTW_SAT_BIT]) begin
            sat_wrong[slot] = !jet_slot_sat_o[slot];
          end
          if (row > WIN_HALF && window_et(row, phi + offset) >= centre) begin
            not_peak[slot] = 1'b1;
          end
          if (window_et(row, phi + offset) > centre) begin
            not_peak[slot] = 1'b1;
          end
        end
      end
    end
  end

  // INPUT ROWS
  a_win_valid_known :
  assert property (@(posedge clk_i) disable iff (in_reset) !$isunknown(win_valid_i))
  else $error("amu_jet: win_valid_i unknown");

  logic win_known;
  logic valid_known;
  assign win_known   = !$isunknown({side_in, win_full_i, win_outer_i, cfg_jet_seed_thr_i});
  assign valid_known = !$isunknown({jet_row_valid_o, jet_slot_valid_o});

  a_win_known :
  assert property (@(posedge clk_i) disable iff (in_reset) win_valid_i |-> win_known)
  else $error("amu_jet: unknown window input");

  a_win_rows_unbroken :
  assert property (@(posedge clk_i) disable iff (in_reset)
      win_valid_i && !win_last_i |=> win_valid_i && !win_first_i
          && win_eta_i == side_hist_q[0][ETA_W:1] + 1'b1 && win_bank_i == side_hist_q[0][0])
  else $error("amu_jet: window centres of an event not consecutive");

  // ROW TIMING
  a_row_out :
  assert property (@(posedge clk_i) disable iff (in_reset)
      win_valid_i |-> ##JET_DLY jet_row_valid_o)
  else $error("amu_jet: no row %0d cycles after the window", JET_DLY);

  a_row_sideband :
  assert property (@(posedge clk_i) disable iff (in_reset)
      jet_row_valid_o |-> side_out == side_hist_q[JET_DLY-1])
  else $error("amu_jet: row out without the window's sideband %0d cycles before", JET_DLY);

  a_row_valid_known :
  assert property (@(posedge clk_i) disable iff (in_reset) valid_known)
  else $error("amu_jet: row or slot valid unknown");

  a_slot_needs_row :
  assert property (@(posedge clk_i) disable iff (in_reset)
      jet_slot_valid_o != '0 |-> jet_row_valid_o)
  else $error("amu_jet: slot valid outside a row");

  // SLOTS
  for (genvar slot = 0; slot < JET_SLOTS; slot++) begin : g_slot
    logic known;
    assign known = !$isunknown(
        {
          jet_slot_phi_o[slot*PHI_W+:PHI_W],
          jet_slot_sum_o[slot*JET_SUM_W+:JET_SUM_W],
          jet_slot_strips_o[slot*4*STRIP_SUM_W+:4*STRIP_SUM_W],
          jet_slot_sat_o[slot]
        }
    );

    a_slot_known :
    assert property (@(posedge clk_i) disable iff (in_reset) jet_slot_valid_o[slot] |-> known)
    else $error("amu_jet: slot %0d unknown", slot);

    a_slot_group :
    assert property (@(posedge clk_i) disable iff (in_reset)
        jet_slot_valid_o[slot] |-> !off_group[slot])
    else $error("amu_jet: slot %0d holds phi outside its group", slot);

    a_slot_spacing :
    assert property (@(posedge clk_i) disable iff (in_reset)
        jet_slot_valid_o[slot] |-> !crowded[slot])
    else $error("amu_jet: slot %0d has another seed closer than %0d columns", slot, SPACING);

    a_seed_thr :
    assert property (@(posedge clk_i) disable iff (in_reset)
        jet_slot_valid_o[slot] |-> !below_thr[slot])
    else $error("amu_jet: slot %0d seed below the threshold", slot);

    a_seed_peak :
    assert property (@(posedge clk_i) disable iff (in_reset)
        jet_slot_valid_o[slot] |-> !not_peak[slot])
    else $error("amu_jet: slot %0d seed is not a local maximum of its window", slot);

    a_slot_sat :
    assert property (@(posedge clk_i) disable iff (in_reset)
        jet_slot_valid_o[slot] |-> !sat_wrong[slot])
    else $error("amu_jet: slot %0d saturated flag differs from its window", slot);
  end

endmodule
