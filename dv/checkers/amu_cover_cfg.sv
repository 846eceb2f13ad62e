// Cover points of the amu_cfg host port: commit outcomes read back and every SLVERR case

module amu_cover_cfg (
    input logic        clk_i,
    input logic        rst_ni,
    input logic        s_axil_awvalid_i,
    input logic        s_axil_awready_o,
    input logic [15:0] s_axil_awaddr_i,
    input logic        s_axil_wvalid_i,
    input logic        s_axil_wready_o,
    input logic [ 3:0] s_axil_wstrb_i,
    input logic        s_axil_bvalid_o,
    input logic        s_axil_bready_i,
    input logic [ 1:0] s_axil_bresp_o,
    input logic        s_axil_arvalid_i,
    input logic        s_axil_arready_o,
    input logic [15:0] s_axil_araddr_i,
    input logic        s_axil_rvalid_o,
    input logic        s_axil_rready_i,
    input logic [31:0] s_axil_rdata_o,
    input logic [ 1:0] s_axil_rresp_o
);

  // Version 5.052 of Verilator stops with an internal error on a covergroup
  // of a bound module unless the module imports std itself.
  import std::*;

  `include "amu_defs.vh"

  localparam logic [1:0] SLVERR = 2'b10;
  localparam logic [15:0] COMMIT_STATUS_ADDRESS = 16'h000C;

  // SLVERR KINDS
  localparam int READ_UNMAPPED = 0;
  localparam int READ_BANKED_GAP = 1;
  localparam int READ_DEBUG_UNMAPPED = 2;
  localparam int WRITE_UNMAPPED = 3;
  localparam int WRITE_BANKED_GAP = 4;
  localparam int WRITE_DEBUG_UNMAPPED = 5;
  localparam int WRITE_STROBE = 6;
  localparam int WRITE_READ_ONLY = 7;
  localparam int WRITE_DEBUG_READ_ONLY = 8;
  localparam int WRITE_ACTIVE_VIEW = 9;
  localparam int WRITE_SHADOW_LOCKED = 10;
  localparam int WRITE_BANK_CRC_LOCKED = 11;
  localparam int READ_UNCORRECTABLE = 12;

  covergroup cg_commit_status with function sample (bit [3:0] code);
    outcome: coverpoint code {
      bins checking = {4'd1};
      bins armed = {4'd2};
      bins switched = {4'd3};
      bins write_pending = {4'd4};
      bins busy = {4'd5};
      bins too_late = {4'd6};
      bins crc_mismatch = {4'd7};
      bins uncorrectable = {4'd8};
    }
  endgroup

  covergroup cg_host_slverr with function sample (int kind);
    refusal: coverpoint kind {
      bins read_unmapped = {READ_UNMAPPED};
      bins read_banked_gap = {READ_BANKED_GAP};
      bins read_debug_unmapped = {READ_DEBUG_UNMAPPED};
      bins write_unmapped = {WRITE_UNMAPPED};
      bins write_banked_gap = {WRITE_BANKED_GAP};
      bins write_debug_unmapped = {WRITE_DEBUG_UNMAPPED};
      bins write_strobe = {WRITE_STROBE};
      bins write_read_only = {WRITE_READ_ONLY};
      bins write_debug_read_only = {WRITE_DEBUG_READ_ONLY};
      bins write_active_view = {WRITE_ACTIVE_VIEW};
      bins write_shadow_locked = {WRITE_SHADOW_LOCKED};
      bins write_bank_crc_locked = {WRITE_BANK_CRC_LOCKED};
      bins read_uncorrectable = {READ_UNCORRECTABLE};
    }
  endgroup

  cg_commit_status commit_status_cov = new();
  cg_host_slverr   host_slverr_cov = new();

  // ADDRESS MAP
  function automatic bit banked_word(logic [15:0] address);
    int unsigned offset = int'(address[13:0]);
    if (offset < 4 * CFG_SCALAR_WORDS) return 1'b1;
    if (offset >= 'h800 && offset < 'h800 + 4 * CAL_SEGMENTS * NUM_ROWS) return 1'b1;
    if (offset >= 'h1000 && offset < 'h1000 + 16 * NUM_ROWS) return ((offset >> 2) % 4) < 3;
    if (offset >= 'h2000 && offset < 'h2000 + 8 * JCAL_SEGMENTS * NUM_ROWS) return 1'b1;
    if (offset >= 'h3000 && offset < 'h3000 + 4 * EG_ET_BINS * EG_ETA_BINS) return 1'b1;
    if (offset >= 'h3800 && offset < 'h3800 + 4 * TAU_ISO_WORDS) return 1'b1;
    return 1'b0;
  endfunction

  // Registers of the configuration and link blocks
  function automatic bit plain_register(logic [15:0] address);
    int unsigned word = int'(address);
    if (word <= 'h02C) return 1'b1;
    if (word >= 'h040 && word <= 'h094) return 1'b1;
    if (word >= 'h0C0 && word <= 'h114) return 1'b1;
    if (word >= 'h400 && word <= 'h418) return 1'b1;
    if (word >= 'h800 && word < 'h800 + 16 * NUM_LINKS) return 1'b1;
    if (word >= 'hC00 && word < 'hC00 + 16 * NUM_LINKS) return ((word >> 2) % 4) < 3;
    return 1'b0;
  endfunction

  function automatic int slverr_kind(bit write, logic [15:0] address, logic [3:0] strobe);
    logic [15:0] word = {address[15:2], 2'b00};
    if (write && strobe != 4'hF) return WRITE_STROBE;
    if (!write && word >= 16'h8000 && banked_word(word)) return READ_UNCORRECTABLE;
    if (word >= 16'hC000) begin
      if (write) return WRITE_ACTIVE_VIEW;
      return READ_BANKED_GAP;
    end
    if (word >= 16'h8000) begin
      if (!banked_word(word)) return write ? WRITE_BANKED_GAP : READ_BANKED_GAP;
      return WRITE_SHADOW_LOCKED;
    end
    if (word >= 16'h2000) return write ? WRITE_UNMAPPED : READ_UNMAPPED;
    if (word >= 16'h1000) begin
      if (write && word >= 16'h1034 && word < 16'h1048 + 4 * XTRIG_PORTS)
        return WRITE_DEBUG_READ_ONLY;
      return write ? WRITE_DEBUG_UNMAPPED : READ_DEBUG_UNMAPPED;
    end
    if (!plain_register(word)) return write ? WRITE_UNMAPPED : READ_UNMAPPED;
    if (word == 16'h0014) return WRITE_BANK_CRC_LOCKED;
    return WRITE_READ_ONLY;
  endfunction

  // PORT MONITOR
  logic aw_held;
  logic w_held;
  logic [15:0] write_address;
  logic [3:0] write_strobe;
  logic [15:0] read_address;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_held <= 1'b0;
      w_held <= 1'b0;
      write_address <= '0;
      write_strobe <= '0;
      read_address <= '0;
    end else begin
      if (s_axil_awvalid_i && s_axil_awready_o) begin
        aw_held <= 1'b1;
        write_address <= s_axil_awaddr_i;
      end
      if (s_axil_wvalid_i && s_axil_wready_o) begin
        w_held <= 1'b1;
        write_strobe <= s_axil_wstrb_i;
      end
      if (s_axil_bvalid_o && s_axil_bready_i) begin
        aw_held <= 1'b0;
        w_held  <= 1'b0;
        if (aw_held && w_held && s_axil_bresp_o == SLVERR)
          host_slverr_cov.sample(slverr_kind(1'b1, write_address, write_strobe));
      end
      if (s_axil_arvalid_i && s_axil_arready_o) read_address <= s_axil_araddr_i;
      if (s_axil_rvalid_o && s_axil_rready_i) begin
        if (s_axil_rresp_o == SLVERR) host_slverr_cov.sample(slverr_kind(1'b0, read_address, '0));
        else if ({read_address[15:2], 2'b00} == COMMIT_STATUS_ADDRESS)
          commit_status_cov.sample(s_axil_rdata_o[3:0]);
      end
    end
  end

endmodule
