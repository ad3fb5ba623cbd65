#include "gs_test.h"
#include "gs_irq_sweep.h"

/*
 * One interrupt per delay of a sweep, landing in a spin loop, in WFI, in a divide chain, in a
 * chain of AXI memory loads and on device loads waiting in W. The model and the events check
 * time every trap entry against the line's rise.
 */

.macro BODY_spin
.endm

.macro BODY_sleep
3:  addi    t4, s5, 1
    beq     s4, t4, 4f
    wfi
    j       3b
4:
.endm

.macro BODY_divide
    li      t1, 0x7FFFFFFF
    li      t2, 3
    .rept   6
    divu    t1, t1, t2
    rem     t3, t1, t2
    .endr
.endm

.macro BODY_axi_load
    mv      t1, s1
    .rept   8
    lw      t1, 0(t1)
    .endr
    bne     t1, s1, fail
.endm

.macro BODY_device_load
    .rept   6
    lw      t1, SCRATCH(s0)
    .endr
    bne     t1, s0, fail
.endm

    .text
    .global main
main:
    SWEEP_START

    SCENARIO spin, 0
    SCENARIO sleep, 12
    SCENARIO divide, 0
    SCENARIO axi_load, 0
    SCENARIO device_load, 0

    SWEEP_END 5
