  .section .text
  .globl _start
_start:
early_use:
  addi  t2, t1, 1
  add   t2, t2, t1
  li    t0, 0
  csrw  pmpaddr3, zero
  li    s0, 0x20000200
  li    s1, 0x40000100
  li    s5, 0x80000000
  li    s6, 0x80000000
  li    s7, 0x80000000
  li    s2, 0x1234
  li    s4, 0x55
  li    s8, 0x77
  li    s9, 0x99
  .rept 24
  addi  t0, t0, 3
  .endr

  # operand of an ALU instruction
operand_use:
  add   s3, s2, s2
  .rept 8
  addi  t0, t0, 1
  .endr

  # DTCM load long after its store
  sw    s3, 0(s0)
  .rept 40
  addi  t0, t0, 1
  .endr
dtcm_load:
  lw    a0, 0(s0)
  add   a0, a0, s2

  # journal entries of a run of register writes
journal_zone:
  .rept 16
  addi  t3, t3, 5
  xor   t4, t4, t3
  .endr

  # AXI store, then reads of s4 while its interval commits
  sw    s3, 0(s1)
ckpt_zone:
  .rept 24
  add   t5, s4, t5
  .endr

  # device load and store through a base register
  .rept 12
  addi  t0, t0, 1
  .endr
dev_load_use:
  lw    a1, 0x14(s5)
  .rept 12
  addi  t0, t0, 1
  .endr
dev_store_use:
  sw    s3, 0x14(s6)

  # device read outstanding with 14 stores queued behind it
  .rept 8
  addi  t0, t0, 1
  .endr
dev_read:
  lw    a2, 0x10(s7)
  .rept 14
  sw    t0, 8(s1)
  .endr
sb_zone:
  add   t6, s8, s8
  add   a2, a2, t6

  # PMP write, then a rollback
  li    a3, 0x08000000
pmp_write:
  csrrw a4, pmpaddr3, a3
pmp_use:
  add   a5, s9, s9
  csrr  a6, pmpaddr3
  add   a5, a5, a6

  # results, then pass
  sw    a0, 4(s0)
  sw    a1, 8(s0)
  sw    a2, 12(s0)
  sw    a5, 16(s0)
  sw    t5, 20(s0)
  li    t0, 1
  sw    t0, 0(s7)
1:
  j     1b
