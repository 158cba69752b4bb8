# Integer arithmetic, logic, shifts and compares, with results stored
#include "nh_exit.h"

  .section .text.start, "ax"
  .globl _start
_start:
  la s0, results
  li s1, 0
  li t0, 0x0123456789abcdef
  li t1, -0x5555aaaa3333cccc
  li t2, 63

  # Register-register
  add a0, t0, t1
  sub a1, t0, t1
  and a2, t0, t1
  or a3, t0, t1
  xor a4, t0, t1
  sll a5, t0, t2
  srl a6, t1, t2
  sra a7, t1, t2
  slt s2, t0, t1
  sltu s3, t0, t1
  sd a0, 0(s0)
  sd a1, 8(s0)
  sd a2, 16(s0)
  sd a3, 24(s0)
  sd a4, 32(s0)
  sd a5, 40(s0)
  sd a6, 48(s0)
  sd a7, 56(s0)
  sd s2, 64(s0)
  sd s3, 72(s0)

  # Immediates
  addi a0, t0, -2048
  andi a1, t1, 0x7ff
  ori a2, t0, -1
  xori a3, t1, -0x555
  slli a4, t0, 17
  srli a5, t1, 33
  srai a6, t1, 5
  slti a7, t1, -1
  sltiu s2, t0, 1
  lui s3, 0xfffff
  auipc s4, 0x12
  sub s4, s4, s0
  sd a0, 80(s0)
  sd a1, 88(s0)
  sd a2, 96(s0)
  sd a3, 104(s0)
  sd a4, 112(s0)
  sd a5, 120(s0)
  sd a6, 128(s0)
  sd a7, 136(s0)
  sd s2, 144(s0)
  sd s3, 152(s0)
  sd s4, 160(s0)

  # Word forms sign-extend their 32-bit result
  addw a0, t0, t1
  subw a1, t0, t1
  sllw a2, t0, t2
  srlw a3, t1, t2
  sraw a4, t1, t2
  addiw a5, t0, 0x7ff
  slliw a6, t0, 31
  srliw a7, t1, 1
  sraiw s2, t1, 31
  sw a0, 168(s0)
  sw a1, 172(s0)
  sw a2, 176(s0)
  sw a3, 180(s0)
  sd a4, 184(s0)
  sd a5, 192(s0)
  sd a6, 200(s0)
  sd a7, 208(s0)
  sd s2, 216(s0)

  # Long dependence chain mixing every operation
  li s5, 200
  li s6, 0x9e3779b97f4a7c15
  mv s7, t0
1:
  add s7, s7, s6
  xor s7, s7, t1
  slli s8, s7, 13
  srli s9, s7, 7
  or s8, s8, s9
  sub s7, s8, s7
  addiw s10, s7, 3
  sltu s11, s10, s7
  add s1, s1, s11
  add s1, s1, s10
  addi s5, s5, -1
  bnez s5, 1b
  sd s7, 224(s0)
  sd s1, 232(s0)

  # Writes to x0 stay zero
  addi x0, t0, 1
  add a0, x0, x0
  sd a0, 240(s0)

  mv a0, zero
  NH_EXIT

  .data
  .align 3
results:
  .zero 256
