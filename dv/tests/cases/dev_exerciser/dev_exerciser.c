/* Device and AXI memory traffic whose order and count are checked by the program itself. */
#include <stdint.h>

#include "gs_test.h"
#include "gs_tt.h"

#define AXI_WORDS 32
#define WAKE_LINE 5

static uint32_t device_accesses;  /* device accesses made so far, ACCESS_COUNT included */

static uint32_t device_read(uint32_t address)
{
    device_accesses++;
    return GS_REG(address);
}

static void device_write(uint32_t address, uint32_t value)
{
    device_accesses++;
    GS_REG(address) = value;
}

static uint32_t generated_pops;

static uint32_t next_generated(void)
{
    return GS_FIFO_FIRST + generated_pops++ * GS_FIFO_STEP;
}

/* A forward step to just under the 2^33 boundary is armed at the start, and
   the outputs are programmed once it has been taken, because an entry pending
   at a forward step would be skipped. A backward step is armed over the
   pending entries. Without PPS the waits run out and no step is taken. */
#define MISSION_TIME 0x1FFFFF800ull
#define STEP_BACK 400u
#define PPS_POLLS 1000u
#define STEP_SETTLE 20000u

static uint32_t step_taken(uint32_t count, uint64_t armed_at, uint64_t value)
{
    if (tb_wait_pps(count, PPS_POLLS) == count)
        return 1;
    uint64_t capture = tb_capture();
    uint64_t now = tb_now();
    return TB(GS_TB_STEP_CTRL) == 0 && capture >= armed_at && now >= value && now - value <= STEP_SETTLE;
}

int main(void)
{
    volatile uint32_t *axi = (volatile uint32_t *)GS_AXI_MEM_BASE;
    volatile uint8_t *axi_bytes = (volatile uint8_t *)GS_AXI_MEM_BASE;
    volatile uint16_t *axi_halves = (volatile uint16_t *)GS_AXI_MEM_BASE;

    uint32_t pps_count = tb_pps_count();
    uint64_t armed_at = tb_now();
    tb_arm_step(MISSION_TIME);

    /* WRITE THEN READ, SAME AND OTHER REGISTERS */
    device_write(GS_SCRATCH, 0x12345678u);
    if (device_read(GS_SCRATCH) != 0x12345678u)
        return 1;
    device_write(GS_SCRATCH, 0x0BADF00Du);
    if (device_read(GS_ACCESS_COUNT) != device_accesses - 1)
        return 2;
    if (device_read(GS_SCRATCH) != 0x0BADF00Du)
        return 3;
    device_accesses++;
    *(volatile uint8_t *)(GS_SCRATCH + 2) = 0xEE;
    device_accesses++;
    *(volatile uint16_t *)GS_SCRATCH = 0x4411;
    if (device_read(GS_SCRATCH) != 0x0BEE4411u)
        return 4;

    /* FIFO ORDER */
    for (int i = 0; i < 5; i++)
        if (device_read(GS_FIFO) != next_generated())
            return 5;
    device_write(GS_FIFO, 0xAAAA0001u);
    device_write(GS_FIFO, 0xAAAA0002u);
    device_write(GS_SCRATCH, 7);
    device_write(GS_FIFO, 0xAAAA0003u);
    if (device_read(GS_FIFO) != 0xAAAA0001u)
        return 6;
    if (device_read(GS_FIFO) != 0xAAAA0002u)
        return 7;
    if (device_read(GS_FIFO) != 0xAAAA0003u)
        return 8;
    if (device_read(GS_FIFO) != next_generated())
        return 9;

    /* AXI MEMORY MIXED WITH DEVICE TRAFFIC */
    for (uint32_t i = 0; i < AXI_WORDS; i++) {
        axi[i] = 0x5A000000u | i;
        device_write(GS_SCRATCH, i);
        if (axi[i] != (0x5A000000u | i))
            return 10;
        uint32_t popped = device_read(GS_FIFO);
        axi[AXI_WORDS + i] = popped;
        if (popped != next_generated())
            return 11;
    }
    uint32_t sum = 0;
    for (uint32_t i = 0; i < AXI_WORDS; i++)
        sum += axi[i] + axi[AXI_WORDS + i];
    uint32_t expected = 0;
    for (uint32_t i = 0; i < AXI_WORDS; i++)
        expected += (0x5A000000u | i) + GS_FIFO_FIRST + (i + 6) * GS_FIFO_STEP;
    if (sum != expected)
        return 12;
    if (device_read(GS_SCRATCH) != AXI_WORDS - 1)
        return 13;

    /* SUB-WORD STORES TO AXI MEMORY, THEN LOADS OF THE SAME WORD */
    axi[100] = 0;
    axi_bytes[401] = 0x11;
    if (axi[100] != 0x00001100u)
        return 14;
    axi_halves[201] = 0x2233;
    if (axi_bytes[403] != 0x22 || axi[100] != 0x22331100u)
        return 15;
    axi_bytes[400] = 0x44;
    axi_bytes[400] = 0x55;
    if (axi[100] != 0x22331155u)
        return 16;

    /* FENCE BETWEEN DEVICE AND MEMORY ACCESSES */
    device_write(GS_SCRATCH, 0xFE11CE00u);
    __asm__ volatile("fence" ::: "memory");
    axi[101] = device_read(GS_SCRATCH);
    __asm__ volatile("fence" ::: "memory");
    if (axi[101] != 0xFE11CE00u)
        return 17;

    /* WFI WOKEN BY A LINE WITH INTERRUPTS DISABLED */
    gs_csr_write(0x7C0, 1u << WAKE_LINE);
    gs_csr_write(mie, GS_MIE_MEIE);
    device_write(GS_IRQ_SET, WAKE_LINE | (40u << 8));
    __asm__ volatile("wfi");
    if (gs_csr_read(0xFC0) != 1u << WAKE_LINE)
        return 18;
    device_write(GS_IRQ_CLEAR, WAKE_LINE);
    (void)device_read(GS_SCRATCH);
    gs_csr_write(0x7C0, 0);

    /* TIME-TAGGED OUTPUTS BETWEEN AXI DEVICE ACCESSES */
    /* Local device accesses do not count for ACCESS_COUNT. */
    if (!step_taken(pps_count, armed_at, MISSION_TIME))
        return 23;
    pps_count = tb_pps_count();
    uint64_t start = tb_now() + 1500;
    for (uint32_t channel = 0; channel < GS_TT_CHANNELS; channel++) {
        tt_push(channel, start + 40 * channel, 1);
        device_write(GS_SCRATCH, channel);
        tt_push(channel, start + 40 * channel + 3 + channel, 0);
        if (device_read(GS_FIFO) != next_generated())
            return 20;
    }
    armed_at = tb_now();
    tb_arm_step(armed_at - STEP_BACK);
    for (uint32_t channel = 0; channel < GS_TT_CHANNELS; channel++)
        if (!tt_wait_empty(channel, 100000u))
            return 21;
    if (tt_levels() != 0 || tt_flags() != 0)
        return 22;
    if (!step_taken(pps_count, armed_at, armed_at - STEP_BACK))
        return 24;

    /* EVERY ACCESS COUNTED ONCE */
    if (device_read(GS_ACCESS_COUNT) != device_accesses - 1)
        return 19;
    return 0;
}
