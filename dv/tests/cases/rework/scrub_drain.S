#include "gs_test.h"

#define CHASE_FIRST 1024                  /* first DTCM word of the chase */
#define CHASE_WORDS 256
#define CHASE_BASE  (GS_DTCM_BASE + 4 * CHASE_FIRST)

#define INIT_CYCLES 16384
#define TB_TIME_LO  0x03000000

# The walk reads word w in the 16-cycle window that starts at timebase value
# INIT_CYCLES + 16 w, because the timebase and the scrubber both count from
# the first cycle with rst_ni high. The timebase is read as a device, so Spike
# follows the same path through the chase. Stores drain about four windows
# after the timebase read, behind the device load that closes their interval.
#define WALK_LEAD   4

# Three sub-word stores over the whole word, its load, and the word expected
# from the ALU into the shadow
.macro VISIT word, value
    sub     t1, \word, s1
    slli    t1, t1, 2
    add     t2, t1, s0
    add     t3, t1, s3
    srli    t4, \value, 8
    srli    t5, \value, 16
    sb      \value, 0(t2)
    sh      t5, 2(t2)
    sb      t4, 1(t2)
    lw      a1, 0(t2)
    lbu     a2, 3(t2)
    andi    a3, \value, 0xFF
    andi    a4, t4, 0xFF
    slli    a4, a4, 8
    or      a3, a3, a4
    slli    a4, t5, 16
    or      a3, a3, a4
    sw      a3, 0(t3)
    bne     a1, a3, mismatch
    srli    a4, a3, 24
    bne     a2, a4, mismatch
.endm

    .text
    .global main
main:
    mv      s11, ra
    li      s0, CHASE_BASE
    li      s1, CHASE_FIRST
    li      s2, CHASE_FIRST + CHASE_WORDS
    la      s3, shadow
    li      s4, 0x6C8E9CF5
    li      s5, INIT_CYCLES
    li      s6, TB_TIME_LO

chase:
    # WORDS THE WALK READS ONCE THESE STORES DRAIN
    lw      t0, 0(s6)
    sub     t0, t0, s5
    srai    t0, t0, 4
    addi    t0, t0, WALK_LEAD
    blt     t0, s1, chase
    andi    t1, s4, 1
    add     t0, t0, t1
    addi    t1, t0, 1
    bge     t1, s2, check
    VISIT   t0, s4
    addi    t0, t0, 1
    srli    s7, s4, 5
    VISIT   t0, s7

    # NEXT VALUE
    slli    t0, s4, 13
    xor     s4, s4, t0
    srli    t0, s4, 17
    xor     s4, s4, t0
    slli    t0, s4, 5
    xor     s4, s4, t0
    j       chase

    # WHOLE CHASE AGAINST THE SHADOW
    # Words that the chase skipped hold zero in both copies.
check:
    li      t0, 0
1:  add     t1, s0, t0
    add     t2, s3, t0
    lw      a1, 0(t1)
    lw      a2, 0(t2)
    bne     a1, a2, mismatch
    addi    t0, t0, 4
    li      t1, 4 * CHASE_WORDS
    bltu    t0, t1, 1b

    mv      ra, s11
    li      a0, 0
    ret

mismatch:
    mv      ra, s11
    li      a0, 0x77
    ret

    .bss
    .balign 4
shadow:
    .space  4 * CHASE_WORDS
