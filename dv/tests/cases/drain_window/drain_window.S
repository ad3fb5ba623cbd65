#include "gs_test.h"

#define HELD_WORD   (GS_AXI_MEM_BASE + 0x1100)
#define SPIN_COUNT  4000

    .data
    .balign 4
    .global window_word
window_word:
    .word   0x600DF00D

    .text
    .global main
main:
    li      s0, HELD_WORD
    li      t0, 0x0DD51100
    sw      t0, 0(s0)

    # SPIN
    # The store's interval closes after 64 commits of the loop, so the store
    # drains to AXI while the loop runs on.
    li      t1, SPIN_COUNT
1:  addi    t1, t1, -1
    bnez    t1, 1b
    li      a0, 0
    ret
