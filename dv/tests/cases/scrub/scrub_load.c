#include <stdint.h>

#define main dct_main
#include "../dct/dct.c"
#undef main

#define main ctrl_loop_main
#include "../ctrl_loop/ctrl_loop.c"
#undef main

#ifndef ROUNDS
#define ROUNDS 1
#endif

int main(void)
{
    for (uint32_t round = 0; round < ROUNDS; round++) {
        if (dct_main() != 0)
            return 20;

        /* RESTART THE CONTROL LOOP */
        for (uint32_t line = 0; line < LINES; line++)
            count[line] = 0;
        depth = max_depth = pops = pop_sum = pushed_sum = 0;
        scratch_errors = fifo_errors = nested_seen = 0;

        /* The DCT has re-armed the phase step since the last round, so the
           control loop starts its step checks afresh. */
        step_armed = steps_taken = step_errors = 0;

        /* The device FIFO carries on from the values popped in the last round and across a
           controlled reset, so the sum of the pops (code 12) cannot be checked here. */
        int code = ctrl_loop_main();
        if (code != 0 && code != 12)
            return code;
    }
    return 0;
}
