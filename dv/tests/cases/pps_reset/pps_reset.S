#include "gs_test.h"

#define PPS_COUNT       0x14
#define PPS_CAPTURE_LO  0x18
#define PPS_CAPTURE_HI  0x1C
#define POLLS           4000

    .text
    .global main
main:
    li      s0, GS_LOCAL_DEV_BASE
    lw      s1, PPS_COUNT(s0)
    lw      s2, PPS_CAPTURE_LO(s0)
    lw      s3, PPS_CAPTURE_HI(s0)

    # WAIT FOR THE NEXT EDGE
    # The values are checked from the port, so the loop only waits for the
    # count to move.
    li      t1, POLLS
1:  lw      t0, PPS_COUNT(s0)
    bne     t0, s1, 2f
    addi    t1, t1, -1
    bnez    t1, 1b
    li      a0, 1
    ret

2:  lw      s2, PPS_CAPTURE_LO(s0)
    lw      s3, PPS_CAPTURE_HI(s0)
    li      a0, 0
    ret
