  .section .text
  .globl _start
_start:
  # RUN MARKER
  # The TCMs survive a controlled reset, so the second run reads one here.
  li    s0, 0x2000E100
  lw    s1, 0(s0)
  li    s2, 0x03000000

  # TIMEBASE AND MTIME, ONE RECORD PER RUN
  lw    t1, 0x000(s2)
  lw    t2, 0x020(s2)
  slli  t3, s1, 3
  add   t3, t3, s0
  sw    t1, 8(t3)
  sw    t2, 12(t3)
  addi  s1, s1, 1
  sw    s1, 0(s0)
  li    t0, 1
  bne   s1, t0, second

  # FIRST RUN
  # Rising edge on output 0 at 1200 after the read, then wait for the
  # controlled reset.
  addi  t4, t1, 1200
  sw    t4, 0x040(s2)
  sw    zero, 0x044(s2)
  li    t5, 1
  sw    t5, 0x060(s2)
1:
  j     1b

  # SECOND RUN
  # Falling edge on output 0 at 800 after the read, behind the rising edge in
  # the queue, then pass once it is due.
second:
  addi  t4, t1, 800
  sw    t4, 0x040(s2)
  sw    zero, 0x044(s2)
  sw    zero, 0x060(s2)
  addi  t4, t4, 16
2:
  lw    t5, 0x000(s2)
  bltu  t5, t4, 2b
  li    t0, 0x80000000
  li    t1, 1
  sw    t1, 0(t0)
3:
  j     3b
