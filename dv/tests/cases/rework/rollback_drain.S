#include "gs_test.h"

#define ITERATIONS  24

# Every iteration loads its own word of the poison table at poison_load, so an
# upset run can make any one of these loads roll back while the sub-word
# stores of the iterations before it drain.
    .text
    .global main
main:
    mv      s11, ra
    la      s0, buffer
    la      s1, poison
    li      s2, ITERATIONS
    li      s3, 0
    li      s4, 0x3C5A96E1

loop:
    # SUB-WORD STORES TO FOUR NEIGHBOURING WORDS
    sb      s4, 0(s0)
    srli    t0, s4, 8
    sh      t0, 6(s0)
    sb      s2, 9(s0)
    sw      s4, 12(s0)
    sb      t0, 3(s0)
    sh      s2, 10(s0)

    # LOAD THAT CAN ROLL BACK
poison_load:
    lw      t1, 0(s1)
    add     s3, s3, t1

    # MERGED WORDS READ BACK
    lw      t2, 0(s0)
    lhu     t3, 6(s0)
    lw      t4, 8(s0)
    add     s3, s3, t2
    xor     s3, s3, t3
    add     s3, s3, t4
    sb      s3, 13(s0)
    lw      t5, 12(s0)
    add     s3, s3, t5

    slli    t0, s4, 7
    srli    s4, s4, 25
    or      s4, s4, t0
    addi    s4, s4, 0x123
    addi    s1, s1, 4
    addi    s2, s2, -1

    # The nop sets the loop length so that the rollbacks of the sweep meet
    # the read, merge and write cycles of the drains
    nop
    bnez    s2, loop

    # SIGNATURE
    li      t0, GS_SCRATCH
    sw      s3, 0(t0)
    fence
    mv      ra, s11
    li      a0, 0
    ret

    .data
    .balign 16
buffer:
    .word   0x01010101, 0x02020202, 0x03030303, 0x04040404
poison:
    .rept   ITERATIONS
    .word   0x01000193 * (. - poison) + 0x55
    .endr
