#include "gs_test.h"

#define SCRATCH   (GS_SCRATCH - GS_AXI_DEV_BASE)
#define FIFO      (GS_FIFO - GS_AXI_DEV_BASE)
#define WORD      (GS_DTCM_BASE + 0x40)

/* The device store of the marker closes the interval before it, and the
 * DTCM store opens the next one, which stays below 64 commits until the
 * report. */
.macro ROUND round
    li      t0, \round
    li      t1, 0x1000 + \round
    .global marker_\round
marker_\round:
    sw      t0, SCRATCH(s0)
    .global store_\round
store_\round:
    sw      t1, 0(s1)
    .rept   55
    addi    t2, t2, 1
    .endr
    .global load_\round
load_\round:
    lw      t3, 0(s1)
    .global report_\round
report_\round:
    sw      t3, FIFO(s0)
.endm

    .text
    .global main
main:
    li      s0, GS_AXI_DEV_BASE
    li      s1, WORD
    li      t2, 0
    ROUND   0
    ROUND   1
    ROUND   2
    ROUND   3
    ROUND   4
    ROUND   5
    ROUND   6
    ROUND   7
    li      a0, 0
    ret
