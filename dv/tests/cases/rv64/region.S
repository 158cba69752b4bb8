# Stores inside region markers, with overlapping stores in the region
#include "nh_exit.h"

  .section .text.start, "ax"
  .globl _start
_start:
  la s0, buffer
  la s1, flag
  li s2, 4

1:
  NH_REGION_BEGIN
  li t0, 0
2:
  slli t1, t0, 3
  add t1, s0, t1
  mul t2, t0, s2
  mv s3, t2
  sd s3, 0(t1)
  mv a1, s2
  sb a1, 3(t1)
  sh t0, 6(t1)
  addi t0, t0, 1
  li t3, 32
  blt t0, t3, 2b
  NH_REGION_END

  # Sync store publishing the buffer
  sd s2, 0(s1)
  ld t4, 8(s0)
  ld t5, 248(s0)
  add a0, t4, t5
  addi s2, s2, -1
  bnez s2, 1b

  # Region ended by a fence instead of a marker
  NH_REGION_BEGIN
  sd a0, 16(s1)
  sw a0, 20(s1)
  fence
  sd zero, 24(s1)

  # Empty region
  NH_REGION_BEGIN
  NH_REGION_END
  ld a0, 0(s1)
  addi a0, a0, -1
  NH_EXIT

  .data
  .align 3
buffer:
  .zero 256
flag:
  .zero 32
