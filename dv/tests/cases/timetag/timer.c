/* Timer interrupt from mtimecmp: delays in a spin loop and in wfi, compares written around their match, MTIE off. */
#include "gs_test.h"
#include "gs_tt.h"

#define SPINS 200000u
#define MIP_MTIP (1u << 7)

static volatile uint32_t entries;
static volatile uint32_t early;
static volatile uint64_t armed_for;

void __attribute__((interrupt("machine"), aligned(4))) timer_handler(void)
{
    uint32_t cause = gs_csr_read(mcause);
    if (cause != (GS_MCAUSE_IRQ | GS_MCAUSE_TIMER) || !(gs_csr_read(mip) & MIP_MTIP))
        gs_fail(0x500 | (cause & 0x3F));
    if (tb_mtime() < armed_for)
        early++;

    /* Read back, so the disarm has landed before mret. */
    tb_set_mtimecmp(~0ull);
    (void)TB(GS_TB_MTIMECMP_LO);
    (void)TB(GS_TB_MTIMECMP_LO);
    entries++;
}

static int wait_entries(uint32_t count)
{
    for (uint32_t spin = 0; spin < SPINS; spin++)
        if (entries >= count)
            return entries == count;
    return 0;
}

int main(void)
{
    static const uint32_t delays[] = {40, 41, 57, 100, 250, 400, 1000};
    uint32_t expected = 0;

    gs_csr_write(mtvec, (uint32_t)(uintptr_t)timer_handler);
    gs_csr_write(mie, GS_MIE_MTIE);
    gs_csr_set(mstatus, GS_MSTATUS_MIE);

    /* DELAYS IN A SPIN LOOP */
    for (uint32_t i = 0; i < sizeof delays / sizeof delays[0]; i++) {
        armed_for = tb_mtime() + delays[i];
        tb_set_mtimecmp(armed_for);
        if (!wait_entries(++expected))
            return 1;
    }

    /* COMPARE WRITTEN AROUND ITS MATCH CYCLE */
    /* Each low-word write lands a few cycles after the read, so one of these lands exactly on its match. */
    for (uint32_t offset = 0; offset < 32; offset++) {
        armed_for = 0;
        uint64_t now = tb_mtime();
        TB(GS_TB_MTIMECMP_HI) = (uint32_t)(now >> 32);
        TB(GS_TB_MTIMECMP_LO) = (uint32_t)now + offset;
        if (!wait_entries(++expected))
            return 2;
    }

    /* WFI */
    for (uint32_t i = 0; i < 4; i++) {
        armed_for = tb_mtime() + 300 + 77 * i;
        tb_set_mtimecmp(armed_for);
        __asm__ volatile("wfi");
        if (!wait_entries(++expected))
            return 3;
    }
    if (early)
        return 4;

    /* MTIE OFF: PENDING BUT NOT TAKEN */
    gs_csr_clear(mie, GS_MIE_MTIE);
    armed_for = tb_mtime() + 60;
    tb_set_mtimecmp(armed_for);
    while (tb_mtime() < armed_for + 20)
        ;
    if (!(gs_csr_read(mip) & MIP_MTIP) || entries != expected)
        return 5;
    tb_set_mtimecmp(~0ull);
    (void)TB(GS_TB_MTIMECMP_LO);
    (void)TB(GS_TB_MTIMECMP_LO);
    if (gs_csr_read(mip) & MIP_MTIP)
        return 6;

    /* TIME CSR FOLLOWS MTIME */
    uint32_t low = gs_csr_read(time);
    uint32_t mtime = TB(GS_TB_MTIME_LO);
    uint32_t high = gs_csr_read(time);
    if (!(low <= mtime + 8 && mtime <= high + 8 && high - low < 200))
        return 7;
    gs_csr_clear(mstatus, GS_MSTATUS_MIE);
    return 0;
}
