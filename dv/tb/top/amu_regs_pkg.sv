package amu_regs_pkg;

  // PLAIN REGISTERS
  localparam int PLAIN_COUNT = 36;
  localparam string PLAIN_NAME[PLAIN_COUNT] = '{
    "ID", "ID_VALUE", "BUILD", "STATUS", "COMMIT_STATUS", "COMMIT", "BANK_CRC",
    "COMPUTED_CRC", "INFLIGHT", "SNAPSHOT", "LNK_WINDOW", "LNK_LOCKED_LO",
    "LNK_LOCKED_HI", "LNK_MASKED_LO", "LNK_MASKED_HI", "LNK_COUNT_STATUS",
    "LNK_LAST_EVENT", "BANK_SHADOW", "BANK_ACTIVE", "B_CONFIG_ID", "B_PUS_MODE",
    "B_JET_SEED_THR", "B_EG_SEED_THR", "B_EG_CLUSTER_THR", "B_EG_HAD_MAX",
    "B_SUM_ETA", "B_HT_ETA", "B_HT_THR", "B_TAU_SEED_THR", "B_TAU_THR", "B_TAU_HAD_MIN",
    "B_LRJ_SEED_THR", "B_LRJ_THR", "ECC_CTRL", "ECC_STATUS", "ECC_ERROR_ADDR"
  };
  localparam bit [31:0] PLAIN_OFFSET[PLAIN_COUNT] = '{
    32'h0000, 32'h414D_5543, 32'h0004, 32'h0008, 32'h000C, 32'h0010, 32'h0014,
    32'h0018, 32'h001C, 32'h0020, 32'h0400, 32'h0404,
    32'h0408, 32'h040C, 32'h0410, 32'h0414,
    32'h0418, 32'h8000, 32'hC000, 32'h0000, 32'h0004,
    32'h0008, 32'h000C, 32'h0010, 32'h0014,
    32'h0018, 32'h001C, 32'h0020, 32'h0024, 32'h0028, 32'h002C,
    32'h0030, 32'h0034, 32'h0024, 32'h0028, 32'h002C
  };

  // COUNTERS
  // index 0 is the live copy, 1 the snapshot
  localparam bit [31:0] CNT_LIVE = 32'h0040;
  localparam bit [31:0] CNT_SNAP = 32'h00C0;
  localparam int COUNTER_COUNT = 22;
  localparam string COUNTER_NAME[COUNTER_COUNT] = '{
    "EVENTS", "FRAMES", "COMMITS", "REFUSED_WRITE_PENDING", "REFUSED_BUSY",
    "REFUSED_TOO_LATE", "REFUSED_CRC", "ACCEPTS", "RESYNCS", "ORBIT_ERRORS",
    "SATURATIONS", "DROPPED", "ROWS_CUT", "REFUSED_UNCORRECTABLE", "ECC_CORRECTED_0",
    "ECC_UNCORRECTABLE_0", "ECC_CORRECTED_1", "ECC_UNCORRECTABLE_1", "ECC_CORRECTED_2",
    "ECC_UNCORRECTABLE_2", "ECC_CORRECTED_3", "ECC_UNCORRECTABLE_3"
  };

  // LINK REGISTERS
  // index is the link, sub 1 the snapshot
  localparam bit [31:0] LNK_LIVE = 32'h0800;
  localparam bit [31:0] LNK_SNAP = 32'h0C00;
  localparam int LINK_FIELD_COUNT = 4;
  localparam string LINK_FIELD_NAME[LINK_FIELD_COUNT] = '{
    "CRC_ERRORS", "ALIGN_LOSSES", "MASKED_EVENTS", "STATUS"
  };

  // TABLES OF THE BANKED SPACE
  // index is the ring or bin, sub the segment, mask word or column
  localparam int TABLE_COUNT = 6;
  localparam string TABLE_NAME[TABLE_COUNT] = '{
    "B_CAL_SEG", "B_TOWER_MASK", "B_JCAL_SEG0", "B_JCAL_SEG1", "B_EG_ISO", "B_TAU_ISO"
  };

  // Byte address of a register named as in the header, without the AMU_
  // prefix. A name the header does not define gives 32'hFFFF_FFFF, so that
  // a renamed register fails the test that uses it.
  function automatic bit [31:0] amu_regs_offset(string name, int index, int sub);
    /*verilator no_inline_task*/
    int unsigned row = index;
    int unsigned column = sub;
    foreach (PLAIN_NAME[i]) if (name == PLAIN_NAME[i]) return PLAIN_OFFSET[i];
    foreach (COUNTER_NAME[i])
      if (name == COUNTER_NAME[i]) return (index != 0 ? CNT_SNAP : CNT_LIVE) + 4 * i;
    foreach (LINK_FIELD_NAME[i])
      if (name == LINK_FIELD_NAME[i]) return (sub != 0 ? LNK_SNAP : LNK_LIVE) + 16 * row + 4 * i;
    case (name)
      "B_CAL_SEG": return 32'h0800 + 4 * (8 * row + column);
      "B_TOWER_MASK": return 32'h1000 + 4 * (4 * row + column);
      "B_JCAL_SEG0": return 32'h2000 + 4 * (16 * row + 2 * column);
      "B_JCAL_SEG1": return 32'h2004 + 4 * (16 * row + 2 * column);
      "B_EG_ISO": return 32'h3000 + 4 * (16 * row + column);
      "B_TAU_ISO": return 32'h3800 + 4 * (16 * row + column);
      "SPY_FRAME": return 32'h8_0000 + 32'h200 * row + 32 * (column / 4) + 8 * (column % 4);
      default: return 32'hFFFF_FFFF;
    endcase
  endfunction

  // SEGMENT WORDS
  function automatic bit [31:0] amu_regs_cal_seg(int unsigned bp, int unsigned slope,
                                                 int unsigned offset);
    /*verilator no_inline_task*/
    return (bp & 32'h1FF) | ((slope & 32'hFFF) << 9) | ((offset & 32'h3FF) << 21);
  endfunction

  function automatic bit [31:0] amu_regs_jcal_seg0(int unsigned bp, int unsigned slope);
    /*verilator no_inline_task*/
    return (bp & 32'h1FFFF) | ((slope & 32'hFFF) << 17);
  endfunction

endpackage
