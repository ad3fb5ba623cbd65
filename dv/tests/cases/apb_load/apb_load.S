  .section .text
  .globl _start
_start:
  # TABLE IN THE DTCM IMAGE
  la    t0, table
  li    t2, 16
  li    t3, 0
1:
  lw    t4, 0(t0)
  add   t3, t3, t4
  addi  t0, t0, 4
  addi  t2, t2, -1
  bnez  t2, 1b
  li    t5, 0xfffffff9
  bne   t3, t5, fail

  # CODE AT THE TOP OF THE ITCM
  call  far
  li    t5, 0x5a5a0001
  bne   a0, t5, fail

  # DELAY LOOP
  # Keeps the core running long enough for window accesses made while it runs.
  li    t2, 2000
2:
  addi  t2, t2, -1
  bnez  t2, 2b

  li    t0, 0x80000000
  li    t1, 1
  sw    t1, 0(t0)
3:
  j     3b

fail:
  li    t0, 0x80000000
  li    t1, 3
  sw    t1, 0(t0)
4:
  j     4b

  .section .far, "ax"
far:
  li    a0, 0x5a5a0000
  addi  a0, a0, 1
  ret

  .section .table, "aw"
table:
  .word 0x11111111, 0x22222222, 0x33333333, 0x44444444
  .word 0x55555555, 0x66666666, 0x77777777, 0x88888888
  .word 0x99999999, 0xaaaaaaaa, 0xbbbbbbbb, 0xcccccccc
  .word 0xdddddddd, 0xeeeeeeee, 0xffffffff, 0x00000001
