  .section .text
  .globl _start
_start:
  # RUN MARKER
  # Counts the runs whose marker store reached the DTCM, so a controlled
  # reset, which keeps the TCMs, shows here as a second run reading one.
  li    s0, 0x2000E000
  lw    s1, 0(s0)
  addi  s1, s1, 1
  sw    s1, 0(s0)

  # QUIET STRETCH
  li    t0, 200
3:
  addi  t0, t0, -1
  bnez  t0, 3b

  li    s2, 0x40000000
  li    s3, 0x80000000
  li    s4, 24
  li    s5, 0x100
  li    s6, 0
  li    s7, 0x40080000

  # TRAFFIC ROUNDS
1:
  sw    s5, 0(s2)
  sw    s5, 4(s2)
  sw    s5, 8(s2)
  sw    s5, 12(s2)
  sw    s5, 16(s2)
  sw    s5, 20(s2)
  sw    s5, 24(s2)
  sw    s5, 28(s2)
  sw    s5, 32(s2)
  sw    s5, 36(s2)
  sw    s5, 40(s2)
  sw    s5, 44(s2)
  sw    s5, 48(s2)
  sw    s5, 52(s2)
  sw    s5, 56(s2)
  sw    s5, 60(s2)

  # AXI memory loads from words not stored to, while the stores drain
  lw    t1, 0(s7)
  lw    t2, 60(s7)
  add   s6, s6, t1
  add   s6, s6, t2

  # device store and read behind the buffered stores
  sw    s5, 0x14(s3)
  lw    t0, 0x14(s3)
  add   s6, s6, t0

  # DTCM
  sw    s6, 4(s0)
  lw    t3, 4(s0)
  add   s6, s6, t3

  addi  s5, s5, 1
  addi  s2, s2, 64
  addi  s7, s7, 64
  addi  s4, s4, -1
  bnez  s4, 1b

  # PASS
  li    t0, 0x80000000
  li    t1, 1
  sw    t1, 0(t0)
2:
  j     2b
