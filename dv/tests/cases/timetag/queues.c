/* Time-tag queues: one entry per channel, full queue and overflow, late entries, back-to-back times, flags. */
#include "gs_test.h"
#include "gs_tt.h"

#define LEAD 3000      /* cycles from a push to its time, well past the push latency */
#define POLLS 100000u

static int wait_all_empty(void)
{
    for (uint32_t channel = 0; channel < GS_TT_CHANNELS; channel++)
        if (!tt_wait_empty(channel, POLLS))
            return 0;
    return 1;
}

int main(void)
{
    uint64_t start;

    /* RESET VALUES */
    if (tt_flags() != 0 || tt_levels() != 0 || TB(GS_TB_TT_FILL) != 0)
        return 1;

    /* ONE ENTRY PER CHANNEL */
    start = tb_now() + LEAD;
    for (uint32_t channel = 0; channel < GS_TT_CHANNELS; channel++)
        tt_push(channel, start + 7 * channel, 1);
    for (uint32_t channel = 0; channel < GS_TT_CHANNELS; channel++)
        if (tt_fill(channel) != 1)
            return 2;
    if (!wait_all_empty())
        return 3;
    if (tt_levels() != 0xFF || tt_flags() != 0)
        return 4;

    /* FULL QUEUE AND OVERFLOW */
    start = tb_now() + LEAD;
    for (uint32_t i = 0; i < GS_TT_DEPTH; i++)
        tt_push(2, start + 10 * i, i & 1);
    if (tt_fill(2) != GS_TT_DEPTH)
        return 5;
    tt_push(2, start + 100, 0);
    if (tt_flags() != GS_TT_OVERFLOW(2) || tt_fill(2) != GS_TT_DEPTH)
        return 6;
    tt_clear_flags(GS_TT_OVERFLOW(2));
    if (tt_flags() != 0)
        return 7;
    if (!tt_wait_empty(2, POLLS) || !(tt_levels() & (1u << 2)))
        return 8;

    /* TT_TIME IS KEPT AFTER A PUSH */
    if (TB(GS_TB_TT_TIME_LO) != (uint32_t)(start + 100) || TB(GS_TB_TT_TIME_HI) != (uint32_t)((start + 100) >> 32))
        return 9;

    /* ENTRIES ALREADY PAST */
    start = tb_now();
    tt_push(3, start - 50, 0);
    tt_push(6, 0, 0);
    if (!tt_wait_empty(3, POLLS) || !tt_wait_empty(6, POLLS))
        return 10;
    if ((tt_levels() & (1u << 3 | 1u << 6)) != 0 || tt_flags() != (GS_TT_LATE(3) | GS_TT_LATE(6)))
        return 11;
    tt_clear_flags(0xFFFF);
    if (tt_flags() != 0)
        return 12;

    /* T, T+1, T+2 AND T+3 BACK TO BACK */
    start = tb_now() + LEAD;
    tt_push(4, start, 0);
    tt_push(4, start + 1, 1);
    tt_push(4, start + 2, 0);
    tt_push(4, start + 3, 1);
    if (!tt_wait_empty(4, POLLS) || !(tt_levels() & (1u << 4)) || tt_flags() != 0)
        return 13;

    /* ONE TIME ON EVERY CHANNEL */
    start = tb_now() + LEAD;
    for (uint32_t channel = 0; channel < GS_TT_CHANNELS; channel++)
        tt_push(channel, start, 0);
    if (!wait_all_empty() || tt_levels() != 0 || tt_flags() != 0)
        return 14;

    /* AN EARLIER TIME BEHIND A LATER ONE WAITS FOR IT, THEN FIRES LATE */
    start = tb_now() + LEAD;
    tt_push(5, start + 40, 1);
    tt_push(5, start, 0);
    if (!tt_wait_empty(5, POLLS) || (tt_levels() & (1u << 5)) != 0 || tt_flags() != GS_TT_LATE(5))
        return 15;
    tt_clear_flags(GS_TT_LATE(5));

    /* OVERFLOW ON EVERY CHANNEL, FLAGS CLEARED ONE BY ONE */
    start = tb_now() + LEAD;
    for (uint32_t channel = 0; channel < GS_TT_CHANNELS; channel++)
        for (uint32_t i = 0; i <= GS_TT_DEPTH; i++)
            tt_push(channel, start + i, (i + channel) & 1);
    if (tt_flags() != 0xFF00u)
        return 16;
    for (uint32_t channel = 0; channel < GS_TT_CHANNELS; channel++) {
        tt_clear_flags(GS_TT_OVERFLOW(channel));
        if (tt_flags() != (0xFF00u & ~((2u << (8 + channel)) - (1u << 8))))
            return 17;
    }
    if (!wait_all_empty() || tt_levels() != 0x55 || tt_flags() != 0)
        return 18;

    /* TT_PUSH READS ZERO */
    if (TB(GS_TB_TT_PUSH(0)) != 0 || TB(GS_TB_TT_PUSH(7)) != 0)
        return 19;
    return 0;
}
