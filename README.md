# Newhaven-SMT

Newhaven-SMT is the rename, schedule, replay and load-store subsystem of a
four-thread simultaneous-multithreading RV64 out-of-order core under total
store order. Decoded groups of four uops are renamed onto shared physical
registers, wait in a 64-entry scheduler, issue on seven ports to execution
units outside the block, and commit in order per thread from a 192-entry
reorder buffer. Committed stores drain to the L1 data cache through a 16-entry
store buffer that lets stores inside data-race-free regions perform out of
order. Modes, caps and policies are set at run time over APB3.

```
                 front end (groups of 4, per thread)
                              |
                    +---------v----------+        +-------------+
    APB3 ---------->|  nh_regs           |<------>| nh_reconfig |---- stop, flush,
                    +--------------------+        +-------------+     rebuild, restart
                              |
   +-------------+   +--------v---------+   +-------------+
   | nh_freelist |<->|    nh_rename     |-->|   nh_rob    |--> commit (4 slots)
   +-------------+   | maps, checkpoints|   +------+------+
                     +--------+---------+          |
                              | D stage            | thread flush requests
          +-------------------+------------+  +----v-------+
          |                   |            |  | nh_recover |--> flush, redirect,
   +------v------+     +------v---+   +----v+ +------------+     branch resolve
   |  nh_sched   |<--->| nh_replay|   |nh_sq|
   | 2 x 32, age |     +----^-----+   +--+--+
   +--+--+--+--+-+          |            | commit
      |  |  |  |   +--------+---------+  |      +---------+
      |  |  |  +-->|      nh_lq       |<-+----->|  nh_sb  |--> cache store port
      |  |  |      | 2 load pipes,    |<------->| 16 slots|<-- done
      |  |  |      | snoop, ordering  |          +---------+
      |  |  |      +----+--------^----+
   int0 int1 int2 fp  ld0/ld1 st  |    cache load port, miss return,
   (issue to execution models)    +--- invalidations, atomic writes
```

## Features

| Area | What is built |
|---|---|
| Rename | 4-wide, per-thread speculative and committed maps, intra-group and back-to-back bypass, 16 shared checkpoints with per-thread quota |
| Free lists | integer (288) and FP (224) lists split into per-thread partitions, reserve list, release at commit, rebuild from the committed maps |
| ROB | 192 entries partitioned by mode, payload in banked RAM, commit of up to 4 uops per cycle across threads, precise exceptions |
| Scheduler | two 32-entry halves with age matrices, seven ports, per-port result booking, variable-latency slot grants, thread-fair caps |
| Replay | speculative load-hit wakeup, shadow bits, poison of the dependence chain only |
| LQ and SQ | 64 and 48 entries, two load pipes, byte-granular forwarding, partial-overlap wait, violation check, invalidation and store snoop, stale miss returns |
| Store buffer | 16 shared slots, per-thread region flag, STRICT, REGION and REGION_RETAIN drain, forwarding search |
| Configuration | APB3 shadow registers, NH_COMMIT, reconfiguration with quiesce, drain, rebuild and restart |

## Layout

| Folder | Content |
|---|---|
| `rtl/` | SystemVerilog sources, file list `rtl/nh_smt.f`, proof-size wrapper |
| `dv/` | top-level testbench, reference model, memory-order checker, unit testbenches, test programs |
| `doc/` | specification, interface and registers, design review, verification |
| `sw/include/` | C register header |
| `model/` | Murphi models of the store-buffer drain rules (`make model`) |
| `formal/` | SymbiYosys proofs at the proof size (`make formal`) |
| `syn/` | OpenROAD flow configuration, constraints and the Yosys elaboration check |

## Running

The test command, as run by CI, is:

```
make ci
```

It runs `make lint` (Verilator `-Wall` and slang on the full-size and the
proof-size build), `make elab` (Yosys reads the whole design at both sizes
and rejects latches, loops, undriven and multiply driven nets), `make test`
(the top-level suite on fixed seeds), `make unit` (the unit testbenches) and
`make refcheck` (the reference model against Spike on the RV64 programs, and
the memory-order checker on its own cases). One test runs with
`make test TEST=name SEED=n`. `make formal`, `make model` and `make synth`
run outside CI.

CI installs Verilator, slang and Yosys from the machine image, and from
Debian gcc-riscv64-unknown-elf, binutils-riscv64-unknown-elf and
device-tree-compiler. Debian does not package Spike, so CI installs the PyPI
package `spike`, which carries a Spike binary, into a virtual environment.

## Measured results

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Renames per cycle, one thread | 4 | 4.000 | `make test TEST=throughput_smt1` |
| Commits per cycle, one thread | 4 | 4.000 | `make test TEST=throughput_smt1` |
| Aggregate commits per cycle, SMT4 | at least 3.6 | 4.000 | `make test TEST=throughput_smt4` |
| Load-to-use on a hit | 4 cycles | 4 | `make test TEST=load_to_use` |
| Replayed dependent after its load's data | at most 3 cycles | 3 | `make test TEST=load_miss_replay` |
| SB-full stall cycles, REGION against STRICT (SMT1, one store in five missing for 150 cycles) | at least 50% fewer | 2585 against 11424, 77% fewer | `make test TEST=sb_stall_region` |
| Mode change after the last affected store | at most 256 cycles | 108 to 125 over five tests (119 SMT2 to SMT4, 120 SMT4 to SMT2, 121 SMT4 to SMT1 with a full retained SB, 125 with a wrong-path store, 108 with a restart inside a region) | `make test TEST=mode_change`, `mode_change_down`, `smt4_to_smt1_retained`, `reconfig_wrong_path_store`, `restart_in_region` |
| Longest commit gap of an unaffected thread | at most 32 cycles | 9 | `make test TEST=commit_gap` |

The RV64 programs run on the design alone in SMT1 and in sets of two and four
in SMT2 and SMT4, and every commit log matches Spike's (`make rv64-run`,
16 runs). The five formal properties hold to bounded depths only
(`make formal`). The Formal section of the Verification document gives the depths
and what each harness leaves out.

Timing at 360 MHz in ASAP7 has not been measured, because `make synth` on the
full-size design had not finished when these results were taken.

## Known issues

| Issue | Reason |
|---|---|
| Timing not measured, likely not closed | `make synth` on the full design had not finished. Gate-depth estimates from Yosys put the SQ forwarding search (about 52 levels), the ROB partition arithmetic (about 82) and the commit select (about 35) above the 20 to 25 levels a 2.78 ns cycle allows. These need pipelining in the RTL. |
| One SQ entry per partition held back | A load's store-queue position carries no lap bit, so a full partition would be ambiguous. At full size SMT4 keeps 11 of 12 entries. At the proof size in SMT2 a group of four stores can never be taken. The fix is a lap bit in the SQ index of the package. |
| Proofs are bounded | No property has an unbounded proof. The reconfiguration bound is proved only for a change committed just after the reset build. |
| Weak directed tests | `stale_forward_miss` does not count an LQ index reused with a miss outstanding, and `atomic_snoop` does not confirm that its race was hit. `snoop_windows` produces no data race. |
| Stale occupancy after SMT2 to SMT4 | For about a cycle an empty thread's head can sit outside its new, smaller ROB partition, and its occupancy then reads non-zero. This can raise its store-pending status spuriously, which only delays a quiesce. |
| `nh_rob.sv` over the split guideline | About 700 lines of logic against the 600-line guideline. |
| No coverage, mutant or netlist runs | `make coverage`, the mutant table and the post-synthesis simulation from X are not built yet. `make pnr` is not set up. |
