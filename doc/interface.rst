Newhaven-SMT interface
======================

This is what the outside sees of ``nh_smt``: its ports, their timing and
handshakes, and the outcome wherever two requests meet on one address or
resource. The registers behind the APB3 port are specified in *Newhaven-SMT
registers*. The microarchitecture behind the ports is in *Newhaven-SMT
microarchitecture specification*.

Every port is synchronous to the rising edge of ``clk_i``. "Cycle N" means the
cycle that ends at edge N. An input valid in cycle N is taken at that edge, and
an output valid in cycle N is meant to be taken by the receiver at the same
edge. A port named with ``[T]`` has one copy per thread (``T`` =
``Cfg.threads``). Types and field widths are those of ``nh_pkg``.

Parameters
----------

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Parameter
     - Default
     - Meaning
   * - ``Cfg``
     - ``NhCfgFull``
     - sizes (``nh_cfg_t``). ``NhCfgProof`` is the two-thread proof size
   * - ``payload_t``
     - ``logic [63:0]``
     - front-end payload, carried from dispatch to issue unchanged
   * - ``fe_tag_t``
     - ``logic [31:0]``
     - front-end tag, returned at commit and flush
   * - ``ld_req_t``, ``ld_rsp_t``
     - ``nh_ld_req_t``, ``nh_ld_rsp_t``
     - cache load request and answer
   * - ``st_req_t``, ``st_rsp_t``
     - ``nh_st_req_t``, ``nh_st_rsp_t``
     - cache store request and answer

``nh_pkg`` defines two values of ``Cfg``:

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Field of ``nh_cfg_t``
     - ``NhCfgFull``
     - ``NhCfgProof``
   * - ``threads``
     - 4
     - 2
   * - ``rob_entries``
     - 192
     - 8
   * - ``lq_entries``
     - 64
     - 8
   * - ``sq_entries``
     - 48
     - 8
   * - ``sb_entries``
     - 16
     - 8
   * - ``sched_half_entries``
     - 32
     - 8
   * - ``int_pregs``, ``fp_pregs``
     - 288, 224
     - 24, 24
   * - ``int_aregs``, ``fp_aregs``
     - 32, 32
     - 4, 4
   * - ``ckpts``
     - 16
     - 4
   * - ``shadows``
     - 12
     - 12
   * - ``paddr_bits``
     - 40
     - 40

Field widths stay those of the full size in both. At the proof size a uop may
name only ``x0`` to ``x3`` and ``f0`` to ``f3``.

Ports
-----

.. list-table::
   :header-rows: 1
   :widths: 22 6 30 42

   * - Port
     - Dir
     - Type, width
     - Timing and handshake
   * - ``clk_i``
     - in
     - 1
     - 360 MHz
   * - ``rst_ni``
     - in
     - 1
     - asynchronous assert, synchronous release, active low
   * - ``psel_i``, ``penable_i``, ``pwrite_i``
     - in
     - 1 each
     - APB3. Setup phase then one access phase
   * - ``paddr_i``
     - in
     - ``apb_addr_t``, 12
     - byte address, word aligned
   * - ``pwdata_i``
     - in
     - 32
     - write data
   * - ``prdata_o``
     - out
     - 32
     - read data in the access phase, 0 when refused
   * - ``pready_o``
     - out
     - 1
     - 0 while ``rst_ni`` is low, otherwise 1. Every access completes in its
       first access cycle
   * - ``pslverr_o``
     - out
     - 1
     - 1 in the access phase of a refused access
   * - ``fe_valid_i[T]``
     - in
     - 1 per thread
     - the thread offers a group. Held with the same group until taken or
       flushed
   * - ``fe_uop_i[T][4]``
     - in
     - ``nh_uop_t``
     - the group, lane 0 oldest. ``valid`` marks used lanes, which are
       contiguous from lane 0
   * - ``fe_payload_i[T][4]``, ``fe_tag_i[T][4]``
     - in
     - ``payload_t``, ``fe_tag_t``
     - beside each uop
   * - ``fe_take_valid_o``
     - out
     - 1
     - a group is taken this cycle
   * - ``fe_take_thread_o``
     - out
     - ``thread_t``, 2
     - the thread whose group is taken
   * - ``fe_take_count_o``
     - out
     - 3
     - how many uops of it, 1 to 4. Fewer than offered only at the
       checkpoint cut. The front end offers the rest as a new group from the
       next cycle
   * - ``active_o[T]``
     - out
     - 1 per thread
     - live active-thread mask. The front end offers groups only for active
       threads
   * - ``issue_o[7]``
     - out
     - ``nh_issue_t``
     - one uop per port per cycle, ports int0, int1, int2, fp, ld0, ld1, st
       (``issue_port_e``). No handshake: the unit must take it
   * - ``issue_payload_o[7]``
     - out
     - ``payload_t``
     - beside each issue
   * - ``exec_result_i[4]``
     - in
     - ``nh_exec_result_t``
     - int0, int1, int2, fp. Completion, exception and branch outcome of
       every uop issued on the port, in the cycle its latency class gives
       (see Execution results)
   * - ``exec_slot_req_i[4]``
     - in
     - ``nh_slot_req_t``
     - a variable-latency result is ready, with its destination. Held until
       granted
   * - ``exec_slot_gnt_o[4]``
     - out
     - 1 per port
     - grant. The unit drives the result on ``exec_result_i`` in the cycle of
       the grant
   * - ``addr_result_i[3]``
     - in
     - ``nh_addr_result_t``
     - ld0, ld1, st, in pipe cycle 2 of a load (one cycle after issue),
       with the ``size`` of the issue. The access must lie within one
       aligned doubleword, and the unit reports any other address with
       ``exc``. A store's ``data`` is its source register value, which the
       block moves to the store's byte lanes
   * - ``load_result_o[3]``
     - out
     - ``nh_prf_write_t``
     - PRF writes from ld0 and ld1 in pipe cycle 4, and from the miss return
       in cycle R+1. ``data`` is the loaded value, shifted down and extended
       by the load's ``size`` and ``mem_unsigned``
   * - ``commit_o[4]``
     - out
     - ``nh_commit_t``
     - up to four commits per cycle, any threads, in order within a thread
       and lowest slot oldest. Registered: a commit is reported in the cycle
       after the block has acted on it
   * - ``commit_tag_o[4]``
     - out
     - ``fe_tag_t``
     - beside each commit
   * - ``flush_o[2]``
     - out
     - ``nh_flush_t``
     - up to two flushes per cycle, on different threads, valid in the cycle
       in which the block carries them out
   * - ``flush_tag_o[2]``
     - out
     - ``fe_tag_t``
     - on a thread flush, the tag of the oldest killed uop (the one at the
       ROB head). On a branch flush it is 0, and the front end redirects to
       the flush's target
   * - ``resolve_o[2]``
     - out
     - ``nh_resolve_t``
     - correctly resolved branches. The checkpoint is free from the next
       cycle
   * - ``ld_req_o[2]``
     - out
     - ``ld_req_t``
     - cache read with thread and LQ index, pipe cycle 3 or a reserved resend
       slot
   * - ``ld_rsp_i[2]``
     - in
     - ``ld_rsp_t``
     - answer in the next cycle: hit, miss or retry. A hit carries the
       aligned doubleword that holds the load
   * - ``ld_fill_i``
     - in
     - ``nh_ld_fill_t``
     - miss data by LQ index, any order, one per cycle. It is the aligned
       doubleword that holds the load
   * - ``st_req_o``
     - out
     - ``st_req_t``
     - store with SB slot, address, data and byte mask, from a register
   * - ``st_rsp_i``
     - in
     - ``st_rsp_t``
     - answer in the same cycle as the request: hit, miss or retry
   * - ``st_done_i``
     - in
     - ``nh_st_done_t``
     - a store answered miss has performed, by slot, one per cycle
   * - ``inval_i``
     - in
     - ``nh_inval_t``
     - line taken away by another core
   * - ``atomic_wr_i``
     - in
     - ``nh_atomic_wr_t``
     - line written by an AMO or SC of the given thread, in the cycle of the
       write

Port types
----------

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Type
     - Fields (widths)
   * - ``nh_uop_t``
     - valid, op (``op_e``, 4), lat (``lat_e``, 2), port (``port_class_e``,
       3), src1, src2, dst (valid, rclass, 5-bit index), needs_ckpt, size (2),
       mem_unsigned, marker_begin, fe_exc, fe_cause (6), pc (16, instruction
       address bits 16:1)
   * - ``nh_issue_t``
     - valid, thread (2), op, lat, rob_idx (8), br_mask (16), ckpt_valid, ckpt
       (4), src1, src2, dst (valid, rclass, 9-bit index), lq_idx (6), sq_idx
       (7), size, mem_unsigned
   * - ``nh_exec_result_t``
     - valid, thread, rob_idx, exc, cause, br_valid, br_mispredict, ckpt,
       br_target (64). ``br_valid`` is set only for a uop issued with
       ``ckpt_valid``, so a direct jump reports ``br_valid`` = 0
   * - ``nh_slot_req_t``
     - valid, dst
   * - ``nh_addr_result_t``
     - valid, thread, rob_idx, lq_idx, sq_idx (7), paddr (40), size, data
       (64), exc, cause
   * - ``nh_prf_write_t``
     - valid, dst, data (64)
   * - ``nh_commit_t``
     - valid, thread, op, dst_areg, dst, old_dst, is_store, is_load, lq_idx,
       sq_idx (7), marker_begin. ``is_store`` and ``is_load`` are set for
       ``OP_STORE`` and ``OP_LOAD`` only, never for an AMO, LR or SC
   * - ``nh_flush_t``
     - valid, thread, kind (``FLUSH_BRANCH``, ``FLUSH_THREAD``), reason
       (``flush_reason_e``, 3), cause, ckpt, rob_idx, target (64)
   * - ``nh_resolve_t``
     - valid, thread, ckpt
   * - ``nh_ld_req_t``
     - valid, thread, lq_idx, paddr, size
   * - ``nh_ld_rsp_t``
     - valid, status (``CACHE_HIT``, ``CACHE_MISS``, ``CACHE_RETRY``), data
   * - ``nh_ld_fill_t``
     - valid, lq_idx, data
   * - ``nh_st_req_t``
     - valid, thread, slot (4), paddr, mask (8), data. ``paddr`` is the
       doubleword address with bits 2:0 zero. ``data`` holds the store's
       bytes in their byte lanes under ``mask``, and its other bytes are
       undefined
   * - ``nh_st_rsp_t``
     - status, meaningful only in a cycle with a request
   * - ``nh_st_done_t``
     - valid, slot
   * - ``nh_inval_t``
     - valid, line (34)
   * - ``nh_atomic_wr_t``
     - valid, thread, line
   * - ``nh_mdp_ctrl_t``
     - enable (4), interval (5)
   * - ``nh_mdp_train_t``
     - valid, thread, load_pc (16), store_pc (16)
   * - ``nh_mdp_wait_t``
     - valid, group, sq_idx (7)

The front end sets the port and latency classes of each uop by its op:

.. list-table::
   :header-rows: 1
   :widths: 26 22 22 30

   * - Op
     - Port class
     - Latency class
     - Issue port
   * - ``OP_ALU``
     - ``PORT_INT``
     - ``LAT_1``
     - int0, int1 or int2
   * - ``OP_BRANCH``
     - ``PORT_BRANCH``
     - ``LAT_1``
     - int0 or int1
   * - ``OP_MUL``
     - ``PORT_MULDIV``
     - ``LAT_3``
     - int2
   * - ``OP_DIV``
     - ``PORT_MULDIV``
     - ``LAT_VAR``
     - int2
   * - ``OP_FP``
     - ``PORT_FP``
     - ``LAT_4``
     - fp
   * - ``OP_FPDIV``
     - ``PORT_FP``
     - ``LAT_VAR``
     - fp
   * - ``OP_LOAD``
     - ``PORT_LOAD``
     - not read
     - ld0 or ld1
   * - ``OP_STORE``
     - ``PORT_STORE``
     - not read
     - st
   * - ``OP_FENCE``
     - any but ``PORT_NONE``
     - ``LAT_1``
     - int0 or int1
   * - ``OP_AMO``, ``OP_LR``, ``OP_SC``
     - ``PORT_MULDIV``
     - ``LAT_VAR``
     - int2
   * - ``OP_MARKER``
     - not read
     - not read
     - none
   * - ``OP_SYSTEM``
     - not read
     - not read
     - none, and only with ``fe_exc`` set

A fence goes to int0 or int1 with any class other than ``PORT_NONE``. Every
other uop is bound by its port class alone, so an AMO, LR or SC reaches int2
only with ``PORT_MULDIV``, and it must be ``LAT_VAR`` there. On int0 to fp another fixed
latency class is also accepted if the unit honours it, because the block books
result cycles by the class it is given. On the load and store ports the class
is not read, except that a ``LAT_VAR`` uop is not selected while a source is
speculative. ``OP_SYSTEM`` without ``fe_exc`` must not be sent.

A uop with ``fe_exc`` set takes a ROB entry only. It is complete with its
exception from dispatch, takes no scheduler, LQ or SQ entry and never issues.
At the ROB head it raises ``REASON_EXCEPTION`` with ``fe_cause`` as the cause.

``sq_idx`` is an SQ position: the SQ entry in bits 5:0 and a lap bit in bit 6.
It is set once, when the uop is allocated, and every port below shows that
same value.

.. list-table::
   :header-rows: 1
   :widths: 22 39 39

   * - Port
     - Store
     - Load
   * - ``issue_o``
     - its own SQ entry, bit 6 is 0
     - the SQ tail after the older stores of its thread, lap bit included
   * - ``addr_result_i``
     - must be returned as issued, so bit 6 must be 0
     - not used by the block, any value is accepted
   * - ``commit_o``
     - as on ``issue_o``
     - as on ``issue_o``

A load's position counts the stores ahead of it in its own rename group. For
example, in SMT2 thread 0 owns entries 0 to 3 (proof size). With the SQ tail
at entry 3, lap 0, the group ``sd; ld; add; add`` gives the store entry 3 and
the load entry 0 with lap 1. Bits 5:0 of a store's returned ``sq_idx`` select
the entry that its address and data are written to. Bit 6 is not read, and a
simulation assertion fails if it is 1. Uops other than loads and stores carry
a value of no meaning.

A region marker is a uop with ``op = OP_MARKER``. ``marker_begin`` is 1 for a
region begin and 0 for a region end. It has no register or memory effect.

Every flush on ``flush_o`` carries one of the reasons below. A branch flush
always has ``kind = FLUSH_BRANCH`` and a thread flush ``kind = FLUSH_THREAD``.

.. list-table::
   :header-rows: 1
   :widths: 24 14 62

   * - Reason
     - Kind
     - Raised when
   * - ``REASON_MISPREDICT``
     - branch
     - a branch result reports a mispredict
   * - ``REASON_EXCEPTION``
     - thread
     - an excepting uop reaches the ROB head and every SB entry of its thread
       has performed
   * - ``REASON_ORDER``
     - thread
     - a load at the ROB head was marked by the violation check, with or
       without a snoop mark as well
   * - ``REASON_SNOOP``
     - thread
     - a load at the ROB head was marked only by snoop hits (an invalidation,
       another thread's SB perform, or an atomic write)
   * - ``REASON_RECONFIG``
     - thread
     - nh_reconfig quiesces the thread and its ROB still holds a uop. A
       quiesced thread with an empty ROB is not flushed, and its front end
       keeps the group it offers

For example, thread 1 runs ``ld flag; ld data`` with no stores, the flag load
misses and the data line is invalidated after the data load has read. The data
load is flushed with ``REASON_SNOOP``. If a store of thread 1 to the same bytes,
older than the data load, also brings its address in late, the flush carries
``REASON_ORDER``.

Dispatch and commit
-------------------

A group is taken whole or, at the checkpoint cut, in part. Taken uops are
renamed in R1 and R2 and can issue at the earliest four cycles after the take.
Each taken uop commits exactly once or is killed by a flush. Commit slots are
filled oldest first from a rotating first thread. At most one store and one
region marker commit per cycle, and a marker is the last uop of its thread in
that cycle.

``commit_o`` and ``commit_tag_o`` come from a register, so the ports report a
commit one cycle after the block has acted on it. A uop reported in cycle N+1
committed at edge N: its ROB, LQ and SQ entries and its ``old_dst`` were
released at that edge, and a store entered the SB there. The order and the
content of the reports are those of the commits. The register is loaded every
cycle and a flush never clears it, because a reported uop has already
committed.

``flush_o`` is registered inside nh_recover but is not delayed in the same
way. A flush on ``flush_o`` in cycle N is carried out by every unit at edge N.
A flush and a commit of one thread made at the same edge are therefore seen as
the flush in cycle N and the commit report in N+1.

At most the thread's ROB cap plus four taken uops of one thread are neither
reported committed nor flushed, which is 196 in SMT1 at the default cap. The
extra four are the commits of the last edge, still in the register.

NH_CNT_COMMIT(t) counts each commit at the edge it is made, one cycle ahead of
``commit_o``. The commit rates and the 32-cycle commit gap of the targets in
the specification are measured between commit reports on ``commit_o``. A gap
measured from an event that is not delayed, such as the NH_COMMIT write, comes
out one cycle longer.

During a reconfiguration, the last commit report of an affected thread comes
before NH_STATUS.done can be read as set. The commit reports of unaffected
threads go on throughout, with no relation to ``done``.

Execution results
-----------------

The execution units must honour each uop's latency class exactly. A uop of
latency L on ``issue_o`` in cycle I has its result on ``exec_result_i`` in
cycle I+L-1, so a latency-1 result comes in its issue cycle, and its
dependents can issue from cycle I+L. For example, a multiply (``LAT_3``)
issued in cycle 10 reports in cycle 12, and an ``add`` that reads it can
issue in cycle 13. A variable-latency result comes in the cycle of its grant.
The units drop every in-flight uop that a flush kills (branch mask bit of a
flushed checkpoint, or the thread of a thread flush) from the cycle after the
flush.

A load's ``addr_result_i`` must arrive exactly one cycle after its issue. A
store's arrives whenever its unit has it, and carries the data.

Cache ports
-----------

Load requests come from pipe cycle 3 of ld0 and ld1, or from the LQ's reserved
resend slot. The answer is due on ``ld_rsp_i`` of the same pipe in the next
cycle. A load read in cycle N sees no invalidation delivered in cycle N or
later. After a miss, the data comes on ``ld_fill_i`` by LQ index, in any order
and at any later time.

A store request gets its answer on ``st_rsp_i`` in the same cycle. Hit means
the store has performed. Miss means the cache has taken it and will perform it
when the line arrives, reporting ``st_done_i`` with the slot. Retry means it was
not taken and will be sent again. The cache must never send a done for a slot
that it does not hold.

``inval_i`` is ordered after every load read in the same cycle or earlier.
``atomic_wr_i`` is reported in the cycle the AMO or SC writes the line.

Where requests meet
-------------------

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - A load's SQ search and an older store's address in the same cycle
     - The search does not see the store. The store's violation check does
       see the load and marks it if the bytes overlap, so the load is flushed
       at the head.
   * - A store moving from the SQ to the SB in a load's search cycle
     - The search finds it in the SQ. It is never missed by both.
   * - A store answered hit and a ``st_done_i`` in the same cycle
     - Both stores have performed and count as performed from the next cycle.
       The SB reports the hit to the LQ first and the done one cycle later,
       and drives no store request while a done report is held back. A done
       that arrives while one is held is held in turn, so each such done
       costs one request cycle, and requests resume after the first cycle
       without a done.
   * - Invalidation in the cycle of a load's cache read (pipe cycle 3)
     - The load has the old data and counts as having read in that cycle. It
       is compared with the invalidation and marked if an older load, fence or
       atomic of its thread is incomplete.
   * - Invalidation in the cycle of a load's miss return
     - The same: the load counts as having read in cycle R, is compared, and
       is marked under the same condition.
   * - Invalidation and an SB perform or atomic write on one line in one cycle
     - Each is compared on its own. A load is marked once.
   * - Two flush requests for one thread in one cycle
     - The older one is kept. A thread flush from the ROB head is always
       older than a branch flush of the same thread and replaces it.
   * - Three or four flush requests for different threads in one cycle
     - All are latched. Two are serviced in that cycle, taken from a rotating
       priority, and the rest in the next. No thread commits past its flush
       point in between.
   * - A flush and a dispatch of the same thread in one cycle
     - No group of that thread is taken in the cycle of its flush. Groups
       already taken and younger than the flush point are killed.
   * - A flush and a commit of the same thread in one cycle
     - Uops older than the flush point may commit in that cycle. No uop at or
       after it commits, except the mispredicted branch itself, which
       commits after its flush has been taken. At the ports the flush comes
       first. For a branch flush on ``flush_o`` in cycle N, the older uops
       that committed with it are reported in N+1, older uops can go on
       being reported in any later cycle, and the mispredicted branch is
       reported no earlier than N+2. A thread flush starts at the ROB head,
       and the ROB stops the thread's commit from the cycle in which the head
       asks for it. Every commit of the thread is therefore reported before
       ``flush_o``, and none in the cycle of ``flush_o`` or the one after.
   * - A store's commit report and its request on ``st_req_o``
     - The request comes in the cycle after the store's commit report at the
       earliest.
   * - An atomic write on ``atomic_wr_i`` and the commit report of its AMO or
       SC
     - The cache writes in the cycle of the atomic's result or the one after,
       and the AMO or SC is reported no earlier than two cycles after its
       result. The write report always comes at least one cycle before the
       commit report.
   * - A slot request and a booked result cycle on one port
     - No grant in a booked cycle. The request stays until the next unbooked
       cycle, in which it is granted and select books nothing.
   * - Slot requests on the same port from one unit in consecutive cycles
     - One grant per cycle. The unit keeps its request until granted.
   * - An APB shadow write and NH_COMMIT
     - APB takes one access at a time, so they are never in one cycle.
       nh_reconfig samples the shadow in the cycle after the accepted
       NH_COMMIT, and the next access can complete no earlier than the cycle
       after that. Every write before NH_COMMIT is included, every write after
       it waits for the next NH_COMMIT.
   * - NH_COMMIT while busy
     - Refused with PSLVERR. The shadows and the change in progress are
       unchanged, and NH_STATUS.error is set.
   * - A shadow write while busy
     - Accepted and held for the next NH_COMMIT.
   * - A store answered retry while a younger store of its thread is eligible
     - The retried store stays waiting. The port goes to the next thread with
       an eligible entry. When the thread is served again its oldest eligible
       entry, normally the retried store, goes first, so the younger one is not
       sent ahead of it.
   * - A store done and a new store request in one cycle
     - Both are taken. The done slot counts as performed from the next cycle,
       and a store that waited on it can be requested from the cycle after
       that.
   * - A miss return for a stale LQ index
     - Dropped: no PRF write and no wakeup. The stale bit clears, and a
       request held at that index can go from the next cycle.
   * - A miss return in the cycle its load is killed by a flush
     - Dropped, and the stale bit is not set because the return has arrived.
   * - A miss return and a pipe load result in one cycle
     - Both are written, on separate ``load_result_o`` ports.
   * - Two load pipes requesting the same line in one cycle
     - The order is free. Each gets its own answer.

Memory-dependence predictor ports
---------------------------------

nh_mdp is instantiated inside ``nh_smt``, so none of these are ports of the
block. They are the ports of the unit, as its unit testbench drives them. The
predictor itself is described in the Memory-dependence prediction section of
*Newhaven-SMT microarchitecture specification*. Every wait and LFST position
is an SQ position (entry in bits 5:0, lap in bit 6), and for a store it
carries the lap of the store's allocation.

.. list-table::
   :header-rows: 1
   :widths: 22 6 26 46

   * - Port
     - Dir
     - Type, width
     - Timing and meaning
   * - ``clk_i``, ``rst_ni``
     - in
     - 1 each
     - the block's clock and reset. Reset clears both tables, the requests
       and the counters
   * - ``live_i``
     - in
     - ``nh_live_t``
     - only ``smt_mode`` is used. A change clears both tables in its cycle
   * - ``ctrl_i``
     - in
     - ``nh_mdp_ctrl_t``
     - live NH_MDP_CTRL: ``enable`` (one bit per thread) and ``interval``
       (5). A reserved interval fails an assertion
   * - ``r1_pc_i[T][4]``
     - in
     - ``pc_t``, 16
     - R1. The ``pc`` of each lane of every thread's offered group
   * - ``r1_select_i[T]``
     - in
     - 1 per thread
     - R1. Rename's thread select, at most one bit set. The four SSIT
       entries of the selected thread are read and registered
   * - ``alloc_i``
     - in
     - ``nh_alloc_t``
     - R2. The allocation as rename drives it: ``thread``, ``uop_valid``
       (with this cycle's kill), ``is_load``, ``is_store``, and
       ``ckpt_valid``, ``ckpt`` and ``ckpt_slot`` of a checkpoint taken by a
       lane that is not a store. The checkpoint's tail is kept for the branch
       flush, and its lane decides which stores of the group can be written
       as displaced stores. Must follow a select of the same thread in the
       cycle before
   * - ``r2_sq_pos_i[4]``
     - in
     - ``sq_idx_t``, 7
     - R2. Each lane's SQ position: a load's as on ``issue_o``, a store's
       own entry with the lap bit of the SQ tail at its allocation
   * - ``d_wait_o[4]``
     - out
     - ``nh_mdp_wait_t``
     - D, from a register. ``valid``, ``group`` (the store is in the lane's
       own group) and the SQ position of the store the lane's uop waits on.
       Not gated by a flush in the D cycle
   * - ``d_wait_kept_i[4]``
     - in
     - 1 per lane
     - D. The lane's uop was written into the scheduler with its wait. Set
       only where ``d_wait_o`` is valid. Feeds the wait counters
   * - ``st_issue_i``
     - in
     - ``nh_issue_t``
     - the store port after poison suppression. ``valid``, ``thread`` and
       bits 5:0 of ``sq_idx`` are used. An issue clears the LFST field that
       names the store in the same cycle, and is never written into an
       entry by R2 or by a restore
   * - ``flush_hit_i[T]``, ``flush_all_i[T]``
     - in
     - 1 per thread each
     - nh_recover's per-thread copy of the cycle's flushes, from flops: the
       thread is flushed, and the flush is a thread flush. A thread flush
       clears the thread's LFST entries
   * - ``flush_kill_i[T]``
     - in
     - ``br_mask_t``, 16
     - the flushed checkpoint of each thread, one-hot for a branch flush and
       all ones for a thread flush. A branch flush restores to its displaced
       store, or clears, each LFST entry of the thread whose youngest store
       is at or after the SQ tail saved with that checkpoint. A displaced
       store is restored only if it is older than that tail
   * - ``sq_issued_i[S]``
     - in
     - 1 per SQ entry (``S`` = ``Cfg.sq_entries``)
     - nh_sq's ``issued_o``. Read only by the assertion that every valid
       LFST field, youngest and displaced, names a store that has not issued
   * - ``train_i``
     - in
     - ``nh_mdp_train_t``
     - one violation per cycle at most: ``thread``, ``load_pc``,
       ``store_pc``
   * - ``cnt_load_wait_o[T]``, ``cnt_store_wait_o[T]``,
       ``cnt_train_drop_o[T]``
     - out
     - ``mdp_cnt_t``, 32
     - the NH_CNT_MDP counters, wrapping, from registers

In ``nh_smt`` the predictor takes ``r1_pc_i`` from the ``pc`` of
``fe_uop_i``, and ``r1_select_i`` from rename's ``r1_select_o``. That is the
one-hot select behind the take ports, so it has the bit of
``fe_take_thread_o`` set whenever ``fe_take_valid_o`` is set and is 0
otherwise. ``live_i`` and ``ctrl_i`` come from nh_reconfig's live
configuration, ``alloc_i`` from rename, ``st_issue_i`` is ``issue_o`` of the
store port, the three flush inputs are nh_recover's ``flush_hit_o``,
``flush_all_o`` and ``flush_kill_o``, and the counters are read through
nh_regs. ``r2_sq_pos_i`` is
nh_sq's ``alloc_pos_o`` and ``train_i`` is nh_lq's ``mdp_train_o``.
``d_wait_o`` goes to the scheduler's ``disp_wait_i``, and ``d_wait_kept_i``
comes from its ``disp_wait_kept_o``. These unit ports are listed under LQ and
SQ predictor ports and Scheduler predictor ports below.

The D stage keeps lane j's wait when ``d_wait_o[j].valid`` is set and either
``d_wait_o[j].group`` is set, or the SQ's issued bit of entry
``d_wait_o[j].sq_idx[5:0]`` is clear and ``st_issue_i`` in the same cycle
does not name that entry for the lane's thread. It then writes the wait into
the scheduler entry and sets ``d_wait_kept_i[j]``.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - A store issues in the R2 cycle of a uop that reads its set's LFST
       entry
     - The uop's wait names the store. The SQ's issued bit is set by D, so
       the D stage drops the wait.
   * - A store issues in the D cycle of a uop that waits on it
     - The D stage drops the wait by its compare with ``st_issue_i``.
   * - A store issue and an R2 write of the same LFST entry
     - The write is kept. The issuing store is always the older one.
   * - A thread flush in the R2 cycle of its thread
     - The group is killed through ``uop_valid``, takes no wait and writes
       nothing. The thread's LFST entries are cleared.
   * - A training write and the interval clear in one cycle
     - The written entries stay valid. Every other entry is cleared.
   * - A training request for a thread whose request is still held
     - Dropped and counted, unless the held request moves to T0 in that
       cycle, in which case the new one is held.
   * - An enable change while a group is in R1 or R2
     - The enable as it stands in the R2 cycle decides, and the tables of a
       disabled thread are cleared at the end of that cycle.
   * - An SSIT write by training and the R1 read of the same entry
     - The read sees the entry as it stood at the start of the cycle.

LQ and SQ predictor ports
-------------------------

nh_sq and nh_lq have the ports below for the predictor. They are unit ports,
not ports of the block. The training request itself is described in the
Training section of *Newhaven-SMT microarchitecture specification*.

.. list-table::
   :header-rows: 1
   :widths: 20 8 6 20 46

   * - Port
     - Unit
     - Dir
     - Type, width
     - Timing and meaning
   * - ``alloc_pos_o[4]``
     - nh_sq
     - out
     - ``sq_idx_t``, 7
     - R2, beside ``alloc_sq_idx_o`` and equal to it, except that a store's
       bit 6 is the lap bit of the SQ tail at its allocation. To nh_mdp's
       ``r2_sq_pos_i``
   * - ``st_issue_i``
     - nh_sq
     - in
     - ``nh_issue_t``
     - ``issue_o[ISSUE_ST]`` after poison and flush suppression. ``valid``
       and bits 5:0 of ``sq_idx`` set the entry's issued bit, and ``thread``
       and ``op`` are read only by assertions. Must name a store of the
       thread's partition, with bit 6 clear
   * - ``issued_o[S]``
     - nh_sq
     - out
     - 1 per SQ entry (``S`` = ``Cfg.sq_entries``)
     - from flops. Bit e is cleared by a store written to entry e in D in
       cycle N and set by ``st_issue_i`` naming entry e in cycle N, both from
       N+1. Every bit is set from reset. To the scheduler's and nh_mdp's
       ``sq_issued_i``
   * - ``st_addr_pc_o``
     - nh_sq
     - out
     - ``pc_t``, 16
     - from a register. The ``pc`` of the store whose address came on
       ``st_addr_i`` in the cycle before, with or without an exception. It
       holds its value after a cycle without a store address. To nh_lq's
       ``st_addr_pc_i``
   * - ``st_addr_pc_i``
     - nh_lq
     - in
     - ``pc_t``, 16
     - nh_sq's ``st_addr_pc_o``
   * - ``mdp_train_o``
     - nh_lq
     - out
     - ``nh_mdp_train_t``
     - from a register. One request in cycle N+2 for every store address in
       cycle N that marks a load for a violation, and no other. ``thread`` is
       the store's, ``load_pc`` that of the oldest load it marked and
       ``store_pc`` that of the store. The fields of a cycle without a
       request hold no meaning. To nh_mdp's ``train_i``

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - A store address marks several loads
     - One request, for the oldest of them in program order.
   * - A store address marks a load that a flush kills in the same cycle
     - The killed load is left out. With no other marked load there is no
       request.
   * - A store address and a snoop hit mark the same load in one cycle
     - One request, for the violation. A snoop hit alone never gives one.
   * - Store addresses in consecutive cycles that both mark loads
     - Requests in consecutive cycles, in the same order.
   * - A flush in the cycle after a store address that marked loads
     - The request still comes, for the oldest load marked in the cycle of
       the address.
   * - A store issue and a D write of the same SQ entry
     - They never meet, because a store issues after its own D cycle and its
       entry is written again only after it has left. nh_sq asserts this.

Scheduler predictor ports
-------------------------

nh_sched carries out the D stage's keep rule and holds the waits. These are
ports of the unit, not of the block.

.. list-table::
   :header-rows: 1
   :widths: 22 6 26 46

   * - Port
     - Dir
     - Type, width
     - Timing and meaning
   * - ``disp_wait_i[4]``
     - in
     - ``nh_mdp_wait_t``
     - D, beside ``disp_uop_i``. nh_mdp's ``d_wait_o``. ``valid``,
       ``group`` and bits 5:0 of ``sq_idx`` are used
   * - ``sq_issued_i``
     - in
     - ``Cfg.sq_entries``
     - nh_sq's issued bit of each entry, from flops
   * - ``disp_wait_kept_o[4]``
     - out
     - 1 per lane
     - D. The lane's uop was written into the scheduler as a live entry with
       its wait. Never set where ``disp_wait_i`` is invalid, where the D
       cycle's flush kills the uop, or for a uop that takes no scheduler
       entry. To nh_mdp's ``d_wait_kept_i``

An entry written with a wait is not selected before the cycle after
``issue_o[ISSUE_ST]`` is valid with the entry's thread and SQ entry, so it
issues two cycles after that store at the earliest.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - A store is selected but suppressed at issue by poison or a flush
     - Nothing is released. The wait clears when the store issues later.
   * - Several entries wait on one store
     - The one issue releases all of them.
   * - The store port issues the same SQ entry for another thread
     - Nothing is released.
   * - A group wait names a store whose entry's issued bit is still set
       from its previous store
     - The wait is kept, and the SQ clears the bit at the same edge.

Move elimination
----------------

Move elimination, described in the Move elimination section of
*Newhaven-SMT microarchitecture specification*, adds the fields and behaviour
below. Reset clears every enable in NH_MOVE_CTRL, so the ports behave as
without elimination until software enables it.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Port or type
     - Change
   * - ``nh_uop_t``
     - ``is_move`` (1) is set by the front end on an RV64 register copy
       (``addi rd, rs, 0``, ``add`` or ``or`` with ``x0`` as the other source,
       ``fsgnj.d rd, rs, rs``). The uop keeps the op, latency and port of the
       plain instruction and has its source in ``src1``. A copy to integer
       ``x0`` must not be marked
   * - ``nh_commit_t``, ``commit_o``
     - ``move`` (1) is set when the committed uop was eliminated. Its
       ``dst`` is then the physical register it shares with its source, and
       ``old_dst`` the previous mapping of its destination, as for any uop.
       A marked move that was not eliminated has ``move`` clear and its own
       ``dst``
   * - ``issue_o``
     - an eliminated move never issues and never writes a result
   * - APB
     - NH_MOVE_CTRL and NH_CNT_MOVE_ELIM(t), see *Newhaven-SMT registers*

Because commit reports the shared register as a move's ``dst``, a testbench
that reads each committed destination's value from its register file model
finds the copied value there, and needs no change for moves. No execution
model writes the register for the move. For example, after ``add x5, x6, x7`` commits with ``dst``
P40, ``mv x8, x5`` commits with ``move`` set, ``dst`` P40 and the old mapping
of ``x8`` as ``old_dst``.

Each eliminated move that commits also raises NH_CNT_MOVE_ELIM of its thread
at the commit edge, one cycle ahead of ``commit_o``, like NH_CNT_COMMIT.

Reset
-----

While ``rst_ni`` is low, and during the build that follows it, no port accepts a
transfer: ``fe_take_valid_o``, ``issue_o``, ``commit_o``, ``flush_o``,
``resolve_o``, ``ld_req_o``, ``st_req_o``, ``load_result_o`` and
``exec_slot_gnt_o`` are all idle, and results, fills, dones, invalidations and
atomic writes are ignored. The testbench must not drive a fill
or a done that belongs to a request from before the reset. The reset also clears
the commit report register. A reset that asserts after edge N and before edge
N+1 drops the commits made at edge N, which are never reported. An AMO or SC
among them leaves its atomic write without a commit report. PREADY is low in
reset. In the first cycle after ``rst_ni`` rises the APB port works: a read
returns the reset value and a write to a shadow register is stored.
NH_STATUS.busy is set during the build, and a group offered in the first cycle
after the build is taken.

Planned work: speculative stores
--------------------------------

Speculative sync-store reordering is not built in this release. The block
has no ``st_release_o`` or ``st_kill_i`` port and no ``spec`` field in
``nh_st_req_t``, and it refuses NH_SPEC_CTRL and the NH_CNT_SPEC counters with
PSLVERR. This section gives the interface that the feature will add.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Port or type
     - Change
   * - ``nh_st_req_t``, ``st_req_o``
     - ``spec`` (1), after ``slot``. Set on a speculative send
   * - ``st_release_o``
     - out, ``Cfg.sb_entries`` (16). One bit per SB slot, the speculative
       writes released in this cycle. Decoded from registers only
   * - ``st_kill_i``
     - in, ``Cfg.sb_entries`` (16). One bit per SB slot, the speculative
       writes the cache discards in this cycle
   * - Reset
     - ``st_release_o`` is 0 while ``rst_ni`` is low and during the build,
       and ``st_kill_i`` is ignored
   * - APB
     - NH_SPEC_CTRL and NH_CNT_SPEC_SEND(t), NH_CNT_SPEC_KILL(t) and
       NH_CNT_SPEC_RELEASE(t), see *Newhaven-SMT registers*

A store request with ``spec`` set is a speculative send (see Speculative
sync-store reordering in *Newhaven-SMT microarchitecture specification*). The
cache answers it like any other store, and its hit, or the done after its
miss, makes a speculative write. The cache keeps that write hidden from every
agent other than the writing thread: another thread's load, store or atomic
write, another core, and the line's write-back all see the line without it.
A load whose ``thread`` is the writing thread reads it. The SB sets the slot
on ``st_release_o`` in the first cycle in which every older store of the
thread has performed, which is the cycle after the last of them hits or is
done. The mask comes from registers alone, and the cache must make the
released writes visible at the start of that cycle, before it serves any
access in it.

Before another agent uses a line that holds speculative writes, the cache
discards every speculative write on that line and sets their slots on
``st_kill_i`` in the cycle of the discard. The agents that force a discard are
a load, store or atomic write of another thread of this core, a request or
invalidation from another core, and an eviction. A load request forces the
discard also when the load takes its data from its own SQ or SB, because the
request goes out beside that search. The discard takes effect at the end of
its cycle. The writing thread's loads in that cycle still read the speculative
bytes, and the access that forced it is served in that cycle or later with the
line as it would be without them. Every write on the line that
is not speculative is kept, including released writes and the writing
thread's ordinary stores. Because every other agent forces a discard first, at
most one thread's speculative writes sit on a line.

Miss data returned for another thread's load, and the done of another
thread's store, also force the discard on their line, because the LQ counts
such a load as having read at the data's arrival. A store of another thread
that meets, on its line, a speculative write made in the same cycle is
answered retry, because that write cannot be named until the next cycle. A
load of the writing thread to a line that holds its speculative writes is
answered hit. A miss answer there would let a later discard take bytes that
the load's SB search had already counted as performed.

The cache names only slots whose speculative write was made in an earlier
cycle, and never a slot in the cycle of its release or later. A speculative
write made in the current cycle is applied after that cycle's discard and
after every other access served in it. At reset the cache discards every
speculative write without naming it. While every enable in NH_SPEC_CTRL is
clear, no request has ``spec`` set, ``st_release_o`` stays 0, and
``st_kill_i`` must be 0.

Where speculative requests meet
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - A release and another thread's or core's read of the line in the
       release cycle
     - The read sees the released write, because the cache makes it visible
       at the start of the cycle. Nothing is killed, and the LQ, which
       compared the other threads' loads at the speculative perform,
       compares nothing now.
   * - A load, store or request of another thread or core on a line with
       speculative writes that are not released
     - The cache kills every speculative write on the line in the cycle of
       the access or earlier and serves the access without them, in that
       cycle or later.
   * - A kill and a load of the writing thread that reads the line in the
       kill cycle
     - The load reads the speculative bytes, and its SB search of that cycle
       counts the slot as performed. From the next cycle the slot is waiting,
       so a later load of the thread that overlaps it forwards from it or
       fails to forward.
   * - A kill and a ``st_done_i`` of the same slot
     - Never in one cycle. The done makes the slot's speculative write, and
       the cache can name the slot from the next cycle on.
   * - A kill and a ``st_done_i`` of another slot of the same thread in one
       cycle
     - Both are taken. From the next cycle the done slot has performed and
       the killed slot is waiting, so the killed slot is not released. If
       the done slot was the thread's oldest entry that had not performed, it
       is the held entry. The hold then ends as the done takes effect, or at
       the release in the next cycle if the slot was sent speculatively.
   * - A kill and a store request in one cycle
     - The request is answered as the cache chooses. A write it makes in that
       cycle is applied after the discard, is not named, and is kept,
       speculative or not. Its slot is never a killed one, because the SB
       sends no performed slot. A speculative request of the killed thread
       that the SB chose in the kill cycle is dropped in the next cycle.
   * - A kill and a release in one cycle
     - Never of one slot. When they name two slots on one line, the released
       write is visible from the start of the cycle and is kept, and only the
       other is discarded.
   * - The release of a chain
     - Every speculative entry of a thread whose older entries have all
       performed is released in the same cycle, one bit each on
       ``st_release_o``. They count as performed from the next cycle and
       leave in program order by the leaving rule.
   * - A hit of an older store in cycle N and a younger speculative entry of
       its thread
     - The hit counts from N+1, so the younger entry is released in N+1 at
       the earliest. The cache may still kill it in N but not from N+1.
   * - A speculative request answered hit, or its done, in the cycle in which
       its last older entry performs
     - It is released in the next cycle. Its write is hidden only in the
       cycle it is made, in which the cache cannot kill it and serves every
       other access to the line without it.
   * - A speculative request answered retry
     - The slot stays waiting with its speculative bit clear and is not
       counted as a send. It goes again as the retry candidate, speculatively
       or in order, whichever rule then holds. A retry is no kill and does not
       hold the thread.
   * - An invalidation of a line with speculative writes
     - The cache kills them in the cycle of ``inval_i`` or earlier, never
       later. The LQ compares the invalidation with its loads as usual.
   * - An eviction of a line with speculative writes
     - The cache kills them in the eviction cycle and writes the line back
       without them. It may instead keep the line.
   * - An atomic write of another thread on a line with speculative writes
     - The cache kills them in the cycle of ``atomic_wr_i`` or earlier, and
       the AMO or SC reads and writes the line without them. The writing
       thread's own AMO, LR or SC never meets them, because it waits until
       every SB entry of its thread has performed and been released.
   * - A thread flush while the thread has speculative entries
     - Nothing changes in the SB. The entries are released or killed as
       before.
