/* Control loop driven by periodic interrupts on four lines, with line 0 nested into the lowest-priority handler. */
#include <stdint.h>

#include "gs_test.h"
#include "gs_tt.h"

#define LINES 5
#define NEST_LINE 0
#define NEST_WAIT 2000

/* Line 0 is raised only from inside the line 4 handler. */
static const uint32_t period[LINES] = {5, 150, 230, 310, 90};
static const uint32_t target[LINES] = {6, 24, 14, 10, 6};

static volatile uint32_t count[LINES];
static volatile uint32_t depth;
static volatile uint32_t max_depth;
static volatile uint32_t pops;
static volatile uint32_t pop_sum;
static volatile uint32_t pushed_sum;
static volatile uint32_t scratch_errors;
static volatile uint32_t fifo_errors;
static volatile uint32_t nested_seen;

/* The timer ticks on its own period and each tick schedules one time-tagged edge. */
#define TICKS 16
#define TICK_PERIOD 1100u
#define TICK_LEAD 600u

static volatile uint32_t ticks;
static volatile uint64_t next_tick;
static volatile uint32_t late_ticks;

/* Each tick that sees a new PPS edge checks the step armed for it and arms the
   next one. A step goes back by up to STEP_BACK cycles from the time read
   before arming, so it can delay a pending entry but never skip one. */
#define STEP_BACK 192u
#define STEP_SETTLE 20000u

static volatile uint32_t pps_seen;
static volatile uint32_t step_armed;
static volatile uint64_t step_value;
static volatile uint64_t step_armed_at;
static volatile uint32_t steps_taken;
static volatile uint32_t step_errors;

static void pps_discipline(void)
{
    uint32_t count = tb_pps_count();
    if (count == pps_seen)
        return;
    pps_seen = count;

    /* CHECK THE STEP */
    if (step_armed) {
        uint64_t capture = tb_capture();
        uint64_t now = tb_now();
        if (TB(GS_TB_STEP_CTRL) != 0 || capture < step_armed_at || now < step_value ||
            now - step_value > STEP_SETTLE)
            step_errors++;
        steps_taken++;
    }

    /* ARM THE NEXT */
    step_armed_at = tb_now();
    step_value = step_armed_at - STEP_BACK * (steps_taken & 3);
    tb_arm_step(step_value);
    step_armed = 1;
}

static void timer_tick(void)
{
    uint64_t now = tb_mtime();
    if (now < next_tick)
        late_ticks++;
    tt_push(ticks % GS_TT_CHANNELS, tb_now() + TICK_LEAD, (ticks / GS_TT_CHANNELS + 1) & 1);
    pps_discipline();
    ticks++;
    next_tick += TICK_PERIOD;
    if (ticks < TICKS)
        tb_set_mtimecmp(next_tick);
    else
        tb_set_mtimecmp(~0ull);
    (void)TB(GS_TB_MTIMECMP_LO);
}

static uint32_t fifo_pop(void)
{
    uint32_t value = GS_REG(GS_FIFO);
    pops++;
    pop_sum += value;
    return value;
}

static void service(uint32_t line)
{
    switch (line) {
    case NEST_LINE:
        break;
    case 1:
        fifo_pop();
        break;
    case 2: {
        uint32_t stamp = 0xC0DE0000u | count[2];
        GS_REG(GS_SCRATCH) = stamp;
        if (GS_REG(GS_SCRATCH) != stamp)
            scratch_errors++;
        break;
    }
    case 3: {
        /* A pushed value comes back on the next pop, so no other handler may pop in between. */
        uint32_t value = 0xA5000000u | count[3];
        GS_REG(GS_FIFO) = value;
        pushed_sum += value;
        if (fifo_pop() != value)
            fifo_errors++;
        break;
    }
    default: {
        /* Open a nesting window and force line 0 into it. */
        uint32_t before = count[NEST_LINE];
        gs_csr_write(0x7C0, 1u << NEST_LINE);
        gs_irq_set(NEST_LINE, period[NEST_LINE]);
        gs_csr_set(mstatus, GS_MSTATUS_MIE);
        for (int i = 0; i < NEST_WAIT && count[NEST_LINE] == before; i++)
            __asm__ volatile("nop");
        gs_csr_clear(mstatus, GS_MSTATUS_MIE);
        if (count[NEST_LINE] != before)
            nested_seen++;
        break;
    }
    }
}

void __attribute__((interrupt("machine"), aligned(4))) irq_handler(void)
{
    uint32_t cause = gs_csr_read(mcause);
    uint32_t epc = gs_csr_read(mepc);
    uint32_t status = gs_csr_read(mstatus);
    uint32_t enables = gs_csr_read(0x7C0);

    if (cause == (GS_MCAUSE_IRQ | GS_MCAUSE_TIMER)) {
        timer_tick();
        gs_csr_write(mepc, epc);
        gs_csr_write(mstatus, status);
        return;
    }
    if ((cause & GS_MCAUSE_IRQ) == 0 || (cause & 0x3F) < GS_MCAUSE_LINE0 || (cause & 0x3F) >= GS_MCAUSE_LINE0 + LINES)
        gs_fail(0x500 | (cause & 0x3F));
    uint32_t line = (cause & 0x3F) - GS_MCAUSE_LINE0;

    depth++;
    if (depth > max_depth)
        max_depth = depth;

    /* Clear the line and read a device so that the clear has landed before mret. */
    gs_irq_clear(line);
    (void)GS_REG(GS_ACCESS_COUNT);

    count[line]++;
    service(line);
    if (line != NEST_LINE && count[line] < target[line])
        gs_irq_set(line, period[line]);

    depth--;
    gs_csr_write(0x7C0, enables);
    gs_csr_write(mepc, epc);
    gs_csr_write(mstatus, status);
}

static int32_t plant_step(int32_t state, int32_t command)
{
    return state + ((command - state) >> 3);
}

int main(void)
{
    gs_csr_write(mtvec, (uint32_t)(uintptr_t)irq_handler);
    gs_csr_write(0x7C0, (1u << LINES) - 1);
    gs_csr_write(mie, GS_MIE_MEIE | GS_MIE_MTIE);
    ticks = late_ticks = 0;
    pps_seen = tb_pps_count();
    tt_clear_flags(0xFFFF);
    next_tick = tb_mtime() + TICK_PERIOD;
    tb_set_mtimecmp(next_tick);
    for (uint32_t line = 1; line < LINES; line++)
        gs_irq_set(line, period[line]);
    gs_csr_set(mstatus, GS_MSTATUS_MIE);

    /* CONTROL LOOP */
    int32_t state = 0, integral = 0;
    uint32_t iterations = 0;
    for (;;) {
        int32_t error = 1000 - state;
        integral += error;
        int32_t command = error * 3 + (integral >> 4);
        state = plant_step(state, command);
        iterations++;

        uint32_t done = ticks >= TICKS;
        for (uint32_t line = 0; line < LINES; line++)
            done &= count[line] >= target[line];
        if (done)
            break;
        if ((iterations & 7) == 0)
            __asm__ volatile("wfi");
    }
    gs_csr_clear(mstatus, GS_MSTATUS_MIE);

    /* CHECKS */
    for (uint32_t line = 0; line < LINES; line++)
        if (count[line] != target[line])
            return 1 + line;
    if (nested_seen != target[4] || max_depth != 2)
        return 10;
    if (scratch_errors || fifo_errors)
        return 11;
    if (ticks != TICKS || late_ticks)
        return 13;
    if (step_errors)
        return 16;
    for (uint32_t channel = 0; channel < GS_TT_CHANNELS; channel++)
        if (!tt_wait_empty(channel, 100000u))
            return 14;
    if (tt_levels() != 0 || tt_flags() != 0)
        return 15;

    /* Generated pops follow 0x1000_0001 + k * 0x0101_0101, pushed values return once each. */
    uint32_t generated = pops - target[3];
    uint32_t expected = pushed_sum;
    for (uint32_t k = 0; k < generated; k++)
        expected += GS_FIFO_FIRST + k * GS_FIFO_STEP;
    if (pop_sum != expected)
        return 12;
    return 0;
}
