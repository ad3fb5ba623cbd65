#include "gs_test.h"

#define DATA        0x20008000
#define READ_ONLY   DATA                  /* NA4, read only in U mode */
#define LOCKED      (DATA + 0x400)        /* NA4, locked, read only */
#define DENIED      0x20009000            /* no region, U mode denied */
#define UNMAPPED    0x30000000
#define MARK        0x0BAD0BAD
#define MPRV        (1 << 17)
#define LOG_ENTRIES 48

#define ENTER_U(label) la t0, label; csrw mepc, t0; li t0, GS_MSTATUS_MPP; csrc mstatus, t0; mret

# The handler steps over every trap, so every faulting instruction must be 32 bits long.
    .option norvc

# Access that must trap with this cause and mtval. The expected row is placed
# in a table in program order, which the end of main compares with the log.
.macro FAULT cause, tval, insn:vararg
.Lfault\@:
    \insn
    .pushsection .data.expected, "aw"
    .word   \cause, .Lfault\@, \tval
    .popsection
.endm

    .pushsection .data.expected, "aw"
    .balign 4
expected_first:
    .popsection

# TRAP LOG
    .text
    .global gs_trap_entry
    .balign 4
gs_trap_entry:
    csrw    mscratch, t0
    la      t0, trap_save
    sw      t1, 0(t0)
    sw      t2, 4(t0)
    lw      t1, 8(t0)
    csrr    t2, mcause
    sw      t2, 0(t1)
    csrr    t2, mepc
    sw      t2, 4(t1)
    csrr    t2, mtval
    sw      t2, 8(t1)
    addi    t1, t1, 12
    sw      t1, 8(t0)
    csrr    t2, mepc
    addi    t2, t2, 4
    csrw    mepc, t2

    # An ecall from U mode goes back to M mode
    csrr    t2, mcause
    li      t1, GS_MCAUSE_ECALL_U
    bne     t2, t1, 1f
    li      t1, GS_MSTATUS_MPP
    csrs    mstatus, t1
1:  lw      t1, 0(t0)
    lw      t2, 4(t0)
    csrr    t0, mscratch
    mret

    .global main
main:
    mv      s11, ra
    la      t0, trap_log
    la      t1, trap_save
    sw      t0, 8(t1)
    li      s0, DATA
    li      s1, 0x11223344
    li      a4, 0x55667788
    sw      s1, 0(s0)
    sw      s1, 4(s0)
    sw      s1, 8(s0)

    # MISALIGNED IN M MODE, BACK TO BACK
    li      a3, MARK
    FAULT 4, DATA + 1, lh a3, 1(s0)
    FAULT 6, DATA + 2, sw a4, 2(s0)
    FAULT 4, DATA + 3, lw a3, 3(s0)
    FAULT 6, DATA + 7, sh a4, 7(s0)
    FAULT 4, DATA + 2, lw a3, 2(s0)
    FAULT 4, DATA + 5, lhu a3, 5(s0)
    FAULT 6, DATA + 1, sw a4, 1(s0)
    lb      a5, 1(s0)
    sb      a4, 3(s0)
    lhu     a6, 2(s0)
    CHECK(a3, MARK)
    CHECK(a5, 0x33)
    CHECK(a6, 0x8822)
    lw      a5, 0(s0)
    CHECK(a5, 0x88223344)
    lw      a5, 4(s0)
    CHECK_REG(a5, s1)

    # A GOOD STORE, THEN A MISALIGNED ONE TO THE SAME WORD
    sw      a4, 8(s0)
    FAULT 6, DATA + 10, sw s1, 10(s0)
    lw      a5, 8(s0)
    CHECK_REG(a5, a4)

    # FAULTS AFTER A TAKEN BRANCH
    # The access in the shadow of the jump must never trap.
    li      t0, 1
    bnez    t0, 1f
    lw      a3, 1(s0)
1:  FAULT 4, DATA + 1, lw a3, 1(s0)
    beq     t0, zero, 2f
    j       3f
2:  sw      a4, 1(s0)
3:  FAULT 6, DATA + 5, sh a4, 5(s0)
    li      t1, 3
4:  addi    t1, t1, -1
    bnez    t1, 4b
    FAULT 4, DATA + 2, lw a3, 2(s0)
    CHECK(a3, MARK)

    # MEMORY MAP FAULTS
    # A misaligned access outside every region takes the misaligned cause.
    li      s2, GS_ITCM_BASE
    li      s3, UNMAPPED
    FAULT 5, GS_ITCM_BASE + 4, lw a3, 4(s2)
    FAULT 7, GS_ITCM_BASE + 8, sw a4, 8(s2)
    FAULT 5, UNMAPPED, lb a3, 0(s3)
    FAULT 7, UNMAPPED + 4, sw a4, 4(s3)
    FAULT 4, GS_ITCM_BASE + 2, lw a3, 2(s2)
    FAULT 6, UNMAPPED + 1, sh a4, 1(s3)
    CHECK(a3, MARK)

    # DEVICE AND AXI MEMORY ACCESSES THAT NEVER REACH THE BUS
    li      s4, GS_ACCESS_COUNT
    li      s5, GS_SCRATCH
    li      s6, GS_AXI_MEM_BASE
    sw      s1, 0(s5)
    sw      s1, 0(s6)
    lw      s7, 0(s4)
    FAULT 6, GS_SCRATCH + 2, sw a4, 2(s5)
    FAULT 4, GS_SCRATCH + 1, lh a3, 1(s5)
    FAULT 6, GS_AXI_MEM_BASE + 3, sh a4, 3(s6)
    FAULT 4, GS_AXI_MEM_BASE + 2, lw a3, 2(s6)
    lw      s8, 0(s4)
    sub     s8, s8, s7
    CHECK(s8, 1)
    lw      a5, 0(s5)
    CHECK_REG(a5, s1)
    lw      a5, 0(s6)
    CHECK_REG(a5, s1)
    CHECK(a3, MARK)

    # PMP REGIONS FOR U MODE
    li      t0, 0x04001FFF          # ITCM, NAPOT 64 KiB, X
    csrw    pmpaddr0, t0
    li      t0, 0x08000FFF          # DTCM low half, NAPOT 32 KiB, RW
    csrw    pmpaddr1, t0
    li      t0, READ_ONLY >> 2      # one word, NA4, R
    csrw    pmpaddr2, t0
    li      t0, (DATA + 0x100) >> 2 # TOR above it, RW
    csrw    pmpaddr3, t0
    li      t0, 0x0B111B1C
    csrw    pmpcfg0, t0

    # U MODE
    lw      s7, 0(s4)
    ENTER_U(user_code)
user_code:
    li      a3, MARK
    lw      a5, 0(s0)
    FAULT 7, READ_ONLY, sw a4, 0(s0)
    FAULT 7, READ_ONLY + 2, sh a4, 2(s0)
    FAULT 6, READ_ONLY + 3, sh a4, 3(s0)
    sw      a4, 4(s0)
    FAULT 5, UNMAPPED, lw a3, 0(s3)
    li      s3, DENIED
    FAULT 5, DENIED, lw a3, 0(s3)
    FAULT 4, DENIED + 1, lh a3, 1(s3)
    FAULT 7, DENIED + 8, sb a4, 8(s3)
    li      t0, 1
    bnez    t0, 1f
    sw      a4, 0(s0)
1:  FAULT 7, READ_ONLY + 1, sb a4, 1(s0)
    FAULT 5, GS_SCRATCH, lw a3, 0(s5)
    FAULT 7, GS_AXI_MEM_BASE, sw a4, 0(s6)
    lw      a6, 4(s0)
    lw      a5, 0(s0)
    FAULT GS_MCAUSE_ECALL_U, 0, ecall

    lw      s8, 0(s4)
    sub     s8, s8, s7
    CHECK(s8, 1)
    CHECK(a3, MARK)
    CHECK(a5, 0x88223344)
    CHECK_REG(a6, a4)

    # DATA PRIVILEGE CHANGED RIGHT BEFORE THE ACCESS
    li      t0, GS_MSTATUS_MPP
    csrc    mstatus, t0
    li      t1, MPRV
    li      s3, DENIED
    li      a3, MARK
    csrs    mstatus, t1
    FAULT 5, DENIED, lw a3, 0(s3)
    FAULT 4, DENIED + 2, lw a3, 2(s3)
    FAULT 7, DENIED + 4, sw a4, 4(s3)
    csrc    mstatus, t1
    sw      a4, 4(s3)
    lw      a5, 4(s3)
    CHECK_REG(a5, a4)
    CHECK(a3, MARK)

    # LOCKED REGION RIGHT AFTER ITS WRITE
    li      s3, LOCKED
    sw      s1, 0(s3)
    li      t0, LOCKED >> 2
    csrw    pmpaddr6, t0
    li      t0, 0x00910000
    csrw    pmpcfg1, t0
    FAULT 7, LOCKED, sw a4, 0(s3)
    FAULT 6, LOCKED + 1, sh a4, 1(s3)
    lw      a5, 0(s3)
    CHECK_REG(a5, s1)

    # LOG AGAINST THE EXPECTED TABLE
    la      s2, trap_log
    la      s3, expected_first
    la      s4, expected_last
    la      t0, trap_save
    lw      s5, 8(t0)
    sub     t0, s5, s2
    sub     t1, s4, s3
    bne     t0, t1, log_count_fail
1:  beq     s3, s4, 2f
    lw      t0, 0(s2)
    lw      t1, 0(s3)
    bne     t0, t1, log_entry_fail
    lw      t0, 4(s2)
    lw      t1, 4(s3)
    bne     t0, t1, log_entry_fail
    lw      t0, 8(s2)
    lw      t1, 8(s3)
    bne     t0, t1, log_entry_fail
    addi    s2, s2, 12
    addi    s3, s3, 12
    j       1b
2:
    mv      ra, s11
    li      a0, 0
    ret

log_count_fail:
    li      a0, 0x701
    j       1f
log_entry_fail:
    la      t0, trap_log
    sub     a0, s2, t0
    addi    a0, a0, 0x710
1:  mv      ra, s11
    ret

    .pushsection .data.expected, "aw"
expected_last:
    .popsection

    .bss
    .balign 4
trap_save:
    .space  12
trap_log:
    .space  LOG_ENTRIES * 12
