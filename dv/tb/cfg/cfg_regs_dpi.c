#include <string.h>

#include "../../../sw/amu_regs.h"

// Byte address of a register named as in the header without the AMU_
// prefix, or 0xFFFFFFFF for a name the header lacks, so that a renamed
// register fails the test.
unsigned cfg_tb_offset(const char *name)
{
    static const struct {
        const char *name;
        unsigned offset;
    } table[] = {
        {"ID", AMU_ID},
        {"ID_VALUE", AMU_ID_VALUE},
        {"BUILD", AMU_BUILD},
        {"STATUS", AMU_STATUS},
        {"COMMIT_STATUS", AMU_COMMIT_STATUS},
        {"COMMIT", AMU_COMMIT},
        {"BANK_CRC", AMU_BANK_CRC},
        {"COMPUTED_CRC", AMU_COMPUTED_CRC},
        {"INFLIGHT", AMU_INFLIGHT},
        {"SNAPSHOT", AMU_SNAPSHOT},
        {"ECC_CTRL", AMU_ECC_CTRL},
        {"ECC_STATUS", AMU_ECC_STATUS},
        {"ECC_ERROR_ADDR", AMU_ECC_ERROR_ADDR},
        {"ECC_CTRL_RESET", AMU_ECC_CTRL_RESET},
        {"CNT_LIVE", AMU_CNT_LIVE},
        {"CNT_SNAP", AMU_CNT_SNAP},
        {"LNK_WINDOW", AMU_LNK_WINDOW},
        {"LNK_LAST_EVENT", AMU_LNK_LAST_EVENT},
        {"BANK_SHADOW", AMU_BANK_SHADOW},
        {"BANK_ACTIVE", AMU_BANK_ACTIVE},
        {"B_CONFIG_ID", AMU_B_CONFIG_ID},
        {"B_HT_THR", AMU_B_HT_THR},
        {"B_TAU_HAD_MIN", AMU_B_TAU_HAD_MIN},
        {"B_LRJ_SEED_THR", AMU_B_LRJ_SEED_THR},
        {"B_LRJ_THR", AMU_B_LRJ_THR},
        {"COMMIT_NONE", AMU_COMMIT_NONE},
        {"COMMIT_CHECKING", AMU_COMMIT_CHECKING},
        {"COMMIT_ARMED", AMU_COMMIT_ARMED},
        {"COMMIT_SWITCHED", AMU_COMMIT_SWITCHED},
        {"COMMIT_WRITE_PENDING", AMU_COMMIT_WRITE_PENDING},
        {"COMMIT_BUSY", AMU_COMMIT_BUSY},
        {"COMMIT_TOO_LATE", AMU_COMMIT_TOO_LATE},
        {"COMMIT_CRC_MISMATCH", AMU_COMMIT_CRC_MISMATCH},
        {"COMMIT_UNCORRECTABLE", AMU_COMMIT_UNCORRECTABLE},
        {"STATUS_SWEEP_DONE", AMU_STATUS_SWEEP_DONE},
        {"STATUS_RUNNING", AMU_STATUS_RUNNING},
        {"STATUS_ACTIVE_BANK", AMU_STATUS_ACTIVE_BANK},
        {"STATUS_SHADOW_WRITABLE", AMU_STATUS_SHADOW_WRITABLE},
    };
    unsigned index;

    for (index = 0; index < sizeof table / sizeof table[0]; index++) {
        if (strcmp(name, table[index].name) == 0) {
            return table[index].offset;
        }
    }
    return 0xFFFFFFFFu;
}

// Counter offset by index, in the order of the header
unsigned cfg_tb_counter(int index)
{
    static const unsigned counters[] = {
        AMU_CNT_EVENTS, AMU_CNT_FRAMES, AMU_CNT_COMMITS, AMU_CNT_REFUSED_WRITE_PENDING,
        AMU_CNT_REFUSED_BUSY, AMU_CNT_REFUSED_TOO_LATE, AMU_CNT_REFUSED_CRC, AMU_CNT_ACCEPTS,
        AMU_CNT_RESYNCS, AMU_CNT_ORBIT_ERRORS, AMU_CNT_SATURATIONS, AMU_CNT_DROPPED, AMU_CNT_ROWS_CUT,
        AMU_CNT_REFUSED_UNCORRECTABLE,
        AMU_CNT_ECC_CORRECTED(0), AMU_CNT_ECC_UNCORRECTABLE(0), AMU_CNT_ECC_CORRECTED(1),
        AMU_CNT_ECC_UNCORRECTABLE(1), AMU_CNT_ECC_CORRECTED(2), AMU_CNT_ECC_UNCORRECTABLE(2),
        AMU_CNT_ECC_CORRECTED(3), AMU_CNT_ECC_UNCORRECTABLE(3),
    };

    if (index < 0 || index >= (int)(sizeof counters / sizeof counters[0])) {
        return 0xFFFFFFFFu;
    }
    return counters[index];
}

// Banked offsets of the tables
unsigned cfg_tb_cal_seg(int ring, int segment) { return AMU_B_CAL_SEG((unsigned)ring, (unsigned)segment); }
unsigned cfg_tb_tower_mask(int ring, int word) { return AMU_B_TOWER_MASK((unsigned)ring, (unsigned)word); }
unsigned cfg_tb_jcal_seg0(int ring, int segment) { return AMU_B_JCAL_SEG0((unsigned)ring, (unsigned)segment); }
unsigned cfg_tb_jcal_seg1(int ring, int segment) { return AMU_B_JCAL_SEG1((unsigned)ring, (unsigned)segment); }
unsigned cfg_tb_eg_iso(int bin, int k) { return AMU_B_EG_ISO((unsigned)bin, (unsigned)k); }
unsigned cfg_tb_tau_iso(int bin, int k) { return AMU_B_TAU_ISO((unsigned)bin, (unsigned)k); }
unsigned cfg_tb_link_live(int link) { return AMU_LNK_LIVE((unsigned)link); }
unsigned cfg_tb_link_snap(int link) { return AMU_LNK_SNAP((unsigned)link); }
