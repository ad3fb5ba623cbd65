#include "gs_test.h"

# The upset run flips a bit of a register file word at the commit of each
# <case>_arm label. Only nops sit in D between that commit and <case>_read,
# because D reads the rs1 and rs2 fields of whatever it holds.
    .option norvc

.macro PAD
    .rept   16
    addi    x0, x0, 0
    .endr
.endm

    .text
    .global main
main:
    mv      s11, ra
    li      s2, 0x13579BDF
    li      s3, 0x2468ACE0
    li      s4, 0x0F1E2D3C
    li      s5, 0x7A6B5C4D
    li      s6, 0x55AA33CC
    li      s7, 0x01234567
    li      s8, 0x89ABCDEF
    li      s9, 0xFEDCBA98
    li      a4, 0x00012345
    li      a5, 0x00000077
    la      a6, operand
    li      a7, 0
    PAD

    # TWO READERS IN A ROW
two_readers_arm:
    PAD
two_readers_read:
    add     a0, s2, s3
    xor     a1, s2, s4
    add     a7, a7, a0
    add     a7, a7, a1

    # BOTH PORTS ON ONE WORD
both_ports_arm:
    PAD
both_ports_read:
    add     a0, s3, s3
    add     a7, a7, a0

    # BOTH PORTS ON TWO UPSET WORDS
    # Port B's word is marked, and its next read writes it back unreported.
two_words_arm:
    PAD
two_words_read:
    sub     a0, s4, s5
    add     a1, s5, s6
    sub     a2, s6, s5
    add     a7, a7, a0
    add     a7, a7, a1
    add     a7, a7, a2

    # READ DURING A LOAD-USE STALL
load_use_arm:
    PAD
    lw      t0, 0(a6)
load_use_read:
    add     a0, t0, s6
    add     a7, a7, a0

    # READ DURING A MULTIPLY STALL
multiply_arm:
    PAD
    mul     t0, a4, a5
multiply_read:
    add     a0, t0, s7
    add     a7, a7, a0

    # READ WHILE A DIVIDE HOLDS D
divide_arm:
    PAD
    div     t0, a4, a5
divide_read:
    add     a0, s9, s2
    add     a7, a7, a0
    add     a7, a7, t0

    # READ OF A REGISTER SERVED BY FORWARDING
    # The port still reads the upset word while X supplies the value.
forwarded_arm:
    PAD
    addi    s8, a4, 5
forwarded_read:
    add     a0, s8, a4
    add     a7, a7, a0

    # SIGNATURE
    PAD
    li      t0, GS_SCRATCH
    sw      a7, 0(t0)
    fence
    mv      ra, s11
    li      a0, 0
    ret

    .data
    .balign 4
operand:
    .word   0x00000123
