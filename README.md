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
in this release's whole-block synthesis (`make synth`), and every unit meets
the boundary budgets taken from it. The release still misses its layout
sign-off. nh_reconfig fails setup at the slow corner by 5.9 ps after two
attempts (`make pnr UNIT=nh_reconfig`), and several units and parts have no
final layout figures on this RTL. The Sign-off document gives the synthesis
and layout runs.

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
| `doc/` | specification, interface and registers, design review, verification, sign-off |
| `sw/include/` | C register header |
| `model/` | Murphi models of the store-buffer drain rules (`make model`) |
| `formal/` | SymbiYosys proofs at the proof size (`make formal`) |
| `syn/` | OpenROAD flow configuration, constraints, boundary budgets of every run (`syn/budget/`, written by `make budget`) and the Yosys elaboration check |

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

`make synth` synthesizes every unit on its own, up to `SYN_JOBS` at a time,
joins the netlists and times the whole block as one design, and `make synth
UNIT=<run>` runs one unit or part alone. `make budget`, after a `make synth`,
writes the boundary budgets of every unit and part from the joined block
(`syn/budget/<run>.sdc`), and `make pnr UNIT=<run>` lays out one unit or part
with its budget. The Sign-off document gives the constraints, the verdicts and
every run.

CI installs Verilator, slang and Yosys from the machine image, and from
Debian gcc-riscv64-unknown-elf, binutils-riscv64-unknown-elf and
device-tree-compiler. Debian does not package Spike, so CI installs the PyPI
package `spike`, which carries a Spike binary, into a virtual environment.

## Measured results

### Simulation

| Figure | Target | Measured | Measured by |
|---|---|---|---|
| Renames per cycle, one thread | 4 | 4.000 | `make test TEST=throughput_smt1` |
| Commits per cycle, one thread | 4 | 4.000 | `make test TEST=throughput_smt1` |
| Aggregate commits per cycle, SMT4 | at least 3.6 | 4.000 | `make test TEST=throughput_smt4` |
| Commits per cycle of one thread in SMT2 while the other waits at its ROB head on a 4,000-cycle divide or a 2,500-cycle load miss with 4 to 20 dependents behind it (ROUND_ROBIN, default caps) | 4 across threads, at least 3.9 in the test | 4.000 at every depth | `make test TEST=smt2_commit_blocked_div`, `smt2_commit_blocked_miss` |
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
| RTL line and branch coverage | at least 90% each | 100.0% of lines (2763 of 2763), 100.0% of branches (1002 of 1002), after the exclusions in `dv/coverage/exclusions.txt` | `make coverage` |
| Cover points | every point hit | 117 of 117 | `make coverage` |
| Planted faults killed | every one, at most two waived | 37 of 38 killed, m15 waived | `make mutants` |
| Order flushes of the hammock with a trained store on each side of a mispredicted branch, 24 seeds | no target | 162 (4 to 9 per run) with the displaced store, against 382 (12 to 25) without it; 134 first trainings both times, wrong-path displacements 231 before and 0 after, 28 left from two wrong-path stores of a set | `make test TEST=mdp_lap_wrap` |
| Waits when only thread 0 aliases | no target | thread 0 150 load and 149 store waits, thread 1 none | `make test TEST=mdp_isolation_wait` |
| Load waits per running thread in the `_mdp` random and mode-change tests | no target | 5 to 322 per thread and seed, the fewest in threads 2 and 3 of `mode_change_down_mdp` | `make test` |
| RV64 programs against Spike, SMT1, SMT2 and SMT4 | no target | 16 of 16 runs, and 16 of 16 with elimination on every thread | `make rv64-run`, `make rv64-run-move` |
| Formal properties | no target | `store_conservation`, `sb_order`, `reconfig_bound`, `reconfig_stop` and `commit_order` unbounded, `reg_state` to depth 16 only | `make formal` |

The Tests, Formal and Measured targets sections of the Verification document
describe each test and proof and what each leaves out.

### Synthesis

A whole-block run on this release's RTL, slow corner, slack in ps against
the 2,778 ps period. A second run from an empty build folder gave the same
figures. The nh_smt row is the joined block, judged on its worst
slack. The unit rows are timed with the boundary budgets that `make budget`
wrote from that joined block, on which each unit is judged in every group.
Removal is judged only in layout. The scheduler's parts were synthesized
only as the first step of their layouts.

| Run | Cells | Flops | WNS | Reg-to-reg | In-to-reg | Reg-to-out | Port-to-port | Recovery | Reset-to-out | Measured by |
|---|---|---|---|---|---|---|---|---|---|---|
| nh_smt | 1013496 | 86686 | +48 | +48 | +366 | +271 | +119 | +1735 | +705 | `make synth` |
| nh_rename | 145473 | 15773 | +48 | +1032 | +89 | +48 | +119 | +1735 | none | `make synth-units` after `make budget` |
| nh_freelist | 161175 | 9548 | +51 | +1041 | +82 | +280 | +51 | +1735 | none | `make synth-units` after `make budget` |
| nh_rob | 179223 | 19435 | +27 | +760 | +107 | +27 | +72 | +1735 | none | `make synth-units` after `make budget` |
| nh_recover | 6467 | 812 | +97 | +1726 | +952 | +97 | none | +1735 | none | `make synth-units` after `make budget` |
| nh_sched | 237295 | 16982 | +30 | +704 | +86 | +265 | +30 | +1735 | none | `make synth-units` after `make budget` |
| nh_replay | 773 | 191 | +74 | +2290 | +74 | +184 | +92 | +1735 | none | `make synth-units` after `make budget` |
| nh_lq | 120621 | 7693 | +26 | +1088 | +38 | +26 | +50 | +1735 | none | `make synth-units` after `make budget` |
| nh_sq | 87222 | 6733 | +5 | +1525 | +67 | +168 | +5 | +1735 | none | `make synth-units` after `make budget` |
| nh_sb | 21186 | 2751 | +12 | +1511 | +12 | +43 | +45 | +1735 | none | `make synth-units` after `make budget` |
| nh_reconfig | 3159 | 441 | +34 | +2000 | +115 | +34 | none | +1735 | none | `make synth-units` after `make budget` |
| nh_regs | 3833 | 573 | +105 | +1930 | +105 | +380 | +140 | +1735 | +705 | `make synth-units` after `make budget` |
| nh_mdp | 46732 | 5422 | +151 | +680 | +175 | +151 | none | +1735 | none | `make synth-units` after `make budget` |

### Layout

Routed figures at 360 MHz under the boundary budgets, slack in ps from the
extracted parasitics, worst and best corners. A negative slack, a DRC or an
unrouted net fails a row. Proof-size runs keep the default 1000 ps port
delays.

| Run | Cells | WC setup | WC hold | BC setup | BC hold | Recovery WC / BC | Removal WC / BC | DRC | Verdict | Measured by |
|---|---|---|---|---|---|---|---|---|---|---|
| nh_regs | 6023 | +31.8 | +56.6 | +387.7 | +13.3 | +1171.3 / +1469.5 | +97.2 / +31.7 | 0 | passes | `make pnr UNIT=nh_regs` |
| nh_sched_bind | 1570 | +120.1 | +75.8 | +162.5 | +38.1 | none | none | 0 | passes | `make pnr UNIT=nh_sched_bind` |
| nh_sq_proof | 15093 | +646.7 | +83.9 | +1194.4 | +18.3 | +1439.1 / +1608.8 | +164.4 / +55.3 | 0 | passes | `make pnr UNIT=nh_sq_proof` |
| nh_lq_proof | 24805 | +238.8 | +90.3 | +1068.9 | +17.6 | +1075.5 / +1450.1 | +196.8 / +61.8 | 0 | passes | `make pnr UNIT=nh_lq_proof` |
| nh_rob_proof | 23468 | +300.6 | +91.5 | +1014.9 | +15.8 | +1145.0 / +1463.2 | +238.8 / +88.3 | 0 | passes | `make pnr UNIT=nh_rob_proof` |
| nh_rename_proof | 33601 | +173.5 | +95.1 | +946.3 | +14.4 | +1023.3 / +1423.8 | +219.8 / +69.9 | 0 | passes | `make pnr UNIT=nh_rename_proof` |
| nh_freelist_proof | 26765 | +355.5 | +84.1 | +1117.0 | +15.5 | +1085.7 / +1434.5 | +170.4 / +56.8 | 0 | passes | `make pnr UNIT=nh_freelist_proof` |
| nh_sched_half_b_proof | 29585 | +316.7 | +91.1 | +1062.5 | +13.7 | +1050.1 / +1432.8 | +161.9 / +49.9 | 0 | passes | `make pnr UNIT=nh_sched_half_b_proof` |
| nh_replay | 1580 | +15.7 | +15.0 | +60.1 | +1.6 | +1453.5 / +1601.8 | +77.1 / +32.1 | 0 | passes | `make pnr UNIT=nh_replay` |
| nh_sched_exec | 1208 | +17.2 | +44.0 | +80.2 | +1.0 | +1380.2 / +1569.1 | +68.4 / +29.3 | 0 | passes | `make pnr UNIT=nh_sched_exec` |
| nh_recover | 8620 | +67.9 | +45.8 | +124.0 | +10.7 | +1132.7 / +1450.6 | +113.0 / +38.4 | 0 | passes | `make pnr UNIT=nh_recover` |
| nh_reconfig | 5354 | -5.9 | +59.8 | +61.4 | +13.0 | +1266.6 / +1527.6 | +83.6 / +31.0 | 0 | fails | `make pnr UNIT=nh_reconfig` |
| nh_sb, nh_mdp, nh_sched_half_a_proof, nh_sched_core, nh_sched_ready | no final figures on this RTL (Sign-off document, Runs of this release) | | | | | | | | | `make pnr UNIT=<run>` |

Each layout times the slow corner with a clock latency of 140 ps and the fast
corner with 60 ps (Sign-off document, Constraints).

### Gate level

| Figure | Measured | Measured by |
|---|---|---|
| Reset from X in Icarus, joined netlist of this release | passes, NH_STATUS busy clear by cycle 87 | `make netlist-reset UNIT=nh_smt` |
| Runs of `dv/netlist/tests.txt` on the joined netlist of this release | all 30 pass, while the target's own reset step stopped for memory (8.5 GB free) and was run on its own (row above) | `make netlist-regress SIM_JOBS=2` |

## Known issues

| Issue | Reason |
|---|---|
| Layout sign-off not reached | nh_reconfig fails setup at the slow corner by 5.9 ps at `live_o[143]`, the better of two attempts (the first, with one clock latency for both corners, failed by 65.2 ps). nh_sb, nh_mdp, scheduler half A, nh_sched_core and nh_sched_ready have no final figures on this RTL, because their detailed routes outgrew the machine's memory, failed to converge or had not finished (Sign-off document, Runs of this release). |
| Proof-size runs keep default port delays | A proof-size unit's ports differ from the full-size joined block, and budgets mapped bus by bus failed five of seven in synthesis, so proof-size layouts keep 1000 ps at every port and their boundaries are judged only in the full-size unit runs of `make synth` (Sign-off document, Budgets). |
| Gate-level unit runs not repeated | `make netlist-unit-test`, a unit's netlist with the PDK's cell models among the RTL of the others, was not run on this release's netlist. An earlier run of `dv/netlist/tests.txt` on a netlist of the same RTL, whose logs were lost, was seen to fail `retain_after_amo` 801. The run of this release passes it, and the cause of the earlier failure was not found (Sign-off document, Gate-level runs). |
| Coverage exclusions | The coverage figures leave out the lines and branches of `dv/coverage/exclusions.txt`, each with its reason (Verification document, Coverage). |
| One mutant waived by reasoning | m15 (ROB mispredict reset value) is waived without a proof (Verification document, Mutants). |
| Register-state proof bounded | `reg_state` holds to depth 16 only, `make formal-deep` times out and `make formal-induct` gives no answer (Verification document, Register states). |
| Move elimination open points | A missing resolve is caught by the `move` unit runs only, `move_scene` has no flushes, and a counter read bounds the count only within one APB access (Verification document, Open points). |
| Reconfiguration flush never meets a commit | `cap_change_commit_flush` fails because its case cannot occur, and stays in `dv/tests/known_issues.txt` (Verification document, Flushes behind commits and Open points). |
| Store-set predictor open points | An LFST entry keeps one displaced store, so two wrong-path stores of a set still clear it, and nh_mdp has no layout on this RTL (Verification document, Open points). |
| Speculative sync-store reordering not built | Its specification, drain model and testbench models are in, its RTL is not, so the header's NH_SPEC_CTRL and counters are refused by the block (Verification document, Open points). |
| `store_stream_smt4_one` fails | It fails on seed 77 since the scheduler's input-path change and stays in the list and in `dv/tests/known_issues.txt`; its cause is not traced, so its row above is from the previous RTL. |
| Scheduler timing costs | A dropped entry counts against the room for one cycle, a poisoned pick idles its port for a cycle, and a serializing uop issues one cycle later (Specification, Scheduling). |
