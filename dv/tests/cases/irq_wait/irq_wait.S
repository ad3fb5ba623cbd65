#include "gs_test.h"

/*
 * One interrupt per delay of a sweep, landing while W waits on a full store
 * buffer, on a device store that closes its interval, and on a PMP address
 * write, which is side-effecting and does the same. The model and the events
 * check time every trap entry against the line's rise.
 */

#define SCRATCH   (GS_SCRATCH - GS_AXI_DEV_BASE)
#define IRQ_SET   (GS_IRQ_SET - GS_AXI_DEV_BASE)
#define IRQ_CLEAR (GS_IRQ_CLEAR - GS_AXI_DEV_BASE)
#define LINE      2
#define SWEEP     48

/* Request the line after s2 plus the extra delay, then run the body and wait for the handler. */
.macro SCENARIO name, extra
\name:
    li      s2, 0
1:  addi    t0, s2, \extra
    slli    t0, t0, 8
    ori     t0, t0, LINE
    sw      t0, IRQ_SET(s0)
    BODY_\name
2:  addi    t4, s5, 1
    bne     s4, t4, 2b
    addi    s5, s5, 1
    addi    s2, s2, 1
    li      t0, SWEEP
    bne     s2, t0, 1b
.endm

.macro BODY_store_full
    mv      t1, s1
    .rept   20
    sw      s5, 64(t1)
    addi    t1, t1, 4
    .endr
.endm

.macro BODY_device_store
    .rept   6
    addi    t1, s5, 1
    sw      t1, SCRATCH(s0)
    .endr
.endm

.macro BODY_csr_write
    li      t1, 0x1000
    .rept   6
    addi    t2, t2, 1
    csrw    pmpaddr0, t1
    .endr
.endm

    .text
    .global main
main:
    la      t0, line_handler
    csrw    mtvec, t0
    li      t0, 1 << LINE
    csrw    GS_CSR_MXIE, t0
    li      t0, GS_MIE_MEIE
    csrw    mie, t0
    li      s0, GS_AXI_DEV_BASE
    sw      s0, SCRATCH(s0)
    li      s1, GS_AXI_MEM_BASE + 0x4000
    sw      s1, 0(s1)
    li      s4, 0
    li      s5, 0
    csrsi   mstatus, GS_MSTATUS_MIE

    SCENARIO store_full, 0
    SCENARIO device_store, 0
    SCENARIO csr_write, 0

    csrci   mstatus, GS_MSTATUS_MIE
    li      t0, 3 * SWEEP
    bne     s4, t0, fail
    li      a0, 0
    ret

fail:
    li      a0, 1
    j       gs_fail

    .balign 4
line_handler:
    csrr    t5, mcause
    li      t6, GS_MCAUSE_IRQ | (GS_MCAUSE_LINE0 + LINE)
    bne     t5, t6, bad_cause
    li      t5, LINE
    sw      t5, IRQ_CLEAR(s0)
5:  csrr    t5, GS_CSR_MXIP
    bnez    t5, 5b
    addi    s4, s4, 1
    mret
bad_cause:
    li      a0, 0x700
    j       gs_fail
