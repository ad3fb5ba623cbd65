#ifndef GS_TRAP_H
#define GS_TRAP_H

#include "gs_test.h"

/* Offsets in trap_record */
#define TRAP_CAUSE   0
#define TRAP_EPC     4
#define TRAP_TVAL    8
#define TRAP_STATUS  12
#define TRAP_COUNT   16
#define TRAP_SAVE    20
#define TRAP_RESUME  24

/* Arm the handler to resume at label after exactly one trap. Uses t0 and t1. */
#define EXPECT_TRAP(label) la t0, label; la t1, trap_record; sw t0, TRAP_RESUME(t1)

/* Compare the last trap with the expected cause, mepc label and mtval. Uses t0, t1 and t6. */
#define CHECK_TRAP(cause, epc, tval) \
    la t1, trap_record; lw t0, TRAP_CAUSE(t1); CHECK(t0, cause); \
    lw t0, TRAP_EPC(t1); la t1, epc; CHECK_REG(t0, t1); \
    la t1, trap_record; lw t0, TRAP_TVAL(t1); CHECK(t0, tval)

/* The same with mtval at symbol plus offset. Uses t0, t1, t2 and t6. */
#define CHECK_TRAP_AT(cause, epc, symbol, offset) \
    la t1, trap_record; lw t0, TRAP_CAUSE(t1); CHECK(t0, cause); \
    lw t0, TRAP_EPC(t1); la t1, epc; CHECK_REG(t0, t1); \
    la t1, trap_record; lw t0, TRAP_TVAL(t1); la t2, symbol; addi t2, t2, offset; CHECK_REG(t0, t2)

#define CHECK_TRAP_COUNT(count) la t1, trap_record; lw t0, TRAP_COUNT(t1); CHECK(t0, count)

#ifdef __ASSEMBLER__

/*
 * Record mcause, mepc, mtval and mstatus, then resume at the armed label in M mode.
 * A trap with no label armed fails the test with code 0x600 plus the cause.
 */
.macro TRAP_RECORD_HANDLER
    .text
    .global gs_trap_entry
    .balign 4
gs_trap_entry:
    csrw    mscratch, t0
    la      t0, trap_record
    sw      t1, TRAP_SAVE(t0)
    csrr    t1, mcause
    sw      t1, TRAP_CAUSE(t0)
    csrr    t1, mepc
    sw      t1, TRAP_EPC(t0)
    csrr    t1, mtval
    sw      t1, TRAP_TVAL(t0)
    csrr    t1, mstatus
    sw      t1, TRAP_STATUS(t0)
    lw      t1, TRAP_COUNT(t0)
    addi    t1, t1, 1
    sw      t1, TRAP_COUNT(t0)
    lw      t1, TRAP_RESUME(t0)
    bnez    t1, 1f
    csrr    a0, mcause
    andi    a0, a0, 0x3F
    ori     a0, a0, 0x600
    j       gs_fail
1:  csrw    mepc, t1
    sw      zero, TRAP_RESUME(t0)
    li      t1, GS_MSTATUS_MPP
    csrs    mstatus, t1
    lw      t1, TRAP_SAVE(t0)
    csrr    t0, mscratch
    mret

    .data
    .balign 4
    .global trap_record
trap_record:
    .space  28
    .text
.endm

#endif

#endif
