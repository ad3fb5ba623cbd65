#include "gs_trap.h"

    TRAP_RECORD_HANDLER

    .text
    .global main
main:
    # READ, WRITE, SET AND CLEAR
    li      a1, 0xA5A5F00F
    csrrw   a3, mscratch, a1
    csrrw   a3, mscratch, zero
    CHECK(a3, 0xA5A5F00F)
    csrrs   a3, mscratch, a1
    CHECK(a3, 0)
    li      a2, 0x0000FFFF
    csrrc   a3, mscratch, a2
    CHECK(a3, 0xA5A5F00F)
    csrr    a3, mscratch
    CHECK(a3, 0xA5A50000)
    csrrwi  a3, mscratch, 0x15
    csrrsi  a3, mscratch, 0x0A
    CHECK(a3, 0x15)
    csrrci  a3, mscratch, 0x01
    CHECK(a3, 0x1F)
    csrr    a3, mscratch
    CHECK(a3, 0x1E)

    # READ AFTER WRITE WITHOUT A GAP
    csrw    mscratch, a1
    csrr    a3, mscratch
    addi    a3, a3, 1
    CHECK(a3, 0xA5A5F010)

    # IDENTIFICATION
    csrr    a3, misa
    CHECK(a3, 0x40101104)
    csrr    a3, mvendorid
    CHECK(a3, 0)
    csrr    a3, mhartid
    CHECK(a3, 0)

    # WARL FIELDS
    li      a1, -1
    csrw    mepc, a1
    csrr    a3, mepc
    CHECK(a3, 0xFFFFFFFE)
    la      a1, aligned_vector
    ori     a2, a1, 2
    csrw    mtvec, a2
    csrr    a3, mtvec
    CHECK_REG(a3, a1)
    ori     a2, a1, 1
    csrw    mtvec, a2
    csrr    a3, mtvec
    CHECK_REG(a3, a2)
    la      a1, gs_trap_entry
    csrw    mtvec, a1
    li      a1, 0x1000
    csrw    mstatus, a1
    csrr    a3, mstatus
    li      t0, GS_MSTATUS_MPP
    and     a3, a3, t0
    CHECK(a3, 0)
    csrw    mstatus, t0
    csrr    a3, mstatus
    and     a3, a3, t0
    CHECK(a3, GS_MSTATUS_MPP)
    li      a1, -1
    csrw    mie, a1
    csrr    a3, mie
    CHECK(a3, GS_MIE_MEIE | GS_MIE_MTIE)
    csrw    mie, zero
    csrw    mcause, a1
    csrr    a3, mcause
    CHECK(a3, 0xFFFFFFFF)
    csrw    mtval, a1
    csrr    a3, mtval
    CHECK(a3, 0xFFFFFFFF)

    # CUSTOM INTERRUPT CSRS
    li      a1, 0x80000001
    csrw    GS_CSR_MXIE, a1
    csrr    a3, GS_CSR_MXIE
    CHECK(a3, 0x80000001)
    csrw    GS_CSR_MXIE, zero
    csrr    a3, GS_CSR_MXIP
    CHECK(a3, 0)
    csrwi   GS_CSR_MBUSERR, 1
    csrr    a3, GS_CSR_MBUSERR
    CHECK(a3, 1)
    csrwi   GS_CSR_MBUSERR, 0

    # COUNTERS MOVE FORWARD
    csrr    a1, minstret
    nop
    nop
    csrr    a2, minstret
    sub     a3, a2, a1
    CHECK(a3, 3)
    csrr    a1, mcycle
    nop
    csrr    a2, mcycle
    bgtu    a2, a1, 1f
    FAIL_HERE
1:

    # READ-ONLY AND MISSING CSRS
    EXPECT_TRAP(1f)
write_misa_ro:
    csrw    mvendorid, zero
1:  CHECK_TRAP(2, write_misa_ro, 0xF1101073)
    EXPECT_TRAP(1f)
write_mxip:
    csrrs   a3, GS_CSR_MXIP, a1
1:  CHECK_TRAP(2, write_mxip, 0xFC05A6F3)
    csrrs   a3, GS_CSR_MXIP, zero
    CHECK(a3, 0)
    EXPECT_TRAP(1f)
missing_csr:
    csrr    a3, 0x3FF
1:  CHECK_TRAP(2, missing_csr, 0x3FF026F3)
    CHECK_TRAP_COUNT(3)

    li      a0, 0
    ret

    .balign 64
aligned_vector:
    j       gs_trap_entry
