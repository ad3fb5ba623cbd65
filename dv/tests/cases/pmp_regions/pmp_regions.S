#include "gs_trap.h"

#define BLOCK        0x2000A000     /* regions 11 to 13 */
#define WORD_PRIORITY 0x2000A080    /* region 8 inside region 12 */
#define TOR_LOW      0x2000A200     /* region 10 */
#define TOR_HIGH     0x2000A300
#define SPARE_WORD   0x2000B000     /* region 15 alone */

#define ENTER_U(label) la t0, label; csrw mepc, t0; li t0, GS_MSTATUS_MPP; csrc mstatus, t0; mret
#define U_LOAD_OK(address)     li s1, address; EXPECT_TRAP(1f); ENTER_U(user_load); \
                               1: CHECK_TRAP(GS_MCAUSE_ECALL_U, user_load_ecall, 0)
#define U_LOAD_FAULT(address)  li s1, address; EXPECT_TRAP(1f); ENTER_U(user_load); \
                               1: CHECK_TRAP(5, user_load, address)
#define U_STORE_OK(address)    li s1, address; EXPECT_TRAP(1f); ENTER_U(user_store); \
                               1: CHECK_TRAP(GS_MCAUSE_ECALL_U, user_store_ecall, 0)
#define U_STORE_FAULT(address) li s1, address; EXPECT_TRAP(1f); ENTER_U(user_store); \
                               1: CHECK_TRAP(7, user_store, address)
#define M_LOAD_FAULT(address)  li s1, address; EXPECT_TRAP(1f); jal machine_load; \
                               1: CHECK_TRAP(5, machine_load, address)

    TRAP_RECORD_HANDLER

    .text
    .global main
main:
    mv      s0, ra
    li      a4, 0x5A5A0000

    # EVERY ADDRESS REGISTER
    .irp    n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
    li      t0, 0x01234567 + 0x01010101 * \n
    csrw    pmpaddr\n, t0
    .endr
    .irp    n, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 15
    csrr    a3, pmpaddr\n
    CHECK(a3, 0x01234567 + 0x01010101 * \n)
    .endr

    # EVERY CONFIGURATION REGISTER
    # W without R is stored with W clear, and bits 6:5 read zero.
    .irp    n, 0, 1, 2, 3
    li      t0, 0x621F0D63
    csrw    pmpcfg\n, t0
    csrr    a3, pmpcfg\n
    CHECK(a3, 0x001F0D03)
    csrw    pmpcfg\n, zero
    .endr

    # REGIONS 8 TO 15
    li      t0, WORD_PRIORITY >> 2
    csrw    pmpaddr8, t0
    li      t0, TOR_LOW >> 2
    csrw    pmpaddr9, t0
    li      t0, TOR_HIGH >> 2
    csrw    pmpaddr10, t0
    li      t0, BLOCK >> 2
    csrw    pmpaddr11, t0
    li      t0, (BLOCK >> 2) | 0x1F     # 256 bytes
    csrw    pmpaddr12, t0
    li      t0, (BLOCK >> 2) | 0x1FF    # 4 KiB
    csrw    pmpaddr13, t0
    li      t0, 0x04001FFF              # ITCM
    csrw    pmpaddr14, t0
    li      t0, 0x08001FFF              # DTCM
    csrw    pmpaddr15, t0
    li      t0, 0x11090013              # 8 NA4 RW, 9 off, 10 TOR R, 11 NA4 R
    csrw    pmpcfg2, t0
    li      t0, 0x1B1C1B18              # 12 NAPOT none, 13 NAPOT RW, 14 NAPOT X, 15 NAPOT RW
    csrw    pmpcfg3, t0
    csrr    a3, pmpcfg2
    CHECK(a3, 0x11090013)
    csrr    a3, pmpcfg3
    CHECK(a3, 0x1B1C1B18)

    # LOWEST-NUMBERED MATCH DECIDES
    U_STORE_OK(WORD_PRIORITY)
    U_LOAD_OK(BLOCK)
    U_STORE_FAULT(BLOCK)
    U_LOAD_FAULT(BLOCK + 0x40)
    U_STORE_FAULT(BLOCK + 0xFC)
    U_LOAD_OK(BLOCK + 0x100)
    U_STORE_OK(BLOCK + 0x800)
    U_STORE_OK(SPARE_WORD)

    # TOR BOUNDS
    U_STORE_OK(TOR_LOW - 4)
    U_LOAD_OK(TOR_LOW)
    U_STORE_FAULT(TOR_LOW)
    U_STORE_FAULT(TOR_HIGH - 4)
    U_STORE_OK(TOR_HIGH)

    # NO MATCH IN U MODE
    U_LOAD_FAULT(GS_AXI_MEM_BASE)
    U_STORE_FAULT(GS_SCRATCH)

    # MPRV CHECKS M-MODE DATA ACCESSES AS U
    li      s1, BLOCK + 0x40
    EXPECT_TRAP(1f)
    li      t0, GS_MSTATUS_MPP
    csrc    mstatus, t0
    li      t0, 1 << 17
    csrs    mstatus, t0
mprv_load:
    lw      a3, 0(s1)
    FAIL_HERE
1:  li      t0, 1 << 17
    csrc    mstatus, t0
    CHECK_TRAP(5, mprv_load, BLOCK + 0x40)
    lw      a3, 0(s1)

    # LOCKED TOR REGION
    # The lock binds M mode and protects pmpaddr10, pmpaddr9 and its own byte.
    li      t0, 0x11890013
    csrw    pmpcfg2, t0
    li      s1, TOR_LOW
    lw      a3, 0(s1)
    EXPECT_TRAP(1f)
locked_store:
    sw      a4, 0(s1)
1:  CHECK_TRAP(7, locked_store, TOR_LOW)
    csrw    pmpaddr9, zero
    csrw    pmpaddr10, zero
    li      t0, 0x11000013
    csrw    pmpcfg2, t0
    csrr    a3, pmpaddr9
    CHECK(a3, TOR_LOW >> 2)
    csrr    a3, pmpaddr10
    CHECK(a3, TOR_HIGH >> 2)
    csrr    a3, pmpcfg2
    CHECK(a3, 0x11890013)
    U_LOAD_OK(TOR_LOW)

    # MEMORY MAP EDGES
    li      s1, GS_DTCM_BASE + 0xFFFC
    lw      a3, 0(s1)
    li      s1, GS_AXI_MEM_BASE
    lw      a3, 0(s1)
    M_LOAD_FAULT(GS_DTCM_BASE + 0x10000)
    M_LOAD_FAULT(GS_LOCAL_DEV_BASE - 4)
    M_LOAD_FAULT(GS_LOCAL_DEV_BASE + 0x10000)
    M_LOAD_FAULT(GS_AXI_MEM_BASE - 4)
    li      s1, GS_AXI_MEM_BASE
    EXPECT_TRAP(1f)
    jalr    zero, 0(s1)
1:  CHECK_TRAP(1, GS_AXI_MEM_BASE, GS_AXI_MEM_BASE)

    CHECK_TRAP_COUNT(23)
    mv      ra, s0
    li      a0, 0
    ret

machine_load:
    lw      a3, 0(s1)
    ret

    # U MODE CODE
user_load:
    lw      a3, 0(s1)
user_load_ecall:
    ecall
user_store:
    sw      a4, 0(s1)
user_store_ecall:
    ecall
