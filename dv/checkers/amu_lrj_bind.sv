// Binds the amu_lrj checker to every instance

bind amu_lrj amu_lrj_chk u_amu_lrj_chk (
    .clk_i          (clk_i),
    .rst_ni         (rst_ni),
    .cal_row_valid_i(cal_row_valid_i),
    .cal_row_first_i(cal_row_first_i),
    .cal_row_last_i (cal_row_last_i),
    .cal_row_eta_i  (cal_row_eta_i),
    .cal_row_bank_i (cal_row_bank_i),
    .tmg_resync_i   (tmg_resync_i),
    .cfg_lrj_thr_i  (cfg_lrj_thr_i),
    .lrj_row_valid_o(lrj_row_valid_o),
    .lrj_row_first_o(lrj_row_first_o),
    .lrj_row_last_o (lrj_row_last_o),
    .lrj_row_eta_o  (lrj_row_eta_o),
    .lrj_row_cand_o (lrj_row_cand_o),
    .row_taken      (row_taken),
    .row_first      (row_first),
    .flush_q        (flush_q),
    .side_q         (side_q),
    .window         ({win_et_q[4], win_et_q[3], win_et_q[2], win_et_q[1], win_et_q[0]}),
    .window_sat     ({win_sat_q[4], win_sat_q[3], win_sat_q[2], win_sat_q[1], win_sat_q[0]}),
    .seed           (seed),
    .found2_q       (found2_q)
);
