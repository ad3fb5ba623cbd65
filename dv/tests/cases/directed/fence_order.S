#include "gs_test.h"

/*
 * A store to AXI memory, FENCE, then a device doorbell write. The events check wants the write
 * response of the memory store before the doorbell's AW and W handshakes.
 */

#define SCRATCH (GS_SCRATCH - GS_AXI_DEV_BASE)
#define ROUNDS  24

    .text
    .global main
main:
    li      s0, GS_AXI_DEV_BASE
    li      s1, GS_AXI_MEM_BASE + 0x2000
    li      s2, 0
    li      s3, ROUNDS
10:
    slli    t0, s2, 2
    add     t0, t0, s1
    addi    t1, s2, 0x100
    sw      t1, 0(t0)
    andi    t2, s2, 3
    beqz    t2, 20f
    sw      t1, 4(t0)
20: fence   w, w
    sw      t1, SCRATCH(s0)

    # The doorbell reader sees the memory word
    lw      t2, 0(t0)
    CHECK_REG(t2, t1)
    lw      t2, SCRATCH(s0)
    CHECK_REG(t2, t1)
    addi    s2, s2, 1
    bne     s2, s3, 10b

    # FENCE WITH A STORE IN EVERY GAP
    li      t1, 0xFEED0000
    sw      t1, 0x100(s1)
    fence
    sw      t1, SCRATCH(s0)
    sw      t1, 0x104(s1)
    nop
    fence
    sw      t1, SCRATCH(s0)
    sw      t1, 0x108(s1)
    sh      t1, 0x10C(s1)
    sb      t1, 0x10E(s1)
    fence
    sb      t1, SCRATCH(s0)

    li      a0, 0
    ret
