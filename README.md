# Newhaven-SMT

Newhaven-SMT is the rename, schedule, replay and load-store subsystem of a
four-thread simultaneous-multithreading RV64 out-of-order core under total
store order. Decoded groups of four uops are renamed onto shared physical
registers, wait in a 64-entry scheduler, issue on seven ports to execution
units outside the block, and commit in order per thread from a 192-entry
reorder buffer. Committed stores drain to the L1 data cache through a 16-entry
store buffer that lets stores inside data-race-free regions perform out of
order. Modes, caps and policies are set at run time over APB3.

This is version 1.0. Every feature of the requirements is built and tested at
the top level. The release misses its timing and layout sign-off (the whole
block fails 360 MHz on a few paths, and most units have not been laid out),
and the Known issues table gives the best figures reached.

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
(the top-level suite on fixed seeds, the random and mode-change tests on three
seeds each), `make unit` (the unit testbenches), `make refcheck` (the
reference model and the design against Spike on the RV64 programs, and the
memory-order checker on its own cases), `make coverage` (line, branch and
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
| SB-full stall cycles, REGION against STRICT (SMT1, one store in five missing for 150 cycles), counted by the testbench at the ports | at least 50% fewer | 2627 against 11501, 77% fewer, and the block's own counter agrees exactly | `make test TEST=sb_stall_region` |
| Hitting stores leaving back to back (SMT1, 192 stores, STRICT and REGION) | one request per cycle while a store is due | 192 of 192 due cycles carry a request, in one run of 192, under both policies | `make test TEST=store_stream` |
| Mode change after the later of NH_COMMIT and the last affected store | at most 256 cycles | 107 to 123 over the mode-change tests, 8 to 30 for a cap change | `make test TEST=mode_change`, `mode_change_down`, `reconfig_smt4_to_smt2`, `smt4_to_smt1_retained`, `smt4_to_smt1_replay_retained`, `reconfig_wrong_path_store`, `restart_in_region` |
| Longest commit gap of an unaffected thread | at most 32 cycles | 9 (`commit_gap`), 4 to 9 (cap change of thread 3 under random traffic) | `make test TEST=commit_gap`, `reconfig_smt4_to_smt2` |
| RTL line and branch coverage | at least 90% each | 99.7% of lines (2247 of 2253), 99.8% of branches (816 of 818) | `make coverage` |
| Cover points | every point hit | 69 of 69 | `make coverage` |
| Planted faults killed | every one, at most two waived | 29 of 30 killed, m15 waived | `make mutants` |

The RV64 programs run on the design alone in SMT1 and in sets of two and four
in SMT2 and SMT4, and every commit log matches Spike's (`make rv64-run`,
16 runs). Of the six formal properties, `store_conservation`, `sb_order`,
`reconfig_bound` (a mode change committed at any cycle, with stores queued and
misses pending), `reconfig_stop` (a change stops exactly the threads whose
partition changes) and `commit_order` (SMT1 and SMT2) are proved unbounded,
and `reg_state` holds to depth 16 only (`make formal`). The Formal section of
the Verification document gives the engines, depths and what each harness
leaves out.

### Synthesis at 360 MHz, slow corner

Figures from `make synth` on the final RTL, as it prints them. The nh_smt row
is the joined netlist of the whole block and the other rows are the unit runs
it joined. Slack is in picoseconds against the 2778 ps period. The run was
made in two steps: `make synth` on the RTL before the free lists' last change,
and then, after it, the free-list unit and the join and timing steps again,
which is what `make synth` redoes for that change. No other unit's RTL
differs between the two.

| Run | Cells | Area (um2) | Flops | RAM macros | WNS | TNS | Reg-to-reg WNS | Worst path |
|---|---|---|---|---|---|---|---|---|
| nh_smt | 909823 | 110900 | 75386 | 0 | -175 | -790 | -175 | `u_rob/u_window/window_valid_q` to `u_sb/any_evict_q` |
| nh_rename | 147767 | 18654 | 15637 | 0 | +86 | 0 | +798 | `fe_uop_i` to `fl_rd_thread_o`, port to port |
| nh_freelist | 113178 | 12567 | 6734 | 0 | +127 | 0 | +911 | `pop_int_i` to `avail_int_o` |
| nh_rob | 176475 | 21705 | 19024 | 0 | -499 | -157953 | +804 | `lq_redo_i` to `commit_o`, port to port |
| nh_recover | 6467 | 826 | 812 | 0 | +958 | 0 | +1858 | |
| nh_sched | 252574 | 31815 | 16855 | 0 | -381 | -697195 | +637 | `live_i` to `u_room/room_thread_q` |
| nh_replay | 773 | 126 | 191 | 0 | +464 | 0 | +2290 | |
| nh_lq | 103700 | 12091 | 6464 | 0 | +20 | 0 | +966 | |
| nh_sq | 81633 | 9356 | 5901 | 0 | +36 | 0 | +1509 | `live_i` to `sq_avail_o` |
| nh_sb | 21763 | 2900 | 2603 | 0 | +330 | 0 | +1297 | `slot_performed_q` to `st_req_o` |
| nh_reconfig | 2825 | 387 | 407 | 0 | +1013 | 0 | +1988 | |
| nh_regs | 2335 | 354 | 430 | 0 | +246 | 0 | +2021 | `paddr_i` to `prdata_o` |

Eleven endpoints of the whole block fail, by 790 ps in total:

| Endpoint | Slack | Path |
|---|---|---|
| `u_sb/any_evict_q` | -175 | ROB commit window, the commit pick, the SQ's committed store, the SB's eviction summary |
| `u_sb/own_evict_q` (4 bits) | -84 to -116 | the same |
| `fe_take_thread_o` (2 bits) | -52 | the scheduler's registered room, its answer for the R2 group, rename's fit and take, against the 1000 ps output delay |
| `fe_take_count_o` (3 bits) | -27 to -29 | the same |
| `u_rename/ckpt_used_q[2]` | -0.1 | the same room answer into rename's checkpoint count |

Every other path closes. The earlier whole-block run failed by 783 ps (TNS
-8.1 us) on paths from nh_recover's flush flops through rename's dispatch kill
into the scheduler's port binding, room, age matrices and entry writes. Those
now start at flops: the scheduler binds from the D-stage valid bits before the
flush and the flush only sets the new entries' valid bits, the ROB room counts
the R2 group before the flush, and rename's kill checks read a per-thread copy
of the flushes from nh_recover. The free lists, which failed by 429 ps on the
ROB's commit, now take the commit from a register. The ROB's commit path was
shortened by about 50 ps only (the head entries' flags are registered), which
leaves the SB's eviction summary short.

The unit rows charge 1000 ps at each unit port, so a unit's worst path from a
port is pessimistic where its source in the block is a flop. That is why
nh_rob and nh_sched fail alone. In the block no scheduler endpoint fails, and
the ROB's commit path is the start of the SB miss above.

`make synth` takes as long as the slowest unit (nh_sched, about 40 minutes on
a machine shared with other builds) plus about 20 minutes to join and time the
block.

### Layout at 360 MHz

`make pnr UNIT=<unit>` takes one unit through the stock flow to the final
report, and `make pnr-report` reads each run into the table below (cells and
area without fillers, taps and decaps, utilization of the core, worst setup
and hold slack at the slow and fast corners from the extracted parasitics,
router DRC count and unrouted nets). A missing report, an unparsed line, a
negative slack, a DRC or an unrouted net fails it. Slack is in picoseconds.

| Run | Cells | RAM macros | Area (um2) | Utilization (%) | WC setup | WC hold | BC setup | BC hold | DRC | Unrouted nets |
|---|---|---|---|---|---|---|---|---|---|---|
| nh_replay | 1925 | 0 | 206 | 66.6 | +277.5 | +52.3 | +515.7 | +15.6 | 0 | 0 |
| nh_regs | 3921 | 0 | 465 | 53.2 | +62.6 | +64.2 | +423.3 | +16.9 | 0 | 0 |
| nh_reconfig | 5540 | 0 | 580 | 60.7 | +563.7 | +68.6 | +1216.6 | +16.1 | 0 | 0 |
| nh_recover | 10821 | 0 | 1151 | 56.3 | +387.7 | +94.2 | +1109.8 | +14.7 | 0 | 0 |
| nh_sq_proof (proof size) | 14690 | 0 | 1653 | 49.0 | +45.2 | +90.8 | +414.3 | +18.1 | 0 | 0 |
| nh_freelist_proof (proof size) | 20795 | 0 | 2350 | 43.4 | +41.9 | +89.3 | +415.1 | +16.1 | 0 | 0 |
| nh_sb | not routed | | | | -125.5 after global route | 0 violations | | | | |

nh_recover was laid out from its RTL with the per-thread flush copy, in 35
minutes and 3.6 GB. nh_sq and nh_freelist were laid out at the proof size from
the final RTL, whose files for these two units did not change in the last
round, in 2 hours and 2 hours 25 minutes on 2 cores each of a machine shared
with synthesis and simulation (`make pnr UNIT=nh_sq_proof`, `make pnr
UNIT=nh_freelist_proof`). nh_sb fails setup by 125.5 ps at the slow corner after
global route, on the 109 bits of `st_req_o`. That output is not registered:
the slot state goes through the oldest-ready choice, the thread round robin,
the slot index and a 16-to-1 selection of address, mask and data, and with
216 ps of clock-tree delay at the launch flop it arrives at 1854 ps against the
1728 ps that the output delay leaves. The flow's repair steps do not close it
in two runs, so the fix is in the RTL (register the store request, or choose
the next slot a cycle ahead). The second run was stopped in detailed route.
nh_recover and nh_sb were laid out with the setup repair capped at 300 steps a
call (`MAX_REPAIR_TIMING_ITER` in `syn/config.mk`, through
`syn/pnr_repair.tcl`). The three units above them were laid out before the
cap and were not run again.

The proof-size scheduler (16 entries in two halves of 8, two threads) was
synthesized once through the flow's synthesis step on the RTL before the last
round's room change, to see where its cells go: 75,270 cells. The figures
per module are the flow's hierarchical statistics.

| Part of nh_sched at the proof size | Cells | Flops |
|---|---|---|
| Two halves, own logic (grant read, wakeup compares, entry state, payload) | 38,544 | 2,952 |
| Two ready tables (integer and FP) | 18,400 | 634 |
| nh_sched own logic (issue registers, dispatch preparation, free search) | 8,409 | 1,217 |
| Room | 4,233 | 114 |
| Result booking (four ports) | 3,040 | 452 |
| Two age matrices | 1,734 | 128 |
| Port binding | 910 | 0 |

Only the halves and age matrices grow with the entry count, about 2,500
cells an entry. The rest scales with ports, wakeup buses and registers, and
every field keeps its full-size width at the proof size. From an unmapped
count of gates by source line, the largest single functions are the grant
read mux (about 12,900 cells) and the ready tables' dispatch read (about
10,500). Candidates that keep behaviour, none of them built yet: one shared
recent-wakeup table for both register classes instead of two in which the
other class's copy is always empty (about 5,000 cells), and one age bit per
pair (about 400). The room has been rewritten since this count.

A run named `<unit>_proof` lays out that unit at the proof-size configuration
from the same files. After synthesis these are 11,070 cells (nh_sq), 16,920
(nh_lq), 16,923 (nh_rob), 18,571 (nh_rename) and 19,208 (nh_freelist), about
an hour or more of layout each, and none was run. nh_sched is 75,723 cells
even at the proof size, and the proof-size whole block 170,112.

## Known issues

| Issue | Reason |
|---|---|
| Whole block misses 360 MHz | After two rounds of RTL fixes `make synth` gives the whole block a WNS of -175 ps and a TNS of -790 ps over eleven endpoints (from -783 ps and -8.1 us). The worst starts at `u_rob/u_window/window_valid_q` and crosses the ROB's commit pick and the SQ's committed store to `u_sb/any_evict_q` (-175) and `own_evict_q` (-84 to -116). The scheduler's room answer through rename's take misses the 1000 ps output delay of `fe_take_thread_o` (-52) and `fe_take_count_o` (-29), and reaches `u_rename/ckpt_used_q[2]` at -0.1. The next fixes would be an SB eviction summary worked out from its registered state with the incoming store added late, and a room answer that does not wait for the R2 group's split. The room has since been changed that way (rename reads per-thread bits worked out from the entry count and registered bounds), and that change has not been timed by `make synth`. |
| Unit-level setup misses | `nh_rob` (-499 ps, `lq_redo_i` to `commit_o`) and `nh_sched` (-381 ps, `live_i` to the room counts) fail on paths from unit ports, where the unit run charges 1000 ps at each end. Both sources are flops in the block, where no scheduler endpoint fails and the ROB's commit path is part of the SB miss above. |
| Coverage gaps | The six branches that were never taken in the last release are named in the Coverage part of the Verification document. Five cannot be reached by design and are excluded with their reasons, and the sixth (a branch port naming thread 2 or 3 at the proof size) is now taken by the ROB unit testbench. The drain-policy change held inside a region and taken at the region end is now made to happen at the top level by `drain_policy_region_end`. The row functions of nh_rob_ptr, rewritten without a modulo, leave six lines and two branches uncounted: the case arms that return a row, which run at every mode change, although Verilator counts none of those returns, and the clamp of a mode shift above the largest built one, which cannot happen. Neither is excluded yet. |
| One mutant waived by reasoning | m15 (ROB mispredict reset value) is waived because the flag is read only together with done, which allocation clears. No proof shows it, because eqy pairs the flag registers one to one and finds their reset values differ. |
| Register-state proof bounded | `reg_state` holds to depth 16, about 7 cycles after the reset build. Two laps of a free list need a depth of 28, which does not fit the CPU budget of `make formal`, and the invariants for an unbounded proof are not written. |
| Layout of most units not run | `make pnr` has laid out nh_replay, nh_regs, nh_reconfig and nh_recover clean at 360 MHz. nh_sb fails setup by 125.5 ps after global route on its unregistered store request (see Layout at 360 MHz), which needs an RTL change. The other six units exceed 40,000 cells, and at the proof size every unit but nh_sched is 11,000 to 19,000 cells, about an hour of layout each, none of which was run. nh_sched is 75,723 cells at the proof size and the proof-size block 170,112, beyond this machine's time and memory. Every registered input needs 100 to 130 ps of hold buffering, because the constraints give a 50 ps minimum input delay against an ideal clock while the capture flops see the propagated clock. |
| Netlist test not on the final RTL | `make netlist-test` passes 14 tests on the whole-block netlist of the RTL before the last two rounds of timing changes, built unit by unit, and `make netlist-reset` passes on the same netlist. Neither was run on the final RTL's netlist. The stale load data that nh_lq gave behind the library wrapper was a race in the testbench: the execution model drove its atomic write report straight from state that the same clock edge updates, so whether nh_lq saw the report depended on process order. The model now holds the report from the falling edge (see the gate-level notes in `dv/netlist`). nh_lq stays built into the testbench model (`NET_INLINE_UNITS`) until the netlist runs again with every unit a library. |
| Reconfiguration flush never meets a commit | The new flush tests make branch flushes come 0, 1 and 2 cycles after their thread's last commit (`flush_after_commit_smt1`, `flush_after_commit_smt4`), but a thread flush from the ROB head or from a reconfiguration never came within three edges of a commit of its thread. `cap_change_commit_flush` repeats ROB cap changes of one thread at full commit rate and fails because the case of review row TM-6 (a commit at the edge of the reconfiguration's flush), which the specification allows, never occurs. It is listed in `dv/tests/known_issues.txt`. The free lists' handling of that case is asserted but not reached at the top level. The same test also saw a cap change whose thread had an empty ROB restart without any flush on `flush_o`, where the Reconfiguration section says every affected thread is flushed. No data went wrong. |
| LQ picks rotate rather than go by age | Each thread's oldest load was given priority in the LQ's re-send and wakeup picks, with bounds and assertions, and it passed its unit and top-level tests. `make synth` of the whole block then failed by 577 ps on the LQ's load wakeup into the scheduler's ready tables (`u_lq/u_ring/mode_q` to `u_sched/u_half_b/ready2_q`), 2464 endpoints in all, so the rotating picks were restored. A ready load waits at most 31 cycles for a re-send (asserted in every simulation), but the load at the ROB head can wait behind younger loads under heavy retry. `head_load_wait_smt1` and `head_load_wait_smt4` check the bounds that priority would give and stay in the test list, with their failing seeds listed as known issues. The priority has to be rebuilt off the wakeup path, for example from a head pick registered a cycle ahead. |
| CI time on two cores not measured | `.ci/run` on a clean clone with an empty HOME took 29 minutes of wall time and 129 CPU-minutes (7401 s user and 331 s system, from `/usr/bin/time`) on 8 cores shared with a whole-block synthesis and two layouts. Spread evenly over 2 cores that would be about 65 to 75 minutes, inside the 120-minute limit, but that is an estimate. The heaviest parts are the mutants (25 CPU-minutes), formal (13), and the test list and unit runs, which run once in `make test` and `make unit` and again in the coverage build. |
