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
    la      tp, operands

    # OPERAND PAIRS
    lw      t0, 0(tp)
    lw      t1, 4(tp)
    lw      t2, 8(tp)
    lw      s0, 12(tp)
    lw      s1, 16(tp)
    lw      a0, 20(tp)
    lw      a1, 24(tp)
    lw      a2, 28(tp)
    lw      a3, 32(tp)
    lw      a4, 36(tp)
    lw      a5, 40(tp)
    lw      a6, 44(tp)
    lw      a7, 48(tp)
    lw      s2, 52(tp)
    lw      s3, 56(tp)
    lw      s4, 60(tp)
    lw      s5, 64(tp)
    lw      s6, 68(tp)
    lw      s7, 72(tp)
    lw      s8, 76(tp)
    lw      s9, 80(tp)
    lw      s10, 84(tp)
    lw      s11, 88(tp)
    lw      t3, 92(tp)
    lw      t4, 96(tp)
    lw      t5, 100(tp)

    # FOUR CHAINS
    DIVIDE_CHAIN div
    DIVIDE_CHAIN divu
    DIVIDE_CHAIN rem
    DIVIDE_CHAIN remu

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
