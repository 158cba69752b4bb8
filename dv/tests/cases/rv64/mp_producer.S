# Publishes rounds of data written inside a region, each followed by a sync flag store.
# Runs against mp_consumer on another thread, sharing NH_SHARED_BASE.
#include "nh_exit.h"

  .section .text.start, "ax"
  .globl _start
_start:
  li s0, NH_SHARED_BASE
  addi s1, s0, 256
  li s2, 1
  li s3, NH_MP_ROUNDS + 1

1:
  # Wait until the consumer has taken the previous round
  ld t0, 8(s1)
  addi t1, s2, -1
  bne t0, t1, 1b

  NH_REGION_BEGIN
  li t2, 0
  mv t3, s0
2:
  mul t4, s2, t2
  add t4, t4, s2
  sd t4, 0(t3)
  addi t3, t3, 8
  addi t2, t2, 1
  li t5, NH_MP_WORDS
  blt t2, t5, 2b
  NH_REGION_END

  sd s2, 0(s1)
  addi s2, s2, 1
  bne s2, s3, 1b

  li a0, 0
  NH_EXIT
