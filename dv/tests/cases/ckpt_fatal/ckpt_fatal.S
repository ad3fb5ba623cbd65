  .section .text
  .globl _start
_start:
  li    t0, 0
  li    s5, 0x80000000

  # t0 written in every cycle, so the drain overwrites its bank word in every cycle
  .rept 1500
  addi  t0, t0, 1
  .endr

  li    t1, 1500
  bne   t0, t1, fail
  li    a0, 1
  sw    a0, 0(s5)
1:
  j     1b

fail:
  li    a0, 3
  sw    a0, 0(s5)
2:
  j     2b
