  .section .text
  .globl _start
_start:
  # SLED
  # Time for the harness to corrupt x31, which nothing writes after a reset.
  .rept 24
  addi  t1, t1, 1
  .endr

  # FIRST READ OF X31
  # A double-bit error in its zero codeword rolls back to interval 0.
  mv    a1, x31
  bnez  a1, fail

  # DELAY
  # Long enough for a reset in mid-run before TOHOST.
  li    t0, 2000
1:
  addi  t0, t0, -1
  bnez  t0, 1b

  li    t0, 0x80000000
  li    t1, 1
  sw    t1, 0(t0)
2:
  j     2b

fail:
  li    t0, 0x80000000
  li    t1, 3
  sw    t1, 0(t0)
3:
  j     3b
