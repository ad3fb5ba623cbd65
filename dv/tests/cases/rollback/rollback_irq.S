  .section .text
  .globl _start

  .equ  DEVICE, 0x80000000
  .equ  IRQ_LINE, 3
  .equ  FIRST_DELAY, 8
  .equ  SECTIONS, 48
  .equ  CSR_MXIE, 0x7C0
  .equ  CSR_MXIP, 0xFC0
  .equ  LINE_CAUSE, 0x80000000 | (16 + IRQ_LINE)

_start:
  li    s7, DEVICE
  li    s2, 0x1234
  li    t1, 0
  li    s10, 0
  li    s11, 0

  # interrupt enables
  la    t0, line_handler
  csrw  mtvec, t0
  li    t0, 1 << IRQ_LINE
  csrw  CSR_MXIE, t0
  li    t0, 0x800
  csrw  mie, t0
  csrsi mstatus, 8

  # one section per request delay, FIRST_DELAY + section
irq_section:
  addi  t0, s11, FIRST_DELAY
  slli  t0, t0, 8
  ori   t0, t0, IRQ_LINE
irq_request:
  sw    t0, 8(s7)
irq_chain:
  .rept 64
  add   t1, t1, s2
  .endr
  addi  s11, s11, 1
1:
  bne   s10, s11, 1b
  li    t0, SECTIONS
  bne   s11, t0, irq_section

  # every section took exactly one interrupt
  csrci mstatus, 8
  li    t0, 64 * SECTIONS * 0x1234
  bne   t1, t0, fail
  li    t0, 1
  sw    t0, 0(s7)
2:
  j     2b

fail:
  li    t0, (1 << 1) | 1
  sw    t0, 0(s7)
3:
  j     3b

  # a6 and a7 belong to the handler, because a trap in a restore returns into the replay
  .balign 4
line_handler:
  csrr  a6, mcause
  li    a7, LINE_CAUSE
  bne   a6, a7, fail
  li    a6, IRQ_LINE
  sw    a6, 12(s7)
4:
  csrr  a6, CSR_MXIP
  bnez  a6, 4b
  addi  s10, s10, 1
  mret
