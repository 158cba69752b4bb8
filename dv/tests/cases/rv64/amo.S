# Atomics, LR/SC retry loops and fences
#include "nh_exit.h"

  .section .text.start, "ax"
  .globl _start
_start:
  la s0, cells
  li t0, 5
  li t1, -3

  amoadd.d a0, t0, (s0)
  amoswap.d a1, t1, (s0)
  amoxor.d a2, t0, (s0)
  amoand.d a3, t1, (s0)
  amoor.d a4, t0, (s0)
  amomin.d a5, t1, (s0)
  amomax.d a6, t0, (s0)
  amominu.d a7, t1, (s0)
  amomaxu.d s1, t0, (s0)
  ld s2, 0(s0)

  addi s3, s0, 8
  amoadd.w a0, t1, (s3)
  amoswap.w a1, t0, (s3)
  amomin.w a2, t1, (s3)
  amomaxu.w a3, t1, (s3)
  amominu.w a4, t0, (s3)
  amomax.w a5, t0, (s3)
  lw s4, 0(s3)

  # Counter increment by LR/SC, retried on failure
  addi s5, s0, 16
  li s6, 20
1:
  lr.d t2, (s5)
  addi t2, t2, 3
  mv s8, t2
  sc.d t3, s8, (s5)
  bnez t3, 1b
  addi s6, s6, -1
  bnez s6, 1b

  addi s7, s0, 24
2:
  lr.w t2, (s7)
  addi t2, t2, -1
  sc.w t3, t2, (s7)
  bnez t3, 2b

  # Stores around fences
  sd a0, 32(s0)
  fence rw, rw
  sd a1, 40(s0)
  fence w, w
  mv s9, s2
  sd s9, 48(s0)
  fence
  ld t4, 16(s0)
  lw t5, 24(s0)
  add a0, t4, t5
  addi a0, a0, -59
  NH_EXIT

  .data
  .align 3
cells:
  .dword 100
  .word 0x7ffffff0, 0
  .dword 0
  .word 0, 0
  .zero 32
