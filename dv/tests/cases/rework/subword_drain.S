#include "gs_test.h"

#define ITERATIONS  160
#define WORDS       4

# Each store is repeated on a shadow copy with full-word stores only, so the
# merge of the shadow never goes through a read-modify-write drain. s10 holds
# the distance from the buffer to its shadow.
.macro SHADOW_STORE mask, addr, value
    add     a0, \addr, s10
    andi    a1, a0, 3
    andi    a0, a0, -4
    slli    a1, a1, 3
    li      a2, \mask
    sll     a3, a2, a1
    and     a4, \value, a2
    sll     a4, a4, a1
    lw      a5, 0(a0)
    not     a3, a3
    and     a5, a5, a3
    or      a5, a5, a4
    sw      a5, 0(a0)
.endm

# Value a load of this size should return, from the shadow, into a5
.macro SHADOW_LOAD bits, signed, addr
    add     a0, \addr, s10
    andi    a1, a0, 3
    andi    a0, a0, -4
    slli    a1, a1, 3
    lw      a5, 0(a0)
    srl     a5, a5, a1
.if \bits < 32
    slli    a5, a5, 32 - \bits
.if \signed
    srai    a5, a5, 32 - \bits
.else
    srli    a5, a5, 32 - \bits
.endif
.endif
.endm

.macro SAME bits, signed, addr, seen
    SHADOW_LOAD \bits, \signed, \addr
    bne     a5, \seen, mismatch
.endm

    .text
    .global main
main:
    mv      s11, ra
    la      s0, buffer
    la      t0, shadow
    sub     s10, t0, s0
    li      s1, 0x2545F491
    li      s2, ITERATIONS

    # Both copies start equal
    li      t0, 0
1:  add     t1, s0, t0
    sw      s1, 0(t1)
    add     t1, t1, s10
    sw      s1, 0(t1)
    addi    t0, t0, 4
    li      t1, 4 * (WORDS + 2)
    bltu    t0, t1, 1b

loop:
    # NEXT RANDOM WORD
    slli    t0, s1, 13
    xor     s1, s1, t0
    srli    t0, s1, 17
    xor     s1, s1, t0
    slli    t0, s1, 5
    xor     s1, s1, t0

    # ADDRESSES
    # s3 is the word, s4 and s5 the two words after it, s6 the byte offset
    andi    t0, s1, WORDS - 1
    slli    t0, t0, 2
    add     s3, s0, t0
    addi    s4, s3, 4
    addi    s5, s3, 8
    srli    s6, s1, 4
    andi    s6, s6, 3
    srli    s7, s1, 8
    srli    s8, s1, 16

    # SAME WORD, BACK TO BACK
    add     t0, s3, s6
    xori    t1, s6, 1
    add     t1, s3, t1
    andi    t2, s6, 2
    xori    t2, t2, 2
    add     t2, s3, t2
    sb      s7, 0(t0)
    sb      s8, 0(t1)
    sh      s1, 0(t2)
    lw      a6, 0(s3)
    lbu     a7, 0(t0)
    lh      t3, 0(t2)
    SHADOW_STORE 0xFF, t0, s7
    SHADOW_STORE 0xFF, t1, s8
    SHADOW_STORE 0xFFFF, t2, s1
    SAME    32, 0, s3, a6
    SAME    8, 0, t0, a7
    SAME    16, 1, t2, t3

    # NEIGHBOURING WORDS WITH A WORD STORE BETWEEN
    sh      s7, 2(s3)
    sb      s8, 1(s4)
    sw      s1, 0(s5)
    sb      s7, 3(s4)
    lw      a6, 0(s4)
    lw      a7, 0(s3)
    lb      t3, 3(s4)
    lhu     t4, 2(s5)
    addi    t0, s3, 2
    SHADOW_STORE 0xFFFF, t0, s7
    addi    t1, s4, 1
    SHADOW_STORE 0xFF, t1, s8
    SHADOW_STORE 0xFFFFFFFF, s5, s1
    addi    t2, s4, 3
    SHADOW_STORE 0xFF, t2, s7
    SAME    32, 0, s4, a6
    SAME    32, 0, s3, a7
    SAME    8, 1, t2, t3
    addi    t0, s5, 2
    SAME    16, 0, t0, t4

    # STORES ON BOTH SIDES OF A BRANCH
    # Bit 9 picks the path, so the branch flips between iterations.
    add     t0, s3, s6
    sb      s8, 0(t0)
    andi    t1, s1, 0x200
    beqz    t1, 2f
    sh      s7, 0(s4)
    sb      s1, 1(s3)
    j       3f
2:  sw      s8, 0(s4)
    sh      s1, 2(s3)
3:  lw      a6, 0(s3)
    lhu     a7, 0(s4)
    SHADOW_STORE 0xFF, t0, s8
    andi    t1, s1, 0x200
    beqz    t1, 4f
    SHADOW_STORE 0xFFFF, s4, s7
    addi    t2, s3, 1
    SHADOW_STORE 0xFF, t2, s1
    j       5f
4:  SHADOW_STORE 0xFFFFFFFF, s4, s8
    addi    t2, s3, 2
    SHADOW_STORE 0xFFFF, t2, s1
5:  SAME    32, 0, s3, a6
    SAME    16, 0, s4, a7

    # LOAD-USE OF A MERGED WORD INTO A STORE
    sb      s7, 0(s5)
    lw      t3, 0(s5)
    sb      t3, 2(s5)
    lw      a6, 0(s5)
    SHADOW_STORE 0xFF, s5, s7
    SHADOW_LOAD 32, 0, s5
    addi    t2, s5, 2
    mv      t4, a5
    SHADOW_STORE 0xFF, t2, t4
    SAME    32, 0, s5, a6

    addi    s2, s2, -1
    bnez    s2, loop

    # WHOLE BUFFER AGAINST THE SHADOW
    li      t0, 0
6:  add     t1, s0, t0
    lw      a6, 0(t1)
    SAME    32, 0, t1, a6
    addi    t0, t0, 4
    li      t1, 4 * (WORDS + 2)
    bltu    t0, t1, 6b

    mv      ra, s11
    li      a0, 0
    ret

mismatch:
    mv      ra, s11
    li      a0, 0x55
    ret

    .bss
    .balign 16
buffer:
    .space  4 * (WORDS + 2)
    .balign 16
shadow:
    .space  4 * (WORDS + 2)
