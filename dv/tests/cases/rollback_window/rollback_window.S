#include "gs_test.h"

#define STORES          16
#define SCRATCH_VALUE   0x5C7A7C11
#define DEVICE_ACCESSES 4       /* two FIFO reads, the SCRATCH store and its read-back */

    .text
    .global main
main:
    li      s1, GS_AXI_MEM_BASE + 0x400
    li      s7, GS_AXI_DEV_BASE
    li      s0, 0x0BADC0DE
    li      tp, 0x7007
    li      t2, SCRATCH_VALUE
    li      t0, 0x11110000
    li      t1, 0
    li      a3, 0x3003
    li      a4, 0x4004
    li      a5, 0x5005
    li      s2, 0x2002
    li      s3, 0x3003
    li      s4, 0x4004
    li      s5, 0x5005
    li      s6, 0x6006
    li      s8, 0x8008
    li      s9, 0x9009
    li      s10, 0xA00A
    li      s11, 0xB00B
    fence

    # JOURNAL STREAM
    # One register write per cycle, so each entry is the head as soon as it
    # is written and the sixteen entries pass every journal slot twice.
    .global journal_stream
journal_stream:
    .rept   16
    addi    t1, t1, 3
    .endr

    # JOURNAL FILLED BEHIND A DEVICE LOAD
    # The drain waits at the device load slot, so the younger writes fill the
    # journal and W stalls until the read returns.
    .global device_fill
device_fill:
    lw      a0, 0x10(s7)
    .rept   12
    addi    t1, t1, 1
    .endr

    # END MARKER OF A DEVICE STORE INTERVAL
    # The drain has a backlog of seven entries after the stall, and the nops
    # write no entry, so the device store's end marker goes into an empty
    # journal. Each reader is the only one of its register, so an upset of
    # that register rolls back in the cycle the reader reaches W.
    .rept   12
    nop
    .endr
    .rept   24
    addi    t0, t0, 1
    .endr
    .global readers_before
readers_before:
    mv      t3, s2
    mv      t3, s3
    mv      t3, s4
    mv      t3, s5
    .global device_store
device_store:
    sw      t2, 0x14(s7)
    .global readers_after
readers_after:
    mv      t4, s6
    mv      t4, s8
    mv      t4, s9
    mv      t4, s10
    mv      t4, s11
    mv      t4, a3
    mv      t4, a4
    mv      t4, a5

    # DEVICE LOAD RETURN WITH A FULL STORE BUFFER
    # Nothing is released while the read is on the bus, so the sixteen stores
    # fill the buffer and the store of s0 waits in W. The addi is the first
    # commit after a rollback to the load's interval, so the restore time is
    # measured on it.
    .rept   24
    addi    t0, t0, 1
    .endr
    .global device_return
device_return:
    lw      a2, 0x10(s7)
    addi    t5, t0, 1
    STORE_BURST s1, t0, STORES
    .global waiting_store
waiting_store:
    sw      s0, 4 * STORES(s1)
    .global return_use
return_use:
    mv      t6, a2

    # SECOND RESTORE
    # The interval of the load's reader has committed long before tp is read,
    # so an upset tp restores a2 from the bank, which must hold the returned
    # value by then.
    .rept   72
    addi    t0, t0, 1
    .endr
    .global bank_check
bank_check:
    mv      t3, tp

    # CHECKS
    li      t4, GS_FIFO_FIRST
    bne     a0, t4, 2f
    li      t3, GS_FIFO_STEP
    add     t4, t4, t3
    bne     t6, t4, 2f
    bne     a2, t4, 2f
    lw      t3, 0x14(s7)
    bne     t3, t2, 2f
    lw      t3, 0x18(s7)
    li      t4, DEVICE_ACCESSES
    bne     t3, t4, 2f
    lw      t4, 4 * STORES(s1)
    bne     t4, s0, 2f
    li      a0, 0
    ret
2:  li      a0, 1
    ret
