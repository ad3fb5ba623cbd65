#include "gs_test.h"

#define PAIRS 13

/* Independent divides back to back, so each one enters X as the one before it leaves. */
.macro DIVIDE_CHAIN operation
    \operation  t6, t0, t1
    \operation  t6, t2, s0
    \operation  t6, s1, a0
    \operation  t6, a1, a2
    \operation  t6, a3, a4
    \operation  t6, a5, a6
    \operation  t6, a7, s2
    \operation  t6, s3, s4
    \operation  t6, s5, s6
    \operation  t6, s7, s8
    \operation  t6, s9, s10
    \operation  t6, s11, t3
    \operation  t6, t4, t5
.endm

    .text
    .global main
main:
    addi    sp, sp, -4
    sw      ra, 0(sp)
    la      ra, operands

    # OPERAND PAIRS
    lw      t0, 0(ra)
    lw      t1, 4(ra)
    lw      t2, 8(ra)
    lw      s0, 12(ra)
    lw      s1, 16(ra)
    lw      a0, 20(ra)
    lw      a1, 24(ra)
    lw      a2, 28(ra)
    lw      a3, 32(ra)
    lw      a4, 36(ra)
    lw      a5, 40(ra)
    lw      a6, 44(ra)
    lw      a7, 48(ra)
    lw      s2, 52(ra)
    lw      s3, 56(ra)
    lw      s4, 60(ra)
    lw      s5, 64(ra)
    lw      s6, 68(ra)
    lw      s7, 72(ra)
    lw      s8, 76(ra)
    lw      s9, 80(ra)
    lw      s10, 84(ra)
    lw      s11, 88(ra)
    lw      t3, 92(ra)
    lw      t4, 96(ra)
    lw      t5, 100(ra)

    # FOUR CHAINS
    DIVIDE_CHAIN div
    DIVIDE_CHAIN divu
    DIVIDE_CHAIN rem
    DIVIDE_CHAIN remu

    lw      ra, 0(sp)
    addi    sp, sp, 4
    li      a0, 0
    ret

    .data
    .balign 4
operands:
    .word   0x00000000, 0x00000000      # zero by zero
    .word   0x12345678, 0x00000000      # divide by zero
    .word   0x80000000, 0xFFFFFFFF      # signed overflow
    .word   0x80000000, 0x00000001
    .word   0xFFFFFFFF, 0x00000001
    .word   0x00000001, 0x7FFFFFFF
    .word   0x7FFFFFFF, 0x7FFFFFFF
    .word   0x00003039, 0x00000007
    .word   0x80000000, 0x00000002
    .word   0x00000003, 0x00000005
    .word   0xFFFFFFFF, 0xFFFFFFFF
    .word   0x7FFFFFFF, 0x80000000
    .word   0x00000000, 0x00000001
