Newhaven-SMT microarchitecture specification
============================================

Newhaven-SMT is the rename, schedule, replay and load-store part of a 64-bit
RISC-V out-of-order core that runs one, two or four hardware threads under total
store order (TSO). Decoded micro-ops (uops) arrive from the front end in groups
of four. We rename them onto shared physical registers, hold them in a 64-entry
scheduler, issue them on seven ports to execution units outside the block, and
commit them in order per thread from a 192-entry reorder buffer (ROB). Loads
and stores are tracked in a 64-entry load queue (LQ) and a 48-entry store queue
(SQ). Committed stores drain to the L1 data cache through a 16-entry store
buffer (SB), which lets stores inside data-race-free regions perform out of
order.

The block has one clock (``clk_i``, 360 MHz in ASAP7) and one asynchronous
active-low reset (``rst_ni``). Every mode, cap and policy is set at run time
through a 32-bit APB3 port. The front end, the execution units, the physical
register file (PRF) and the L1 data cache are outside the block. The ports and
registers are specified in *Newhaven-SMT interface*.

Units
-----

.. list-table::
   :header-rows: 1
   :widths: 14 46 40

   * - Unit
     - Holds
     - Talks to
   * - nh_rename
     - thread select, speculative and committed map tables per thread,
       intra-group bypass, 16 branch checkpoints
     - front end, nh_freelist, nh_rob, nh_sched, nh_recover
   * - nh_freelist
     - integer and FP free lists with per-thread partitions, release at commit
     - nh_rename, nh_rob, nh_reconfig
   * - nh_rob
     - 192 entries in per-thread partitions, completion, commit of up to four
       uops per cycle, precise exceptions
     - nh_rename, execution results, nh_sq, nh_sb, nh_recover
   * - nh_sched
     - two 32-entry halves with age matrices, ready table, payload, port
       binding, result-cycle booking, seven issue ports
     - nh_rename, nh_replay, execution units
   * - nh_replay
     - load shadows, speculative wakeup, confirm and poison
     - nh_sched, nh_lq
   * - nh_lq
     - 64 entries, both load pipes, cache load port, forward merge, miss
       return, stale bits, ordering checks and snoop
     - nh_sq, nh_sb, nh_replay, nh_rob, cache
   * - nh_sq
     - 48 uncommitted stores, byte-granular forwarding search, partial-overlap
       detection
     - nh_lq, nh_rob, nh_sb
   * - nh_sb
     - 16 committed stores in one shared pool, region flag, retain bits and
       drain policy per thread, cache store port, forwarding search
     - nh_sq, nh_lq, nh_rob, nh_reconfig, cache
   * - nh_recover
     - one pending-flush register per thread, two flushes per cycle, redirect
     - every unit, front end
   * - nh_reconfig
     - post-reset build, quiesce, drain, repartition and restart
     - nh_regs and every partitioned unit
   * - nh_regs
     - APB3 slave, shadow configuration, status and event counters
     - nh_reconfig
   * - nh_mdp
     - store-set predictor: SSIT and LFST in per-thread partitions, training
       requests
     - nh_rename, nh_sched, nh_lq, nh_sq
   * - nh_refcount
     - reference counts of one register class, one instance in each
       nh_freelist_class, and the free-list pushes
     - nh_freelist

The top is ``nh_smt``. Shared types, the configuration struct ``nh_cfg_t`` and
the register map live in ``nh_pkg``. The front-end payload and tag, and the cache
request and response types, are type parameters of the top.

A uop's life looks like this. The front end offers a group per thread. Rename
picks one thread, maps the group in R1 and R2, and allocates ROB, LQ, SQ and
scheduler entries. Dispatch (D) writes them. The scheduler wakes the uop when
its sources are ready and issues it on its bound port. The execution unit
reports completion on a result port (or, for loads and stores, an address
result). The ROB commits it, which releases the old mapping and, for a store,
moves the store from the SQ head into the SB. The SB later performs it in the
cache.

Threads, partitions and caps
----------------------------

SMT1 runs thread 0, SMT2 threads 0 and 1, SMT4 all four. The ROB, LQ and SQ are
split into equal per-thread partitions. Each partition is a circular buffer with
its own head and tail, so age within a thread is an index compare against the
head.
The scheduler and the SB are shared pools ordered by age matrices.

.. list-table::
   :header-rows: 1

   * - Structure
     - Total
     - SMT1
     - SMT2
     - SMT4
   * - ROB partition
     - 192
     - 192
     - 96
     - 48
   * - LQ partition
     - 64
     - 64
     - 32
     - 16
   * - SQ partition
     - 48
     - 48
     - 24
     - 12
   * - SB, default cap
     - 16 shared
     - 16
     - 8
     - 4
   * - Branch checkpoints
     - 16
     - 16
     - 8
     - 4
   * - Integer register quota
     - 287 usable
     - 287
     - 143
     - 71
   * - FP register quota
     - 223 usable
     - 223
     - 111
     - 55
   * - Scheduler, default cap
     - 64 shared
     - 64
     - 32
     - 16
   * - Scheduler entries per half per thread
     - 32
     - 32
     - 16
     - 8

A cap limits a thread's occupancy below its partition or pool. A cap of 0
selects the mode default in the table. ROB, LQ, SQ and scheduler caps are
clamped to at least 4 (one group) and at most the partition or pool. An SB cap
is clamped to 1 to 16. The per-half limit applies besides the scheduler cap, so
one thread's stores and branches, which use only half A, can never fill it.

Physical register 0 of each class holds zero, is never allocated or freed, and
is the initial mapping of every architectural register of a started thread.
Integer ``x0`` is never renamed. Each thread owns exactly its quota (registers in
its free list, in flight, committed mappings other than register 0, or awaiting
release in the two cycles after the commit that superseded them), so no thread
can starve another of registers. What is left over by the division (1
integer and 1 FP register in SMT2, 3 of each in SMT4) stays in a reserve and
counts as free.

With move elimination (see Move elimination), a register held by several
committed mappings of its thread counts once.

Rename pipeline
---------------

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - R1
     - thread select by policy, checkpoint and resource checks, intra-group
       dependences and free-list ranks, free-list read address
   * - R2
     - free-list read, map read and intra-group bypass, map write, checkpoint
       save, ROB, LQ, SQ and scheduler entries allocated
   * - D
     - ROB, scheduler, LQ and SQ written, ready bits read from the ready table
   * - S
     - wakeup and oldest-ready select per port
   * - I
     - issue on the port

The map read of a group sees the writes of the group renamed in the cycle
before. A uop written in D can be selected in the next cycle. Rename takes a
whole group from one thread per cycle or stalls it. The only partial take is the
checkpoint cut: a group is cut before its second uop that needs a checkpoint.

R1 works out everything about a group that depends only on the group itself,
for every thread that offers one, and the selected thread's results are
registered with the group. For each source and destination it names the
youngest older uop of the group that writes the same architectural register,
and for each destination its rank among the group's pops of that class. R2
then only muxes: a destination takes the free-list head entry of its rank, and
a source takes either the map entry or the destination of the named older uop.
The resource checks compare the group's counts with thresholds of the free
counts (at least one, two, three or four), so no adder sits between the front
end and the take.

A flush in the R2 cycle of its thread kills the group there. Only the valid
and per-uop valid bits of the allocation carry that kill. Its kind bits (load,
store, scheduled, half-A only) come from the R2 registers alone, and every
unit that allocates gates them with the per-uop valid. The allocation also
carries the per-uop valid bits before the flush. The scheduler's room, the ROB
room and the LQ and SQ rooms (``lq_avail``, ``sq_avail``) count the R2 group
from these unflushed bits, so the flush stays off the path back to R1. The
flushed thread takes nothing in that cycle anyway, and the next cycle's counts
are exact again.

A flush in the D cycle works the same way. Rename sends the scheduler the D
group's valid bits both before and after the flush. The scheduler binds ports,
halves, ranks and free slots from the bits before the flush and writes every
bound uop into its slot, and the flush only decides whether the new entry's
valid bit is set. Note that a flush that reaches a D group kills all of it,
because the flushed branch is older than the whole group, so a killed uop never
moves a live one. The killed uops are written as invalid entries, and the
scheduler's room counts only live writes, so they leave the flushed thread's
room in the next cycle.

Thread select is round robin over threads with a group and room
(ROUND_ROBIN), or picks the thread with the fewest uops in its ROB partition
(OCCUPANCY), with ties broken round robin. The round-robin pointer moves to the
thread after the one taken, and only in a cycle with a take. OCCUPANCY reads
each thread's ROB count from a register, to keep the ROB's answer off the
select path. The count used in cycle N is the one the ROB held at the start of
cycle N-1, plus the group allocated in R2 and the group taken in N-1. The
commits of N-1 are not taken off yet.

Rename, free lists and checkpoints
----------------------------------

Each thread has a speculative map table and a committed map table (RMT), both
in flops. The free list of each register class is one array split into a
circular list per thread. Rename pops up to four registers per class from the
head, and commit pushes the superseded mapping to the tail (never register 0).
Each thread also keeps a committed head that advances as destinations commit.
The free lists take the commit from a register, so the advance of the
committed head happens one cycle after the commit. Commit hands each
superseded mapping to the class's nh_refcount rather than straight to the
tail, and the unit pushes it two cycles after the commit (see Count and push
stages). A thread flush in the cycle of a commit sets the pop head to the
committed head before that commit, and the pending advance moves both heads
on in the next cycle, so a committed destination is never given back. A
rebuild clears no pending commit work. It starts its walk once the count and
push stages of both classes are empty, and the walk keeps the counts of the
registers that continuing maps hold (see Rebuild and quota).

With move elimination, a register is pushed only when no committed mapping of
its thread still holds it. An eliminated move pops nothing, so the pop heads,
the committed head and the heads saved in a checkpoint move only by the
registers really popped.

A uop marked needs-checkpoint (a conditional branch or an indirect jump) takes a
checkpoint in R2, at most one per cycle and within the thread's checkpoint
quota. The checkpoint holds the map table after the branch, the free-list heads
and the ROB, LQ and SQ tails. Every uop carries a 16-bit branch mask of the
checkpoints it depends on. A correctly resolved branch clears its bit
everywhere and frees the checkpoint. A mispredicted branch restores its
checkpoint, and every structure kills the entries whose mask has the bit set.

For example, ``beq; add x5; beq; sub x6`` from one thread is cut after the
``add``. The first ``beq`` takes checkpoint 3, and the ``add`` gets mask bit 3.
The second group starts with the second ``beq``.

Scheduling, wakeup and replay
-----------------------------

Every uop is bound to one port at dispatch, balanced by per-port counts. Half A
serves int0, int1, ld0 and st, and half B serves int2, fp and ld1. Branches go to
int0 or int1, multiply and divide to int2. A store issues once, when both its
base and data registers are ready, and its address result carries the data. Each
port selects the oldest ready uop bound to it through the 32x32 age matrix of
its half. Of two valid entries exactly one is the older, so the matrix keeps
one bit for each pair of entries (496 per half) and reads the other direction
as its complement. The pairs are updated from the valid bits alone: a free
entry counts every entry below it as older, and a valid entry counts every free
entry as younger. Dispatch writes a group's uops of one half in lane order into
increasing entry numbers, so a new entry comes after every valid entry and
after the earlier uops of its group. The port binding, which decides the
entries written, therefore has no path into the matrix.

The binding reads which uops of the D group enter, which of them are
half-A-only and the group's thread from the scheduler's registers of the same
group in R2, so that only the D group's port classes are on its path. Rename
moves a group from R2 to D in the next cycle lane for lane, and the scheduler
asserts that the two agree. An entry's payload is written one cycle after the
entry itself, because the write enables settle too late to steer every payload
bit, and select reads the held write until then.

Rename takes a group only when the scheduler has room for it. A thread's room
is what its cap and each half's share leave after the entries it holds in this
cycle and its groups in R2 and D. The groups are counted at their worst split:
a half-A-only uop (store, branch or fence) in half A and every other uop in both
halves. This gives three rooms:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Room
     - Value
   * - A
     - half limit less the entries in A and every scheduled uop of the R2 and D
       groups
   * - B
     - half limit less the entries in B and the uops of the R2 and D groups that
       are not half-A-only
   * - thread
     - scheduler cap less the entries in both halves and every scheduled uop of
       the R2 and D groups

A group is let in when its half-A-only uops fit in A and all its scheduled uops
fit in A and B together. A group that may hold a B-only uop is let in only when
it fits in B as a whole, and no group goes over the thread room. Because a group
is at most four uops, the scheduler answers rename with two bits per thread for
each k from 1 to 4:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Bit
     - Set when
   * - ``sched_room_a[k]``
     - k half-A-only uops fit: the A, B and thread rooms are all at least k
   * - ``sched_room[k]``
     - k scheduled uops fit: the B and thread rooms are both at least k

For example, in SMT2 (half limit 16, cap 32) a thread with 10 entries in A and 5
in B, two integer ops in D and a store and a load in R2 has an A room of 2, a B
room of 8 and a thread room of 13. Its ``sched_room_a`` bits are set for k = 1
and 2 and its ``sched_room`` bits for k = 1 to 4, so a group of a branch and
three adds fits and a group of three stores waits.

The entries a thread holds in each half, and in both together, are kept in
registers. A count goes up by the thread's live writes into the half and down by
the thread's entries whose valid bit falls at the edge, which are the entries
that leave after issue and those a flush kills. A write only ever fills a free
entry, so the two never meet on one entry. The drops settle at the end of the
select-to-wakeup loop, which leaves no time for a count before the edge. So the
drop bits are registered as they are, and in the next cycle they are counted and
taken off the counts from which the next cycle's bounds are made. A dropped
entry thus leaves its thread's room one cycle after it leaves the scheduler: the
room of a cycle counts the entries the thread held in the cycle before plus the
live writes of that cycle, so the room in the cycle after a flush still counts
the killed entries. The count that the port binding reads equals the thread's
valid entries in the cycle before. The D group is taken off the limits a cycle
ahead into registered bounds. In the cycle itself each room gives a thermometer
of free places up to eight from the registered bound alone, and the size of the
R2 group only picks one bit of it for each k. The take therefore waits neither
for an entry count nor for the R2 group's split.

The scheduler reads the mode, the active mask and the scheduler caps from its
own register copy of ``live``, so no path starts at that port. The copy is one
cycle late, and nothing sees it. These fields change only for threads that are
stopped or outside the mode and hold nothing, and nh_reconfig keeps such a
thread stopped for one cycle after a cap change and for at least five after a
mode change. So in the cycle the copy lags, those threads have no group in R2
or D, and rename takes none of their groups on that cycle's room. The bounds
are made with the last cycle's limits, so in the first cycle after reset no
thread is offered room. In the first cycle of a new half limit or cap in the
copy, a thread's bound is that limit or cap itself, because nothing is charged
to it, and no thread is held back by the change. A mode or cap change leaves
the counts alone, because every entry keeps its thread.

Each port books the result cycle of every uop it issues, and select skips a uop
whose result would land on a booked cycle. A variable-latency unit (divide, FP
divide, AMO, LR, SC) raises a slot request when its result is ready and is
granted the next cycle that no issued uop has booked. Select leaves that cycle
free, so a booked result and a granted one never collide.

The ready table holds a ready bit for each physical register of both classes.
Shadow bits are kept only for the wakeups of the last two cycles, in one small
table of recent wakeups (register class, tag and shadows) shared by both
classes, which dispatch reads search. That is
exact because every shadow bit on a wakeup is confirmed or poisoned within two
cycles: nh_replay wakes a dependent in load cycle 3 and gives the outcome in
cycle 5. A change of that timing must change the depth of the recent table,
and an assertion checks that the oldest row holds no unresolved shadow bit. A
speculative wakeup sets the ready bit, a confirm clears the shadow bit, and a
poison clears the ready bit of every register whose recent wakeup holds the
poisoned shadow. Dispatch merges
the wakeups, confirms and poisons of its own cycle into the entries it writes,
so a consumer dispatched in the cycle its producer broadcasts is never missed.
It does so by reading the table as registered and comparing its source tags
with the wakeup buses of the cycle, the same compare that every entry makes.

Select and wakeup form a loop of one cycle, because a latency-1 uop selected in
cycle S must let its dependent be selected in S+1. We keep the loop to the age
pick of each port, the mux of the picked entry's destination tag, and the
compare of that tag with the source tags of every entry and of the dispatching
group. Everything else that decides whether an entry may be picked is settled
from registered state before the pick. The entry holds its port one-hot and its
latency class is matched against the port's registered bookings. A serializing
uop is picked only at its thread's head with the thread's SB drained, and the
scheduler reads both from registered copies of ``rob_head`` and ``sb_drained``.
Such a uop is therefore selected at the earliest in the cycle after it reaches
the head with the SB drained. Both conditions hold until it issues, because
nothing of its thread commits past it. Every wakeup source drops its own
poisoned broadcasts, so a match needs only the valid bit of the bus.

Three conditions arrive late and act after the pick. The poison of the cycle is
applied to the entry's shadows in parallel with the pick, and a picked entry
that it hits is neither granted nor broadcast, so its port selects nothing in
that cycle. A slot grant decided in cycle S takes result cycle S+1, so the port
may not select a latency-1 uop in S. Each port therefore makes two picks, the
oldest ready uop and the oldest ready uop that is not latency 1, and the grant
chooses between them. A load port that the LQ reserves for a resend selects
nothing. A slot request that is still waiting from the cycle before holds back
new latency-3 and latency-4 bookings on its port, so a stream of multiplies
cannot starve a divide. The hold starts in the request's second cycle, because
the request arrives late.

nh_replay gives each load in flight a shadow bit (12 shadows cover two loads per
cycle over the six-cycle window). The load pipe, counted from the load's select
in cycle 0, is fixed.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Load pipe
   * - 0
     - select. nh_replay opens the shadow and schedules the speculative wakeup
   * - 1
     - issue on ld0 or ld1
   * - 2
     - address result arrives
   * - 3
     - cache request, SQ and SB searched in the same cycle
   * - 4
     - cache answer, forward merge, load result written. Dependents woken
       speculatively are selected now
   * - 5
     - hit and forward outcome known. Poisoned uops selected in cycle 4 are
       suppressed at issue, and no poisoned uop is selected

A load whose address result has ``exc`` set sends no cache request, searches
nothing and completes with the exception. Its shadow is confirmed, not
poisoned, so the dependents woken for it may issue with an unwritten source
until the exception's flush kills them.

Nothing poisoned leaves the block, so the execution units never see a replay
kill. Poison clears the ready bit of every source that holds the shadow, returns
issued entries that hold it to waiting, and marks their destinations not ready.
Entries leave the scheduler only once issued with all shadows clear.

A load that misses waits in the LQ. Its data comes back in cycle R on the
miss-return channel, and the load result and a non-speculative wakeup go out in
cycle R+1. A dependent that is then the oldest ready uop on its port issues no
later than R+3. A load that fails to forward waits for the blocking store to
perform, and a load answered retry waits a few cycles. Either is then sent again
to the cache in a slot that the LQ reserves ahead, with priority over the
scheduler.

Variable-latency uops are not selected while any source is still speculative.

Loads and stores
----------------

Queues and positions
~~~~~~~~~~~~~~~~~~~~

The LQ (64 entries) and the SQ (48 entries) are split into per-thread
partitions by mode, like the ROB. Each partition is a ring with a head and a
tail. A pointer is an entry index plus a lap bit, and the lap bit flips
whenever the pointer passes the last entry of the partition and goes back to
its base. Equal entries with equal laps mean an empty partition, and equal
entries with different laps a full one. Rename allocates consecutive entries at
the tail and commit frees them at the head. A thread can use every entry of its
partition (48, 24 or 12 SQ entries in SMT1, SMT2 and SMT4), up to its cap.

Every load and store gets an SQ position (``sq_idx``, 7 bits) at allocation. A
store's position is its own entry with the lap bit clear. A load's position is
the SQ tail after every older store of its thread, including the stores ahead
of it in its own rename group, with the lap bit of that pointer. We compute it
per lane as the tail plus the number of stores in the lower lanes, wrapped at
the end of the partition with the lap flipped, so a group that crosses the
last entry gives its later lanes the new lap. The stores older than the load
are those from the SQ head up to the entry before the load's position. When
the load's lap bit equals the head's, that window does not wrap. When they
differ, it wraps at the end of the partition. A load whose position has the
head's entry and lap therefore sees no older store, and one with the head's
entry and the other lap sees a full partition of older stores. While a load
lives, its position lies between the head and one partition beyond it, and
assertions check this at allocation and at every search.

For example, in SMT4 thread 1 owns SQ entries 12 to 23. With the head at entry
20, lap 0, a load at position 14, lap 1, has the older stores 20 to 23 and 12
to 13. A load at position 20, lap 1, was allocated behind a full partition and
has all twelve as older stores, while one at position 20, lap 0, has none. If
instead the tail is at entry 23, lap 0, and the group ``sd; sd; ld; add`` is
taken, the stores get entries 23 and 12 and the load gets position 13, lap 1.

The pointers change in these cases, always entry and lap together:

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Event
     - Head and tail
   * - Reset
     - both at entry 0, lap 0
   * - Allocation
     - tail advances past the group's loads (LQ) or stores (SQ)
   * - Commit
     - head advances past the committed loads or stores
   * - Branch checkpoint
     - the tail as it stands after the branch's lane, lap included, is saved
       with the checkpoint
   * - Branch flush
     - tail set to the saved value, entry and lap
   * - Thread flush
     - tail set to the head, lap included, after that cycle's commits
   * - Mode change
     - head and tail of every thread, continuing or restarted, set to the
       base of its new partition with lap 0

A cap change without a mode change leaves the pointers where they are, because
the partitions do not move. The head never passes a checkpoint's saved tail,
because the stores younger than a mispredicted branch cannot commit before its
flush, so a restored tail always lies between the head and the current tail.
A flush kills the window from the restored tail up to the old tail, and that
window is decoded against the pointers with their lap bits.

The SQ search and the SB hand-off read the head register as it stands at the
start of the cycle, entry and lap from the same flops. A store that leaves the
head for the SB in a load's search cycle is therefore still found in the SQ.

Loads carry only their LQ entry, without a lap. No LQ position is ever compared
by age with another. The LQ flush window is decoded against the ring's own
pointers, which carry their lap bits, and the violation and snoop checks order
loads by ROB position. So the LQ needs no reserve either, and a group of four
loads is taken by an empty four-entry partition.

At the proof size (``NhCfgProof``) a thread in SMT2 has four entries in each of
the ROB, LQ and SQ partitions, four scheduler entries per half and two
checkpoints, so a group of four stores is taken by an empty thread. The ROB
partition is never larger than the SQ partition there, so a load never sits
behind a full SQ partition at the proof size. That case is covered at full
size, where the ROB partition is four times the SQ partition.

Forwarding
~~~~~~~~~~

Both load pipes search the SQ and the SB of the load's own thread in pipe cycle
3. Among the stores older than the load, in the SQ first and then the SB, the
youngest whose byte mask overlaps the load is chosen. If it covers every byte of
the load, its data is forwarded, whether it has performed or not. Otherwise, if
any overlapping older store has not performed, the load fails to forward and
waits. Otherwise the load takes the cache data.

For example, after ``sd x1, 0(a0)`` and ``sb x2, 3(a0)``, a ``lw`` of ``0(a0)``
overlaps both. The youngest is the byte store, which does not cover the word, so
the load fails to forward until both stores have performed and then reads the
cache.

The SQ search is split over pipe cycles 3 and 4 to keep each cycle short. In
cycle 3 every entry is compared with the load: older than the load, address
written, same doubleword and overlapping bytes. The matches are registered as
two vectors, those below the load's position and those from the head up to the
end of the partition when the window wraps, together with a vector of the
entries whose bytes cover the whole load. In cycle 4 the youngest match is the
highest entry of the first vector, or of the second when the first is empty.
Its data is muxed straight into the merge. The data of a matched entry cannot
change in between, because an entry is written again only after it has left
the SQ and been allocated to a new store.

A store address that arrives in the same cycle as a load's search is compared
with that load by exactly one of two paths: the load's search sees the store if
its address was written before the search, and otherwise the store's
violation check sees the load. A store moving from the SQ head to the SB in the
search cycle is found in one of the two structures, never in neither. Both
rules refer to pipe cycle 3, in which the SQ registers its matches against the
head and the address-valid bits of that cycle.

Violation check
~~~~~~~~~~~~~~~

When a store's address arrives, nh_lq checks the younger loads of its thread
that have already searched, including a load searching in that very cycle. A
load that overlaps the store is marked, whatever its data came from. The ROB
does not commit a marked load. When it reaches the head, nh_recover flushes the
thread from that load and it is fetched again.

A load sent back to wait for a re-send (it failed to forward, was answered
retry or had its request held by a stale index) counts as not having searched
from the cycle after its pipe cycle 4 until its re-send searches again. A late
store address does not mark it in that time, and its re-send's search finds
the store.

We do not track which store a load forwarded from. A load that forwarded from
a store between the late store and itself already has the right data, and
marking it costs a needless flush in a case that is rare. In exchange, the
check never compares SQ positions, so it cannot be misled once the forwarding
store has left the SQ and its entry has been reused.

Loads and the store are ordered by ROB index. Within a thread's ROB partition,
an index below the thread's ROB head has wrapped and is younger than every
index at or above the head, and two indices on the same side of the head
compare directly. Both indices belong to live uops, and the head is the oldest
live uop, so this also holds when the ROB partition is exactly full and its
head equals its tail. The ROB tells full from empty by its count, which never
enters this compare. The head is the ROB's register at the start of the cycle.

For example, in SMT2 thread 1 owns ROB entries 96 to 191. With the head at 180,
a store at 185 and a load at 100, the load lies below the head, so it is the
younger of the two and is marked if it overlaps the store.

Snoop and the TSO rule
~~~~~~~~~~~~~~~~~~~~~~

A load has read memory from the first of these events:

* its cache request in pipe cycle 3, when the cache answers hit;
* the cycle R its miss data arrives;
* the cycle it forwards, from any store in the SQ or the SB, performed or not.

Three kinds of event are compared with the line of every load that has read
memory and has not committed, including loads in pipe cycles 3 to 5 and in the
miss-return register:

* an invalidation from the cache;
* a store that the SB performs for another thread;
* an AMO or SC write reported on the atomic-write port by another thread.

A hit marks the load for a flush at commit if an older load, fence or atomic of
its thread has not yet completed. Otherwise the order is already TSO and nothing
is done. This covers a completed load whose older store is still queued, since
TSO lets a load pass an older store.

Another thread's SB perform reaches the LQ on ``perform_o`` in the cycle after
its hit or done, or two cycles after a done whose report is held (see Store
buffer). It is compared then with every load that has read by the end of
that cycle. A load that reads after the perform and no later than its report
has the new data but can still be marked and flushed. For example, a store of
thread 0 hits in cycle 20 and is reported in 21. A load of thread 1 to that
line that reads in 21 behind an incomplete older load of its thread is marked,
and it is fetched again although it read the new value.

An atomic write of the load's own thread marks the thread's younger loads on
that line, because they read the line before the atomic wrote it.

Each LQ entry keeps, beside its mark, whether every mark it has had came from a
snoop hit. A violation mark clears that bit and a later snoop mark does not set
it again. The ROB reads the bit of the head load with its mark and raises the
flush with ``REASON_SNOOP`` when it is set, and with ``REASON_ORDER`` otherwise.

For example, thread 1 runs ``ld flag; ld data``. The flag load misses, and the
data load hits and completes. Thread 0 on another core writes data and then
flag. The invalidation of the data line arrives while the flag load is still
missing, so the data load is marked. The flag load returns the new flag, the
data load is flushed at the head and reads the new data.

The forwarding case matters too. Thread 0 runs ``sd D; ...; ld B; ld D``, and
``ld D`` forwards from ``sd D`` while ``ld B`` misses. The store performs, and
another thread then writes D and B. Because the forwarding counts as a read,
the write to D marks ``ld D``, and it is flushed rather than committing the old
value next to the new B.

Stale LQ indices
~~~~~~~~~~~~~~~~

Each LQ index has a stale bit. It is set whenever a load with a missed cache
request forwards, fails to forward or is killed by a flush, since the miss data
will still come back. Any later cache request at that index, a resend included,
is held until the stale return has arrived and been dropped. The stale bits are
not cleared by a flush or a rebuild.

Re-send and wakeup picks
~~~~~~~~~~~~~~~~~~~~~~~~

A load waits for a re-send after a retry, or after a failed forward once a
store of its thread has performed. Each cycle the LQ picks up to two such
loads, one for each load pipe, and reserves that pipe's cache request slot
three cycles later. A load whose index is stale is not ready and is not
picked. A load that hits on a re-send writes its result from the pipe in cycle
4, and its non-speculative wakeup and completion go out later on the
miss-return port. Miss data has priority there, so no wakeup is picked in a
cycle in which the miss-return register holds data, and in any other cycle one
waiting load is picked.

Both picks serve each thread's priority load first and the other loads by
rotation. The priority load of a thread is its oldest load that has not
completed. As long as the head load (the entry at the thread's LQ head, its
oldest load that has not committed) has not completed, it is the priority
load.

The wakeup pick drives ``ld_wakeup_o`` and the scheduler's ready tables in the
same cycle, so we decide the priority a cycle ahead and keep the pick itself as
short as the rotation alone. In cycle N the LQ finds each thread's priority
load from the registered entry states and ring head, works out from the
entry's next state whether it will be ready for a re-send, or waiting for its
wakeup, in N+1, and registers its index and these two request bits. In N+1 the
picks only choose between the registered requests and the rotation. A request
bit is set exactly when its entry is ready in N+1, with one exception. A flush
of the thread in N clears both bits, because the flush kill comes too late for
the request flops. Note also that when a thread's priority load completes in
N, the next one is found in N+1 and has its requests from N+2, so in N+1 it can
only be picked by the rotation.

For the re-send, requests from two or more threads take both pipes, the two
lowest-numbered threads, the lower one on pipe 0. A single request takes pipe
1 and leaves pipe 0 to the rotation. The rotation works over the ready loads
without a request. A pointer names an entry, the first rotation pick is the
first such load at or after it (wrapping from the last entry to entry 0), the
second is the next one after that, and the pointer then moves to the entry
after the later rotation pick taken. A priority pick does not move the pointer.

For example, in SMT4 with the pointer at entry 10, loads ready at entries 3, 12
and 40, and a request for entry 40 from thread 2, pipe 1 takes 40, pipe 0
takes 12 and the pointer moves to 13. Without the request, pipe 0 would take
12, pipe 1 would take 40 and the pointer would move to 41.

For the wakeup, a request goes first, chosen among the requesting threads by a
rotating thread pointer that then moves to the thread after the one picked.
Without a request a second rotating pointer over the entries picks the first
waiting load at or after it and moves past it.

Wait bounds
^^^^^^^^^^^

In every cycle that a ready load without a request is passed over for a
re-send, each rotation pick of that cycle lies between the pointer and that
load, so the pointer comes one entry closer to it for each rotation pick. The
load is therefore passed over for at most Entries - 1 rotation picks in all
(63 at full size, 7 at the proof size). With no priority pick that is
Entries/2 - 1 cycles (31 at full size, 3 at the proof size), as with the
rotation alone, and a cycle with one priority pick counts half. Cycles in which
both pipes take priority loads do not count, and in a retry storm in SMT4 they
can be most of the wait. A waiting load without a request is likewise passed
over for its wakeup in at most Entries - 1 cycles (63 at full size) in which
the miss-return register is empty and no thread has a wakeup request.

A picked priority load is in the pipe for the next four cycles and stays its
thread's priority load until it completes, so a thread has at most one
request at a time, and the threads picked in one cycle have none in the next.
A passed re-send request therefore meets at most one other request in the
next cycle and is picked then. A wakeup request is passed over at most once
for each other thread with a wakeup request, and only in cycles in which the
miss-return register is empty.

Head load bounds at the ports
^^^^^^^^^^^^^^^^^^^^^^^^^^^^^

The bounds below hold for a load of thread t under any number of retries in a
row, counted from cycle A, in which an answer for the load is seen on
``ld_rsp_i``. The next request is the one on ``ld_req_o`` of either pipe with
the same ``lq_idx`` and thread, and the completion is the one on the LQ's
miss-return port (``complete_o[2]`` of nh_lq, with ``ld_wakeup_o`` when the
load has a destination). They hold when all of these are true:

* every older load of thread t has committed in cycle A or earlier;
* no older store of thread t in the SQ or the SB overlaps the load;
* no miss data is still due on ``ld_fill_i`` for the load's LQ index after
  cycle A;
* no flush of thread t comes from cycle A up to the cycle given.

.. list-table::
   :header-rows: 1
   :widths: 40 20 20 20

   * - After an answer in cycle A
     - SMT1
     - SMT2
     - SMT4
   * - ``CACHE_RETRY``: next request on ``ld_req_o`` no later than
     - A + 4
     - A + 4
     - A + 5
   * - ``CACHE_HIT`` to a re-send: completion no later than
     - A + 1 + M
     - A + 2 + M
     - A + 4 + M

M is the number of cycles from A + 1 on in which the miss-return register
holds data, which is every cycle F + 1 for miss data taken on ``ld_fill_i`` in
cycle F. Data for a stale index or a killed load is dropped and does not
count. In a retry storm with no misses M is 0. A re-send counts from the retry
answer of the request before it, so a test measures every re-send of the head
load and not only the first. Because an older load that commits in cycle A was
complete in A, the load answered in A is its thread's priority load in A, and
its request for A + 1 is already registered at the end of A.

Assertions in ``nh_lq`` check the rotation bounds, the priority bounds and
the request bits against the entry states in every simulation, the unit
testbench and the top-level tests alike.

Flush kill on the load results
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A flush comes from the register of nh_recover, and in the same cycle it must
stop the load results, completions and wakeups of the loads it kills. Decoding
the flush window over every entry and then selecting the entry of each result
takes too long for that. Instead, the cycle-4 and cycle-5 registers of each
pipe and the miss-return register carry one kill bit per checkpoint, worked out
a cycle ahead from registered state. Bit c is set when the load does not lie
between its thread's head and checkpoint c's saved LQ tail. In the flush cycle
a branch flush selects the bit of its checkpoint, and a thread flush takes
every load of its thread. The wakeup pick works out the same bits for its
entry in the flush cycle, from registered state only, so the flush again only
selects one bit.

A bit stays correct while its load and its checkpoint live, because the head
never passes a live checkpoint's saved tail. A checkpoint taken in the cycle
in which the bits are registered has a saved tail younger than every load in
the pipe, so its bit is cleared then. The LQ keeps its own copy of the saved
tails, taken at allocation as the LQ position of the branch's lane, which
takes no LQ entry. Assertions check that every one of these kill terms equals
the decoded window for its entry whenever it is used. The entry states still
take their kill from the decoded window, since those paths end in flops.

Memory-dependence prediction
----------------------------

A load whose older store brings its address in late goes to the cache first.
The violation check then marks it, and its thread is flushed when the load
reaches the ROB head. In a loop this happens again on every iteration. The
store-set predictor nh_mdp learns such load and store pairs from the
violations and makes the load wait in the scheduler until the store has
issued. The violation check is unchanged, so the predictor never changes what
a program computes. It only trades flushes for waits, and with the predictor
disabled the block behaves exactly as without it.

nh_mdp sits beside rename and is trained by nh_lq. Its ports are listed in
*Newhaven-SMT interface*, and the SQ, scheduler and D-stage parts described
below belong to those units.

Tables and partitions
~~~~~~~~~~~~~~~~~~~~~

Both tables are in flops. The store-set id table (SSIT) has 512 entries, each
a valid bit and a 6-bit store-set id, and is indexed by the uop's ``pc`` field
(instruction address bits 16:1). The last-fetched-store table (LFST) has one
entry per store-set id, 64 in all. Each entry holds two fields, each a valid
bit and an SQ position with its lap bit: the youngest renamed store of the
set, and the displaced store that a branch flush can bring back (see
Displaced store below).

Each thread owns a partition of both tables, which follows the mode like the
ROB partitions. A thread's loads therefore never wait because of another
thread's training, and the same PC in two threads trains two separate
entries.

.. list-table::
   :header-rows: 1

   * - Per thread t
     - SMT1
     - SMT2
     - SMT4
   * - SSIT entries
     - 512 (0 to 511)
     - 256 (256t to 256t + 255)
     - 128 (128t to 128t + 127)
   * - Index width n
     - 9
     - 8
     - 7
   * - Store-set ids
     - 64 (0 to 63)
     - 32 (32t to 32t + 31)
     - 16 (16t to 16t + 15)

The SSIT entry of a PC is the partition's first entry plus the XOR of the PC's
n-bit chunks, taken from bit 0 up with the last chunk zero-extended:

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Mode
     - Index within the partition
   * - SMT1
     - ``pc[8:0] ^ pc[15:9]``
   * - SMT2
     - ``pc[7:0] ^ pc[15:8]``
   * - SMT4
     - ``pc[6:0] ^ pc[13:7] ^ pc[15:14]``

For example, ``pc`` = 0x1234 of thread 2 in SMT4 gives 0x34 ^ 0x24 ^ 0 = 16,
so it uses SSIT entry 272. The LFST is indexed by the store-set id itself.

Prediction in rename
~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - R1
     - SSIT read for the four lanes of the taken group, registered into R2.
       Rename's thread select is late in R1, so the read does not wait for
       it (see below)
   * - R2
     - LFST read, group bypass and age check. The youngest store of each set
       in the group is written into the LFST. Each lane's wait is registered
       into D
   * - D
     - the wait is merged with the SQ's issued bits and written into the
       scheduler entry with the uop

The SSIT is built as four banks of 128 entries (entries 0 to 127, 128 to 255
and so on). In every mode each bank belongs to exactly one thread, so for each
lane we read every bank at the entry that its owner's offered PC folds to,
without knowing the select. The select then only picks the bank, which is the
selected thread's bank in SMT4, and one of its two or four banks, chosen by the
top bits of the fold, in SMT2 and SMT1. For example, in SMT2 lane 0 of thread 1
with a fold of 0xb5 reads bank 3 at entry 0x35 of the bank, and that result is
kept when rename selects thread 1.

Every SSIT read port is an AND-OR over the decoded halves of its index. An R1
port reads a bank as two rows of 64 entries, and the training port reads the
whole table as four rows of 128. Each id flop of the SSIT takes one AND-OR cell, with a
hold term and one term for each of the two entries a training writes. For
this, nh_mdp_train hands over the new id already gated by each of the 16 SSIT
rows of 32 entries, and nh_mdp gates it by the entry's column. Note that the
gate must stay in nh_mdp_train, because synthesis keeps that module apart.
With both gates in nh_mdp it folds them back into a two-cell multiplexer per
bit. Each wait and drop counter adds its own thread's count, which is zero in
a cycle that belongs to another thread, so no counter needs a hold
multiplexer.

A load or store whose SSIT entry is valid is in a set. In R2 it takes as its
wait the youngest store of its set in the lower lanes of its own group, or,
when there is none, the store named by the set's LFST entry if that entry is
valid and the store is older than the uop. Other uops take no wait, and a
uop killed in R2 neither takes a wait nor writes the LFST.

For example, take the group ``sd A; sd B; ld C; sd D`` with all four in set 5,
and LFST entry 5 holding a store at SQ position 20, lap 0. A waits on the store
at 20, B waits on A, C and D both wait on B, and D is written into LFST entry 5.
In the group ``ld C; sd D`` the load waits on the LFST's store and not on D,
which is younger.

Each uop brings its SQ position into R2 from the allocation, and a store
brings its own entry with the lap of its allocation (the ``sq_idx`` a store
carries on the issue port has a lap bit of 0, which is not enough here). A
store at position s is older than a uop at position u of the same thread when
their lap bits are equal and the entry of s is below that of u, or when the
lap bits differ and the entry of s is at or above that of u. The compare
needs neither the partition's base nor its size.

A branch flush finds, in its own cycle, every LFST entry of the flushed
thread whose youngest store is at or after the SQ tail that the checkpoint
restores, because the flush kills those stores. Such an entry either takes
back its displaced store or is cleared, as described under Displaced store.
Each entry compares its youngest store against that tail, with the same age
compare as in R2. Every valid entry and the restored tail lie between the SQ
head and the tail, so the compare is exact also when the window wraps. For
example, in SMT4 thread 1 owns SQ entries 12 to 23. With entries (and no
displaced stores) at position 20, lap 0, at 22, lap 0, and at 12, lap 1, a
flush that restores the tail to 22, lap 0, keeps the first and clears the
other two. Had it restored the tail to 12, lap 1, it would have kept the
first two.

nh_mdp keeps its own copy of the SQ tail of each checkpoint, written in R2
when rename takes the checkpoint. A branch is never a store, so that tail is
the position of the branch's own lane. The flush is taken from nh_recover's
per-thread copy, in which a branch flush is a one-hot checkpoint mask, so the
tail is picked by an AND-OR of the copies with no decode. The flush also kills
the R2 group of its thread, so a store of that group never writes the LFST.
The clears win over the group's write, which in the flush cycle can only
belong to another thread.

With these clears and restores, the store-issue clear and the thread-flush
clear, every valid LFST field, youngest and displaced, names a store of its
own thread, on the lap of its allocation, that is in the SQ and has not
issued. An assertion checks this against the SQ's issued bits. The age check
in R2 therefore never rejects a valid entry, and a second assertion checks
that too. A wait thus names an older store of the thread, never a younger
one, so it can never close a cycle through a register dependence. A wait on
an older store outside the set only costs time.

Displaced store
~~~~~~~~~~~~~~~

Take a loop with a store of one set on each side of a hammock and a load of
the set after the join. When the branch is mispredicted, the wrong side's
store replaces the previous iteration's store in the LFST, and the branch
flush then finds an entry that names a killed store. Were the entry simply
cleared, the correct side's store and the load after the join would wait on
nothing, and the load would pass the previous iteration's store whenever that
store brings its address in late. So each LFST entry also keeps the set's
youngest store that is older than the branch a flush of the youngest store
would return to. We call it the displaced store, and the flush puts it back.

R2 writes the displaced field in the same cycle and from the same lane as the
youngest field. For the lane j that holds the group's youngest store of a set,
the field takes:

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Group
     - Displaced field
   * - Checkpoint taken by lane c, with c < j
     - the youngest store of the set in the lanes below c, or, when there is
       none, the entry's old youngest store
   * - No checkpoint, or c > j
     - the entry's old youngest store

In the second row every branch flush that kills the written store returns to
a point before the group, so it also kills the group's other stores of the
set, and only the old youngest store can survive it. The old youngest store is
taken only if its field is valid and the store port does not issue it in the
same cycle. A store of the group is still in R2 and cannot have issued. When
the branch is in the lane just before the written store, the displaced store
is that store's own R2 wait.

A branch flush that kills an entry's youngest store restores the entry when
the displaced field is valid, its store is older than the restored SQ tail
(the age compare of R2, made against the tail) and the store port does not
issue that store in the flush cycle. The youngest field then takes the
displaced store. Otherwise the entry is cleared. The displaced field is
cleared in both cases, so a second flush of the thread before the next store
of the set finds nothing to restore. An entry whose youngest store the flush
keeps also keeps its displaced store, which is older.

The store port's match on thread and entry is made against both fields. A
store that issues clears the displaced field that names it. The issue of the
youngest store clears both fields, because a displaced store is only of use
behind a youngest one that a flush can kill. A valid displaced field
therefore always comes with a valid youngest store that is younger than it,
and a flush that kills the displaced store also kills the youngest store and
finds the displaced store not older than the tail. No value written into an
entry names the store that issues in that cycle: the R2 write gates the old
youngest store with its issue match, the restore gates the displaced store
with its own, and an entry that keeps its value applies both matches.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Event in the cycle, entry of the thread
     - Youngest field
     - Displaced field
     - Priority
   * - Disable, mode change or thread flush
     - cleared
     - cleared
     - 1
   * - Branch flush that kills the youngest store, restore allowed
     - displaced store
     - cleared
     - 2
   * - Branch flush that kills the youngest store, restore refused
     - cleared
     - cleared
     - 2
   * - R2 write of the set
     - the written store
     - as in the table above
     - 3
   * - Issue of the youngest store
     - cleared
     - cleared
     - 4
   * - Issue of the displaced store
     - kept
     - cleared
     - 4

A flush kills the R2 group of its own thread, so a branch flush and an R2
write never meet in one entry.

Here are three cases in SMT4, thread 1 (SQ entries 12 to 23), all with set 5
and positions on lap 0:

* The hammock. Entry 5 holds the store at 14. The group ``beq B; sd W`` takes
  a checkpoint in lane 0 with tail 15, and W at 15 is written as the youngest
  store with 14 displaced. B mispredicts and its flush restores the tail to
  15. W is at the tail, so it is killed, and 14 is older, so the entry is
  restored to youngest 14. The load after the join waits on 14.
* A store before the branch in one group. Entry 5 holds P at 14. The group
  ``sd A; beq B; sd W`` puts A at 15 and W at 16 with the checkpoint in lane
  1. W is written with A displaced, not P, and B's flush (tail 16) restores
  A.
* Two wrong-path stores in two groups. Entry 5 holds 14, the group ``beq B;
  sd W1`` writes W1 at 15 with 14 displaced, and the next group ``sd W2``,
  without a checkpoint, writes W2 at 16 with W1 displaced. B's flush (tail
  15) kills W2, finds W1 not older than the tail and clears the entry. Had
  both stores been in the group of the branch, the displaced store would have
  been 14 and the flush would have restored it.

The last case is the remaining limit. The entry keeps one displaced store,
chosen against the branch of the group that writes it, so a flush that
returns to an earlier branch, or a second group of wrong-path stores of the
set, leaves the entry empty. A load of the set renamed after such a flush
takes no wait on the older store, and the violation check still catches it.

The displaced field costs 64 valid bits and 64 SQ positions (512 flops), a
second issue comparator and a second age compare against the restored tail
per entry, the two-way restore multiplexer in front of each youngest
position, and a four-lane write port like the youngest field's. The new age
compare sits beside the flush compare of the youngest field, and the
displaced write beside the youngest field's four-lane write in R2. The LFST
with its checkpoint tails, flush clears, restores and issue clears is the
module nh_mdp_lfst, while nh_mdp keeps the SSIT, the group logic of R2 and the
D stage.

D stage and scheduler
~~~~~~~~~~~~~~~~~~~~~

The SQ keeps an issued bit per entry. The bit is cleared when the entry is
written in D and set in the cycle the store issues. nh_mdp marks each wait as
taken from the group or from the LFST. In D, a wait on a store of the uop's
own group is always kept, because that store is being written in the same
cycle and cannot have issued, while the issued bit of its entry still belongs
to the entry's previous store. A wait from the LFST is kept only if the issued
bit of the named entry is clear and the store port does not issue that entry
for the uop's thread in the same cycle. A store that issues in the cycle
between the LFST read and the scheduler write is therefore never waited on. A
committed store's entry keeps its bit set until the entry is written again,
so a wait on it is dropped too.

The scheduler applies this rule as it writes the group, and each entry holds
its wait as a valid bit and the 6-bit SQ entry. A scheduler entry with a wait
is not ready. The wait clears when the store port issues the named SQ entry
for the entry's thread. The match leaves out the lap bit, because an SQ entry
holds at most one live store. It is made against ``issue_o[ISSUE_ST]`` as the
port drives it, after poison and flush suppression, so a store that is
selected but suppressed at issue has not issued and clears nothing. One issue
releases every entry that waits on it.

The match only clears the wait bit at the edge, and the bit itself is the
extra term in the entry's ready bit, so the store port stays out of the
select-to-wakeup loop. A waiting uop can therefore be selected in the cycle
after its store issues, and issues two cycles after the store at the
earliest. For example, a load of thread 1 written in cycle 10 with a kept wait
on SQ entry 30 is not selected while that store is selected in cycle 13 and
poisoned at issue in cycle 14. When the store is selected again and issues in
cycle 20, the load can be selected in cycle 21 and issue in cycle 22. A
waiting entry counts in the room and in the port balance like any other entry
that has not issued.

The scheduler reports each lane whose uop it wrote as a live entry with its
wait on ``disp_wait_kept_o``, for the predictor's wait counters. A lane killed
by a flush in the D cycle is written as an invalid entry and is not reported.
With every wait invalid nothing waits, and the scheduler issues exactly as it
would without the predictor. An assertion checks that no waiting entry names
an SQ entry whose issued bit is set, since its store would then have issued
unseen and the wait would never clear.

The issued bits are flops in nh_sq, so a store written in D in cycle N reads
as not issued from N+1, and a store named by the store port in cycle N reads
as issued from N+1. Reset sets every bit, because an entry without a store
has nothing to wait for. A store killed by a flush before it issued leaves its
bit clear until the entry is written again. No wait can name it in that time,
because the flush clears or restores the LFST entry that named it, and a
restore brings back only a store older than the flush point. A store never
issues in the D cycle of its own entry, and nh_sq asserts this.

The LFST field that names a store is cleared in the cycle the store issues,
by the same match on thread and entry. A write of the set by the R2 group in
that cycle wins, because the issuing store is always the older one, and the
write does not copy the issuing store into the displaced field.

Training
~~~~~~~~

When nh_lq marks a load for a memory-order violation against a store (a
violation, not a snoop hit), it sends the thread, the load's ``pc`` and the
store's ``pc``, which the SQ keeps for each entry. At most one request arrives
per cycle. nh_mdp holds one request per thread. A request that finds its
thread's register holding one that does not move on in the same cycle is
dropped and counted. A rotating pick moves one held request into T0 whenever
T1 is free. The training has one SSIT read port of its own, which T0 uses for
the load's entry and T1 for the store's entry, and T2 writes both entries. So a
training starts at most every second cycle, and one taken into T0 in cycle c
writes the SSIT at the end of cycle c + 2, where an R1 read in cycle c + 3
sees it. A training takes both entries as they stand at the end of its T1
cycle, so it sees the write of the training before it (made in its T0 cycle)
and an interval clear in its T0 or T1 cycle.

.. list-table::
   :header-rows: 1

   * - Load's entry
     - Store's entry
     - Both entries take
   * - invalid
     - invalid
     - a new id, the thread's round-robin pointer, which then advances
   * - valid
     - invalid
     - the load's id
   * - invalid
     - valid
     - the store's id
   * - valid
     - valid
     - the smaller of the two ids

The pointer runs over the thread's own ids and wraps from the last to the
first. For example, the first two new sets of thread 1 in SMT2 get ids 32 and
33. A later training whose load is in set 35 and whose store is in set 33 puts
both in set 33, and the other members of set 35 keep their id. When both PCs
fold to one entry, that entry is written once.

Requests of a thread that is disabled or outside the mode are ignored and not
counted.

Each LQ and SQ entry keeps the ``pc`` field of its uop, written in D with the
rest of the entry. A request then takes three cycles:

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - N
     - The store address arrives and nh_lq_order marks the younger
       overlapping loads of its thread (see Violation check). nh_lq registers
       the marked loads, leaving out those that a flush kills in N, and nh_sq
       registers the ``pc`` of the store's entry.
   * - N+1
     - nh_lq picks the oldest marked load and reads its ``pc``. That is the
       lowest marked entry at or above the thread's LQ head, or the lowest
       marked entry when every one lies below the head, where the partition
       has wrapped.
   * - N+2
     - The request leaves a register in nh_lq with the thread, the load's
       ``pc`` and the store's ``pc``.

We train on the oldest load because the thread's flush starts from it, so its
next fetch is the one that must wait. The younger marked loads are fetched
again behind it. Only a violation trains. A snoop hit or atomic write, a store
address with an exception and a load killed in N never give a request. There
is at most one store address per cycle, so there is at most one request per
cycle.

For example, thread 2 runs ``sd A; ld A; beq; ld A`` with ``pc`` fields
0x120, 0x122, 0x124 and 0x126, and both loads have searched when the store's
address comes in cycle N. Both are marked, and in N+2 nh_lq sends thread 2,
load ``pc`` 0x122 and store ``pc`` 0x120. If the branch's mispredict flush
comes in N and kills the second load, the request is the same. If a flush in
N kills both loads, there is none.

Clears
~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 22 26 20 32

   * - Event
     - SSIT
     - LFST
     - Held request, training, pointer
   * - Reset
     - all
     - all
     - all cleared, pointers to the first id
   * - Mode change
     - all
     - all
     - all cleared, pointers to the first id
   * - Thread disabled
     - the thread's, in every cycle while disabled
     - the thread's
     - the thread's cleared, pointer to the first id
   * - Clear interval
     - the valid bits of every entry
     - none
     - none
   * - Thread flush
     - none
     - the thread's
     - none
   * - Branch flush
     - none
     - the thread's entries whose youngest store is at or after the restored
       SQ tail, unless restored to their displaced store
     - none
   * - Store issue
     - none
     - the field naming the store, and the displaced field with the
       youngest
     - none

Every mode gives each thread a different partition, so a mode change clears
the whole of both tables, in the cycle in which the live mode changes. No
group is renamed in that cycle. A clear by reset, mode change or disable wins
over every write. A training write wins over the interval clear of its cycle.
The R1 read sees the SSIT as it stands at the start of the cycle.

With a clear interval N, the SSIT valid bits of every thread are cleared at
the end of each cycle whose number is a non-zero multiple of 2^N, counting the
first cycle after reset as cycle 0. N is taken from the cycle before. The
count is not restarted when N changes, so the first clear after a change
comes within 2^N cycles.

Registers
~~~~~~~~~

NH_MDP_CTRL takes effect at NH_COMMIT without a quiesce, like NH_SCHED_POLICY.
It is disabled at reset, so software that does not know the predictor sees
the block of release 1.0.

.. list-table::
   :header-rows: 1
   :widths: 26 14 8 10 42

   * - Name
     - Address
     - Access
     - Reset
     - Content
   * - NH_MDP_CTRL
     - 0x010
     - RW
     - 0
     - bits 3:0, enable of thread 0 to 3. Bits 12:8, clear interval N
   * - NH_CNT_MDP_LOAD_WAIT(t)
     - 0x300 + 0x10 t
     - R
     - 0
     - loads written into the scheduler with a wait, 32 bits, wrapping
   * - NH_CNT_MDP_STORE_WAIT(t)
     - 0x304 + 0x10 t
     - R
     - 0
     - stores written into the scheduler with a wait, 32 bits, wrapping
   * - NH_CNT_MDP_TRAIN_DROP(t)
     - 0x308 + 0x10 t
     - R
     - 0
     - training requests dropped, 32 bits, wrapping

N = 0 never clears, and N = 8 to 24 clears every 2^N cycles (256 cycles to
about 47 ms at 360 MHz). Values 1 to 7 and 25 to 31 are reserved, and a write
of one is refused with PSLVERR like the other reserved values. Shorter
intervals would empty the table faster than violations train it, and the
cycle count is 24 bits wide. Enable bits of threads above the configured
thread count read as 0 and are ignored. The wait counters count at D, from
the D stage's report of the waits it kept.

Move elimination
----------------

This section describes move elimination, which is in the RTL. Rename
eliminates marked moves and the ROB completes them at D. Each
nh_freelist_class holds an nh_refcount, every release goes through its count
and push stages, a commit slot with ``move`` set increments the count of its
``dst``, and the rebuild's mark counts distinct kept registers. NH_MOVE_CTRL
and NH_CNT_MOVE_ELIM(t) are in nh_regs. Reset clears every enable, so nothing
is eliminated until software sets NH_MOVE_CTRL. The paragraphs in the other
sections that begin "With move elimination" give what elimination changes
there.

A register copy is renamed rather than executed. Rename points the copy's
destination at its source's physical register, so the copy takes no register,
no scheduler entry and no issue port, and its dependents read the source
register directly. Several architectural registers of one thread can then
hold one physical register, and a count of references per register decides
whether a release at commit really frees it. The counts live in a new unit,
nh_refcount, with one instance per register class beside each
nh_freelist_class. Elimination itself is in rename, with the decision in
nh_rename_group and the shared destination in nh_rename_map.

What is a move
~~~~~~~~~~~~~~

The front end marks a move with the decoded flag ``is_move``, as it marks
region markers. It marks these RV64 copies:

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Instruction
     - Class
     - Note
   * - ``addi rd, rs, 0``
     - integer
     - includes ``mv``
   * - ``add rd, rs, x0``, ``add rd, x0, rs``
     - integer
     -
   * - ``or rd, rs, x0``, ``or rd, x0, rs``
     - integer
     -
   * - ``fsgnj.d rd, rs, rs``
     - FP
     - includes ``fmv.d``, a copy of all 64 bits

``fsgnj.s`` is not a copy, because an input that is not NaN-boxed gives the
canonical NaN, and ``addiw`` sign-extends, so neither is marked. A copy whose
destination is integer ``x0`` is not marked, and copies between the classes
(``fmv.x.d``, ``fmv.d.x``) are never eliminated. The front end gives a marked
uop the same op, latency and port as it would give the unmarked instruction,
with its one register source in ``src1``, because a move that is not
eliminated executes as an ordinary uop.

NH_MOVE_CTRL gives each thread an enable bit and selects the classes. It is
applied at NH_COMMIT without a quiesce, like NH_MDP_CTRL, and reset clears
every enable. The enable only decides whether new moves are eliminated. A
committed map can still hold shared registers after the enable is cleared, so
the counts always run, whatever the enables are.

Rename
~~~~~~

R1 decides for each lane whether its uop is eliminated. A uop is eliminated
when ``is_move`` is set, the uop carries no front-end exception, its thread's enable
is set for its class in the live NH_MOVE_CTRL, and the youngest older uop of
the same group that writes its source, if there is one, is not an eliminated
move. A source written earlier in the group by an eliminated move and then
again by a uop that executes therefore does not stop the elimination. R1
decides the
lanes in order, which is a chain of three gates, and registers the result with
the group. The enable is read in R1, so a group already in R2 when it changes
is renamed as R1 decided.

In the RTL, nh_rename_group works out ``elim_o`` for every offered group
beside its bypass selects, and nh_rename registers the taken thread's bits
with the group. A lane is eliminated only when it writes a register, so a
marked move whose destination is integer ``x0`` would simply execute.

In R2 an eliminated move takes its source's mapping after the group bypass as
its physical destination, and writes it into the map as its destination's
mapping. It pops no register, and its ROB entry is written complete at D, as a
marker's is, with no scheduler or LSQ entry. Because a move whose source comes
from an earlier eliminated move of its group executes, the destination of an
eliminated move is either the map entry or the free-list entry of an older uop
of the group, and the bypass gains one multiplexer level only. A move whose
source is integer ``x0``, or maps to register 0, points its destination at
register 0, which is never counted or freed, so ``mv a0, zero`` is eliminated
too.

nh_rename_map forms each lane's destination first. A popped lane takes its
free-list entry, and an eliminated lane takes its source's map entry or the
free-list entry that its source bypass names. The sources and old
destinations of the younger lanes then pick from these destinations, as they
picked from the free-list entries before. The destination also feeds the map
write and the checkpoint save. The D-stage uop carries ``move``, and its
``dst`` is valid and names the shared register.

The scheduler's ready table is not touched by an eliminated move. Its
destination is not marked not ready at D, and a younger uop of the same group
that reads it takes the ready bit of the shared register from the table,
rather than the rule that a source written by an older uop of the group is
not ready. When the shared register was popped by an older uop of the same
group, the rule still applies through that uop, so the reader waits for it.
nh_sched_bind takes the uops that enter from the allocation's ``to_sched`` bits
of the group's R2 cycle, which leave an eliminated move out, and nh_sched
leaves it out of the ready-table writes and of the in-group rule.

R1's room and resource checks may count a move as a scheduler uop and a pop,
which is conservative. Everything that moves a pointer counts only what was
allocated: the pop bits that move the free-list heads, the committed-head
advance, the heads saved in a checkpoint, the allocation's ``to_sched`` bits
and so the scheduler's room.

For example, take the enabled group ``add x5, x6, x7; mv x8, x5; mv x9, x8;
sub x10, x9, x1``. The ``add`` pops P1 for ``x5``. The first move's source
comes from the ``add``, which is not a move, so ``x8`` maps to P1 and the move
is eliminated. The second move's source is the destination of an eliminated
move, so it pops P2 and executes on an integer port. The ``sub`` reads P2. The
group pops two integer registers and writes three scheduler entries.

With elimination on, a stream of groups of two independent integer uops and
two moves renames and commits four uops per cycle on one thread, where the
three integer ports cap it at three without elimination. In the chain
``add; mv; add`` with latency-1 adds, the second ``add`` issues one cycle
after the first.

Commit of a move
~~~~~~~~~~~~~~~~

An eliminated move commits as soon as it reaches the head. Its commit slot
has ``move`` set, the shared register as ``dst`` and the old mapping of its
destination as ``old_dst``, and the RMT is written as for any uop. A marked
move that was not eliminated commits with ``move`` clear, like any other uop.

Reference counts
~~~~~~~~~~~~~~~~

Each physical register except register 0 has a count of its extra committed
references. It is the number of committed map entries of its thread that hold
the register, less one, and it is zero while the register is free or in
flight. Only commit changes a count, so no flush ever repairs one. A register
belongs to one thread at a time, so a register's entries are all in one RMT.

Each commit lane of the class gives the unit at most one increment and one
release:

* an eliminated move adds one to the count of its ``dst``, unless that is
  register 0;
* every uop with a destination of the class, the move included, releases its
  ``old_dst``, unless that is register 0.

For every register, the group's increments are added to the count and its
releases subtracted in one signed sum of 7 bits (at full size). The register
is freed exactly when the sum falls below zero, and its count then becomes
zero. Otherwise the sum is stored. No lane order is needed, because the sum is
formed once for the whole group. When several lanes release one register that
is freed, it is pushed once, by the lowest of them.

The sum of a correct design lies between -1 and 31 for FP registers (32
architectural registers on one) and between -1 and 30 for integer registers
(``x1`` to ``x31``). Both bounds are asserted on the sum before it is stored,
so an overflow cannot wrap unseen, and a stored count never exceeds 31.

For example, ``x1``, ``x2`` and ``x3`` of thread 0 map to P with a count of 2,
and ``x4`` maps to Q with a count of 0. One group commits ``add x1``, ``add
x2``, ``mv x4, x3`` and ``add x3``. P gains one increment and three releases,
so its sum is 2 + 1 - 3 = 0 and only ``x4`` holds it. Q is released once, its
sum is -1, and Q is pushed.

A register that a speculative move has just shared cannot be freed under it.
The map entry that the move read was made by a uop older than the move, so
the uop that supersedes that entry is younger than the move and commits after
it, by which time the move's increment is in the count. A move that a flush
kills has made no increment, and so has every uop younger than it.

Count and push stages
~~~~~~~~~~~~~~~~~~~~~

The count decision takes a stage of its own after the free lists' commit
register, so a release reaches the free list two cycles after its commit
instead of one. For a commit at edge C:

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Cycle
     - Work
   * - C
     - the commit lanes leave the ROB late in the cycle and are registered in
       nh_freelist_class, as today. The RMT is written at edge C
   * - C+1
     - count stage. The committed-head advance of the lanes' popped
       destinations lands, as today. nh_refcount forms every register's sum
       from the registered lanes, writes the counts at edge C+1, and registers
       the pushes with their ranks
   * - C+2
     - push stage. nh_freelist_class writes the pushes at the tails from
       nh_refcount's push register, and the free count rises at edge C+2
   * - C+3
     - a group in R1 sees the pushed registers in the free count

We looked at the commit register stage of nh_freelist_class before choosing.
Its cycle already holds the tail add of each lane's rank, the wrap against the
partition end and the decode of four list write ports. Its
register-to-register slack in the nh_freelist unit run of ``make synth`` (+1073
ps, in the README's synthesis table) is eight to ten gate levels. The count
decision, from the index decode to a lane's push bit and its rank, is about 20
levels, and it would sit in front of the tail add. The commit lanes arrive
late in the commit cycle, which is why the free lists register them, so the
decision cannot move into that cycle either.

The committed-head advance does not depend on the counts, because it follows
the lanes that popped, so it stays in the commit register stage. The free
lists' handling of a thread flush in the cycle of a commit (see Rename, free
lists and checkpoints) is therefore unchanged. Only the push moves, and it
moves whatever the enables are.

Reference-count unit
~~~~~~~~~~~~~~~~~~~~

nh_refcount has the parameters of nh_freelist_class (``Cfg``, ``Class``,
``NumRegs``, ``NumAregs``). Its lanes come from nh_freelist_class's commit
register, so it sees them in the count stage. Its push outputs come from its
own register and are valid in the push stage, one cycle after the lanes that
caused them. ``T`` is ``Cfg.threads``, and every array over ``[4]`` is indexed
by commit lane.

.. list-table::
   :header-rows: 1
   :widths: 24 6 18 52

   * - Port
     - Dir
     - Type, width
     - Stage and meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1 each
     - reset clears every count and the push register
   * - ``lane_thread_i[4]``
     - in
     - ``thread_t``, 2
     - count stage. The committing thread of the lane
   * - ``lane_inc_i[4]``
     - in
     - 1 per lane
     - count stage. The lane committed an eliminated move of this class
       whose ``dst`` is not register 0
   * - ``lane_inc_preg_i[4]``
     - in
     - ``preg_t``, 9
     - count stage. That move's ``dst``
   * - ``lane_rel_i[4]``
     - in
     - 1 per lane
     - count stage. The lane committed a uop with a destination of this class
       whose ``old_dst`` is not register 0
   * - ``lane_rel_preg_i[4]``
     - in
     - ``preg_t``, 9
     - count stage. That uop's ``old_dst``
   * - ``push_o[4]``
     - out
     - 1 per lane
     - push stage, from a register. The lane's release freed its register.
       Of the lanes that release one freed register, only the lowest is set
   * - ``push_preg_o[4]``
     - out
     - ``preg_t``, 9
     - push stage. The freed register, ``lane_rel_preg_i`` of the lane
   * - ``push_thread_o[4]``
     - out
     - ``thread_t``, 2
     - push stage. ``lane_thread_i`` of the lane
   * - ``push_rank_o[4]``
     - out
     - 3 bits
     - push stage. The number of lower lanes of the same thread with
       ``push_o`` set, which is the lane's place after the thread's tail
   * - ``push_count_o[T]``
     - out
     - 3 bits per thread
     - push stage. The number of the thread's lanes with ``push_o`` set
   * - ``walk_start_i``
     - in
     - 1
     - the first cycle of the rebuild walk. At its edge the count of every
       register whose ``keep_i`` bit is clear is cleared. Must be set only
       while ``idle_o`` is set
   * - ``keep_i``
     - in
     - ``NumRegs`` bits
     - with ``walk_start_i``, the registers that a continuing thread's RMT
       holds. Bit 0 is not used
   * - ``idle_o``
     - out
     - 1
     - no lane in the count stage has ``lane_inc_i`` or ``lane_rel_i`` set
       and no ``push_o`` is set
   * - ``count_o[NumRegs]``
     - out
     - 5 bits per register at full size
     - the stored counts, for the harnesses and the rebuild checks. Entry 0
       is always 0

The unit has no handshake besides ``idle_o``, because the free lists accept
four pushes in every cycle. A count stored at edge N is the one that the
lanes of cycle N+1 add to, and an increment and a release of one register in
one cycle are summed, never applied one after the other. An assertion fails
when ``lane_inc_i`` or ``lane_rel_i`` names register 0 or a register at or
above ``NumRegs``.

The unit decides each count twice, on two paths that share only the decoded
lane indices, and asserts that they agree. The register path serves the
stored count. Every register matches its index against the four increment and
the four release indices, counts the matches with two small adders, and forms
its 7-bit sum. The lane path serves the push. For each lane it reads the count
of the lane's release register through a one-hot AND-OR over the registers,
compares the lane's release index with the other lanes' indices to count the
increments and releases of the same register, and forms the same sum for that
register alone. The push bit needs no second read of the register path's
result, which keeps it at about 16 gate levels before the rank.

.. list-table::
   :header-rows: 1
   :widths: 40 12 48

   * - Step
     - Levels
     - Note
   * - index decode
     - 3
     - three 3-bit predecodes per lane and an AND3 per register
   * - count of matches
     - 3
     - four bits to a 3-bit sum, for increments and releases apiece
   * - 7-bit sum
     - 7
     - count plus increments plus inverted releases, one carry-save row and
       a 7-bit adder
   * - register path, next count
     - 2
     - zero when freed, then the walk's clear, about 15 levels to the flop
   * - lane path, count read
     - 5
     - AND-OR over 288 registers after the decode, in parallel with the
       lane compares
   * - lane path, push bit
     - 1
     - sign of the lane's sum, its release valid and no lower lane with the
       same register, about 16 levels
   * - rank and thread count
     - 4
     - at most three lower lanes per rank, about 20 levels to the push
       register

These levels are counted from the structure. No synthesis run of nh_refcount
has been made yet, and ``make synth UNIT=nh_refcount`` is the run that will
give its slack.

Flushes
~~~~~~~

A branch flush restores the checkpointed map, and a thread flush copies the
RMT into the map, both as today, so a killed move leaves no trace. Neither
touches a count. The committed head and the thread-flush rule of the free
lists are unchanged, because a move pops nothing and advances nothing.

Rebuild and quota
~~~~~~~~~~~~~~~~~

A rebuild clears no pending commit work. It starts its walk only when both
classes' ``idle_o`` is set, so every count decision in flight has stored its
count and made its push before the walk resets the lists. A push that lands
after the rebuild has started moves only the old tail and free count, which
the walk resets. It writes no list entry, because the new partitions no longer
fit the old tails and the walk lists the register anyway. No thread commits
during a mode change, so the wait is at most two cycles after the last commit.
When a thread continues the counts are idle long before the mark ends, which
takes 16 cycles per continuing thread. The walk also waits for the last RMT
read to be counted (see below), so it starts at the earliest in the second
cycle after that read.

The mark reads the continuing RMTs four entries per cycle and registers each
read before counting it, because the count would otherwise follow the RMT
read in the same cycle with a read of the kept bits and the compares between
the four entries. A register held by several entries of one thread is marked
once and counted once among the registers that the thread keeps. An entry is
counted when its register is not kept yet and no lower entry of the same read
holds it, so the thread's kept count is a count of distinct registers. For
example, a read of ``x8`` to ``x11`` that finds P, Q, P and a register kept
in an earlier read counts 2. ``a_mark_once`` of nh_freelist_walk checks that
the registers newly kept in a cycle equal the entries counted, and
``a_kept_distinct`` of nh_freelist_class checks at the walk start that each
thread's kept count equals its non-zero RMT entries less the counts of the
registers they hold. The walk frees a register only when no continuing RMT
entry holds it, clears the count of every register it puts into a free list,
and keeps the counts of the registers that a continuing RMT holds. A started thread's maps go back to register 0, so every register it
held, shared or not, is freed and counted zero.

The quota counts distinct registers. A thread owns exactly its quota of
registers, each one free in its list, in flight, held by one or more of its
committed map entries (register 0 aside), or awaiting its push. After a
rebuild, a continuing thread's list therefore holds its quota less the
distinct registers its RMT holds. That is its non-zero RMT entries less the
sum of the counts of the registers it holds. For example, in SMT4 to SMT2
with thread 0 continuing and all 32 FP registers on P, P's count is 31, the
RMT holds one distinct register, and thread 0's new FP list holds 111 - 1 =
110 registers.

Register states
~~~~~~~~~~~~~~~

Every physical register other than register 0 is in exactly one of four
states. Its count must agree with the state, and these conditions replace the
three states of the ``reg_state`` property.

.. list-table::
   :header-rows: 1
   :widths: 18 46 36

   * - State
     - Register
     - Count
   * - free
     - in its thread's free list or in the reserve
     - 0
   * - in flight
     - popped by a uop that has not committed
     - 0
   * - committed
     - held by one or more committed map entries of its thread
     - the count, plus the increments and less the releases in the count
       stage, equals the entries less one
   * - awaiting push
     - held by no committed map entry, with the release that freed it in the
       count stage or in the push stage
     - in the count stage, the count plus the pending increments less the
       releases is -1. In the push stage it is 0

For example, ``add x1; add x1`` in one group pops P and Q, and P is in flight
until the first ``add`` commits. If both commit at edge C, the RMT holds Q
from C on and P is never committed. P's release is in the count stage in C+1
with a sum of -1, so P is awaiting push in C+1 and C+2 and free from C+3.

What moves with the push
~~~~~~~~~~~~~~~~~~~~~~~~

The push lands a cycle later in every configuration, elimination enabled or
not. These rules and checks move with it:

* a superseded register is awaiting its push for the two cycles after its
  commit, not one, in the quota (see Threads, partitions and caps) and in the
  ``reg_state`` harness and its SVA twin;
* the rebuild waits for the count and push stages instead of clearing the
  pending push (design review rows TM-7 and ME-1);
* nh_freelist_class's pool-conservation, pending-push and walk assertions
  count the pushes from nh_refcount's push register;
* a group can use a released register one cycle later, which lowers only the
  throughput of a thread whose free list is nearly empty.

The committed-head advance and the thread-flush rule do not move, and the
top-level ports see no change in the timing of commits or flushes. The test
mirror's rule that a take counts only in the next cycle still holds, because a
register now reaches the list later. The test that fills a list to its quota
(``commit_release_flush``) passes with the later push. The rename unit
testbench's drain had to wait four cycles after the last commit rather than
three, because it samples the free count before the edge that takes the push
in.

Store buffer
------------

The SB is one pool of 16 slots shared by the threads. Each slot holds its
thread, address, data, byte mask, a mode bit (sync or region), its state
(waiting, sent as a miss, performed) and a retain bit. A 16x16 age matrix
gives program order among a thread's slots. Stores enter at
commit, one per cycle, into any free slot while the thread is under its SB
cap, and leave in program order per thread.

A second 16x16 matrix, the block matrix, holds for each slot the older entries
that must perform before it may be sent. Its row is written once, when the
store enters, from the store's mode and a compare of its doubleword address and
byte mask with every slot of its thread. After that the send logic only masks
each row with the unperformed slots and never compares addresses.

Each thread has a committed region flag. The begin marker sets it at commit,
and the end marker, a fence, AMO, LR, SC or a trap clears it. On entry a store
copies the flag into its mode bit, forced to sync when the thread's drain
policy is DRAIN_STRICT. Under DRAIN_REGION_RETAIN a region store also gets its
retain bit set on entry. Region end clears the retain bit in every slot of the
thread, performed or not.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Rule
     - Behaviour
   * - Sync entry
     - sent once every older entry of its thread has performed
   * - Region entry
     - sent once no older entry of its thread is an unperformed sync entry or
       an unperformed entry whose bytes overlap it
   * - Store port
     - one request per cycle, chosen in the cycle before and driven from a
       register. Threads take turns round robin, and the oldest eligible entry
       of the chosen thread goes first
   * - Answer
     - in the same cycle. Hit performs the store. Miss hands it to the cache,
       which performs it later and reports done by slot. Retry leaves it
       waiting
   * - Leaving
     - at the end of every cycle, each performed entry without its retain bit
       whose older entries of its thread are all performed and without retain
       bits leaves, all together
   * - Retained entry
     - stays as a forwarding source until its region ends, an AMO or SC of its
       thread writes the cache, a committing store needs its slot, or its
       thread is quiesced
   * - Fence, AMO, LR, SC
     - commit, or are selected, only when every SB entry of the thread has
       performed
   * - Trap
     - the flush and redirect wait until every SB entry of the thread has
       performed
   * - Policy change
     - taken from the live configuration in every cycle that the thread
       starts outside a region, and in the cycle its region ends

The request on ``st_req_o`` comes from a register, so the store sent in cycle
N+1 is chosen in cycle N. The choice reads the slot state at the start of N and
the answer to the request of N, which arrives late in N. It does not see a done
of cycle N. This gives the following timing:

* A store that enters the SB at the end of cycle N can be sent from N+2, the
  cycle after its commit report.
* After a hit in cycle N, the next eligible store, including one that waited
  only for the store that hit, can be sent in N+1. A run of hitting stores of one thread
  therefore leaves one per cycle, in STRICT as in REGION, provided its SB cap
  is at least 4. A store committed in cycle N leaves at the end of N+3 at the
  earliest, so with a cap of 3 the thread commits three stores in four
  cycles.
* A miss in cycle N keeps the stores that wait on it waiting, and a retried
  store can be sent again in N+1.
* A done in cycle N counts as performed from N+1, and the stores it unblocks can
  be sent from N+2.

"Oldest eligible" in the rules above is meant as the choice sees it. Every
performed entry, by a hit or by a done, leaves at the end of the cycle after it
performed, unless it is retained or an older entry of its thread stays.

To keep the answer off the long path, we prepare the choice from registered
state for every answer. The thread of the request in flight comes last in the
round robin, so if any other thread has an eligible entry, that pick does not
depend on the answer. Otherwise we prepare three picks for the request's own
thread: the oldest eligible entry if the request hits (stores that waited only
for it included), if it misses (the request and the stores behind it left out),
and if it is retried (the request itself included). The answer selects one of
them, and the slot's address, mask and data are registered with it.

The LQ is told of one perform per cycle (``perform_o``). When a hit
and a done come in the same cycle, both slots count as performed from the next
cycle, the hit is reported first and the done in the next cycle. The request
chosen for that next cycle is dropped, so that no hit meets the held report, and
the choice is made again for the cycle after. A done that comes while a report
is held is itself held for one cycle in the same way, so no request goes out
while a done report is held, and requests resume after the first cycle without a
done.

A committing store that finds no room (its thread at its cap, or the pool full)
releases one retained entry. If the thread is at its cap, that is its own oldest
entry when retained and performed. If the pool is full and the thread is under
its cap, it is again the thread's own oldest entry when retained and performed,
and otherwise the retained, performed head of another thread in the
lowest-numbered slot. The SB keeps no age across threads, so that head need not
be the oldest retained entry. The released entry leaves at the end of
that cycle and the store takes its slot at the same clock edge. (The store-buffer
pipeline model lets the store enter one cycle later, so it does not check this
same-edge reuse.) A thread's commit stalls on a full
SB only when it finds no free or releasable slot. That event is what the
SB-stall counter counts.

A store and a marker of one thread can commit in the same cycle, the marker
last. The store takes the flag as it was before the marker. A region end in the
same cycle also clears the new store's retain bit. Because the policy is also
taken in the cycle of a begin marker, a new policy governs the whole region
that the marker opens. The store of that cycle is a sync store under either
policy.

A region end committed in cycle N (an end marker, fence, AMO, LR or SC) or a
trap flush in N clears the thread's retain bits at the end of N. A performed
entry that was retained can still forward in N+1 and leaves at the end of N+1,
or later if an older entry of its thread has not yet performed. A store that
commits in N can still release it and take its slot at the end of N, because
the room signals of N come from the state before the region end. Otherwise the
entry is neither free nor releasable in N+1, and its slot is free from the
cycle after it leaves.

An AMO or SC writes the cache before it commits, so its thread's entries are
dropped at the write rather than at the region end. When the cache reports the
write of an AMO or SC of thread T on the atomic-write port (``atomic_wr_i``) in
cycle N, no search by T in N or any later cycle finds a performed entry of T.
The entries lose their retain bits at the end of N and leave at the end of
N+1. A load of T that searched before N has its answer by N, and if it used
that answer the LQ marks it (see Snoop and the TSO rule). For example, with
``sd A`` retained and ``amoadd.d x2, x1, (A)`` written in cycle N, a ``ld A``
that searches in N or later finds nothing in the SB and reads the AMO's result
from the cache.

The write report comes too late in its cycle to enter the search. In N we drop
T's performed entries from the finished answer, which can then only report an
unperformed overlapping entry, and there is none because the atomic waited for
every entry of T to perform. From N+1 a stale bit per slot, set at the write,
keeps the entries out of the search until they leave.

The store from the SQ head arrives late in its cycle, behind the commit pick.
So for every thread we prepare, from the slot state alone, the slot its store
would take (free or released), the age row it would write and its mode and
retain bits, and the arriving store only selects its thread's set. The byte
compare for its block row is the one address-dependent step left in the entry
cycle.

The commit pick in turn waits on the SB's room and drain signals. To keep them
short, four summaries are computed from the next slot state at the end of each
cycle and held in flops: whether any slot is free, whether any slot is
releasable, whether each thread's oldest entry is releasable, and whether each
thread is drained. They equal what the slot state would give in the cycle they
are used, so no answer changes timing. The room signal to commit is then only
the cap compare and an OR of these flops.

The committing store, the markers and the traps of the cycle arrive too late to
build the next slot state from. A released entry is always the head of its
thread, and a thread whose head is retained has no other entry leaving in that
cycle. So for every thread we prepare both outcomes from the slot state and the
answers of the cycle: whether the thread keeps a releasable head if its head is
not released, and whether its second entry becomes a releasable head if it is.
The store only picks between them, and a region end of the cycle clears the
result. Whether a slot stays free comes from the number of slots that are free
after the cycle's leaves (none, one, or two or more) and whether the store takes
one of them.

An example under DRAIN_REGION. Thread 0 commits ``begin; sd A; sd B; sd A';
end; sd F``, where A misses and B hits. A is sent and answered miss. B, a region
store to another line, is sent next and performs. A', which overlaps A, waits.
The end marker clears the flag. F, a sync store, waits for everything. When A's
done arrives, A and B leave in the same cycle, A' is sent, and after it F.
Another core that sees F therefore sees A', B and A.

The same program under DRAIN_REGION_RETAIN keeps B after it performs, because
its retain bit is set. A load of B's line forwards from it. The end marker
clears every retain bit of the thread, including A's, so A leaves as soon as it
performs, even though it performs after the region has ended.

Commit
------

Commit looks at the oldest four entries of every active thread and takes up to
four completed uops per cycle, filling from a rotating first thread. At most one
store and one region marker commit per cycle, and a marker is the last uop
committed in its cycle. A commit releases the old mapping, writes the RMT, frees
the ROB and LQ entries and moves a store from the SQ head into the SB. A store
that finds no SB room stops its thread's commit for that cycle.

With move elimination, a commit releases the old mapping to the reference
counts, which free it only when no committed mapping of the thread holds it
any more. An eliminated move's ROB entry is complete from D, so the move
commits when it reaches the head, and its commit slot carries the shared
register as its physical destination.

AMO, LR and SC are executed by the execution model in the shared L1 as
variable-latency uops on int2. They are serializing: they are selected only when
they are the oldest uop of their thread and every SB entry of the thread has
performed. The cache reports each AMO or SC write on the atomic-write port.

Nothing of a thread commits behind its AMO or SC in the same cycle. The
atomic-write report can arrive in the cycle after the atomic's result, and a
younger load of the same thread that read the line before the write must still
be in the ROB when the LQ marks it. For example, ``amomin.d s7, s0, (t4)``
followed by ``lbu x4, 2(t4)``: the load may read the line early, the report
marks it one cycle later, and the thread is flushed from the load when it
reaches the head. The cost is at most one commit cycle per AMO or SC.

ROB partitions and pointers
~~~~~~~~~~~~~~~~~~~~~~~~~~~

ROB indices are global. Entry ``i`` sits in payload bank ``i mod 4`` at row
``i / 4``, and thread ``t`` owns the entries from ``t`` times the partition size
on (0 to 191 in SMT1, 96 to 191 for thread 1 in SMT2, 48 to 95 for thread 1 in
SMT4). A partition is therefore a whole number of rows (48, 24 or 12). Each
thread keeps its head and tail as global indices, and a count of the entries it
holds. The count, not a compare of head and tail, tells a full partition from an
empty one, so a thread can fill its whole partition and no entry is kept in
reserve. Every unit that orders two ROB indices of a thread does so by their
distance from the thread's head, which is unambiguous for live entries also in
a full partition.

Beside each head we keep the two rows that follow it in the partition, and
beside each tail the one row that follows it, already wrapped. Commit and
allocation move a pointer by at most four entries, so the new pointer is the
two bank bits plus the step, on the kept row picked by the carry. The kept rows
move on by one wrapped increment of a flop, so no pointer is added to and
compared with the end of its partition on the commit or allocation paths. For
example, in SMT4 thread 1 owns rows 12 to 23. With its head at entry 94 (row 23,
bank 2) the kept rows are 12 and 13, and three commits move the head to entry
49 (row 12, bank 1).

The partition geometry is registered from the live mode. The first and last
rows of each thread's partition, and the rows that follow the first, are
constants for every mode, and the mode only selects among them. The mode only
changes while every thread is empty and stopped, and on the edge where a new
geometry takes effect every thread's head and tail are placed at the first
entry of its new partition. No pointer is outside its thread's partition in any cycle. The
repartition pulse from nh_reconfig, which comes later, places them there again.

The payload sits in four RAM banks of 48 rows. Commit reads it through a window
of one register per thread and bank, which holds the thread's next entry in
that bank. Every cycle each bank reads one row, for the first thread from the
commit pointer whose register is empty or, failing that, whose register is full
and whose next entry in the bank is dispatched. The read data stands in for an
empty register in the cycle it arrives. An entry is read only once it has been
written at dispatch, which is the cycle after its allocation.

The done, exception and mispredict flags of each thread's four oldest entries
are also kept in registers. They are written from the next state of the eight
entries from the head, one row in each bank, so commit and the head's flush
requests read four registers rather than index the 192 entries by the head.

Status outputs
~~~~~~~~~~~~~~

``rob_head_o``, ``rob_empty_o`` and ``rob_avail_o`` show the pointers of the
current cycle, and ``rob_avail_o`` is net of the allocation of the cycle,
counted before that cycle's flush as the rename pipeline describes. Two
outputs are computed from the state at the start of the previous cycle and
registered, because each searches every entry of the thread:

* ``rob_store_pending_o`` is high while the thread holds a store, AMO or SC. It
  is also raised by an allocation or dispatch of the thread, because the op of a
  uop is only known at dispatch. nh_reconfig reads it only for a thread whose
  rename is stopped, where no store can enter, so one cycle of lag can only keep
  it high one cycle after the last store has committed.
* ``rob_ord_valid_o`` and ``rob_ord_idx_o`` show the oldest load, fence or
  atomic of the thread that has not completed. A cycle old, the entry shown can
  only be older than the true one (it may have completed in the last cycle), so
  nh_lq may mark a load that did not need it but never misses one. An entry
  shown that a flush has removed lies at or past the new tail and reads as
  younger than every live load.

Recovery
--------

nh_recover takes mispredicts from the two branch ports and thread flushes from
the ROB head (exception, memory-order violation, snoop) and from nh_reconfig.
Each flush keeps the reason of its request (``REASON_MISPREDICT``,
``REASON_EXCEPTION``, ``REASON_ORDER``, ``REASON_SNOOP`` or
``REASON_RECONFIG``), and the two memory-order reasons are handled alike. It
keeps one pending-flush register per thread, holding that thread's oldest
request, and services two of them per cycle on different threads, lowest
pending thread first after a rotating pointer. A thread flush replaces a pending
branch flush of the same thread. The ROB does not commit a mispredicted branch or
a marked load until its flush has been taken.

A branch flush restores the checkpoint. A thread flush copies the RMT into the
map table, sets the free-list head to the committed head, empties the thread's
ROB, LQ and SQ, frees its checkpoints and clears its shadows. SB entries are
never flushed. A memory-order flush is taken as soon as it is serviced. An
exception at the ROB head holds the thread flush and redirect until every SB
entry of that thread has performed, because a trap ends the region and the
handler must see the region's stores performed.

In the ROB, a thread flush moves the thread's tail back to its head as it
stands after the commits of the cycle, and a branch flush moves the tail to the
entry after the branch and sets the count to the branch's distance from the
head plus one, less the commits of the cycle. Rename allocates nothing for the
flushed thread in that cycle. The thread's commit window is emptied and
refills from the payload RAM from the next cycle on.

Beside the flush outputs, nh_recover registers a per-thread copy of the same
flushes from the same next state: whether the thread is flushed, whether it is
a thread flush, and the flushed checkpoint as a one-hot mask (all ones for a
thread flush). Rename uses this copy for its offer to the front end, its R2
kill and its checkpoint frees, so these checks start at flops with a small
load rather than at the widely loaded flush bus. A checkpoint younger than the
flushed one is found from rename's own masks in the flush cycle, which
includes a checkpoint taken in R2 in the cycle before.

A thread flush never meets a commit of its thread. Every thread flush is asked
for by the ROB head, whose request stops the thread's commit from the cycle it
is raised, and nh_recover sends it on ``flush_o`` three cycles later at the
earliest. The thread's last commit is therefore at least four cycles before
its flush, and the free lists' handling of a thread flush in the cycle of a
commit (see Rename, free lists and checkpoints) is never reached in the block.
The lists still handle it, and their formal harness, whose flushes are free
stimulus, can drive it.

For example, mispredicts on threads 0, 1 and 2 and a violation on thread 3 in
one cycle are all latched. Two of them are serviced in that cycle and the other
two in the next, and none of the four threads commits past its flush point in
between.

Reconfiguration
---------------

APB writes land in shadow registers. A write of 1 to NH_COMMIT starts
nh_reconfig, which compares the shadow with the live configuration. A change of
SMT mode affects every thread active before or after. A cap change affects only
its thread, and only while that thread is active in the mode. It is a change of
the clamped cap, so a write that leaves the clamped cap as it is stops nothing.
A thread outside the mode has no partition in use, so its new cap is taken
without stopping it.
A scheduling-policy change applies at once, and a drain-policy
change is handed to nh_sb, which applies it at the thread's next region
boundary.

For each affected thread, nh_reconfig stops rename and lets commit run. The
thread's groups can still be taken in the cycle of the accepted NH_COMMIT
access and in the next one, and none after that. Four cycles after the stop
and after the thread's last store commit, the rename
pipeline has emptied into the ROB, and if no store is left in the ROB the
thread is flushed from its ROB head at that point. Its SB entries need not have
performed, because they hold committed stores only. A store that stays in the
ROB does not hold the change up: once no store of the thread has committed for
16 cycles (at the ports, 15 cycles after the last store's commit report, which
comes a cycle after its commit) and every SB entry of the thread has performed,
the thread is flushed from its ROB head, uncommitted stores included. In both
cases its front end is redirected to the oldest flushed uop. An AMO or SC at the ROB
head completes before the flush, because the ROB does not track whether it has
issued and its cache write must not be made twice. Its write is a store, so the
bound below counts from it. An LR is flushed like any load. nh_reconfig then waits until every
SB entry of the thread has performed again and releases its retained entries.

A thread whose ROB holds no uop when its flush is due (the flush point) is not
flushed, and nothing for it appears on ``flush_o``. Such a flush would kill
nothing and name no uop, so there is no tag to redirect the front end to. The
front end keeps the group it offers, which is still the thread's next uop
because rename has taken nothing since the stop, and the thread takes it after
the restart in its new partition. This covers a finished thread, a thread whose
uops all committed before the flush point, and a thread whose last uop was an
AMO or SC that completed at the head. A thread that holds a uop at that point
is flushed once, with ``REASON_RECONFIG``, unless its head raises an exception
or memory-order flush first, which then takes its place.

Once every affected thread has drained, nh_reconfig rebuilds partitions and
caps and, on a mode change, the free lists from the surviving RMTs at four
registers per class per cycle (72 cycles for 287 registers). It resets the maps
of started threads to register 0, clears their region flags and applies their
pending drain policy, and restarts the threads. Continuing threads keep their
region flag. Unaffected threads rename and commit
throughout. NH_STATUS shows busy from NH_COMMIT until the restart, then done.

The walk waits until the reference counts of both classes have no decision or
push in flight, which is at most two cycles after the last commit and is over
before the mark ends whenever a thread continues. It also waits for the last
RMT read of the mark to be counted, one cycle after the read.

With move elimination, a continuing thread's new list holds its quota less the
distinct registers its RMT holds (see Move elimination). NH_MOVE_CTRL applies
at NH_COMMIT like NH_MDP_CTRL and affects no thread.

The whole change must end within 256 cycles of the later of NH_COMMIT and the
last affected store performing.

For example, take SMT4 to SMT2 with thread 2 inside a retaining region that
fills its four slots. Every partition changes, so all four threads stop
renaming, and each one that still holds uops is flushed after its stores stop
committing. Thread 2's retained entries are released once all have performed,
the free lists are rebuilt for two threads, and threads 0 and 1 restart in
their new, larger partitions. Only a cap change leaves other threads running.
A ROB cap change of thread 3 stops thread 3 alone, while threads 0 to 2 keep
renaming and committing.

Reset
-----

``rst_ni`` is asynchronous on assertion and must be released synchronously to
``clk_i`` by the integration. There is one clock domain, so a reset always
resets the whole block. It clears every valid bit, pointer, flag, counter and
state machine, puts the shadow registers at their reset values (SMT1,
DRAIN_STRICT for every thread, ROUND_ROBIN, caps 0, every enable clear), and
leaves RAM contents undefined because nothing reads an entry whose valid bit is
clear.

After reset the same rebuild as for a reconfiguration runs for the default
configuration. While ``rst_ni`` is low and during that build, no port accepts a
transfer: no group is taken, nothing issues, no commit, flush, load request or
store request is driven, and results, fills, dones, invalidations and atomic
writes are ignored. PREADY is low while ``rst_ni`` is low, so no APB transfer
completes in reset. During the build the
APB port works, NH_STATUS reads busy, and a write to NH_COMMIT is refused like
any commit while busy.

The first cycle after the build ends, dispatch may take a group, and an APB
access in the first cycle after ``rst_ni`` rises completes normally: a read
returns the reset value and a write to a shadow register is stored.

Targets
-------

The requirements set these targets. Each is measured by ``make test``, which
reports the measured figure beside the target.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Target
     - Condition
   * - 4 renames and 4 commits per cycle on one thread
     - independent integer streams, no misses, at most three integer uops
       per group
   * - at least 3.6 commits per cycle in aggregate
     - SMT4, same streams on every thread
   * - at least 50% fewer SB-full stall cycles in DRAIN_REGION than in
       DRAIN_STRICT
     - SMT1, store kernels in regions, one store in five missing for 150
       cycles
   * - mode change within 256 cycles of the last affected store performing
     - any reconfiguration
   * - no unaffected thread with ready work goes 32 cycles without a commit
     - during a reconfiguration and under a store-miss load on other threads
   * - a replayed dependent reissues no later than R+3
     - the dependent is the oldest ready uop on its port

Drain-rule models
-----------------

Before the SB's region logic was written, we model-checked the drain rules in
rumur with two models, and for its planned speculative logic we added a
third. ``make model`` (``make -C model``) runs all three. Each must finish
within five minutes, and a run that times out fails. The last run of
``make model`` gave these figures, with the machine at a load of about 15 on
its 8 cores.

.. list-table::
   :header-rows: 1
   :widths: 30 25 25 20

   * - Model
     - States
     - Rules fired
     - Time
   * - ``nh_drain``
     - 575,762
     - 2,503,303
     - 17 s
   * - ``nh_sb_pipe``
     - 308,762
     - 3,991,030
     - 40 s
   * - ``nh_spec_store``
     - 86,466
     - 453,379
     - 7 s

``nh_drain`` is the protocol model. It has two cores of two threads each, three
addresses (data D, flag F and a back flag B), a three-slot SB per core with a
per-thread cap of two, per-core caches with invalid, shared and modified lines,
a directory, and invalidation and done messages. A message that its receiver
does not expect (a done for a slot not sent as a miss, an invalidation outside
a transaction) is an error. Thread 0 of core 0 runs ``begin; sd D=3; sd D=1; sd
B=2; region end; sd F=1; ld B; ld D``, where the region end is an end marker, a
fence or a trap. Thread 1 of core 0 runs ``ld F; ld D`` and, if it saw F=1,
``sd D=2; sd B=1``. Thread 0 of core 1 runs ``ld F; ld D``. Loads execute out of
order, forward from the SQ and the SB, and are snooped. It checks:

* ownership: at most one core holds a line modified, and a store performs only
  with the line modified;
* data: a thread that sees F=1 sees the region's final D, and a thread that
  sees B=1 sees D=2;
* order: a sync store performs after every older store of its thread,
  overlapping stores perform in program order, and a fence or trap waits for
  every older store (checked against a program-order history, not the SB);
* no store is lost or performed twice, and no entry leaves unperformed;
* retained entries exist only inside a region of their thread;
* deadlock: no state is stuck short of every program ending with the SB
  empty. Every transition of this model makes progress, so this also rules
  out a livelock.

``nh_sb_pipe`` is the cycle model of the SB. One rule is one clock, with the
slot table, age and block matrices, cache holding table, store request register
and its one-hot slot copy, held done report, round-robin pointer, region flags,
retain bits and quiesce state as registers. Each clock takes a committing store
and its line, a marker, the cache status and one done. The status is free in
every cycle, also when no request is on the port, where the SB must ignore it.

The request for the next clock is chosen the way the RTL chooses it, from the
state at the start of the clock and that clock's status. Other threads with an
eligible entry go first in round-robin order. Failing those, the request's own
thread takes its hit, miss or retry candidate, as picked by the status. A done
performs its slot at once. When it meets a hit or a report already held, its
report is held for a clock and the request chosen in that clock is dropped.
Thread 0 runs ``begin; sd; sd; region end; sd`` and thread 1 ``sd; begin; sd;
end``, with one quiesce at any point of the run. The two start configurations
are DRAIN_REGION_RETAIN with an end marker as the region end of thread 0, and
DRAIN_REGION with a fence. It checks:

* the same order rules, against a program-order history the cache side keeps;
* that every store performs exactly once and no entry leaves unperformed. A
  slot counts as performed exactly when the cache has performed its store, so
  a dropped request can never perform a slot;
* that the cache and the SB agree on which slots the cache holds, and that
  the cache sends no done for a slot it does not hold;
* that a registered request names a waiting slot of its thread and line whose
  blockers have all performed, and that the one-hot copy is set exactly when
  the request is valid;
* that no hit comes while a done report is held, and that a held report names
  a slot that is still valid and performed;
* that a thread with an eligible entry is never passed over twice by a
  registered request of another thread;
* back to back: after a hit, with no other thread eligible and no done held,
  the next request is the oldest store of the thread that waited only for the
  hit;
* that the port is never left idle while an entry other than the request is
  eligible, unless a done is held. Since the choice reads only the state at the
  start of the clock, a store that enters at edge N is requested in N+2 at the
  earliest;
* that the oldest unperformed entry of a thread is always eligible, named by
  the request or held by the cache;
* that retained entries are region stores inside a region of their thread;
* that a quiesce ends with no entry of its thread left.

``nh_spec_store`` is the protocol model of speculative sync-store reordering.
Core 0 runs two threads. Core 1 runs no program and is stood for by an agent
that at any time reads a line, which takes it shared and leaves core 0 with a
shared copy, or takes a line to write it, which invalidates core 0. The agent
writes a line back with its value unchanged. Thread 0 runs ``sd D=1; sd F=1;
sd B=1; sd B=2; fence`` under an SB cap of three, so the fourth store waits for
a slot and then overlaps B=1, and thread 1 runs ``ld B; ld F; sd B=2``. The SB
has four slots. In the second start configuration D=1 and B=1 are region
stores, so F=1 may be sent speculatively past D=1, and B=1 must wait for F=1
to be released.

Every thread is enabled. The SB sends, releases, kills and holds by the rules
of the Speculative sync-store reordering section, and keeps the hold as the
RTL will, a flag and a slot per thread. The cache keeps each speculative write
apart from the line's visible value and discards it before any access of the
agent, of the other core or of the other thread uses the line, whether that
access then hits or misses. The other thread's loads are compared at a
speculative perform and not at a release. The SB releases in the cycle after
the perform that allows it and the cache cannot kill in that cycle, while a
kill in the cycle of the perform is the same as one just before it. The model
therefore releases in the step of the perform. It checks:

* order over visibility: a store becomes visible at an ordinary perform or at
  its release, and sync stores and overlapping stores become visible in
  program order (against a program-order history);
* that no store becomes visible twice or is lost, and that no entry leaves
  before its store is visible;
* that a fence commits only after every older store of its thread is visible;
* that the cache and the SB agree on which slots hold speculative writes, that
  a kill names only a slot that has performed speculatively, and that a
  release names only a write that the cache still holds;
* that region entries are never sent speculatively;
* that no state holds an entry that should have been released;
* that the held entry a kill records, or keeps while the thread is held, is
  the thread's oldest store that is not visible, and that it has not
  performed, speculatively or not;
* that a thread that sees either value of B then sees F=1;
* progress as safety: no speculative send while the held entry is not yet
  visible, and a ghost count of a thread's kills while its oldest store that
  is not visible stays the same never exceeds the bound of the cap less one
  (two);
* deadlock: every state has either finished or lets some rule other than the
  agent's fire. The agent can always move, so rumur's own deadlock search
  cannot fail in this model.

What they leave out
~~~~~~~~~~~~~~~~~~~

The models were cut down until they finished in time on a loaded machine.

* Thread 1 of core 1 in ``nh_drain`` runs no program. It only added
  interleavings of loads that core 0 thread 1 already covers.
* No AMO, LR or SC, so the atomic-write port is not modeled.
* Every access is a whole word, so partial overlap and failed forwards are not
  modeled.
* The caches never evict, and the directory handles a request and its data in
  one step. Because of that, the model cannot show what the stale bits guard
  against, and that rule is left to directed tests.
* The cache answers retry to a store whose line has a miss outstanding, and a
  retry changes nothing, so it is not a transition of ``nh_drain``.
* Reconfiguration appears only as the quiesce of ``nh_sb_pipe``, which has one
  core, three slots with a cap of two per thread, two lines and no loads.
* ``nh_sb_pipe`` keeps one drain policy per run, so a policy change at a
  region boundary is left to directed tests, and DRAIN_STRICT is covered by
  ``nh_drain`` only.
* Retry can repeat forever in ``nh_sb_pipe``, so its progress is shown by the
  idle-port, back-to-back and oldest-entry checks rather than by a deadlock
  search.
* With two threads, putting the request's own thread last already makes the
  threads take turns, so the round-robin pointer matters only after a clock
  without a request. A copy of ``nh_sb_pipe`` whose pointer never moves still
  passes. The order among three or four threads is left to the unit tests.
* ``nh_sb_pipe`` computes room from the slot state. The eviction and drain
  summaries, ``can_accept_o`` and the late committing store are not modeled,
  and a store that needs a release enters a cycle later than in the RTL.
* The SB cap of two in ``nh_sb_pipe`` is below the cap of four that a stream
  of hitting stores needs for one store per cycle, so the model checks that
  the next store is requested right after a hit but not the stream rate.
* The request carries its slot, thread and line. Byte masks, data and the
  perform reports to the LQ, other than the held one, are not modeled.
* ``nh_sb_pipe`` has no speculation. ``nh_spec_store`` works in message-level
  steps, so the rules of speculation that are stated in cycles are not
  modeled: the kill reported in the cycle of its discard and taken at its end,
  the writing thread's own read in the kill cycle, a read in the release cycle
  that must see the released write, the request chosen in the kill cycle and
  dropped, a done and a kill of different slots in one cycle, the accesses
  served without a write in the cycle it is made, the hit pick, and the kill
  timed against an invalidation or atomic write. These cases are left to
  directed tests.
* Because the release is made in the step of the perform, no entry is ever
  due for release when a kill comes. The oldest entry that has not performed
  is then always the oldest that is not visible, which the model checks at
  every kill, so it cannot tell the two apart. Under the rules of the
  Speculative sync-store reordering section they differ in the release cycle
  of the oldest entry, and the rules hold the oldest entry that has not
  performed.
* Core 1 of ``nh_spec_store`` runs no loads. In an earlier version of the
  model an observer of two loads there took it from about 120,000 states to
  2.2 million, close to the time limit, so TSO against another core is
  checked through the visibility order alone.
* The loads of the speculating thread are not modeled, so its own reads of
  its speculative bytes and forwarding from a speculatively performed entry
  are not checked. Forwarding is in ``nh_drain``.
* Every access is a whole line, so a thread holds at most one speculative
  write per line. Two speculative writes on one line, a normal store of the
  writing thread kept on a line beside its speculative writes, and partial
  overlap are not modeled.
* Eviction is not a rule of its own. Its effect on core 0, the kill, the
  invalidation snoop and the line's loss, is that of the agent's write.
* Thread 1 has one store, so it never speculates, and two threads that kill
  each other's speculative writes are not modeled. The enables never change,
  and reset, which discards without a report, is not modeled.
* Thread 0 takes slots 0 to 2 in turn and thread 1 slot 3, so the pool never
  fills. Retained entries and the release of another thread's slot are left
  to ``nh_drain``, and ``nh_spec_store`` has no DRAIN_REGION_RETAIN. The
  markers take no program slot, and the model sets each store's mode bit
  directly.
* A done arrives in the step in which the line arrives, and retry is not a
  transition, as in ``nh_drain``, so a retried older entry keeping younger
  candidates waiting appears only as a send that cannot fire while the line is
  busy. There is no reconfiguration, so sends during a quiesce are not
  modeled. The counters and the release and kill masks are not modeled.

What they found and what we decided
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Three review fixes were confirmed by removing each from a copy of
``nh_drain`` (``make -C model counterexamples``, whose copies *Verification*
lists under Drain-rule models). Without the per-slot retain bit, a store that
performs after its region ended stays retained. Without snooping every
forward, a load that forwarded from an unperformed store commits old data.
Without the trap wait, a trap redirects ahead of a missing region store.

Writing the models also forced these decisions, which the RTL follows:

* Performed entries leave all together at the end of the cycle, not one per
  cycle. A performed entry that lingered after the sync store behind it had
  performed could forward data that another core has since overwritten.
* A committing store with no room releases a retained entry as described
  above, including another thread's when the pool is full. Otherwise a thread
  in a long region could hold slots that another thread needs.
* A retried entry goes back in line, and the round-robin pointer still moves
  to the other thread. When its thread is served again, the oldest eligible
  entry, usually the same one, goes first.
* A quiesce waits for every entry performed, clears the thread's retain bits
  in the next cycle, and reports done once the entries have left.

Modeling the registered store request added the rules below. They follow the
store buffer's description above and were not compared with the RTL.

* After a retry, another thread with an eligible entry goes first. Otherwise
  the retry candidate, the oldest eligible entry of the thread with the
  retried one included, is requested in the next clock.
* The one-hot slot copy of the request is cleared together with its valid
  bit, and a status counts only with a valid request. In a copy of the model
  that kept the slot across a dropped request and took the status without the
  valid bit, the clock after a hit that met a done performed a slot that was
  never sent.
* A dropped request passes no thread over. Each held done costs one request
  clock, and requests resume in the first clock without a done.
* The back-to-back rule is stated from the state and the status, not from the
  choice. Stated from the choice it could not fail, and with the hit candidate
  built like the miss candidate a hitting thread would send only every second
  clock.

The first version of ``nh_spec_store``, whose fourth store was ``sd D=2``,
released in a step of its own after the perform that allowed it. With thread 0
at ``sd D=1`` (miss) and ``sd F=1`` and ``sd B=1`` sent speculatively as
misses, D=1 performed, ``sd D=2`` entered and performed speculatively and was
killed by thread 1's load of D, which held the thread on F=1. F=1 and B=1 then
performed speculatively and were killed before their release, which made
three kills against one oldest store. This is why the kill bound of the
Speculative sync-store reordering section rests on the release coming in the
first cycle. Writing the model also settled several of that section's rules:
the overlap test, the held entry and the end of its hold, a second kill while
held, the speculative perform of a request whose older stores performed while
it waited for its line, speculative candidates in the oldest-first rule, the
kill by a load of another thread that forwards, and the kill counter counting
slots. The tests built from its traces are listed in *Verification*, Planned
speculative tests.

Directed tests from the models
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each counterexample the models produced is a directed test for the testbench.

.. list-table::
   :header-rows: 1
   :widths: 20 45 35

   * - Test
     - Stimulus
     - Expected
   * - sb_retain_late_perform
     - DRAIN_REGION_RETAIN. ``begin; sd D`` (miss) ``; end; sd F=1``, done for
       D after the end marker commits. Another thread then writes D=2 and
       B=1, and this thread runs ``ld B; ld D``.
     - D leaves in the cycle after it performs. ``ld D`` returns 2 whenever
       ``ld B`` returns 1. No entry of the thread remains once F has performed.
   * - lq_forward_snoop
     - ``sd D=1; ...; ld B`` (miss) ``; ld D`` with ``ld D`` forwarding from
       the SQ. The store performs, another thread on the same core writes D=2
       and then B=1, and then B's miss returns.
     - ``ld D`` is marked when D=2 performs, flushed at the head and commits
       2.
   * - sb_trap_waits
     - ``begin; sd D`` (miss) ``;`` then a load that faults
     - The flush and redirect come only after D's done. No store of the thread
       performs after the redirect.
   * - sb_leave_together
     - DRAIN_REGION. ``begin; sd X`` (miss) ``; sd D`` (hit) ``; end; sd F``,
       done for X 20 cycles later
     - X and D leave in the same cycle, and F is sent no earlier than the next
       cycle.
   * - sb_release_other_thread
     - SMT2, SB caps of 12 for both threads. Thread 0 fills 12 retained
       slots inside a region, then thread 1 commits 8 plain stores.
     - Thread 1's first four stores take the free slots. Each of the last four
       releases thread 0's oldest retained entry and takes its slot in the same
       cycle.

Planned work
------------

Speculative sync-store reordering is specified below but is not built in this
release. nh_sb has no speculative bit, overlap matrix, release or kill, the
block has no ``st_release_o`` or ``st_kill_i`` port and no ``spec`` field in
``nh_st_req_t``, and nh_regs refuses NH_SPEC_CTRL and the NH_CNT_SPEC counters
with PSLVERR. Everywhere else in this specification an SB entry performs only
by an ordinary hit or done. The drain model ``nh_spec_store`` (see Drain-rule
models) checks the rules of this section.

Speculative sync-store reordering
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A sync entry waits for every older entry of its thread, so under TSO one store
miss holds up every store behind it. With speculative sync-store reordering the
SB may write a sync entry into the cache before its older entries have
performed. A sync store that hits then no longer waits behind the miss, and one
that misses starts its line fetch at once. The cache keeps such a speculative
write hidden from every agent other than the writing thread until the SB
releases it, which happens once every older store of the thread has performed.
If another agent needs the line first, the cache discards the write and
reports a kill, and the SB sends the store again. Nothing in the pipeline rolls
back. The store stays in its SB slot until it is released, and only its write
in the cache is undone. The cache's side, including which accesses force a
kill and in which cycle, is specified in the Planned work section of
*Newhaven-SMT interface*.

NH_SPEC_CTRL has an enable bit per thread, taken at NH_COMMIT without a
quiesce. Reset clears every enable, and with every enable clear the block
behaves exactly as without the feature. Reset also clears every speculative
bit and hold, and the cache then discards its speculative writes without
naming them on ``st_kill_i``.

Speculative sends
^^^^^^^^^^^^^^^^^

Each SB slot has a speculative bit, and nh_sb keeps a third 16x16 matrix, the
overlap matrix. Its row is written when a store enters, from the same compare
as the block matrix, and holds the older entries of the thread whose bytes
overlap the new store, whatever their mode. Only the speculative send rule
reads it.

An entry is visible when it has performed and its speculative bit is clear. A
sync entry in the waiting state is eligible for a speculative send when its
ordinary rule fails and all of these hold:

* its thread's enable is set in the live NH_SPEC_CTRL;
* every older entry in its overlap row is visible;
* its thread is not held after a kill.

Region entries are never sent speculatively. Under DRAIN_STRICT every entry is
a sync entry and can be. The older overlapping entries must be visible, and
not merely performed speculatively or out as a speculative miss. Otherwise a
younger store to the same bytes could still be out as a miss when the older
one is killed, its done would then write the line first, and the older store,
sent again, would end up on top. A thread therefore never holds two
unreleased speculative writes to the same bytes.

The port's rules do not change. Threads take turns, and the chosen thread's
oldest eligible entry goes first, whether it is eligible by its ordinary rule
or speculatively. An entry that is eligible by its ordinary rule is always
older than every entry of its thread that is eligible only speculatively,
because an unsent sync entry blocks every younger entry under both ordinary
rules. An ordinary send therefore never waits behind a speculative one of its
thread. In the hit pick a speculative request in flight counts as performed
speculatively, so an entry that waited on it can follow it only as a
speculative send.

A request carries ``spec`` = 1 when its entry is eligible only speculatively.
The answers work as for any store. A hit performs the entry and sets its
speculative bit. A miss leaves it sent as a miss with the bit set, and the
done performs it speculatively. The done does so even when every older entry
has performed while the request waited for its line, because the cache made
the write as the request said. A retry leaves the slot waiting with the bit
clear. The retried entry is still the oldest eligible entry of its thread, so
when the thread is served again it goes first, by whichever rule then holds,
and the thread's younger speculative candidates wait behind it. A retry is not
a send, not a kill, and does not hold the thread.

Two views
^^^^^^^^^

A speculatively performed entry is performed for its own thread and unperformed
for every ordering rule, here and in every other section that waits for an SB
entry to perform, until it is released.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Rule
     - The entry counts as
   * - its own thread's loads (the cache returns its bytes) and the SB's
       forwarding search
     - performed
   * - the release of a younger speculative entry of its thread
     - performed
   * - the ordinary send rules (any older entry for a sync entry, an older
       sync or overlapping entry for a region entry)
     - unperformed
   * - the overlap row of a speculative send
     - unperformed
   * - the leaving rule
     - unperformed
   * - the commit or selection of a fence, AMO, LR or SC, and the flush and
       redirect of a trap
     - unperformed
   * - the drained summary of the thread
     - unperformed
   * - the quiesce of a reconfiguration and the 256-cycle bound
     - unperformed

The LQ is told of a speculative perform on ``perform_o`` like any other, in
the cycle after its hit or done (see Snoop and the TSO rule), and compares the
other threads' loads with it then. A release or a kill is not reported or
compared. That is enough because the cache kills a speculative write before
any other thread or core reads its line, so nobody else reads the line between
the perform and the release. A read in the release cycle already sees the
write. A mark made for a write that is later killed costs a needless flush and
nothing else.

An SB entry that has performed speculatively counts as performed in the SB's
forwarding search, and the cache returns its bytes to the loads of its own
thread. The search reads the SB slot state as registered at the start of the
cycle, and a kill takes effect at the end of its cycle in the SB and in the
cache alike. A load that searches in the kill cycle therefore sees the entry
performed and reads the speculative bytes from the cache, and one that
searches later sees it waiting and fails to forward or forwards from it. A
speculative perform wakes the loads waiting on a failed forward like any other
perform.

A region end by an end marker needs nothing more. The stores after it are sync
entries and wait under the ordinary sync rule. A speculative entry is never
retained, because only region stores set their retain bit.

Release
^^^^^^^

A speculatively performed entry is released in the first cycle in which every
older entry of its thread has performed, speculatively or not. That is the
cycle after the hit or done of the last older entry, or the cycle after the
entry's own hit or done if its older entries had all performed by then. Its
bit is set on ``st_release_o`` in that cycle. Each bit comes from the slot's
age row and the registered performed and speculative bits alone, so the mask
depends on no input of the cycle, and the cache has it early enough to make
the writes visible before it serves any access. Every older speculative entry
meets the same condition in that cycle, so a chain of speculative entries is
released together. From the next cycle the speculative bit is clear and the
entry counts as performed for every rule. It leaves by the ordinary leaving
rule, at the end of the cycle after its release at the earliest. This release
of a speculative entry is not the release of a retained entry described in the
Store buffer section.

The cache cannot kill a write in the cycle it is made, nor in its release
cycle. An entry whose older entries have all performed by its own hit or done
is therefore hidden only in that one cycle and is never killed.

Kill and hold
^^^^^^^^^^^^^

The cache sets a slot's bit on ``st_kill_i`` in the cycle in which it discards
the slot's write. The kill takes effect at the end of that cycle. From the next
cycle the slot is waiting again with its speculative bit clear, keeps its
address, data and mask, and is sent again under the rules above. A slot named
on ``st_kill_i`` must have performed speculatively in an earlier cycle and must
not be released in the kill cycle, and nh_sb asserts both. A done of one slot
and a kill of another in the same cycle are both taken. A load of another
thread sends its cache request beside its SQ and SB search, so the cache kills
a speculative write on its line even when the load takes its data from its own
SQ or SB.

A kill of any slot of a thread holds the thread. The SB records as the held
entry the thread's oldest entry that has not performed, speculatively or not,
at the start of the kill cycle. There is always one, because the killed slot
is not being released. Every older entry is visible from the next cycle,
because any of them that performed speculatively is released in the kill
cycle at the latest. The hold ends when the held entry is visible, as the
choice sees it, and until then the thread sends nothing speculatively. A kill
while the thread is held keeps the same held entry.

The held entry is waiting, out as an ordinary miss, or out as a speculative
miss. A waiting entry is eligible by its ordinary rule and is sent in order.
For a waiting entry or an ordinary miss the hold ends with its hit or done. A
speculative miss performs speculatively at its done and is released in the
next cycle, and the hold ends with the release.

The choice made in the kill cycle does not see the kill, so a speculative
request of the thread chosen then is dropped in the next cycle, in the same
way as a request behind a held done report. The slot stays waiting, the port
is idle in that cycle, and no thread is passed over.

Each kill therefore moves the thread's oldest store forward before the thread
speculates again, and a line that another core keeps taking cannot starve it.
While the thread's oldest store that is not visible stays the same, the thread
takes at most its SB cap less one kills. After the first of them it sends
nothing speculatively until that store is visible, so only entries that were
already speculative then can be killed, and the oldest store itself never is.
If it was sent speculatively, it is released in the cycle after its own hit or
done, and the cache can kill it in neither cycle. The bound rests on the
release coming in that very cycle. With a cycle between, the oldest store
could be killed after its speculative perform, and the bound would not hold
(the Drain-rule models section gives the case).

A flush never touches the SB, so speculative entries are released or killed
after a flush of their thread as before it. Clearing a thread's enable stops
new speculative sends only. The SB goes on sending, releasing and killing
during a quiesce as at any other time, so a quiesced thread may still send
speculatively. The quiesce waits for its speculative entries like any other
unperformed entry, so the rebuild never finds one, and the 256-cycle bound
counts from the last ordinary perform or release of an affected thread.

For example, thread 0 runs ``sd X; sd Y; sd Z`` under DRAIN_STRICT with
speculation enabled, on three lines. X is sent in cycle 10 and misses. Y is
sent speculatively in 11 and hits, and Z likewise in 12. X's done comes in
160, so X counts as performed from 161 and leaves at its end. Y and Z are
released together in 161 and leave at the end of 162. If another core instead
asks for Y's line in 100, the cache discards Y and kills it in 100. Y is
waiting from 101, Z stays speculative, and X is the held entry. Y goes out in
order in 162 and hits, and Z is released in 163. In neither run can another
agent see Y or Z before X, or Z before Y.

In a second run Y and Z are both sent speculatively and miss, and X's done
comes in 160. A fourth store W to another line is then sent speculatively and
hits, and a load of thread 1 kills it in 170. Y is the oldest entry that has
not performed, so it is the held entry, still out as a miss. Y's done in 180
performs it speculatively, and Y is released in 181. From 182 the hold is
over, and W may go out speculatively again.

Counters and unit ports
^^^^^^^^^^^^^^^^^^^^^^^

nh_sb keeps three counters per thread, read as NH_CNT_SPEC_SEND(t),
NH_CNT_SPEC_KILL(t) and NH_CNT_SPEC_RELEASE(t) (see *Newhaven-SMT
registers*). They count the thread's speculative requests answered hit or
miss, its killed slots and its released slots, so for each thread the sends
less the kills and releases equal its slots with the speculative bit set. A
dropped or retried request is not a send.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Name
     - Meaning
   * - ``nh_st_req_t.spec``
     - 1 bit after ``slot``, the speculative bit of the request
   * - ``nh_spec_ctrl_t``
     - ``enable`` (``MaxThreads`` bits), as ``spec`` in ``nh_regcfg_t`` and
       ``nh_live_t``
   * - ``st_release_o``, ``st_kill_i`` of nh_sb and nh_smt
     - ``logic [Cfg.sb_entries-1:0]``, one bit per slot
   * - ``cnt_spec_send_o[T]``, ``cnt_spec_kill_o[T]``,
       ``cnt_spec_release_o[T]`` of nh_sb
     - ``spec_cnt_t`` (32 bits), to ``cnt_spec_send_i``, ``cnt_spec_kill_i``
       and ``cnt_spec_release_i`` of nh_regs
   * - ``NH_SPEC_CTRL``, ``SpecCtrlEnableLsb``
     - 12'h018 and 0
   * - ``NH_SPEC_COUNTER_BASE``, ``NH_CNT_SPEC_SEND_OFS``,
       ``NH_CNT_SPEC_KILL_OFS``, ``NH_CNT_SPEC_RELEASE_OFS``
     - 12'h400, 12'h000, 12'h004 and 12'h008, with ``NH_COUNTER_STRIDE``
