# Newhaven-SMT

Newhaven-SMT is the rename, schedule, replay and load-store subsystem of a
four-thread simultaneous-multithreading RV64 out-of-order core under total
store order. Decoded groups of four uops are renamed onto shared physical
registers, wait in a 64-entry scheduler, issue on seven ports to execution
units outside the block, and commit in order per thread from a 192-entry
reorder buffer. Committed stores drain to the L1 data cache through a 16-entry
store buffer that lets stores inside data-race-free regions perform out of
order. Modes, caps and policies are set at run time over APB3.

This is version 1.0 with the first two items of the later work added: the
per-thread store-set predictor and move elimination with reference-counted
registers. Every feature is built and tested at the top level. The predictor
and move elimination are off after reset, and with every thread disabled the
block behaves as version 1.0, except that every release reaches its free list
one cycle later through the reference counts. The whole block closes 360 MHz
in this release's whole-block synthesis, but one unit run (nh_sched) still
misses its input-to-register paths, and the release still misses its layout
sign-off (several units have not been laid out to the end on this RTL). The
Known issues table gives the best figures reached.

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
   +-------------+   +--------+---------+          |
   |   nh_mdp    |<-R1, R2----+                    |
   | SSIT, LFST  |--waits---->| D stage            | thread flush requests
   | (nh_lq      |            |                    |
   |  trains it) |            |                    |
   +-------------+            |                    |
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
| Free lists | integer (288) and FP (224) lists split into per-thread partitions, reserve list, release at commit through a reference count per register (nh_refcount, one per class), rebuild from the committed maps with a quota of distinct registers |
| ROB | 192 entries partitioned by mode, payload in banked RAM, commit of up to 4 uops per cycle across threads, precise exceptions |
| Scheduler | two 32-entry halves with age matrices, seven ports, per-port result booking, variable-latency slot grants, thread-fair caps |
| Replay | speculative load-hit wakeup, shadow bits, poison of the dependence chain only |
| LQ and SQ | 64 and 48 entries, two load pipes, byte-granular forwarding, partial-overlap wait, violation check, invalidation and store snoop, stale miss returns, priority for each thread's oldest load in the re-send and wakeup picks |
| Store buffer | 16 shared slots, per-thread region flag, STRICT, REGION and REGION_RETAIN drain, forwarding search |
| Configuration | APB3 shadow registers, NH_COMMIT, reconfiguration with quiesce, drain, rebuild and restart |
| Store-set predictor | per-thread store sets (nh_mdp): a 512-entry SSIT and 64 LFST ids split by mode, four lookups per cycle in R1 and R2, waits decided in D against the SQ's issued bits and held in the scheduler entries, training from the LQ's memory-order violations, LFST entries of killed stores cleared by the branch flush, NH_MDP_CTRL with per-thread enable and clear interval, per-thread wait and drop counters |
| Move elimination | register copies (`mv`, `add`/`or` with `x0`, `fmv.d`) marked by the front end and renamed onto their source's register in R2, with no pop, scheduler or LSQ entry and completion at dispatch, a reference count per register that frees it only when its last committed mapping goes, NH_MOVE_CTRL with per-thread enable and class select, per-thread eliminated-move counters |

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
(the top-level suite on fixed seeds, the random and mode-change tests on three
seeds each), `make unit` (the unit testbenches), `make refcheck` (the
reference model and the design against Spike on the RV64 programs, with
move elimination off and on, and the memory-order checker on its own cases), `make coverage` (line, branch and
cover-point coverage over the test list and the unit runs, at least 90% of
lines and of branches and every cover point hit), `make formal` (the
SymbiYosys proofs and their SVA twins in Verilator) and `make mutants` (the
planted faults of `dv/mutants/table`, each built on a copy of the RTL and run
against its unit testbench). One test runs with `make test TEST=name SEED=n`,
and one proof with `make formal PROP=name`. `make model`, `make synth`,
`make pnr` and the gate-level targets (`make netlist-reset`, `make netlist-test`)
run outside CI.

`make synth` synthesizes the whole block in the OpenROAD flow bottom-up. Each
unit is synthesized on its own, up to `SYN_JOBS` at a time, the top is
synthesized with the units as black boxes, and the netlists are joined and
timed as one design. ABC maps one module at a time, so a single run of the
whole block takes the sum of the units' mapping times, while this way the
slowest unit sets the run time. `make synth UNIT=nh_sq` runs one unit alone
from the same `syn/config.mk` and `syn/constraint.sdc`, and `make synth-units`
runs every unit. A unit run reads only the shared sources and its own, so a
later `make synth` redoes only the units that changed. Each run reports cells,
area, flops, RAM macros, and the worst and total negative setup slack at the
slow corner, timing data pins only because the reset is not yet buffered. A
unit run puts the block's port delays (1000 ps in and out) on the unit's own
ports, so a path from one unit port to another is pessimistic there. The
reg-to-reg column and the whole-block run are the binding figures.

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
| Head load re-sent after a retry answer under a retry storm | the specification's head-load bounds, 4 cycles in SMT1 and 5 in SMT4 | 4 in SMT1, 4 in SMT4 | `make test TEST=head_load_wait_smt1`, `head_load_wait_smt4` |
| Head load's dependent issued after a hit answer to a re-send | completion within 1 cycle in SMT1 and 4 in SMT4, plus 2 to the dependent's issue | 3 in SMT1, at most 5 in SMT4 | `make test TEST=head_load_wait_smt1`, `head_load_wait_smt4` |
| SB-full stall cycles, REGION against STRICT (SMT1, one store in five missing for 150 cycles), counted by the testbench at the ports | at least 50% fewer | 2627 against 11501, 77% fewer, and the block's own counter agrees exactly | `make test TEST=sb_stall_region` |
| Hitting stores leaving back to back (SMT1, 192 stores, STRICT and REGION) | one request per cycle while a store is due | 192 of 192 due cycles carry a request, in one run of 192, under both policies | `make test TEST=store_stream` |
| Hitting stores leaving back to back, SMT4 at the default SB cap of 4, one thread streaming 192 stores (STRICT and REGION) | one request per cycle while a store is due | 192 of 192 due cycles carry a request, in one run of 192, with the thread's SB at its cap of 4 and no SB-full stall, under both policies | `make test TEST=store_stream_smt4_one` |
| Hitting stores leaving back to back, SMT4 at the default SB cap of 4, every thread streaming 192 stores (STRICT and REGION) | one request per cycle while a store is due | 768 of 768 due cycles carry a request under both policies (longest run 767 under STRICT and 764 under REGION, because commit takes one store per cycle across the threads) | `make test TEST=store_stream_smt4` |
| Mode change after the later of NH_COMMIT and the last affected store | at most 256 cycles | 107 to 123 over the mode-change tests, 8 to 30 for a cap change | `make test TEST=mode_change`, `mode_change_down`, `reconfig_smt4_to_smt2`, `smt4_to_smt1_retained`, `smt4_to_smt1_replay_retained`, `reconfig_wrong_path_store`, `restart_in_region` |
| Longest commit gap of an unaffected thread | at most 32 cycles | 9 (`commit_gap`), 4 to 9 (cap change of thread 3 under random traffic) | `make test TEST=commit_gap`, `reconfig_smt4_to_smt2` |
| Memory-order flushes of the trained alias kernel, against the predictor off | at most 10% | 0 of 200 in SMT1, 0 of 400 in SMT4 | `make test TEST=mdp_train_smt1`, `mdp_train_smt4` |
| Committed uops per cycle of the alias kernel, predictor on against off | higher | 1.678 against 0.154 in SMT1, 1.881 against 0.560 in SMT4 | `make test TEST=mdp_train_smt1`, `mdp_train_smt4` |
| Renames and commits per cycle, one thread, groups of two independent integer uops and two moves, elimination on | 4 and 4 | 4.000 and 4.000 | `make test TEST=move_throughput_smt1` |
| The same stream with elimination off | capped at 3 by the three integer ports | 3.000 | `make test TEST=move_throughput_smt1_off` |
| Aggregate commits per cycle of that stream, SMT4, elimination on | at least 3.6 | 4.000 | `make test TEST=move_throughput_smt4` |
| Issue gap of the second `add` in `add; mv; add` (latency-1 adds), elimination on | 1 cycle | 1 in 100 of 100 links (2 with elimination off, `move_chain_off`) | `make test TEST=move_chain` |
| Renames and commits per cycle with the predictor enabled | 4 and 4 on one thread, at least 3.6 in SMT4 | 4.000 and 4.000, 4.000 in SMT4 | `make test TEST=mdp_throughput_smt1`, `mdp_throughput_smt4` |
| RTL line and branch coverage | at least 90% each | 100.0% of lines (2738 of 2738), 100.0% of branches (994 of 994), after the exclusions in `dv/coverage/exclusions.txt` | `make coverage` |
| Cover points | every point hit | 109 of 109 | `make coverage` |
| Planted faults killed | every one, at most two waived | 34 of 35 killed, m15 waived | `make mutants` |

The alias kernel of the store-set predictor is a loop in which a store's
address comes from a long divide and a later load reads the same address.
`mdp_train_smt1` (seed 84) and `mdp_train_smt4` (seed 85) run it three times at
the same PCs: with the predictor off, for 20 training iterations with it on,
and for the measured run with it on (200 iterations in SMT1, 100 per thread in
SMT4), and count the memory-order flushes at `flush_o`. In
`mdp_isolation_wait` (seed 88) the same code runs on two threads and only
thread 0 aliases. Thread 0 has 150 load and 149 store waits and thread 1 none.

A branch flush now clears every LFST entry of its thread at or after the SQ
tail that its checkpoint restores, so the LFST never names a killed store,
and two assertions check that every valid entry names a live, unissued store
and that the age check never rejects one. This does not lower the order
flushes of `mdp_lap_wrap`, whose hammock puts a trained store on each side of
a mispredicted branch: `make test TEST=mdp_lap_wrap` gives 19 (seed 90) and
22 (seed 190), and 10 to 22 per run over 24 seeds, against 13, 22 and 10 to 22
before the clear. Every one of those flushes was traced. About a third are
the first training of a pair. The rest come from the LFST keeping only the
youngest store of a set: the wrong-path store displaces the older, still
waiting store of the set, the clear then leaves the set empty, and the
correct-path store after the flush waits on nothing. The Verification
document gives the count of each kind per seed, and the specification states
the limit.

The random and mode-change tests now give every thread loops of store-load
pairs whose store address comes from a divide, so their `_mdp` variants train
and wait in every running thread (5 to 322 load waits per running thread and
seed in `make test`, the fewest in threads 2 and 3 of `mode_change_down_mdp`,
which run only until the change, where before the 15 runs had 0 to 5 in all), and each fails
if a running thread has no load wait.

The RV64 programs run on the design alone in SMT1 and in sets of two and four
in SMT2 and SMT4, and every commit log matches Spike's (`make rv64-run`,
16 runs), and so does every run again with elimination enabled on every
thread (`make rv64-run-move`, 16 runs, each failing if a running thread
eliminated no move or its NH_CNT_MOVE_ELIM differs from the commit port). Of
the six formal properties, `store_conservation`, `sb_order`,
`reconfig_bound` (a mode change committed at any cycle, with stores queued and
misses pending), `reconfig_stop` (a change stops exactly the threads whose
partition changes) and `commit_order` (SMT1 and SMT2) are proved unbounded,
and `reg_state`, now the four-state register property with the reference
counts, holds to depth 16 only (`make formal`). The Formal section of
the Verification document gives the engines, depths and what each harness
leaves out.

### Synthesis at 360 MHz, slow corner

`make synth` judges each unit run on its register-to-register,
input-to-register and register-to-output paths, and prints its port-to-port
path without judging it, because such a path lies between the flops of two
other units. The joined block is judged on its worst slack, and the run
prints each unit's worst port-to-port path with its slack in the joined
netlist. A missing or unparsed report line fails the run.

The table below is one `make synth` run on this release's RTL, as it printed
it. The nh_smt row is the joined netlist of the whole block and the other rows
are the unit runs it joined. Slack is in picoseconds against the 2778 ps
period. The run took 26.7 minutes with `SYN_JOBS=8` on an 8-core machine that
also ran the CI script.

| Run | Cells | Area (um2) | Flops | WNS | Reg-to-reg | In-to-reg | Reg-to-out | Port-to-port |
|---|---|---|---|---|---|---|---|---|
| nh_smt | 1008291 | 124644 | 85248 | +56 | +56 | +366 | +112 | +119 |
| nh_rename | 145473 | 18438 | 15773 | +121 | +1038 | +372 | +768 | +121 |
| nh_freelist | 161175 | 18924 | 9548 | +148 | +1041 | +248 | +933 | +148 |
| nh_rob | 176568 | 21740 | 19207 | -487 | +780 | +179 | +109 | -487 |
| nh_recover | 6467 | 826 | 812 | +958 | +1858 | +958 | +1519 | none |
| nh_sched | 238350 | 30214 | 16304 | -398 | +632 | -228 | +562 | -398 |
| nh_replay | 773 | 126 | 191 | +464 | +2290 | +1426 | +1343 | +464 |
| nh_lq | 121067 | 14159 | 7693 | +97 | +1066 | +122 | +129 | +97 |
| nh_sq | 89707 | 10398 | 6733 | +24 | +1544 | +721 | +856 | +24 |
| nh_sb | 21778 | 3032 | 2735 | +481 | +1545 | +912 | +1278 | +481 |
| nh_reconfig | 3079 | 416 | 437 | +1021 | +1966 | +1021 | +1524 | none |
| nh_regs | 3833 | 544 | 573 | +140 | +1930 | +1033 | +1204 | +140 |
| nh_mdp | 39684 | 5706 | 4910 | +136 | +760 | +136 | +1590 | none |

The whole block closes 360 MHz at the slow corner before layout, with every
endpoint met and +56 ps at worst, from `u_rob/u_window/window_valid_q` to
`u_lq/u_ring/tail_q`. Every unit run meets its three judged groups except
nh_sched, whose input-to-register group fails by 227.5 ps, so `make synth`
exits with an error. Move elimination's own paths meet: rename keeps
+1038 ps register to register with the elimination decision in R1 and the
extra bypass level in R2, and the free lists, with the increments in the
count stage and the distinct-register mark, keep +1041 ps.

The scheduler now reads a registered copy of the live mode, active mask and
caps, taken one cycle late, so no path starts at `live_i`. The lag cannot be
seen, because a field only changes for threads that are stopped (a cap change
leaves its thread stopped for one more cycle, and a mode change every thread
for at least five), and assertions in nh_sched check that no such thread has
a group in R2 or D while the copy differs. The room's held counts and bounds
are also worked out for every count of writes, so the late write count only
picks one. The old worst path, from `live_i` through the room and the port
binding into the age matrix (-312.4 ps on the move-elimination RTL and
-241.7 ps before it), now starts at `live_limit_q` with +632 ps. The inputs
that still fail are below, each with its worst path from the same netlists
(`find_timing_paths` from the input to every register, outside `make synth`).
The last column is the RTL before move elimination, synthesized with
`make synth UNIT=nh_sched` on the same flow.

| Input | Endpoint | Slack | Before move elimination |
|---|---|---|---|
| `shadow_poison_i` | `u_room/dropped_q` | -227.5 | -186.1 |
| `rob_head_i` | `u_room/dropped_q` | -187.3 | -210.6 |
| `disp_uop_i` | `u_half_b/u_age/pair_q` | -160.9 | -107.4 |
| `disp_raw_valid_i` | `u_half_b/u_age/pair_q` | -157.0 | -50.1 |
| `sb_drained_i` | `u_room/dropped_q` | -17.5 | -27.1 |

The first three end in the select-to-wakeup loop: the poison, the at-head
check of serializing uops and the SB-drained wait decide which entries may
issue, the age matrix picks, and the drop count of four entries is then
registered. Registering any of these inputs would cost the replay window or
every serializing uop a cycle. The D group's path runs through the port
binding into the age matrix of the half it writes. In the joined block, where
these inputs come from flops, the same endpoints meet (nh_replay's worst
through path, into `u_sched/u_room/dropped_q`, has +293 ps).

The port-to-port paths of each unit in the joined block, and the budgets for
the parts laid out on their own, are below. A budget is the period less the
latest arrival at any input of the part and the longest delay after any of
its outputs. For nh_rob that is negative, because its latest input and its
longest output lie on different paths, so `syn/through_sdc.py` refuses it and
nh_rob_proof still has no budget.

| Unit | Port-to-port slack in the joined block | Startpoint | Endpoint |
|---|---|---|---|
| nh_rename | +112.3 | `u_sched/u_room/dropped_q` | `fe_take_count_o` |
| nh_freelist | +289.2 | `u_rename/fl_pop_thread_o` | `fe_take_count_o` |
| nh_rob | +56.4 | `u_rob/u_window/window_valid_q` | `u_lq/u_ring/tail_q` |
| nh_sched | +112.3 | `u_sched/u_room/dropped_q` | `fe_take_count_o` |
| nh_replay | +293.3 | `u_lq/gen_pipe[1].u_pipe/outcome_o` | `u_sched/u_room/dropped_q` |
| nh_lq | +134.1 | `u_rename/r2_valid_q` | `fe_take_count_o` |
| nh_sq | +72.2 | `u_rob/u_window/window_valid_q` | `u_sb/block_q` |
| nh_sb | +411.2 | `u_reconfig/live_o` | `u_lq/u_ring/tail_q` |
| nh_reconfig | +1086.8 | `u_reconfig/active_before` | `fe_take_count_o` |
| nh_regs | +139.5 | `paddr_i` | `prdata_o` |

| Part | Latest input arrival | Longest delay after an output | Budget |
|---|---|---|---|
| nh_sched_bind (`u_sched/u_bind`) | 1108.8 | 1349.9 | 319.3 |
| nh_rob (`u_rob`) | 1583.4 | 2015.3 | -820.7 |

nh_recover and nh_mdp have no path from an input to an output.

The joined netlist of this run passes `make netlist-regress` (the 24 runs of
`dv/netlist/tests.txt`, every unit behind a library wrapper) and
`make netlist-reset` from X in Icarus. The Gate-level part of the
Verification document gives each run's time.

### Layout at 360 MHz

`make pnr UNIT=<unit>` takes one unit through the stock flow to the final
report, and `make pnr-report` reads each run into the table below (cells and
area without fillers, taps and decaps, utilization of the core, worst setup
and hold slack at the slow and fast corners from the extracted parasitics,
router DRC count and unrouted nets). A missing report, an unparsed line, a
negative slack, a DRC or an unrouted net fails it. Slack is in picoseconds.

A unit's inputs come from the flops of its neighbours, which hang on the same
clock tree. The minimum input delay (50 ps) is therefore timed against a
virtual clock whose source latency is the earliest clock arrival that the
run measures at any register of the unit, set after clock-tree synthesis,
measured again at global route, and lowered to the extracted arrival for the
final figures (`syn/constraint.sdc`, `syn/pnr_clock.tcl`). The maximum input
and output delays, the minimum output delay, the period and the uncertainty
are as before. The last two columns give the measured earliest arrival and
the latency used. Rows without them were laid out before this constraint,
with the minimum input delay against the ideal clock, so every registered
input then took 100 to 130 ps of hold buffering. On nh_replay, run to
clock-tree synthesis both ways, the latency (59.4 ps) cut the hold buffers
from 855 to 615 and the worst hold slack before repair from -134.8 to
-75.4 ps. The rest of the buffering comes from the spread of the unit's own
tree (59.4 to 132.4 ps), the 50 ps uncertainty and the 20 ps repair margin.

| Run | Cells | RAM macros | Area (um2) | Utilization (%) | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted nets | Earliest register clock | Input clock latency |
|---|---|---|---|---|---|---|---|---|---|---|---|---|
| nh_replay | 1925 | 0 | 206 | 66.6 | +277.5 | +52.3 | +515.7 | +15.6 | 0 | 0 | | |
| nh_regs | 6006 | 0 | 699 | 51.7 | +27.7 | +17.1 | +401.9 | +15.8 | 0 | 0 | 65.3 | 65.3 |
| nh_reconfig | 5164 | 0 | 564 | 54.5 | +656.4 | +16.2 | +1260.9 | +13.9 | 0 | 0 | 65.9 | 65.9 |
| nh_recover | 10821 | 0 | 1151 | 56.3 | +387.7 | +94.2 | +1109.8 | +14.7 | 0 | 0 | | |
| nh_sb | 25619 | 0 | 3376 | 33.4 | +386.9 | +26.8 | +574.6 | +16.2 | 0 | 0 | 109.7 | 109.7 |
| nh_sq_proof (proof size) | 14481 | 0 | 1712 | 45.0 | +62.4 | +24.2 | +422.6 | +16.4 | 0 | 0 | 82.6 | 82.6 |
| nh_lq_proof (proof size) | 21772 | 0 | 2474 | 33.5 | +75.6 | +23.2 | +428.3 | +13.0 | 0 | 0 | 98.0 | 98.0 |
| nh_rename_proof (proof size) | 27056 | 0 | 2993 | 37.6 | +31.4 | +31.3 | +382.6 | +10.6 | 0 | 0 | 99.7 | 99.7 |
| nh_freelist_proof (proof size) | 26036 | 0 | 3027 | 42.4 | +51.2 | +30.6 | +415.8 | +15.1 | 0 | 0 | 94.8 | 94.8 |
| nh_rob_proof (proof size, fails) | 20519 | 0 | 2527 | 34.5 | -11.4 | +32.7 | +375.4 | +17.1 | 0 | 0 | 93.6 | 93.6 |
| nh_sched_exec | 1571 | 0 | 160 | 62.5 | +323.8 | +51.3 | +539.5 | +17.8 | 0 | 0 | | |
| nh_sched_bind (fails) | 2299 | 0 | 230 | 55.7 | -317.7 | +156.1 | +243.5 | +98.7 | 0 | 0 | | |

nh_regs and nh_reconfig were laid out again on this release's RTL, with the
predictor's and the move-elimination registers, side by side at the default
utilization with three cores each (`make pnr UNIT=nh_regs`, `make pnr
UNIT=nh_reconfig`), in 8 and 6 minutes. Both are clean. nh_regs grew from 3,921 to
6,006 cells with the two sets of counters and their commit inputs.

nh_rename_proof and nh_freelist_proof were laid out side by side on this
release's RTL of nh_rename and nh_freelist, with move elimination, with three
cores each (`make pnr UNIT=nh_rename_proof`, `make pnr
UNIT=nh_freelist_proof`). nh_rename_proof ran at 30% and 0.45 and
nh_freelist_proof at the default utilization. Both are clean. With the input
clock latency, clock-tree synthesis repaired hold with 5,322 buffers on 1,929
endpoints of nh_rename_proof and 1,629 on 893 of nh_freelist_proof, and global
route then added 15 and 5. Detailed route needs 7.8 to 8.4 GB for either, and
the kernel's out-of-memory handler killed it twice in nh_rename_proof and
once in nh_freelist_proof while simulation builds shared the machine. Each restart resumed from the global-route
results, and the last, with the simulation builds made the handler's first
choice, took 44 minutes for both.

nh_sq_proof and nh_lq_proof were laid out on this release's RTL of nh_sq and
of the split nh_lq (`make pnr UNIT=nh_sq_proof`, `make pnr UNIT=nh_lq_proof`),
beside one other layout and simulations, with three cores each. nh_sq_proof
ran at the default utilization in 46 minutes, and nh_lq_proof at 30% and a
placement density of 0.45 in 40 minutes. Both are clean.

nh_sb and nh_rob_proof were laid out side by side on the RTL of this
release's nh_sb and nh_rob, at 30% utilization and a placement density of
0.45 (set for them in `syn/config.mk`, because both left over 9,000
violations after the first detailed-route pass at 40% and 0.55 and could not
finish), with three cores each and nothing else but simulations on the
machine. nh_sb took 1 hour 34 minutes and nh_rob_proof 1 hour 13 minutes.
Both first detailed-route passes again left over 8,000 violations (mostly
end-of-line keep-out on M2), and the later passes cleared them. nh_sb is
clean. nh_rob_proof fails setup by 11.4 ps at the slow corner on a path from
the input `lq_redo_i` straight to the output `commit_tag_o`, the unit's
port-to-port commit path, which the run charges 1000 ps at each end. Such a
path lies between the flops of two other units, and may be given a budget
from the joined block of a `make synth` run (`syn/through_sdc.py`). The
whole-block run of this release gives no usable budget for nh_rob (see
Synthesis at 360 MHz), so the row fails as measured. Timed by path
group on the routed netlist at the slow corner (`find_timing_paths` on the
run's final database and parasitics, outside `make pnr`), register to
register has +886.1 ps, input to register +618.0 ps and register to output
+241.5 ps, so only the port-to-port group fails.

Three more runs did not reach the final report. Their figures at the last
stage each reached are below, from the flow's own metrics (worst setup slack
at the slow corner and worst hold slack at the fast corner, before
extraction). The first two were made on the RTL of the last release before
the input clock latency, and the third on this release's nh_mdp with it.
nh_rename_proof has since been laid out clean (first table).

| Run | Last stage reached | Utilization (%) | Setup | Hold | Detailed-route violations | How it ended |
|---|---|---|---|---|---|---|
| nh_rename_proof | global route | 43.9 after clock-tree synthesis | +21.7 after clock-tree synthesis | -101.0 after clock-tree synthesis | | failed, routing congestion |
| nh_mdp | clock-tree synthesis | 46.8 | +24.9 | -275.2, not repaired | | stopped in global route |
| nh_mdp (this release) | first detailed-route pass | 34.0 after global route | +57.3 after global route | +20.2 after global route | 10,124 at 40% of the first pass | killed for want of memory |

nh_rename_proof failed global route twice. At 40%
utilization and a placement density of 0.55 it overflowed the first global
route, and at 30% and 0.45 (the block for it in `syn/config.mk`) the first
global route had no overflow, but the hold repair then added 4,737 buffers
and the incremental route overflowed. nh_mdp (37,403 cells then, under the
40,000 that are laid out at full size) could not repair hold on all 4,789
endpoints that needed it after clock-tree synthesis, and its worst, -275 ps,
is at `mode_q`, fed straight from `live_i`. Both hold failures came from the
minimum input delay against the ideal clock, which the input clock latency
now relaxes. With it, this release's nh_mdp (39,684 cells, at 30% and 0.45,
four cores) repaired hold after clock-tree synthesis with 5,876 buffers on
4,703 endpoints, and met setup and hold at global route with an input clock
latency of 171.8 ps. Its detailed route, 21 minutes in, was killed by the
kernel's out-of-memory handler at 12.5 GB, while a second layout and several
simulations shared the 24 GB machine.

nh_recover was laid out from its RTL with the per-thread flush copy, in 35
minutes and 3.6 GB.

nh_sched_exec and nh_sched_bind, two parts of the scheduler (see below), were
laid out at full size (`make pnr UNIT=nh_sched_exec`, `make pnr
UNIT=nh_sched_bind`). nh_sched_bind fails setup by 317.7 ps at the slow corner
on a path from `placed_count_i` to `placed_count_o`. The unit is logic between
ports, and the run charges 1000 ps of input and output delay, which leaves 778
ps for a path that takes about 1100 ps. In the block its inputs and outputs
are inside the scheduler, so this figure does not carry over, but the row
fails as the flow measures it.
nh_recover and nh_sb were laid out with the setup repair capped at 300 steps a
call (`MAX_REPAIR_TIMING_ITER` in `syn/config.mk`, through
`syn/pnr_repair.tcl`). The three units above them were laid out before the
cap and were not run again.

The scheduler was too large to lay out even at the proof size (16 entries in
two halves of 8, two threads), so we looked at where its cells go and took out
two structures that were larger than their job. The ready tables of the two
register classes each kept a recent-wakeup table and its compares, although a
wakeup bus carries one class at a time, so the other class's copy was always
empty. One table with a class bit in each entry now serves both. The age
matrices kept a bit for every ordered pair of entries, while two valid entries
are always ordered one way, so they now keep one bit per pair and read the
other direction as its complement. The write of a new entry's pair bits
gathers the earlier writes of its group with an OR instead of a priority
chain, which gives the same bits.

The figures below are the flow's hierarchical statistics after its synthesis
step, with slack in picoseconds from `syn/timing.tcl`. `syn/syn.mk` has no
proof-size target, so both proof-size runs call the flow's `synth` target and
then `syn/timing.tcl` as `make synth UNIT=nh_sched` does, with the run named
`nh_sched_proof` (which selects the proof-size configuration in
`syn/config.mk`). They were made on the same machine one after the other, the
first on the RTL before these changes.

| Part of nh_sched at the proof size | Cells before | Cells after |
|---|---|---|
| Half A, own logic and age matrix | 20,807 | 20,181 |
| Half B, own logic and age matrix | 19,693 | 19,470 |
| Ready table (two before, one after) | 18,440 | 9,982 |
| nh_sched own logic (issue registers, dispatch preparation, free search) | 8,409 | 8,155 |
| Result booking (four ports) | 3,040 | 2,997 |
| Room | 1,480 | 1,554 |
| Port binding | 910 | 940 |
| Whole scheduler | 72,779 | 63,279 |
| Flops | 5,517 | 5,165 |
| Worst slack, port-charged | -64.7 | -88.6 |
| Worst slack, register to register | +970.4 | +929.6 |

At full size, `make synth UNIT=nh_sched` on the RTL with the shared table and
the pair bits, but before the OR in the pair write and before the room's
registered counts, gave 232,040 cells and 15,567 flops against 248,604 and
16,903 before, a worst slack of -362 ps (before -345) and a
register-to-register slack of +709 ps (before +757), on a path from the room's
placed counts through the port binding and the dispatch write enables into
the age matrix of half A. The final RTL, with the registered counts as well,
is 229,798 cells in the Synthesis table, where the drop counts set the
scheduler's worst paths.

Only the halves grow with the entry count, about 2,500 cells an entry, and
the rest is about 23,600 cells at the proof size, so no entry count brings
the whole scheduler under the 30,000 cells that this machine routes in an
hour. We therefore lay out the scheduler by its parts, from the same files,
`syn/config.mk` and `syn/constraint.sdc`. The cells are those after the flow's
synthesis step of each run, as `make pnr` calls it. nh_sched_exec and
nh_sched_bind are in the layout table above. The two halves were laid out side
by side on this release's RTL at 40% and 0.55 with four cores each. Half B
routed clean (24,961 cells, 47.1%, 0 DRC, hold met at both corners, BC setup
+255.7 ps) but fails setup at the slow corner by 247.2 ps on a path from
`rob_head_i` straight to `grant_payload_o`, which the run charges 1000 ps at
each end and which has no budget yet. Half A left 15,186 violations after its
first detailed-route pass and 3,828 after its third, and was stopped there
when the time for it ran out, so `syn/config.mk` now spreads it at 30% and
0.45 for its next run. The ready table has not been laid out.

| Run | Part and size | Cells after synthesis |
|---|---|---|
| `make pnr UNIT=nh_sched_half_a_proof` | half A (int0, int1, ld0, st), 8 entries, two threads | 20,369 |
| `make pnr UNIT=nh_sched_half_b_proof` | half B (int2, fp, ld1), 8 entries, two threads | 19,428 |
| `make pnr UNIT=nh_sched_ready` | ready table, both classes, full size | 29,584 |
| `make pnr UNIT=nh_sched_exec` | booking of one execution port | 780 |
| `make pnr UNIT=nh_sched_bind` | port binding, full size | 1,509 |

These runs leave out nh_sched's own logic (12,451 cells at full size, 8,155 at
the proof size) and nh_sched_room. They could be laid out only with the
halves and the ready table as hard blocks in the flow's hierarchical mode,
which is not set up. At full size a half is about 92,000 cells, beyond this
machine.

A run named `<unit>_proof` lays out that unit at the proof-size configuration
from the same files. After synthesis these are 11,070 cells (nh_sq, before
the predictor state), 18,667 (nh_lq), 16,923 (nh_rob), 18,571 (nh_rename) and
19,208 (nh_freelist), and their layouts took one to two and a half hours
each on a shared machine. nh_rob_proof of this release is in the first table
above, and the earlier runs of nh_lq_proof and nh_rename_proof in the second
(both have since been laid out clean). nh_lq_proof had 27,434 cells without
taps and end caps after global route, 3,073 of them hold buffers, and its
worst setup path was port to port (`alloc_i` to `alloc_lq_idx_o`, with +964 ps
register to register). The proof-size whole block was 170,112 cells before the
scheduler changes above.

## Known issues

| Issue | Reason |
|---|---|
| Unit-level setup misses | Under the `make synth` verdict (see Synthesis at 360 MHz) a unit run must meet its register-to-register, input-to-register and register-to-output paths. In the whole-block `make synth` of this release every unit does except nh_sched, whose input-to-register group fails by 227.5 ps, so `make synth` exits with an error while the joined block closes with +56 ps. The failing inputs are `shadow_poison_i` (-227.5 ps), `rob_head_i` (-187.3), `disp_uop_i` (-160.9), `disp_raw_valid_i` (-157.0) and `sb_drained_i` (-17.5). The first three and the last end in the select-to-wakeup loop and its drop count, and failed by similar amounts before move elimination (-186.1, -210.6 and -27.1). The D group's path into the age matrix failed by 107.4 ps before move elimination, and the move bit in the binding's entry test now adds about 53 ps to it. Registering the loop's inputs would cost the replay window or every serializing uop a cycle, and no restructure of the loop or of the binding has been tried. The move-elimination path from `live_i`, which failed by 312.4 ps, is fixed by the scheduler's registered copy of the live fields. nh_rob (-487 ps, `lq_redo_i` to `commit_o`) and nh_sched (-398 ps) also fail port to port, which the verdict leaves to the joined block, where both meet. |
| Coverage exclusions | The coverage figures leave out the lines and branches that `dv/coverage/exclusions.txt` lists, each with its reason there and in the Coverage part of the Verification document. Five branches of the last release cannot be reached by design. The row functions of nh_rob_ptr, rewritten without a modulo, have case arms that return a row at every mode change, which Verilator does not count (six lines), and a clamp of a mode shift above the largest built one, which cannot happen (two branches). The new exclusions were checked on one seed of the ROB unit testbench with the coverage report of that file alone. |
| One mutant waived by reasoning | m15 (ROB mispredict reset value) is waived because the flag is read only together with done, which allocation clears. No proof shows it, because eqy pairs the flag registers one to one and finds their reset values differ. |
| Register-state proof bounded | `reg_state`, the four-state property of the Move elimination section with the reference counts and shared registers, holds to depth 16 only in `make formal`, about 7 cycles after the reset build, in SMT2. The depth-16 run now uses bitwuzla and also checks that the free-list slots hold exactly the free registers. `make formal-deep` (depth 28, about two laps of a thread's SMT2 list, outside CI, bitwuzla) passed steps 0 to 17 and timed out in step 18 after 2,700 s, so it fails, and each further step took about three times as long as the one before. abc bmc3 and boolector stopped in step 15. One-step induction with the strengthening invariants (`make formal-induct`, outside CI) gave no answer in 22 minutes, and abc pdr did not converge in 900 s, so there is no unbounded proof and the invariants are not known to be inductive. The depth-16 run reaches the first push stage only in its last steps, and the SVA simulation of the harness checks the rest. |
| Layout of most units not finished | Clean at 360 MHz on the current RTL: nh_replay, nh_regs, nh_reconfig, nh_recover and nh_sb at full size, nh_rename_proof, nh_freelist_proof, nh_sq_proof and nh_lq_proof at the proof size, and nh_sched_exec. nh_rob_proof routes with no DRC but fails setup by 11.4 ps on its port-to-port path from `lq_redo_i` to `commit_tag_o`, on its RTL before the move bit. The whole-block `make synth` of this release gives nh_rob a budget of -820.7 ps, because the budget takes the latest arrival at any input and the longest delay after any output, which lie on different paths, so `syn/through_sdc.py` refuses it, and a budget per path is not built. nh_sched_bind fails by 317.7 ps on a port-to-port path, on its RTL before the move bit. Laid out again on this RTL, it stops in clock-tree synthesis, because the part has no registers and the input clock latency step (`syn/pnr_clock.tcl`) finds no register arrival to measure, which it treats as an error. Its budget from the same run is 319.3 ps, against about 1,100 ps that the path takes, so the same applies. nh_mdp met setup and hold at global route but its detailed route was killed for want of memory (12.5 GB). The proof-size half B of the scheduler routes clean but fails setup by 247.2 ps on a port-to-port path (`rob_head_i` to `grant_payload_o`), and half A was stopped in detailed route with 3,828 violations left. Not laid out on the current RTL: nh_rob_proof, nh_mdp, nh_sched_bind, nh_sched_half_a_proof, the ready table, and nh_sched's own logic and nh_sched_room, which no part yet contains. Detailed route of a proof-size unit needs 7.8 to 8.4 GB, and three of this release's routes were killed for want of memory while simulation builds shared the machine. |
| Gate-level checks beside the regress | `make netlist-regress` passed all 24 runs of `dv/netlist/tests.txt`, the predictor tests `mdp_train_smt1` and `mdp_isolation_wait` among them, and `make netlist-reset` from X in Icarus, on the joined netlist of this release's whole-block `make synth`, with every unit behind a Verilator library wrapper. Only the runs of that list went on the netlist, not the whole test list, no timing is simulated, and `make netlist-unit-test` was not run on this netlist. |
| Move elimination open points | Move elimination is built and runs in the test list, the `_move` variants, `move_storm`, `make rv64-run-move`, the unit testbenches and `make formal`, and the whole-block `make synth` closes with it (see Unit-level setup misses for the scheduler's unit run). The ME-1 case at the top level has its reconfiguration flush four cycles after the last commit, not in the cycle after it, because no thread flush can come sooner, so only unit-rename and unit-refcount start a walk right after the last commit. The class tests (`move_class_int`, `move_class_fp`, `move_class_switch`) run in SMT4 only, compare the counters with the commit port only at the end of each run, and try the reserved class once per run. The mode-change `_move` variants carry no FP copies across their mode change, and the random `_move` variants do not run the ROB mirror, so a copy that should have been eliminated but executed is caught only by the directed tests, the class tests and `move_storm`. The leak probe of the move tests cannot run for integer registers in SMT1 and SMT2. In `dv/unit/sched` the move cases run in SMT1 on thread 0 with thread flushes only, the exact issue timing is checked only with ALU, multiply and load-hit producers, and a move that wrongly marks its register not ready is caught by `move_scene` and by the stall limit of the random move tests but not by `move_chain`. nh_rename.sv has 612 non-comment lines, about 470 without its assertions. |
| Reconfiguration flush never meets a commit | `cap_change_commit_flush` asks for a commit of thread 3 within three edges of its reconfiguration flush, the case of review row TM-6, and fails because the case cannot occur. Every thread flush is asked for by the ROB head, which stops the thread's commit from that cycle, and reaches `flush_o` three cycles later at the earliest, so a thread's last commit is at least four cycles before its flush (asserted in every top-level test by `a_thread_flush_clear_of_commit`). The test stays in the list and in `dv/tests/known_issues.txt`. A cap change of a thread with an empty ROB is not flushed, as the Reconfiguration section states (review row RC-1, test `cap_change_empty_rob`). |
| Store-set predictor open points | The LFST keeps only the youngest store of each set. In `mdp_lap_wrap`, whose hammock has a trained store on each side of a mispredicted branch, the wrong-path store displaces the older store of the set that is still waiting on a divide, the branch flush then clears the entry, and the correct-path store after the flush waits on nothing, so the load after the join passes the older store and flushes its thread. This gives about two thirds of the 10 to 22 order flushes per run (224 and 17 of 358 over 24 seeds, the rest being first trainings), and the branch-flush clear does not change it. Keeping one more store per set (about 512 flops) or a copy of the LFST per checkpoint (about 8,192) would remove it, and either needs a design review first. nh_mdp has no layout on its current RTL. With every thread enabled the 16 RV64 runs match Spike (`make rv64-run-mdp`, outside CI, last run before this round), but only 4 of the 16 sets have any wait. The top-level tests check waits through the counters and the ports, and no model says which uop should wait on which store. |
| CI time on two cores not measured | `.ci/run` on a clean clone of this release's RTL and tests with an empty HOME passed in 22.0 minutes of wall time and 110.5 CPU-minutes (6334 s user and 295 s system, from `/usr/bin/time`) on 8 cores, beside a gate-level build. Spread evenly over 2 cores that would be about 55 minutes, inside the 120-minute limit, but that is an estimate and was not run on 2 cores. The heaviest parts are the mutants (16.3 CPU-minutes) and the test list and unit runs, which run once in `make test` and `make unit` and again in the coverage build. |
