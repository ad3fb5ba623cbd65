    .equ TARGET, 0x20000000 + 4 * 200
    .equ AXI_WORD, 0x40000100
    .equ SILENT_WORD, 0x7FE00000
    .equ SCRATCH, 0x80000014
    .equ IRQ_SET, 0x80000008
    .equ IRQ_CLEAR, 0x8000000C
    .equ IRQ_LINE, 5
    .equ CSR_MXIE, 0x7C0
    .equ MIE_MEIE, 1 << 11

# Every store writes a value of its own, so the last one seen in a word names its store
.macro STORE offset
    addi s1, s1, 1
    sw   s1, \offset(s0)
.endm

.macro FILL count
    .rept \count
    addi t3, t3, 1
    .endr
.endm

# A wfi with two stores behind it, and the line lowered once it wakes
.macro WAIT
    wfi
    STORE 0
    STORE 4
    sw   s7, 0(s5)
    # The line must be low before the next wfi, or that wfi wakes at once
    fence
    FILL 4
.endm

    .section .text
    .globl _start
_start:
    li   s0, TARGET
    li   s1, 0x5A000000
    li   s2, SCRATCH
    li   s3, AXI_WORD

#if defined(SILENT)
    # The harness never answers this write, so released stores are never all drained
    li   t0, SILENT_WORD
    sw   s1, 0(t0)
#endif

#if defined(SLEEP) || defined(NAP)
    # Line 5 wakes the wfi, and mstatus.MIE stays clear unless TRAP is set, so
    # without it no trap is taken and the stores behind the wfi commit once it wakes.
    li   t0, 1 << IRQ_LINE
    csrw CSR_MXIE, t0
    li   t0, MIE_MEIE
    csrw mie, t0
    li   s4, IRQ_SET
    li   s5, IRQ_CLEAR
    li   s6, (WAKE_DELAY << 8) | IRQ_LINE
    li   s7, IRQ_LINE
#endif
#if defined(TRAP)
    la   t0, handler
    csrw mtvec, t0
    csrsi mstatus, 8
#endif

# STORE PATTERN
# One of FULL, PART, SPARSE, DEVICE, SLEEP or NAP is defined by the build,
# SILENT may be added to FULL and TRAP to NAP
loop:
#if defined(FULL)
    # Eighteen stores in a row, so the full buffer closes each interval
    .rept 6
    STORE 0
    STORE -4
    STORE 4
    .endr
#elif defined(PART)
    # Three stores in about thirty commits, so an interval closes at 64
    # commits with a few stores in the buffer
    STORE 0
    STORE -4
    STORE 4
    FILL 24
#elif defined(SPARSE)
    # One store in each interval, so the buffer is empty around most commits
    STORE 0
    FILL 70
    STORE 4
    FILL 70
#elif defined(DEVICE)
    # A device store closes its interval, and the DTCM stores behind it wait
    # in the buffer for its write response
    STORE 0
    sw   s1, 0(s2)
    STORE 4
    sw   s1, 0(s3)
    STORE -4
    sw   s1, 0(s2)
    STORE 0
    FILL 6
#elif defined(SLEEP)
    STORE 0
    sw   s6, 0(s4)
    WAIT
#elif defined(NAP)
    # The line is asked for ahead of the wfi, so that it can rise while the
    # wfi is still on its way to W, and stores to the word lie on both sides
    sw   s6, 0(s4)
    STORE 0
    FILL 8
    STORE -4
    STORE 0
nap_wfi:
    WAIT
#else
#error "no store pattern selected"
#endif
    j    loop

# INTERRUPT HANDLER
# Lowers the line and returns. A wfi that the trap flushed then waits for good.
    .balign 4
handler:
    sw   s7, 0(s5)
    fence
    mret
