/* Time-tag entries pending and a phase step armed while the core rolls back. The harness upsets s2 before rollback_use reads it. */
#include "gs_test.h"
#include "gs_tt.h"

#define POLLS 200000u
#define SETTLE 1500u

int main(void)
{
    uint32_t count = tb_wait_pps(tb_pps_count(), POLLS);
    if (count == 0)
        return 1;
    uint64_t capture = tb_capture();
    uint64_t step = capture + 0x10000000ull;

    /* PENDING ENTRIES AND AN ARMED STEP */
    tt_push(0, capture + 0x100000ull, 1);  /* skipped by the step */
    tt_push(1, step + 3000, 1);
    tt_push(1, step + 3001, 0);
    tt_push(2, step + 5000, 1);
    tb_arm_step(step);

    /* REGISTER READS FOR THE UPSET */
    uint32_t sum = rollback_reads();
    if (sum != 0x1234u * 10)
        return 2;

    /* STEP AND ENTRIES AS PROGRAMMED */
    if (tb_wait_pps(count, POLLS) != count + 1)
        return 3;
    uint64_t now = tb_now();
    if (now < step || now - step > SETTLE || TB(GS_TB_STEP_CTRL) != 0)
        return 4;
    for (uint32_t channel = 0; channel < 3; channel++)
        if (!tt_wait_empty(channel, POLLS))
            return 5;
    if (tt_levels() != 0x5 || tt_flags() != GS_TT_LATE(0))
        return 6;
    return 0;
}
