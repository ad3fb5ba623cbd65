#include "gs_test.h"

    .text
    .global main
main:
    addi    sp, sp, -32
    sw      ra, 28(sp)

    # STACK-RELATIVE FORMS
    c.li    s0, 21
    c.addi4spn s1, sp, 8
    sub     a3, s1, sp
    CHECK(a3, 8)
    c.swsp  s0, 12(sp)
    c.lwsp  a3, 12(sp)
    CHECK(a3, 21)
    c.addi16sp sp, -64
    c.addi16sp sp, 64
    c.lw    a3, 4(s1)
    CHECK(a3, 21)
    c.li    a4, -7
    c.sw    a4, 0(s1)
    lw      a3, 8(sp)
    CHECK(a3, 0xFFFFFFF9)

    # IMMEDIATE FORMS
    c.li    a3, 31
    c.addi  a3, -32
    CHECK(a3, 0xFFFFFFFF)
    c.lui   a3, 0xFFFFF
    CHECK(a3, 0xFFFFF000)
    c.lui   a3, 1
    CHECK(a3, 0x1000)
    c.li    s0, -1
    c.srli  s0, 28
    CHECK(s0, 0xF)
    c.li    s0, -16
    c.srai  s0, 2
    CHECK(s0, 0xFFFFFFFC)
    c.andi  s0, 0x17
    CHECK(s0, 0x14)
    c.slli  s0, 27
    CHECK(s0, 0xA0000000)
    c.nop

    # REGISTER FORMS
    c.li    s0, 12
    c.li    s1, 10
    c.sub   s0, s1
    CHECK(s0, 2)
    c.xor   s0, s1
    CHECK(s0, 8)
    c.or    s0, s1
    CHECK(s0, 10)
    c.li    s1, 6
    c.and   s0, s1
    CHECK(s0, 2)
    c.mv    a3, s1
    c.add   a3, s0
    CHECK(a3, 8)

    # 32-BIT INSTRUCTIONS ACROSS WORD BOUNDARIES
    .balign 4
    c.nop
    .option push
    .option norvc
    li      a3, 0x5A5A5000
    addi    a3, a3, 0x5A5
    lui     a4, 0x12345
    .option pop
    CHECK(a3, 0x5A5A55A5)
    CHECK(a4, 0x12345000)
    .balign 4
    c.nop
    .option push
    .option norvc
    jal     ra, straddle_target
    .option pop
    c.addi  a3, 1
    CHECK(a3, 0x101)
    .balign 4
    c.nop
    .option push
    .option norvc
    beq     zero, zero, 3f
    .option pop
    FAIL_HERE
    .balign 4
3:  c.nop
    .option push
    .option norvc
    mul     a3, a3, a3
    .option pop
    CHECK(a3, 0x10201)

    # COMPRESSED CONTROL TRANSFERS
    c.li    s0, 0
    c.beqz  s0, 4f
    FAIL_HERE
4:  c.bnez  s0, 5f
    c.j     6f
5:  FAIL_HERE
6:  la      a5, compressed_leaf
    c.jalr  a5
    CHECK(a3, 0x5F)
    c.jal   compressed_leaf2
    CHECK(a3, 0x60)

    # LOOP OF MIXED WIDTHS THAT DRIFTS ACROSS WORDS
    c.li    s0, 9
    c.li    a3, 0
7:  c.addi  a3, 3
    .option push
    .option norvc
    addi    a3, a3, 100
    .option pop
    c.addi  s0, -1
    c.bnez  s0, 7b
    CHECK(a3, 927)

    lw      ra, 28(sp)
    addi    sp, sp, 32
    li      a0, 0
    ret

    .balign 4
    c.nop
straddle_target:
    .option push
    .option norvc
    li      a3, 0x100
    jalr    zero, 0(ra)
    .option pop

compressed_leaf:
    c.li    a3, 0x1F
    c.addi  a3, 0x18
    c.addi  a3, 0x18
    c.addi  a3, 0x10
    c.jr    ra
compressed_leaf2:
    c.addi  a3, 1
    c.jr    ra
