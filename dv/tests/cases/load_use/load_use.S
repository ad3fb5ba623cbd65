#include "gs_test.h"
#include "gs_irq_sweep.h"

# A marked pair is a DTCM load at lu_load_<n> and its consumer at
# lu_use_<n>_<d>, d instructions behind it, with no other stall between.
# The load-use check times every such pair from the commit log. A label
# wh_<n> sits on the instruction that should wait in W (or M) in a held case,
# and at least one run must show it waiting.

#define WORD_DTCM   0x7F5AC396
#define WORD_STORE  0x80C1A2E3
#define TARGET      0x3C6E9D21
#define ADDEND      0x01234567
#define DIVISOR     7
#define MASK        0xFFFFFFFF

#define DEV_SCRATCH (GS_SCRATCH - GS_AXI_DEV_BASE)

# Scratch words
#define SRC         0
#define STORE_DATA  4
#define SINK        8
#define FULL        12

    .set    lu_n, 0

# Fail with the case number unless the register holds the value
.macro EXPECT reg, value
    li      t6, \value
    bne     \reg, t6, 8f
.endm

# A divide keeps X for 34 cycles, so the fetch queue is full when the case starts
.macro FILL
    divu    t5, t5, s5
.endm

# Width, sign and byte offset of a load. Sub-word offsets turn with the case number.
.macro WIDTH load
    .set    lu_bits, 32
    .set    lu_signed, 0
.ifc \load, lb
    .set    lu_bits, 8
    .set    lu_signed, 1
.endif
.ifc \load, lbu
    .set    lu_bits, 8
.endif
.ifc \load, lh
    .set    lu_bits, 16
    .set    lu_signed, 1
.endif
.ifc \load, lhu
    .set    lu_bits, 16
.endif
    .set    lu_o, lu_n & (4 - lu_bits / 8) & 3
.endm

# Source word into DTCM, the store buffer or the store in W, and its expected load
# value. The address consumers take a pointer, which only a word load gives.
.macro SOURCE load, kind, src
    .set    lu_w, (WORD_STORE ^ ((lu_n & 0x3F) * 0x01010101)) & MASK
.ifc \src, dtcm
    .set    lu_w, WORD_DTCM
.endif
    WIDTH   \load
    .set    lu_e, (lu_w >> (8 * lu_o)) & ((1 << lu_bits) - 1)
    .set    lu_e, ((lu_e ^ (lu_signed << (lu_bits - 1))) - (lu_signed << (lu_bits - 1))) & MASK
.ifc \kind, ld
    la      t1, lu_target - 4
.else
.ifc \kind, st
    addi    t1, s2, SINK
    li      s4, 0x5A000000 + lu_n
.else
    li      t1, lu_w
.endif
.endif
.ifc \kind, br
    li      t2, lu_e
.endif
.ifc \src, sb
    sw      t1, SRC(s2)
    addi    s3, s3, 1
.endif
.ifc \src, w
    sw      t1, SRC(s2)
.endif
.endm

.macro LOAD load, kind, src
.ifc \src, dtcm
.ifc \kind, ld
    lw      a1, 4(s0)
.else
.ifc \kind, st
    lw      a1, 8(s0)
.else
    \load   a1, lu_o(s0)
.endif
.endif
.else
    \load   a1, (SRC + lu_o)(s2)
.endif
.endm

.macro CONSUME kind
.ifc \kind, alu
    add     a3, a1, s1
.endif
.ifc \kind, br
    bne     a1, t2, 8f
.endif
.ifc \kind, ld
    lw      a3, 4(a1)
.endif
.ifc \kind, st
    sw      s4, 0(a1)
.endif
.ifc \kind, sd
    sw      a1, STORE_DATA(s2)
.endif
.ifc \kind, mul
    mul     a3, a1, s1
.endif
.ifc \kind, div
    divu    a3, a1, s5
.endif
.ifc \kind, csr
    csrw    mscratch, a1
.endif
.endm

.macro VERIFY kind
.ifc \kind, alu
    EXPECT  a3, (lu_e + ADDEND) & MASK
.endif
.ifc \kind, ld
    EXPECT  a3, TARGET
.endif
.ifc \kind, st
    lw      a3, SINK(s2)
    bne     a3, s4, 8f
.endif
.ifc \kind, sd
    lw      a3, STORE_DATA(s2)
    EXPECT  a3, lu_e
.endif
.ifc \kind, mul
    EXPECT  a3, (lu_e * ADDEND) & MASK
.endif
.ifc \kind, div
    EXPECT  a3, lu_e / DIVISOR
.endif
.ifc \kind, csr
    csrr    a3, mscratch
    EXPECT  a3, lu_e
.endif
.endm

# Next case: fill the fetch queue, then place the source word
.macro OPEN load, kind, src
    .set    lu_n, lu_n + 1
    FILL
    SOURCE  \load, \kind, \src
.endm

# Failure with the case number, for the checks above it
.macro TAIL
    j       9f
8:  li      a0, lu_n
    j       gs_fail
9:
.endm

.macro CLOSE kind
    VERIFY  \kind
    TAIL
.endm

# One load and one consumer at distance dist, with nothing else in the way
.macro PAIR load, kind, src, dist
    OPEN    \load, \kind, \src
lu_load_\@:
    LOAD    \load, \kind, \src
    .rept   \dist - 1
    addi    s3, s3, 1
    .endr
lu_use_\@_\dist:
    CONSUME \kind
    CLOSE   \kind
.endm

# W HOLDERS
# A device load waits in W until the interval before it has committed. A PMP
# address write waits the same way. The seventeenth store in a row waits for
# a free store buffer entry, once a device load has started a fresh interval.
# Behind a device load the journal fills after its slot and seven writes, so
# the eighth waits until the read returns.
.macro HOLDER what
.ifc \what, axi
wh_\@:
    lw      tp, 0(s9)
.endif
.ifc \what, dev
wh_\@:
    lw      tp, DEV_SCRATCH(s10)
.endif
.ifc \what, pmp
wh_\@:
    csrw    pmpaddr0, s1
.endif
.ifc \what, full
    lw      tp, DEV_SCRATCH(s10)
    addi    tp, tp, 0
    .rept   16
    sw      s1, FULL(s2)
    .endr
wh_\@:
    sw      s1, FULL(s2)
.endif
.ifc \what, journal
    lw      tp, DEV_SCRATCH(s10)
    .rept   7
    addi    s3, s3, 1
    .endr
wh_\@:
    addi    s3, s3, 1
.endif
.endm

# The load itself waits in W on the full journal, with its consumer in X
.macro JOURNAL_LOAD load, kind
    OPEN    \load, \kind, dtcm
    lw      tp, DEV_SCRATCH(s10)
    .rept   7
    addi    s3, s3, 1
    .endr
wh_\@:
    LOAD    \load, \kind, dtcm
    CONSUME \kind
    CLOSE   \kind
.endm

# A holder ahead of the load (consumer in D, X empty) or between the load and
# its consumer (consumer in X)
.macro HELD load, kind, what, order
    OPEN    \load, \kind, dtcm
.ifc \order, ahead
    HOLDER  \what
    LOAD    \load, \kind, dtcm
.else
    LOAD    \load, \kind, dtcm
    HOLDER  \what
.endif
    CONSUME \kind
    CLOSE   \kind
.endm

# An interrupt taken at lu_irq_<name>_held right after the load has committed
# finds the consumer in X. The earliest line of a sweep comes a few cycles
# after its body starts, so each body begins with eight fillers. The line
# handler uses t5 and t6.
.macro BODY_divide_use
    .rept   8
    addi    s3, s3, 1
    .endr
lu_irq_divide_load:
    lw      a1, 0(s6)
lu_irq_divide_held:
    divu    a3, a1, s7
    li      t3, WORD_DTCM / DIVISOR
    bne     a3, t3, fail
.endm

.macro BODY_axi_use
    .rept   8
    addi    s3, s3, 1
    .endr
lu_irq_axi_load:
    lw      a1, 0(s6)
lu_irq_axi_held:
    lw      t1, 0(s1)
    add     a3, a1, s7
    li      t3, WORD_DTCM + DIVISOR
    bne     a3, t3, fail
.endm

    .text
    .global main
main:
    mv      s11, ra
    la      s0, lu_table
    li      s1, ADDEND
    la      s2, lu_scratch
    li      s3, 0
    li      s5, DIVISOR
    li      s8, 1
    li      s9, GS_AXI_MEM_BASE + 0x100
    li      s10, GS_AXI_DEV_BASE
    li      t5, 0x10000
    sw      s0, 0(s9)
    sw      s10, DEV_SCRATCH(s10)
    fence

    # EVERY CONSUMER AT DISTANCE ONE TO THREE
    .irp    load, lb, lbu, lh, lhu, lw
    .irp    kind, alu, br, sd, mul, div, csr
    .irp    src, dtcm, sb, w
    .irp    dist, 1, 2, 3
    PAIR    \load, \kind, \src, \dist
    .endr
    .endr
    .endr
    .endr

    # LOAD AND STORE ADDRESSES
    .irp    kind, ld, st
    .irp    src, dtcm, sb, w
    .irp    dist, 1, 2, 3
    PAIR    lw, \kind, \src, \dist
    .endr
    .endr
    .endr

    # TWO LOADS, THEN A USE OF BOTH (one from W, one from M)
    .set    lu_n, lu_n + 1
    FILL
    lw      a1, 0(s0)
lu_load_two_loads:
    lw      a2, 12(s0)
lu_use_two_loads_1:
    add     a3, a1, a2
    EXPECT  a3, (WORD_DTCM + TARGET) & MASK
    TAIL

    .set    lu_n, lu_n + 1
    FILL
    li      t1, WORD_STORE
    sw      t1, SRC(s2)
    lhu     a1, 2(s0)
lu_load_two_stored:
    lb      a2, (SRC + 3)(s2)
lu_use_two_stored_1:
    sub     a3, a2, a1
    EXPECT  a3, ((((WORD_STORE >> 24) ^ 0x80) - 0x80) - (WORD_DTCM >> 16)) & MASK
    TAIL

    # BOTH OPERANDS FROM ONE LOAD, ADDRESS AND DATA FROM TWO
    .set    lu_n, lu_n + 1
    FILL
lu_load_same_operands:
    lw      a1, 0(s0)
lu_use_same_operands_1:
    add     a3, a1, a1
    EXPECT  a3, (2 * WORD_DTCM) & MASK
    TAIL

    .set    lu_n, lu_n + 1
    FILL
lu_load_self_store:
    lw      a1, 8(s0)
lu_use_self_store_1:
    sw      a1, 0(a1)
    lw      a3, SINK(s2)
    addi    t1, s2, SINK
    bne     a3, t1, 8f
    TAIL

    .set    lu_n, lu_n + 1
    FILL
    lw      a1, 8(s0)
lu_load_address_data:
    lh      a2, 2(s0)
lu_use_address_data_1:
    sw      a2, 0(a1)
    lw      a3, SINK(s2)
    EXPECT  a3, WORD_DTCM >> 16
    TAIL

    .set    lu_n, lu_n + 1
    FILL
    lh      a2, 0(s0)
lu_load_data_address:
    lw      a1, 8(s0)
lu_use_data_address_1:
    sw      a2, 0(a1)
    lw      a3, SINK(s2)
    EXPECT  a3, ((WORD_DTCM & 0xFFFF) - 0x10000) & MASK
    TAIL

    # The planted copy of the cycle check replaces this filler
    .set    lu_n, lu_n + 1
    FILL
    lw      a1, 0(s0)
lu_load_two_spaced:
    lw      a2, 12(s0)
    addi    s3, s3, 1
lu_use_two_spaced_2:
    xor     a3, a1, a2
    EXPECT  a3, WORD_DTCM ^ TARGET
    TAIL

    # CONSUMER HELD IN X OR D
    .irp    kind, alu, br, sd, mul, div, csr
    .irp    what, axi, dev, pmp
    .irp    order, ahead, between
    HELD    lw, \kind, \what, \order
    HELD    lh, \kind, \what, \order
    .endr
    .endr
    .irp    what, full, journal
    HELD    lbu, \kind, \what, ahead
    .endr
    JOURNAL_LOAD lw, \kind
    JOURNAL_LOAD lb, \kind
    .endr
    HELD    lw, ld, axi, between
    HELD    lw, ld, dev, ahead
    HELD    lw, st, journal, ahead
    JOURNAL_LOAD lw, ld

    # ROLLBACK WITH THE CONSUMER IN X
    # The upset run puts two bad bits into s6 at the commit of rb_base_arm and
    # into s7 at the commit of rb_operand_arm. Four instructions pass D in between.
    la      s6, lu_table
    li      s7, ADDEND
    FILL
rb_base_arm:
    .rept   4
    addi    s3, s3, 1
    .endr
rb_base_load:
    lw      a1, 0(s6)
    divu    a3, a1, s5
    EXPECT  a3, WORD_DTCM / DIVISOR
    FILL
rb_operand_arm:
    .rept   4
    addi    s3, s3, 1
    .endr
    lw      a1, 0(s0)
rb_operand_use:
    add     a3, a1, s7
    EXPECT  a3, (WORD_DTCM + ADDEND) & MASK

    # The third upset run puts two bad bits into a1 at the commit of
    # rb_marked_arm. Every reader of a1 below takes the value of a younger
    # load, so nothing rolls back.
    FILL
rb_marked_arm:
    .rept   4
    addi    s3, s3, 1
    .endr
    lw      a1, 0(s0)
    add     a3, a1, s1
    EXPECT  a3, (WORD_DTCM + ADDEND) & MASK
    lw      a1, 12(s0)
    addi    s3, s3, 1
    xor     a3, a1, s1
    EXPECT  a3, TARGET ^ ADDEND
    j       9f
8:  li      a0, 0x7FF
    j       gs_fail
9:

    # INTERRUPTS AROUND A HELD CONSUMER
    la      s6, lu_table
    li      s7, DIVISOR
    SWEEP_START
    SCENARIO divide_use, 0
    SCENARIO axi_use, 0
    mv      ra, s11
    SWEEP_END 2

    .data
    .balign 4
lu_table:
    .word   WORD_DTCM
    .word   lu_target - 4
    .word   lu_scratch + SINK
lu_target:
    .word   TARGET
lu_scratch:
    .space  16
