#include "gs_test.h"

# Every case loads its own table word, lecc_word_<n>, at the label
# lecc_load_<n>_<load>_<offset>_<store>_<store offset>_<consumer>_<distance>.
# The test places a single-bit error in that word just before the load reads
# it, so no other access may touch a table word.

#define ADDEND      0x01234567
#define TARGET      0x3C6E9D21
#define MASK        0xFFFFFFFF

# Scratch words
#define SINK        0
#define POKE        4

    .set    lecc_n, 0

# Fail unless the register holds the value
.macro EXPECT reg, value
    li      t6, \value
    bne     \reg, t6, 8f
.endm

.macro WIDTH load
    .set    lecc_bits, 32
    .set    lecc_signed, 0
.ifc \load, lb
    .set    lecc_bits, 8
    .set    lecc_signed, 1
.endif
.ifc \load, lbu
    .set    lecc_bits, 8
.endif
.ifc \load, lh
    .set    lecc_bits, 16
    .set    lecc_signed, 1
.endif
.ifc \load, lhu
    .set    lecc_bits, 16
.endif
.endm

# Lanes of a byte or halfword store
.macro STORE_MASK store, soffset
    .set    lecc_smask, 0
.ifc \store, sb
    .set    lecc_smask, 0xFF << (8 * \soffset)
.endif
.ifc \store, sh
    .set    lecc_smask, 0xFFFF << (8 * \soffset)
.endif
.endm

# Table word, store data and the value the load must return. Sign bits of
# every lane are set in odd cases and clear in even ones.
.macro VALUES load, offset, store, soffset
    .set    lecc_w, (((lecc_n * 0x9E3779B1 + 0x3C6EF372) & 0x7F7F7F7F) | ((lecc_n & 1) * 0x80808080)) & MASK
    .set    lecc_s, ((0x80C1A2E3 ^ (lecc_n * 0x01010101)) << (8 * \soffset)) & MASK
    STORE_MASK \store, \soffset
    .set    lecc_m, ((lecc_w & ~lecc_smask) | (lecc_s & lecc_smask)) & MASK
    WIDTH   \load
    .set    lecc_e, (lecc_m >> (8 * \offset)) & ((1 << lecc_bits) - 1)
    .set    lecc_e, ((lecc_e ^ (lecc_signed << (lecc_bits - 1))) - (lecc_signed << (lecc_bits - 1))) & MASK
.endm

# Table word of the case. The address consumers take a pointer.
.macro WORD kind, label
    .pushsection .data
\label:
.ifc \kind, ld
    .word   lecc_target - 4
.else
.ifc \kind, st
    .word   lecc_poke
.else
    .word   lecc_w
.endif
.endif
    .popsection
.endm

.macro SETUP kind
.ifc \kind, br
    li      t2, lecc_e
.endif
.ifc \kind, st
    li      s4, 0x5A000000 + lecc_n
.endif
.endm

.macro CONSUME kind
.ifc \kind, alu
    add     a3, a1, s1
.endif
.ifc \kind, br
    bne     a1, t2, 8f
.endif
.ifc \kind, sd
    sw      a1, SINK(s2)
.endif
.ifc \kind, ld
    lw      a3, 4(a1)
.endif
.ifc \kind, st
    sw      s4, 0(a1)
.endif
.endm

.macro VERIFY kind
.ifc \kind, alu
    EXPECT  a3, (lecc_e + ADDEND) & MASK
.endif
.ifc \kind, sd
    lw      a3, SINK(s2)
    EXPECT  a3, lecc_e
.endif
.ifc \kind, ld
    EXPECT  a3, TARGET
.endif
.ifc \kind, st
    lw      a3, POKE(s2)
    bne     a3, s4, 8f
.endif
    j       9f

    # Code 0 would read as a pass, so the failure code is the case number plus one
8:  li      a0, lecc_n + 1
    j       gs_fail
9:
.endm

# One load of a fresh table word with its consumer at distance dist. A byte
# or halfword store to the word may go gap instructions ahead of the load.
.macro CASE load, offset, kind, dist, store=none, soffset=0, gap=0
    VALUES  \load, \offset, \store, \soffset
    WORD    \kind, lecc_word_\@
    SETUP   \kind
.ifnc \store, none
    li      t1, lecc_s >> (8 * \soffset)
    \store  t1, (4 * lecc_n + \soffset)(s0)
    .rept   \gap
    addi    s3, s3, 1
    .endr
.endif
lecc_load_\@_\load\()_\offset\()_\store\()_\soffset\()_\kind\()_\dist:
    \load   a1, (4 * lecc_n + \offset)(s0)
    .rept   \dist - 1
    addi    s3, s3, 1
    .endr
    CONSUME \kind
    VERIFY  \kind
    .set    lecc_n, lecc_n + 1
.endm

    # The case macros append the table words here, one per case. The walk
    # starts at word 0 after initialization, so the table sits 16 KiB up, out
    # of its reach while the program runs.
    .data
    .balign 4
    .space  0x4000
lecc_table:

    .text
    .global main
main:
    la      s0, lecc_table
    li      s1, ADDEND
    la      s2, lecc_scratch
    li      s3, 0

    # EVERY LOAD FORM AND OFFSET
    .irp    kind, alu, br, sd
    .irp    dist, 1, 3
    CASE    lb, 0, \kind, \dist
    CASE    lb, 1, \kind, \dist
    CASE    lb, 2, \kind, \dist
    CASE    lb, 3, \kind, \dist
    CASE    lbu, 0, \kind, \dist
    CASE    lbu, 1, \kind, \dist
    CASE    lbu, 2, \kind, \dist
    CASE    lbu, 3, \kind, \dist
    CASE    lh, 0, \kind, \dist
    CASE    lh, 2, \kind, \dist
    CASE    lhu, 0, \kind, \dist
    CASE    lhu, 2, \kind, \dist
    .endr
    .endr

    # WORD LOADS, ALSO AS AN ADDRESS
    .irp    kind, alu, br, sd, ld, st
    .irp    dist, 1, 3
    CASE    lw, 0, \kind, \dist
    .endr
    .endr

    # LANES FROM A STORE IN W OR IN THE STORE BUFFER
    CASE    lw, 0, alu, 1, sb, 0, 0
    CASE    lw, 0, br, 1, sb, 1, 1
    CASE    lw, 0, sd, 1, sb, 2, 2
    CASE    lw, 0, alu, 3, sb, 3, 3
    CASE    lw, 0, alu, 1, sh, 0, 0
    CASE    lw, 0, br, 1, sh, 2, 1
    CASE    lw, 0, sd, 3, sh, 2, 2
    CASE    lh, 0, alu, 1, sb, 1, 3
    CASE    lhu, 0, br, 1, sb, 0, 0
    CASE    lh, 2, alu, 1, sb, 3, 1
    CASE    lhu, 2, sd, 1, sb, 2, 2
    CASE    lbu, 1, alu, 1, sb, 0, 3
    CASE    lb, 0, alu, 1, sh, 2, 0
    CASE    lbu, 3, br, 1, sh, 0, 1
    CASE    lb, 3, alu, 3, sb, 2, 2
    CASE    lhu, 2, alu, 1, sh, 0, 3

    li      a0, 0
    ret

    .data
    .balign 4
lecc_target:
    .word   TARGET

    .bss
    .balign 4
lecc_scratch:
    .space  POKE
lecc_poke:
    .space  4
