/* Shared macros for the RV64 test programs */
#define NH_REGION_BEGIN .insn i 0x0B, 0, x0, x0, 0
#define NH_REGION_END .insn i 0x0B, 1, x0, x0, 0

/* Exit with a0 as the status */
#define NH_EXIT \
  li a7, 93;    \
  ecall

/* Access to this range traps with an access fault in the testbench and in Spike */
#define NH_FAULT_BASE 0x0F000000

/* Shared by the message-passing pair, outside every thread slot */
#define NH_SHARED_BASE 0x80100000
#define NH_MP_ROUNDS 16
#define NH_MP_WORDS 12
