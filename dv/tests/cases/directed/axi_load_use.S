#include "gs_test.h"

/* AXI memory loads whose value is used by the next instruction in every way it can be. */

#define TABLE_WORDS 16

    .text
    .global main
main:
    # TABLE IN AXI MEMORY
    li      s0, GS_AXI_MEM_BASE + 0x1000
    li      t0, 0x13579BDF
    li      t1, 0x01010101
    li      t2, TABLE_WORDS
    mv      t3, s0
1:  sw      t0, 0(t3)
    add     t0, t0, t1
    addi    t3, t3, 4
    addi    t2, t2, -1
    bnez    t2, 1b

    # POINTER WORD AT THE END OF THE TABLE
    la      t0, dtcm_target
    li      t1, 0x600DF00D
    sw      t1, 0(t0)
    sw      t0, 4 * TABLE_WORDS(s0)

    li      s1, 0
    li      s2, TABLE_WORDS
    li      s3, 0x13579BDF
    li      s4, 0x01010101
loop:
    slli    t4, s1, 2
    add     t4, t4, s0

    # BRANCH ON THE VALUE
    lw      t0, 0(t4)
    bne     t0, s3, fail

    # ALU USE
    lw      t0, 0(t4)
    sub     t1, t0, s3
    bnez    t1, fail

    # STORE DATA AND READ BACK
    lw      t0, 0(t4)
    sw      t0, 0x100(t4)
    lw      t1, 0x100(t4)
    bne     t1, s3, fail

    # MULTIPLY AND DIVIDE
    lw      t0, 0(t4)
    mul     t1, t0, s4
    mul     t2, s3, s4
    bne     t1, t2, fail
    lw      t0, 0(t4)
    divu    t1, t0, s4
    divu    t2, s3, s4
    bne     t1, t2, fail

    # SUB-WORD LOADS
    lbu     t0, 1(t4)
    srli    t1, s3, 8
    andi    t1, t1, 0xFF
    bne     t0, t1, fail
    lh      t0, 2(t4)
    srai    t1, s3, 16
    bne     t0, t1, fail

    # LOAD AFTER LOAD
    lw      t0, 0(t4)
    lw      t1, 0(t4)
    add     t2, t0, t1
    add     t5, s3, s3
    bne     t2, t5, fail

    add     s3, s3, s4
    addi    s1, s1, 1
    bne     s1, s2, loop

    # POINTER CHASE INTO THE DTCM AND BACK
    lw      t0, 4 * TABLE_WORDS(s0)
    lw      t1, 0(t0)
    li      t2, 0x600DF00D
    bne     t1, t2, fail
    sw      s0, 4 * TABLE_WORDS + 4(s0)
    lw      t0, 4 * TABLE_WORDS + 4(s0)
    lw      t1, 0(t0)
    li      t2, 0x13579BDF
    bne     t1, t2, fail

    # JUMP THROUGH A LOADED ADDRESS
    la      t0, 2f
    sw      t0, 4 * TABLE_WORDS + 8(s0)
    lw      t1, 4 * TABLE_WORDS + 8(s0)
    jalr    zero, 0(t1)
    j       fail
2:
    li      a0, 0
    ret

fail:
    li      a0, 1
    j       gs_fail

    .data
    .balign 4
dtcm_target:
    .word   0
