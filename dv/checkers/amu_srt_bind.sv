// Binds the amu_srt checker to every instance

bind amu_srt amu_srt_chk #(
    .SLOTS (SLOTS),
    .LIST_N(LIST_N)
) u_amu_srt_chk (
    .clk_i       (clk_i),
    .rst_ni      (rst_ni),
    .row_valid_i (row_valid_i),
    .row_first_i (row_first_i),
    .row_last_i  (row_last_i),
    .row_cand_i  (row_cand_i),
    .list_valid_o(list_valid_o),
    .list_o      (list_o)
);
