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

/* TIMEBASE AND TIME TAGS (local device region, word access only) */
#define GS_TB_TIME_LO         0x000u /* timebase, read only */
#define GS_TB_TIME_HI         0x004u
#define GS_TB_STEP_LO         0x008u /* phase-step value */
#define GS_TB_STEP_HI         0x00Cu
#define GS_TB_STEP_CTRL       0x010u /* bit 0 armed */
#define GS_TB_PPS_COUNT       0x014u /* synchronized PPS edges seen, read only */
#define GS_TB_PPS_CAPTURE_LO  0x018u /* timebase at the last PPS edge, read only */
#define GS_TB_PPS_CAPTURE_HI  0x01Cu
#define GS_TB_MTIME_LO        0x020u /* read only */
#define GS_TB_MTIME_HI        0x024u
#define GS_TB_MTIMECMP_LO     0x028u
#define GS_TB_MTIMECMP_HI     0x02Cu
#define GS_TB_TT_LEVEL        0x030u /* output levels, read only */
#define GS_TB_TT_FILL         0x034u /* 4 bits per channel, read only */
#define GS_TB_TT_FLAGS        0x038u /* late in bits 7:0, overflow in bits 15:8, write 1 to clear */
#define GS_TB_TT_TIME_LO      0x040u /* time of the next push */
#define GS_TB_TT_TIME_HI      0x044u
#define GS_TB_TT_PUSH(c)      (0x060u + 4u * (c)) /* write level in bit 0, write only */

#define GS_TB_STEP_ARM        (1u << 0)
#define GS_TT_CHANNELS        8u
#define GS_TT_DEPTH           4u
#define GS_TT_FILL_OF(v, c)   (((v) >> (4u * (c))) & 0xFu)
#define GS_TT_LATE(c)         (1u << (c))
#define GS_TT_OVERFLOW(c)     (1u << (8u + (c)))
#define GS_TB_REG(off)        (*(volatile unsigned int *)(GS_LDEV_BASE + (off)))

/* SAFETY MANAGER (APB offsets) */
#define GS_SM_ID              0x00000u /* reads GS_SM_ID_VALUE */
#define GS_SM_STATUS          0x00004u
#define GS_SM_COMMAND         0x00008u /* key in bits 31:16, command in bits 1:0 */
#define GS_SM_FATAL_CAUSE     0x0000Cu
#define GS_SM_DRAIN_LIMIT     0x00010u /* controlled-reset drain time-out in cycles */
#define GS_SM_WDT_OPEN        0x00020u /* cycles from a kick until the window opens */
#define GS_SM_WDT_CLOSE       0x00024u /* cycles from a kick until the window closes */
#define GS_SM_WDT_CTRL        0x00028u /* bit 0 enable (locks), bit 1 action */
#define GS_SM_WDT_KICK        0x0002Cu /* write GS_SM_WDT_KEY */
#define GS_SM_WDT_COUNT       0x00030u /* cycles since enable, the last kick or the last fault */
#define GS_SM_LOG_COUNT       0x00040u /* entries held */
#define GS_SM_LOG_LOST        0x00044u /* events not logged (log full, or past the first two of a cycle) */
#define GS_SM_LOG_POP         0x00048u /* any write drops the oldest entry */
#define GS_SM_LOG_INFO        0x00050u /* oldest entry: bit 31 valid, class in 9:8, unit in 3:0 */
#define GS_SM_LOG_ADDR        0x00054u
#define GS_SM_LOG_STAMP_LO    0x00058u
#define GS_SM_LOG_STAMP_HI    0x0005Cu
#define GS_SM_COUNTER(u, k)   (0x00100u + 16u * (u) + 4u * (k))
#define GS_SM_ITCM_WINDOW     0x40000u
#define GS_SM_DTCM_WINDOW     0x50000u

#define GS_SM_ID_VALUE        0x47530100u
#define GS_SM_COMMAND_KEY     0xA5C3u
#define GS_SM_CMD_RUN         1u
#define GS_SM_CMD_RESET       2u
#define GS_SM_COMMAND_WORD(cmd) ((GS_SM_COMMAND_KEY << 16) | (cmd))
#define GS_SM_WDT_KEY         0x4B1C0DE5u
#define GS_SM_WDT_ENABLE      (1u << 0)
#define GS_SM_WDT_RESET       (1u << 1) /* action: controlled reset instead of fatal */
#define GS_SM_LOG_DEPTH       16u

/* STATUS BITS */
#define GS_SM_STATUS_RUN      (1u << 0)
#define GS_SM_STATUS_FATAL    (1u << 1)
#define GS_SM_STATUS_INIT     (1u << 2)
#define GS_SM_STATUS_RESETTING (1u << 3)
#define GS_SM_STATUS_WDT_LOCK (1u << 4)

/* UNITS AND ERROR CLASSES OF THE COUNTERS AND THE LOG */
#define GS_UNIT_FRONTEND      0u
#define GS_UNIT_DECODE        1u
#define GS_UNIT_EXECUTE       2u
#define GS_UNIT_LSU           3u
#define GS_UNIT_CSR           4u
#define GS_UNIT_CHECKPOINT    5u
#define GS_UNIT_SCRUBBER      6u
#define GS_UNIT_TIMEBASE      7u
#define GS_UNIT_SAFETY        8u
#define GS_CLASS_CORRECTED    0u
#define GS_CLASS_ROLLED_BACK  1u
#define GS_CLASS_FATAL        2u
#define GS_CLASS_BUS          3u

/* FATAL CAUSES: bit u for an ERR_FATAL report of unit u */
#define GS_SM_FATAL_UNIT(u)   (1u << (u))
#define GS_SM_FATAL_WATCHDOG  (1u << 16)
#define GS_SM_FATAL_DRAIN     (1u << 17)

#endif /* GS_REGS_H */
