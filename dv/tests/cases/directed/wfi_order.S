#include "gs_test.h"

/*
 * A store to AXI memory, then WFI, woken by a line requested with a long delay. The events
 * check wants the memory write on the bus, response included, before the line rises.
 */

#define IRQ_SET   (GS_IRQ_SET - GS_AXI_DEV_BASE)
#define IRQ_CLEAR (GS_IRQ_CLEAR - GS_AXI_DEV_BASE)
#define WAKE_LINE 6
#define ROUNDS    12

    .text
    .global main
main:
    la      t0, wake_handler
    csrw    mtvec, t0
    li      t0, 1 << WAKE_LINE
    csrw    GS_CSR_MXIE, t0
    li      t0, GS_MIE_MEIE
    csrw    mie, t0
    li      s0, GS_AXI_DEV_BASE
    li      s1, GS_AXI_MEM_BASE + 0x3000
    li      s2, 0
    li      s3, ROUNDS
    li      s4, 0
    csrsi   mstatus, GS_MSTATUS_MIE

round:
    # Delay 150 plus 25 per round
    li      t0, 25
    mul     t0, t0, s2
    addi    t0, t0, 150
    slli    t0, t0, 8
    ori     t0, t0, WAKE_LINE
    sw      t0, IRQ_SET(s0)

    slli    t1, s2, 2
    add     t1, t1, s1
    li      t2, 0x5A000000
    add     t2, t2, s2
    sw      t2, 0(t1)
    andi    t3, s2, 1
    beqz    t3, 1f
    sb      t2, 0x80(t1)
1:
    # Sleep until the handler has run for this round
2:  addi    t4, s2, 1
    beq     s4, t4, 3f
    wfi
    j       2b
3:
    lw      t3, 0(t1)
    CHECK_REG(t3, t2)
    addi    s2, s2, 1
    bne     s2, s3, round

    csrci   mstatus, GS_MSTATUS_MIE
    li      a0, 0
    ret

    .balign 4
wake_handler:
    csrr    t5, mcause
    li      t6, GS_MCAUSE_IRQ | (GS_MCAUSE_LINE0 + WAKE_LINE)
    bne     t5, t6, bad_cause
    li      t5, WAKE_LINE
    sw      t5, IRQ_CLEAR(s0)
4:  csrr    t5, GS_CSR_MXIP
    bnez    t5, 4b
    addi    s4, s4, 1
    mret
bad_cause:
    li      a0, 0x700
    j       gs_fail
