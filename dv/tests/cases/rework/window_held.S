#include "gs_test.h"

#define ROUNDS  16

# Run with the core held and the image loaded over the DTCM window, so the
# table words below are window writes that precede every load of them.
    .text
    .global main
main:
    la      s0, table
    la      s1, spare
    li      s2, GS_AXI_MEM_BASE
    li      s3, ROUNDS
    li      s4, 0x0F1E2D3C

    # WINDOW DATA AFTER RUN
    lw      t0, 0(s0)
    li      t1, 0x1F2E3D4C
    li      a0, 1
    bne     t0, t1, done
    lw      t0, 4(s0)
    li      t1, 0x5B6A7988
    li      a0, 2
    bne     t0, t1, done
    lhu     t0, 10(s0)
    li      t1, 0x0000C3D2
    li      a0, 3
    bne     t0, t1, done
    lb      t0, 15(s0)
    li      t1, -0x11
    li      a0, 4
    bne     t0, t1, done

round:
    # LOAD HELD BEHIND A SLOW AXI LOAD
    sw      s4, 0(s2)
    sb      s4, 1(s1)
    lw      t2, 0(s2)
    lw      t3, 4(s0)
    add     t4, t2, t3

    # STORE TO THE HELD WORD, THEN LOADS OF IT
    addi    s4, s4, 0x35
    sw      s4, 4(s0)
    lw      t2, 0(s2)
    lw      t5, 4(s0)
    li      a0, 5
    bne     t5, s4, done
    sh      s3, 6(s0)
    lw      t2, 0(s2)
    lhu     t5, 6(s0)
    li      a0, 6
    bne     t5, s3, done

    # AXI WORD THROUGH THE HELD LOAD
    sub     t4, t4, t3
    addi    t6, s4, -0x35
    li      a0, 7
    bne     t4, t6, done

next:
    lw      s4, 4(s0)
    addi    s3, s3, -1
    bnez    s3, round

    li      t0, GS_SCRATCH
    sw      s4, 0(t0)
    fence
    li      a0, 0
done:
    ret

    .data
    .balign 16
table:
    .word   0x1F2E3D4C, 0x5B6A7988, 0xC3D2E1F0, 0xEFBEADDE
spare:
    .word   0, 0, 0, 0
