// Binds the amu_jet checker to every instance

bind amu_jet amu_jet_chk u_amu_jet_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .win_valid_i       (win_valid_i),
    .win_first_i       (win_first_i),
    .win_last_i        (win_last_i),
    .win_eta_i         (win_eta_i),
    .win_bank_i        (win_bank_i),
    .win_full_i        (win_full_i),
    .win_outer_i       (win_outer_i),
    .cfg_jet_seed_thr_i(cfg_jet_seed_thr_i),
    .jet_row_valid_o   (jet_row_valid_o),
    .jet_row_first_o   (jet_row_first_o),
    .jet_row_last_o    (jet_row_last_o),
    .jet_row_eta_o     (jet_row_eta_o),
    .jet_row_bank_o    (jet_row_bank_o),
    .jet_slot_valid_o  (jet_slot_valid_o),
    .jet_slot_phi_o    (jet_slot_phi_o),
    .jet_slot_sum_o    (jet_slot_sum_o),
    .jet_slot_strips_o (jet_slot_strips_o),
    .jet_slot_sat_o    (jet_slot_sat_o)
);
