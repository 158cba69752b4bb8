Newhaven-SMT registers
======================

Software sees the block through a 32-bit APB3 slave with a 12-bit byte address.
Every register is one word at a word-aligned address. Writes land in shadow
registers and change nothing until a write of 1 to NH_COMMIT, after which
nh_reconfig applies the difference between shadow and live configuration. The C
header ``sw/include/nh_regs.h`` gives the same names and values as ``nh_pkg``,
and also those of the planned registers at the end of this document.

Register map
------------

``t`` is the thread number, 0 to 3. Threads above the configured thread count
are unmapped.

.. list-table::
   :header-rows: 1
   :widths: 22 16 8 12 42

   * - Name
     - Address
     - Access
     - Reset
     - Content
   * - NH_SMT_MODE
     - 0x000
     - RW
     - 1 (SMT1)
     - bits 2:0, SMT mode: 1 (SMT1), 2 (SMT2), 4 (SMT4)
   * - NH_SCHED_POLICY
     - 0x004
     - RW
     - 0
     - bit 0, rename thread select: 0 (ROUND_ROBIN), 1 (OCCUPANCY)
   * - NH_COMMIT
     - 0x008
     - W
     - 0
     - bit 0, write 1 to apply the shadow registers. Writing 0 does nothing.
       Reads return 0
   * - NH_STATUS
     - 0x00C
     - R
     - see below
     - bit 0 busy, bit 1 done, bit 2 error, bits 6:4 live SMT mode
   * - NH_MDP_CTRL
     - 0x010
     - RW
     - 0
     - bits 3:0, predictor enable of threads 0 to 3. Bits 12:8, clear
       interval N
   * - NH_MOVE_CTRL
     - 0x014
     - RW
     - 0
     - bits 3:0, move elimination enable of threads 0 to 3. Bits 9:8,
       classes: 0 (integer and FP), 1 (integer only), 2 (FP only)
   * - NH_CAP_ROB(t)
     - 0x100 + 0x20 t
     - RW
     - 0
     - bits 7:0, ROB cap
   * - NH_CAP_LQ(t)
     - 0x104 + 0x20 t
     - RW
     - 0
     - bits 7:0, LQ cap
   * - NH_CAP_SQ(t)
     - 0x108 + 0x20 t
     - RW
     - 0
     - bits 7:0, SQ cap
   * - NH_CAP_SCHED(t)
     - 0x10C + 0x20 t
     - RW
     - 0
     - bits 7:0, scheduler cap
   * - NH_CAP_SB(t)
     - 0x110 + 0x20 t
     - RW
     - 0
     - bits 7:0, SB cap
   * - NH_DRAIN(t)
     - 0x114 + 0x20 t
     - RW
     - 0
     - bits 1:0, drain policy: 0 (STRICT), 1 (REGION), 2 (REGION_RETAIN)
   * - NH_CNT_COMMIT(t)
     - 0x200 + 0x10 t
     - R
     - 0
     - committed uops of the thread, 32 bits, wrapping
   * - NH_CNT_SB_STALL(t)
     - 0x204 + 0x10 t
     - R
     - 0
     - cycles in which the thread's commit stalled on a full SB, 32 bits,
       wrapping
   * - NH_CNT_MOVE_ELIM(t)
     - 0x208 + 0x10 t
     - R
     - 0
     - eliminated moves committed by the thread, 32 bits, wrapping
   * - NH_CNT_MDP_LOAD_WAIT(t)
     - 0x300 + 0x10 t
     - R
     - 0
     - loads written into the scheduler with a predicted wait, 32 bits,
       wrapping
   * - NH_CNT_MDP_STORE_WAIT(t)
     - 0x304 + 0x10 t
     - R
     - 0
     - stores written into the scheduler with a predicted wait, 32 bits,
       wrapping
   * - NH_CNT_MDP_TRAIN_DROP(t)
     - 0x308 + 0x10 t
     - R
     - 0
     - predictor training requests dropped, 32 bits, wrapping

Reads of a shadow register return the shadow value, not the live one, so
software reads back what it wrote even before NH_COMMIT. Bits above a field
read as 0 and are ignored on write.

Caps
----

A cap of 0 selects the mode default (the thread's whole partition, or for the
scheduler and the SB the pool divided by the thread count). Any other value is
accepted by the register and clamped when applied: ROB, LQ, SQ and scheduler
caps to at least 4 and at most the partition or pool, SB caps to 1 to 16. For
example, NH_CAP_ROB(2) = 40 in SMT4 gives thread 2 at most 40 of its 48 ROB
entries, and NH_CAP_SB(0) = 200 gives thread 0 all 16 SB slots.

NH_MDP_CTRL
-----------

NH_MDP_CTRL controls the store-set predictor. Like NH_SCHED_POLICY it is
applied at NH_COMMIT without stopping any thread. With an enable bit clear,
the thread's loads and stores take no predicted wait and its tables are kept
empty. The reset value 0 disables every thread, and the block then behaves as
one without the predictor.

The clear interval N empties the store-set table every 2^N cycles. N = 0
never clears it, and N = 8 to 24 are accepted. For example, 0x0000_0C03
enables threads 0 and 1 and clears every 4096 cycles. Enable bits of threads
above the configured thread count read as 0 and are ignored on write. The
Memory-dependence prediction section of *Newhaven-SMT microarchitecture
specification* describes the tables, the clears and the counters.

NH_MOVE_CTRL and the move counters
----------------------------------

Like NH_MDP_CTRL, NH_MOVE_CTRL is applied at NH_COMMIT without stopping any
thread. With a thread's bit set, rename eliminates the thread's marked moves
of the selected classes, and with it clear they execute as ordinary uops. The
reset value 0 eliminates nothing. Clearing a bit stops new eliminations only.
Registers that the thread's committed map already shares stay shared until
they are overwritten, so the reference counts keep running. Enable bits of
threads above the configured thread count read as 0 and are ignored on write.
A class field of 3 is reserved, and a write of it is refused with PSLVERR.
For example, 0x0000_0103 enables integer moves on threads 0 and 1.

NH_CNT_MOVE_ELIM(t) adds the thread's commit slots that have ``move`` set at
the commit edge, like NH_CNT_COMMIT. A marked move that rename did not
eliminate commits with ``move`` clear, so only NH_CNT_COMMIT counts it. The Move
elimination section of *Newhaven-SMT microarchitecture specification*
describes which uops are moves and how the shared registers are counted.

NH_STATUS
---------

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Bits
     - Field
     - Meaning
   * - 0
     - busy
     - set from an accepted NH_COMMIT, and during the build after reset, until
       every affected thread has restarted
   * - 1
     - done
     - set when a change completes and when the build after reset ends.
       Cleared by the next accepted NH_COMMIT
   * - 2
     - error
     - set by any access answered with PSLVERR. Cleared by the next accepted
       NH_COMMIT
   * - 6:4
     - mode
     - the live SMT mode, in the encoding of NH_SMT_MODE
   * - others
     - 0
     -

Refused accesses
----------------

These accesses are answered with PSLVERR, leave every shadow register
unchanged and set NH_STATUS.error:

* any access to an unmapped address, including NH_SPEC_CTRL and the
  NH_CNT_SPEC counters in this release;
* a write to NH_STATUS or a counter;
* a write of a reserved value: NH_SMT_MODE other than 1, 2 or 4 (or 4 when the
  block is built with fewer than four threads), NH_DRAIN(t) = 3, or an
  NH_MDP_CTRL interval of 1 to 7 or 25 to 31, or an NH_MOVE_CTRL class field
  of 3;
* a write to NH_COMMIT while NH_STATUS.busy is set, whether it writes 0 or 1.
  The change in progress continues.

A refused read returns 0. NH_SCHED_POLICY and the caps have no reserved
values.

Software sequence
-----------------

.. code-block:: c

   nh_cfg_write(NH_SMT_MODE, SMT4);
   nh_cfg_write(NH_CAP_ROB(2), 40);
   nh_cfg_write(NH_DRAIN(1), DRAIN_REGION_RETAIN);
   nh_cfg_write(NH_SCHED_POLICY, OCCUPANCY);
   nh_cfg_write(NH_MDP_CTRL, NH_MDP_ENABLE(0) | NH_MDP_INTERVAL(12));
   nh_cfg_write(NH_MOVE_CTRL, NH_MOVE_ENABLE(0) | NH_MOVE_CLASS(MOVE_CLASS_BOTH));
   nh_cfg_write(NH_COMMIT, NH_COMMIT_GO);
   while (!(nh_cfg_read(NH_STATUS) & NH_STATUS_DONE))
     ;

Planned work: NH_SPEC_CTRL and the speculative store counters
-------------------------------------------------------------

Speculative sync-store reordering is not built in this release, so the
registers below are unmapped and every access to them is refused with
PSLVERR. They will have these addresses and contents.

.. list-table::
   :header-rows: 1
   :widths: 22 16 8 12 42

   * - Name
     - Address
     - Access
     - Reset
     - Content
   * - NH_SPEC_CTRL
     - 0x018
     - RW
     - 0
     - bits 3:0, speculative sync-store enable of threads 0 to 3
   * - NH_CNT_SPEC_SEND(t)
     - 0x400 + 0x10 t
     - R
     - 0
     - speculative store requests answered hit or miss, 32 bits, wrapping
   * - NH_CNT_SPEC_KILL(t)
     - 0x404 + 0x10 t
     - R
     - 0
     - speculatively performed stores killed by the cache, 32 bits, wrapping
   * - NH_CNT_SPEC_RELEASE(t)
     - 0x408 + 0x10 t
     - R
     - 0
     - speculatively performed stores released, 32 bits, wrapping

NH_SPEC_CTRL will be applied at NH_COMMIT without stopping any thread, like
NH_MDP_CTRL. With a thread's bit set, the SB may send the thread's sync
entries to the cache before its older stores have performed, as the
Speculative sync-store reordering section of *Newhaven-SMT microarchitecture
specification* describes. The reset value 0 sends nothing speculatively, and
the block then behaves as one without the feature. Clearing a bit stops new
speculative sends only. The thread's speculative stores already in the cache
are still released or killed, and a killed one is sent again in order. The
register has no reserved value. Enable bits of threads above the configured
thread count read as 0 and are ignored on write. For example, 0x0000_0005
enables threads 0 and 2.

NH_CNT_SPEC_SEND(t) counts the thread's speculative requests that the cache
answers hit or miss. A request answered retry, or dropped after a kill, is not
counted. NH_CNT_SPEC_KILL(t) counts the thread's slots named on ``st_kill_i``
and NH_CNT_SPEC_RELEASE(t) those set on ``st_release_o``, several in a cycle
where several are named. Each counter registers the events of a cycle and adds
them one cycle later, so a read in cycle N+2 includes the events of cycle N.
Sends less kills and releases is the number of the thread's slots that hold a
speculative store, so the three agree once the thread's SB is empty. The
gap at 0x40C + 0x10 t stays unmapped.
