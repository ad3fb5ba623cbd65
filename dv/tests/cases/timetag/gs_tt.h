#ifndef GS_TT_H
#define GS_TT_H

#include <stdint.h>

/* gs_test.h spells these names without the u suffix of the register header,
   so they are dropped first to avoid a redefinition warning. */
#undef GS_ITCM_BASE
#undef GS_DTCM_BASE
#undef GS_AXI_MEM_BASE
#undef GS_AXI_DEV_BASE
#undef GS_MIE_MEIE
#undef GS_MIE_MTIE
#include "gs_regs.h"

#define TB(offset) GS_TB_REG(offset)

/* TIMEBASE */
static inline uint64_t tb_read64(uint32_t low, uint32_t high)
{
    uint32_t upper, lower;
    do {
        upper = TB(high);
        lower = TB(low);
    } while (TB(high) != upper);
    return (uint64_t)upper << 32 | lower;
}

static inline uint64_t tb_now(void) { return tb_read64(GS_TB_TIME_LO, GS_TB_TIME_HI); }
static inline uint64_t tb_mtime(void) { return tb_read64(GS_TB_MTIME_LO, GS_TB_MTIME_HI); }
static inline uint64_t tb_capture(void) { return tb_read64(GS_TB_PPS_CAPTURE_LO, GS_TB_PPS_CAPTURE_HI); }
static inline uint32_t tb_pps_count(void) { return TB(GS_TB_PPS_COUNT); }

static inline void tb_arm_step(uint64_t value)
{
    TB(GS_TB_STEP_LO) = (uint32_t)value;
    TB(GS_TB_STEP_HI) = (uint32_t)(value >> 32);
    TB(GS_TB_STEP_CTRL) = GS_TB_STEP_ARM;
}

/* The low word goes to all ones first, so no half-written value can match. */
static inline void tb_set_mtimecmp(uint64_t value)
{
    TB(GS_TB_MTIMECMP_LO) = 0xFFFFFFFFu;
    TB(GS_TB_MTIMECMP_HI) = (uint32_t)(value >> 32);
    TB(GS_TB_MTIMECMP_LO) = (uint32_t)value;
}

static inline uint32_t tb_wait_pps(uint32_t count, uint32_t polls)
{
    while (tb_pps_count() == count && polls--)
        ;
    return tb_pps_count();
}

/* TIME TAGS */
static inline void tt_push(uint32_t channel, uint64_t time, uint32_t level)
{
    TB(GS_TB_TT_TIME_LO) = (uint32_t)time;
    TB(GS_TB_TT_TIME_HI) = (uint32_t)(time >> 32);
    TB(GS_TB_TT_PUSH(channel)) = level;
}

static inline uint32_t tt_fill(uint32_t channel) { return GS_TT_FILL_OF(TB(GS_TB_TT_FILL), channel); }
static inline uint32_t tt_levels(void) { return TB(GS_TB_TT_LEVEL); }
static inline uint32_t tt_flags(void) { return TB(GS_TB_TT_FLAGS); }
static inline void tt_clear_flags(uint32_t flags) { TB(GS_TB_TT_FLAGS) = flags; }

static inline int tt_wait_empty(uint32_t channel, uint32_t polls)
{
    while (tt_fill(channel) != 0)
        if (polls-- == 0)
            return 0;
    return 1;
}

/* Register reads that the rollback runs upset: s2 is read at rollback_use and
   eight times after it. Call it once per program, because the label is global. */
static inline __attribute__((always_inline)) uint32_t rollback_reads(void)
{
    uint32_t sum;
    __asm__ volatile(
        "li    s2, 0x1234\n"
        ".rept 32\n"
        "addi  %0, zero, 3\n"
        ".endr\n"
        ".globl rollback_use\n"
        "rollback_use:\n"
        "add   %0, s2, s2\n"
        ".rept 8\n"
        "add   %0, %0, s2\n"
        ".endr\n"
        : "=&r"(sum)
        :
        : "s2");
    return sum;
}

#endif
