# Loads and stores of every size and alignment, with sign and zero extension
#include "nh_exit.h"

  .section .text.start, "ax"
  .globl _start
_start:
  la s0, source
  la s1, results
  li s2, 0

  # Every load size at every aligned offset in two doublewords
  li t6, 0
1:
  add t0, s0, t6
  lb a0, 0(t0)
  lbu a1, 0(t0)
  add s2, s2, a0
  add s2, s2, a1
  andi t1, t6, 1
  bnez t1, 2f
  lh a2, 0(t0)
  lhu a3, 0(t0)
  add s2, s2, a2
  xor s2, s2, a3
  andi t1, t6, 3
  bnez t1, 2f
  lw a4, 0(t0)
  lwu a5, 0(t0)
  add s2, s2, a4
  xor s2, s2, a5
  andi t1, t6, 7
  bnez t1, 2f
  ld a6, 0(t0)
  add s2, s2, a6
2:
  addi t6, t6, 1
  li t1, 16
  blt t6, t1, 1b
  sd s2, 0(s1)

  # Stores of every size into one doubleword, read back whole
  li t0, 0x8877665544332211
  sd t0, 8(s1)
  sb t0, 9(s1)
  sh t0, 12(s1)
  sw t0, 16(s1)
  sb zero, 20(s1)
  sh t0, 22(s1)
  ld a0, 8(s1)
  ld a1, 16(s1)
  lw a2, 20(s1)
  lhu a3, 22(s1)
  lb a4, 15(s1)

  # Store to load forwarding of partial and whole values
  li t1, -1
  sd t1, 24(s1)
  sb zero, 26(s1)
  ld a5, 24(s1)
  lh a6, 26(s1)
  sw t0, 28(s1)
  lbu a7, 31(s1)
  sd a0, 32(s1)
  sd a1, 40(s1)
  sd a2, 48(s1)
  sd a3, 56(s1)
  sd a4, 64(s1)
  sd a5, 72(s1)
  sd a6, 80(s1)
  sd a7, 88(s1)

  # Stream of byte stores then doubleword reads
  li t2, 0
3:
  add t3, s1, t2
  sb t2, 96(t3)
  addi t2, t2, 1
  li t4, 64
  blt t2, t4, 3b
  li t2, 0
  li s3, 0
4:
  add t3, s1, t2
  ld t5, 96(t3)
  add s3, s3, t5
  addi t2, t2, 8
  blt t2, t4, 4b
  sd s3, 160(s1)

  mv a0, zero
  NH_EXIT

  .data
  .align 3
source:
  .dword 0x80ff7f0180017ffe
  .dword 0xfedcba9876543210
results:
  .zero 168
