/* Amudarya-L1Calo host register map (byte addresses on the AXI4-Lite port). */
#ifndef AMU_REGS_H
#define AMU_REGS_H

/* Configuration and commit block */
#define AMU_ID                      0x0000u
#define AMU_ID_VALUE                0x414D5543u
#define AMU_BUILD                   0x0004u
#define AMU_STATUS                  0x0008u
#define AMU_COMMIT_STATUS           0x000Cu
#define AMU_COMMIT                  0x0010u
#define AMU_BANK_CRC                0x0014u
#define AMU_COMPUTED_CRC            0x0018u
#define AMU_INFLIGHT                0x001Cu
#define AMU_SNAPSHOT                0x0020u
#define AMU_ECC_CTRL                0x0024u
#define AMU_ECC_STATUS              0x0028u
#define AMU_ECC_ERROR_ADDR          0x002Cu

#define AMU_STATUS_SWEEP_DONE       (1u << 0)
#define AMU_STATUS_RUNNING          (1u << 1)
#define AMU_STATUS_ACTIVE_BANK      (1u << 2)
#define AMU_STATUS_SHADOW_WRITABLE  (1u << 3)
#define AMU_STATUS_COMMIT_STATE(v)  (((v) >> 4) & 0x3u)
#define AMU_COMMIT_STATE_IDLE       0u
#define AMU_COMMIT_STATE_CHECKING   1u
#define AMU_COMMIT_STATE_ARMED      2u

#define AMU_COMMIT_NONE             0u
#define AMU_COMMIT_CHECKING         1u
#define AMU_COMMIT_ARMED            2u
#define AMU_COMMIT_SWITCHED         3u
#define AMU_COMMIT_WRITE_PENDING    4u
#define AMU_COMMIT_BUSY             5u
#define AMU_COMMIT_TOO_LATE         6u
#define AMU_COMMIT_CRC_MISMATCH     7u
#define AMU_COMMIT_UNCORRECTABLE    8u
#define AMU_COMMIT_OUTCOME(v)       ((v) & 0xFu)

/* Table protection */
#define AMU_ECC_GROUP_CAL           0u
#define AMU_ECC_GROUP_JCAL          1u
#define AMU_ECC_GROUP_EG_ISO        2u
#define AMU_ECC_GROUP_TAU_ISO       3u
#define AMU_ECC_GROUPS              4u
#define AMU_ECC_CTRL_SCRUB_EN       (1u << 0)
#define AMU_ECC_CTRL_PERIOD(p)      (((unsigned)(p) & 0xFFFFu) << 8)
#define AMU_ECC_CTRL_PERIOD_OF(v)   (((v) >> 8) & 0xFFFFu)
#define AMU_ECC_CTRL_RESET          0x00040001u
#define AMU_ECC_CORRECTED(g)        (1u << (2u * (g)))
#define AMU_ECC_UNCORRECTABLE(g)    (1u << (2u * (g) + 1u))
#define AMU_ECC_ADDR_VALID          (1u << 31)
#define AMU_ECC_ADDR_GROUP(v)       (((v) >> 24) & 0x7u)
#define AMU_ECC_ADDR_BANK(v)        (((v) >> 20) & 0x1u)
#define AMU_ECC_ADDR_WORD(v)        ((v) & 0xFFFFu)

/* Counters, live and snapshot */
#define AMU_CNT_LIVE                0x0040u
#define AMU_CNT_SNAP                0x00C0u
#define AMU_CNT_EVENTS              0x00u
#define AMU_CNT_FRAMES              0x04u
#define AMU_CNT_COMMITS             0x08u
#define AMU_CNT_REFUSED_WRITE_PENDING 0x0Cu
#define AMU_CNT_REFUSED_BUSY        0x10u
#define AMU_CNT_REFUSED_TOO_LATE    0x14u
#define AMU_CNT_REFUSED_CRC         0x18u
#define AMU_CNT_ACCEPTS             0x1Cu
#define AMU_CNT_RESYNCS             0x20u
#define AMU_CNT_ORBIT_ERRORS        0x24u
#define AMU_CNT_SATURATIONS         0x28u
#define AMU_CNT_DROPPED             0x2Cu
#define AMU_CNT_ROWS_CUT            0x30u
#define AMU_CNT_REFUSED_UNCORRECTABLE 0x34u
#define AMU_CNT_ECC_CORRECTED(g)    (0x38u + 8u * (g))
#define AMU_CNT_ECC_UNCORRECTABLE(g) (0x3Cu + 8u * (g))

/* Link block */
#define AMU_LNK_WINDOW              0x0400u
#define AMU_LNK_LOCKED_LO           0x0404u
#define AMU_LNK_LOCKED_HI           0x0408u
#define AMU_LNK_MASKED_LO           0x040Cu
#define AMU_LNK_MASKED_HI           0x0410u
#define AMU_LNK_COUNT_STATUS        0x0414u
#define AMU_LNK_LAST_EVENT          0x0418u
#define AMU_LNK_LIVE(l)             (0x0800u + 16u * (l))
#define AMU_LNK_SNAP(l)             (0x0C00u + 16u * (l))
#define AMU_LNK_CRC_ERRORS          0x0u
#define AMU_LNK_ALIGN_LOSSES        0x4u
#define AMU_LNK_MASKED_EVENTS       0x8u
#define AMU_LNK_STATUS              0xCu
#define AMU_LNK_STATUS_LOCKED       (1u << 0)
#define AMU_LNK_STATUS_MASKED       (1u << 1)
#define AMU_LNK_STATUS_GOOD(v)      (((v) >> 2) & 0x1Fu)
#define AMU_LNK_STATUS_SKEW(v)      (((v) >> 8) & 0x1Fu)

/* Debug block: cross-trigger matrix, ports, interrupt and spies */
#define AMU_DBG_XTRIG_ROUTE(j)      (0x1000u + 4u * (j))
#define AMU_DBG_XTRIG_MODE          0x1020u
#define AMU_DBG_XTRIG_STRETCH       0x1024u
#define AMU_DBG_IRQ_STATUS          0x1028u
#define AMU_DBG_IRQ_ENABLE          0x102Cu
#define AMU_DBG_SPY_CTRL            0x1030u
#define AMU_DBG_XTRIG_STATUS        0x1034u
#define AMU_DBG_ISPY_STATUS         0x1038u
#define AMU_DBG_ISPY_EVENT          0x103Cu
#define AMU_DBG_FSPY_STATUS         0x1040u
#define AMU_DBG_FSPY_EVENT          0x1044u
#define AMU_DBG_XTRIG_LOST(p)       (0x1048u + 4u * (p))

#define AMU_XTRIG_IN_LINK_ERROR     0u
#define AMU_XTRIG_IN_COMMIT         1u
#define AMU_XTRIG_IN_SATURATION     2u
#define AMU_XTRIG_IN_ACCEPT         3u
#define AMU_XTRIG_OUT_FREEZE_INPUT  0u
#define AMU_XTRIG_OUT_FREEZE_FRAME  1u
#define AMU_XTRIG_OUT_SNAPSHOT      2u
#define AMU_XTRIG_OUT_IRQ           3u
#define AMU_XTRIG_PORT_LANE(p)      (4u + (p))

#define AMU_SPY_CTRL_FREEZE_INPUT   (1u << 0)
#define AMU_SPY_CTRL_FREEZE_FRAME   (1u << 1)
#define AMU_SPY_CTRL_REARM_INPUT    (1u << 4)
#define AMU_SPY_CTRL_REARM_FRAME    (1u << 5)
#define AMU_SPY_STATE(v)            ((v) & 0x3u)
#define AMU_SPY_ARMED               0u
#define AMU_SPY_FREEZING            1u
#define AMU_SPY_FROZEN              2u
#define AMU_SPY_BY_LANE             (1u << 2)
#define AMU_SPY_ENTRY(v)            (((v) >> 8) & 0x1Fu)
#define AMU_SPY_HELD(v)             (((v) >> 16) & 0x3Fu)
#define AMU_XTRIG_BUSY(p)           (1u << (p))
#define AMU_XTRIG_HELD(p)           (1u << (4u + (p)))
#define AMU_XTRIG_ACK_OUT(p)        (1u << (8u + (p)))
#define AMU_IRQ_LANE                (1u << 0)
#define AMU_IRQ_ECC                 (1u << 1)

/* Spy port (AXI4, byte addresses) */
#define AMU_SPY_IN_ROW(k, eta, w)   (0x00000u + 0x4000u * (k) + 0x100u * (eta) + 8u * (w))
#define AMU_SPY_IN_CTRL(k, eta)     (0x00000u + 0x4000u * (k) + 0x100u * (eta) + 0x90u)
#define AMU_SPY_IN_RECORD(k, w)     (0x00000u + 0x4000u * (k) + 0x3F00u + 8u * (w))
#define AMU_SPY_FRAME(k, w, l)      (0x80000u + 0x200u * (k) + 32u * (w) + 8u * (l))

/* Banked space: views and offsets */
#define AMU_BANK_SHADOW             0x8000u
#define AMU_BANK_ACTIVE             0xC000u
#define AMU_B_CONFIG_ID             0x0000u
#define AMU_B_PUS_MODE              0x0004u
#define AMU_B_JET_SEED_THR          0x0008u
#define AMU_B_EG_SEED_THR           0x000Cu
#define AMU_B_EG_CLUSTER_THR        0x0010u
#define AMU_B_EG_HAD_MAX            0x0014u
#define AMU_B_SUM_ETA               0x0018u
#define AMU_B_HT_ETA                0x001Cu
#define AMU_B_HT_THR                0x0020u
#define AMU_B_TAU_SEED_THR          0x0024u
#define AMU_B_TAU_THR               0x0028u
#define AMU_B_TAU_HAD_MIN           0x002Cu
#define AMU_B_LRJ_SEED_THR          0x0030u
#define AMU_B_LRJ_THR               0x0034u
#define AMU_B_CAL_SEG(r, s)         (0x0800u + 4u * (8u * (r) + (s)))
#define AMU_B_TOWER_MASK(r, w)      (0x1000u + 4u * (4u * (r) + (w)))
#define AMU_B_JCAL_SEG0(r, s)       (0x2000u + 4u * (16u * (r) + 2u * (s)))
#define AMU_B_JCAL_SEG1(r, s)       (0x2004u + 4u * (16u * (r) + 2u * (s)))
#define AMU_B_EG_ISO(b, k)          (0x3000u + 4u * (16u * (b) + (k)))
#define AMU_B_TAU_ISO(b, k)         (0x3800u + 4u * (16u * (b) + (k)))

/* Segment word fields */
#define AMU_CAL_SEG(bp, slope, ofs) \
  (((unsigned)(bp) & 0x1FFu) | (((unsigned)(slope) & 0xFFFu) << 9) | (((unsigned)(ofs) & 0x3FFu) << 21))
#define AMU_JCAL_SEG0(bp, slope) \
  (((unsigned)(bp) & 0x1FFFFu) | (((unsigned)(slope) & 0xFFFu) << 17))
#define AMU_EG_ISO(limit)           ((unsigned)(limit) & 0xFFFFu)
#define AMU_EG_ET_BINS              16u
#define AMU_EG_ETA_BIN(eta)         ((unsigned)(eta) / 4u)
#define AMU_TAU_ISO(limit)          ((unsigned)(limit) & 0xFFFFu)

/* JTAG debug access: TAP instructions and the DBG_ACCESS data register */
#define AMU_JTAG_IR_LEN             5u
#define AMU_JTAG_IR_IDCODE          0x01u
#define AMU_JTAG_IR_DBG_ACCESS      0x10u
#define AMU_JTAG_IR_DBG_STATUS      0x11u
#define AMU_JTAG_IR_BYPASS          0x1Fu
#define AMU_JTAG_IDCODE             0x1A3C1001u
#define AMU_JTAG_ACCESS_LEN         52u
#define AMU_JTAG_STATUS_LEN         2u
#define AMU_JTAG_OP_NONE            0u
#define AMU_JTAG_OP_READ            1u
#define AMU_JTAG_OP_WRITE           2u
#define AMU_JTAG_ST_DONE            0u
#define AMU_JTAG_ST_FAILED          1u
#define AMU_JTAG_ST_BUSY            2u
#define AMU_JTAG_ST_DISABLED        3u
#define AMU_JTAG_ACCESS(op, addr, data) \
  (((unsigned long long)(op) & 0x3u) | (((unsigned long long)(addr) & 0xFFFFu) << 2) | \
   (((unsigned long long)(data) & 0xFFFFFFFFu) << 18))
#define AMU_JTAG_ACCESS_ADDR(v)     ((unsigned)(((v) >> 2) & 0xFFFFu))
#define AMU_JTAG_ACCESS_DATA(v)     ((unsigned)(((v) >> 18) & 0xFFFFFFFFu))
#define AMU_JTAG_ACCESS_STATUS(v)   ((unsigned)(((v) >> 50) & 0x3u))

#endif
