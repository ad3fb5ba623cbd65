#include "gs_test.h"

/*
 * A wfi waits in W with two stores to one DTCM word and a fence fetched
 * behind it when the watchdog raises the fatal error. The interrupt line
 * rises later with mstatus.MIE clear, which would wake the wfi without a
 * trap, and the fence would then release the stores over the window write.
 */
#define LINE      3
#define DELAY     2000
#define WORD      (GS_DTCM_BASE + 4 * 200)
#define IRQ_SET   (GS_IRQ_SET - GS_AXI_DEV_BASE)

    .text
    .global main
main:
    li      t0, 1 << LINE
    csrw    GS_CSR_MXIE, t0
    li      t0, GS_MIE_MEIE
    csrw    mie, t0
    li      s0, GS_AXI_DEV_BASE
    li      s1, WORD
    li      t1, 0x5A5A0000
    sw      t1, 0(s1)

    li      t0, (DELAY << 8) | LINE
    sw      t0, IRQ_SET(s0)
    wfi
    addi    t1, t1, 1
    sw      t1, 0(s1)
    sw      t1, 0(s1)
    fence
    li      a0, 0
    ret
