#include "gs_trap.h"

#define USER_WINDOW   0x20008000
#define ENTER_U(label) la t0, label; csrw mepc, t0; li t0, GS_MSTATUS_MPP; csrc mstatus, t0; mret
#define CHECK_FROM_U  la t1, trap_record; lw t0, TRAP_STATUS(t1); li t1, GS_MSTATUS_MPP; and t0, t0, t1; CHECK(t0, 0)

    TRAP_RECORD_HANDLER

    .text
    .global main
main:
    li      s0, USER_WINDOW
    li      s1, 0x20009000
    li      s2, GS_SCRATCH
    li      t0, 0x11111111
    sw      t0, 0(s0)
    sw      t0, 4(s0)

    # REGIONS
    li      t0, 0x04001FFF          # ITCM, NAPOT 64 KiB, X
    csrw    pmpaddr0, t0
    li      t0, 0x08000FFF          # DTCM low half, NAPOT 32 KiB, RW
    csrw    pmpaddr1, t0
    li      t0, USER_WINDOW >> 2    # one word, NA4, R
    csrw    pmpaddr2, t0
    li      t0, (USER_WINDOW + 0x100) >> 2  # TOR above it, RW
    csrw    pmpaddr3, t0
    li      t0, 0x0B111B1C
    csrw    pmpcfg0, t0
    csrr    a3, pmpcfg0
    CHECK(a3, 0x0B111B1C)
    csrr    a3, pmpaddr2
    CHECK(a3, USER_WINDOW >> 2)

    # M MODE IGNORES UNLOCKED REGIONS
    li      t0, 0x22222222
    sw      t0, 0(s0)
    lw      a3, 0(s0)
    CHECK(a3, 0x22222222)
    li      t1, 0x20009000
    sw      t0, 0(t1)

    # U MODE ACCESSES THAT ARE ALLOWED
    EXPECT_TRAP(1f)
    ENTER_U(user_allowed)
1:  CHECK_TRAP(GS_MCAUSE_ECALL_U, user_allowed_ecall, 0)
    CHECK_FROM_U
    CHECK(a3, 0x22222222)
    CHECK(a4, 0x33333333)
    lw      a5, 4(s0)
    CHECK(a5, 0x33333333)

    # U MODE ACCESSES THAT FAULT
    EXPECT_TRAP(1f)
    ENTER_U(user_store_readonly)
1:  CHECK_TRAP(7, user_store_readonly, USER_WINDOW)
    CHECK_FROM_U
    lw      a3, 0(s0)
    CHECK(a3, 0x22222222)
    EXPECT_TRAP(1f)
    ENTER_U(user_load_outside)
1:  CHECK_TRAP(5, user_load_outside, 0x20009000)
    EXPECT_TRAP(1f)
    ENTER_U(user_store_past_top)
1:  CHECK_TRAP(7, user_store_past_top, USER_WINDOW + 0x100)
    EXPECT_TRAP(1f)
    ENTER_U(user_device)
1:  CHECK_TRAP(7, user_device, GS_SCRATCH)

    # PRIVILEGED INSTRUCTIONS IN U MODE
    EXPECT_TRAP(1f)
    ENTER_U(user_csr)
1:  CHECK_TRAP(2, user_csr, 0x300026F3)
    CHECK_FROM_U
    EXPECT_TRAP(1f)
    ENTER_U(user_mret)
1:  CHECK_TRAP(2, user_mret, 0x30200073)

    # FETCH OUTSIDE THE EXECUTE REGION
    li      t0, 0x0B111B18
    csrw    pmpcfg0, t0
    EXPECT_TRAP(1f)
    ENTER_U(user_allowed)
1:  CHECK_TRAP_AT(1, user_allowed, user_allowed, 0)
    li      t0, 0x0B111B1C
    csrw    pmpcfg0, t0

    # COUNTER ENABLES SET AND CLEARED WITH RD X0
    csrwi   mcounteren, 2
    csrsi   mcounteren, 4
    EXPECT_TRAP(1f)
    ENTER_U(user_counters)
1:  CHECK_TRAP(GS_MCAUSE_ECALL_U, user_counters_ecall, 0)
    csrci   mcounteren, 4
    EXPECT_TRAP(1f)
    ENTER_U(user_counters)
1:  CHECK_TRAP(2, user_counters_instret, 0xC02026F3)
    csrr    a3, mcounteren
    CHECK(a3, 2)
    csrwi   mcounteren, 0

    # LOCKED REGION BINDS M MODE
    li      t0, (USER_WINDOW + 0x200) >> 2
    csrw    pmpaddr5, t0
    li      t0, 0x00009100
    csrw    pmpcfg1, t0
    li      t2, USER_WINDOW + 0x200
    lw      a3, 0(t2)
    EXPECT_TRAP(1f)
locked_store:
    sw      a3, 0(t2)
1:  CHECK_TRAP(7, locked_store, USER_WINDOW + 0x200)
    csrw    pmpcfg1, zero
    csrr    a3, pmpcfg1
    CHECK(a3, 0x00009100)
    csrw    pmpaddr5, zero
    csrr    a3, pmpaddr5
    CHECK(a3, (USER_WINDOW + 0x200) >> 2)
    CHECK_TRAP_COUNT(11)

    li      a0, 0
    ret

    # U MODE CODE
user_allowed:
    lw      a3, 0(s0)
    li      a4, 0x33333333
    sw      a4, 4(s0)
    lw      a4, 4(s0)
    la      t0, user_word
    sw      a4, 0(t0)
user_allowed_ecall:
    ecall
user_store_readonly:
    sw      zero, 0(s0)
    FAIL_HERE
user_load_outside:
    lw      a3, 0(s1)
    FAIL_HERE
user_store_past_top:
    sw      zero, 0x100(s0)
    FAIL_HERE
user_device:
    sw      zero, 0(s2)
    FAIL_HERE
user_csr:
    csrr    a3, mstatus
    FAIL_HERE
user_mret:
    mret
    FAIL_HERE
user_counters:
    csrr    a4, time
user_counters_instret:
    csrr    a3, instret
user_counters_ecall:
    ecall

    .data
    .balign 4
user_word:
    .word   0
