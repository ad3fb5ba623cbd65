/* A timer match placed by the test around a rollback, so the interrupt is taken while the core restores. */
#include "gs_test.h"
#include "gs_tt.h"

#define SPINS 200000u

volatile uint32_t timer_delay = 600;  /* cycles from the mtime read to the match, set per run */
static volatile uint32_t entries;

void __attribute__((interrupt("machine"), aligned(4))) timer_handler(void)
{
    uint32_t cause = gs_csr_read(mcause);
    if (cause != (GS_MCAUSE_IRQ | GS_MCAUSE_TIMER))
        gs_fail(0x500 | (cause & 0x3F));
    tb_set_mtimecmp(~0ull);
    (void)TB(GS_TB_MTIMECMP_LO);
    (void)TB(GS_TB_MTIMECMP_LO);
    entries++;
}

int main(void)
{
    gs_csr_write(mtvec, (uint32_t)(uintptr_t)timer_handler);
    gs_csr_write(mie, GS_MIE_MTIE);
    gs_csr_set(mstatus, GS_MSTATUS_MIE);

    uint32_t now = TB(GS_TB_MTIME_LO);
    TB(GS_TB_MTIMECMP_HI) = 0;
    TB(GS_TB_MTIMECMP_LO) = now + timer_delay;

    /* REGISTER READS FOR THE UPSET */
    uint32_t sum = rollback_reads();
    if (sum != 0x1234u * 10)
        return 1;

    for (uint32_t spin = 0; spin < SPINS && entries == 0; spin++)
        ;
    gs_csr_clear(mstatus, GS_MSTATUS_MIE);
    return entries == 1 ? 0 : 2;
}
