// Shared widths, field layouts and fixed unit delays

// Every module includes the whole set and uses a few of its entries, so the
// lint warning on unused parameters is switched off for this file only.
/* verilator lint_off UNUSEDPARAM */

`ifdef AMU_BUILD_SMALL
`include "amu_build_small.vh"
`elsif AMU_BUILD_LARGE
`include "amu_build_large.vh"
`elsif AMU_BUILD_LAYOUT
`include "amu_build_layout.vh"
`else
`error "define AMU_BUILD_LARGE, AMU_BUILD_SMALL or AMU_BUILD_LAYOUT"
`endif

// GRID AND TIMING
localparam integer ETA_W = 6;
localparam integer PHI_W = 7;
localparam integer ORBIT_CROSSINGS = 3564;
localparam integer CYCLES_PER_CROSSING = 10;
localparam integer SLOTS_PER_ORBIT = ORBIT_CROSSINGS / SLOT_CROSSINGS;
localparam integer BCID_W = 12;
localparam integer EVT_NUM_W = 32;
localparam integer PHASE_W = 7;  // slot phase 0 to SLOT_CYCLES-1

// INPUT LINK PROTOCOL
localparam integer LINK_W = 32;
localparam integer TOWERS_PER_LINK = 2;
localparam integer LNK_FRAME_WORDS = NUM_ROWS + 3;
localparam [7:0] LNK_SOF_CODE = 8'hFB;
localparam integer LNK_SOF_CODE_LSB = 24;
localparam [31:0] LNK_IDLE_WORD = 32'h0707_0707;
localparam integer LNK_SKEW_MAX = 16;
localparam integer LNK_RECOVER_FRAMES = 16;
localparam integer LNK_WINDOW_RESET = 16;  // latest allowed start-of-frame phase

// RAW TOWER WORD
localparam integer TWR_W = 16;
localparam integer TWR_ET_LSB = 0;
localparam integer TWR_ET_W = 9;
localparam integer TWR_HAD_LSB = 9;
localparam integer TWR_HAD_W = 3;
localparam integer TWR_FG_BIT = 12;
localparam integer TWR_QUAL_LSB = 13;
localparam integer TWR_QUAL_W = 3;
localparam [8:0] TWR_ET_SAT = 9'd511;
localparam integer ROW_RAW_W = NUM_PHI * TWR_W;

// CALIBRATED TOWER
localparam integer CAL_FRAC_W = 8;
localparam integer CAL_INT_W = 10;
localparam integer CAL_ET_W = CAL_INT_W + CAL_FRAC_W;
localparam [17:0] CAL_ET_MAX = 18'h3FFFF;
localparam integer CTW_ET_LSB = 0;
localparam integer CTW_HAD_LSB = 18;
localparam integer CTW_FG_BIT = 21;
localparam integer CTW_SAT_BIT = 22;
localparam integer CTW_W = 23;
localparam integer ROW_CAL_W = NUM_PHI * CTW_W;
localparam integer ROW_ET_W = NUM_PHI * CAL_ET_W;

// CALIBRATION SEGMENT WORD
localparam integer CAL_SEGMENTS = 8;
localparam integer CAL_BP_LSB = 0;
localparam integer CAL_BP_W = 9;
localparam integer CAL_SLOPE_LSB = 9;
localparam integer CAL_SLOPE_W = 12;
localparam integer CAL_SLOPE_FRAC = 8;
localparam integer CAL_OFS_LSB = 21;
localparam integer CAL_OFS_W = 10;
localparam integer CAL_MASK_WORDS = (NUM_PHI + 31) / 32;

// WINDOW
localparam integer WIN_HALF = 4;
localparam integer WIN_FULL_ROWS = 2 * WIN_HALF + 1;
localparam integer WIN_OUTER_SIDE = 3;
localparam integer WIN_OUTER_ROWS = 2 * WIN_OUTER_SIDE;
localparam integer WIN_REACH = WIN_HALF + WIN_OUTER_SIDE;
localparam integer WIN_FULL_W = WIN_FULL_ROWS * ROW_CAL_W;
localparam integer WIN_OUTER_W = WIN_OUTER_ROWS * ROW_ET_W;

// JETS AND PILE-UP
localparam integer JET_SUM_W = 25;  // 81 towers, 17 integer and 8 fraction bits
localparam integer STRIP_SUM_W = 23;  // 27 towers
localparam integer JET_SLOTS = NUM_PHI / 4;  // one per group of four columns
localparam integer JET_SEED_THR_W = 10;
localparam integer PUS_MODE_NONE = 0;
localparam integer PUS_MODE_STRIPS = 1;

// JET CALIBRATION SEGMENT, TWO WORDS
localparam integer JCAL_SEGMENTS = 8;
localparam integer JCAL_BP_LSB = 0;
localparam integer JCAL_BP_W = 17;
localparam integer JCAL_SLOPE_LSB = 17;
localparam integer JCAL_SLOPE_W = 12;
localparam integer JCAL_SLOPE_FRAC = 10;
localparam integer JCAL_OFS_LSB = 0;  // in the second word
localparam integer JCAL_OFS_W = 16;

// E/GAMMA
localparam integer EG_SLOTS = NUM_PHI / 2;  // one per pair of columns
localparam integer EG_ET_BINS = 16;
localparam integer EG_RINGS_PER_BIN = 4;
localparam integer EG_SEED_THR_W = 10;
localparam integer EG_CLUSTER_THR_W = 14;
localparam integer EG_HAD_MAX_W = 3;
localparam integer EG_REACH = 1;  // seed rule and cluster
localparam integer EG_ISO_REACH = 3;  // isolation sum
localparam integer EG_CLUSTER_W = 22;  // 9 towers, 14 integer and 8 fraction bits
localparam integer EG_ISO_SUM_W = 24;  // 40 towers
localparam integer EG_ET_BIN_LSB = CAL_FRAC_W + 4;  // ET bin is C / 16 in integer ET
localparam integer EG_ISO_W = 16;
localparam integer EG_ISO_WORDS = EG_ETA_BINS * EG_ET_BINS;

// TAU
localparam integer TAU_REACH = 2;  // seed rule and strips
localparam integer TAU_SLOTS = (NUM_PHI + 2) / 3;  // one per column triple
localparam integer TAU_SEED_THR_W = 10;
localparam integer TAU_THR_W = 14;
localparam integer TAU_HAD_MIN_W = 3;
localparam integer TAU_STRIP_W = CAL_ET_W + 2;  // 3 towers
localparam integer TAU_STRIPS = 4;  // row eta+2, row eta-2, column phi+2, column phi-2
localparam integer TAU_ET_W = EG_CLUSTER_W;  // C plus one strip, 12 towers
localparam integer TAU_ISO_WORDS = EG_ISO_WORDS;

// TAU SLOT FROM AMU_EG
localparam integer TAU_SLOT_VALID_BIT = 0;
localparam integer TAU_SLOT_COL_LSB = 1;  // 0 to 2 inside the column triple
localparam integer TAU_SLOT_COL_W = 2;
localparam integer TAU_SLOT_SEED_LSB = 3;  // integer ET of the seed tower
localparam integer TAU_SLOT_SEED_W = CAL_INT_W;
localparam integer TAU_SLOT_SAT_BIT = 13;  // seed tower saturated
localparam integer TAU_SLOT_HAD_LSB = 14;
localparam integer TAU_SLOT_CORE_LSB = 17;  // C, 3 x 3
localparam integer TAU_SLOT_RING_LSB = TAU_SLOT_CORE_LSB + EG_CLUSTER_W;  // 7 x 7 less 3 x 3
localparam integer TAU_SLOT_STRIP_LSB = TAU_SLOT_RING_LSB + EG_ISO_SUM_W;
localparam integer TAU_SLOT_W = TAU_SLOT_STRIP_LSB + TAU_STRIPS * TAU_STRIP_W;

// LARGE-RADIUS JETS
localparam integer LRJ_BLOCK = 3;  // towers on a block side
localparam integer LRJ_BLOCK_COLS = (NUM_PHI + LRJ_BLOCK - 1) / LRJ_BLOCK;
localparam integer LRJ_BLOCK_ROWS = (NUM_ROWS + LRJ_BLOCK - 1) / LRJ_BLOCK;
localparam integer LRJ_REACH = 2;  // block rows and columns each side
localparam integer LRJ_WIN_ROWS = 2 * LRJ_REACH + 1;
localparam integer LRJ_SLOTS = (LRJ_BLOCK_COLS + 2) / 3;  // one per block-column triple
localparam integer LRJ_SRT_SLOTS = (LRJ_SLOTS > TOP_N) ? LRJ_SLOTS : TOP_N;
localparam integer LRJ_SEED_THR_W = 14;
localparam integer LRJ_THR_W = 16;
localparam integer LRJ_TRIPLE_W = CAL_ET_W + 2;  // 3 towers
localparam integer LRJ_BLOCK_W = CAL_ET_W + 4;  // 9 towers, 14 integer and 8 fraction bits
localparam integer LRJ_COL_W = 24;  // 5 blocks, at most 11,796,435
localparam integer LRJ_SUM_W = 26;  // 25 blocks, at most 58,982,175

// CANDIDATE WORD
localparam integer CAND_W = 32;
localparam integer CAND_ET_LSB = 0;
localparam integer CAND_ET_W = 16;
localparam integer CAND_ETA_LSB = 16;
localparam integer CAND_PHI_LSB = 22;
localparam integer CAND_FLAG_LSB = 29;
localparam integer CAND_FLAG_W = 3;
localparam integer CAND_SAT_BIT = 29;
localparam integer CAND_ISO_BIT = 30;
localparam integer SRT_KEY_W = CAND_ET_W + ETA_W + PHI_W;

// SUM WORD
localparam integer SUM_VAL_LSB = 0;
localparam integer SUM_VAL_W = 16;
localparam integer SUM_PHASE_LSB = 16;
localparam integer SUM_PHASE_W = 8;
localparam integer SUM_OVF_BIT = 24;
localparam integer SUM_PHASE_BINS = 144;
localparam [SUM_VAL_W-1:0] SUM_VAL_MAX = 16'hFFFF;

// ENERGY SUMS
localparam integer SUM_RANGE_W = 2 * ETA_W;  // last ring, first ring
localparam integer SUM_THR_W = 16;  // HT_THR
localparam integer SUM_WORDS = 4;  // ET, HT, missing ET, missing HT
localparam integer TRIG_W = 25;  // COS and SIN table entries
localparam integer TRIG_FRAC = 24;
localparam integer SUM_COL_W = CAL_ET_W + ETA_W;  // column sum K, 8 fraction bits
localparam integer SUM_ET_ACC_W = CAL_ET_W + ETA_W + PHI_W;  // S
localparam integer SUM_HT_ACC_W = CAND_ET_W + ETA_W + 5;  // HT, up to 18 jets a row
localparam integer SUM_COL_GROUP = 8;  // columns read per cycle after the last row
localparam integer SUM_COL_STEPS = NUM_PHI / SUM_COL_GROUP;
localparam integer SUM_MET_ACC_W = SUM_COL_W + TRIG_W + PHI_W;  // X and Y of missing ET
localparam integer SUM_MHT_ACC_W = CAND_ET_W + TRIG_W + ETA_W + 5;  // X and Y of missing HT
localparam integer VEC_FRAC = 8;  // x and y in units of 1/256
localparam integer VEC_W = 37;  // x and y of the vectoring steps
localparam integer SUM_VECTOR_STEPS = 10;
localparam integer ANGLE_FRAC = 12;  // z in units of 2.5 degrees / 4096
localparam integer ANGLE_W = 19;
localparam integer QUADRANT_BINS = SUM_PHASE_BINS / 4;
localparam integer GAIN_FRAC = 20;
localparam [GAIN_FRAC-1:0] CORDIC_GAIN_INV = 20'd636751;  // 2^20 / 1.6467592

// BANK TAG AND EVENT RECORD
localparam integer CFG_ID_W = 15;
localparam integer BANK_TAG_W = CFG_ID_W + 1;

// OUTPUT FRAME
localparam integer OFM_LINKS = 4;
localparam integer OFM_W = 64;
localparam integer OFM_HDR_WORDS = 2;
localparam integer OFM_FRAME_WORDS = OFM_HDR_WORDS + OFM_PAYLOAD_WORDS + 1;
localparam integer OFM_SLOTS = OFM_LINKS * OFM_PAYLOAD_WORDS * 2;
localparam integer OFM_JET_SLOT0 = 0;
localparam integer OFM_EG_SLOT0 = TOP_N;
localparam integer OFM_TAU_SLOT0 = 2 * TOP_N;
localparam integer OFM_LRJ_SLOT0 = 3 * TOP_N;
localparam integer OFM_SUM_SLOT0 = 4 * TOP_N;
localparam integer OFM_SUM_SLOTS = 4;
localparam integer LINKS_PER_OFM = NUM_LINKS / OFM_LINKS;
localparam integer HDR0_EVT_LSB = 0;
localparam integer HDR0_BCID_LSB = 32;
localparam integer HDR0_CFGID_LSB = 44;
localparam integer HDR0_BANK_BIT = 59;
localparam integer HDR0_PREDICTED_BIT = 60;
localparam integer HDR0_SAT_BIT = 61;
localparam integer HDR0_LNKERR_BIT = 62;
localparam integer HDR0_RESTART_BIT = 63;
localparam integer HDR1_MASKED_LSB = 0;
localparam integer HDR1_ERRORED_LSB = 36;
localparam integer HDR1_CUT_BIT = 45;
localparam integer CRCW_SAT_BIT = 32;  // in the CRC word, not covered by the CRC
localparam integer HDR1_CFGERR_BIT = 46;  // uncorrectable table word read for the event

// COMMIT CHECK
localparam integer CFG_SCALAR_WORDS = 14;
localparam integer CFG_CRC_WORDS = CFG_SCALAR_WORDS + NUM_ROWS * (CAL_SEGMENTS + CAL_MASK_WORDS
    + 2 * JCAL_SEGMENTS) + EG_ISO_WORDS + TAU_ISO_WORDS;
localparam integer CFG_CHECK_CYCLES = CFG_CRC_WORDS + 8;

// TABLE PROTECTION
localparam integer ECC_GRANULE_W = 64;  // data bits per granule, the last one shorter
localparam integer ECC_GROUPS = 4;
localparam integer ECC_GROUP_W = 3;
localparam [ECC_GROUP_W-1:0] ECC_GROUP_CAL = 3'd0;
localparam [ECC_GROUP_W-1:0] ECC_GROUP_JCAL = 3'd1;
localparam [ECC_GROUP_W-1:0] ECC_GROUP_EG_ISO = 3'd2;
localparam [ECC_GROUP_W-1:0] ECC_GROUP_TAU_ISO = 3'd3;
localparam integer ECC_WORD_NUM_W = 16;  // word number in ECC_ERROR_ADDR
localparam integer ECC_COUNT_W = 5;  // uncorrectable reads of one group in one cycle
localparam integer ECC_PERIOD_W = 16;
localparam integer ECC_PERIOD_RESET = 1024;

// CONFIGURATION BUS
localparam integer CFGBUS_ADDR_W = 12;  // word address inside a unit
localparam integer CFGBUS_UNIT_W = 3;
localparam integer CFGBUS_DATA_W = 32;
localparam integer CFGBUS_RD_LAT = 2;  // read data exactly two cycles after acceptance

// FIXED UNIT DELAYS IN CORE CYCLES
// Each is the distance from a row (or window centre) at a unit's input to
// the same row at its output, except SRT_DLY (last row in to list out).
localparam integer LNK_DLY = 5;  // latest allowed arrival at the pins to amu_lnk row out
localparam integer LNK_REC_LEAD = 2;  // event record this many cycles before row 0
localparam integer CFG_TAG_DLY = 1;  // amu_lnk record to tagged record
localparam integer LNK_ERR_LAG = 2;  // last row out to error record
localparam integer CAL_DLY = 4;
localparam integer LBF_DLY = 8;
localparam integer JET_DLY = 5;
localparam integer PUS_DLY = 6;
localparam integer EG_DLY = 6;  // window centre to e/gamma row out
localparam integer TAU_PORT_DLY = 4;  // window centre to the tau slots of amu_eg
localparam integer TAU_DLY = 4;  // tau slots to tau row out
localparam integer LRJ_STEP_DLY = 4;  // block row r + 2 closed to the row of centre r out
localparam integer LRJ_DLY = 6;  // last amu_cal row to the last amu_lrj row
localparam integer SRT_DLY = 8;
localparam integer OFM_PAYLOAD_LAG = 1;  // list valid to payload word 0 on the pins
localparam integer PIPE_LIST_DLY = CAL_DLY + LBF_DLY + JET_DLY + PUS_DLY + SRT_DLY;
localparam integer SUM_JET_LAG = LBF_DLY + JET_DLY + PUS_DLY;  // amu_cal row to amu_pus row
localparam integer SUM_DLY = 18;  // last amu_pus row to the sum words

// The sum words are read only by the last payload word, so the frame start
// follows the jet list and the sums hold it back only when they come later.
localparam integer OFM_SUM_POP = SRT_DLY + OFM_PAYLOAD_LAG + OFM_PAYLOAD_WORDS - 2;
localparam integer OFM_SUM_WAIT = (SUM_DLY > OFM_SUM_POP) ? SUM_DLY - OFM_SUM_POP : 0;

// The oldest word read from the deskew buffer was written LNK_SKEW_MAX +
// LNK_DLY - 3 cycles before. Its entry is written again in the cycle of that
// read, and the buffer's port returns the old word then, so that many entries
// are enough.
localparam integer LNK_DESKEW_DEPTH = LNK_SKEW_MAX + LNK_DLY - 3;

// Frame word 0 leaves this many cycles after the tagged record
localparam integer OFM_FRAME_START = LNK_REC_LEAD - CFG_TAG_DLY + NUM_ROWS - 1 + PIPE_LIST_DLY
    + OFM_PAYLOAD_LAG - OFM_HDR_WORDS + OFM_SUM_WAIT;

// Cycles from the latest allowed trailer arrival to the last output word
localparam integer LATENCY_FIXED = LNK_DLY - 1 + PIPE_LIST_DLY + OFM_PAYLOAD_LAG
    + OFM_PAYLOAD_WORDS + OFM_SUM_WAIT;
localparam integer LATENCY_FIXED_MAX = 48;
localparam integer LATENCY_MAX = 64;

// DEBUG ACCESS (TAP AND JTAG BRIDGE)
localparam integer DBG_IR_W = 5;
localparam [DBG_IR_W-1:0] DBG_IR_CAPTURE = 5'b00001;
localparam [DBG_IR_W-1:0] DBG_IR_IDCODE = 5'h01;
localparam [DBG_IR_W-1:0] DBG_IR_ACCESS = 5'h10;
localparam [DBG_IR_W-1:0] DBG_IR_STATUS = 5'h11;
localparam [DBG_IR_W-1:0] DBG_IR_BYPASS = 5'h1F;
localparam [31:0] DBG_IDCODE = 32'h1A3C_1001;
localparam integer DBG_OP_LSB = 0;
localparam integer DBG_OP_W = 2;
localparam integer DBG_ADDR_LSB = 2;
localparam integer DBG_ADDR_W = 16;
localparam integer DBG_DATA_LSB = 18;
localparam integer DBG_DATA_W = 32;
localparam integer DBG_STATUS_LSB = 50;
localparam integer DBG_STATUS_W = 2;
localparam integer DBG_ACCESS_W = DBG_STATUS_LSB + DBG_STATUS_W;
localparam [DBG_OP_W-1:0] DBG_OP_READ = 2'd1;
localparam [DBG_OP_W-1:0] DBG_OP_WRITE = 2'd2;
localparam [DBG_STATUS_W-1:0] DBG_ST_DONE = 2'd0;
localparam [DBG_STATUS_W-1:0] DBG_ST_FAILED = 2'd1;
localparam [DBG_STATUS_W-1:0] DBG_ST_BUSY = 2'd2;
localparam [DBG_STATUS_W-1:0] DBG_ST_DISABLED = 2'd3;

// CROSS-TRIGGER MATRIX AND PORTS
localparam integer XTRIG_LANES = 8;
localparam integer XTRIG_PORTS = 4;
localparam integer XTRIG_PORT_LANE0 = 4;  // lane of port 0, in and out
localparam integer XTRIG_IN_LINK_ERROR = 0;
localparam integer XTRIG_IN_COMMIT = 1;
localparam integer XTRIG_IN_SATURATION = 2;
localparam integer XTRIG_IN_ACCEPT = 3;
localparam integer XTRIG_OUT_FREEZE_INPUT = 0;
localparam integer XTRIG_OUT_FREEZE_FRAME = 1;
localparam integer XTRIG_OUT_SNAPSHOT = 2;
localparam integer XTRIG_OUT_IRQ = 3;
localparam integer XTRIG_STRETCH_W = 8;
localparam integer XTRIG_STRETCH_RESET = 7;
localparam integer XTRIG_LOST_W = 16;
localparam integer XTRIG_SYNC_STAGES = 2;

// DEBUG BLOCK WORDS (local word address on the configuration bus)
localparam integer DBG_ROUTE0 = 'h00;
localparam integer DBG_MODE = 'h08;
localparam integer DBG_STRETCH = 'h09;
localparam integer DBG_IRQ_STATUS = 'h0A;
localparam integer DBG_IRQ_ENABLE = 'h0B;
localparam integer DBG_SPY_CTRL = 'h0C;
localparam integer DBG_XTRIG_STATUS = 'h0D;
localparam integer DBG_ISPY_STATUS = 'h0E;
localparam integer DBG_ISPY_EVENT = 'h0F;
localparam integer DBG_FSPY_STATUS = 'h10;
localparam integer DBG_FSPY_EVENT = 'h11;
localparam integer DBG_LOST0 = 'h12;
localparam integer DBG_WRITABLE_LAST = DBG_SPY_CTRL;
localparam integer DBG_LAST = DBG_LOST0 + XTRIG_PORTS - 1;

// SPY_CTRL AND SPY STATUS FIELDS
localparam integer SPY_CTRL_FREEZE_INPUT = 0;
localparam integer SPY_CTRL_FREEZE_FRAME = 1;
localparam integer SPY_CTRL_REARM_INPUT = 4;
localparam integer SPY_CTRL_REARM_FRAME = 5;
localparam [1:0] SPY_ARMED = 2'd0;
localparam [1:0] SPY_FREEZING = 2'd1;
localparam [1:0] SPY_FROZEN = 2'd2;
localparam integer SPY_STATUS_LANE_BIT = 2;
localparam integer SPY_STATUS_ENTRY_LSB = 8;
localparam integer SPY_STATUS_HELD_LSB = 16;

// SPY BUFFERS
localparam integer SPY_ENTRIES = 32;
localparam integer SPY_ENTRY_W = 5;
localparam integer SPY_IN_W = ROW_RAW_W + NUM_LINKS;  // deskewed words, then control flags
localparam integer SPY_IN_DEPTH = SPY_ENTRIES * NUM_ROWS;
localparam integer SPY_IN_ROW_WORDS = NUM_LINKS / 2 + 1;  // link pairs, then the flags
localparam integer SPY_REC_W = EVT_NUM_W + BCID_W + CFG_ID_W + 3 + 2 * NUM_LINKS + 1;
localparam integer SPY_REC_WORDS = 3;
localparam integer SPY_FRAME_W = OFM_LINKS * OFM_W;
localparam integer SPY_FRAME_STRIDE = (OFM_FRAME_WORDS > 8) ? 16 : 8;  // RAM words per entry
localparam integer SPY_FRAME_DEPTH = SPY_ENTRIES * SPY_FRAME_STRIDE;

// SPY PORT ADDRESS MAP (byte addresses)
localparam integer SPY_ADDR_W = 20;
localparam integer SPY_FRAME_BASE = 'h80000;
localparam integer SPY_IN_ENTRY_BYTES = 'h4000;
localparam integer SPY_IN_ROW_BYTES = 'h0100;
localparam integer SPY_IN_RECORD_OFFSET = 'h3F00;
localparam integer SPY_FRAME_ENTRY_BYTES = 'h0200;  // both builds, 16 words

/* verilator lint_on UNUSEDPARAM */
