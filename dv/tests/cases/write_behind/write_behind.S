#include "gs_test.h"

# The upset runs flip bits of the word of s4 right after the commit edge of
# wb_write or one edge later, and of s7 right after the edge of the device
# load return or one edge later. Only wb_write and the readers name s4 or s7
# in their rs1 or rs2 field, because D reads both fields of whatever it holds.
    .option norvc

#define ROUNDS      8
#define STEP        0x0101

# Fillers read x0 on both ports
.macro FILL count
    .rept   \count
    nop
    .endr
.endm

    .text
    .global main
main:
    li      s4, 0x2468ACE0
    li      s5, 0x2468ACE0
    li      s6, ROUNDS
    li      a7, 0
    FILL    16

    # ONE WRITE OF S4 AND TWO READS
    # wb_behind_read is the fourth instruction after wb_write, so it is in D
    # in the cycle after the write edge. s5 is a shadow of s4.
round:
wb_write:
    addi    s4, s4, STEP
    addi    s5, s5, STEP
    FILL    2
wb_behind_read:
    sub     a0, s4, s5
    FILL    8
wb_next_read:
    sub     a1, s4, s5
    or      a0, a0, a1
    or      a7, a7, a0
    addi    s6, s6, -1
    FILL    4
    bnez    s6, round

    # DEVICE LOAD INTO S7
    # The return writes s7 through the write-behind register, and the reader
    # waits in D until the load's journal slot has committed.
    li      t0, GS_SCRATCH
    li      t1, 0x5A5A0F0F
    sw      t1, 0(t0)
    FILL    4
wb_device_load:
    lw      s7, 0(t0)
    FILL    4
wb_device_read:
    xor     a2, s7, t1
    or      a7, a7, a2

    # RESULT
    CHECK_REG(s4, s5)
    CHECK(a7, 0)
    li      t0, 0x2468ACE0 + ROUNDS * STEP
    CHECK_REG(s4, t0)
    li      a0, 0
    ret
