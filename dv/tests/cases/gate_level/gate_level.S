  .section .text
  .globl _start
_start:
  li    a0, 5
  li    a1, 7
  add   a2, a0, a1
  c.addi a2, 1
  mul   a3, a0, a1
  div   a4, a1, a0
  remu  a5, a1, a0

  # DTCM stores of every size, read back
  li    t0, 0x20000100
  sw    a2, 0(t0)
  sb    a3, 5(t0)
  sh    a4, 6(t0)
  lw    t1, 0(t0)
  lw    t2, 4(t0)
  lbu   t3, 5(t0)
  lh    t4, 6(t0)

  # AXI memory, then readback through the bus
  li    s0, 0x40000040
  li    s1, 0x12345678
  sw    s1, 0(s0)
  sh    a2, 4(s0)
  lw    s2, 0(s0)
  lhu   s3, 4(s0)
  add   s4, s2, s3

  # device registers
  li    s5, 0x80000000
  sw    s4, 0x14(s5)
  lw    s6, 0x14(s5)
  lw    s7, 0x10(s5)
  lw    s8, 0x10(s5)
  lw    s9, 0x18(s5)
  li    a6, 'o'
  sb    a6, 4(s5)
  li    a6, 'k'
  sb    a6, 4(s5)
  li    a6, '\n'
  sb    a6, 4(s5)

  # loop with a data-dependent branch
  li    a7, 20
  li    s10, 0
1:
  add   s10, s10, a7
  andi  s11, s10, 1
  beqz  s11, 2f
  xori  s10, s10, 0x55
2:
  addi  a7, a7, -1
  bnez  a7, 1b

  # result words
  li    t5, 0x40000080
  sw    a3, 0(t5)
  sw    a4, 4(t5)
  sw    a5, 8(t5)
  sw    t1, 12(t5)
  sw    t2, 16(t5)
  sw    t3, 20(t5)
  sw    t4, 24(t5)
  sw    s10, 28(t5)

  # signed and upper-word multiply and divide
  li    t0, -300000
  li    t1, 70000
  mulh  t2, t0, t1
  mulhu t3, t0, t1
  sw    t2, 32(t5)
  sw    t3, 36(t5)
  div   t2, t0, a1
  rem   t3, t0, a1
  divu  t4, t0, a1
  sw    t2, 40(t5)
  sw    t3, 44(t5)
  sw    t4, 48(t5)
  fence

  # pass when the bus readback agrees
  bne   s6, s4, fail
  li    a0, 1
  sw    a0, 0(s5)
3:
  j     3b

fail:
  li    a0, 3
  sw    a0, 0(s5)
4:
  j     4b
