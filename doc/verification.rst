Verification
============

We check the block at four levels. A top-level testbench runs random and
directed RV64 instruction streams through the whole of ``nh_smt`` and compares
every commit with a reference model. Unit testbenches push the hardest units
harder than the top level can. SymbiYosys proves a small set of properties at
the proof size, and three Murphi models check the store-buffer drain rules before
and beside the RTL.

Top-level testbench
-------------------

The testbench (``dv/tb``) wraps ``nh_smt`` at full size in models of the parts
that sit outside the block.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Model
     - What it does
   * - Front end
     - Fetches RV64 instructions from the program image by PC, decodes them into
       uops, predicts branches (static or random) and follows every redirect.
       A trapping instruction is skipped, and the reference model is told.
       Every uop carries bits 16:1 of its instruction's address in ``pc``.
       A test can put a front-end exception and its cause on the uop of a
       given PC whatever its op (``fault_cause``). Fetch goes on past it, and
       the reference model traps there with that cause (``set_fe_trap``).
   * - Execution
     - int0 to int2 and fp with the exact latency classes, the AGUs of the
       three memory ports, slot requests for variable-latency results, and AMO,
       LR and SC performed in the cache model's memory with the atomic-write
       report. It kills uops on flushes, clears mask bits on resolves and flags
       two results on one port in one cycle. With ``st_addr_in_flush`` set,
       the store AGU still drives the address result of a store that a flush
       kills in its result cycle, as the interface allows.
   * - PRF
     - Written at the end of a cycle, readable in the next. It flags two writes
       to one register in a cycle and any write to register 0.
   * - Cache
     - Sparse memory, hit, miss or retry per request from test knobs, miss data
       by LQ index in any order, the store port with the done channel,
       speculative writes with release and kill, invalidations, reads, writes,
       polls and evictions by another core, and a log of performed stores.
   * - APB
     - ``nh_cfg_write`` and ``nh_cfg_read`` with the register names of the C
       header.

Programs come from a generator with settable instruction mixes (ALU, multiply,
divide, loads, stores, branches with bounded loops, jumps, the FP subset,
fences, AMO, LR/SC, region markers and traps) and from fixed kernels. Each
thread ends with ``ecall`` and ``a7 = 93``. A random program is a static
program whose loops run its instructions again, so a load or store inside a
loop comes back with the same ``pc`` on every pass.

The random and mode-change tests also give every thread loops of store-load
pairs, which the memory-dependence predictor can learn. In a pair the store
writes the thread's base plus an offset that comes out of a divide, and the
younger load reads the same doubleword (or one of its words) from the base
register, which has long been ready. The load therefore reads memory before
the store's address is known, and the violation check flushes the thread. A
pair loop runs 4 to 12 times and holds one or two pairs among items of the
test's mix. A program starts with a pair loop right after its prologue, so
that every thread trains within its first few hundred cycles, and pair loops
then take 5% of the generator's picks. Forward branches and jumps in a pair
loop never pass over a pair, because with the same registers on every pass
they would skip it each time. Other tests set no pair loops and draw no extra
numbers, so their programs are unchanged.

Every committed uop goes to the reference model (``dv/tb/nh_ref_pkg.sv``), an
RV64IMA and FP-subset interpreter written from the ISA. It steps the thread
one instruction, compares the PC and the destination value read from the PRF
model, and checks every performed store against the thread's committed stores
(each exactly once, sync and overlapping stores in program order). The
memory-order checker (``dv/tb/nh_tso_checker.sv``) sees load values with the
cycle they read memory, performed stores, markers and fences, and flags what
TSO with data-race-free regions forbids. Since ``commit_o`` reports a commit a
cycle after the block has acted on it, the monitor hands store performs to both
checkers a cycle late, after that cycle's commit reports, and takes the cycle
before a load's report as the latest time it can have read. Each test also has
a cycle watchdog, and a thread that stops committing for 4,000 cycles fails it.
Assertions in the RTL are on.

The reference model is itself checked against Spike. ``make refcheck`` builds
the RV64 programs in ``dv/tests/cases/rv64`` with gcc-riscv64-unknown-elf,
runs each on Spike with ``--log-commits`` in every thread slot, replays the
logs through the reference model, injects faults that the model must report,
and runs the directed cases of the memory-order checker and of the cache
model's speculative writes.

Speculative writes in the testbench
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The cache model takes the cache's side of speculative sync-store reordering
as the interface specifies it, so that the SB's speculative logic meets a
strict cache from its first run. A store request with ``spec`` set that hits,
or the done after its miss, makes a speculative write. The model keeps each
one by SB slot beside memory, with the bytes it overwrote, and memory itself
never holds it before its release. A load whose ``thread`` is the writing
thread reads memory with the thread's own speculative bytes laid over it.
Every other agent reads memory alone.

A slot set on ``st_release_i`` has its bytes written to memory at the falling
edge of the release cycle. Every access of that cycle is served at the rising
edge after it, the AMOs of the execution model included, so a read in the
release cycle sees the write. The model logs a speculative write when it is
made, released or killed, beside the ordinary performs, and the top-level
monitor hands each event to the memory-order checker. The reference model
gets the ordinary performs and the releases, the two events that make a store
visible.

The kill mask on ``st_kill_o`` is combinational in the cycle of the access
that causes it. It names every slot whose write was made in an earlier cycle,
sits on the line of the access and belongs to another thread, and it leaves
out the slots released in that cycle. The writing thread's loads of the kill
cycle still read the speculative bytes, and the slots are dropped after them.
The causes are these.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cause
     - Kill cycle, and how the access is served
   * - ``inval_o``, alone or with a write of another core
     - the invalidation cycle. The other core's write lands at the end of it
   * - read or poll of another core
     - the read cycle. The read returns memory without the writes
   * - eviction
     - the eviction cycle. The line is written back without the writes
   * - load of another thread
     - its request cycle. A hit returns memory without the writes
   * - store of another thread, answered hit or miss
     - its request cycle. A hit is written after the discard
   * - ``atomic_wr_i`` of another thread
     - its report cycle. The AMO or SC reads and writes memory without the
       writes
   * - miss data or a store done of another thread
     - the cycle in which it is held back. While its line holds another
       thread's writes, the data or the done waits a cycle and the writes are
       killed in it

Three choices of the model keep the contract simple to meet. A load of the
writing thread to a line that holds its own speculative writes always hits,
because the line is present and miss data would be read after a possible
kill. A speculative hit is answered retry when another thread's speculative
write was made on the same line in that cycle, since that write cannot be
killed yet and two threads' writes never share a line. Reset drops every
speculative write without a kill.

The model reports these breaches of the SB's side as errors: a release of a
slot that holds no speculative write made in an earlier cycle, a speculative
write over the unreleased bytes of the same thread, an ordinary store of a
thread over its own unreleased speculative bytes, and bytes under a
speculative write that changed before its release. It also checks in every
cycle that no line holds the speculative writes of two threads.

Tests program the other core through the model's functions. Each access
applies the kill rule, and reads and evictions are logged with their cycle and
data.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Function
     - Effect
   * - ``other_write(addr, data)``
     - invalidation in the next free cycle, write at its end
   * - ``other_invalidate(addr)``
     - invalidation alone, in the same queue
   * - ``other_read(addr)``
     - read in the next cycle without a due poll, logged in ``other_reads``
   * - ``other_poll(addr, interval, count)``
     - a read of the line every ``interval`` cycles, ``count`` times, or
       until ``other_poll_stop()`` when ``count`` is 0
   * - ``evict(addr)``
     - eviction in the next cycle, logged in ``evictions``

The memory-order checker takes a store as visible at its ordinary perform or
at its release. ``store_spec_perform`` marks the store as performed for its own
thread only, where it is treated like a buffered store, and
``store_release`` and ``store_kill`` end that state. Drain order is checked
when a store becomes visible. A younger store released in the same cycle as
an older one may be reported first, because the older one is then given that
cycle as its latest.

The block does not send speculative stores yet. The top-level testbench ties
``spec`` to 0 and ``st_release_i`` to 0, and leaves ``st_kill_o`` unused,
so the model's new state stays empty and no speculative event is logged. The
model takes its store request as a type parameter, by default a testbench
struct with the ``spec`` bit after ``slot``, and the testbench fills it from
``st_req_o``. Once ``nh_st_req_t`` carries ``spec``, the testbench passes that
type instead. Until the block drives the new ports, the speculative events of
the checker are exercised by its self-test alone.

``make cache-selftest`` drives the cache model's ports directly. Its cases
cover a write hidden from another thread and another core and read by its own
thread, a release seen by another thread's load and another core's read in the
release cycle, a chain of two writes released together, the kill of the older
of two writes alone, a kill by each cause above (with the writing thread's read
in the kill cycle and the causing access served without the write), no kill in
or after the release cycle, another thread's load in each cycle from the write
to two cycles past its release, no kill in the cycle a write is made by a hit
or a done, a thread's ordinary store on the line kept by the kill, reset
without a kill, miss data and a done that wait for the kill, 3,000 cycles of
ordinary traffic that leave the new state empty, and each breach report above.
``make tso-selftest`` adds message passing with the flag released in the cycle
the other thread reads it, which must pass, and a new flag beside stale data,
which a checker that took the speculative perform as visible would accept and
which must fail, with further cases for kills, chains and the breaches. Both
run in ``make refcheck``.

Tests
-----

``make test`` runs the list in ``dv/tests/test_list.txt``, one test name and
one fixed seed per line, and ``make test TEST=name SEED=n`` runs one. A name can
appear on several lines with different seeds, and logs and verdicts are kept per
name and seed. A test listed in ``dv/tests/known_issues.txt`` (by name, or as
``name:seed`` for one seed) still runs and is reported, but does not fail the
suite.

Some checks watch the ports in every test, whatever its stimulus:

* While ``rst_ni`` is low, no output port is active and PREADY is low.
* No cache request goes to an LQ index while a miss at that index is
  outstanding, every load issued on a load pipe sends its request two cycles
  later unless such a miss holds it (or the load faults or its thread is
  flushed on the way), and the return of a miss whose load was
  killed in the return cycle or earlier writes no load result. This follows the
  stale-index rule of the specification from the ports alone.
* A thread flush with ``REASON_SNOOP`` or ``REASON_ORDER`` must name, by
  thread and ROB index, a load whose address has come back. For a snoop flush
  an invalidation, an SB perform of another thread or an atomic write must have
  hit the load's line since then. For an order flush a store address of the
  same thread must have overlapped the load's bytes since then. These are
  necessary conditions only, because the ports do not show which of a load
  and a store is older.

The random tests, the mode-change tests and ``reconfig_smt4_to_smt2`` run with
backpressure on every port the testbench drives: load retries (4%), store
retries (15%), front-end bubbles (8%), and background APB traffic of status and
counter reads and of shadow writes that are read back and restored before any
NH_COMMIT. Slot-grant denials come from the block when a variable-latency
result meets a booked cycle. Each test prints how often each of these fired
(``KNOB`` lines) and fails if one never did. The background reads also check
that NH_CNT_COMMIT matches the commits seen at the ports within the transfer
and that NH_CNT_SB_STALL never goes back.

.. list-table::
   :header-rows: 1
   :widths: 22 56 22

   * - Test
     - Stimulus
     - Review rows
   * - smoke
     - A short random mix in SMT1
     -
   * - random_smt1, random_smt2, random_smt4
     - Random mixes of every instruction kind in SMT1, SMT2 and SMT4, with
       loops of store-load pairs, misses, mispredicts, (SMT2, SMT4)
       invalidations and backpressure, on three seeds each
     - DR-9 (random), R2-2
   * - dep_chain, load_to_use
     - Dependent ALU chains and load-use pairs
     - DR-6
   * - throughput_smt1, throughput_smt4
     - Independent streams of three integer uops and one hitting load per
       group
     - DR-12
   * - forward_overlap
     - Loads and stores in a 32-byte window, so forwarding and partial overlap
       are frequent
     - R2-3
   * - load_miss_replay, shadow_dispatch
     - Loads that miss with dependents behind them, dispatched across the load
       shadow
     - DR-6, DR-12
   * - mispredict_mem
     - Random predictions with loads and stores in flight
     - DR-9
   * - exceptions
     - Misaligned and faulting accesses and ECALL among loads and stores
     - R2-6 (random)
   * - mem_order
     - Stores whose address waits on a divide, with younger loads to the same
       16-byte window. Fails unless some flush carried ``REASON_ORDER``, and
       on any flush with ``REASON_SNOOP``, since nothing is snooped
     - violation check
   * - mdp_alias_smt1, mdp_alias_smt4
     - Every thread runs a loop in which a store's address comes from a divide
       of 30 to 40 cycles and a younger load reads the same doubleword from a
       ready base register (200 iterations in SMT1, 100 per thread in SMT4).
       The test prints the flushes with ``REASON_ORDER`` per thread and the
       committed uops per cycle up to the last commit, and fails if a thread
       had no order flush. ``+MDP_ENABLE=1`` runs it with the store-set
       predictor enabled on every thread
     - violation check
   * - mdp_isolation
     - SMT2. Threads 0 and 1 run the same loop at the same addresses, each
       entered from its own setup code. Thread 0's store and load alias, and
       thread 1 stores 8 bytes above its load (150 iterations). Fails unless
       thread 0 had an order flush, on any order or snoop flush of thread 1,
       and unless both threads issued the shared load at least once per
       iteration
     - violation check
   * - mdp_train_smt1, mdp_train_smt4
     - The alias kernel three times at the same PCs: with the predictor off
       as after reset (200 iterations in SMT1, 100 per thread in SMT4), then
       with NH_MDP_CTRL enabling every used thread for a training run of 20
       iterations, then the measured run of the first length. Each thread's
       prologue is drawn from the same seed in every run, so the loop keeps
       its PCs, and the test fails if a load PC moves. Order flushes
       are counted at ``flush_o``. Fails unless the measured run takes at most
       10% of the order flushes of the run with the predictor off, commits
       more uops per cycle than it, every thread had an order flush in the
       training run and every thread's NH_CNT_MDP_LOAD_WAIT rose over the
       measured run. The ``MDP alias`` line gives both figures
     - violation check
   * - mdp_train_smt1, mdp_train_smt4, mdp_isolation_wait,
       mdp_store_issue_r2, mdp_lap_wrap, mdp_displace_issue_r2,
       mdp_displace_issue_flush, mdp_displace_in_group
     - In these tests the wait counters are read over APB before and after
       the run, and a thread fails if its counts exceed the loads or stores it
       had taken at ``fe_take_valid_o``, since each uop is counted at most once,
       in D. ``+MDP_ENABLE=0`` runs any of them with the predictor off, and
       then their predictor checks fail
     -
   * - mdp_throughput_smt1, mdp_throughput_smt4
     - throughput_smt1 and throughput_smt4 with the predictor enabled on every
       thread, against the same targets. The stream has no store, so it also
       fails on any order flush and on a non-zero NH_CNT_MDP_LOAD_WAIT or
       NH_CNT_MDP_STORE_WAIT. They also print the renames and commits per
       cycle over the same window in both modes, as figures without a target
     - DR-12
   * - mdp_isolation_wait
     - mdp_isolation with the predictor enabled on both threads. Fails as
       mdp_isolation does, unless thread 0's NH_CNT_MDP_LOAD_WAIT and
       NH_CNT_MDP_STORE_WAIT rise over the run, and if thread 1's change at
       all
     - violation check
   * - mdp_store_issue_r2
     - SMT1, predictor on. A store and a load of the same doubleword about ten
       groups apart, with the store address from a divide. Each iteration
       begins behind an illegal instruction, so the front end stops there and
       the trap starts the next iteration from an empty pipeline with one
       instance of the pair. Divides of 30 to 40 cycles train the pair until
       the first order flush, then 1 to 14 cycles move the store's issue across
       the load's rename (300 iterations, two seeds). The testbench pairs each
       store issue on ``issue_o`` with the take of the load behind it. Fails
       unless the store issued 1 cycle before the load's take and 0 to 3
       cycles after it (R1 is the take cycle, D two cycles later) in at least
       3 iterations each, and unless the load issued at least once and
       committed exactly once per iteration. NH_CNT_MDP_LOAD_WAIT must rise in
       the sweep by at least the number of iterations whose store issued 3 or
       more cycles after the take, which are the loads that must wait, and by
       at most that number plus the loads taken outside a record. A load left
       waiting on a store that has issued hangs the thread and fails the
       commit watchdog
     - MDP-1
   * - mdp_lap_wrap
     - SMT4, predictor on, so each thread has 12 SQ entries. Every thread runs
       a hammock whose branch tests bit 0 of the loop count, read through a
       divide, and is taken on even counts, which the static prediction of a
       forward branch misses. Each side holds a store to the doubleword that
       the load after the join reads, with the store address from a divide of
       2 to 40 cycles (150 iterations, two seeds). Fails unless each side's
       store commits exactly as often as the program takes that side, every
       taken branch gave a branch flush, the committed store entries wrapped
       the partition at least 3 times, every thread had an order flush and
       its NH_CNT_MDP_LOAD_WAIT rose. A hang fails the commit watchdog. The
       predictor model at the ports (below) puts every order flush in a class
       and the test fails on any wrong-path displacement. Over seeds 90, 190
       and so on to 2390 (24 runs of ``make test TEST=mdp_lap_wrap
       SEED=n``, ``order_flushes`` and the class figures) the block took 162
       order flushes, 4 to 9 per run and 1 to 5 per thread: 134 first
       trainings, 28 wrong-path limits and no wrong-path displacement.
       Before the displaced field the same seeds took 382 (12 to 25 per run):
       the same 134 first trainings, 231 wrong-path displacements, in which
       the wrong side's store had replaced the older store of the set that
       was still waiting, and 17 limits. Seed 90 went from 19 to 6 and seed
       190 from 22 to 7, all of them first trainings
     - MDP-2
   * - mdp_displace_issue_r2
     - SMT4, predictor on, threads 0, 2 and 3 on the hammock of mdp_lap_wrap
       (150 iterations). Thread 1 runs 300 iterations of a loop that starts
       with an always-taken forward branch over a store W, then the set's
       store X with its address from a divide, twelve adds, a second divide
       of the loop count and a branch B on its bit 0, taken on even counts,
       over the set's store Y, whose data comes four adds after the divide.
       The load after the join reads X's doubleword, and eleven stores
       outside the set follow it. A taken iteration thus holds twelve stores,
       so the next X lands on the SQ entry of this X, just behind the killed
       W. The testbench sees each divide on its issue port half a cycle
       before the execution model draws its latency, and sets the latency of
       X's divide from the last taken iteration so that X issues in the R2
       cycle of Y, with two cycles of dither either way. Fails unless at
       least 3 killed Y were written while X issued in their R2 cycle (the
       review row's case, counted by the model), on any wrong-path
       displacement, on a load or store that has not issued 1500 cycles
       after its take, and unless every thread's partition wrapped 3 times,
       every thread waited, the load committed 300 times and Y 150 times. A
       store that waits on itself hangs its thread and fails both the issue
       bound and the commit watchdog. The test prints the offsets of X's
       issue from Y's R2 cycle. Of the 149 killed Y of seeds 101 and 201, X
       issued in Y's R2 cycle behind 45 and 47, one cycle later behind 26
       and 35 and one cycle earlier behind 1 and 2
       (``issues_in_r2_of_killed_store`` and ``offset_n``)
     - MDP-3
   * - mdp_displace_issue_flush
     - As mdp_displace_issue_r2, with X's divide at 45 cycles, so X is
       displaced by Y, and the latency of B's divide set at its issue, in the
       taken iterations, so that B's flush falls in the cycle that X issues,
       within one cycle. Fails as mdp_displace_issue_r2 does, but counting
       the flushes that kill Y while X, the displaced store, issues. Of the
       149 killed Y of seeds 102 and 202, 109 and 92 met X's issue in their
       flush cycle and 20 and 34 one cycle after it
       (``issues_in_flush_cycle``)
     - MDP-4
   * - mdp_displace_in_group
     - SMT1, thread 0 enabled, 200 iterations. An always-taken forward branch
       redirects fetch in every iteration to the group ``sd A; beq B; sd W``
       followed by the load, which reads A's doubleword. Its fall-through
       jumps to itself until the flush. A's address comes from a divide of 30
       to 40 cycles and W's three adds later, and B tests bit 0 of the loop
       count, so it is taken on even counts and W is on the wrong path. A hit
       is a group with A in lane 0, W in lane 2, both in the set when taken,
       and W killed by B's flush. Fails unless there are at least 3 hits, if
       the load of a hit issues before A has issued, if a load with A and the
       load both trained is flushed for order by A, on any wrong-path
       displacement, and unless the load committed 200 times and waited.
       Seeds 103 and 203 each have 99 hits and 2 order flushes, both first
       trainings. Before the displaced field every hit ended in an order
       flush by A (99 wrong-path displacements in seed 103)
     - MDP-5
   * - mdp_ctl_regs
     - NH_MDP_CTRL and the twelve predictor counters read 0 after reset.
       Accepted writes, with bits outside the fields set, read back without
       them. Each reserved interval (1 to 7, 25 to 31) is refused with PSLVERR,
       leaves the register as it was and sets NH_STATUS.error, which the next
       accepted NH_COMMIT clears. Counter writes and the word after each
       thread's counters are refused. The SMT1 alias kernel then runs 200
       iterations with the predictor disabled, and a shadow enable without
       NH_COMMIT is written in mid-run. Fails unless there are exactly 200
       order flushes and every counter stays 0
     -
   * - mdp_ctl_mode_change
     - SMT2 alias kernels on threads 0 and 1 until each has trained (an order
       flush, a rising load-wait count, then 400 cycles without an order
       flush), then SMT2 to SMT4 while loads wait. The load-wait counters are
       read in the background throughout. From each thread's reconfiguration
       flush until a store of its pair issues after a load of the pair, no
       load may wait, because the tables were cleared and nothing has trained
       them again. A thread whose ROB is already empty at its flush point is
       not flushed, and its stretch starts when NH_STATUS first shows SMT4.
       Fails otherwise, or without a new order flush on each thread, or if
       the counters do not rise again after that
     -
   * - mdp_ctl_cap_change
     - As above, but NH_CAP_ROB(1) and NH_CAP_SCHED(1) change instead of the
       mode. The tables are kept, so thread 1 must wait again after its
       restart, and neither thread may take another order flush. Thread 0
       must not be flushed, and whether thread 1 was is only printed
     -
   * - mdp_ctl_flush_waits
     - SMT2 with a 256-cycle clear interval. Thread 0 runs the alias loop with
       an illegal instruction in every fourth iteration, after the pair, so
       each trap flushes the thread while later iterations wait on their
       stores. Thread 1 runs the plain loop and is flushed for order after
       each clear. Fails on a hang, a reference mismatch, a trap count other
       than 100, or no load wait on either thread
     -
   * - mdp_ctl_disable
     - SMT2 alias kernels trained, then thread 0 disabled for 1500 cycles and
       enabled again. Thread 0's load-wait count must hold from the disable
       until its pair has met again after the enable, and its store-wait count
       over the disabled stretch. Thread 0 must take order flushes while
       disabled and train again after the enable. Thread 1 must keep waiting
       and take no order flush
     -
   * - mdp_ctl_interval_8, mdp_ctl_interval_9_smt2, mdp_ctl_interval_0
     - The alias kernel with clear interval 8 in SMT1 and 9 in SMT2 (600
       iterations), and 0 in SMT1 (2000 iterations). For N of 8 or 9, every
       whole interval of 2^N cycles (counted from the first cycle after
       reset) between the first order flush and the last commit must hold one
       or two order flushes, and at least four intervals must be checked. For
       N = 0, the run must last at least 6000 cycles past the first order
       flush, and no order flush may come more than 2000 cycles after it
     -
   * - mdp_ctl_reset
     - The SMT1 alias kernel trains with every thread enabled and clear
       interval 24, then the block is reset in mid-run. A new kernel of 200
       iterations is offered from inside the reset. NH_MDP_CTRL must read 0
       in the first cycle after the reset, no output may be active during
       the build, the offered group must be taken by the time NH_STATUS reads
       idle and every counter must read 0 after the build. The kernel
       then runs at the reset state and must take 200 order flushes with no
       load wait
     -
   * - random_smt1_mdp, random_smt2_mdp, random_smt4_mdp, mode_change_mdp,
       mode_change_down_mdp
     - The test without the suffix, on the same three seeds, after every
       thread's predictor has been enabled with no clear interval. The wait
       counters are read over APB before the program starts and at the end,
       and the checks of the test itself stay as they are. Fails unless
       every thread that runs a program had a load wait, if a thread without
       a program had a wait of either kind, and if a thread's waits exceed
       the loads or stores it had taken. Threads 2 and 3 of
       mode_change_down_mdp run only until the quiesce, and must also wait
       in that time. The test prints each thread's counters, order flushes
       and pairs. In the fifteen runs of ``make test TEST=name SEED=n`` a
       running thread had 42 to 323 load waits, except threads 2 and 3 of
       mode_change_down_mdp with 5 to 18, and 1 to 17 order flushes. Store
       waits are printed but not checked, because a pair's store waits only
       while the store of its previous pass has not issued, and some threads
       had none
     -
   * - snoop_windows
     - SMT2 readers run ``ld flag; ld data`` while another core writes data
       and then flag. The flag load misses, and the data invalidation lands in
       pipe cycle 3, 4 or 5 of the data load, after it has completed, in its
       miss-return cycle or one cycle later, with random invalidations
       besides. Fails unless every placement produced a race in which the data
       load read the old value and the flag load returned the new flag, and on
       any flush of a reader with ``REASON_ORDER``, since the readers run no
       stores. With
       the invalidation removed from the snoop compare in a scratch copy of
       nh_lq_order (a deliberate test bug, never kept), the data loads of all
       48 races committed the old data beside the new flag, the memory-order
       checker reported each of them and the test failed
     - DR-3
   * - retry_loads, retry_stores, store_miss
     - Cache retry storms on loads and stores, store misses
     - DR-14
   * - fence_atomics
     - Fences, AMO, LR and SC among loads and stores
     - R2-2
   * - region_strict, region_relaxed
     - Region markers with missing stores under STRICT, and REGION and
       REGION_RETAIN
     - DR-13, R2-4
   * - latency_clash
     - Multiplies, adds, divides and FP on shared result ports
     - DR-8
   * - stale_miss
     - Long misses killed by mispredicts in a narrow window, so LQ indices are
       reused before the stale data returns
     - DR-5, R2-1
   * - apb_access, regs_header
     - Every register, every refused access, and the C header against the
       package values
     -
   * - reset_midtraffic
     - Reset in mid-traffic in SMT1 with misses out. A group is offered from
       inside the reset and must not be taken before NH_STATUS.busy clears,
       and must be taken by the first status read after it clears. A shadow
       write completes in the first cycle after the release and reads back,
       NH_CNT_COMMIT reads 0, and NH_COMMIT during the build is refused. The
       next program runs against a new reference model
     -
   * - reset_smt4_regions
     - SMT4 under REGION and REGION_RETAIN, reset asserted in a cycle with miss
       data or a store done on the ports while region stores wait in the SB and
       load and store misses are out. The same checks after the release, with
       a read of NH_SMT_MODE (reset value 1) in the first cycle, then an SMT1
       program and an SMT4 run from the reset state
     -
   * - mode_change, mode_change_down
     - SMT2 to SMT4 and SMT4 to SMT2 under random traffic with loops of
       store-load pairs, misses and backpressure, on three seeds each, with
       the completion bound
     - DR-11
   * - reconfig_smt4_to_smt2
     - SMT4 random traffic with backpressure on every thread (thread 2 in
       REGION_RETAIN, thread 3 in REGION). First a ROB and SQ cap change of
       thread 3 alone while only thread 3 misses, with the completion bound
       and the longest commit gap of threads 0 to 2 checked. Then misses on
       every thread and SMT4 to SMT2, with the completion bound. Three seeds
     - DR-4, DR-11
   * - sb_stall_region
     - The store kernel under STRICT and then REGION, SMT1. The testbench
       counts SB-full stall cycles from the ports and NH_CNT_SB_STALL(0) must
       equal that count exactly
     - DR-10
   * - store_stream
     - SMT1, 192 hitting stores to distinct lines inside one region, under
       STRICT and then REGION. A store counts as due from the cycle after its
       commit report, the earliest cycle in which the interface lets it be
       requested. Fails on a cycle in which a store is due and ``st_req_o``
       is idle, on a request before its store is due or out of program
       order, on an answer other than hit, and unless every store got
       exactly one request and some cycle had a store due. It prints the
       number of hit requests and the longest run of them in consecutive
       cycles, and then the SB-full stall cycles of the sb_stall_region
       kernel under STRICT and REGION, with that test's counter check
     - DR-10
   * - store_stream_smt4
     - SMT4 at the default SB cap of 4. Every thread streams 192 hitting
       stores to its own lines inside one region, under STRICT and then
       REGION, with the checks of ``store_stream``. A request is owed in every
       cycle in which a store of any thread is due. Commit takes one store per
       cycle across the block and rotates the threads, so the requests
       alternate between threads and no thread comes near its cap. It prints
       the due cycles, the requests, the due cycles without a request, the
       thread switches and the requests per cycle
     -
   * - store_stream_smt4_one, store_stream_smt4_cap3
     - SMT4. Thread 0 streams 192 hitting stores inside one region under
       STRICT and then REGION, and threads 1 to 3 get no program, so they
       offer no group and leave thread 0 every rename and commit cycle. A
       100-cycle divide ahead of the region holds the head until the SQ is
       full of completed stores. Without it the stream starts as fast as
       rename brings stores, and the group with the begin marker can leave
       a one-cycle gap. The checks of ``store_stream`` apply, and the SB
       model of ``sb_stall_region`` must see thread 0 peak at exactly its cap
       at a commit edge (the entering store counted), with its SB-full stall
       cycles equal to NH_CNT_SB_STALL(0). At the default cap of 4 the 192
       requests must come in 192 consecutive cycles with no SB-full stall
       cycle. With NH_CAP_SB(0) = 3 (``store_stream_smt4_cap3``) the thread
       must commit three stores in four cycles, so the longest run is 3 and
       the requests take 255 cycles
     - SR-5
   * - head_load_wait_smt1, head_load_wait_smt4
     - Every thread runs pairs of a load and an ALU uop that reads it (400
       pairs in SMT1, 200 per thread in SMT4), with no stores and no misses,
       while the cache answers 85% of load requests with retry for the first
       3,000 cycles. The testbench follows each thread's loads in program
       order from the takes and the commit reports. For a load that is the
       oldest one not yet reported, it measures the cycles from each retry
       answer to the load's next request, and from a hit answer to a re-send
       to the issue of the dependent. The completion is not seen at the
       ports, so the wakeup bound is checked at that issue, two cycles after
       the wakeup by the rule for a replayed dependent, plus a cycle for each
       miss data in between and for each cycle in which the dependent's port
       issued an older uop. Fails above the bounds that priority for each
       thread's oldest load in the LQ's picks gives (re-send within 4 cycles
       in SMT1 and 5 in SMT4, completion within 1 and 4), and unless both
       kinds of wait were measured. Two seeds each
     -
   * - drain_policy_region_end
     - SMT2, thread 0 under REGION and thread 1 under REGION_RETAIN. Each
       runs three regions, and each region holds two pairs of a store X that
       misses for 150 cycles and a hitting store Y to another line. In the
       first two regions a load that misses for 400 cycles sits between the
       pairs. While both threads wait on it inside the first region, NH_DRAIN
       of both is set to STRICT and NH_COMMIT is written, and inside the
       second region the first policies are written back. Y must perform
       before X in the first and third regions and after X in the second,
       the pairs behind the load included, and the reference model takes
       each change at the region end. Fails unless all four changes were
       written while their thread was inside the region
     -
   * - commit_gap
     - SMT2 with one thread's stores all missing for 150 cycles
     - DR-4
   * - stale_forward_miss
     - Loads that miss and forward, and missing loads on a mispredicted path,
       then enough hitting loads to bring the LQ tail round to their indices
       while the misses are out. Fails unless a new load arrives at such an
       index, both after a forward and after a kill. The cache model flags any
       request at an index whose miss is out
     - R2-1, DR-5
   * - atomic_snoop
     - SMT2, ``ld Y`` (miss) and ``ld X`` against ``amoswap X; sd Y`` on the
       other thread, and a load that runs ahead of its own thread's AMO.
       Fails unless a load of the other thread read X before the atomic write
       and then committed or was flushed
     - R2-2
   * - trap_waits_stores
     - A region store missing for 150 cycles, then a trap; the exception flush
       must not come before the store has performed
     - R2-6
   * - reconfig_wrong_path_store
     - SMT2 to SMT4 written as a chain of dependent misses starts, with a
       mispredicted branch and a wrong-path store behind it
     - R2-5, DR-11
   * - smt4_to_smt1_retained
     - SMT4 with REGION_RETAIN, retained entries filling the SB and a load
       miss pending, then SMT4 to SMT1
     - DR-1
   * - restart_in_region
     - A thread stopped inside a region and restarted runs ``sd data``
       (missing) then ``sd flag``; the flag must never be in memory without
       the data
     - DR-2
   * - miss_return_on_kill
     - Wrong-path loads that miss behind branches resolving one cycle later
       in each of 48 rounds, so that miss returns meet the flush that kills
       their load. Fails unless a return came in its load's kill cycle, a
       later load at that index went to the cache without being held, and a
       return after the kill held a later load
     - R2-1
   * - commit_sample_cycle
     - Back-to-back APB writes just before and just after NH_COMMIT, to
       NH_SMT_MODE (SMT2 then SMT4) and to NH_CAP_ROB(0) (24 then 8). The live
       mode, the active threads and the ROB occupancy of a blocked thread must
       follow the earlier write, the shadow the later one
     -
   * - full_partitions
     - In SMT1, SMT2 and SMT4, every thread fills its SQ, LQ and ROB behind a
       400-cycle divide at the head, in whole groups of four. Each must hold
       exactly its partition (48, 24, 12 stores, 64, 32, 16 loads, 192, 96,
       48 uops), and the loads and stores must use every index of the
       partition
     -
   * - cap_sq_sched
     - SMT1, NH_CAP_SQ(0) and then NH_CAP_SCHED(0) written with a value
       inside the pool, a value below the minimum, 200 and 0, each read back.
       Stores, or ALU uops that wait on a 300-cycle divide, fill thread 0,
       which must hold exactly the clamped SQ cap and between the scheduler
       cap less three and the cap
     -
   * - exc_store_sq_full
     - SMT1 with NH_CAP_SB(0) = 1. A store that misses for 300 cycles holds
       the only SB slot, so the 48 stores behind it fill the SQ partition. A
       divide of 20, 40, 60 or 80 cycles (one per round) holds back a load of
       the first of them, and a store with a front-end exception (cause 7)
       follows while the partition is full. Fails unless the load's result
       and commit carry that store's data, the excepting store is flushed
       with ``REASON_EXCEPTION`` and cause 7 after every store of its round
       has performed, and it was taken with the partition full at least once
     -
   * - exc_load_lq_full_smt1, exc_load_lq_full_smt4
     - A 40-cycle divide at the head, loads that fill the thread's LQ
       partition (64, or 16 per thread in SMT4) and miss for 80 to 160 cycles,
       then a load with a front-end exception (cause 9), three rounds with the
       first miss at 80, 120 and 160 cycles. Fails unless every load commits
       once with the reference value, the excepting load is flushed with
       ``REASON_EXCEPTION`` and cause 9 within 2,000 cycles of its take, and
       each thread took it at least once with its partition full and the
       head load's miss out. A hang also fails the commit watchdog
     -
   * - exc_reason_order
     - SMT1, all hits. A store S whose address waits on a 20-cycle divide and
       0 to 3 adds, a load E with a front-end exception (cause 13), and a load
       L of S's doubleword whose address comes first, so S marks L (eight
       rounds). Fails on any flush at E other than ``REASON_EXCEPTION`` with
       cause 13, if that flush comes before S has performed, and unless L's
       address came before S's in some round
     -
   * - store_addr_flush_cycle
     - SMT1, ``st_addr_in_flush`` set. A branch that is always taken and
       predicted not taken tests a 12-cycle divide's result after 0 to 3 adds
       (16 rounds). Its wrong path holds six stores based on the divide's
       result, which the store port issues in consecutive cycles, so their
       address results run across the flush. Fails unless some store's
       address result came in the cycle of the branch flush that kills the
       store, on a wrong-path commit, and unless the store after each branch
       commits once
     -
   * - flush_storm
     - SMT4 with frequent mispredicts and exceptions; fails unless some cycle
       had three or more flush causes
     - DR-9
   * - region_end_sync_order
     - SMT2 under DRAIN_REGION and DRAIN_REGION_RETAIN, ``begin; sd A``
       (miss) ``; sd B; end; sd F``. F must not reach the store port before
       the done of A. Fails unless an end marker committed while A missed and
       F waited behind the miss
     - R2-4
   * - retained_forward_miss
     - DRAIN_REGION_RETAIN, ``begin; sd D; sw D+4`` (miss) ``; lw D`` and
       ``begin; sw D+4`` (miss) ``; sw D; lw D``, where the load's own cache
       read misses for 300 cycles. Fails unless, in each order, the load
       committed the kept bytes before its miss returned and while D+4 still
       missed
     -
   * - smt4_to_smt1_replay_retained
     - SMT4, DRAIN_REGION_RETAIN, four performed region stores per thread
       (16 retained entries) and a load miss with a dependent pending. First
       a ROB cap change of thread 3 alone, with the commit gap of threads 0 to
       2 measured, then, after a reset, SMT4 to SMT1 with a miss pending on
       every thread
     - DR-1, DR-4, DR-11
   * - dual_flush_threads
     - SMT4 with random mispredicts on threads 0 and 1 and store-load
       violations on threads 2 and 3. Fails unless a cycle had a branch flush
       and an order flush on different threads
     - DR-9
   * - inval_completed_load
     - A shared load hits and another core writes its line two cycles later,
       while an older store waits in the SQ for its data or misses in the SB,
       or, for contrast, while an older load misses. Behind the store the load
       must not be flushed. Behind the missing load it must be flushed and
       commit the new value. The scratch copy without the invalidation snoop
       (see snoop_windows) fails this test too, because the loads behind the
       missing load commit the old value
     - DR-3
   * - dispatch_flush_smt1
     - SMT1 with slow branches that wait on a divide while the ROB and the
       scheduler fill behind them, random mispredicts, traps and order
       flushes. A mirror of the ROB partitions, built from the ports, gives
       each taken uop its ROB index by the specification's pointer rules and
       checks every issue, commit report and flush against it (see below).
       Fails unless mispredicted branches sat in each of the four lanes of
       their group, branch and thread flushes met a group of their own thread
       in R2 and in D, and flushes came with the ROB within a group of its cap
       and with the scheduler within two groups of its cap or within a group
       of a half's share. Two seeds
     -
   * - dispatch_flush_smt4
     - SMT4 with the same stimulus on every thread, thread 1 under a ROB cap
       of 40 and a scheduler cap of 12, and the mirror's checks. Fails unless
       thread flushes met a take of another thread in the flush cycle and
       groups of other threads in R2 and in D, flushes met groups of their own
       thread in R2 and in D, two flushes came in one cycle, and flushes came
       with the ROB or the scheduler near its cap. Two seeds
     -
   * - commit_release_flush
     - SMT4 with bursts of independent integer or FP writes behind loads that
       may miss, branches on those loads, traps and order flushes, and the
       mirror's checks. Each thread then maps all its registers, traps, and
       fills its integer and then its FP quota behind a 300-cycle divide.
       Fails unless cycles had a free list with fewer than four registers,
       flushes came at such a time, branch flushes met commits of their
       thread made at the same edge, thread flushes came within three cycles
       of a commit report of their thread, and each fill held exactly the
       quota (71 integer and 55 FP registers). Two seeds
     -
   * - flush_after_commit_smt1
     - SMT1. Runs of independent writes that commit back to back, each
       followed by a trap, an order pair or a branch that is mispredicted 40%
       of the time, and the mirror's checks. Counts the gap of every flush to
       its thread's last commit (see below). Fails unless branch flushes came
       at gaps 0, 1 and 2, and exception and order flushes at gaps 2 to 4.
       Two seeds
     - TM-6
   * - flush_after_commit_smt4
     - The same stimulus on all four threads of SMT4, with the same counts
       and requirements. Two seeds
     - TM-6
   * - cap_change_commit_flush
     - SMT4. Thread 3 runs divides that hold the head while its ROB fills with
       independent writes, so that commit drains the ROB in bursts, and
       threads 0 to 2 run random traffic. Sixty ROB cap changes of thread 3
       alone (caps 8 to 48) are committed at random points, and the mirror
       follows each reconfiguration flush and the new cap. Fails unless
       reconfiguration flushes came at gaps 0, 1 and 2, and one at gap 0 met
       the commit of a uop with a destination. Known issue (see below). Two
       seeds
     - TM-6
   * - flush_take_cycle
     - SMT2 with the front end offering without bubbles, slow branches and
       traps on thread 0, and the stimulus of flush_after_commit on thread 1.
       The mirror fails a take of a thread in the cycle of its flush. Fails
       unless branch and thread flushes came while their thread offered a
       group, and the thread offered and had a group taken in the cycle after
       the flush. Two seeds
     -
   * - move_throughput_smt1, move_throughput_smt1_off, move_throughput_smt4
     - Groups of two independent integer uops and two moves (``add a; mv b, a;
       sub c; mv d, c``) on every thread of the mode, with elimination on and,
       for ``_off``, off. Renames and commits per cycle are measured over the
       middle of the stream as in throughput_smt1. Fails below 4.0 commits and
       renames per cycle in SMT1 and 3.6 commits per cycle in SMT4 with
       elimination on, and above 3.0 commits per cycle with it off. Every marked
       move must commit eliminated when on and none when off
     -
   * - move_chain, move_chain_off
     - SMT1, 100 links of ``div x9; add x1, x9; mv x2, x1; add x3, x2``, each
       divide reading the previous link. Fails unless the second ``add`` of
       every link issues exactly one cycle after the first and the move never
       issues, or, with elimination off, unless every move issues and the
       second ``add`` comes two or more cycles after the first
     -
   * - move_last_commit_change
     - SMT2, thread 0 loops over the groups of move_throughput, so every commit
       cycle holds a move and the release of a register that a move shares. The
       mode goes to SMT1 and back six times and then to SMT4, and the leak probe
       runs in SMT4. Fails unless the last commit cycle before some
       reconfiguration flush held both. The cycles from thread 0's last
       commit report before each change to its first take after it are
       reported (``restart_gap_min``). Two seeds
     - ME-1
   * - move_all_shared
     - SMT4. Every thread chains ``fmv.d`` through the FP registers (cut at
       every other move of a group), puts all 32 FP registers on ``f0``'s
       register and ``x1`` to ``x31`` on ``x5``'s, commits ``fmv.d f3, f3``
       at count 31, four moves of one register in one group in each class,
       chains of self-copies and moves from ``x0``, then runs the leak probe.
       Fails unless a register reached 32 FP and 31 integer holders and the
       four-move groups, chain cuts, moves from register 0 and two releases of
       one register in a cycle were all seen
     - ME-2
   * - move_shared_smt4_to_smt2, move_shared_smt4_to_smt2_to_smt4
     - SMT4, every thread maps ``x1`` to ``x31`` except ``x29`` to one register
       and all FP registers to another, then waits behind a chain of divides.
       SMT4 to SMT2 follows, and for the second test SMT2 to SMT4 right after
       it, before the threads commit again. Threads 0 and 1 then run the leak
       probe
     - ME-4
   * - move_disable_shared
     - SMT4, every thread shares all its registers as above and waits behind
       divides, with 60 writes behind them so no move is renamed near the
       change. NH_MOVE_CTRL is then cleared with NH_COMMIT, and moves and
       writes overwrite the shared registers before the leak probe. Fails if a
       move taken after the change commits eliminated or if
       NH_CNT_MOVE_ELIM rises after it
     - ME-5
   * - move_flush
     - SMT4 with random predictions and 30% load misses. Moves sit on both
       sides of branches that test a loaded value, right before illegal
       instructions and misaligned loads, and among move_throughput groups,
       then the leak probe runs. Fails unless branch flushes killed eliminated
       moves with eliminated moves of the same thread just before the branch,
       a branch flush met the commit report of a move of its thread in the
       next cycle, and an exception flush came with the move before it
       committed and later moves killed. Two seeds
     -
   * - move_reconfig_flush
     - SMT4, every thread loops over moves, shared writes and a load that may
       miss, while 40 ROB cap changes of one thread at a time flush it with
       eliminated moves in flight. The caps go back to their defaults before
       the leak probe. Fails unless some reconfiguration flush killed an
       eliminated move. Two seeds
     -
   * - move_class_int, move_class_fp, and their ``_smt1`` and ``_smt2``
       forms
     - SMT4 (SMT1 and SMT2 for the other forms) with every thread enabled
       and one class selected. Each thread of SMT4 runs about 3,300
       straight-line instructions, 2,200 of them copies, and a thread of
       SMT2 or SMT1 two or four times as many:
       integer copies in all five forms of the table (some from ``x0``),
       ``fmv.d`` copies, copies behind loads that miss 20% of the time and
       behind multiplies, chains of three copies in each class, and
       near-copies that must execute
       (``addi rd, rs, 1``, ``addiw`` and ``addw``, ``xor``, ``sub`` and
       ``ori`` with ``x0``, ``or rd, rs, rs``, copies to ``x0``, ``fsgnj.d``
       with two sources, ``fsgnjn.d`` and ``fsgnjx.d``). On the way, three
       writes of the reserved class 3 with random enables must each be
       refused as in move_class_switch, and an NH_COMMIT of the unchanged
       shadow follows each, with every copy still judged by the setting
       before. The leak probe follows. Apart from the mirror, the test works
       out from the program
       alone which copies no grouping can cut (no copy is the last of the
       three instructions before them to write their source), and these must
       commit eliminated. Fails if a copy of the other class commits
       eliminated, if fewer than two reserved writes were made before the
       probe, or unless each thread's NH_CNT_MOVE_ELIM rises by exactly its
       committed eliminated copies, which must equal the mirror's count. The
       counters are also read during the run (see below). Two seeds each
     -
   * - move_class_switch, move_class_switch_smt1, move_class_switch_smt2
     - SMT4 (SMT1 and SMT2 for the other two), every thread loops over the
       same mix while NH_MOVE_CTRL is changed 17 times with NH_COMMIT and no
       quiesce, 250 to 500 cycles apart. A thread of SMT2 or SMT1 loops two
       or four times as often, so that it is still in its loop at the last
       change. Nine fixed settings turn each class on and off for every
       thread (with enables such as 0101 and 1010), and eight random ones
       follow. After the third, eighth and thirteenth changes, two writes
       of the reserved class 3 (0x305 and 0x30F the first time, random
       enables later) must be refused with PSLVERR and set
       NH_STATUS.error, and NH_MOVE_CTRL must read back unchanged. The
       traffic after them, and after an NH_COMMIT of the unchanged shadow,
       is checked against the setting before. In every phase between
       changes, each thread must commit at least four copies of each class
       taken clear of a change, with none eliminated where its setting is
       off and some where it is on. The leak probe runs after the last
       change, and each NH_CNT_MOVE_ELIM must equal its thread's committed
       ``move`` slots, during the run and at its end. Two seeds each
     -
   * - move_storm
     - Random programs in which about a quarter of the generator's picks are
       copies of every kind it makes, FP copies included, under 35% random
       predictions, 25% load misses, divides of 6 to 40 cycles, traps,
       store-load pairs, invalidations and backpressure. The seed
       draws SMT4 to SMT2 or SMT2 to SMT4, and the change comes once threads
       0 and 1 have each committed 1200 to 2000 uops. Going up, threads 2 and 3 start their programs after the
       change. Every 150 to 400 cycles one thread's enable is flipped with
       NH_COMMIT, and one change in four also draws a new class field. The
       ROB mirror of the move tests runs throughout and takes each thread's
       new partition at its first take after the change. Fails unless enables
       changed with eliminated moves in flight, branch and thread flushes
       killed eliminated moves, FP moves and moves of register 0 committed
       eliminated, and chain cuts, shared releases and two releases of one
       register in a cycle were seen. Three seeds
     -
   * - retain_after_amo, retain_after_sc
     - SMT1 under REGION_RETAIN. A store to A (0x100140) performs and is
       retained, then come an ``amoadd.d`` to A (for ``retain_after_sc``, an
       ``lr.d`` ahead of the region and a successful ``sc.d``) and a ``ld``
       of A whose base waits on a divide of 6 to 14 cycles and 2 to 8 adds,
       each pair of values from a fresh reset. Fails if the load commits a value other
       than the reference model's, or unless on some pair the load searched
       between the atomic write cycle and the atomic's commit report
     -
   * - reconfig_flush_commit_cycle, reconfig_flush_amo_head
     - SMT2 with thread 1 alone. It runs rounds of a store that misses for
       40 cycles, a divide of 30 to 54 cycles, a store of the quotient (for
       ``reconfig_flush_amo_head``, an AMO) and 11 adds, and each missing
       store that commits outside a change is followed by a ROB cap change
       of thread 1 (40 and 0 in turn). A ``REASON_RECONFIG`` flush that
       kills a store, AMO or SC fails if it comes less than 15 cycles after
       the thread's last commit report of one, or before every committed
       store of the thread has performed, and the test fails unless on some
       divide a store committed in a flush decision cycle (an AMO was at the
       head at one)
     -
   * - smt2_commit_blocked_div, smt2_commit_blocked_miss
     - SMT2 under ROUND_ROBIN. Thread 0 waits at its head on a 4,000-cycle
       divide (a 2,500-cycle load miss) with 4, 12 or 20 dependent uops
       behind it, and thread 1 runs groups of three independent integer uops
       and one FP add. Fails if thread 1 commits fewer than 3.9 uops per
       cycle over the middle 60% of its program, or if thread 0 commits in
       that window
     -
   * - rv64 (``make rv64-run``)
     - The RV64 programs of ``dv/tests/cases/rv64`` on the design, alone in
       SMT1 and in sets of two and four in SMT2 and SMT4; each commit log is
       compared with Spike's. ``make rv64-run-mdp`` runs the same 16 sets with
       every thread's predictor enabled (``+MDP_ENABLE=1``) and then prints
       each thread's NH_CNT_MDP counters per set. It took 177 s and 289 s on
       the shared machine and is not part of ``make test`` or
       ``make refcheck``. All 16 sets match Spike with the predictor on, but
       only three of them wait at all: sort alone (3372 load and 3279 store
       waits), ldst alone (1 load wait) and ldst on thread 1 of
       muldiv+ldst+trap+branch_loop (1 load wait). Without the displaced
       field the same run gave sort 3408 and 3325 waits and the same ldst
       figures, and region alone did not wait either. sort takes one order
       flush alone and none in sort+fp (counted with ``+TRACE``), so in that
       set nothing trains
     -
   * - model_crosscheck
     - Generated programs run on the testbench's execution helpers and on the
       reference model, which must agree (checks the testbench, not the
       design)
     -

The ROB mirror of ``dispatch_flush_smt1``, ``dispatch_flush_smt4`` and
``commit_release_flush`` gives the uops of each take the next ROB indices of
their thread's partition, in order. A branch flush moves the mirror's tail to
the entry after the branch, and a thread flush moves it to the head. Every
issue must then name a live entry with the PC that was taken there, no earlier
than four cycles after its take, and every commit report and thread flush must
name the head of its thread. A mispredicted branch must not be reported before
the second cycle after its flush, and a thread must have no commit report in
the cycle of its thread flush or in the one after.

The mirror also follows register ownership. A destination seen at issue must
be neither in flight for another uop nor a committed mapping, and a commit must
release exactly the register that the previous commit of the same
architectural register mapped. After the commit reports of a cycle and the take
of the cycle before, each thread must hold no more uops than its ROB cap, no
more waiting scheduler uops than its scheduler cap (or than its share of a half,
for uops that only one half serves), and no more registers of a class than its
quota. The take of a cycle is counted only in the next cycle, because rename
may use what the commits of its own cycle release, and those are reported a
cycle later.

The tests from flush_after_commit_smt1 on use the same mirror. A
reconfiguration flush may name an entry up to four past the mirror's head,
because the uops in between can have committed at the flush edge and are then
reported in the next cycle. These uops stay live for exactly that cycle and
must all be reported in it, so the rule against a commit report in the cycle
of a thread flush or the one after is kept for flushes from the head only. The
test sets the ROB cap that the mirror applies from the flush on.

The move tests check every commit report against a map of each thread's
committed registers built from the ports. An eliminated move must report the
register that its source maps to, every release must name the register the
destination mapped, and a register may be given at issue or committed by a
uop that is not an eliminated move only while no committed entry of any thread
holds it and no other live uop has it. The same tests follow each taken group
through a ROB mirror and work out from the specification's rule which marked
moves rename must eliminate, the youngest older writer of a source deciding a
chain cut. A commit whose ``move`` bit differs fails, except for groups taken
from two cycles before to six cycles after the NH_COMMIT access of an
NH_MOVE_CTRL change. The testbench learns of a change only after the access
returns, so this window is applied again at commit. NH_CNT_MOVE_ELIM of each
thread must equal the moves committed with ``move`` set. The class tests and
the ``_move`` variants also read a random thread's NH_CNT_MOVE_ELIM every 30 to
180 cycles during the run. The value must lie between the moves that the
reference model had seen at the commit port before the access began and after
it returned, and the test fails unless some read found a running count.

The leak probe ends each move test's program. It rewrites every register with
an instruction that is not a copy (``xori r, r, 0`` and ``fsgnjx.d``), takes a
trap so that the thread is empty, and puts independent writes behind a
300-cycle divide. The writes can then take the quota less 32 registers,
because 31 integer registers stay mapped and the divide takes one more, and 32
FP registers stay mapped. That is 39 integer and 23 FP registers in SMT4, 111
and 79 in SMT2, and 255 and 191 in SMT1. The probe counts it twice:

* The writes taken before the first of them commits must be exactly that
  number, or one less than the ROB partition where the partition fills
  first (integer in SMT2 and SMT1, where it stops at 95 and 191).
* The free list is a FIFO, so the registers released from the divide on come
  back only after every register that the list held at the trap. The write
  that first gets one of them must be exactly that many writes into the fill.
  This count does not depend on the ROB, so it also holds the integer probe
  of SMT2 and SMT1 to its quota.

A register lost or listed twice fails either count.

Every test, with elimination on or off, also runs the register accounting of
the reference model (``nh_ref_regmap``, driven from ``nh_tb_move_check.svh``).
It counts the committed holders of each physical register, checks that every
commit's ``old_dst`` is the current mapping and that a slot with ``move`` set
is a marked copy whose ``dst`` is the register the model holds for the source
(register 0 for ``x0``), and models each thread's free list in order, so a
register taken ahead of its place, taken while held, leaked or freed twice
fails. After a rebuild it takes the first entries of each list (the quota less
the distinct registers held) on trust and checks every later one. The end of
every test checks that no register sits in two threads, that the holder counts
match the maps and that each thread's registers add up to its quota.
``rv64-refcheck`` injects five faults into this accounting (a wrong move
``dst``, a held register taken, a wrong ``old_dst``, a register taken ahead of
its place and a leak) and fails unless each is reported.

The ``_move`` variants of the random and mode-change tests (three seeds each)
write NH_MOVE_CTRL with every thread enabled, and the random generator then
adds copies: single moves, chains, moves from
``x0`` and from registers that hold a copy of ``x0``, moves behind divides,
multiplies and loads, several copies of one source or onto one destination,
and FP copies up to 31 onto one register. The programs of the mode-change
tests have no FP work of their own, so their variants also give the FP
registers values and copies (``move_fp`` of the generator). Each variant runs
the ROB mirror of the move tests, which takes each thread's new partition at
its first take after a mode change as in move_storm, so a copy that rename
should have eliminated but that executed fails it. It fails if a thread that
ran a program eliminated nothing, if the mirror judged no integer copy of a
running thread or no FP copy at all, or if NH_CNT_MOVE_ELIM differs from the
moves seen at the commit port. The mode-change variants also fail unless a
continuing thread held shared FP registers at the rebuild, a
continuing thread released one of those FP registers after it, and FP moves
were eliminated after the change. ``model_crosscheck_move`` runs programs with the
same copies on the execution helpers and the reference model only, so it
checks the model's copies and eliminates nothing. ``make rv64-run-move`` runs the 16 RV64 sets again
with elimination enabled on every thread and fails the same way. At the unit
level ``make unit-refcount`` also runs ``tb_freelist_move``, which drives the
whole nh_freelist with committed moves, shares every FP register (count 31)
and every integer register (count 30) on one register, changes the mode from
SMT1 to SMT2 and SMT4 and checks every pop and, after each rebuild, every free
count against the quota less the distinct registers held.

Predictor model at the ports
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

mdp_lap_wrap and the three displaced-store tests follow every thread's uops
from the ports (``dv/tb/nh_tb_mdp_stream.svh``). Each take gives its uops the
next ROB entries and SQ positions of the thread's partition, laps included. A
branch flush kills the uops after the branch whose checkpoint was seen at its
issue, a thread flush kills every uop not yet committed, and the tails go
back to the first killed uop and store. Every issue, commit report and order
flush must name the uop that the model holds there, with its PC and SQ
position, or the test fails. A store address marks each younger load of its
thread that overlaps it and whose address arrived at least one cycle earlier,
which is the search rule of the violation check, and the oldest such load and
the store form a trained pair. We count a pair only twelve cycles after the
address, so a training that the predictor may not yet have written never makes
a flush look avoidable. A load or store is in the watched set (the set of the
thread's one trained load) if trained pairs join its PC to that load when it
is taken. No other load or store of the kernel may share an SSIT entry with a
member of the set, and the test fails if one does.

The model keeps the watched set's LFST entry twice, by the rules of
*Newhaven-SMT microarchitecture specification*, section Displaced store, and
by the same rules without the displaced field, and gives every uop of the set
its wait in each. An order flush names the load, and the stores that marked it
are the ones it passed. The flush is a first training if the load or one of
those stores was not in the set when taken. Otherwise we follow the kept waits
back from the load in each model. If the model with the field cannot reach one
of the stores, the flush is a wrong-path limit when a branch flush cleared the
entry in between, and other causes otherwise. If it reaches every store and
the model without the field misses one at a branch flush, the flush is a
wrong-path displacement, which the displaced field exists to prevent, and the
test fails. Anything else is counted as other. The model also counts the two
cases of review rows MDP-3 and MDP-4: an R2 write whose old youngest store
issues in that cycle, followed by a branch flush that kills the written store,
and a branch flush that kills the youngest store while the displaced store
issues.

Flushes behind commits
~~~~~~~~~~~~~~~~~~~~~~

A flush on ``flush_o`` in cycle N is carried out at edge N, and a commit made
at edge E is reported on ``commit_o`` in cycle E+1. We call N minus the
thread's last commit edge at or before N the gap of the flush. The gap can
only be known in cycle N+1, so the monitor counts each flush a cycle late.

.. list-table::
   :header-rows: 1
   :widths: 12 40 48

   * - Gap
     - Last commit report of the thread
     - Flushes that the specification allows
   * - 0
     - in N+1, the cycle after ``flush_o``
     - branch flush (older uops commit at the flush edge), reconfiguration
       flush (a thread flush in the cycle of a commit)
   * - 1
     - in N, together with ``flush_o``
     - branch flush, reconfiguration flush
   * - 2
     - in N-1, the cycle before ``flush_o``
     - every flush

A flush from the ROB head (exception, order or snoop) cannot have gap 0 or 1,
because the ROB stops the thread's commit from the cycle in which the head
asks for the flush, and the mirror fails any such report. The interface does
not bound the time from the request to ``flush_o``, so gap 2 is allowed but
not required. For example, with ``add; lw`` where the ``lw`` is misaligned,
the ``add`` commits at edge E and is reported in E+1. The earliest thread
flush then comes in E+2.

A reconfiguration flush is not asked for by the head. The specification has
it move the tail to the head as it stands after the commits of the cycle, and
has the free lists handle a thread flush in the cycle of a commit, which is
the case of design review row TM-6. A branch flush can be met by commits of
older uops at its edge and later.

In ``flush_after_commit_smt1`` and ``flush_after_commit_smt4`` (seeds 72,
172, 73 and 173) branch flushes came at every gap from 0 up. Exception and
order flushes came at gap 4 at the earliest, 70 to 134 of each per run,
and never at gaps 2 or 3. In ``cap_change_commit_flush`` (seeds 71 and 171)
reconfiguration flushes also came at gap 4 at the earliest, 8 and 13 of 59
per run, also with a completed uop at the head.
Seen from the ports, the design stops a thread's commit before a
reconfiguration flush as it does before a head flush, and the TM-6 case never
occurs. The
test fails for that reason and is listed in ``dv/tests/known_issues.txt``.
One of the sixty cap changes in each of these runs ended without any flush of
thread 3 (its ROB had emptied). The specification says every affected thread
is flushed, and the test records these changes as ``cap_changes_without_flush``
without failing on them.

Corner cases
~~~~~~~~~~~~

Each corner case of the requirements has a directed test of its own. The test
counts the situation at the block's ports (cache, address result, commit,
flush and APB) and fails when it never arose, so a change of timing cannot
turn it into a pass that tested nothing.

.. list-table::
   :header-rows: 1
   :widths: 45 20 35

   * - Corner case
     - Test
     - Counted
   * - A region end commits while an older region store misses and a younger
       sync store is ready
     - region_end_sync_order
     - end markers committed while the region store missed, and cycles in
       which the committed sync store waited behind that miss
   * - A load forwards from a retained entry while an overlapping older store
       still misses
     - retained_forward_miss
     - loads committed with their own cache miss still out, after the kept
       store performed and while the other store missed
   * - SMT4 to SMT1 requested with a replay pending and a full retained buffer
     - smt4_to_smt1_replay_retained
     - retained entries (16) and threads with a load miss out, at the
       NH_COMMIT write
   * - A mispredict flush and a violation flush on different threads in one
       cycle
     - dual_flush_threads
     - cycles with both flushes on the flush outputs
   * - An invalidation hits a completed load whose older store is still
       queued
     - inval_completed_load
     - invalidations of a read, uncommitted load while its older store had
       not performed

A mode change affects every thread active before or after it, so SMT4 to SMT1
leaves no unaffected thread whose commit gap could be measured. The third test
therefore starts with a cap change of thread 3 alone, under the same retained
entries and pending replay, and measures the gap of threads 0 to 2 there.

For the last case *Newhaven-SMT microarchitecture specification*, section
Snoop and the TSO rule, lets the load commit the value it read, because TSO
lets a load pass an older store. The test therefore expects no flush there and
leaves the value to the memory-order checker. Its loads share no bytes with the
stores, so the flushes behind the missing load must carry ``REASON_SNOOP``, and
``snoop_windows`` requires the same of its reader threads, which run no stores.

Measured targets
----------------

Each target below is measured by the named test under ``make test`` and fails
that test when missed. Where a test runs on several seeds, the range over its
seeds is given.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - Target
     - Requirement
     - Measured
     - Test
   * - Renames per cycle, one thread
     - 4
     - 4.000
     - throughput_smt1
   * - Commits per cycle, one thread
     - 4
     - 4.000
     - throughput_smt1
   * - Aggregate commits per cycle, SMT4
     - at least 3.6
     - 4.000
     - throughput_smt4
   * - Load-to-use on a hit
     - 4 cycles
     - 4
     - load_to_use
   * - Replayed dependent after miss data
     - at most 3 cycles
     - 3
     - load_miss_replay
   * - SB-full stall cycles, REGION against STRICT
     - at least 50% fewer
     - 2584 against 11424 (77% fewer), counted at the ports
     - sb_stall_region
   * - Mode change completion
     - at most 256 cycles
     - 114 to 118 (SMT2 to SMT4), 114 to 115 (SMT4 to SMT2), 118 to 133
       (SMT4 to SMT2 under random traffic), 120 (SMT4 to SMT1 with a full
       retained SB), 111 (SMT4 to SMT1 with a full retained SB and a load
       replay pending on every thread), 12 to 30 (cap change of one thread)
     - mode_change, mode_change_down, reconfig_smt4_to_smt2,
       smt4_to_smt1_retained, smt4_to_smt1_replay_retained
   * - Longest commit gap of an unaffected thread
     - at most 32 cycles
     - 9 (SMT2, store misses on the other thread), 5 to 26 (threads 0 to 2
       during the cap change of thread 3, seeds 11, 111, 211), 3 (threads 0
       to 2 during a cap change with a replay pending)
     - commit_gap, reconfig_smt4_to_smt2, smt4_to_smt1_replay_retained

The SB-full stall cycles are counted by the testbench from the ports, not read
from the block. It follows each thread's uops from take to commit and keeps a
model of the thread's SB entries: an entry holds its slot from the cycle after
its commit through the cycle after it and every older entry of its thread have
performed (a hit in its request cycle, or the done of a miss). A stall cycle is
one in which the thread's oldest uop is a store whose address result has
arrived, the thread's entries fill its SB cap or the 16 slots are all taken,
and nothing of the thread commits. The test also reads NH_CNT_SB_STALL while
the kernel runs, and at the end the counter must equal the port count exactly.
A store done that arrives in the same cycle as a store request gets the same
leave cycle as any other, so the test prints how many such dones it saw.

A mode change affects every thread active before or after it, so the
mode-change tests have no unaffected thread. The commit gap is therefore
checked during a cap change of one thread, in which only that thread's loads
miss (150 cycles) and the other three always have ready work. The longest gap
of threads 0 and 1 across the SMT4 to SMT2 change is reported
(``commit_gap_mode_change``) but has no target.

The mode-change time is taken from the first NH_STATUS read that shows done,
and the last affected store is the last one performed no later than the read
before it, which still showed busy. Both choices can only lengthen the
measured time.

Unit testbenches
----------------

``make unit`` runs the unit testbenches, each at full and proof size where it
has both, on seeds 1 to 3. Each has its own program-order model of its unit.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - What it checks
   * - unit-rename
     - nh_rename with nh_freelist: sources, old destinations and branch masks
       against a renaming model, register ownership and quotas, nothing lost
       after flushes, rebuilds across mode changes, every other one started
       while the last releases are still in the reference counts' count and
       push stages. The predictor's select ``r1_select_o`` must name exactly
       the taken thread, and R2 must allocate only for the thread selected
       in the cycle before. About a fifth of the uops are marked integer or
       FP copies, under move controls that change at random. The model
       decides each elimination from the taken group and the live controls,
       and checks the ``move`` bit, the shared destination, the pop bits and
       ``to_sched`` of every lane, and that a release frees a register only
       when no committed mapping of its thread holds it. Eliminations from
       ``x0``, moves left to execute behind an eliminated source, readers in
       the same group and releases of still shared registers must each occur
   * - unit-rob
     - nh_rob with nh_recover: commit order and rate, precise exceptions,
       three and more pending flushes, SMT1, SMT2 and SMT4 phases. A quarter
       of the integer uops outside the fill phase are eliminated moves, which
       get no execution result and must commit with ``move`` set
   * - unit-sched
     - nh_sched with nh_replay: no source read before it is written, one
       result per port, dependent chains back to back, 4 issues per cycle,
       poison and flush. The testbench keeps a ROB partition, a map and an SQ
       partition for each thread of the mode, and each group comes from one
       thread. A room test (scheduler cap 20, no loads, a thread flush about
       every 60 cycles) checks the room bits of every active thread in every
       cycle outside that thread's flush cycles against the cap less the
       testbench's own set of the thread's entries, D group and R2 group, and
       requires checks right after a flush. The wait test gives loads and
       stores predicted store waits, from their own group and as the LFST
       would name them, with a thread flush about every 600 cycles. It checks
       ``disp_wait_kept_o`` in every cycle against the testbench's own model
       of the D keep rule, and every issue of a waiting uop against the store
       port issue that released it, two cycles earlier at the latest. Group
       waits, kept LFST waits, waits dropped on the issued bit and on a store
       issuing in D, and a poisoned store select under a wait must each
       occur. The wait_thread test runs SMT2 scenes in which thread 1 issues a
       store on the SQ entry that a thread 0 load waits on, which must not
       release it.

       The four move tests send eliminated moves as rename gives them: ``move``
       set, ``dst`` naming the source's register, ``to_sched`` clear, and a
       move that would copy an eliminated move's destination in its own group
       left to execute. Each runs in SMT1 and, with ``_smt2`` or ``_smt4``
       added to its name, in SMT2 or SMT4 with the same settings. move_scene
       takes the threads of the mode in turn, and the other three give each
       group to a random thread. Every thread must meet moves. The testbench
       keeps reference counts of its committed mappings, marks a move's ROB
       entry complete at D and never marks its register as unwritten. No port
       may issue a move (each payload carries the uop's sequence number and a
       move's is marked, so this holds after its ROB entry is reused), and no
       move may keep a wait. In these tests every other uop except a fence or
       a waiting one must issue within a stall limit (100 cycles unless given
       below) of the cycle its sources allow. The limit is kept under the
       flush gap, because a flush would otherwise hide a reader that never
       wakes.

       The move, move_room and move_chain tests also put a branch in 6% of
       the lanes, at most one per group, each on a checkpoint of its thread's
       share (16, 8 or 4). A quarter of the branches mispredict one to four
       cycles after they issue. The flush kills the thread's uops after the
       branch by branch mask, at D and in flight, and the testbench restores
       the map and SQ position saved with the checkpoint. Every other branch
       sends a resolve, which frees its checkpoint for the next branch of the
       thread, and the testbench clears the bit in the group still in rename,
       as rename would. A thread flush comes on a random thread every 37 to
       150 cycles (15 to 60 in move_room), two flushes of two threads may
       share a cycle, and either event may use either flush slot. Thread
       flushes, branch flushes, resolves and moves killed by each kind of
       flush must each occur.

       The move test is the random mix with a fifth of the lanes moves (about
       a fifth of those FP), waits on a fifth of the loads, stores and moves
       and a stall limit of 40. The move_room test is the room test with a
       quarter of the lanes moves and a stall limit of 25. Its cap is at most
       the mode's half limit (20, 16 and 8 in SMT1, SMT2 and SMT4), so the
       halves never bind, and it also compares the number of valid scheduler
       entries with the testbench's count in every cycle without a flush.
       Both require moves killed at dispatch, and the move test requires FP
       moves and waits offered on moves.

       The move_chain test keeps one chain per thread, in which every
       executing uop reads the last one's result and 40% of the lanes are
       moves, of the chain register (half of them), of one of the last four
       chain registers, or of another register. A thread is sent a group only
       while at most a random 0 to 3 of its uops wait to issue, so that moves
       meet their shared register woken before their D cycle, in it and after
       it, and each case must occur. The move_scene test runs 300 scenes on
       an empty ROB. A producer (ALU, multiply, load hit, divide or load miss,
       each of which must occur) is followed after random gaps by groups that
       move its result and ready registers and read the moves' destinations
       in the same and later groups.

       In these two tests every issue on an integer port must come exactly in
       its allowed cycle: the later of its D cycle plus two and each source's
       write cycle plus one. A granted divide result is written in its grant
       cycle, and a miss return writes in R+1 with its wakeup, so the reader of
       a missed load issues in R+3. An issue may come later only when in each
       cycle between, its port had selected an older uop in the cycle before
       (read from the scheduler's select signals, so a select suppressed by
       poison or a flush counts) or an earlier result or a granted slot landed
       where the uop's result would. In move_chain a uop that has not issued
       in a cycle its sources allowed must also have had one of the ports it
       can be bound to held in that way. A move that wrongly marks its
       register not ready therefore fails move_chain in the first cycle in
       which no port holds the reader. A copy of the testbench that sent each
       eliminated move of a register other than register 0 into the scheduler
       as a real uop, with a group wait that no store releases, failed
       move_chain on seeds 1 to 3 in all three modes, each time first on this
       check. Each move test must meet moves with a
       ready and with a busy register, readers of a move's destination in its
       own group and in a later one, and a move between a producer and its
       reader in one group
   * - unit-lsq
     - nh_lq with nh_sq: every committed load against memory as its thread's
       older stores left it, forwarding, failed forwards, misses, retries,
       stale drops, snoops and order flushes, each required to occur. Every
       first SQ search and every allocated SQ position is checked against the
       testbench's queue model. Directed modes hold an SQ partition exactly
       full while a load searches ahead of its youngest store's address
       (full size only), and wrap a partition inside a rename group ahead of
       a load or of a mispredicted branch, each required to occur. A retry
       storm mode piles up to 63 loads behind a late byte store, makes them
       ready at once while the cache answers retry for 2000 cycles, and checks
       every re-send gap against the specification's bound, which the LQ's
       own assertions (``a_resend_within_bound``, ``a_wake_within_bound``)
       also check in every simulation. In the same storm each thread's head
       load must be re-sent within 4 cycles of a retry answer in SMT1 and
       SMT2 and 5 in SMT4, and complete within 1, 2 and 4 cycles of a hit.
       In every mode stores issue on the store port before their address, the
       SQ's issued bits are compared with the testbench's own copy in every
       cycle, and the predictor's SQ position of every allocated lane is
       checked. Every training request must come two cycles after a store
       address, with that store's thread and ``pc`` and the ``pc`` of a
       younger overlapping load that had searched. When one of those loads
       had completed with data, a request must come and its load must be no
       younger than the oldest such one. A load that has not completed may
       have lost its searched bit to a failed forward or a retry, which the
       testbench does not follow, so for those it accepts a request or none
   * - unit-sb
     - nh_sb against a program-order model (sync and overlap order, nothing
       lost or duplicated, forwarding answers), and nh_regs with nh_reconfig
       (reset build, refused accesses, mode and cap changes, retained release,
       every reserved NH_MDP_CTRL interval, and a predictor control change
       applied without a stop or rebuild). Every counter, the NH_CNT_MDP
       counters included, must read exactly its source
   * - unit-mdp
     - nh_mdp against a cycle model of the predictor, full size only: every
       wait and counter, and every SSIT and LFST entry, in every cycle.
       Random groups, trainings, store issues, branch and thread flushes and
       enable changes run through SMT1, SMT4, SMT2 and back, with a clear
       interval in some phases and a reset in mid-traffic. New sets, joins,
       merges, the round-robin wrap, a training whose PCs fold to one entry,
       a training write in an interval clear cycle, a T0 read of the entry
       written in that cycle, group bypass over two stores, a load ahead of
       a store of its set, stale LFST entries rejected by age, a store
       issuing in its waiter's R2 cycle, every clear (reset, mode change,
       disable, interval, thread flush, store issue) and dropped trainings
       are each required to occur. The model keeps each LFST entry's
       displaced store by the rule of the specification, and directed cases
       in SMT4 check the hammock restore, a store before the branch in the
       same group, the displaced store issuing in the R2 cycle and in the
       flush cycle, two wrong-path stores in one group and in two, a restore
       refused by age, a flush back to an earlier branch, the issues of
       either field, and a thread flush beside another thread's restore
   * - unit-refcount
     - nh_refcount, one instance per class, against a map-level model, full
       size only: every push lane with its register, thread and rank, every
       thread's push count, every stored count and ``idle_o``, in every
       cycle. Random commit groups from four, two and one threads run with mode
       changes and a reset, and directed cases cover the rows ME-1 and ME-2
       of the design review

The reference-count testbench works from the committed maps alone. Its
model keeps every thread's RMT for each class and applies a commit group in
lane order. A register is freed when the group released it and no map entry
holds it afterwards, and its count is the number of entries that hold it less
one. The model therefore never forms the signed sum of the unit, and a
mistake in that arithmetic shows up as a push or a count that the maps do not
give. The driver keeps its own maps and a pool of free registers, so every
group is legal: a release names the map entry it supersedes, and a move
shares a register that its thread holds. The model flags any group that
breaks these rules as a stimulus error.

The testbench plays the free list's commit register and rebuild. It drives
the count-stage lanes as nh_freelist_class would decode them, so a move of
register 0 gives no increment and an ``old_dst`` of register 0 no release.
At a mode change it waits for ``idle_o`` of both classes and raises
``walk_start_i`` in the first idle cycle, with ``keep_i`` set for the
registers that the continuing threads hold. In every cycle it checks that
``idle_o`` is set exactly when no lane has an increment or a release and no
push is out. After a rebuild the registers of the stopped threads
are taken first, so a count that the walk failed to clear is found at their
next release. The directed cases are these:

* two moves share a register, whose three holders are then released one at a
  time;
* two and three releases of one register in one group, which must push once
  from the lowest lane;
* a register made, shared and freed inside one group, and moves of a
  register mapped to register 0;
* every FP register mapped to one register (count 31) and every integer
  register ``x1`` to ``x31`` (count 30), then copies onto themselves, four
  in one group, a release and a copy together, and finally every holder
  released;
* SMT2 to SMT1 where thread 0's last commit group holds a move onto a shared
  register, a release of another shared register and a release that frees a
  third, and the walk is asked for in the next cycle, while thread 1 holds
  shared registers whose counts the walk must clear.

Each run must show, for each class, moves, moves of register 0, two releases
of one register in a group, four moves of one register in a group, a count
at its bound, a copy committed at the bound, a free after a shared release, a
shared release that frees nothing, a register made and freed in one group, a
rebuild that keeps counts and one that clears them.

``make unit-refcount`` was run on seeds 1 to 3 against the first nh_refcount
RTL and passed all three. Seed 1 checked 14409 pushes, and every count of
both classes in every cycle after reset (22811 cycles), with 8 rebuilds, and the waits for ``idle_o``
before the walk were 0 or 1 cycle. The testbench does not try the unit's
assertion on a lane that names register 0 or a register past ``NumRegs``,
because the failure would end the run. It also has no mutant table of its
own yet, so its power to find faults in this RTL has not been measured. Its
sensitivity was only tried on a behavioural model of the counting rules
outside the repository, with faults in the sum width, the walk clear, the
single push, ``idle_o`` and the rank.

Four unit cases cover the repairs of this release, and each failed on the RTL
before its repair. ``unit-lsq`` has two more modes in every configuration:
``fe_exc`` fills the LQ and SQ partitions behind a slow head and then takes an
excepting load and store, and ``flush_addr`` returns load and store addresses
in the cycle of the flush that kills them. ``unit-sb`` adds AMO, LR and SC
sequences (an SC may fail) and checks that no search in or after the
thread's atomic write cycle forwards a store older than the write and that
the thread's entries are gone two cycles after it. The reconfiguration bench
of ``unit-sb`` models the SB's drained flag a cycle late and adds a store
committing in the first drained cycle and an AMO committing while the flush
waits. ``unit-rob`` adds an SMT2 phase in which thread 0 waits on a
1,500-cycle divide while thread 1 streams, and checks thread 1's commit rate
against 3.9 at full size (3.999 measured).

Formal
------

``make formal`` runs six properties at the proof size (``NhCfgProof``: two
threads, 8-entry queues, 24 registers per class) and ``make formal PROP=name``
runs one. Each property is written twice in its harness under ``formal/``: as
an immediate assertion with its tracking logic for SymbiYosys, and as
concurrent SVA that a Verilator testbench in ``formal/sim/`` runs on random
stimulus for tens of thousands of cycles. The strengthening invariants of the
unbounded proofs run in Verilator as SVA too. A property passes only when both
pass. Each testbench also checks that the stimulus reached the case the
property is about (sends of both watched stores, branch and thread flushes,
changes with stores outstanding, mode, cap and policy-only changes) and fails
if it did not.

The target reports one of three outcomes per property: ``proved unbounded``
(sby in prove mode), ``bounded to depth N`` (sby in bmc mode, the accepted
outcome for ``reg_state`` only), or ``FAIL``. A proof that errors, is
undecided (a failed induction step is reported as ``UNKNOWN``), or runs past
``FORMAL_TIMEOUT`` (1,200 seconds by default) is a failure, as is a testbench
that fails an assertion, stops early or does not print its final ``PASS``. We
checked this once with five broken copies of the harnesses, kept outside the
repository: one with the expected commit sequence stepped by two, one with the
mask comparison of a sent store inverted, one treating every store pair as
sync, one expecting a quota one short, and one with a change bound of 20
cycles. Each Verilator run stopped at the first failing cycle with an
assertion error and a nonzero exit, which the target reports as a failed
simulation.

.. list-table::
   :header-rows: 1
   :widths: 17 33 14 20 16

   * - Property
     - Harness
     - Engine
     - Result
     - Wall and CPU time
   * - store_conservation
     - ``nh_sb`` alone, an arbitrary watched pair of stores, a model of the
       region flag and drain policy
     - smtbmc bitwuzla
     - proved unbounded (k-induction, one step)
     - 37 s, 61 s
   * - sb_order
     - the same harness
     - smtbmc bitwuzla
     - proved unbounded (k-induction, one step)
     - 35 s, 56 s
   * - reconfig_bound
     - ``nh_regs``, ``nh_reconfig``, ``nh_sb`` and ``nh_freelist``, APB
       master, cache store port, contract of the ROB, LQ and SQ
     - smtbmc bitwuzla
     - proved unbounded (invariants in one step, bound in 15)
     - 43 s, 111 s
   * - reconfig_stop
     - the same harness, with a model of the shadow and live configuration
     - smtbmc bitwuzla
     - proved unbounded (k-induction, depth 4)
     - 52 s, 60 s
   * - commit_order
     - ``nh_rob`` alone in SMT1 or SMT2 with per-thread sequence tags, branch
       and thread flushes
     - smtbmc bitwuzla
     - proved unbounded (k-induction, depth 4)
     - 87 s, 127 s
   * - reg_state
     - ``nh_rename`` and ``nh_freelist`` from the reset build, with an
       in-order ROB model, marked moves and free move enables. Four
       register states with reference counts (see Register states)
     - smtbmc bitwuzla
     - bounded to depth 16
     - 92 s, 129 s

The times are from one ``make formal`` run with ``FORMAL_JOBS=1``, which took
402 s of wall time and, by ``/usr/bin/time -v``, 617 s of CPU time (user and
system), well inside the budget of 20 minutes of CPU. The proofs took about
320 s of it by the logs of sby, and the Verilator builds and runs the rest.
The longest proof is ``reg_state`` (143 s), then ``commit_order`` (85 s) and
``reconfig_bound`` (52 s). That run shared an 8-core machine with other jobs,
so its wall times are longer than an idle machine needs. With
``FORMAL_JOBS=1`` at most two processes per property run at once (the proof
and the simulation build), so two cores are enough. The ``reg_state`` row is
from a later ``make formal PROP=reg_state`` on a machine with a load of
about 9, with bitwuzla and the list check (see Runs). Before that, with
yices and no list check, it took 200 s and 251 s. The whole of ``make
formal`` was not run again.

Commit order
~~~~~~~~~~~~

``nh_fv_rob`` numbers every allocated uop per thread and sends the number
through the ROB as its front-end tag, so each commit slot must carry the next
number of its thread. The solver picks SMT1 (thread 0 with all eight entries,
two bank rows) or SMT2 (four entries, one row, per thread) at reset and keeps
it. Plain k-induction fails on the order, because the step can start from a
ROB whose pointers, flags, payload and window disagree with the harness. The
harness therefore also asserts invariants, from the second cycle after reset,
which are proved together with the order:

* the ROB stays in the geometry of the mode, head and tail stay in the
  thread's partition, the tail is the head plus the count, the kept rows and
  slot banks match the head, the written count is at most the count, the room
  last offered plus the count is at most the partition, and a thread outside
  the mode is empty;
* our live entries are exactly those from the head up to the count, each
  numbered from the thread's next commit, and the allocation counter is the
  commit counter plus the count;
* the entries behind the written count are exactly the D group, and only
  written entries are dispatched;
* the ROB's done and mispredict flags of a live entry equal ours, and the head
  flags equal the flags of the entries they stand for;
* every dispatched entry holds its own tag in the payload RAM, and window
  bank b holds the thread's oldest written entry in bank b while a read in
  flight for it brings the next one, each with its tag.

With these, k-induction closes at depth 4 with bitwuzla. yices had not
finished the same step after ten minutes, which we put down to the payload
RAM. Because the proof is unbounded, it covers the reuse of every entry. As a
check that the proof can fail, leaving a consumed window entry valid in a copy
of ``nh_rob_window`` makes the step fail.

Stopped threads
~~~~~~~~~~~~~~~

``reconfig_stop`` checks that a change stops exactly the threads whose
partition changes, and that no thread is stopped outside a change. The
harness keeps its own copy of the shadow registers from the APB writes it
makes and of the live configuration from each accepted NH_COMMIT, and applies
the defaults and clamps of the register description to the caps itself. At the
cycle in which the controller takes the commit it works out the stopped set:
every thread active before or after a mode change, an active thread whose
applied ROB, LQ, SQ, scheduler or SB cap changes, and none for a change of
drain or scheduling policy alone. ``thread_stop_o`` must equal that set while
busy and be empty otherwise, which includes the reset build, where every
thread is stopped. A cap written with its default value changes nothing, and
a cap change of a thread that is not active stops nothing, because it has no
partition in use.

The proof is by k-induction at depth 4 and is strengthened by invariants, proved with it, that our shadow
copy equals the one in ``nh_regs``, that our configuration equals the
controller's target during a change and its live configuration outside the
quiesce and apply steps, that the active masks match the modes, and that the
controller's affected set equals ours during a change that keeps the mode. As
a check, stopping a capped thread whether or not it is active, in a copy of
``nh_reconfig``, makes the step fail.

Reconfiguration bound
~~~~~~~~~~~~~~~~~~~~~

The harness (``nh_fv_reconfig``) wires ``nh_regs``, ``nh_reconfig``,
``nh_sb`` and ``nh_freelist`` as in ``nh_smt``. A free APB master writes the
mode, the scheduling and drain policies, every cap of both threads and
NH_COMMIT, back to back or with idle cycles, so the solver chooses the cycle of
every change. Stores commit
into the real SB, and the cache answers each request with hit, miss or retry
and reports dones in any order, so a change can start with stores queued,
misses pending and retries going on. The ROB, LQ and SQ are replaced by their
contract: commits follow the interface rules, and a thread told to flush for
quiesce is empty within 16 cycles.

The monitor uses only the ports of the units, and takes the stopped threads
from ``thread_stop_o``, which ``reconfig_stop`` checks. It restarts its count
at an NH_COMMIT accepted on the APB port and in every cycle in which a stopped
thread has a committed store that has not performed. The harness counts those stores itself, from
the store commits and the hits and dones on the cache port. Busy must drop before the
count passes 256, the specification's bound. The specification gives no
smaller figure for the proof size.

A BMC from reset cannot reach a change committed late, and a violation needs
at least 257 busy cycles, so we prove the bound by induction. The file
``reconfig_bound.sby`` has two tasks:

* ``invariants`` proves, by induction over one cycle, invariants that relate
  the state of the units to each other and to the harness. The change sequence is busy
  exactly when it is not idle, quiesce states belong to stopped, affected
  threads inside a quiesce, the rebuild wait matches a running free-list
  rebuild, the SB holds exactly the unperformed stores and cache misses
  counted at its ports, its room and drain summaries match its slots, and its
  age order is a strict order within each thread. The store request in
  flight names exactly one valid, unperformed slot of its thread with no miss
  and nothing unperformed in its block row, and at most one performed slot
  holds its perform report, never beside a request.
* ``bound`` assumes them and proves the bound together with a budget for the
  count in each quiesce step. A thread still committing has a count no larger
  than its quiet counter plus 12, a flushing thread no larger than 30 plus its
  flush wait, and so on up to 102 for the whole change. The budgets are
  proof aids and far looser than the bound. The long waits are timed by
  counters, so the induction only has to bridge the short steps in between
  (an SB done held for a few cycles, the release, the rebuild) and succeeds
  over 15 cycles (depth 20 is allowed).

Without the budgets, k-induction on the bound was still failing at depth 80
after 33 minutes, and abc pdr did not converge in 15 minutes. By our count a
change can stay busy for about 70 cycles without a restart of the count, and
plain induction has to look back over all of them. As a
check that the proof can fail, raising the controller's quiet wait from 16 to
250 cycles in a copy of ``nh_reconfig`` makes the ``bound`` task fail.

Note that the 16-cycle flush is an assumption about ``nh_rob`` and
``nh_recover``, which this harness does not contain. It includes an AMO or SC
at the ROB head, which ``nh_rob`` lets complete before the flush whether or not
it has issued. Its cache write is a store, so its completion counts as the last
affected store performing. An LR at the head is flushed like a load, so no fill
latency, which the interface does not bound, can hold the flush. No proof covers ``nh_rob`` and ``nh_recover`` here.

Store buffer properties
~~~~~~~~~~~~~~~~~~~~~~~

``store_conservation`` and ``sb_order`` share the harness ``nh_fv_sb``. The
solver picks two stores of the stream to watch, A and a younger B, which carry
the marks 1 and 2 in their data. Plain k-induction fails on them, because the
step can start from an SB whose slots disagree with the harness. The harness
therefore also asserts invariants, proved with each property: each watched
store that has not performed sits in exactly one open slot with its mark,
thread, address, mask and mode, in the slot the cache holds if it missed; the
cache's misses match the SB's; the room and drain summaries that the SB keeps
in flops match its slots; our model of the region flag and drain policy
matches the SB's; the age order is strict within a thread; and a younger B of
A's thread is blocked by A exactly when one of them is sync or their bytes
overlap. Two more cover the store request register and the held perform
report. The request names exactly one open slot with no miss and nothing
unperformed in its block row, and carries that slot's thread, address, mask
and data. At most one slot holds its perform report after a done, that slot
has already performed, and no request is out while it is held. With these,
both properties are proved by induction over one cycle. Dropping the overlap term from the SB's blocking rule in a copy of
``nh_sb`` makes ``sb_order`` fail at step 4.

Register states
~~~~~~~~~~~~~~~

``nh_fv_regs`` runs ``nh_rename`` and ``nh_freelist`` from the reset build in
SMT2. The front end is free, except that it marks moves as the front end
must: a marked move has its destination and its one source in ``src1`` in
the same class, and never writes integer ``x0``. With four architectural
registers per class at the proof size, the stimulus gives moves from ``x0``,
chains of moves and groups that copy one register several times. The
harness drives ``live_i.move`` from its own copy of NH_MOVE_CTRL, which
reset clears and which can change in any cycle once the threads run, with
any enables of threads 0 and 1 and any class field but the reserved 3.

From the renamed uops and the commits the harness keeps its own committed
map, in which several entries of one thread can hold one register, the uops
in flight and the count and push stages. An eliminated move (``move`` set
at D) pops nothing, so its register is not in flight on its account. In
the count stage the harness holds each commit's release and, for an
eliminated move whose ``dst`` is not register 0, its increment. A release
frees its register when no committed entry holds the register after the
commit, and the lowest lane that frees it holds it in the push stage in
the next cycle. This is worked out from the map alone, never from the
counts.

In every cycle after the reset build, every register other than 0 must be
in exactly one of these states, for each class:

.. list-table::
   :header-rows: 1
   :widths: 18 46 36

   * - State
     - Register
     - Count, with the increments and releases of the count stage
   * - free
     - in its thread's list from the pop head, within the free count, or
       the reserve register 23
     - 0, and no lane names it
   * - in flight
     - the destination of a live ROB model entry or D lane that is not an
       eliminated move
     - 0, and no lane names it
   * - committed
     - held by one or more committed entries, all of one thread
     - count plus increments less releases equals the entries less one
   * - awaiting push
     - released in the count stage and held by no committed entry, or in
       the push stage
     - -1 in the count stage, 0 and no lane in the push stage

``reg_state`` (``reg_ok`` in the harness) checks that a register is in at
most one of the states other than free, and that a register in none of them
has a count of 0 and appears in no lane. A register found twice in flight
or in two push lanes fails too. A second check (``free_ok``) requires the
free slots of the lists to hold exactly the registers in no other state,
each once, so that together they give exactly one state. Each thread's free count, plus its pops of this cycle, plus the
distinct registers it holds in flight, committed or awaiting push, must be
11 per class (skipped in the cycle of a flush of that thread, as before).
Register 0 must have a count of 0 and must never be incremented, released,
pushed or listed as free. At D, a uop's ``old_dst`` must be its
destination's mapping, and an eliminated move must have been eligible in R1
(marked, no front-end exception, enabled for its thread and class) and
must share its source's mapping.

The Verilator run of the harness (``formal/sim/nh_fv_regs_tb.sv``) marks
about a third of the uops as moves, leaves elimination enabled most of the
time and rewrites the enables every 40 cycles or so. It fails unless some
eliminated moves commit, at least one of them from register 0, and some
count reaches 2. In this run the push stage is checked in every cycle.

Strengthening invariants
^^^^^^^^^^^^^^^^^^^^^^^^

The harness also holds invariants for an induction. They hold from the first
cycle after reset, and the Verilator run checks them all as SVA
(``a_reg_state_build`` to ``a_reg_state_ckpt``). The proof asserts them only
with ``-D NH_FV_REG_INVARIANTS``.

* During the reset build nothing renames, commits or flushes, the maps,
  counts and move enables are zero, and the walk has written register r at
  position r - 1 for every register it has passed.
* The releases, increments and committed-head advance in each list's count
  stage are exactly last cycle's commits, an eliminated move advancing
  nothing. The pushes in nh_refcount's push register, with their ranks and
  counts per thread, are the harness's frees of the cycle before.
* Each list's pointers lie in its partition, and the free count, the pops in
  flight less the advance, the registers freed in the count stage, the
  pushes and the distinct registers of the committed map add up to 11.
* In program order per thread (committed map, live ROB entries, D group) the
  list holds the destination of every popping uop from its committed head
  past the advance, each ``old_dst`` is the mapping before the uop, and an
  eliminated move's ``dst`` is its source's mapping. Checkpoints, list
  snapshots and branch masks are those after each branch.
* The R2 and D groups eliminate exactly the lanes that R1 must eliminate:
  every eligible move, unless the youngest older lane of the group that
  writes its source is itself an eliminated move. The R2 pop bits,
  elimination bits, ranks and bypass selects follow from that.
* Every R2 uop is shaped as the front end offers it: a move has one source
  in its own class and no checkpoint, only a branch asks for a checkpoint,
  and the payload carries the uop's first source.

The last item checks R1's decision itself. The harness takes the
eligibility from the lane's payload, which it sets in the cycle of the take
from the enables of that cycle.

Runs
^^^^

The first runs were made before elimination arrived in ``nh_rename``, on RTL
with the free lists' increments and distinct-register quota only. That
``nh_rename`` never assigned ``move`` in its D register outside reset, and
yosys-slang leaves a struct field that only the reset assigns undriven, so
the proof saw a free ``move`` bit at D where Verilator gives 0. Those runs
used a copy of the RTL, kept outside the repository, whose ``nh_rename``
assigns ``move`` 0 at D. In the first two rows, the check that a free
register is in its list was still part of ``reg_state``. Times are wall
and CPU (sby process time) on a machine with a load of 13 to 18.

.. list-table::
   :header-rows: 1
   :widths: 34 14 32 20

   * - Run
     - Engine
     - Result
     - Time
   * - BMC to depth 16, RTL copy without elimination
     - smtbmc yices
     - passed
     - 759 s, 387 s
   * - ``make formal PROP=reg_state``, RTL with elimination
     - smtbmc yices
     - FAIL, time-out at 1,200 s in step 15 (the simulation passed)
     - 1,202 s
   * - the same without the list check, in a copy of the harness
     - smtbmc yices
     - passed
     - 279 s, 198 s
   * - ``make formal PROP=reg_state`` without the list check
     - smtbmc yices
     - bounded to depth 16
     - 200 s, 200 s (251 s for the target)
   * - ``make formal PROP=reg_state`` with the list check, as committed
     - smtbmc bitwuzla
     - bounded to depth 16
     - 89 s, 81 s (92 s and 129 s for the target). An earlier run of the
       same model at a load of about 12 took 168 s and 96 s
   * - BMC to depth 28, RTL copy without elimination, stopped by hand to
       run it on the RTL with elimination
     - smtbmc yices
     - no answer, in step 16 since 11.6 minutes
     - 1,170 s
   * - ``make formal-deep FORMAL_DEEP_TIMEOUT=3600``, RTL with elimination
     - smtbmc yices
     - FAIL, proof ``TIMEOUT`` in step 16 (reached after 26 minutes, step 15
       took about 24). The simulation passed
     - 3,601 s
   * - ``make formal-deep FORMAL_DEEP_TIMEOUT=5``, to check the limit
     - smtbmc yices
     - FAIL, proof ``TIMEOUT``
     - 109 s
   * - ``make formal-deep FORMAL_DEEP_TIMEOUT=2700``, as committed
     - smtbmc bitwuzla
     - FAIL, proof ``TIMEOUT`` in step 18 (depth 16 after 153 s, 17 after
       835 s, 18 after 1,783 s). The simulation passed
     - 2,701 s

With yices the list check makes step 15, the first with a release in the
count stage, the costly one, so ``reg_state.sby`` first left ``free_ok`` to
the deep run. Bitwuzla checks it at depth 16 in less time than yices took
without it, so both runs now assert it. Every run of the Verilator
testbench checks it as well. The push stage (step 16) has been checked only
by the bitwuzla runs of the next section, which passed depth 17 and 18
before they were stopped. A run that times out reports only the CPU time
of the target's own processes, because the killed solver is not waited for,
so the time-outs above give wall time only.

On the RTL with elimination, the Verilator run passes on seeds 1 to 3:

.. list-table::
   :header-rows: 1
   :widths: 12 22 22 22 22

   * - Seed
     - Destinations committed
     - Eliminated moves committed
     - From register 0
     - Branch flushes
   * - 1
     - 6,598
     - 1,430
     - 212
     - 907
   * - 2
     - 6,420
     - 1,361
     - 210
     - 891
   * - 3
     - 6,348
     - 1,365
     - 171
     - 966

Every run reached a count of 3, the highest an FP register can have at the
proof size.

Two laps of a free list need a depth of 28. In SMT2 each thread owns 11
registers per class, so two laps of its list are 22 pops of one class, and
a group pops at most four. Cover traces put a thread's first pop in cycle 12
and the pops of its next group in cycle 15, so the 22nd pop comes in cycle
27 at the earliest. ``make formal-deep`` runs this BMC outside ``make
formal`` with smtbmc bitwuzla, with ``free_ok`` asserted too and a limit of
``FORMAL_DEEP_TIMEOUT`` seconds (5,400 by default), and fails when the limit
is reached. The SMT1 list of 23 registers is not in
the harness.

Deep runs
^^^^^^^^^

We timed the engines that SymbiYosys offers here on the depth-28 BMC with
``free_ok`` (``reg_state_deep.sby`` with its engine line changed), on the
RTL with elimination, with a machine load of about 12 on 8 cores. Steps 0
to 14 take under three minutes with every engine. The steps after that grow
several times longer each. A depth below is the number of steps checked, so
depth 17 means that steps 0 to 16 passed. Times are wall time from the
start of sby. The largest process we saw was 1.3 GB (the abc run, by
``/usr/bin/time``), and the bitwuzla solver was under 0.7 GB whenever we
looked.

.. list-table::
   :header-rows: 1
   :widths: 28 36 36

   * - Engine
     - Depth reached and time
     - Stopped
   * - smtbmc yices (the earlier ``make formal-deep`` above)
     - 16 in about 26 minutes
     - by the limit, in step 16, at 3,601 s
   * - abc bmc3
     - 15 in 45 s of ABC time
     - by hand, 10 minutes into step 15
   * - smtbmc boolector
     - 15 in 149 s
     - by hand, 5 minutes into step 15
   * - smtbmc bitwuzla
     - 16 in 110 s, 17 in 385 s, 18 in 1,258 s
     - by hand, 6 minutes into step 18
   * - smtbmc bitwuzla, every invariant asserted as well, before the R2
       items above
     - 16 in 391 s
     - by hand, 5 minutes into step 16
   * - smtbmc bitwuzla, ``build_ok`` and ``list_ok`` asserted as well
     - 16 in 227 s, 17 in 527 s, 18 in 1,319 s
     - by hand, 1.5 minutes into step 18
   * - smtbmc bitwuzla, ``make formal-deep FORMAL_DEEP_TIMEOUT=2700`` as
       committed, beside other proofs of ours
     - 16 in 153 s, 17 in 835 s, 18 in 1,783 s
     - by the limit, 15 minutes into step 18, at 2,701 s

Bitwuzla is the fastest by far, so ``make formal-deep`` uses it. Because
smtbmc assumes every assertion of the steps it has passed, we hoped that
proved invariants would shorten the later steps. They do not, since every
invariant must itself be proved at each step, and ``build_ok`` with
``list_ok`` gave about the times of the plain run. Step 15 is the first
with a release in the count stage and step 16 the first with a push. Step
17 took about three times as long as step 16, and at that rate depth 28 is
out of reach of this harness in hours, so no BMC has covered two laps of a
list.

Planted faults
^^^^^^^^^^^^^^

These are deliberate test bugs, applied to copies of nh_refcount outside the
repository and never committed, on the RTL with elimination. The Verilator
runs of the harness were built with ``-D SYNTHESIS`` so that the RTL's own
assertions stay out, and the clock period is 10 time units.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Fault
     - Result
   * - lane 0's increment is lost on both paths of the sum, so its ports
       still match the harness
     - ``a_reg_state`` fails at time 675, 895 and 675 on seeds 1 to 3
   * - a freed register keeps a count of 1
     - ``a_reg_state`` fails at time 185 on seed 1
   * - lane 0 never pushes
     - ``a_reg_state_build`` fails at time 525 on seed 1. With only
       ``a_reg_state`` asserted, it fails at 535, 465 and 1385 on seeds 1
       to 3

No planted fault was run through the proof. A fault in a count shows at
step 16 at the earliest, past the depth of ``make formal``.

Induction
^^^^^^^^^

On the RTL with elimination we tried k-induction over one step with
``free_ok`` and every invariant asserted (smtbmc yices, ``mode prove``,
``depth 1``, with ``-D NH_FV_REG_INVARIANTS``). The base case passed. The
first attempt failed its step after 41 s, because the walk's registered
mark, new with the distinct-register quota, was not pinned. With it pinned,
the second attempt failed its step after 69 s on ``a_reg_state_build`` and
``reg_ok``. In that counterexample, the harness's push stage and
nh_refcount's push register disagree on one lane, from a state with
increments and releases in the count stage. This was not looked into
further at the time. Both attempts were run from a copy of the sby file
kept outside the repository.

We then found one way for the harness's push stage to disagree with the
push register outside the reachable states: its rule for the lowest lane
that frees a register compared the whole register reference, including a
valid bit that no invariant pinned. It now compares the class and index
only, which changes nothing from reset. We did not rerun the yices attempt
to see whether that was its cause. The next attempts ran
``reg_state_induct.sby`` (one step, smtbmc bitwuzla, every invariant) with
``--induction`` added to its engine line, so the base case was not run
again.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Invariants
     - Result
     - Counterexample
   * - as above, with the lane rule fixed
     - step failed after 142 s (174 s for sby)
     - ``reg_ok``, ``free_ok``, ``order_ok`` and ``ckpt_ok`` fail. R2's
       elimination bits were not pinned, so a group that popped in R2 could
       reach D marked as eliminated moves with a register past the end.
   * - R2's elimination bits, source bypass and payload pinned (see
       Strengthening invariants)
     - step failed after 255 s (291 s for sby)
     - only ``order_ok`` fails. An R2 lane marked as a move had no valid
       source and asked for a checkpoint, which the front end never offers,
       and its eliminated move took register 0.
   * - every R2 uop shaped as the front end offers it
     - no answer, stopped by hand after 22 minutes (bitwuzla at 1 GB)
     - none

We also ran abc pdr on the harness with ``reg_ok`` and ``free_ok`` only
(``mode prove``, no invariants). It had not converged when a limit of 900 s
stopped it, in frame 11 after 22 of its own per-frame time-outs, and the
run peaked at 1.3 GB.

Each added invariant passed the Verilator run of the harness on seeds 1
to 3 before it went into an attempt. So the invariants are still not known
to be inductive, and no unbounded result exists. ``make formal-induct``
runs ``reg_state_induct.sby`` outside ``make formal``, base case and step
together, without the Verilator run, and fails unless sby reports ``PASS``
within ``FORMAL_INDUCT_TIMEOUT`` seconds (1,800 by default). We ran it only
with ``FORMAL_INDUCT_TIMEOUT=5``, to check that the limit fails it.

Before the moves, k-induction over one step with the invariants had no
answer after 16 CPU-minutes with yices or 8 with bitwuzla, and abc pdr had
not converged after 4.5 minutes. Split into groups with the others assumed,
the build and group invariants closed in under a minute each, while the list
pointers and checkpoints had no answer after about 7 CPU-minutes each.
Writing the invariants exposed a flaw in the harness's ROB model, since
fixed: a reused entry kept its resolved flag, so branch flushes almost
stopped (6 in 20,000 cycles on seed 1 instead of 1,139).

What the harnesses leave out
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each harness lists its assumptions at its top.

* ``nh_fv_sb`` uses two doublewords and four byte masks, and does not check
  forwarding.
* ``nh_fv_rob`` runs SMT1 or SMT2 with the caps at the partition size and no
  mode change, and has no LQ redo, repartition or caps below the partition.
* ``nh_fv_regs`` runs SMT2 only, replaces the ROB by an in-order model and has
  no mode-change rebuild with continuing threads, so the rebuild with shared
  registers and the distinct-register quota of the walk are not in it. It
  does not check the move counters.
* ``nh_fv_reconfig`` replaces the ROB, LQ, SQ and ``nh_recover`` by the
  contract above, sends no trap flush or forwarding request to the SB, and
  gives the free lists no renaming or commits, because every thread is idle
  during a rebuild at two threads. The RMT reads return any register. Its APB
  data is four bits wide, so caps above 15 are not written. SMT4 does not
  exist at the proof size.

Drain-rule models
-----------------

``make model`` runs the three Murphi models described in the specification's
section on them. It runs every model even when one fails, and fails if any
does. ``make -C model counterexamples`` and ``make model-nohold`` (``make -C
model nohold``) show that checks of the models can fail. Each copies a model
into the build folder and plants a deliberate test bug in the copy with a sed
script from ``model/``. Every edit of a script must change exactly one line of
the copy, or the target fails. The models in the repository have no switch
for these bugs. A target passes only when rumur finds an error in each of its
copies, and ``make model-nohold`` only when that error is the progress check
in the last row. The last run of each target hit the checks in the table.

.. list-table::
   :header-rows: 1
   :widths: 28 38 34

   * - Copy (deliberate test bug)
     - Bug
     - Check that fails
   * - ``nh_drain_no_RETAIN_BIT``
     - a region end clears the retain bit of performed entries only
     - ``retain only in region``
   * - ``nh_drain_no_FWD_SNOOP``
     - a load that forwards is never snooped
     - core 0 thread 0 saw the back flag but not the new data
   * - ``nh_drain_no_TRAP_WAIT``
     - a trap redirects without waiting for its thread's stores
     - trap redirect ahead of an older store
   * - ``nh_spec_store_nohold``
     - a kill never holds its thread
     - speculative send while the held entry is unperformed

Broken copies
~~~~~~~~~~~~~

To show that each new check of ``nh_spec_store`` can fail, we ran the copies
below by hand on the model as it now stands. They are deliberate test bugs,
made outside the repository and never committed. Where a fault trips an
earlier check first, a second copy also removes that check, and the table says
so.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Fault
     - First check that failed
   * - the hold after a kill is never set (``make model-nohold``)
     - a speculative send while the held entry is not yet visible
   * - the hold is never set, and the send check above is removed
     - the kill count exceeds the cap less one
   * - release in a step of its own after the perform that allows it
     - no entry may wait for its release
   * - the same, with that check removed
     - a kill with every entry of the thread performed, so no held entry can
       be recorded. In the first version of the model, whose fourth store was
       ``sd D=2`` and whose hold named the oldest entry not visible, the kill
       count reached three instead (see the specification's section on the
       models)
   * - release while an older entry of the thread still waits for its line
     - a store visible ahead of an older store it must follow
   * - the cache discards a speculative write without reporting its slot
     - the cache and the SB disagree on speculative writes. With that check
       removed, a release names a write that the cache no longer holds
   * - the cache keeps its record of a released write, with the check that the
       cache and the SB agree removed
     - a kill names a slot that has not performed speculatively
   * - a speculative send without the overlap test
     - a store on a line that holds a speculative write of its thread
   * - region entries may be sent speculatively
     - a region entry sent speculatively
   * - the hold also stops the thread's ordinary sends
     - deadlock
   * - the release leaves the slot's speculative bit set, with the check of
       the cache's record at release and the invariants on the history, the
       cache record, the hold and the release removed
     - a store visible twice
   * - a killed slot is taken as performed
     - the SB and the history disagree on a performed slot
   * - another thread's load reads the speculative write and does not kill it
     - thread 1 sees B=1 and then F=0
   * - no LQ compare at a speculative perform
     - thread 1 sees B=1 and then F=0

Planned speculative tests
~~~~~~~~~~~~~~~~~~~~~~~~~

These top-level tests are to be built with the SB's speculative logic and the
testbench cache model's kill rule. None of them is written or run yet, because
that RTL is not built. The first three come from the design review (SSR-1 and
SSR-2) and the last three from traces of ``nh_spec_store``.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Test
     - Stimulus
     - Expected
   * - spec_kill_window
     - Thread 0: ``sd X`` (miss), then ``sd Y`` sent speculatively, which
       hits. Another core asks for Y's line, in one run for each cycle from
       the cycle after Y's write to the cycle before its release.
     - The cache names Y on ``st_kill_i`` in the cycle of the discard. Y is
       waiting from the next cycle, is sent again in order after X's done,
       and reaches memory once. No release names Y while it is killed.
   * - spec_kill_own_load
     - As spec_kill_window, with a load of thread 0 that overlaps Y reading
       the line in the kill cycle.
     - The load returns Y's bytes, and its SB search of that cycle counts Y
       as performed. A load of thread 0 in the next cycle forwards from Y or
       fails to forward.
   * - spec_release_read
     - Thread 0: ``sd X`` (miss), then ``sd Y`` and ``sd Z`` sent
       speculatively. Thread 1 loads Z and then Y, and its load of Y reads in
       Y's release cycle.
     - The load of Y sees Y's write. The memory-order checker finds no
       violation, so thread 1 never sees the new Z with the old Y.
   * - sb_spec_hold
     - Thread 0: ``sd D=1`` (miss, its done held back), then ``sd F=1``, sent
       speculatively, which misses and then performs when its line arrives.
       Thread 1 then loads F.
     - The load kills F=1 in its cache cycle and returns F=0. No store of
       thread 0 is sent speculatively, and F=1 is not sent again, until D=1 has
       performed. F=1 is then sent as an ordinary store. Thread 0's kill
       counter reads 1.
   * - sb_spec_fill_and_perform
     - Thread 0: ``sd D=1`` (miss), then ``sd F=1`` sent speculatively, which
       misses. Thread 1: ``ld B; ld F``, where ``ld F`` misses on F and
       ``ld B`` waits. D=1 performs, then F's line arrives, answering ``ld F`` with
       F=0 and performing F=1 speculatively. F=1 is released, ``sd B=1``
       performs and ``ld B`` returns 1.
     - ``ld F`` is marked by the compare at F=1's speculative perform (there is
       none at the release), is flushed at the head and returns F=1. Thread 1
       never commits B=1 with F=0.
   * - sb_spec_release_after_done
     - Thread 0: ``sd D=1`` (miss), then ``sd F=1`` and ``sd B=1``, both sent
       speculatively and missing. D=1's done comes, ``sd D=2`` enters and
       performs speculatively, and thread 1's load of D kills it. F's line
       arrives and F=1 performs, and thread 1 loads F in the next cycle. The
       same follows for B.
     - F=1 and B=1 are each released in the cycle after their perform, and
       thread 1's load in that cycle returns 1. No kill names F=1 or B=1. The
       hold set by the kill of D=2 is on F=1 and ends at its release, and
       thread 0's kill counter reads 1.

Coverage
--------

``make coverage`` builds the top-level testbench and every unit testbench with
Verilator line and user coverage (``--coverage-line --coverage-user``) and the
cover points below. It runs the test list through ``dv/tests/run_tests.sh``
with the known-issues list, so the top-level verdicts are exactly those of
``make test``. It then runs the unit testbenches as ``make unit`` does (seeds
1 to 3, full and proof size, and the LSQ configurations read from the LSQ
makefile). Every run writes its own data file, and ``verilator_coverage``
merges them.

The figures count ``rtl/`` files only. A line is one source line inside a
procedural block, and it is hit when any instance ran the block that holds
it. A branch is one arm of an ``if``, ``else`` or ``case`` as Verilator marks
it. The target fails if either figure is under 90%, if a cover point has no
data or no hit, if a test other than a known issue fails, or if a unit run
fails. It prints a table per unit, and writes the missed lines and branches to
``build/coverage/missed.txt`` and annotated sources to
``build/coverage/annotated``.

The initial block of ``nh_tb_top`` holds every test body, and Verilator turns
it into one C++ function of about 85,000 lines. At ``-O1`` a compile of that
file alone had not finished after 5.5 minutes of CPU time, and the group of
files that holds it in the test build took 17 minutes. At ``-O0`` the file
took 48 seconds. The coverage build therefore takes that file out of
Verilator's grouped sources and compiles it alone at ``-O0``, while the model
stays at ``-O1``.

Verilator puts no coverage point on a continuous assignment or on a function
of ``nh_pkg``, so those lines are not in the figures, and ``nh_smt.sv`` (only
instances and assignments) has none. Verilator also counts the two arms of a
``?:`` as a branch. Every exclusion is a line of
``dv/coverage/exclusions.txt`` with its reason. A rule names a file glob, a
pattern for its first line and one for its last line (or ``-`` for a single
line), and every point on a matching line is dropped. A one-line rule
therefore drops both arms of the branch on that line and nothing else. A rule
that matches no line fails the target.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Excluded
     - Reason
   * - Code between ```ifndef SYNTHESIS`` and ```endif``
     - Concurrent assertions and their tracking logic, not in the netlist
   * - ``default_regs`` in ``nh_reconfig``
     - A constant function, evaluated only at elaboration
   * - The ``default`` arms of the two state registers of ``nh_reconfig``
     - Recovery for an encoding the registers never hold
   * - One-line ``if (...) return`` statements
     - Verilator 5.052 never counts the taken arm of an ``if`` that returns
       from a function, which we confirmed on a small case
   * - Five branch lines in ``nh_lq``, ``nh_reconfig``, ``nh_rename_map``,
       ``nh_rob_ptr`` and ``nh_sched``
     - Unreachable by design, as argued under the next table
   * - The six ``case`` arms of ``part_row`` and ``last_row`` in
       ``nh_rob_ptr``, each a one-line ``return``
     - Verilator 5.052 never counts a ``case`` arm that returns from a
       function, as the one-line ``if`` returns above
   * - The two shift clamps ``(shift > MaxShift) ? MaxShift : shift`` in
       ``row_in_mode`` and ``last_in_mode`` of ``nh_rob_ptr``
     - Unreachable by design, as argued after the next table

``make coverage`` on the RTL before the LQ head-load priority (since taken
out again) and the scheduler room rework passed with every test and unit run, and gave the
figures below. They were taken before the last five rules were added. The run
excluded 345 points (319 assertion-only, 8 constant-function, 2 recovery-arm
and 16 one-line-return points).

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Unit
     - Lines
     - Branches
   * - nh_rename
     - 242 of 242 (100%)
     - 95 of 96 (99.0%)
   * - nh_freelist
     - 218 of 218 (100%)
     - 72 of 72 (100%)
   * - nh_rob
     - 439 of 439 (100%)
     - 123 of 124 (99.2%)
   * - nh_recover
     - 85 of 85 (100%)
     - 29 of 30 (96.7%)
   * - nh_sched
     - 483 of 483 (100%)
     - 177 of 178 (99.4%)
   * - nh_replay
     - 35 of 35 (100%)
     - 14 of 14 (100%)
   * - nh_lq
     - 268 of 268 (100%)
     - 117 of 118 (99.2%)
   * - nh_sq
     - 70 of 70 (100%)
     - 20 of 20 (100%)
   * - nh_sb
     - 155 of 155 (100%)
     - 58 of 58 (100%)
   * - nh_reconfig
     - 97 of 97 (100%)
     - 41 of 42 (97.6%)
   * - nh_regs
     - 45 of 45 (100%)
     - 58 of 58 (100%)
   * - nh_smt and nh_ram_1r1w
     - 14 of 14 (100%)
     - 6 of 6 (100%)
   * - Total
     - 2151 of 2151 (100%)
     - 810 of 816 (99.3%)

Line coverage says little here, because Verilator counts whole blocks and
every ``always_comb`` block runs in every cycle. The branches tell more. The
six arms that were never taken are these (line numbers as measured):

.. list-table::
   :header-rows: 1
   :widths: 30 35 35

   * - Branch
     - Taken when
     - Verdict
   * - ``nh_lq.sv:656``, the taken arm of ``if (resend_bounce[p])``
     - an address result arrives on a load pipe in the cycle that a re-send
       enters cycle 2 of the same pipe
     - Unreachable, excluded
   * - ``nh_reconfig.sv:78``, the first arm of
       ``high < cap_t'(MinCap) ? high : cap_t'(MinCap)``
     - a cap pool is smaller than the minimum cap of 4
     - Unreachable, excluded
   * - ``nh_recover.sv:142``, the second arm of ``br_known[p] ? ... : '0``
     - a branch port carries a thread number at or above the configured
       thread count
     - Reachable at proof size only, now taken in ``tb_rob``
   * - ``nh_rename_map.sv:136``, the implicit ``else`` of
       ``else if (commit_i[s].dst_areg.idx != '0)``
     - a commit carries a valid integer destination of ``x0``
     - Unreachable, excluded
   * - ``nh_rob_ptr.sv:126``, the taken arm of
       ``if (32'(mode_shift_next) > MaxShift)``
     - the live mode has more threads than the ROB was built for
     - Unreachable, excluded
   * - ``nh_sched.sv:517``, the taken arm of
       ``if (|(ld_wakeup_i.shadow & shadow_poison_i))``
     - the LQ's non-speculative load wakeup carries a shadow bit that is
       poisoned in the same cycle
     - Unreachable, excluded

Each of the five exclusions rests on one of these arguments:

* A re-send that the LQ picks in cycle S reserves its pipe, and the scheduler
  selects no load on that pipe in S. A load's address result comes one cycle
  after its issue, which is two cycles after its select, so nothing can arrive
  in S+2 when the re-send reaches cycle 2.
* Every pool that ``pick_cap`` clamps holds at least 4 entries. At full size
  the smallest is the SQ partition in SMT4 (12 entries). At proof size SMT4 is
  refused, and the smallest are the ROB, LQ and SQ partitions in SMT2 (4
  entries each).
* Rename gives no register to an ``x0`` destination (its integer lanes leave
  ``x0`` out, and ``a_x0_no_dst`` checks it), and the ROB returns the valid
  bit of the destination as rename dispatched it.
* A write of SMT4 to NH_SMT_MODE is refused unless four threads are built, and
  the full size has four, so the mode shift never exceeds what the ROB was
  built for.
* ``nh_lq`` is the only driver of the load wakeup, and it drives the shadow
  bits to zero, because the wakeup it sends (after a fill, or one held back
  from pipe cycle 4) is never speculative.

The row functions of ``nh_rob_ptr`` gave eight more misses, six lines and two
branches. The lines are the ``case`` arms of ``part_row`` and ``last_row``
(one arm per mode shift), which run at reset and at every mode change. A
small case, a function with the same three ``return`` arms called with every
shift in turn, got a count of zero on all three arms from Verilator 5.052
while the function line itself counted every call, so the count is missing,
not the run. The two branches are the taken arms of the clamp in
``row_in_mode`` and ``last_in_mode``. Every caller passes a constant shift
from one of those arms. The shift-2 arm is chosen only by a mode shift of 2,
and ``mode_shift_next`` is already clamped to ``MaxShift``. At full size
``MaxShift`` is 2, so no shift passes it, and at proof size (``MaxShift`` 1)
the shift-2 arm is never chosen. Both rules are one-line rules, so they also
drop the line points of those lines and the untaken-clamp arms, which were
hit.

We did not run ``make coverage`` again for these two rules. Instead we built
the full-size coverage binary of ``tb_rob``, ran it on seed 1, and ran
``dv/coverage/report.py`` on its data with ``nh_rob_ptr.sv`` as the only
file, once with and once without the two rules. Without them it listed the
six lines and the two clamp arms among its misses, and with them those misses
were gone and the rules dropped 6 points each. That single run also left the
two ``offset >= rows_per_part`` arms untaken, which the last whole run took.

The ``nh_recover`` arm guards the head lookup of a branch port. At full size
the thread field has two bits and four threads are built, so the arm cannot be
taken. At proof size it is taken by an idle result whose thread field names
thread 2 or 3, because an idle port still drives that field. ``tb_rob`` now
gives every idle result a thread number that counts up with the cycle, and the
proof-size coverage build of ``tb_rob`` took the arm on seeds 1 to 3 (60,089
times on seed 1) with every run passing. No top-level test is owed for it,
because the top level is built at full size.

With the five new rules, ``dv/coverage/report.py`` over the merged data of
that run together with those three ``tb_rob`` runs gives 2150 of 2150 lines
and 806 of 806 branches, and passes. The rules drop 11 more points, including
the line point of ``nh_reconfig.sv:78``, which was hit. The last full
``make coverage``, inside ``.ci/run`` on a clean clone of the final RTL with
the nh_rob_ptr rules added, gives 2477 of 2477 lines, 900 of 900 branches and
83 of 83 cover points.

The test ``cap_sq_sched`` writes NH_CAP_SQ(0) and NH_CAP_SCHED(0) in SMT1 with
a value inside the pool, 1 or 2, 200 and 0, reads each back, and fills the SQ
or the scheduler behind a 300-cycle divide. Thread 0 held exactly 20, 4, 48
and 48 stores, and 12, 4, 64 and 64 waiting uops.

Cover points
~~~~~~~~~~~~

The cover points of the test plan are cover properties in
``dv/coverage/nh_cover_points.sv``, bound into the RTL units for the coverage
builds only. They count in the top-level and the unit runs alike. Verilator
gives no cover result at run time, so the hit counts are read from the merged
data, and a point with no data or no hit fails the target.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Cover points
     - Hit when
   * - ``c_smt1``, ``c_smt2``, ``c_smt4``
     - the live mode is SMT1, SMT2 or SMT4 and no change is in progress
   * - ``c_smt1_to_smt2`` and the other five
     - the live mode changes from one mode to another, for each of the six
       pairs
   * - ``c_enter_strict``, ``c_enter_region``, ``c_enter_region_retain``
     - a store enters the SB while its thread's drain policy is STRICT,
       REGION or REGION_RETAIN
   * - ``c_policy_change_outside_region``
     - a thread's pending drain policy differs from its current one outside a
       region, so it is taken at once
   * - ``c_policy_change_held_in_region``
     - a pending policy is held back because the thread is inside a region
   * - ``c_policy_change_at_region_end``
     - a pending policy is taken in the cycle its thread's region ends
   * - ``c_sb_full``
     - every SB slot is valid
   * - ``c_retain_eviction``
     - an entering store takes the slot of a retained entry
   * - ``c_store_hit``, ``c_store_miss``, ``c_store_retry``
     - the SB sends a store and the cache answers hit, miss or retry
   * - ``c_store_done``, ``c_store_done_held``
     - a missed store reports done, and a done report waits behind a hit
   * - ``c_mispredict_t0`` to ``c_reconfig_t3``
     - a flush of each reason (mispredict, exception, order, snoop,
       reconfiguration) goes out for each of the four threads
   * - ``c_two_flushes``
     - both flush outputs are valid in one cycle
   * - ``c_load_hit``, ``c_load_miss``, ``c_load_retry``
     - a load in pipe cycle 4 takes cache data, misses or is retried
   * - ``c_load_forward``, ``c_load_forward_fail``
     - a load in pipe cycle 4 forwards, or fails to forward
   * - ``c_load_wait_store``
     - a load that failed to forward waits for a store of its thread to
       perform
   * - ``c_load_held``
     - a load in pipe cycle 4 sent no cache request, because a stale miss
       held its LQ index
   * - ``c_load_fault``
     - a faulting load reaches pipe cycle 4
   * - ``c_load_fill``
     - miss data is written for a live load
   * - ``c_load_stale_drop``
     - miss data for a stale LQ index is dropped
   * - ``c_replay_issued``
     - a poison sends an issued scheduler entry back to waiting
   * - ``c_replay_chain``
     - one load's poison resets two or more registers in the ready table, the
       load's own result and a dependent's
   * - ``c_issue_int0`` to ``c_issue_store``, ``c_all_ports_busy``
     - each issue port issues, and all seven issue in one cycle
   * - ``c_error_unmapped_read``, ``c_error_unmapped_write``
     - an access to an unmapped address is refused
   * - ``c_error_read_only_write``
     - a write to NH_STATUS or a counter is refused
   * - ``c_error_mode_value``, ``c_error_drain_value``
     - a reserved SMT mode or drain policy value is refused
   * - ``c_error_commit_busy``
     - a write to NH_COMMIT while a change is in progress is refused
   * - ``c_mdp_group_wait``, ``c_mdp_lfst_wait``
     - a uop takes its wait from an older store of its group, or from the
       LFST
   * - ``c_mdp_group_two_stores``, ``c_mdp_load_before_store``
     - a uop has two older stores of its set in its group, or a load comes
       ahead of a store of its set in the group
   * - ``c_mdp_wait_smt1``, ``c_mdp_wait_smt2``, ``c_mdp_wait_smt4``
     - a wait is predicted in each mode
   * - ``c_mdp_issue_clear``, ``c_mdp_issue_under_write``
     - a store issue clears the LFST entry that names it, or meets an R2
       write of that entry, which wins
   * - ``c_mdp_flush_clear``, ``c_mdp_disable_clear``
     - a thread flush clears a valid LFST entry, or a disabled thread's SSIT
       bank holds valid entries
   * - ``c_mdp_interval_clear``, ``c_mdp_mode_change``
     - the clear interval expires, or the mode changes, while the SSIT holds
       valid entries
   * - ``c_mdp_reset_clear``, ``c_mdp_lfst_reset_clear``
     - a reset comes in the cycle after the SSIT, or the LFST, held valid
       entries
   * - ``c_mdp_restore``, ``c_mdp_restore_refused``
     - a branch flush that kills an entry's youngest store restores the
       displaced store, or finds it not older than the restored tail
   * - ``c_mdp_restore_issue``, ``c_mdp_displaced_issue``
     - the store port issues the displaced store in the cycle of the flush
       that would restore it, or issues the entry's youngest store in the
       cycle in which R2 would copy it into the displaced field
   * - ``c_mdp_displaced_group``, ``c_mdp_displaced_entry``,
       ``c_mdp_displaced_clear``
     - R2 writes a displaced store from the group's lanes before its branch,
       or from the entry's youngest store, and an issue clears a displaced
       field alone
   * - ``c_mdp_read_under_write``
     - an R1 read of an entry that training writes in the same cycle
   * - ``c_mdp_train_new``
     - a training with both entries invalid makes a new set
   * - ``c_mdp_train_join_load``, ``c_mdp_train_join_store``
     - only the load's entry is valid, or only the store's
   * - ``c_mdp_train_merge_load``, ``c_mdp_train_merge_store``
     - both entries are valid and the load's id is the smaller, or the
       store's
   * - ``c_mdp_train_one_entry``, ``c_mdp_train_over_interval``
     - a training whose two PCs fold to one entry, and a training write in
       an interval clear cycle
   * - ``c_mdp_train_read_after_write``, ``c_mdp_train_read_in_clear``
     - T0 reads an entry that the training before writes in the same cycle,
       or T0 or T1 reads in an interval clear cycle
   * - ``c_mdp_train_drop``
     - a training request is dropped
   * - ``c_move_chain_cut``
     - a taken group holds a marked move that reads the destination of an
       older marked move of the group while NH_MOVE_CTRL, followed from the
       APB port, enables the thread and the class. The tests check that rename
       executes such a move
   * - ``c_move_from_zero``
     - an eliminated move commits with register 0 as its destination
   * - ``c_refcount_two_releases``, ``c_refcount_four_moves``
     - two lanes release one register, or all four lanes add to one register,
       in one cycle
   * - ``c_refcount_at_bound``, ``c_refcount_move_at_bound``
     - a stored count is at its bound (30 for integer, 31 for FP), or a move
       adds to a register at its bound
   * - ``c_refcount_free_after_shared``
     - a register is pushed after a release that found its count above zero
   * - ``c_refcount_walk_keeps_count``, ``c_refcount_walk_clears_count``
     - the walk starts while a kept register has a count, or while a
       register that is not kept has one

``make coverage`` in ``make ci`` on a clone of this release's RTL (the CI
script's steps without its package installs) hit all 117 cover points,
``c_move_chain_cut``, ``c_move_from_zero``, ``c_move_int_only``,
``c_move_fp_only`` and ``c_move_class_refused`` among them, with 2763 of
2763 lines and 1002 of 1002 branches after the exclusions.
An earlier run of the move-elimination RTL missed one branch, the
disabled arm of the one-hot helper in nh_lq_resend, whose callers all enable
it, and that enable was removed.
``c_mdp_stale_rejected`` was dropped earlier, because with the LFST clear a
valid LFST entry is never rejected by the age check, which
``a_lfst_entry_older`` of nh_mdp asserts. The report counts nh_refcount's
lines under "other". For moves, two releases of one
register in a group, a count at its bound and a rebuild with counts are the
``c_refcount`` points above.

Snoop flushes came on all four threads in the top-level tests (25 on thread 2
and 34 on thread 3, the most on threads 0 and 1 from ``snoop_windows``), and
also in the ROB unit testbench. Two points are hit only by the unit
testbenches: the held and the deferred drain-policy changes.

To check that the target fails on a real miss, we set every count of
``c_snoop_t2`` in the merged data to 0 and ran the report on it. It printed
``COVER MISS nh_cover_recover.c_snoop_t2`` and failed, and with
``COV_TARGET=99.9`` the unchanged data failed on the line figure.

Run time
~~~~~~~~

Coverage shares nothing with ``make test`` today, so its top-level build is a
second full build of the testbench. The times below are CPU time (user plus
system), measured with ``/usr/bin/time`` on this machine while other jobs kept
it loaded about fourfold, so the wall times are far longer than on an idle
machine.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Step
     - CPU
     - Wall
     - Jobs
   * - ``make sim-build`` (test build, all at ``-O1``)
     - 1269 s
     - 88 min
     - 2
   * - Coverage top-level build (test bodies at ``-O0``)
     - 690 s
     - 32 min
     - 2
   * - Coverage unit builds (10 testbenches)
     - about 1060 s
     - about 52 min
     - 2
   * - ``make coverage`` with the builds done (62 tests, 97 unit runs,
       merge and report)
     - 246 s
     - 4.0 min
     - 2
   * - Test list on the ``make sim-build`` binary (61 tests, without
       ``cap_sq_sched``)
     - 116 s
     - 3.4 min
     - 2

A test takes about 1.5 times the CPU time on the coverage build that it takes
on the test build (1.57 s against 1.12 s for ``random_smt4``), so the builds
are nearly all of the cost. Since ``make coverage`` gives the verdicts of
``make test`` and ``make unit`` from its own builds, CI can run it in their
place and build the testbenches once. Note that ``rv64-run`` in
``make refcheck`` runs on the test build, so the top-level build is saved only
if it runs on the coverage build as well.

The ``make sim-build`` row was measured while the test build still compiled
the test bodies at ``-O1``. It now splits them out at ``-O0`` as the coverage
build does, and we have not timed it since.

Mutants
-------

We plant one-line faults in copies of the RTL and check that the unit
testbenches notice them. The faults are kept in ``dv/mutants/table``, one row
each with the file, line, old and new text, operator and catching testbench,
under a header that says they are deliberate test bugs. The table was
committed before its first run, and later draws only add rows. A row leaves
the table only when its mutant no longer builds or its line is gone, and this
is done by hand.

``dv/mutants/draw.py`` makes the draw. It collects the logic lines of every
``rtl/`` file other than ``nh_pkg.sv`` and ``nh_smt_proof.sv``, and skips
comments, blank lines, declarations, instance connections and everything
between ```ifndef SYNTHESIS`` and ```endif``. A line is control logic when it
holds a condition (``if``, ``case``, ``?``), sits in a reset branch or drives
a valid, ready, state, stall, grant or similar signal, and data otherwise. Half
of the lines are drawn with ``shuf`` from the control lines and half from the
data lines, with at most an even share per catching testbench, and ``shuf``
then picks the operator among those that apply to the line. No line of
``nh_smt.sv`` qualifies, because it holds only instances and plain
assignments. With ``--test``, the draw keeps to the lines that one testbench
catches, and with ``--since REV`` to the lines added or changed since a
revision, as ``git diff -U0`` reports them. ``nh_refcount`` is caught by
``tb_rename``, which builds it inside the free list.

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Operator
     - Fault
   * - ``eq_ne``
     - the first ``==`` becomes ``!=``, or ``!=`` becomes ``==``
   * - ``and_or``
     - the first ``&&`` becomes ``||``, or ``||`` becomes ``&&``
   * - ``drop_not``
     - the first logical ``!`` is removed
   * - ``lt_le``
     - the first ``<`` or ``>`` comparison gains ``=``, or ``>=`` loses it
   * - ``const_off_by_one``
     - a decimal constant in a comparison grows by one
   * - ``invert_cond``
     - an ``if`` condition is negated
   * - ``plus_minus``
     - the first binary ``+`` becomes ``-``, or ``-`` becomes ``+``
   * - ``const_flip``
     - a ``1'b0`` becomes ``1'b1``, or the reverse
   * - ``reset_value``
     - a literal reset value is inverted

``make mutants`` runs ``dv/mutants/run.py`` on the table, two mutants at a time
(``MUT_JOBS``), and ``make mutants MUTANT=m07`` runs one. Other work keeps
changing the RTL, so line numbers move. Before anything is built, the runner
places every row: at its table line when that line still holds the old text,
or else at the one line of the same file that matches the old text exactly,
and it prints the new line number. A row whose old text is gone, or matches
more than one line, stops the run before any build, and the table is then
fixed by hand. The old and new text of a row are never edited.

The runner then builds each catching testbench unmutated and requires every
run to pass. For each row it copies ``rtl/`` into ``build/mutants/<id>``,
applies the new text, verilates the unit testbench against the copy at full
size, and runs it on seeds 1 to 3 with the arguments of its ``make unit``
target (for nh_lsq_tb, every full-size configuration and mode). The verdicts
are:

* killed, when a run fails, including an RTL assertion or the testbench's own
  cycle watchdog;
* survived, when every run passes;
* build error, which is reported so the table can be fixed by hand, and fails
  the target;
* time-out, when a run passes the wall-clock limit of 600 seconds, which is no
  kill and fails the target.

The builds reuse the unmutated object files, so only the C++ files that the
mutant changes are compiled again, at ``-O1`` (``-O0`` for the rename
testbench, whose long test task takes gcc many minutes to optimize). A row may
also name a top-level test as ``top:<test>:<seed>``, which builds the
top-level testbench the same way.

A survivor needs a stronger test or a proof of equivalence. At most two may be
waived in ``dv/mutants/waivers``, each with its reason, and a row proved
equivalent is listed there as ``equivalent``. ``dv/mutants/equiv.sh <id>``
runs eqy on the mutated module against the original at full size, places the
row the same way as the runner, and passes only when eqy reports the designs
equivalent within ``EQUIV_LIMIT`` seconds (1800 by default). A proof that is
cut off or undecided is a failure. ``EQUIV_JOBS`` sets the number of eqy jobs
(2) and ``EQUIV_DEPTH`` the SAT depth (5).

Results
~~~~~~~

The table was drawn with 30 rows, 15 control and 15 data, from 1002 candidate
lines. Two killed rows (m06 in ``nh_sched_half`` and m22 in ``nh_rename``) left
the table when the scheduler and rename timing rework removed their lines, and
a second draw of two rows from 1019 candidate lines added m31 (control) and m32
(data), so the table held 30 rows again. m01 (control, in ``nh_lq``) then left
when the LQ's flush-kill rework removed its line, and a third draw of two rows
from 1043 candidate lines added m33 (control) and m34 (data), both killed by
``tb_rob`` on their first run. m21 (data, in ``nh_rename``) left when the
thread select moved into ``nh_rename_group``. m14 (control, in ``nh_sb``)
left when the store request became registered and its line was removed. A draw
restricted to ``nh_sb`` gave one control and one data row from its 105
candidate lines, and the control row was kept as m36, so that the table holds
15 control rows. m36 was killed by ``tb_sb`` on its first run. m35 (data, in
``nh_sched_room``) left when the room rework removed its line. A one-row draw
from the 25 candidate lines of ``nh_sched_room`` gave a data row that
``tb_sched`` killed, but its line went in turn when the thread's room came to
count both halves in one tree, so it never entered the merged table. A second
one-row draw from that file added m37 (data), also killed by ``tb_sched`` on
its first run. Its line went as well when the room came to keep its entry
counts in registers, and a third one-row draw from the 41 candidate lines of
the new ``nh_sched_room`` replaced it with the present m37 (data, the count of
entering uops added with the wrong sign), killed by the chain test of
``tb_sched`` on its first run. nh_mdp and nh_mdp_train are caught by
``tb_mdp``, and their share was drawn after their RTL was final with
``draw.py --test tb_mdp --count 4 --seed mdp``, which gave m38 and m39
(control) and m40 and m41 (data) from 115 candidate lines. Four rows match
the even share of a 30-row draw over the eight testbenches. The table then
held 33 rows, 17 control and 16 data.

The move-elimination lines get a share of the table in proportion to their
number. Of the 1364 logic lines that the draw accepts, 60 were added or
changed for move elimination since revision a0ab58c, and 60 / 1364 × 33 rows
rounds up to 2, so the minimum of 3 rows applies.
``draw.py --since a0ab58c --count 3 --seed move`` gave m42 (control, in
``nh_sched``), m43 (data, in ``nh_rename_group``) and m44 (data, in
``nh_regs``). Row m10 (control, in the rebuild mark) then left the table,
because the mark was rewritten to count distinct registers and its line is
gone. The table holds 35 rows, 17 control and 18 data.

m37 left when the room came to work out its held counts and bounds for every
count of writes, and its line is gone. ``draw.py --since 0a1890a --count 1
--seed 45`` drew its replacement from the 23 candidate lines changed since
then (the scheduler's live copy and the room), and gave m45 (data, the
thread's clear count with the held entries added instead of taken off).
The runner that ``make mutants MUTANT=<ids>`` calls, run on m45, m08 and m42
with the moved lines of the last two, killed all three on seed 1, m45 in the
room test of ``tb_sched``. The table
still holds 35 rows, 17 control and 18 data.

The LFST's displaced store moved the LFST into nh_mdp_lfst, and m39 (control)
left the table because its line went with it. Of the 1396 logic lines that
the draw accepts, 39 were added or changed in nh_mdp and nh_mdp_lfst since
revision 23412aa, and 39 / 1396 × 35 rows rounds up to 1, so the minimum of 3
rows applies, and one more row replaces m39. ``draw.py --since 23412aa
--count 4 --seed displaced`` gave m46 (control, the branch flush taken from a
thread flush), m47 (control, the displaced field kept over its store's
issue), m48 (data, every lane of a group with a checkpoint taken as before
the branch) and m49 (data, the restore and the R2 write merged into the
youngest position). ``python3 dv/mutants/run.py`` on m38, m40, m41 and the
four new rows killed all seven on seed 1, each by the model's check of an
LFST field. The table holds 38 rows, 18 control and 20 data.

The last full run of ``make mutants``, inside ``.ci/run`` on a clean clone of
this release's RTL and table, killed 34 of the 35 rows, and the one survivor
(m15) is waived. It took 16.3 minutes of CPU time and 9.3 minutes of
wall-clock time beside the other CI targets on an 8-core machine. No row has been drawn yet
from nh_refcount or from the new lines of nh_mdp. Before that the four nh_mdp rows had been run on their own
with ``make mutants MUTANT=m38,m39,m40,m41``, which also killed all four on
seed 1.

The three move-elimination rows were run one at a time with
``make mutants MUTANT=<id>``, and each was killed on its first run.
``tb_sched`` killed m42 in its chain test on seed 1, because a reader of a
register written by an older uop of its group was marked ready. ``tb_rename``
killed m43 on seed 1. It eliminates FP moves under the wrong class setting, so
the pop and scheduler bits no longer matched the model. m44 counts a thread's
moves on the other threads' commit slots. The earlier ``tb_reconfig`` passed
with it, because that testbench tied the register block's commit slots to
zero. The counter phase now drives them with random slots of
every thread, some of them moves, and compares each thread's NH_CNT_MOVE_ELIM
with a sum kept in the testbench. The mutant then trips the register block's
assertion that moves are among the counted commits. With that assertion
compiled out, the counter comparison fails on its own.

.. list-table::
   :header-rows: 1
   :widths: 20 20 15 15

   * - Testbench
     - Rows
     - Killed
     - Survived
   * - tb_rename
     - 4
     - 4
     - 0
   * - tb_rob
     - 6
     - 5
     - 1 (m15, waived)
   * - tb_sched
     - 6
     - 6
     - 0
   * - nh_lsq_tb
     - 6
     - 6
     - 0
   * - tb_sb
     - 5
     - 5
     - 0
   * - tb_reconfig
     - 5
     - 5
     - 0
   * - tb_mdp
     - 4
     - 4
     - 0

Five rows had survived earlier runs, and a sixth (m32) survived its first run
after the second draw. Four of them are now killed by checks added to the unit
testbenches for the purpose, each failing with the message shown on the
mutant, m15 is waived in ``dv/mutants/waivers``, and m21 left the table with
its line. m19 left the table because the reference counts changed its line,
the start of the rebuild walk in nh_freelist.

.. list-table::
   :header-rows: 1
   :widths: 10 30 60

   * - Mutant
     - Fault
     - Outcome
   * - m14
     - ``nh_sb`` moves its round-robin pointer only when nothing is sent
     - Killed by tb_sb. A thread with a store that the send rules allow may
       be passed over by at most one send of each other thread, and the
       mutant fails with "thread 0 passed over by 4 sends with store 41
       ready". It left the table when the store request became registered.
   * - m15
     - ``nh_rob_entry`` resets every mispredict flag to 1
     - Waived. The flag is read only together with the done flag, and
       allocation clears both, so the reset value never reaches an output.
   * - m20
     - ``nh_lq_pipe`` counts a store performed by any thread as its own
     - Killed by nh_lsq_tb. A load that failed to forward may be searched
       again only after a store of its own thread has performed, and the
       mutant fails with "LQ entry 24 searched again with no thread 0 perform
       since its failed forward in cycle 86".
   * - m21
     - ``nh_rename`` compares rotated thread numbers with ``<=`` instead of
       ``<``
     - Left the table when the thread select moved into ``nh_rename_group``
       and its line was removed. It had been waived as equivalent but
       unproved (eqy decided 3325 of 4219 partitions).
   * - m29
     - ``nh_sb`` treats no drain policy as a region policy
     - Killed by tb_sb. The store port may idle only while a done report is
       held, and with every store entered as sync the mutant fails with
       "store port idle with store 309 of thread 1 ready, a region store
       behind unperformed older store 306".
   * - m32
     - ``nh_lq`` sets the redo bit of an entry when it is freed
     - Killed by nh_lsq_tb. An entry that holds no load must carry no redo
       mark, and the mutant fails with "redo set on LQ entry 0, free since
       cycle 12".

Gate-level simulation
---------------------

The targets of ``dv/netlist/netlist.mk`` simulate the netlist that ``make
synth`` writes, as the gate-level notes in that folder describe.
``make netlist-reset`` starts the netlist from X in Icarus with the PDK's cell
models, holds reset for eight cycles, and checks in every cycle that each
valid, take and grant output, ``pready_o``, ``pslverr_o`` and ``prdata_o`` is
known and idle. ``make netlist-test`` runs one top-level test on the whole
netlist in Verilator, with every unit built on its own behind a library
wrapper, and ``make netlist-unit-test UNIT=<unit>`` runs one with a single
unit's netlist among the RTL of the others. The reference model checks every
commit in both. ``make netlist-regress`` runs the tests of
``dv/netlist/tests.txt`` on the whole netlist one at a time and then
``make netlist-reset``, and writes each verdict with its time and peak memory
to ``build/netlist/summary.txt``.

This release's runs and their verdicts are in the Sign-off document,
Gate-level runs. In its ``make netlist-regress`` the build
steps took at most 135 s and 5.3 GB to flatten a unit (nh_sched), at most
498 s and 6.5 GB to build a unit's library (nh_sq), and 379 s and 7.1 GB for
the testbench.

Every unit is behind a library wrapper by default. The exec model of the
testbench holds its atomic write report from the falling edge, because a
report driven straight from the slot grant raced the rising edge that
retires the granted entry and clears the reservation, and whether a wrapped
unit saw it then depended on the order in which the simulator ran the
processes.

No timing is simulated, and the netlist carries no assertions.

What is not covered
-------------------

The directed cases of the design review are approximated by random runs with
knobs where the table above says so. The waiver of m15 rests on reasoning,
not on a proof.

The testbench does not work out from the ports whether a thread has ready
work, so the commit-gap target is checked only where the watched threads are
given work that never misses (``commit_gap`` and the cap change of
``reconfig_smt4_to_smt2``). The SB-full stall count from the ports follows
straight-line code without retained entries, which is what the store kernel
is, and stops with an error on a branch flush. Slot-grant denials come from the
block and are only counted, since the testbench cannot deny a grant.

A thread commits at most one store per cycle, so in ``store_stream`` no more
than one store is due at a time, and the stream is checked against the commit
rate rather than with a backlog in the SB. For the same reason the check for due cycles
without a request cannot see an SB cap that is too small. The cap holds back
the commit, and every store that commits is still requested in the cycle after
its report. At a cap of 3 that check passes, so the SMT4 one-thread tests
judge the cap by the run length, the request span and the SB-full stall
cycles instead. The head load wakeup of
``head_load_wait_smt1`` and ``head_load_wait_smt4`` is checked at the issue of
the dependent, because the ports do not show the completion.

No top-level test makes a speculative write yet, because the block does not
send speculative stores, so the cache model's speculative side and the
checker's speculative events are tested only by their self-tests. The other
core reads, polls and evicts only when a test asks it to. An LR of another
thread and an SC that fails read the line without a kill, because the
execution model reads memory itself and the cache sees an atomic only through
``atomic_wr_i``.

The predictor's unit testbench stands in for rename, the SQ and the LQ with
its own stimulus, and its reference model was written by the unit's designer,
not by a second engineer. The scheduler's side of the D-stage merge and its
wait bit are tested in unit-sched against a model of the wait that the
scheduler's designer wrote, with the SQ's issued bits modelled by the
testbench. The whole path, with the D-stage merge, the SQ's issued bits and
the training from nh_lq, runs only in the top-level predictor tests, which
check waits through the counters and the ports and do not model which uop
waits on which store.

Open points
-----------

The points below are open in this release. Each has one line in the Known
issues table of the README.

The waiver of m15 has no proof behind it, because eqy pairs the
mispredict flag registers one to one and finds that their reset values
differ. The depth-16 run of ``reg_state`` reaches the first push stage only
in its last steps, and the SVA simulation of the harness checks the rest.

Move elimination runs in the test list, the ``_move`` variants,
``move_storm``, ``make rv64-run-move``, the unit testbenches and ``make
formal``. The class tests run in SMT1, SMT2 and SMT4, the random variants run
the ROB mirror, the mode-change variants carry FP copies, and the leak probe
runs for integer registers in every mode. A missing resolve is caught by the
``move`` unit runs but not by ``move_chain`` or ``move_room_smt4``,
``move_scene`` has no flushes, and a counter read bounds the count only within
the span of one APB access. No rebuild walk can start right after a thread's
last commit at the top level (review row ME-1). nh_rename.sv has 612
non-comment lines, about 470 without its assertions.

Every thread flush is asked for by the ROB head, which stops the thread's
commit from that cycle, and reaches ``flush_o`` three cycles later at the
earliest, so a thread's last commit is at least four cycles before its flush
(asserted in every top-level test by ``a_thread_flush_clear_of_commit``).
``cap_change_commit_flush``, the case of review row TM-6, therefore fails and
stays in the list and in ``dv/tests/known_issues.txt``. A cap change of a
thread with an empty ROB is not flushed, as the Reconfiguration section of
the specification states (review row RC-1, test ``cap_change_empty_rob``).

Each LFST entry keeps one displaced store. Two wrong-path stores of one set in
two groups, or a flush back to an earlier branch, still leave the entry empty,
which gives 28 of the 162 order flushes of ``mdp_lap_wrap`` over 24 seeds. The
predictor model at the ports watches one set per thread and does not model
dropped trainings. ``mdp_lap_wrap`` on seed 10, which is not in the test list,
failed its check that every thread's hammock was trained by an order flush
when it was run before the model at the ports was added, and was not run
again. nh_mdp has no layout of its current RTL.

Speculative sync-store reordering has its specification, its drain model
(``make model``, ``make model-nohold``), the cache model's speculative writes
with their self-test (``make cache-selftest``) and the memory-order checker's
visibility at release, but no RTL. The register header and the Registers
document already give NH_SPEC_CTRL and its counters, which the block refuses
with PSLVERR until the RTL is built, and no test in the list sends a store
speculatively.

The scheduler's own input paths now meet in ``make synth``. The cost is that a
dropped entry counts against its thread's room for one cycle, a port whose
oldest ready entry is poisoned selects nothing in that cycle, and a
serializing uop is selected one cycle later, from registered head and drained
bits.

The same run of ``make coverage`` hit all 117 cover points with 2763 of 2763
lines and 1002 of 1002 branches after the exclusions.
An earlier run of the move-elimination RTL missed one branch, the
disabled arm of the one-hot helper in nh_lq_resend, whose callers all enable
it, and that enable was removed.
``c_mdp_stale_rejected`` was dropped earlier, because with the LFST clear a
valid LFST entry is never rejected by the age check, which
``a_lfst_entry_older`` of nh_mdp asserts. The report counts nh_refcount's
lines under "other". For moves, two releases of one
register in a group, a count at its bound and a rebuild with counts are the
``c_refcount`` points above.

Snoop flushes came on all four threads in the top-level tests (25 on thread 2
and 34 on thread 3, the most on threads 0 and 1 from ``snoop_windows``), and
also in the ROB unit testbench. Two points are hit only by the unit
testbenches: the held and the deferred drain-policy changes.

To check that the target fails on a real miss, we set every count of
``c_snoop_t2`` in the merged data to 0 and ran the report on it. It printed
``COVER MISS nh_cover_recover.c_snoop_t2`` and failed, and with
``COV_TARGET=99.9`` the unchanged data failed on the line figure.

Run time
~~~~~~~~

Coverage shares nothing with ``make test`` today, so its top-level build is a
second full build of the testbench. The times below are CPU time (user plus
system), measured with ``/usr/bin/time`` on this machine while other jobs kept
it loaded about fourfold, so the wall times are far longer than on an idle
machine.

.. list-table::
   :header-rows: 1
   :widths: 52 16 16 16

   * - Step
     - CPU
     - Wall
     - Jobs
   * - ``make sim-build`` (test build, all at ``-O1``)
     - 1269 s
     - 88 min
     - 2
   * - Coverage top-level build (test bodies at ``-O0``)
     - 690 s
     - 32 min
     - 2
   * - Coverage unit builds (10 testbenches)
     - about 1060 s
     - about 52 min
     - 2
   * - ``make coverage`` with the builds done (62 tests, 97 unit runs,
       merge and report)
     - 246 s
     - 4.0 min
     - 2
   * - Test list on the ``make sim-build`` binary (61 tests, without
       ``cap_sq_sched``)
     - 116 s
     - 3.4 min
     - 2

A test takes about 1.5 times the CPU time on the coverage build that it takes
on the test build (1.57 s against 1.12 s for ``random_smt4``), so the builds
are nearly all of the cost. Since ``make coverage`` gives the verdicts of
``make test`` and ``make unit`` from its own builds, CI can run it in their
place and build the testbenches once. Note that ``rv64-run`` in
``make refcheck`` runs on the test build, so the top-level build is saved only
if it runs on the coverage build as well.

The ``make sim-build`` row was measured while the test build still compiled
the test bodies at ``-O1``. It now splits them out at ``-O0`` as the coverage
build does, and we have not timed it since.

``.ci/run`` on a clean clone of this release, with an empty HOME and held to
two cores (``taskset``, so that it ran ``make -j2 ci``), passed in 80 minutes
of wall time and 158 CPU-minutes (9059 s user and 416 s system, from
``/usr/bin/time``), inside the 120-minute limit. Layouts ran on the other
cores of the machine at the same time. The heaviest parts are the mutants and
the test list and unit runs, which run once in ``make test`` and ``make unit``
and again in the coverage build.
