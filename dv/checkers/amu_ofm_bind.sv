// Binds the amu_ofm checker to every instance

bind amu_ofm amu_ofm_chk u_amu_ofm_chk (
    .clk_i             (clk_i),
    .rst_ni            (rst_ni),
    .evt_valid_i       (evt_valid_i),
    .jet_list_valid_i  (jet_list_valid_i),
    .jet_list_i        (jet_list_i),
    .eg_list_valid_i   (eg_list_valid_i),
    .eg_list_i         (eg_list_i),
    .tau_list_valid_i  (tau_list_valid_i),
    .tau_list_i        (tau_list_i),
    .lrj_list_valid_i  (lrj_list_valid_i),
    .lrj_list_i        (lrj_list_i),
    .sum_valid_i       (sum_valid_i),
    .sum_words_i       (sum_words_i),
    .tmg_resync_i      (tmg_resync_i),
    .evt_bank_i        (evt_bank_i),
    .evt_num_i         (evt_num_i),
    .ofm_data_o        (ofm_data_o),
    .ofm_valid_o       (ofm_valid_o),
    .ofm_sof_o         (ofm_sof_o),
    .ofm_retire_valid_o(ofm_retire_valid_o),
    .ofm_retire_bank_o (ofm_retire_bank_o),
    .ofm_retire_sent_o (ofm_retire_sent_o),
    .queue_count_q     (queue_count_q)
);
