bind amu_ecc_ram_sp amu_ecc_ram_port_chk #(
    .RAMS  (RAMS),
    .DEPTH (DEPTH),
    .DATA_W(DATA_W),
    .WORD_W(WORD_W),
    .RAM_W (RAM_W),
    .ADDR_W(ADDR_W)
) u_port_chk (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .en_i                 (en_i),
    .we_i                 (we_i),
    .addr_i               (addr_i),
    .wdata_i              (wdata_i),
    .rdata_o              (rdata_o),
    .scrub_start_i        (scrub_start_i),
    .scrub_en_i           (scrub_en_i),
    .scrub_period_i       (scrub_period_i),
    .scrub_corrected_o    (scrub_corrected_o),
    .scrub_uncorrectable_o(scrub_uncorrectable_o),
    .scrub_ram_o          (scrub_ram_o),
    .scrub_addr_o         (scrub_addr_o),
    .writeback_o          (writeback_o)
);
