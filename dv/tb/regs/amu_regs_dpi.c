#include <string.h>

#include "../../../sw/amu_regs.h"

// Byte address of a register named as in the header, without the AMU_
// prefix. Returns 0xFFFFFFFF for a name the header does not define, so that
// a renamed register fails the test that uses it.
unsigned amu_regs_offset(const char *name, int index, int sub)
{
    static const struct {
        const char *name;
        unsigned offset;
    } plain[] = {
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
        {"LNK_WINDOW", AMU_LNK_WINDOW},
        {"LNK_LOCKED_LO", AMU_LNK_LOCKED_LO},
        {"LNK_LOCKED_HI", AMU_LNK_LOCKED_HI},
        {"LNK_MASKED_LO", AMU_LNK_MASKED_LO},
        {"LNK_MASKED_HI", AMU_LNK_MASKED_HI},
        {"LNK_COUNT_STATUS", AMU_LNK_COUNT_STATUS},
        {"LNK_LAST_EVENT", AMU_LNK_LAST_EVENT},
        {"BANK_SHADOW", AMU_BANK_SHADOW},
        {"BANK_ACTIVE", AMU_BANK_ACTIVE},
        {"B_CONFIG_ID", AMU_B_CONFIG_ID},
        {"B_PUS_MODE", AMU_B_PUS_MODE},
        {"B_JET_SEED_THR", AMU_B_JET_SEED_THR},
        {"B_EG_SEED_THR", AMU_B_EG_SEED_THR},
        {"B_EG_CLUSTER_THR", AMU_B_EG_CLUSTER_THR},
        {"B_EG_HAD_MAX", AMU_B_EG_HAD_MAX},
        {"B_SUM_ETA", AMU_B_SUM_ETA},
        {"B_HT_ETA", AMU_B_HT_ETA},
        {"B_HT_THR", AMU_B_HT_THR},
        {"B_TAU_SEED_THR", AMU_B_TAU_SEED_THR},
        {"B_TAU_THR", AMU_B_TAU_THR},
        {"B_TAU_HAD_MIN", AMU_B_TAU_HAD_MIN},
        {"B_LRJ_SEED_THR", AMU_B_LRJ_SEED_THR},
        {"B_LRJ_THR", AMU_B_LRJ_THR},
        {"ECC_CTRL", AMU_ECC_CTRL},
        {"ECC_STATUS", AMU_ECC_STATUS},
        {"ECC_ERROR_ADDR", AMU_ECC_ERROR_ADDR},
    };
    static const struct {
        const char *name;
        unsigned offset;
    } counters[] = {
        {"EVENTS", AMU_CNT_EVENTS},
        {"FRAMES", AMU_CNT_FRAMES},
        {"COMMITS", AMU_CNT_COMMITS},
        {"REFUSED_WRITE_PENDING", AMU_CNT_REFUSED_WRITE_PENDING},
        {"REFUSED_BUSY", AMU_CNT_REFUSED_BUSY},
        {"REFUSED_TOO_LATE", AMU_CNT_REFUSED_TOO_LATE},
        {"REFUSED_CRC", AMU_CNT_REFUSED_CRC},
        {"ACCEPTS", AMU_CNT_ACCEPTS},
        {"RESYNCS", AMU_CNT_RESYNCS},
        {"ORBIT_ERRORS", AMU_CNT_ORBIT_ERRORS},
        {"SATURATIONS", AMU_CNT_SATURATIONS},
        {"DROPPED", AMU_CNT_DROPPED},
        {"ROWS_CUT", AMU_CNT_ROWS_CUT},
        {"REFUSED_UNCORRECTABLE", AMU_CNT_REFUSED_UNCORRECTABLE},
        {"ECC_CORRECTED_0", AMU_CNT_ECC_CORRECTED(0)},
        {"ECC_UNCORRECTABLE_0", AMU_CNT_ECC_UNCORRECTABLE(0)},
        {"ECC_CORRECTED_1", AMU_CNT_ECC_CORRECTED(1)},
        {"ECC_UNCORRECTABLE_1", AMU_CNT_ECC_UNCORRECTABLE(1)},
        {"ECC_CORRECTED_2", AMU_CNT_ECC_CORRECTED(2)},
        {"ECC_UNCORRECTABLE_2", AMU_CNT_ECC_UNCORRECTABLE(2)},
        {"ECC_CORRECTED_3", AMU_CNT_ECC_CORRECTED(3)},
        {"ECC_UNCORRECTABLE_3", AMU_CNT_ECC_UNCORRECTABLE(3)},
    };
    static const struct {
        const char *name;
        unsigned offset;
    } link_fields[] = {
        {"CRC_ERRORS", AMU_LNK_CRC_ERRORS},
        {"ALIGN_LOSSES", AMU_LNK_ALIGN_LOSSES},
        {"MASKED_EVENTS", AMU_LNK_MASKED_EVENTS},
        {"STATUS", AMU_LNK_STATUS},
    };
    size_t i;

    for (i = 0; i < sizeof plain / sizeof plain[0]; i++)
        if (strcmp(name, plain[i].name) == 0)
            return plain[i].offset;

    // counters: index 0 live, 1 snapshot
    for (i = 0; i < sizeof counters / sizeof counters[0]; i++)
        if (strcmp(name, counters[i].name) == 0)
            return (index ? AMU_CNT_SNAP : AMU_CNT_LIVE) + counters[i].offset;

    // link registers: index is the link, sub 1 for the snapshot
    for (i = 0; i < sizeof link_fields / sizeof link_fields[0]; i++)
        if (strcmp(name, link_fields[i].name) == 0)
            return (sub ? AMU_LNK_SNAP(index) : AMU_LNK_LIVE(index)) + link_fields[i].offset;

    if (strcmp(name, "B_CAL_SEG") == 0)
        return AMU_B_CAL_SEG(index, sub);
    if (strcmp(name, "B_TOWER_MASK") == 0)
        return AMU_B_TOWER_MASK(index, sub);
    if (strcmp(name, "B_JCAL_SEG0") == 0)
        return AMU_B_JCAL_SEG0(index, sub);
    if (strcmp(name, "B_JCAL_SEG1") == 0)
        return AMU_B_JCAL_SEG1(index, sub);
    if (strcmp(name, "B_EG_ISO") == 0)
        return AMU_B_EG_ISO(index, sub);
    if (strcmp(name, "B_TAU_ISO") == 0)
        return AMU_B_TAU_ISO(index, sub);
    // frame spy: index is the entry, sub is 4 w + l
    if (strcmp(name, "SPY_FRAME") == 0)
        return AMU_SPY_FRAME(index, sub / 4, sub % 4);
    return 0xFFFFFFFFu;
}

// Segment words through the header's own packing macros
unsigned amu_regs_cal_seg(unsigned bp, unsigned slope, unsigned offset)
{
    return AMU_CAL_SEG(bp, slope, offset);
}

unsigned amu_regs_jcal_seg0(unsigned bp, unsigned slope)
{
    return AMU_JCAL_SEG0(bp, slope);
}
