# Branches of every kind, calls, indirect jumps and nested loops
#include "nh_exit.h"

  .section .text.start, "ax"
  .globl _start
_start:
  la s0, results
  li s1, 0

  # Every branch condition, taken and not taken
  li t0, -5
  li t1, 7
  beq t0, t0, 1f
  addi s1, s1, 1
1:
  bne t0, t1, 2f
  addi s1, s1, 2
2:
  blt t0, t1, 3f
  addi s1, s1, 4
3:
  bge t1, t0, 4f
  addi s1, s1, 8
4:
  bltu t1, t0, 5f
  addi s1, s1, 16
5:
  bgeu t0, t1, 6f
  addi s1, s1, 32
6:
  beq t0, t1, 7f
  addi s1, s1, 64
7:
  bge t0, t1, 8f
  addi s1, s1, 128
8:
  sd s1, 0(s0)

  # Nested loops with a data-dependent inner branch
  li s2, 0
  li t2, 17
9:
  li t3, 23
10:
  mul t4, t2, t3
  andi t5, t4, 3
  beqz t5, 11f
  add s2, s2, t4
  j 12f
11:
  sub s2, s2, t3
12:
  addi t3, t3, -1
  bnez t3, 10b
  addi t2, t2, -1
  bnez t2, 9b
  sd s2, 8(s0)

  # Recursive Fibonacci through calls
  la sp, _stack_top
  li a0, 15
  call fib
  sd a0, 16(s0)

  # Jump table through jalr
  li s3, 0
  li s4, 0
13:
  andi t0, s4, 3
  la t1, table
  slli t0, t0, 3
  add t1, t1, t0
  ld t1, 0(t1)
  jalr ra, 0(t1)
  addi s4, s4, 1
  li t0, 10
  blt s4, t0, 13b
  sd s3, 24(s0)

  mv a0, zero
  NH_EXIT

fib:
  li t0, 2
  blt a0, t0, 1f
  addi sp, sp, -16
  sd ra, 8(sp)
  sd a0, 0(sp)
  addi a0, a0, -1
  call fib
  ld t0, 0(sp)
  sd a0, 0(sp)
  addi a0, t0, -2
  call fib
  ld t0, 0(sp)
  add a0, a0, t0
  ld ra, 8(sp)
  addi sp, sp, 16
1:
  ret

case0:
  addi s3, s3, 1
  ret
case1:
  slli s3, s3, 1
  ret
case2:
  xori s3, s3, 0x55
  ret
case3:
  addi s3, s3, -3
  jr ra

  .data
  .align 3
table:
  .dword case0, case1, case2, case3
results:
  .zero 32
