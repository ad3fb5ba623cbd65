# Stores to sixteen DTCM words in turn, so each checkpoint releases a burst of
# drains across them while the scrubber walks the same words.
    .equ FIRST_WORD, 0x20000000 + 4 * 192

    .section .text
    .globl _start
_start:
    li   t0, FIRST_WORD
    li   t1, 0x5A5A0000

store_loop:
    addi t1, t1, 1
    .irp offset, 0, 4, 8, 12, 16, 20, 24, 28, 32, 36, 40, 44, 48, 52, 56, 60
    sw   t1, \offset(t0)
    .endr
    j    store_loop
