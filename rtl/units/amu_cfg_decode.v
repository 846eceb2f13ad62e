// Host register map decode into a local register or a unit word address.
module amu_cfg_decode (
    addr_i,
    mapped_o,
    kind_o,
    index_o,
    unit_o,
    unit_addr_o,
    banked_o,
    active_view_o,
    writable_o,
    guarded_o,
    commit_o,
    waitable_o
);

  `include "amu_defs.vh"

  localparam integer HOST_ADDR_W = 16;
  localparam integer KIND_W = 2;
  localparam integer INDEX_W = 7;
  localparam integer UNIT_W = CFGBUS_UNIT_W;

  localparam [KIND_W-1:0] KIND_CSR = 2'd0;
  localparam [KIND_W-1:0] KIND_SCALAR = 2'd1;
  localparam [KIND_W-1:0] KIND_UNIT = 2'd2;

  localparam [UNIT_W-1:0] UNIT_LNK = 3'd0;
  localparam [UNIT_W-1:0] UNIT_CAL = 3'd1;
  localparam [UNIT_W-1:0] UNIT_PUS = 3'd2;
  localparam [UNIT_W-1:0] UNIT_EG = 3'd3;
  localparam [UNIT_W-1:0] UNIT_DBG = 3'd4;
  localparam [UNIT_W-1:0] UNIT_TAU = 3'd5;

  // CSR word indices inside the configuration block
  localparam [7:0] CSR_LAST_PLAIN = 8'h0B;
  localparam [7:0] CSR_COMMIT = 8'h04;
  localparam [7:0] CSR_BANK_CRC = 8'h05;
  localparam [7:0] CSR_SNAPSHOT = 8'h08;
  localparam [7:0] CSR_ECC_CTRL = 8'h09;
  localparam [7:0] CSR_ECC_STATUS = 8'h0A;
  localparam [7:0] CSR_ECC_ERROR_ADDR = 8'h0B;
  localparam [7:0] CSR_LIVE_FIRST = 8'h10;
  localparam [7:0] CSR_LIVE_LAST = 8'h25;
  localparam [7:0] CSR_SNAP_FIRST = 8'h30;
  localparam [7:0] CSR_SNAP_LAST = 8'h45;

  localparam integer SCALAR_END = CFG_SCALAR_WORDS - 1;
  localparam integer RING_END = NUM_ROWS - 1;
  localparam integer LINK_END = NUM_LINKS - 1;
  localparam integer MASK_WORD_END = CAL_MASK_WORDS - 1;
  localparam [3:0] SCALAR_LAST = SCALAR_END[3:0];
  localparam [ETA_W-1:0] RING_LAST = RING_END[ETA_W-1:0];
  localparam [5:0] LINK_LAST = LINK_END[5:0];
  localparam [1:0] MASK_WORD_LAST = MASK_WORD_END[1:0];
  localparam [7:0] LNK_PLAIN_LAST = 8'h06;
  localparam [CFGBUS_ADDR_W-1:0] CAL_MASK_BASE = 12'h200;
  localparam [8:0] EG_ISO_END = EG_ISO_WORDS[8:0];
  localparam [8:0] TAU_ISO_END = TAU_ISO_WORDS[8:0];
  localparam [9:0] DBG_WORD_LAST = DBG_LAST[9:0];
  localparam [9:0] DBG_WRITE_LAST = DBG_WRITABLE_LAST[9:0];

  input wire [HOST_ADDR_W-1:0] addr_i;
  output reg mapped_o;
  output reg [KIND_W-1:0] kind_o;
  output reg [INDEX_W-1:0] index_o;
  output reg [UNIT_W-1:0] unit_o;
  output reg [CFGBUS_ADDR_W-1:0] unit_addr_o;
  output reg banked_o;
  output reg active_view_o;
  output reg writable_o;
  output reg guarded_o;
  output reg commit_o;
  output reg waitable_o;  // active-view table read, may wait for the pipeline

  // FIELDS
  wire       banked_space = addr_i[15];
  wire [7:0] csr_word = addr_i[9:2];
  wire [5:0] cal_ring = addr_i[10:5];
  wire [5:0] mask_ring = addr_i[9:4];
  wire [1:0] mask_word = addr_i[3:2];
  wire [5:0] jcal_ring = addr_i[11:6];
  wire [5:0] link = addr_i[9:4];
  wire [1:0] link_field = addr_i[3:2];
  wire [1:0] lnk_page = addr_i[11:10] - 2'd1;

  // Byte lanes below a word are ignored
  wire       unused_byte = &{1'b0, addr_i[1:0], 1'b0};

  always @(*) begin
    mapped_o      = 1'b0;
    kind_o        = KIND_CSR;
    index_o       = csr_word[INDEX_W-1:0];
    unit_o        = UNIT_LNK;
    unit_addr_o   = {CFGBUS_ADDR_W{1'b0}};
    banked_o      = banked_space;
    active_view_o = banked_space & addr_i[14];
    writable_o    = banked_space;
    guarded_o     = banked_space;
    commit_o      = 1'b0;
    waitable_o    = 1'b0;

    if (banked_space) begin

      // BANKED SPACE
      casez (addr_i[13:11])
        3'b000: begin
          kind_o   = KIND_SCALAR;
          index_o  = {3'd0, addr_i[5:2]};
          mapped_o = (addr_i[10:6] == 5'd0) && (addr_i[5:2] <= SCALAR_LAST);
        end
        3'b001: begin
          kind_o      = KIND_UNIT;
          unit_o      = UNIT_CAL;
          unit_addr_o = {3'd0, addr_i[10:2]};
          mapped_o    = cal_ring <= RING_LAST;
        end
        3'b01?: begin
          kind_o = KIND_UNIT;
          unit_o = UNIT_CAL;
          unit_addr_o = CAL_MASK_BASE | {4'd0, addr_i[9:2]};
          mapped_o    = (addr_i[11:10] == 2'd0) && (mask_ring <= RING_LAST)
              && (mask_word <= MASK_WORD_LAST);
        end
        3'b10?: begin
          kind_o      = KIND_UNIT;
          unit_o      = UNIT_PUS;
          unit_addr_o = {2'd0, addr_i[11:2]};
          mapped_o    = jcal_ring <= RING_LAST;
        end
        3'b110: begin
          kind_o      = KIND_UNIT;
          unit_o      = UNIT_EG;
          unit_addr_o = {3'd0, addr_i[10:2]};
          mapped_o    = addr_i[10:2] < EG_ISO_END;
        end
        default: begin  // 3'b111
          kind_o      = KIND_UNIT;
          unit_o      = UNIT_TAU;
          unit_addr_o = {3'd0, addr_i[10:2]};
          mapped_o    = addr_i[10:2] < TAU_ISO_END;
        end
      endcase
      waitable_o = active_view_o && (kind_o == KIND_UNIT);

    end else if (addr_i[14:12] == 3'd1) begin

      // DEBUG BLOCK
      kind_o      = KIND_UNIT;
      unit_o      = UNIT_DBG;
      unit_addr_o = {2'd0, addr_i[11:2]};
      mapped_o    = addr_i[11:2] <= DBG_WORD_LAST;
      writable_o  = addr_i[11:2] <= DBG_WRITE_LAST;

    end else if (addr_i[14:12] == 3'd0) begin

      // CONFIGURATION BLOCK
      if (addr_i[11:10] == 2'd0) begin
        mapped_o = (csr_word <= CSR_LAST_PLAIN)
            || ((csr_word >= CSR_LIVE_FIRST) && (csr_word <= CSR_LIVE_LAST))
            || ((csr_word >= CSR_SNAP_FIRST) && (csr_word <= CSR_SNAP_LAST));
        writable_o = (csr_word == CSR_COMMIT) || (csr_word == CSR_BANK_CRC)
            || (csr_word == CSR_SNAPSHOT) || (csr_word == CSR_ECC_CTRL)
            || (csr_word == CSR_ECC_STATUS) || (csr_word == CSR_ECC_ERROR_ADDR);
        guarded_o = csr_word == CSR_BANK_CRC;
        commit_o = csr_word == CSR_COMMIT;

      end else begin

        // LINK BLOCK
        kind_o      = KIND_UNIT;
        unit_addr_o = {2'd0, lnk_page, addr_i[9:2]};
        case (addr_i[11:10])
          2'b01: begin
            mapped_o   = csr_word <= LNK_PLAIN_LAST;
            writable_o = csr_word == 8'd0;
          end
          2'b10:   mapped_o = link <= LINK_LAST;
          default: mapped_o = (link <= LINK_LAST) && (link_field != 2'd3);
        endcase
      end
    end
  end

endmodule
