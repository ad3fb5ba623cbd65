#include "gs_test.h"

#define BEFORE_PMP    100
#define BEFORE_DEVICE 199
#define AFTER_DEVICE  100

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

    # Every instruction of the block reads s8 and writes t0. Only the PMP
    # write and the second device load close an interval before its 64th
    # commit.
    .global block
block:
    .rept   BEFORE_PMP
    add     t0, t0, s8
    .endr
    csrw    pmpaddr3, s8
    .rept   BEFORE_DEVICE
    add     t0, t0, s8
    .endr
    lw      a3, 0x10(s7)
    .rept   AFTER_DEVICE
    add     t0, t0, s8
    .endr

    li      t1, ((BEFORE_PMP + BEFORE_DEVICE + AFTER_DEVICE) * 0x01234567) & 0xFFFFFFFF
    bne     t0, t1, 1f
    li      a0, 0
    ret
1:  li      a0, 1
    ret
