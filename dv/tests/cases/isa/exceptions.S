#include "gs_trap.h"

    TRAP_RECORD_HANDLER

    .text
    .global main
main:
    # ILLEGAL INSTRUCTIONS
    EXPECT_TRAP(1f)
illegal_word:
    .word   0xFFFFFFFF
1:  CHECK_TRAP(2, illegal_word, 0xFFFFFFFF)
    EXPECT_TRAP(1f)
illegal_parcel:
    .half   0x0000
1:  CHECK_TRAP(2, illegal_parcel, 0)
    EXPECT_TRAP(1f)
illegal_csr:
    csrr    a3, 0x7FF
1:  CHECK_TRAP(2, illegal_csr, 0x7FF026F3)
    EXPECT_TRAP(1f)
readonly_csr:
    csrw    mhartid, a3
1:  CHECK_TRAP(2, readonly_csr, 0xF1469073)
    EXPECT_TRAP(1f)
bad_shift:
    .word   0x02051513
1:  CHECK_TRAP(2, bad_shift, 0x02051513)

    # BREAKPOINTS AND ENVIRONMENT CALL
    EXPECT_TRAP(1f)
breakpoint:
    ebreak
1:  CHECK_TRAP_AT(3, breakpoint, breakpoint, 0)
    EXPECT_TRAP(1f)
breakpoint_compressed:
    c.ebreak
1:  CHECK_TRAP_AT(3, breakpoint_compressed, breakpoint_compressed, 0)
    EXPECT_TRAP(1f)
environment_call:
    ecall
1:  CHECK_TRAP(11, environment_call, 0)

    # MISALIGNED DATA
    la      s0, data_word
    li      a3, 0x1234
    EXPECT_TRAP(1f)
misaligned_lw:
    lw      a3, 1(s0)
1:  CHECK_TRAP_AT(4, misaligned_lw, data_word, 1)
    CHECK(a3, 0x1234)
    EXPECT_TRAP(1f)
misaligned_lh:
    lh      a3, 3(s0)
1:  CHECK_TRAP_AT(4, misaligned_lh, data_word, 3)
    EXPECT_TRAP(1f)
misaligned_sw:
    sw      a3, 2(s0)
1:  CHECK_TRAP_AT(6, misaligned_sw, data_word, 2)
    EXPECT_TRAP(1f)
misaligned_sh:
    sh      a3, 1(s0)
1:  CHECK_TRAP_AT(6, misaligned_sh, data_word, 1)
    lw      a4, 0(s0)
    CHECK(a4, 0x600DF00D)

    # LOAD AND STORE ACCESS FAULTS
    li      s1, GS_ITCM_BASE
    EXPECT_TRAP(1f)
itcm_load:
    lw      a3, 0(s1)
1:  CHECK_TRAP(5, itcm_load, GS_ITCM_BASE)
    CHECK(a3, 0x1234)
    EXPECT_TRAP(1f)
itcm_store:
    sw      a3, 8(s1)
1:  CHECK_TRAP(7, itcm_store, GS_ITCM_BASE + 8)
    li      s1, 0x100
    EXPECT_TRAP(1f)
unmapped_load:
    lbu     a3, 0(s1)
1:  CHECK_TRAP(5, unmapped_load, 0x100)
    EXPECT_TRAP(1f)
unmapped_store:
    sb      a3, 3(s1)
1:  CHECK_TRAP(7, unmapped_store, 0x103)
    li      s1, GS_AXI_MEM_SLVERR
    EXPECT_TRAP(1f)
slverr_load:
    lw      a3, 4(s1)
1:  CHECK_TRAP(5, slverr_load, GS_AXI_MEM_SLVERR + 4)
    CHECK(a3, 0x1234)

    # FETCH FAULTS
    EXPECT_TRAP(1f)
    li      s1, GS_DTCM_BASE
    jr      s1
1:  la      t1, trap_record
    lw      t0, TRAP_CAUSE(t1)
    CHECK(t0, 1)
    lw      t0, TRAP_EPC(t1)
    CHECK(t0, GS_DTCM_BASE)
    lw      t0, TRAP_TVAL(t1)
    CHECK(t0, GS_DTCM_BASE)
    EXPECT_TRAP(1f)
    li      s1, 0x10010000
    jalr    zero, 0(s1)
1:  la      t1, trap_record
    lw      t0, TRAP_EPC(t1)
    CHECK(t0, 0x10010000)
    lw      t0, TRAP_TVAL(t1)
    CHECK(t0, 0x10010000)

    # MACHINE STATE AFTER A TRAP
    la      t1, trap_record
    lw      t0, TRAP_STATUS(t1)
    li      t1, GS_MSTATUS_MPP | GS_MSTATUS_MIE
    and     t0, t0, t1
    CHECK(t0, GS_MSTATUS_MPP)
    CHECK_TRAP_COUNT(19)

    li      a0, 0
    ret

    .data
    .balign 4
data_word:
    .word   0x600DF00D
