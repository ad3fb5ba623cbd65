  .section .text
  .globl _start
_start:
  # ALU loop without memory traffic, so both scrub lanes are granted at the
  # start of every scrub window and report in the same cycle
  li    a0, 0
1:
  addi  a0, a0, 1
  j     1b
