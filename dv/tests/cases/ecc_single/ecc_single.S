#include "gs_test.h"

#define ITERATIONS  1500
#define SLOTS       64

    .text
    .global main
main:
    # CONSTANT OPERANDS
    # s2 to s11 are written once here and read by every iteration below, so a
    # single-bit error in one of them is read, corrected and written back
    # while the loop runs.
    li      s2, 0x13579BDF
    li      s3, 0x2468ACE0
    li      s4, 0x0F1E2D3C
    li      s5, 0x7A6B5C4D
    li      s6, 0x55AA33CC
    li      s7, 0x01234567
    li      s8, 0x89ABCDEF
    li      s9, 0xFEDCBA98
    li      s10, 0x76543210
    li      s11, 0x3C3C5A5A

    li      a1, ITERATIONS
    li      a3, 0
    li      a4, 0
    la      a2, signature

loop:
    # EVERY CONSTANT READ
    add     t0, s2, s3
    xor     t0, t0, s4
    sub     t0, t0, s5
    or      t1, s6, s7
    and     t2, s8, s9
    xor     t1, t1, t2
    add     t1, t1, s10
    xor     t1, t1, s11
    add     t0, t0, t1

    # RUNNING SIGNATURE
    add     a3, a3, t0
    slli    t2, a3, 7
    srli    a3, a3, 25
    or      a3, a3, t2
    xor     a3, a3, a1
    mul     t3, a3, s2
    add     a4, a4, t3

    # ROLLING DTCM SLOT
    andi    t4, a1, SLOTS - 1
    slli    t4, t4, 2
    add     t4, t4, a2
    lw      t5, 0(t4)
    add     t5, t5, a3
    sw      t5, 0(t4)

    addi    a1, a1, -1
    bnez    a1, loop

    # SIGNATURE WORDS
    li      t0, 0
    li      t1, SLOTS
1:  lw      t2, 0(a2)
    add     t0, t0, t2
    addi    a2, a2, 4
    addi    t1, t1, -1
    bnez    t1, 1b
    add     t0, t0, a4
    li      t1, GS_SCRATCH
    sw      t0, 0(t1)
    lw      t2, 0(t1)
    bne     t0, t2, 2f
    li      a0, 0
    ret
2:  li      a0, 1
    ret

    .bss
    .balign 4
signature:
    .space  SLOTS * 4
