#include "gs_test.h"

#define SCRATCH   (GS_SCRATCH - GS_AXI_DEV_BASE)
#define FIFO      (GS_FIFO - GS_AXI_DEV_BASE)
#define COUNT     (GS_ACCESS_COUNT - GS_AXI_DEV_BASE)
#define IRQ_SET   (GS_IRQ_SET - GS_AXI_DEV_BASE)
#define IRQ_CLEAR (GS_IRQ_CLEAR - GS_AXI_DEV_BASE)
#define LINE      5
#define ROUNDS    4

/* A store and a FIFO read per round, then IRQ_SET, COUNT, IRQ_CLEAR and COUNT */
#define DEVICE_ACCESSES (2 * ROUNDS + 4)

    .data
    .balign 4
table:
    .word   3, 5, 7, 11, 13, 17, 19, 23
sums:
    .space  4 * ROUNDS

    .text
    .global main
main:
    li      s0, GS_AXI_DEV_BASE
    la      t1, table
    li      t3, GS_AXI_MEM_BASE + 0x100
    li      t0, GS_MIE_MEIE
    csrw    mie, t0
    li      t0, 1 << LINE
    csrw    GS_CSR_MXIE, t0
    li      t2, ROUNDS
    li      s2, 0
    li      a4, 0
    li      a3, 0
    li      a2, 0
    lw      s1, COUNT(s0)

    # HOLD WINDOW
    # Every 32-bit instruction below starts at an address with bit 1 set.
    .balign 4
    .global hold_begin
hold_begin:
    c.li    a1, 0
loop:
    lw      t0, 0(t1)
    c.addi  a3, 1
    c.addi  t1, 4
    mul     t4, t0, a3
    c.add   a4, t4
    c.mv    a0, a4
    sw      t4, 28(t1)
    c.nop
    c.nop
    sw      t4, SCRATCH(s0)
    c.add   a1, t0
    c.nop
    lw      t5, FIFO(s0)
    c.add   a2, t5
    c.addi  t2, -1
    bne     t2, zero, loop
    c.nop
    c.nop
    sw      a4, 0(t3)
    c.nop
    c.nop
    divu    s3, a4, a3
    c.mv    a6, s3
    c.nop
    lw      t4, 0(t3)

    # INTERRUPT
    # The line is pending and enabled before the wfi, so the wfi falls through,
    # and the trap is taken right after mstatus.MIE is set.
    li      t0, LINE
    c.nop
    sw      t0, IRQ_SET(s0)
    lw      t0, COUNT(s0)
    wfi
    c.li    a7, 0
    c.nop
    csrsi   mstatus, GS_MSTATUS_MIE
    c.addi  a7, 1
    c.nop
    csrci   mstatus, GS_MSTATUS_MIE
    .global hold_end
hold_end:
    lw      t0, COUNT(s0)

    # RESULTS
    CHECK(a4, 3 * 1 + 5 * 2 + 7 * 3 + 11 * 4)
    CHECK(a0, 3 * 1 + 5 * 2 + 7 * 3 + 11 * 4)
    CHECK(a1, 3 + 5 + 7 + 11)
    CHECK(s3, (3 * 1 + 5 * 2 + 7 * 3 + 11 * 4) / 4)
    CHECK_REG(a6, s3)
    CHECK_REG(t4, a4)
    CHECK(a2, 4 * GS_FIFO_FIRST + 6 * GS_FIFO_STEP)
    CHECK(a7, 1)
    CHECK(s2, 1)
    la      t1, sums
    lw      t2, 0(t1)
    CHECK(t2, 3)
    lw      t2, 4(t1)
    CHECK(t2, 10)
    lw      t2, 8(t1)
    CHECK(t2, 21)
    lw      t2, 12(t1)
    CHECK(t2, 44)
    lw      t2, SCRATCH(s0)
    CHECK(t2, 44)
    addi    t1, s1, DEVICE_ACCESSES + 1
    CHECK_REG(t0, t1)
    li      a0, 0
    ret

    # LINE HANDLER
    .global gs_trap_entry
    .balign 4
gs_trap_entry:
    csrr    t0, mcause
    CHECK(t0, GS_MCAUSE_IRQ | (GS_MCAUSE_LINE0 + LINE))
    li      t0, LINE
    sw      t0, IRQ_CLEAR(s0)
    lw      t0, COUNT(s0)
    li      s2, 1
    mret
