// Binds the amu_sum checker to every instance

bind amu_sum amu_sum_chk #(
    .CANDS    (JET_SLOTS),
    .CAND_BITS(CAND_W)
) u_amu_sum_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cal_row_valid_i(cal_row_valid_i),
    .cal_row_first_i(cal_row_first_i),
    .cal_row_last_i (cal_row_last_i),
    .cal_row_eta_i  (cal_row_eta_i),
    .pus_row_valid_i(pus_row_valid_i),
    .pus_row_first_i(pus_row_first_i),
    .pus_row_last_i (pus_row_last_i),
    .pus_row_eta_i  (pus_row_eta_i),
    .pus_row_cand_i (pus_row_cand_i),
    .met_valid      (met_valid),
    .mht_valid      (mht_valid),
    .met_x          (met_x),
    .met_y          (met_y),
    .mht_x          (mht_x),
    .mht_y          (mht_y),
    .polar_valid    (polar_valid),
    .polar_is_mht   (polar_is_mht),
    .sum_valid_o    (sum_valid_o),
    .sum_words_o    (sum_words_o)
);
