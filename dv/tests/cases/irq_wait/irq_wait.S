#include "gs_test.h"
#include "gs_irq_sweep.h"

/*
 * One interrupt per delay of a sweep, landing while W waits on a full store
 * buffer, on a device store that closes its interval, and on a PMP address
 * write, which is side-effecting and does the same. The model and the events
 * check time every trap entry against the line's rise.
 */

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
    SWEEP_START

    SCENARIO store_full, 0
    SCENARIO device_store, 0
    SCENARIO csr_write, 0

    SWEEP_END 3
