# Double-precision subset: loads, stores, arithmetic, moves and conversions
#include "nh_exit.h"

  .section .text.start, "ax"
  .globl _start
_start:
  la s0, values
  la s1, results
  li s2, 6

1:
  fld fa0, 0(s0)
  fld fa1, 8(s0)
  fadd.d fa2, fa0, fa1
  fsub.d fa3, fa0, fa1
  fmul.d fa4, fa0, fa1
  fdiv.d fa5, fa0, fa1
  fmv.d fa6, fa2
  fsd fa6, 0(s1)
  fsd fa3, 8(s1)
  fsd fa4, 16(s1)
  fsd fa5, 24(s1)
  fmv.d ft6, fa5
  fmv.x.d a0, ft6
  sd a0, 32(s1)

  # Conversions to integers, nearest-even and toward zero
  fcvt.l.d a1, fa5, rne
  fcvt.l.d a2, fa5, rtz
  fcvt.w.d a3, fa4, rne
  fcvt.w.d a4, fa3, rtz
  fcvt.lu.d a5, fa2, rne
  fcvt.wu.d a6, fa2, rtz
  sd a1, 40(s1)
  sd a2, 48(s1)
  sd a3, 56(s1)
  sd a4, 64(s1)
  sd a5, 72(s1)
  sd a6, 80(s1)
  addi s0, s0, 16
  addi s1, s1, 88
  addi s2, s2, -1
  bnez s2, 1b

  # Conversions from integers
  li t0, -7
  fcvt.d.l ft0, t0
  fcvt.d.w ft1, t0
  fcvt.d.lu ft2, t0
  fcvt.d.wu ft3, t0
  li t1, 0x7fffffffffffffff
  fcvt.d.l ft4, t1
  fmv.d.x ft5, t1
  fsd ft0, 0(s1)
  fsd ft1, 8(s1)
  fsd ft2, 16(s1)
  fsd ft3, 24(s1)
  fsd ft4, 32(s1)
  fsd ft5, 40(s1)

  # Harmonic sum, one rounding per step
  li t2, 1
  fcvt.d.l fs0, zero
  li t3, 200
2:
  fcvt.d.l ft6, t2
  fdiv.d ft7, ft0, ft6
  fadd.d fs0, fs0, ft7
  fmul.d fs1, fs0, fs0
  fsub.d fs1, fs1, ft6
  addi t2, t2, 1
  bne t2, t3, 2b
  fsd fs0, 48(s1)
  fsd fs1, 56(s1)
  fcvt.l.d a0, fs0, rtz
  addi a0, a0, 41
  NH_EXIT

  .data
  .align 3
values:
  .double 1.5, 0.25
  .double -3.75, 1.0e10
  .double 2.5, 2.0
  .double -2.5, 3.0
  .double 0.1, 0.2
  .double 123456789.125, -0.5
results:
  .zero 600
