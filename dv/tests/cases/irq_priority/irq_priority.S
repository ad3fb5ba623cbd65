#include "gs_test.h"

#define LINES 32

    .text
    .global main
main:
    li      t0, -1
    csrw    GS_CSR_MXIE, t0
    li      t0, GS_MIE_MEIE
    csrw    mie, t0
    li      s0, GS_AXI_DEV_BASE

    # RAISE EVERY LINE WITH INTERRUPTS OFF
    li      s1, 0
    li      s2, LINES
1:  sw      s1, 8(s0)
    addi    s1, s1, 1
    blt     s1, s2, 1b
    lw      t0, 20(s0)
    li      t1, 40
2:  addi    t1, t1, -1
    bnez    t1, 2b
    csrr    t0, GS_CSR_MXIP
    CHECK(t0, 0xFFFFFFFF)

    # TAKE THEM
    # The handler clobbers t0 to t4, so the wait uses saved registers only.
    la      s6, irq_count
    csrsi   mstatus, GS_MSTATUS_MIE
3:  lw      s3, 0(s6)
    blt     s3, s2, 3b
    csrci   mstatus, GS_MSTATUS_MIE
    csrr    t0, GS_CSR_MXIP
    CHECK(t0, 0)

    # LINE 0 FIRST, LINE 31 LAST
    la      s5, irq_log
    li      s1, 0
4:  lw      t0, 0(s5)
    li      t1, GS_MCAUSE_IRQ | GS_MCAUSE_LINE0
    add     t1, t1, s1
    CHECK_REG(t0, t1)
    addi    s5, s5, 4
    addi    s1, s1, 1
    blt     s1, s2, 4b
    lw      t0, 0(s6)
    CHECK(t0, LINES)

    li      a0, 0
    ret

    # HANDLER
    # Each entry logs mcause and drops its line. The device read and the nops
    # let the line fall before mret, so the same line is not taken twice.
    .balign 4
    .global gs_trap_entry
gs_trap_entry:
    csrr    t0, mcause
    la      t1, irq_log
    la      t2, irq_count
    lw      t3, 0(t2)
    slli    t4, t3, 2
    add     t4, t4, t1
    sw      t0, 0(t4)
    addi    t3, t3, 1
    sw      t3, 0(t2)
    bgez    t0, 5f
    andi    t0, t0, 0x3F
    addi    t0, t0, -GS_MCAUSE_LINE0
    li      t1, GS_IRQ_CLEAR
    sw      t0, 0(t1)
    lw      t0, 20(s0)
    nop
    nop
    nop
    mret
5:  j       gs_fail

    .bss
    .balign 4
irq_count:
    .space  4
irq_log:
    .space  4 * (LINES + 4)
