// Binds the scrubber checker to every ECC RAM wrapper

bind amu_ecc_ram_sp amu_ecc_ram_chk #(
    .RAMS  (RAMS),
    .DEPTH (DEPTH),
    .DATA_W(DATA_W),
    .WORD_W(WORD_W),
    .RAM_W (RAM_W),
    .ADDR_W(ADDR_W)
) u_amu_ecc_ram_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .en_i                 (en_i),
    .we_i                 (we_i),
    .addr_i               (addr_i),
    .scrub_start_i        (scrub_start_i),
    .scrub_en_i           (scrub_en_i),
    .scrub_period_i       (scrub_period_i),
    .scrub_corrected_o    (scrub_corrected_o),
    .scrub_uncorrectable_o(scrub_uncorrectable_o),
    .scrub_ram_o          (scrub_ram_o),
    .scrub_addr_o         (scrub_addr_o),
    .writeback_o          (writeback_o),
    .scrub_read_i         (scrub_read),
    .scrub_write_i        (scrub_write),
    .sweep_addr_i         (scrub_sweep_addr_q),
    .check_live_i         (check_live),
    .check_ram_i          (scrub_check_ram_q),
    .check_addr_i         (scrub_check_addr_q),
    .check_word_i         (scrub_check_word_q),
    .wb_word_i            (scrub_wb_word_q)
);
