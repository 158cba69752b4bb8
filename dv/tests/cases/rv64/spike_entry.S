# Spike entry and trap handler. The testbench starts at _start and never runs
# this code. A trap other than the exit ECALL resumes at the next instruction,
# which is how the testbench handles a trapping instruction.
  .section .spike, "ax"
  .globl _spike_entry
_spike_entry:
  li t0, 0x6000
  csrs mstatus, t0
  la t0, _spike_trap
  csrw mtvec, t0

  # Clear what the boot ROM left, because the testbench starts from zeros
  li a0, 0
  li a1, 0
  li t0, 0
  j _start

  .align 2
  .globl _spike_trap
_spike_trap:
  # Only t0 is used, and it is kept in mscratch, so a skipped trap leaves
  # every register as the testbench would
  csrw mscratch, t0
  csrr t0, mcause
  addi t0, t0, -11
  bnez t0, 1f
  addi t0, a7, -93
  bnez t0, 1f
  slli a0, a0, 1
  ori a0, a0, 1
  la t0, tohost
  sd a0, 0(t0)
2:
  j 2b
1:
  csrr t0, mepc
  addi t0, t0, 4
  csrw mepc, t0
  csrr t0, mscratch
  mret
  .globl _spike_trap_end
_spike_trap_end:

  .section .tohost, "aw"
  .align 6
  .globl tohost
tohost:
  .dword 0
  .align 6
  .globl fromhost
fromhost:
  .dword 0
