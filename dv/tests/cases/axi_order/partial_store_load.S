#include "gs_test.h"

/*
 * Each case stores part of an AXI memory word and loads the whole word 0 to 3
 * instructions later, so the load is not fully covered by forwarding. Some
 * cases first drain a background word with a fence, so the read data is
 * checked as well. In the released cases a device read between the store
 * and the load closes the interval, so the store is on the bus when the load
 * comes.
 */

    .set    case_number, 0

.macro ONE_CASE base, store, store_size, store_offset, gap, drained, released
    .set    case_number, case_number + 1
    .set    background, (0x3C5A9687 ^ (case_number * 0x01030507)) & 0xFFFFFFFF
    .set    value, (0xE1F08BC1 + case_number * 0x00010203) & 0xFFFFFFFF
    .set    store_mask, (((1 << (8 * \store_size)) - 1) << (8 * \store_offset)) & 0xFFFFFFFF
    .set    old, background * \drained
    .set    expected, ((old & ~store_mask) | ((value << (8 * \store_offset)) & store_mask)) & 0xFFFFFFFF

    addi    \base, \base, 4
    .if     \drained
    li      t0, background
    sw      t0, 0(\base)
    fence
    .endif
    li      t1, value
    \store  t1, \store_offset(\base)
    .if     \released
    lw      t5, 0(s1)
    .endif
    .rept   \gap
    addi    t3, t3, 1
    .endr
    lw      t2, 0(\base)
    li      t6, expected
    beq     t2, t6, 1f
    li      a0, case_number
    j       gs_fail
1:
.endm

.macro GAPS base, drained, released
    .irp    gap, 0, 1, 2, 3
    .irp    offset, 0, 1, 2, 3
    ONE_CASE \base, sb, 1, \offset, \gap, \drained, \released
    .endr
    .irp    offset, 0, 2
    ONE_CASE \base, sh, 2, \offset, \gap, \drained, \released
    .endr
    .endr
.endm

    .text
    .global main
main:
    addi    sp, sp, -16
    sw      ra, 12(sp)

    li      s1, GS_SCRATCH

    # FRESH WORDS, ZERO BACKGROUND
    li      s0, GS_AXI_MEM_BASE + 0x400
    GAPS    s0, 0, 0

    # DRAINED BACKGROUND
    li      s0, GS_AXI_MEM_BASE + 0x800
    GAPS    s0, 1, 0

    # RELEASED BY A DEVICE READ
    li      s0, GS_AXI_MEM_BASE + 0x1000
    GAPS    s0, 0, 1
    li      s0, GS_AXI_MEM_BASE + 0x1400
    GAPS    s0, 1, 1

    # STORE BURST, THEN A LOAD OF THE OLDEST WORD
    li      s0, GS_AXI_MEM_BASE + 0xC00
    li      t1, 0x00A5
    .irp    word, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11
    sb      t1, 4 * \word(s0)
    .endr
    lw      t2, 0(s0)
    CHECK(t2, 0x000000A5)
    lw      t2, 44(s0)
    CHECK(t2, 0x000000A5)

    lw      ra, 12(sp)
    addi    sp, sp, 16
    li      a0, 0
    ret
