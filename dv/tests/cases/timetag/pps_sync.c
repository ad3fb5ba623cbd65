/* A phase step armed ever closer to a PPS edge until it lands in the cycles in which the edge is being synchronized. Needs a PPS schedule without jitter. */
#include "gs_test.h"
#include "gs_tt.h"

#define POLLS 200000u
#define PPS_PERIOD 4000u   /* +pps period of the test */
#define ROUNDS 20u
#define SETTLE 1500u

/* Each round moves the arming point by the stride, later when the step was
   taken and earlier when it missed the edge, so it settles on the last cycle
   that still takes part in the edge. */
int main(void)
{
    uint32_t count = tb_pps_count();
    uint32_t applied = 0, held = 0;
    int32_t shift = -48, stride = 8, last = -1;

    uint32_t next = tb_wait_pps(count, POLLS);
    if (next != count + 1)
        return 1;
    count = next;
    uint64_t base = tb_capture() + 1;  /* timebase in the cycle after the last edge */

    for (uint32_t round = 0; round < ROUNDS; round++) {
        uint64_t edge_time = base + PPS_PERIOD - 1;
        uint64_t step = (uint64_t)(round + 1) << 36;

        TB(GS_TB_STEP_LO) = (uint32_t)step;
        TB(GS_TB_STEP_HI) = (uint32_t)(step >> 32);
        uint32_t target = (uint32_t)edge_time + (uint32_t)shift;
        uint32_t seen;
        while ((int32_t)((seen = TB(GS_TB_TIME_LO)) - target) < 0)
            ;

        /* The poll overshoots the target by several cycles. A slide of 16 - overshoot
           nops takes that back out, so the arming write moves by one cycle per shift. */
        uint32_t overshoot = seen - target < 16 ? seen - target : 15;
        __asm__ volatile(
            ".option push\n"
            ".option norvc\n"
            "la    t0, 1f\n"
            "slli  t1, %0, 2\n"
            "add   t0, t0, t1\n"
            "jr    t0\n"
            "1:\n"
            ".rept 16\n"
            "nop\n"
            ".endr\n"
            ".option pop\n"
            :
            : "r"(overshoot)
            : "t0", "t1");
        TB(GS_TB_STEP_CTRL) = GS_TB_STEP_ARM;

        next = tb_wait_pps(count, POLLS);
        if (next != count + 1)
            return 2;
        count = next;
        uint64_t now = tb_now();
        int32_t taken = TB(GS_TB_STEP_CTRL) == 0;
        if (taken) {
            if (now < step || now - step > SETTLE)
                return 3;
            applied++;
        } else {
            /* Armed too late for this edge, so it waits for the next one */
            if (now >= step)
                return 4;
            next = tb_wait_pps(count, POLLS);
            if (next != count + 1)
                return 5;
            count = next;
            now = tb_now();
            if (TB(GS_TB_STEP_CTRL) != 0 || now < step || now - step > SETTLE)
                return 6;
            held++;
        }
        base = step;

        if (last >= 0 && taken != last)
            stride = 1;
        shift += taken ? stride : -stride;
        last = taken;
    }
    if (applied == 0 || held == 0)
        return 7;
    return 0;
}
