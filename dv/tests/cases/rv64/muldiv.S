# Multiply and divide, including division by zero and overflow
#include "nh_exit.h"

  .section .text.start, "ax"
  .globl _start
_start:
  la s0, operands
  la s1, results
  li s2, 8

1:
  ld t0, 0(s0)
  ld t1, 8(s0)
  mul a0, t0, t1
  mulh a1, t0, t1
  mulhsu a2, t0, t1
  mulhu a3, t0, t1
  div a4, t0, t1
  divu a5, t0, t1
  rem a6, t0, t1
  remu a7, t0, t1
  mulw t2, t0, t1
  divw t3, t0, t1
  divuw t4, t0, t1
  remw t5, t0, t1
  remuw t6, t0, t1
  sd a0, 0(s1)
  sd a1, 8(s1)
  sd a2, 16(s1)
  sd a3, 24(s1)
  mv s3, a4
  sd s3, 32(s1)
  sd a5, 40(s1)
  sd a6, 48(s1)
  sd a7, 56(s1)
  sd t2, 64(s1)
  sd t3, 72(s1)
  sd t4, 80(s1)
  sd t5, 88(s1)
  mv s4, t6
  sd s4, 96(s1)
  addi s0, s0, 16
  addi s1, s1, 104
  addi s2, s2, -1
  bnez s2, 1b

  # Factorial by repeated multiply, then divided back down
  li a0, 1
  li t0, 1
  li t1, 21
2:
  mul a0, a0, t0
  addi t0, t0, 1
  bne t0, t1, 2b
3:
  addi t0, t0, -1
  divu a0, a0, t0
  bne t0, zero, 4f
  j 5f
4:
  li t2, 1
  bne t0, t2, 3b
5:
  addi a0, a0, -1
  NH_EXIT

  .data
  .align 3
operands:
  .dword 123456789, 987
  .dword -123456789, 987
  .dword 0x7fffffffffffffff, 0x7fffffffffffffff
  .dword 0x8000000000000000, -1
  .dword 0xffffffff80000000, -1
  .dword 42, 0
  .dword -42, 0
  .dword 0xfedcba9876543210, 0x00000000fffffff3
results:
  .zero 832
