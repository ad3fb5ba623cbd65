#include "gs_test.h"

#define READERS 400

    .text
    .global main
main:
    li      s8, 0x01234567
    li      s7, GS_AXI_DEV_BASE
    li      t0, 0
    fence

    # A device load forms its own interval, so the intervals of the block
    # below start at its first instruction.
    .global device_read
device_read:
    lw      a2, 0x10(s7)

    # Every instruction of the block reads s8 and writes t0, with no store,
    # device access or side-effecting CSR write to close an interval early.
    .global block
block:
    .rept   READERS
    add     t0, t0, s8
    .endr

    li      t1, (READERS * 0x01234567) & 0xFFFFFFFF
    bne     t0, t1, 1f
    li      a0, 0
    ret
1:  li      a0, 1
    ret
