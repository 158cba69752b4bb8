# Loads and stores to the fault range trap and are skipped
#include "nh_exit.h"

  .section .text.start, "ax"
  .globl _start
_start:
  la s0, results
  li s1, NH_FAULT_BASE
  li a0, 11

  ld a0, 0(s1)
  sd a0, 0(s0)
  sw a0, 8(s1)
  lbu a1, 3(s1)
  mv a2, a1
  sd a2, 8(s0)
  fld fa0, 16(s1)
  fsd fa0, 16(s0)

  # Trap inside a region ends it
  NH_REGION_BEGIN
  sd s1, 24(s0)
  sb a0, 64(s1)
  sd s0, 32(s0)
  NH_REGION_END

  # Trap in a loop
  li t0, 6
1:
  lw t1, 0(s1)
  addi t1, t1, 1
  mv t2, t1
  sw t2, 40(s0)
  addi t0, t0, -1
  bnez t0, 1b
  ld a0, 40(s0)
  addi a0, a0, -6
  NH_EXIT

  .data
  .align 3
results:
  .zero 48
