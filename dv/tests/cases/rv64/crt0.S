# Start-up for the C programs
#include "nh_exit.h"

  .section .text.start, "ax"
  .globl _start
_start:
  la sp, _stack_top
  call main
  NH_EXIT
