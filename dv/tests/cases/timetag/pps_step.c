/* PPS capture and count, and phase steps: forward, backward, over pending entries, disarmed. Runs with any PPS schedule. */
#include "gs_test.h"
#include "gs_tt.h"

#define POLLS 200000u
#define PERIOD_MIN 2000u   /* shortest PPS period the checks allow */
#define PERIOD_MAX 6000u
#define SETTLE 1500u       /* cycles from a PPS edge until its count is read */

static uint32_t pps_count;

/* Waits for the next synchronized edge and returns the timebase captured at it. */
static int next_edge(uint64_t *capture)
{
    uint32_t count = tb_wait_pps(pps_count, POLLS);
    if (count != pps_count + 1)
        return 0;
    pps_count = count;
    *capture = tb_capture();
    return 1;
}

int main(void)
{
    uint64_t first, capture, now, step;

    /* COUNT AND CAPTURE */
    pps_count = tb_pps_count();
    if (!next_edge(&first))
        return 1;
    now = tb_now();
    if (now < first || now - first > SETTLE)
        return 2;
    if (!next_edge(&capture) || capture - first < PERIOD_MIN || capture - first > PERIOD_MAX)
        return 3;

    /* FORWARD STEP */
    step = 0x0000000100000000ull - 3000;
    tb_arm_step(step);
    if (TB(GS_TB_STEP_CTRL) != GS_TB_STEP_ARM)
        return 4;
    if (!next_edge(&capture))
        return 5;
    now = tb_now();
    if (now < step || now - step > SETTLE || TB(GS_TB_STEP_CTRL) != 0)
        return 6;
    if (tb_mtime() > 0x100000000ull)
        return 7;

    /* A STEP OVER PENDING ENTRIES */
    /* Channel 0 holds a time the step jumps over, channel 1 one past the step value. */
    now = tb_now();
    step = now + 0x40000000ull;
    tt_push(0, now + PERIOD_MAX + 4000, 1);
    tt_push(1, step + 2000, 1);
    tb_arm_step(step);
    if (!next_edge(&capture))
        return 8;
    if (!tt_wait_empty(0, POLLS) || !tt_wait_empty(1, POLLS))
        return 9;
    if (tt_levels() != 0x3 || tt_flags() != GS_TT_LATE(0))
        return 10;
    tt_clear_flags(GS_TT_LATE(0));

    /* BACKWARD STEP */
    /* The entry on channel 2 waits the extra time the step puts back, and then fires on time. */
    pps_count = tb_pps_count();
    if (!next_edge(&capture))
        return 11;
    step = capture - 20000;
    tt_push(2, capture + PERIOD_MAX + 1000, 1);
    tb_arm_step(step);
    if (!next_edge(&capture))
        return 12;
    now = tb_now();
    if (now < step || now - step > SETTLE || tt_fill(2) != 1)
        return 13;
    if (!tt_wait_empty(2, POLLS) || tt_levels() != 0x7 || tt_flags() != 0)
        return 14;

    /* ARMED, THEN DISARMED BEFORE THE EDGE */
    pps_count = tb_pps_count();
    if (!next_edge(&capture))
        return 15;
    tb_arm_step(0x0123456789ABCDEFull);
    TB(GS_TB_STEP_CTRL) = 0;
    if (!next_edge(&capture))
        return 16;
    now = tb_now();
    if (now >= 0x0123456789ABCDEFull || now < capture || TB(GS_TB_STEP_LO) != 0x89ABCDEFu)
        return 17;

    /* STEP TO THE TOP OF THE RANGE, THE TIMEBASE WRAPS */
    /* The compare is unsigned, so a time past the wrap counts as already reached. */
    tb_arm_step(~0ull - 3000);
    if (!next_edge(&capture))
        return 18;
    tt_push(3, ~0ull - 10, 1);
    tt_push(4, 100, 1);
    if (!tt_wait_empty(3, POLLS) || !tt_wait_empty(4, POLLS))
        return 19;
    if (tt_levels() != 0x1F || tt_flags() != GS_TT_LATE(4))
        return 20;
    for (uint32_t poll = 0; tb_now() > 20000; poll++)
        if (poll > POLLS)
            return 21;
    return 0;
}
