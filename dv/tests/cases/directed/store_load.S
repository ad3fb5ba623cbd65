#include "gs_test.h"

/*
 * Each case writes a background word, stores a value of one size at one offset, waits 0 to 3
 * instructions and loads one size at one offset of the same word. The expected value is
 * computed by the assembler from the same constants.
 */

    .set    case_number, 0

.macro ONE_CASE base, store, store_size, store_offset, load, load_size, load_signed, load_offset, gap
    .set    case_number, case_number + 1
    .set    background, (0x5A3C9687 ^ (case_number * 0x01030507)) & 0xFFFFFFFF
    .set    value, (0x8BC1E0F1 + case_number * 0x00010203) & 0xFFFFFFFF
    .set    store_mask, (((1 << (8 * \store_size)) - 1) << (8 * \store_offset)) & 0xFFFFFFFF
    .set    merged, (background & ~store_mask) | ((value << (8 * \store_offset)) & store_mask)
    .set    load_mask, (1 << (8 * \load_size)) - 1
    .set    raw, (merged >> (8 * \load_offset)) & load_mask
    .set    sign, (raw >> (8 * \load_size - 1)) & 1 & \load_signed
    .set    expected, (raw | (sign * (0xFFFFFFFF ^ load_mask))) & 0xFFFFFFFF

    li      t0, background
    li      t1, value
    sw      t0, 0(\base)
    \store  t1, \store_offset(\base)
    .rept   \gap
    addi    t3, t3, 1
    .endr
    \load   t2, \load_offset(\base)
    li      t6, expected
    beq     t2, t6, 1f
    li      a0, case_number
    j       gs_fail
1:
.endm

.macro LOADS base, store, store_size, store_offset, gap
    .irp    offset, 0, 1, 2, 3
    ONE_CASE \base, \store, \store_size, \store_offset, lb, 1, 1, \offset, \gap
    ONE_CASE \base, \store, \store_size, \store_offset, lbu, 1, 0, \offset, \gap
    .endr
    .irp    offset, 0, 2
    ONE_CASE \base, \store, \store_size, \store_offset, lh, 2, 1, \offset, \gap
    ONE_CASE \base, \store, \store_size, \store_offset, lhu, 2, 0, \offset, \gap
    .endr
    ONE_CASE \base, \store, \store_size, \store_offset, lw, 4, 0, 0, \gap
.endm

.macro STORES base, gap
    .irp    offset, 0, 1, 2, 3
    LOADS   \base, sb, 1, \offset, \gap
    .endr
    .irp    offset, 0, 2
    LOADS   \base, sh, 2, \offset, \gap
    .endr
    LOADS   \base, sw, 4, 0, \gap
.endm

    .text
    .global main
main:
    addi    sp, sp, -16
    sw      ra, 12(sp)

    # DTCM
    la      s0, dtcm_word
    .irp    gap, 0, 1, 2, 3
    STORES  s0, \gap
    .endr

    # AXI MEMORY
    li      s0, GS_AXI_MEM_BASE + 0x200
    .irp    gap, 0, 1, 2, 3
    STORES  s0, \gap
    .endr

    lw      ra, 12(sp)
    addi    sp, sp, 16
    li      a0, 0
    ret

    .data
    .balign 4
dtcm_word:
    .word   0
