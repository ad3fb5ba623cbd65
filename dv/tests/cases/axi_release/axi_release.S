#include "gs_test.h"

/*
 * A FENCE starts a fresh interval, a byte store to one AXI memory word follows,
 * and a load of the whole word comes 52 to 71 instructions later. The interval
 * closes at its 64th commit, so the store is released and drained to AXI while
 * the load is somewhere between X and W, one cycle further on in every case.
 */

#define WORD (GS_AXI_MEM_BASE + 0x1034)

    .set    case_number, 0
    .set    memory, 0

.macro ONE_CASE gap
    .set    case_number, case_number + 1
    .set    lane, case_number & 3
    .set    value, (0x5A + case_number * 0x0B) & 0xFF
    .set    memory, (memory & ~(0xFF << (8 * lane))) | (value << (8 * lane))

    li      t1, value
    fence
    sb      t1, lane(s0)
    .rept   \gap
    c.nop
    .endr
    lw      t2, 0(s0)
    li      t6, memory
    beq     t2, t6, 1f
    li      a0, case_number
    j       gs_fail
1:
.endm

    .text
    .global main
main:
    li      s0, WORD

    # LOAD DISTANCE SWEEP
    .irp    gap, 52, 53, 54, 55, 56, 57, 58, 59, 60, 61, 62, 63, 64, 65, 66, 67, 68, 69, 70, 71
    ONE_CASE \gap
    .endr

    fence
    li      a0, 0
    ret
