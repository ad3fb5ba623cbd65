#include "gs_test.h"

#define STORES 16

    .text
    .global main
main:
    li      s1, GS_AXI_MEM_BASE + 0x200
    li      s7, GS_AXI_DEV_BASE
    li      s8, 0x0BADC0DE
    li      t0, 0x11110000
    fence

    # DEVICE READ, THEN A FULL STORE BUFFER
    # Nothing drains while the read is on the bus, so the sixteen stores fill
    # the buffer and the store of s8 waits in W. An uncorrectable s8 rolls the
    # core back to the device load's interval from there.
    .global device_read
device_read:
    lw      a2, 0x10(s7)
    STORE_BURST s1, t0, STORES
    .global waiting_store
waiting_store:
    sw      s8, 4 * STORES(s1)

    # READ BACK
    li      t1, GS_FIFO_FIRST
    bne     a2, t1, 2f
    li      t2, STORES
1:  lw      t1, 0(s1)
    bne     t1, t0, 2f
    addi    s1, s1, 4
    addi    t2, t2, -1
    bnez    t2, 1b
    lw      t1, 0(s1)
    bne     t1, s8, 2f
    li      a0, 0
    ret
2:  li      a0, 1
    ret
