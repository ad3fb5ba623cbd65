#ifndef GS_IRQ_SWEEP_H
#define GS_IRQ_SWEEP_H

/* s0 device base, s1 an AXI memory word, s4 handler entries, s5 rounds */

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

.macro SWEEP_START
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
.endm

/* Every round of the given number of scenarios took exactly one interrupt */
.macro SWEEP_END scenarios
    csrci   mstatus, GS_MSTATUS_MIE
    li      t0, \scenarios * SWEEP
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
.endm

#endif
