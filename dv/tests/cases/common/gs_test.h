#ifndef GS_TEST_H
#define GS_TEST_H

/* MEMORY MAP */
#define GS_ITCM_BASE        0x10000000
#define GS_DTCM_BASE        0x20000000
#define GS_LOCAL_DEV_BASE   0x03000000
#define GS_AXI_MEM_BASE     0x40000000
#define GS_AXI_DEV_BASE     0x80000000
#define GS_AXI_MEM_SLVERR   0x7FF00000
#define GS_AXI_DEV_SLVERR   0x8FFFF000

/* TEST DEVICES */
#define GS_TOHOST           0x80000000
#define GS_CONSOLE          0x80000004
#define GS_IRQ_SET          0x80000008
#define GS_IRQ_CLEAR        0x8000000C
#define GS_FIFO             0x80000010
#define GS_SCRATCH          0x80000014
#define GS_ACCESS_COUNT     0x80000018

#define GS_FIFO_FIRST       0x10000001
#define GS_FIFO_STEP        0x01010101

/* CUSTOM CSRS */
#define GS_CSR_MXIE         0x7C0
#define GS_CSR_MXIP         0xFC0
#define GS_CSR_MBUSERR      0x7C1
#define GS_CSR_MBUSERRADDR  0xFC1

#define GS_MCAUSE_IRQ       0x80000000
#define GS_MCAUSE_LINE0     16
#define GS_MCAUSE_BUSERR    48
#define GS_MCAUSE_TIMER     7
#define GS_MCAUSE_ECALL_U   8

#define GS_MIE_MEIE         (1 << 11)
#define GS_MIE_MTIE         (1 << 7)
#define GS_MSTATUS_MIE      (1 << 3)
#define GS_MSTATUS_MPIE     (1 << 7)
#define GS_MSTATUS_MPP      (3 << 11)

#ifdef __ASSEMBLER__

/* Fail with the source line as the code. t6 is the scratch register of every check. */
#define CHECK(reg, value)    li t6, value; beq reg, t6, 1f; li a0, __LINE__; j gs_fail; 1:
#define CHECK_REG(reg, other) beq reg, other, 1f; li a0, __LINE__; j gs_fail; 1:
#define FAIL_HERE            li a0, __LINE__; j gs_fail

/* Word stores of one register to consecutive words, as many as fill the store buffer */
.macro STORE_BURST base, value, count
    .set    burst_offset, 0
    .rept   \count
    sw      \value, burst_offset(\base)
    .set    burst_offset, burst_offset + 4
    .endr
.endm

#else

#include <stdint.h>

#define GS_REG(address) (*(volatile uint32_t *)(uintptr_t)(address))

#define gs_csr_read(csr) ({ uint32_t v_; __asm__ volatile("csrr %0, " #csr : "=r"(v_)); v_; })
#define gs_csr_write(csr, value) __asm__ volatile("csrw " #csr ", %0" ::"rK"(value))
#define gs_csr_set(csr, value) __asm__ volatile("csrs " #csr ", %0" ::"rK"(value))
#define gs_csr_clear(csr, value) __asm__ volatile("csrc " #csr ", %0" ::"rK"(value))

void gs_fail(uint32_t code) __attribute__((noreturn));

static inline void gs_putc(char c) { GS_REG(GS_CONSOLE) = (uint8_t)c; }

static inline void gs_puts(const char *s)
{
    while (*s)
        gs_putc(*s++);
}

static inline void gs_irq_set(uint32_t line, uint32_t delay) { GS_REG(GS_IRQ_SET) = line | (delay << 8); }
static inline void gs_irq_clear(uint32_t line) { GS_REG(GS_IRQ_CLEAR) = line; }

#endif

#endif
