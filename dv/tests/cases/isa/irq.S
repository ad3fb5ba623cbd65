#include "gs_test.h"

#define WAIT_COUNT(n) 1: la t0, irq_count; lw t0, 0(t0); li t1, n; blt t0, t1, 1b
#define LOGGED(index, cause) la t0, irq_log; lw t0, 4 * (index)(t0); CHECK(t0, cause)
#define COUNT_IS(n) la t0, irq_count; lw t0, 0(t0); CHECK(t0, n)
#define MEIP_IS(bit) csrr t0, mip; li t1, GS_MIE_MEIE; and t0, t0, t1; CHECK(t0, bit)

    .text
    .global main
main:
    la      t0, vector_table
    ori     t0, t0, 1
    csrw    mtvec, t0
    li      t0, 0x1F
    csrw    GS_CSR_MXIE, t0
    li      t0, GS_MIE_MEIE
    csrw    mie, t0
    li      s0, GS_AXI_DEV_BASE

    # SINGLE LINE
    csrsi   mstatus, GS_MSTATUS_MIE
    li      t0, 3
    sw      t0, 8(s0)
    WAIT_COUNT(1)
    LOGGED(0, GS_MCAUSE_IRQ | 19)
    la      t0, irq_epc
    lw      t0, 0(t0)
    la      t1, main
    bltu    t0, t1, 2f
    la      t1, main_end
    bltu    t0, t1, 3f
2:  FAIL_HERE
3:

    # PRIORITY OF LINES RAISED TOGETHER
    csrci   mstatus, GS_MSTATUS_MIE
    li      t0, 2
    sw      t0, 8(s0)
    li      t0, 4
    sw      t0, 8(s0)
    li      t0, 1
    sw      t0, 8(s0)
    lw      t0, 20(s0)
    li      t1, 40
4:  addi    t1, t1, -1
    bnez    t1, 4b
    csrr    t0, GS_CSR_MXIP
    CHECK(t0, 0x16)
    MEIP_IS(GS_MIE_MEIE)
    csrsi   mstatus, GS_MSTATUS_MIE
    WAIT_COUNT(4)
    LOGGED(1, GS_MCAUSE_IRQ | 17)
    LOGGED(2, GS_MCAUSE_IRQ | 18)
    LOGGED(3, GS_MCAUSE_IRQ | 20)

    # LINE NOT ENABLED IN MXIE
    li      t0, 9
    sw      t0, 8(s0)
    lw      t0, 20(s0)
    li      t1, 40
5:  addi    t1, t1, -1
    bnez    t1, 5b
    csrr    t0, GS_CSR_MXIP
    CHECK(t0, 0x200)
    COUNT_IS(4)
    li      t0, 9
    sw      t0, 12(s0)
    lw      t0, 20(s0)
    nop
    nop
    csrr    t0, GS_CSR_MXIP
    CHECK(t0, 0)

    # GATED BY MIE.MEIE
    csrw    mie, zero
    li      t0, 0
    sw      t0, 8(s0)
    lw      t0, 20(s0)
    li      t1, 40
6:  addi    t1, t1, -1
    bnez    t1, 6b
    COUNT_IS(4)
    li      t0, GS_MIE_MEIE
    csrs    mie, t0
    WAIT_COUNT(5)
    LOGGED(4, GS_MCAUSE_IRQ | 16)

    # WAKE FROM WFI WITH INTERRUPTS DISABLED
    csrci   mstatus, GS_MSTATUS_MIE
    li      t0, 2 | (30 << 8)
    sw      t0, 8(s0)
    wfi
    csrr    t0, GS_CSR_MXIP
    CHECK(t0, 0x4)
    csrsi   mstatus, GS_MSTATUS_MIE
    WAIT_COUNT(6)
    LOGGED(5, GS_MCAUSE_IRQ | 18)

    # BUS ERROR INTERRUPT
    csrsi   GS_CSR_MBUSERR, 1
    li      t2, GS_AXI_DEV_SLVERR
    sw      zero, 0(t2)
    WAIT_COUNT(7)
    LOGGED(6, GS_MCAUSE_IRQ | GS_MCAUSE_BUSERR)
    csrr    t0, GS_CSR_MBUSERRADDR
    CHECK(t0, GS_AXI_DEV_SLVERR)
    csrr    t0, GS_CSR_MBUSERR
    CHECK(t0, 1)

    # BUS ERROR WITH MIE.MEIE CLEAR
    csrw    mie, zero
    li      t2, GS_AXI_DEV_SLVERR + 8
    sw      zero, 0(t2)
    WAIT_COUNT(8)
    LOGGED(7, GS_MCAUSE_IRQ | GS_MCAUSE_BUSERR)
    csrr    t0, GS_CSR_MBUSERRADDR
    CHECK(t0, GS_AXI_DEV_SLVERR + 8)
    csrr    t0, GS_CSR_MBUSERR
    CHECK(t0, 1)

    # PENDING BUS ERROR LEFT OUT OF MIP.MEIP
    # The device read waits for the error response of the store, and the add
    # waits for the read, so the error is pending before the CSR reads.
    csrci   mstatus, GS_MSTATUS_MIE
    li      t0, GS_MIE_MEIE
    csrw    mie, t0
    li      t2, GS_AXI_DEV_SLVERR + 12
    sw      zero, 0(t2)
    lw      t0, 20(s0)
    addi    t0, t0, 1
    csrr    t0, GS_CSR_MBUSERR
    CHECK(t0, 3)
    MEIP_IS(0)
    COUNT_IS(8)
    csrsi   mstatus, GS_MSTATUS_MIE
    WAIT_COUNT(9)
    LOGGED(8, GS_MCAUSE_IRQ | GS_MCAUSE_BUSERR)
    csrr    t0, GS_CSR_MBUSERRADDR
    CHECK(t0, GS_AXI_DEV_SLVERR + 12)

    # BUS ERROR NOT ENABLED IN MBUSERR
    csrwi   GS_CSR_MBUSERR, 0
    li      t2, GS_AXI_DEV_SLVERR + 16
    sw      zero, 0(t2)
    lw      t0, 20(s0)
    addi    t0, t0, 1
    li      t1, 40
7:  addi    t1, t1, -1
    bnez    t1, 7b
    COUNT_IS(9)
    csrr    t0, GS_CSR_MBUSERR
    CHECK(t0, 2)
    csrr    t0, GS_CSR_MBUSERRADDR
    CHECK(t0, GS_AXI_DEV_SLVERR + 16)
    MEIP_IS(0)
    csrwi   GS_CSR_MBUSERR, 2
    csrr    t0, GS_CSR_MBUSERR
    CHECK(t0, 0)

    # SECOND BUS ERROR WHILE ONE IS PENDING
    li      t2, GS_AXI_DEV_SLVERR + 20
    sw      zero, 0(t2)
    sw      zero, 4(t2)
    lw      t0, 20(s0)
    addi    t0, t0, 1
    csrr    t0, GS_CSR_MBUSERR
    CHECK(t0, 2)
    csrr    t0, GS_CSR_MBUSERRADDR
    CHECK(t0, GS_AXI_DEV_SLVERR + 20)

    # SET AND CLEAR OF MBUSERR WITH THE PENDING BIT SET
    # Only bit 1 of a csrrw or csrrs source clears the pending bit. The enable
    # is set here with interrupts off, so the pending error does not trap.
    csrci   mstatus, GS_MSTATUS_MIE
    li      t1, 1
    csrrs   a3, GS_CSR_MBUSERR, t1
    CHECK(a3, 2)
    csrrc   a3, GS_CSR_MBUSERR, t1
    CHECK(a3, 3)
    li      t1, 2
    csrrc   a3, GS_CSR_MBUSERR, t1
    CHECK(a3, 2)
    csrrwi  a3, GS_CSR_MBUSERR, 0
    CHECK(a3, 2)
    csrrsi  a3, GS_CSR_MBUSERR, 2
    CHECK(a3, 2)
    csrr    a3, GS_CSR_MBUSERR
    CHECK(a3, 0)
    csrr    t0, GS_CSR_MBUSERRADDR
    CHECK(t0, GS_AXI_DEV_SLVERR + 20)
    COUNT_IS(9)
    csrsi   mstatus, GS_MSTATUS_MIE

    # DIRECT MODE
    la      t0, direct_handler
    csrw    mtvec, t0
    li      t0, 1
    sw      t0, 8(s0)
    WAIT_COUNT(10)
    LOGGED(9, GS_MCAUSE_IRQ | 17)
    la      t0, direct_count
    lw      t0, 0(t0)
    CHECK(t0, 1)

    csrci   mstatus, GS_MSTATUS_MIE
    li      a0, 0
    ret
main_end:

    # VECTOR TABLE
    .balign 256
vector_table:
    .option push
    .option norvc
    .rept   16
    j       unexpected
    .endr
    .rept   5
    j       irq_common
    .endr
    .rept   27
    j       unexpected
    .endr
    j       irq_common
    .option pop

unexpected:
    csrr    a0, mcause
    andi    a0, a0, 0x3F
    ori     a0, a0, 0x700
    j       gs_fail

direct_handler:
    addi    sp, sp, -16
    sw      t0, 0(sp)
    sw      t1, 4(sp)
    la      t0, direct_count
    lw      t1, 0(t0)
    addi    t1, t1, 1
    sw      t1, 0(t0)
    lw      t0, 0(sp)
    lw      t1, 4(sp)
    addi    sp, sp, 16

    # Log the cause, clear its source, and read a device so that the clear has reached the line before mret.
irq_common:
    addi    sp, sp, -16
    sw      t0, 0(sp)
    sw      t1, 4(sp)
    sw      t2, 8(sp)
    la      t0, irq_count
    lw      t1, 0(t0)
    slli    t2, t1, 2
    addi    t1, t1, 1
    sw      t1, 0(t0)
    la      t0, irq_log
    add     t0, t0, t2
    csrr    t1, mcause
    sw      t1, 0(t0)
    csrr    t2, mepc
    la      t0, irq_epc
    sw      t2, 0(t0)
    andi    t1, t1, 0x3F
    li      t2, GS_MCAUSE_BUSERR
    bne     t1, t2, 1f
    csrsi   GS_CSR_MBUSERR, 2
    j       2f
1:  addi    t1, t1, -GS_MCAUSE_LINE0
    li      t0, GS_IRQ_CLEAR
    sw      t1, 0(t0)
    lw      t1, 8(t0)
2:  lw      t0, 0(sp)
    lw      t1, 4(sp)
    lw      t2, 8(sp)
    addi    sp, sp, 16
    mret

    .data
    .balign 4
irq_count:
    .word   0
direct_count:
    .word   0
irq_epc:
    .word   0
irq_log:
    .space  64
