#include "gs_test.h"

/*
 * A word store to AXI memory, FENCE, then a load of another AXI memory word.
 * The slave answers writes late, so the load reaches M while the FENCE still
 * waits in W for the write response. Each round puts a few more instructions
 * between the FENCE and the load and reads a word of its own.
 */

#define STORES (GS_AXI_MEM_BASE + 0x1000)
#define LOADS  (GS_AXI_MEM_BASE + 0x1100)

    .set    round, 0

.macro ONE_ROUND spacing
    .set    round, round + 1
    li      t1, 0xC0DE0000 + round
    sw      t1, 4 * round(s0)
    fence
    .rept   \spacing
    addi    t3, t3, 1
    .endr
    lw      t2, 4 * round(s1)
    CHECK(t2, 0x0B0E0000 + round)
.endm

    .text
    .global main
main:
    li      s0, STORES
    li      s1, LOADS

    # LOAD WORDS
    .irp    word, 1, 2, 3, 4, 5, 6, 7, 8
    li      t1, 0x0B0E0000 + \word
    sw      t1, 4 * \word(s1)
    .endr
    fence

    # STORE, FENCE, LOAD
    .irp    spacing, 0, 0, 1, 2, 3, 4, 6, 8
    ONE_ROUND \spacing
    .endr

    # STORED WORDS
    .irp    word, 1, 2, 3, 4, 5, 6, 7, 8
    lw      t2, 4 * \word(s0)
    CHECK(t2, 0xC0DE0000 + \word)
    .endr

    li      a0, 0
    ret
