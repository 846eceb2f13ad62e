#include <string.h>

#include "../../../sw/amu_regs.h"

// Byte address of a link block register named as in the header without the
// AMU_ prefix, or 0xFFFFFFFF for a name the header lacks, so that a renamed
// register fails the test.
unsigned lnk_tb_offset(const char *name)
{
    static const struct {
        const char *name;
        unsigned offset;
    } table[] = {
        {"LNK_WINDOW", AMU_LNK_WINDOW},
        {"LNK_LOCKED_LO", AMU_LNK_LOCKED_LO},
        {"LNK_LOCKED_HI", AMU_LNK_LOCKED_HI},
        {"LNK_MASKED_LO", AMU_LNK_MASKED_LO},
        {"LNK_MASKED_HI", AMU_LNK_MASKED_HI},
        {"LNK_COUNT_STATUS", AMU_LNK_COUNT_STATUS},
        {"LNK_LAST_EVENT", AMU_LNK_LAST_EVENT},
    };
    unsigned index;

    for (index = 0; index < sizeof table / sizeof table[0]; index++) {
        if (strcmp(name, table[index].name) == 0) {
            return table[index].offset;
        }
    }
    return 0xFFFFFFFFu;
}

// Per-link register: field 0 CRC errors, 1 alignment losses, 2 masked
// events, 3 status; snapshot selects the snapshot copy.
unsigned lnk_tb_link_offset(int snapshot, int link, int field)
{
    static const unsigned fields[] = {
        AMU_LNK_CRC_ERRORS, AMU_LNK_ALIGN_LOSSES, AMU_LNK_MASKED_EVENTS, AMU_LNK_STATUS,
    };

    if (field < 0 || field > 3 || link < 0) {
        return 0xFFFFFFFFu;
    }
    return (snapshot ? AMU_LNK_SNAP((unsigned)link) : AMU_LNK_LIVE((unsigned)link)) + fields[field];
}

// Status field decode, so that a moved field fails the test
unsigned lnk_tb_status(unsigned locked, unsigned masked, unsigned good, unsigned skew)
{
    unsigned value = 0;

    if (locked) {
        value |= AMU_LNK_STATUS_LOCKED;
    }
    if (masked) {
        value |= AMU_LNK_STATUS_MASKED;
    }
    value |= (good & 0x1Fu) << 2;
    value |= (skew & 0x1Fu) << 8;
    if (AMU_LNK_STATUS_GOOD(value) != (good & 0x1Fu) || AMU_LNK_STATUS_SKEW(value) != (skew & 0x1Fu)) {
        return 0xFFFFFFFFu;
    }
    return value;
}
