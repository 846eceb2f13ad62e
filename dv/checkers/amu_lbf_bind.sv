// Binds the amu_lbf checker to every instance

bind amu_lbf amu_lbf_chk u_amu_lbf_chk (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .row_valid_i(row_valid_i),
    .row_first_i(row_first_i),
    .row_last_i (row_last_i),
    .row_eta_i  (row_eta_i),
    .row_bank_i (row_bank_i),
    .row_data_i (row_data_i),
    .win_valid_o(win_valid_o),
    .win_first_o(win_first_o),
    .win_last_o (win_last_o),
    .win_eta_o  (win_eta_o),
    .win_bank_o (win_bank_o),
    .win_full_o (win_full_o),
    .win_outer_o(win_outer_o)
);
