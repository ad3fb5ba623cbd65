/* Every timebase register read, written where it can be, and the accesses that must get an error. */
#include "gs_test.h"
#include "gs_tt.h"

/* The read waits until the error response of the access before it has returned. */
static uint32_t bus_error_pending(void)
{
    (void)TB(GS_TB_TT_LEVEL);
    uint32_t value = gs_csr_read(0x7C1);
    gs_csr_write(0x7C1, GS_MBUSERR_PENDING);
    return value & GS_MBUSERR_PENDING;
}

int main(void)
{
    volatile uint8_t *bytes = (volatile uint8_t *)GS_LDEV_BASE;
    volatile uint16_t *halves = (volatile uint16_t *)GS_LDEV_BASE;

    /* RESET VALUES */
    if (TB(GS_TB_STEP_LO) != 0 || TB(GS_TB_STEP_HI) != 0 || TB(GS_TB_STEP_CTRL) != 0)
        return 1;
    if (TB(GS_TB_PPS_CAPTURE_LO) != 0 || TB(GS_TB_PPS_CAPTURE_HI) != 0 || TB(GS_TB_PPS_COUNT) != 0)
        return 2;
    if (TB(GS_TB_MTIMECMP_LO) != 0xFFFFFFFFu || TB(GS_TB_MTIMECMP_HI) != 0xFFFFFFFFu)
        return 3;
    if (TB(GS_TB_TT_TIME_LO) != 0 || TB(GS_TB_TT_TIME_HI) != 0 || TB(GS_TB_TT_LEVEL) != 0 ||
        TB(GS_TB_TT_FILL) != 0 || TB(GS_TB_TT_FLAGS) != 0)
        return 4;

    /* TIME AND MTIME COUNT TOGETHER WITHOUT A STEP */
    uint64_t before = tb_now(), mtime = tb_mtime(), later = tb_now();
    if (TB(GS_TB_TIME_HI) != 0 || TB(GS_TB_MTIME_HI) != 0)
        return 5;
    if (!(before < later && mtime > before && mtime < later))
        return 6;
    uint32_t csr_time = gs_csr_read(time);
    uint32_t csr_timeh = gs_csr_read(timeh);
    if (csr_timeh != 0 || csr_time + 8 < (uint32_t)mtime)
        return 7;

    /* READ AND WRITE REGISTERS */
    static const uint32_t writable[] = {GS_TB_STEP_LO, GS_TB_STEP_HI, GS_TB_TT_TIME_LO, GS_TB_TT_TIME_HI};
    static const uint32_t patterns[] = {0xA5A5A5A5u, 0x5A5A5A5Au, 0xFFFFFFFFu, 0x00000001u};
    for (uint32_t i = 0; i < sizeof writable / sizeof writable[0]; i++)
        for (uint32_t k = 0; k < sizeof patterns / sizeof patterns[0]; k++) {
            TB(writable[i]) = patterns[k];
            if (TB(writable[i]) != patterns[k])
                return 8;
        }
    TB(GS_TB_MTIMECMP_HI) = 0x12345678u;
    TB(GS_TB_MTIMECMP_LO) = 0x9ABCDEF0u;
    if (TB(GS_TB_MTIMECMP_HI) != 0x12345678u || TB(GS_TB_MTIMECMP_LO) != 0x9ABCDEF0u)
        return 9;
    TB(GS_TB_STEP_CTRL) = 0xFFFFFFFFu;
    if (TB(GS_TB_STEP_CTRL) != GS_TB_STEP_ARM)
        return 10;
    TB(GS_TB_STEP_CTRL) = 0;
    if (TB(GS_TB_STEP_CTRL) != 0)
        return 11;
    TB(GS_TB_TT_FLAGS) = 0xFFFFFFFFu;
    if (TB(GS_TB_TT_FLAGS) != 0 || TB(GS_TB_TT_PUSH(3)) != 0)
        return 12;
    if (bus_error_pending())
        return 13;

    /* ACCESSES THAT GET AN ERROR AND CHANGE NOTHING */
    TB(GS_TB_TIME_LO) = 0;
    if (!bus_error_pending())
        return 14;
    TB(GS_TB_TT_FILL) = 0x11111111u;
    if (!bus_error_pending() || TB(GS_TB_TT_FILL) != 0)
        return 15;
    TB(GS_TB_MTIME_HI) = 0x1000u;
    if (!bus_error_pending() || TB(GS_TB_MTIME_HI) != 0)
        return 16;
    (void)TB(0x03C);
    if (!bus_error_pending())
        return 17;
    TB(0x048) = 1;
    if (!bus_error_pending())
        return 18;
    (void)TB(0x080);
    if (!bus_error_pending())
        return 19;
    (void)TB(0xFFFC);
    if (!bus_error_pending())
        return 20;
    bytes[GS_TB_STEP_LO] = 0x77;
    if (!bus_error_pending() || TB(GS_TB_STEP_LO) != 0x00000001u)
        return 21;
    halves[GS_TB_TT_TIME_HI / 2] = 0x7777;
    if (!bus_error_pending() || TB(GS_TB_TT_TIME_HI) != 0x00000001u)
        return 22;
    (void)bytes[GS_TB_TIME_LO + 1];
    if (!bus_error_pending())
        return 23;
    (void)halves[GS_TB_TT_LEVEL / 2];
    if (!bus_error_pending())
        return 24;
    bytes[GS_TB_TT_PUSH(1)] = 1;
    if (!bus_error_pending() || TB(GS_TB_TT_FILL) != 0)
        return 25;
    return 0;
}
