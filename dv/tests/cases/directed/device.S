#include "gs_test.h"

/* Device writes followed by reads of the same and of other device registers, and late returns. */

#define SCRATCH  (GS_SCRATCH - GS_AXI_DEV_BASE)
#define FIFO     (GS_FIFO - GS_AXI_DEV_BASE)
#define COUNT    (GS_ACCESS_COUNT - GS_AXI_DEV_BASE)

    .text
    .global main
main:
    li      s0, GS_AXI_DEV_BASE

    # SAME REGISTER, BACK TO BACK
    li      t1, 0xA5A50001
    sw      t1, SCRATCH(s0)
    lw      t0, SCRATCH(s0)
    CHECK_REG(t0, t1)
    li      t1, 0xA5A50002
    sw      t1, SCRATCH(s0)
    nop
    lw      t0, SCRATCH(s0)
    CHECK_REG(t0, t1)

    # SUB-WORD WRITES, THEN THE WORD
    li      t1, 0x11
    sb      t1, SCRATCH(s0)
    li      t1, 0x22
    sb      t1, SCRATCH + 1(s0)
    li      t1, 0x4433
    sh      t1, SCRATCH + 2(s0)
    lw      t0, SCRATCH(s0)
    CHECK(t0, 0x44332211)
    lbu     t0, SCRATCH + 3(s0)
    CHECK(t0, 0x44)

    # OTHER REGISTER: FIFO PUSH, SCRATCH WRITE, FIFO POP
    li      t1, 0x0BADCAFE
    sw      t1, FIFO(s0)
    li      t2, 0x12345678
    sw      t2, SCRATCH(s0)
    lw      t0, FIFO(s0)
    CHECK_REG(t0, t1)
    lw      t0, SCRATCH(s0)
    CHECK_REG(t0, t2)

    # ACCESS COUNT SEES EVERY OLDER ACCESS
    lw      s1, COUNT(s0)
    sw      zero, SCRATCH(s0)
    sw      zero, SCRATCH(s0)
    lw      t0, COUNT(s0)
    addi    t1, s1, 3
    CHECK_REG(t0, t1)
    lw      t0, FIFO(s0)
    lw      t0, COUNT(s0)
    addi    t1, s1, 5
    CHECK_REG(t0, t1)

    # YOUNGER WRITE TO THE DESTINATION OF A DEVICE LOAD
    li      t1, 0x77770000
    sw      t1, SCRATCH(s0)
    lw      t0, SCRATCH(s0)
    li      t0, 5
    CHECK(t0, 5)
    lw      t0, SCRATCH(s0)
    addi    t3, t3, 1
    addi    t0, zero, 6
    CHECK(t0, 6)
    lw      t0, FIFO(s0)
    addi    t3, t3, 1
    addi    t4, t4, 1
    mv      t0, s0
    CHECK_REG(t0, s0)
    lw      t0, SCRATCH(s0)
    lui     t0, 0x12345
    addi    t0, t0, 0x678
    CHECK(t0, 0x12345678)

    # YOUNGER MULTIPLY AND DIVIDE INTO THE SAME REGISTER
    li      t2, 3
    lw      t0, SCRATCH(s0)
    mul     t0, t2, t2
    CHECK(t0, 9)
    lw      t0, SCRATCH(s0)
    div     t0, t2, t2
    CHECK(t0, 1)

    # YOUNGER LOAD INTO THE SAME REGISTER
    la      t2, dtcm_word
    li      t1, 0x5EED5EED
    sw      t1, 0(t2)
    lw      t0, SCRATCH(s0)
    lw      t0, 0(t2)
    CHECK_REG(t0, t1)
    li      t2, GS_AXI_MEM_BASE + 0x300
    sw      t1, 0(t2)
    lw      t0, FIFO(s0)
    lw      t0, 0(t2)
    CHECK_REG(t0, t1)

    # DEVICE LOAD RESULT USED AT ONCE
    li      t1, 0x00C0FFEE
    sw      t1, SCRATCH(s0)
    lw      t0, SCRATCH(s0)
    addi    t0, t0, 1
    CHECK(t0, 0x00C0FFEF)
    lw      t0, SCRATCH(s0)
    sw      t0, SCRATCH(s0)
    lw      t2, SCRATCH(s0)
    CHECK(t2, 0x00C0FFEE)

    li      a0, 0
    ret

    .data
    .balign 4
dtcm_word:
    .word   0
