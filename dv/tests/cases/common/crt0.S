#include "gs_test.h"

    .section .text.init, "ax"
    .global _start
_start:
    .option push
    .option norelax
    la      gp, __global_pointer$
    .option pop
    la      sp, __stack_top
    la      t0, gs_trap_entry
    csrw    mtvec, t0

    # CLEAR BSS
    la      t0, __bss_start
    la      t1, __bss_end
1:  bgeu    t0, t1, 2f
    sw      zero, 0(t0)
    addi    t0, t0, 4
    j       1b
2:
    call    main
    bnez    a0, gs_fail

    .global gs_pass
gs_pass:
    li      t0, GS_TOHOST
    li      t1, 1
    sw      t1, 0(t0)
3:  j       3b

    # a0 holds the failure code
    .global gs_fail
gs_fail:
    slli    a0, a0, 1
    ori     a0, a0, 1
    li      t0, GS_TOHOST
    sw      a0, 0(t0)
4:  j       4b

    # An unexpected trap fails with code 0x400 plus the low bits of mcause.
    .weak   gs_trap_entry
    .balign 4
gs_trap_entry:
    csrr    a0, mcause
    andi    a0, a0, 0x3F
    ori     a0, a0, 0x400
    j       gs_fail
