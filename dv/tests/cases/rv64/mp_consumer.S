# Waits for each round's flag and checks that all of its data is visible.
# The exit status counts the words that were stale.
#include "nh_exit.h"

  .section .text.start, "ax"
  .globl _start
_start:
  li s0, NH_SHARED_BASE
  addi s1, s0, 256
  li s2, 1
  li s3, NH_MP_ROUNDS + 1
  li a0, 0

1:
  ld t0, 0(s1)
  bne t0, s2, 1b

  li t2, 0
  mv t3, s0
2:
  ld t4, 0(t3)
  mul t5, s2, t2
  add t5, t5, s2
  beq t4, t5, 3f
  addi a0, a0, 1
3:
  addi t3, t3, 8
  addi t2, t2, 1
  li t6, NH_MP_WORDS
  blt t2, t6, 2b

  # Hand the round back
  sd s2, 8(s1)
  addi s2, s2, 1
  bne s2, s3, 1b
  NH_EXIT
