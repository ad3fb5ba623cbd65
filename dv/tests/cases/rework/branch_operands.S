#include "gs_test.h"

#define PAIRS       14
#define JALR_ROUNDS 12

# The ALU's own compare of the branch operands, into t3
.macro EXPECTED br, a, b
.ifc \br, beq
    xor     t3, \a, \b
    seqz    t3, t3
.endif
.ifc \br, bne
    xor     t3, \a, \b
    snez    t3, t3
.endif
.ifc \br, blt
    slt     t3, \a, \b
.endif
.ifc \br, bge
    slt     t3, \a, \b
    xori    t3, t3, 1
.endif
.ifc \br, bltu
    sltu    t3, \a, \b
.endif
.ifc \br, bgeu
    sltu    t3, \a, \b
    xori    t3, t3, 1
.endif
.endm

# Branch outcome into t4, which must be set to 1 before the operands are formed
.macro OUTCOME br, a, b
    \br     \a, \b, .Ltaken\@
    li      t4, 0
.Ltaken\@:
    EXPECTED \br, \a, \b
    add     s4, s4, t4
    bne     t3, t4, branch_fail
.endm

# Every pair in both orders. The operands come from a load right before the
# branch (load-use), from an ALU result in X, and from the register file.
.macro BRANCH_SWEEP br
    la      s2, pairs
    li      s3, PAIRS
.Lpair\@:
    li      t4, 1
    lw      a1, 0(s2)
    lw      a2, 4(s2)
    OUTCOME \br, a1, a2

    li      t4, 1
    lw      a2, 0(s2)
    lw      a1, 4(s2)
    OUTCOME \br, a1, a2

    lw      t0, 0(s2)
    lw      a1, 4(s2)
    li      t4, 1
    xor     a2, t0, zero
    OUTCOME \br, a2, a1

    lw      t0, 0(s2)
    lw      t1, 4(s2)
    addi    a1, t0, 0
    li      t4, 1
    nop
    nop
    nop
    OUTCOME \br, t1, a1

    addi    s2, s2, 8
    addi    s3, s3, -1
    bnez    s3, .Lpair\@
.endm

# JALR to pad + k (s5) through rs1 = pad + k - imm, once with rs1 from the ALU
# in X and once with rs1 loaded right before the jump
.macro JALR_PAIR imm
    li      t0, \imm
    sub     a1, s5, t0
    jalr    ra, \imm(a1)
    sw      a1, 0(s7)
    lw      a2, 0(s7)
    jalr    ra, \imm(a2)
.endm

    .text
    .global main
main:
    mv      s11, ra
    li      s4, 0

    # BRANCH COMPARES
    BRANCH_SWEEP beq
    BRANCH_SWEEP bne
    BRANCH_SWEEP blt
    BRANCH_SWEEP bge
    BRANCH_SWEEP bltu
    BRANCH_SWEEP bgeu
    # Each pair is taken twelve times over the six conditions and four forms
    li      t0, 12 * PAIRS
    bne     s4, t0, taken_count_fail

    # JALR TARGET PATTERNS
    # k = s8 mod 4 is the low two bits of rs1 + imm. Targets with bit 1 set
    # land on the second parcel of the pad, so each jump alternates between
    # two targets that differ in bit 1 alone, from round to round.
    li      a5, 0
    li      a6, 0
    li      s8, JALR_ROUNDS
    la      s7, jalr_word
jalr_round:
    andi    s6, s8, 3
    la      s5, pad
    add     s5, s5, s6
    JALR_PAIR 0
    JALR_PAIR 1
    JALR_PAIR -1
    JALR_PAIR 2
    JALR_PAIR -2
    JALR_PAIR 3
    JALR_PAIR 2047
    JALR_PAIR -2048
    JALR_PAIR -1365
    mv      a1, s5
    c.jalr  a1
    addi    s8, s8, -1
    bnez    s8, jalr_round

    # Nineteen jumps a round. Rounds with k = 0 or 1 (six of twelve) run
    # both parcels of the pad, the others only the second.
    li      t0, 19 * 6
    bne     a5, t0, jalr_fail
    li      t0, 19 * JALR_ROUNDS
    bne     a6, t0, jalr_fail

    # DIRECTION FLIPS
    # The inner loop branch is taken i - 1 times and then falls through, and
    # the parity branch alternates every iteration.
    li      s2, 1
    li      s3, 0
    li      s4, 0
outer:
    mv      t0, s2
inner:
    addi    s3, s3, 1
    andi    t1, s3, 1
    beqz    t1, even
    addi    s4, s4, 3
even:
    addi    t0, t0, -1
    bnez    t0, inner
    addi    s2, s2, 1
    li      t1, 10
    bltu    s2, t1, outer
    li      t0, 45
    bne     s3, t0, flip_fail
    li      t0, 23 * 3
    bne     s4, t0, flip_fail

    # LINK THROUGH A FORWARDED RETURN ADDRESS
    la      t0, callee
    jalr    ra, 0(t0)
    li      t1, 0x5A5A
    bne     a0, t1, flip_fail

    mv      ra, s11
    li      a0, 0
    ret

branch_fail:
    li      a0, 1
    j       fail_out
taken_count_fail:
    li      a0, 2
    j       fail_out
jalr_fail:
    li      a0, 3
    j       fail_out
flip_fail:
    li      a0, 4
fail_out:
    mv      ra, s11
    ret

    # Return through a link register loaded right before the jump
callee:
    addi    sp, sp, -4
    sw      ra, 0(sp)
    li      a0, 0x5A5A
    lw      ra, 0(sp)
    addi    sp, sp, 4
    jr      ra

    .balign 4
pad:
    c.addi  a5, 1
    c.addi  a6, 1
    c.jr    ra

    .data
    .balign 4
# Operand pairs that differ only in bit 31 or bit 0, and equal pairs
pairs:
    .word   0x80000000, 0x00000000
    .word   0x7FFFFFFF, 0xFFFFFFFF
    .word   0x00000001, 0x00000000
    .word   0xFFFFFFFF, 0xFFFFFFFE
    .word   0x80000001, 0x80000000
    .word   0x80000001, 0x00000001
    .word   0x7FFFFFFE, 0x7FFFFFFF
    .word   0x00000000, 0x00000000
    .word   0xFFFFFFFF, 0xFFFFFFFF
    .word   0x80000000, 0x80000000
    .word   0x7FFFFFFF, 0x7FFFFFFF
    .word   0x12345678, 0x92345678
    .word   0x5555AAAB, 0x5555AAAA
    .word   0xC0000000, 0x40000000
jalr_word:
    .word   0
