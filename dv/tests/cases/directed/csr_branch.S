#include "gs_test.h"

/* A CSR read feeds a branch, a jump or an ALU result in the next 0 to 2 instructions. */

.macro GAP count
    .rept   \count
    addi    t3, t3, 1
    .endr
.endm

/* Write value, read it back and branch on it at once, both ways round. */
.macro READ_BRANCH csr, value, gap
    li      t1, \value
    csrw    \csr, t1
    csrr    t0, \csr
    GAP     \gap
    bne     t0, t1, 8f
    csrr    t0, \csr
    GAP     \gap
    beq     t0, t1, 9f
8:  li      a0, __LINE__
    j       gs_fail
9:
.endm

/* The sign of the value read decides the branch. */
.macro READ_SIGN csr, value, gap
    li      t1, \value
    csrw    \csr, t1
    csrr    t0, \csr
    GAP     \gap
    .if     (\value >> 31) & 1
    bltz    t0, 9f
    .else
    bgez    t0, 9f
    .endif
    li      a0, __LINE__
    j       gs_fail
9:
.endm

/* The value read is a jump target. */
.macro READ_JUMP gap
    la      t1, 9f
    csrw    mscratch, t1
    csrr    t0, mscratch
    GAP     \gap
    jalr    zero, 0(t0)
    li      a0, __LINE__
    j       gs_fail
9:
.endm

/* The value read goes through the ALU before the branch. */
.macro READ_ADD value, gap
    li      t1, \value
    csrw    mscratch, t1
    csrr    t0, mscratch
    GAP     \gap
    addi    t0, t0, 1
    li      t2, \value + 1
    beq     t0, t2, 9f
    li      a0, __LINE__
    j       gs_fail
9:
.endm

    .text
    .global main
main:
    .irp    gap, 0, 1, 2
    READ_BRANCH mscratch, 0x80000001, \gap
    READ_BRANCH mscratch, 0x00000000, \gap
    READ_BRANCH mscratch, 0x7FFFFFFE, \gap
    READ_BRANCH mepc, 0x10001234, \gap
    READ_BRANCH mtval, 0xDEADBEEF, \gap
    READ_SIGN mscratch, 0x80000000, \gap
    READ_SIGN mscratch, 0x7FFFFFFF, \gap
    READ_SIGN mcause, 0x8000001F, \gap
    READ_SIGN mcause, 0x00000005, \gap
    READ_JUMP \gap
    READ_ADD 0x12345678, \gap
    READ_ADD 0xFFFFFFFF, \gap
    .endr

    # MCAUSE AFTER A TRAP
    .irp    gap, 0, 1, 2
    la      t0, 7f
    csrw    mtvec, t0
    ecall
    .balign 4
7:  csrr    t0, mcause
    GAP     \gap
    li      t1, 11
    beq     t0, t1, 9f
    li      a0, __LINE__
    j       gs_fail
9:  csrr    t0, mepc
    GAP     \gap
    bnez    t0, 9f
    li      a0, __LINE__
    j       gs_fail
9:
    .endr
    la      t0, gs_trap_entry
    csrw    mtvec, t0

    # CSRRW SWAP
    li      t1, 0x55AA55AA
    csrw    mscratch, t1
    li      t2, 0x0F0F0F0F
    csrrw   t0, mscratch, t2
    bne     t0, t1, 8f
    csrr    t0, mscratch
    beq     t0, t2, 9f
8:  li      a0, __LINE__
    j       gs_fail
9:
    li      a0, 0
    ret
