#include "gs_test.h"

#define TEST_BR(op, a, b, taken) li a1, a; li a2, b; li a3, 0; op a1, a2, 1f; j 2f; 1: li a3, 1; 2: CHECK(a3, taken)

    .text
    .global main
main:
    addi    sp, sp, -16
    sw      ra, 12(sp)

    # CONDITIONS
    TEST_BR(beq, 0x00000000, 0x00000000, 1)
    TEST_BR(beq, 0x00000001, 0x00000000, 0)
    TEST_BR(beq, 0x00000000, 0x00000001, 0)
    TEST_BR(beq, 0xffffffff, 0x00000001, 0)
    TEST_BR(beq, 0x00000001, 0xffffffff, 0)
    TEST_BR(beq, 0x80000000, 0x7fffffff, 0)
    TEST_BR(beq, 0x7fffffff, 0x80000000, 0)
    TEST_BR(beq, 0x00000005, 0x00000005, 1)
    TEST_BR(bne, 0x00000000, 0x00000000, 0)
    TEST_BR(bne, 0x00000001, 0x00000000, 1)
    TEST_BR(bne, 0x00000000, 0x00000001, 1)
    TEST_BR(bne, 0xffffffff, 0x00000001, 1)
    TEST_BR(bne, 0x00000001, 0xffffffff, 1)
    TEST_BR(bne, 0x80000000, 0x7fffffff, 1)
    TEST_BR(bne, 0x7fffffff, 0x80000000, 1)
    TEST_BR(bne, 0x00000005, 0x00000005, 0)
    TEST_BR(blt, 0x00000000, 0x00000000, 0)
    TEST_BR(blt, 0x00000001, 0x00000000, 0)
    TEST_BR(blt, 0x00000000, 0x00000001, 1)
    TEST_BR(blt, 0xffffffff, 0x00000001, 1)
    TEST_BR(blt, 0x00000001, 0xffffffff, 0)
    TEST_BR(blt, 0x80000000, 0x7fffffff, 1)
    TEST_BR(blt, 0x7fffffff, 0x80000000, 0)
    TEST_BR(blt, 0x00000005, 0x00000005, 0)
    TEST_BR(bge, 0x00000000, 0x00000000, 1)
    TEST_BR(bge, 0x00000001, 0x00000000, 1)
    TEST_BR(bge, 0x00000000, 0x00000001, 0)
    TEST_BR(bge, 0xffffffff, 0x00000001, 0)
    TEST_BR(bge, 0x00000001, 0xffffffff, 1)
    TEST_BR(bge, 0x80000000, 0x7fffffff, 0)
    TEST_BR(bge, 0x7fffffff, 0x80000000, 1)
    TEST_BR(bge, 0x00000005, 0x00000005, 1)
    TEST_BR(bltu, 0x00000000, 0x00000000, 0)
    TEST_BR(bltu, 0x00000001, 0x00000000, 0)
    TEST_BR(bltu, 0x00000000, 0x00000001, 1)
    TEST_BR(bltu, 0xffffffff, 0x00000001, 0)
    TEST_BR(bltu, 0x00000001, 0xffffffff, 1)
    TEST_BR(bltu, 0x80000000, 0x7fffffff, 0)
    TEST_BR(bltu, 0x7fffffff, 0x80000000, 1)
    TEST_BR(bltu, 0x00000005, 0x00000005, 0)
    TEST_BR(bgeu, 0x00000000, 0x00000000, 1)
    TEST_BR(bgeu, 0x00000001, 0x00000000, 1)
    TEST_BR(bgeu, 0x00000000, 0x00000001, 0)
    TEST_BR(bgeu, 0xffffffff, 0x00000001, 1)
    TEST_BR(bgeu, 0x00000001, 0xffffffff, 0)
    TEST_BR(bgeu, 0x80000000, 0x7fffffff, 1)
    TEST_BR(bgeu, 0x7fffffff, 0x80000000, 0)
    TEST_BR(bgeu, 0x00000005, 0x00000005, 1)

    # TRAINED LOOP WITH AN ALTERNATING INNER BRANCH
    li      s0, 100
    li      a3, 0
    li      a4, 0
1:  andi    a5, s0, 1
    beqz    a5, 2f
    addi    a4, a4, 1
2:  addi    a3, a3, 2
    addi    s0, s0, -1
    bnez    s0, 1b
    CHECK(a3, 200)
    CHECK(a4, 50)

    # CALLS NESTED PAST THE RETURN STACK DEPTH
    li      a3, 0
    call    nest1
    CHECK(a3, 0x6121C)
    li      a3, 0
    call    nest1
    CHECK(a3, 0x6121C)

    # RECURSION
    li      a0, 12
    call    fib
    CHECK(a0, 144)

    # INDIRECT CALLS WITH CHANGING TARGETS
    li      s0, 12
    li      s1, 0
    li      a3, 0
3:  la      a5, targets
    slli    a4, s1, 2
    add     a5, a5, a4
    lw      a5, 0(a5)
    jalr    a5
    addi    s1, s1, 1
    li      a4, 3
    bne     s1, a4, 4f
    li      s1, 0
4:  addi    s0, s0, -1
    bnez    s0, 3b
    CHECK(a3, 444)

    # RETURN TO A DIFFERENT PLACE THAN THE CALL
    la      ra, 5f
    j       6f
    FAIL_HERE
5:  li      a3, 9
    j       7f
6:  ret
7:  CHECK(a3, 9)

    # BRANCHES THAT SHARE BTB ENTRIES
    li      s0, 20
    li      a3, 0
8:  call    alias_a
    call    alias_b
    addi    s0, s0, -1
    bnez    s0, 8b
    CHECK(a3, 0x848)

    lw      ra, 12(sp)
    addi    sp, sp, 16
    li      a0, 0
    ret

    # LEAVES
nest1:
    addi    sp, sp, -16
    sw      ra, 0(sp)
    li      t0, 3
    mul     a3, a3, t0
    addi    a3, a3, 1
    call    nest2
    li      t0, 3
    mul     a3, a3, t0
    addi    a3, a3, 1
    lw      ra, 0(sp)
    addi    sp, sp, 16
    ret
nest2:
    addi    sp, sp, -16
    sw      ra, 0(sp)
    li      t0, 3
    mul     a3, a3, t0
    addi    a3, a3, 2
    call    nest3
    li      t0, 3
    mul     a3, a3, t0
    addi    a3, a3, 2
    lw      ra, 0(sp)
    addi    sp, sp, 16
    ret
nest3:
    addi    sp, sp, -16
    sw      ra, 0(sp)
    li      t0, 3
    mul     a3, a3, t0
    addi    a3, a3, 3
    call    nest4
    li      t0, 3
    mul     a3, a3, t0
    addi    a3, a3, 3
    lw      ra, 0(sp)
    addi    sp, sp, 16
    ret
nest4:
    addi    sp, sp, -16
    sw      ra, 0(sp)
    li      t0, 3
    mul     a3, a3, t0
    addi    a3, a3, 4
    call    nest5
    li      t0, 3
    mul     a3, a3, t0
    addi    a3, a3, 4
    lw      ra, 0(sp)
    addi    sp, sp, 16
    ret
nest5:
    addi    sp, sp, -16
    sw      ra, 0(sp)
    li      t0, 3
    mul     a3, a3, t0
    addi    a3, a3, 5
    call    nest6
    li      t0, 3
    mul     a3, a3, t0
    addi    a3, a3, 5
    lw      ra, 0(sp)
    addi    sp, sp, 16
    ret
nest6:
    li      t0, 3
    mul     a3, a3, t0
    addi    a3, a3, 6
    mul     a3, a3, t0
    addi    a3, a3, 6
    ret

fib:
    li      t0, 2
    blt     a0, t0, 1f
    addi    sp, sp, -16
    sw      ra, 12(sp)
    sw      a0, 8(sp)
    addi    a0, a0, -1
    call    fib
    sw      a0, 4(sp)
    lw      a0, 8(sp)
    addi    a0, a0, -2
    call    fib
    lw      t0, 4(sp)
    add     a0, a0, t0
    lw      ra, 12(sp)
    addi    sp, sp, 16
1:  ret

add_one:
    addi    a3, a3, 1
    ret
add_ten:
    addi    a3, a3, 10
    ret
add_hundred:
    addi    a3, a3, 100
    ret

    # Two leaves 256 bytes apart, so their branches index the same BTB entry.
    .balign 256
alias_a:
    andi    t0, s0, 3
    bnez    t0, 1f
    addi    a3, a3, 0x100
1:  addi    a3, a3, 0x10
    ret
    .balign 256
alias_b:
    andi    t0, s0, 3
    beqz    t0, 1f
    addi    a3, a3, 0x20
1:  addi    a3, a3, 0x2
    ret

    .data
    .balign 4
targets:
    .word   add_one, add_ten, add_hundred
