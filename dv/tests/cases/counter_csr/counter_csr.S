#include "gs_trap.h"

#define ENTER_U(label) la t0, label; csrw mepc, t0; li t0, GS_MSTATUS_MPP; csrc mstatus, t0; mret

/* mcycle and cycle values differ from Spike's, so they are only compared by branches. */
#define CHECK_RANGE(reg, low, high) \
    li t6, low; bltu reg, t6, 2f; li t6, high; bltu reg, t6, 1f; 2: li a0, __LINE__; j gs_fail; 1:

    TRAP_RECORD_HANDLER

    .text
    .global main
main:
    # MCOUNTEREN READ BACK
    .irp    value, 0, 1, 2, 4, 7, 5, 3, 6
    li      t0, \value
    csrw    mcounteren, t0
    csrr    a3, mcounteren
    CHECK(a3, \value)
    .endr
    csrwi   mcounteren, 0
    csrsi   mcounteren, 4
    csrsi   mcounteren, 1
    csrr    a3, mcounteren
    CHECK(a3, 5)
    csrci   mcounteren, 4
    csrr    a3, mcounteren
    CHECK(a3, 1)
    csrrwi  a3, mcounteren, 2
    CHECK(a3, 1)
    csrr    a3, mcounteren
    CHECK(a3, 2)

    # MINSTRET LOW WORD
    # The writing instruction does not count itself, so a read right after
    # the write returns the value written.
    li      t0, 0x12
    li      t1, 0x1000
    csrw    minstreth, t0
    csrw    minstret, t1
    csrr    a1, minstret
    csrr    a2, minstreth
    CHECK(a1, 0x1000)
    CHECK(a2, 0x12)
    csrw    minstret, t1
    nop
    nop
    csrr    a1, minstret
    CHECK(a1, 0x1002)
    li      t1, 0x100
    li      t2, 0x200
    csrw    minstret, t1
    csrrw   a1, minstret, t2
    csrr    a2, minstret
    CHECK(a1, 0x100)
    CHECK(a2, 0x200)
    csrwi   minstret, 5
    csrr    a1, minstret
    CHECK(a1, 5)
    csrr    a2, minstreth
    CHECK(a2, 0x12)

    # MINSTRET CARRY INTO THE HIGH WORD
    li      t0, 7
    li      t1, 0xFFFFFFF0
    csrw    minstreth, t0
    csrw    minstret, t1
    .rept   32
    nop
    .endr
    csrr    a2, minstreth
    csrr    a1, minstret
    CHECK(a2, 8)
    CHECK(a1, 0x11)

    # INSTRET IN M MODE
    csrr    a1, minstret
    csrr    a2, instret
    sub     a3, a2, a1
    CHECK(a3, 1)
    csrr    a1, minstreth
    csrr    a2, instreth
    CHECK_REG(a1, a2)

    # MCYCLE LOW WORD
    li      t0, 0x34
    li      t1, 0x100
    csrw    mcycleh, t0
    csrw    mcycle, t1
    csrr    a1, mcycle
    csrr    a2, mcycleh
    CHECK_RANGE(a1, 0x100, 0x140)
    CHECK(a2, 0x34)
    csrwi   mcycle, 3
    csrr    a1, mcycle
    CHECK_RANGE(a1, 3, 0x40)
    li      t1, 0x7FFFFF00
    csrw    mcycle, t1
    csrr    a1, cycle
    CHECK_RANGE(a1, 0x7FFFFF00, 0x7FFFFF40)

    # MCYCLE CARRY INTO THE HIGH WORD
    li      t1, 0xFFFFFFC0
    csrw    mcycle, t1
    .rept   80
    nop
    .endr
    csrr    a2, mcycleh
    csrr    a1, mcycle
    CHECK(a2, 0x35)
    CHECK_RANGE(a1, 0x10, 0x1000)

    # U MODE NEEDS A PMP REGION
    li      t0, -1
    csrw    pmpaddr0, t0
    li      t0, 0x1F
    csrw    pmpcfg0, t0

    # U MODE READS WITH EVERY COUNTER ENABLED
    li      t0, 0x55
    csrw    minstreth, t0
    csrwi   mcounteren, 7
    csrr    s3, minstret
    EXPECT_TRAP(1f)
    ENTER_U(user_reads)
1:  CHECK_TRAP(GS_MCAUSE_ECALL_U, user_reads_ecall, 0)
    bgtu    a1, s3, 1f
    FAIL_HERE
1:  CHECK(a2, 0x55)
    CHECK(a5, 0x35)
    sub     a6, a6, a1
    CHECK(a6, 5)

    # U MODE READS WITHOUT THEIR ENABLE BIT
    csrwi   mcounteren, 5
    EXPECT_TRAP(1f)
    ENTER_U(user_time)
1:  CHECK_TRAP(2, user_time, 0xC01026F3)
    csrwi   mcounteren, 3
    EXPECT_TRAP(1f)
    ENTER_U(user_instret)
1:  CHECK_TRAP(2, user_instret, 0xC02026F3)
    EXPECT_TRAP(1f)
    ENTER_U(user_instreth)
1:  CHECK_TRAP(2, user_instreth, 0xC82026F3)
    csrwi   mcounteren, 6
    EXPECT_TRAP(1f)
    ENTER_U(user_cycle)
1:  CHECK_TRAP(2, user_cycle, 0xC00026F3)

    # U MODE WRITES AND M MODE CSRS
    csrwi   mcounteren, 7
    EXPECT_TRAP(1f)
    ENTER_U(user_write_instret)
1:  CHECK_TRAP(2, user_write_instret, 0xC0201073)
    EXPECT_TRAP(1f)
    ENTER_U(user_mcounteren)
1:  CHECK_TRAP(2, user_mcounteren, 0x306026F3)
    EXPECT_TRAP(1f)
    ENTER_U(user_minstret)
1:  CHECK_TRAP(2, user_minstret, 0xB02026F3)
    CHECK_TRAP_COUNT(8)

    csrwi   mcounteren, 0
    csrw    pmpcfg0, zero
    li      a0, 0
    ret

    # U MODE CODE
user_reads:
    csrr    a1, instret
    csrr    a2, instreth
    csrr    a3, cycle
    csrr    a4, time
    csrr    a5, cycleh
    csrr    a6, instret
user_reads_ecall:
    ecall
user_time:
    csrr    a3, time
    FAIL_HERE
user_instret:
    csrr    a3, instret
    FAIL_HERE
user_instreth:
    csrr    a3, instreth
    FAIL_HERE
user_cycle:
    csrr    a3, cycle
    FAIL_HERE
user_write_instret:
    csrw    instret, zero
    FAIL_HERE
user_mcounteren:
    csrr    a3, mcounteren
    FAIL_HERE
user_minstret:
    csrr    a3, minstret
    FAIL_HERE
