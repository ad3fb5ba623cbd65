#include "gs_test.h"

/* mcycle values differ from Spike's, so they are only compared by branches. */
#define CHECK_RANGE(reg, low, high) \
    li t6, low; bltu reg, t6, 2f; li t6, high; bltu reg, t6, 1f; 2: li a0, __LINE__; j gs_fail; 1:

    .text
    .global main
main:
    # LOW BITS CLEARED, THEN TWO HIGH WRITES
    # Nothing has read mcycle yet, so the clear leaves only its five bits
    # known, and both high writes come before the first read of the low half.
    csrci   mcycle, 0x1F
    li      t0, 0x55
    csrw    mcycleh, t0
    li      t0, 0x56
    csrw    mcycleh, t0
    csrr    a1, mcycle
    andi    a1, a1, 0x1F
    CHECK_RANGE(a1, 1, 0x10)

    # HIGH BITS SET, CARRY, THEN A LOW WRITE
    # The low half is known from here on, but the high half is not read until
    # a carry and a low write have passed. The carry clears bit 0, which the
    # set made known.
    li      t1, 0xFFFFFFE0
    csrw    mcycle, t1
    li      t0, 0x00100001
    csrs    mcycleh, t0
    .rept   48
    nop
    .endr
    li      t1, 0x200
    csrw    mcycle, t1
    csrr    a2, mcycleh
    CHECK(a2, 0x00100058)
    csrr    a1, mcycle
    CHECK_RANGE(a1, 0x200, 0x240)

    li      a0, 0
    ret
