/* Goldsinny-TMR software view: memory map, custom CSRs and interrupt causes. */
#ifndef GS_REGS_H
#define GS_REGS_H

/* MEMORY MAP */
#define GS_ITCM_BASE          0x10000000u
#define GS_ITCM_SIZE          0x00010000u
#define GS_DTCM_BASE          0x20000000u
#define GS_DTCM_SIZE          0x00010000u
#define GS_LDEV_BASE          0x03000000u
#define GS_LDEV_SIZE          0x00010000u
#define GS_AXI_MEM_BASE       0x40000000u
#define GS_AXI_MEM_SIZE       0x40000000u
#define GS_AXI_DEV_BASE       0x80000000u
#define GS_AXI_DEV_SIZE       0x80000000u
#define GS_RESET_PC           GS_ITCM_BASE

/* CUSTOM MACHINE CSRS */
#define GS_CSR_MXIE           0x7C0 /* per-line interrupt enables */
#define GS_CSR_MBUSERR        0x7C1 /* bit 0 enable, bit 1 pending (write 1 to clear) */
#define GS_CSR_MXIP           0xFC0 /* per-line interrupt levels, read-only */
#define GS_CSR_MBUSERRADDR    0xFC1 /* address of the failed access, read-only */

#define GS_MBUSERR_ENABLE     (1u << 0)
#define GS_MBUSERR_PENDING    (1u << 1)

/* INTERRUPT CAUSES (mcause without the interrupt bit) */
#define GS_CAUSE_TIMER        7u
#define GS_CAUSE_LINE(n)      (16u + (n))
#define GS_CAUSE_BUS_ERROR    48u
#define GS_MIE_MEIE           (1u << 11)
#define GS_MIE_MTIE           (1u << 7)

#endif /* GS_REGS_H */
