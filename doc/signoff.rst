Sign-off
========

The block is closed at 360 MHz (a 2,778 ps period) at the slow corner of
ASAP7 through the OpenROAD flow. ``make synth`` synthesizes every unit on its
own, joins the netlists and times the whole block as one design. The whole
block is too large to lay out on the machines we have, so ``make pnr`` lays
out one unit or one part of a unit at a time, from the same
``syn/config.mk`` and ``syn/constraint.sdc``. Each unit and part is laid out
with port budgets taken from the joined block, so that the two sides of every
boundary add up to the joined check. Slack is in picoseconds throughout.

Constraints
-----------

Every run uses one clock, ``clk_i``, with a period of 2,778 ps and 50 ps of
uncertainty for setup and hold. Every port delay, maximum and minimum, is
given on a virtual clock ``clk_io`` with a source latency of L = 100 ps, and
before the clock tree exists ``clk_i`` has the same ideal latency. A signal
that leaves one unit and enters another is therefore timed in the two runs
from the same reference, and the sender's check plus the receiver's check is
the joined block's check whatever insertion delay the two trees reach. L only
moves slack from one side to the other, so we put it near the insertion delay
of the unit layouts: their earliest register clock arrivals were 65 to 110 ps
over both corners, and nh_replay's tree ran from 59 to 132 ps. ``make pnr``
prints each run's earliest and latest register clock arrival to check it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Constraint
     - Value and reason
   * - Period and uncertainty
     - 2,778 ps and 50 ps (U), the same in every run.
   * - Clock latency
     - L = 100 ps, the source latency of ``clk_io`` in every run and the
       ideal latency of ``clk_i`` until clock-tree synthesis, after which the
       flow propagates ``clk_i``.
   * - Maximum port delays
     - From the run's budget file where it has one (see Budgets), and
       otherwise 1000 ps at every input and output. The block's own ports
       always have 1000 ps, which is the block's contract with its
       surroundings.
   * - Minimum input delay
     - H = 50 ps on every input, so an input is taken to change no earlier
       than L + H after the edge.
   * - Minimum output delay
     - U - H = 0 ps, so every output must hold until L + H after the edge.
       With the input side this counts the uncertainty once across a
       boundary. At the fast corner a register's clock-to-output delay with
       one inverter is about 38 ps, and the hold time and uncertainty of the
       receiving register about 59 ps, so H = 50 ps leaves each side about
       10 ps of hold buffering on a register-to-register boundary with no
       logic, when the trees reach L.
   * - Reset
     - ``rst_ni`` has the delays of every other input (1000 ps and 50 ps on
       ``clk_io``), because its release is synchronised outside the block on
       the same clock. Recovery and removal are timed at every asynchronous
       reset pin, and the paths from ``rst_ni`` to ``pready_o`` and
       ``pslverr_o`` as any other input-to-output path.
   * - Repair margins
     - Setup and hold are repaired to 20 ps past zero, because the
       post-route extraction moves slack by a few picoseconds from the
       global-route estimate that the repair steps see. The setup repair is
       capped at 300 steps a call (``MAX_REPAIR_TIMING_ITER``, passed on by
       ``syn/pnr_repair.tcl``), because a unit whose whole output bus fails
       otherwise trades one bit's slack for another's for hours.

The constraint file has no multicycle path. Its only false paths are those
of the budget files, each with its reason under Budgets.

Utilization and placement density are 40% and 0.55 unless a run needs more
room. The runs below are set apart in ``syn/config.mk``.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Run
     - Utilization and density
     - Reason
   * - nh_rename_proof
     - 30%, 0.45
     - Overflowed global routing at 40% and 0.55.
   * - nh_sb, nh_rob_proof
     - 30%, 0.45
     - Left more than 9,000 violations after the first detailed-route pass
       at 40% and 0.55 and could not finish routing.
   * - nh_mdp
     - 30%, 0.45
     - Half again as many cells as nh_sb.
   * - nh_lq_proof
     - 30%, 0.45
     - Left 6,590 violations after its first detailed-route pass at 40%.
   * - nh_sched_half_a_proof
     - 30%, 0.45
     - Left 15,186 violations after its first pass and 3,828 after its
       third at 40% and 0.55, and did not finish in the time it had.
   * - nh_sched_core
     - 5%, 0.55
     - 9,968 port bits on 26,545 cells. The pin placer keeps pins two
       tracks apart on M4 and M5, and at 5% the die is 249 um wide with
       10,292 pin slots, where a die at 40% would be 87 um wide. A floorplan
       and pin placement run of the part (the flow's steps up to
       ``3_2_place_iop``, outside ``make pnr``) placed every pin at 5%.

Synthesis
---------

``make synth`` synthesizes the whole block bottom-up. Each unit is
synthesized on its own, up to ``SYN_JOBS`` at a time, the top is synthesized
with the units as black boxes (``syn/glue.tcl``), and the netlists are joined
and timed as one design. ABC maps one module at a time, so a single run of the
whole block would take the sum of the units' mapping times, while this way the
slowest unit sets the run time. ``make synth UNIT=<run>`` runs one unit or
part alone, and ``make synth-units`` runs every unit. A unit run reads only
the shared sources and its own, so a later ``make synth`` redoes only the
units that changed.

Each run is timed at the slow corner by ``syn/timing.tcl``, which reads
``syn/constraint.sdc`` and the run's budget file as they are at that moment,
so a unit whose netlist is up to date is still timed with the latest budget.
It reports cells, area, flops, RAM macros, the worst and total negative setup
slack, and the worst slack of each group below.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Group
     - Paths
     - Judged in a unit run
   * - Reg-to-reg
     - register clock to register data pin
     - yes
   * - In-to-reg
     - input, ``rst_ni`` among them, to register data pin
     - yes
   * - Reg-to-out
     - register clock to output
     - yes
   * - Port-to-port
     - data input to output
     - only with a budget file
   * - Recovery
     - any start to an asynchronous reset pin, setup side
     - yes
   * - Removal
     - any start to an asynchronous reset pin, hold side
     - no, shown only
   * - Reset-to-out
     - ``rst_ni`` to output
     - yes

Without a budget file a unit run puts the block's 1000 ps on both ends of a
port-to-port path, which leaves it far less than the joined block does, so
that group is judged only when the run has its budget. Before placement the
reset net has no buffers and no wire, and its port has an ideal driver, so
the reset is in effect an ideal network there: recovery is checked against
the port's 1000 ps and the flop's arc alone. Removal is a hold check, and
like every hold check it is judged only after the clock tree, in ``make pnr``,
where the flow has buffered the reset net (in its ``repair_design`` step) and
the routed figures include the buffered tree. The joined block is judged on
its worst slack, which covers every group. A run with asynchronous reset pins
and no recovery or removal path, a budget file that names a port the run
lacks, and a missing or unparsed report line all fail the verdict. The joined
block is timed with its hierarchy kept (``OPENROAD_HIERARCHICAL``), so that
the pins of each unit and part can be named, and it also prints each unit's
worst port-to-port path.

Results of this release
~~~~~~~~~~~~~~~~~~~~~~~

The table below is one ``make synth`` run on this release's RTL, as it
printed it. The nh_smt row is the joined netlist of the whole block and the
other rows are the unit runs it joined. The run took 26.7 minutes with
``SYN_JOBS=8`` on an 8-core machine that also ran the CI script.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Area (um2)
     - Flops
     - WNS
     - Reg-to-reg
     - In-to-reg
     - Reg-to-out
     - Port-to-port
   * - nh_smt
     - 1008291
     - 124644
     - 85248
     - +56
     - +56
     - +366
     - +112
     - +119
   * - nh_rename
     - 145473
     - 18438
     - 15773
     - +121
     - +1038
     - +372
     - +768
     - +121
   * - nh_freelist
     - 161175
     - 18924
     - 9548
     - +148
     - +1041
     - +248
     - +933
     - +148
   * - nh_rob
     - 176568
     - 21740
     - 19207
     - -487
     - +780
     - +179
     - +109
     - -487
   * - nh_recover
     - 6467
     - 826
     - 812
     - +958
     - +1858
     - +958
     - +1519
     - none
   * - nh_sched
     - 238350
     - 30214
     - 16304
     - -398
     - +632
     - -228
     - +562
     - -398
   * - nh_replay
     - 773
     - 126
     - 191
     - +464
     - +2290
     - +1426
     - +1343
     - +464
   * - nh_lq
     - 121067
     - 14159
     - 7693
     - +97
     - +1066
     - +122
     - +129
     - +97
   * - nh_sq
     - 89707
     - 10398
     - 6733
     - +24
     - +1544
     - +721
     - +856
     - +24
   * - nh_sb
     - 21778
     - 3032
     - 2735
     - +481
     - +1545
     - +912
     - +1278
     - +481
   * - nh_reconfig
     - 3079
     - 416
     - 437
     - +1021
     - +1966
     - +1021
     - +1524
     - none
   * - nh_regs
     - 3833
     - 544
     - 573
     - +140
     - +1930
     - +1033
     - +1204
     - +140
   * - nh_mdp
     - 39684
     - 5706
     - 4910
     - +136
     - +760
     - +136
     - +1590
     - none

The whole block closes 360 MHz at the slow corner before layout, with every
endpoint met and +56 ps at worst, from ``u_rob/u_window/window_valid_q`` to
``u_lq/u_ring/tail_q``. Every unit run meets its three judged groups except
nh_sched, whose input-to-register group fails by 227.5 ps, so ``make synth``
exits with an error. Move elimination's own paths meet. Rename keeps
+1038 ps register to register with the elimination decision in R1 and the
extra bypass level in R2, and the free lists, with the increments in the
count stage and the distinct-register mark, keep +1041 ps. nh_rob (-487 ps,
``lq_redo_i`` to ``commit_o``) and nh_sched (-398 ps) also fail port to port,
which the verdict leaves to the joined block, where both meet.

Scheduler inputs
~~~~~~~~~~~~~~~~

The scheduler reads a registered copy of the live mode, active mask and caps,
taken one cycle late, so no path starts at ``live_i``. The lag cannot be seen,
because a field only changes for threads that are stopped (a cap change
leaves its thread stopped for one more cycle, and a mode change every thread
for at least five), and assertions in nh_sched check that no such thread has
a group in R2 or D while the copy differs. The room's held counts and bounds
are also worked out for every count of writes, so the late write count only
picks one. The old worst path, from ``live_i`` through the room and the port
binding into the age matrix (-312.4 ps on the move-elimination RTL and
-241.7 ps before it), now starts at ``live_limit_q`` with +632 ps.

The inputs that still fail are below, each with its worst path from the same
netlists (``find_timing_paths`` from the input to every register, outside
``make synth``). The last column is the RTL before move elimination,
synthesized with ``make synth UNIT=nh_sched`` on the same flow.

.. list-table::
   :header-rows: 1

   * - Input
     - Endpoint
     - Slack
     - Before move elimination
   * - ``shadow_poison_i``
     - ``u_room/dropped_q``
     - -227.5
     - -186.1
   * - ``rob_head_i``
     - ``u_room/dropped_q``
     - -187.3
     - -210.6
   * - ``disp_uop_i``
     - ``u_half_b/u_age/pair_q``
     - -160.9
     - -107.4
   * - ``disp_raw_valid_i``
     - ``u_half_b/u_age/pair_q``
     - -157.0
     - -50.1
   * - ``sb_drained_i``
     - ``u_room/dropped_q``
     - -17.5
     - -27.1

The first three end in the select-to-wakeup loop. The poison, the at-head
check of serializing uops and the SB-drained wait decide which entries may
issue, the age matrix picks, and the drop count of four entries is then
registered. Registering any of these inputs would cost the replay window or
every serializing uop a cycle, and no restructure of the loop or of the
binding has been tried. The D group's path runs through the port binding
into the age matrix of the half it writes. It failed by 107.4 ps before move
elimination, and the move bit in the binding's entry test adds about 53 ps
to it. In the joined block, where these inputs come from flops, the same
endpoints meet (nh_replay's worst through path, into
``u_sched/u_room/dropped_q``, has +293 ps).

Port-to-port paths in the joined block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack in the joined block
     - Startpoint
     - Endpoint
   * - nh_rename
     - +112.3
     - ``u_sched/u_room/dropped_q``
     - ``fe_take_count_o``
   * - nh_freelist
     - +289.2
     - ``u_rename/fl_pop_thread_o``
     - ``fe_take_count_o``
   * - nh_rob
     - +56.4
     - ``u_rob/u_window/window_valid_q``
     - ``u_lq/u_ring/tail_q``
   * - nh_sched
     - +112.3
     - ``u_sched/u_room/dropped_q``
     - ``fe_take_count_o``
   * - nh_replay
     - +293.3
     - ``u_lq/gen_pipe[1].u_pipe/outcome_o``
     - ``u_sched/u_room/dropped_q``
   * - nh_lq
     - +134.1
     - ``u_rename/r2_valid_q``
     - ``fe_take_count_o``
   * - nh_sq
     - +72.2
     - ``u_rob/u_window/window_valid_q``
     - ``u_sb/block_q``
   * - nh_sb
     - +411.2
     - ``u_reconfig/live_o``
     - ``u_lq/u_ring/tail_q``
   * - nh_reconfig
     - +1086.8
     - ``u_reconfig/active_before``
     - ``fe_take_count_o``
   * - nh_regs
     - +139.5
     - ``paddr_i``
     - ``prdata_o``

nh_recover and nh_mdp have no path from an input to an output.

The table above was measured with the boundary of a unit taken as its cells'
pins on the nets between units. The joined timing now reads the boundary as
the pins of the unit's instance, with the hierarchy kept. On the same
netlist nh_rob's worst port-to-port path is then +321.8 ps, from
``u_lq/redo_o`` to ``u_lq/u_ring/tail_q``, against +56.4 ps before. The
+56.4 ps path starts at a flop inside nh_rob, most likely counted because
the earlier boundary also took a load inside the unit on a net that leaves
it for an input. The other units' paths have not been measured again with
the new boundary.

Budgets
-------

Every unit and part run gets the maximum delays of its ports from the joined
block of the last ``make synth``. For each bit of each port of a unit, and
of each part cut from nh_sched, ``syn/timing.tcl`` reads at the pin of the
instance in the joined netlist the latest arrival a and the earliest required
time r, for the rising and the falling edge apart, and ``syn/budget.py``
places a boundary point b between them. At an input r is taken over the
loads inside the instance, and at an output over the loads outside it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Side
     - Maximum delay on ``clk_io``
   * - Receiving run's input
     - b - L
   * - Sending run's output
     - T - U - (b - L), with T the period

The receiver then checks r - b and the sender b - a, which add up to the
joined check r - a. The slack S = r - a is shared in proportion to the delay
on each side, and each side counts the clock tree it hangs on (L) as part of
its delay:

.. math::

   b = a + S \frac{a}{a + (T + 2L - U - r)}

A path through a unit from one port to another is then consistent. Its two
pins have the same slack S, and the delay d between them gives the output's
boundary point d + S d / (T + 2L - U - S) more than the input's, so the unit
keeps a share of S in its own run. Splitting every boundary halfway would
leave such a path no slack at all in the unit's run, because each of its two
pins would give half of S to the neighbour. For example, a boundary bit with
a = 500 ps and r = 2200 ps has S = 1700 ps and b = 1192 ps, which gives the
receiver 1093 ps of input delay and the sender 1636 ps of output delay, so
the sender keeps 692 ps and the receiver 1008 ps. A bit whose far side is one
of the block's own ports, with no unit behind it, has b = a at a unit's input
and b = r at its output, so the unit takes the whole of the joined slack
against the block's 1000 ps. Delays are rounded up to the picosecond, which
leaves each side at most 1 ps short. An input also gets the slew of its net in the joined block
(``set_input_transition``) and an output the pin capacitance of the loads
beyond it (``set_load``), so that a run sees the driver and the load of its
boundary. Wires between units are not modelled.

The budget file of a run is ``syn/budget/<run>.sdc``, with one ``nh_budget``
call per kind, bus, edge and value. ``syn/constraint.sdc`` sources it when
it exists, and a port that it names but the run lacks stops a layout, or
fails the synthesis verdict. Some paths of a run are not timed, each for the
reason below.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Paths left out
     - Reason
   * - To an output that nothing loads in the joined block, and from an
       input that a constant drives there
     - The block never times them.
   * - Between two ports of nh_sched_core that are one wire in the joined
       block (for example ``bank_wdata_i`` of a cut child fed straight from
       an input of nh_sched)
     - The wire belongs to no unit, and its delay in the part is an artefact
       of the cut.
   * - Every port-to-port path of a proof-size run, and of nh_sched_exec,
       whose figures are merged over its four instances
     - The input and output figures of such a run need not belong to one
       path. The full-size unit's own run in ``make synth`` times these
       paths bit by bit (nh_sched for the scheduler's parts), but no layout
       does.

A run at the proof size (``<unit>_proof``, and the scheduler's halves) keeps
the constraint's default port delays. Its buses are narrower than in the
joined block and hold other fields at other bits, and its logic has other
depths, so the full-size figures do not carry over. Mapped by port name,
with each bus taking its latest input bit and its earliest output bit, they
failed five of the seven proof-size runs in ``make synth UNIT=<run>``, by
104 to 484 ps (nh_lq_proof and nh_rename_proof register to output,
nh_freelist_proof and both halves input to register), while the full-size
units meet the same budgets. Such a run is evidence for the unit's own
logic at the smaller size, and its boundary is checked bit by bit in the
full-size unit's run of ``make synth``.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Run
     - Figures from
     - Mapping
   * - every unit (``make synth`` unit runs, full-size layouts)
     - ``u_<unit>``
     - bit by bit
   * - ``<unit>_proof``, nh_sched_half_a_proof, nh_sched_half_b_proof
     - none
     - default delays
   * - nh_sched_ready
     - ``u_sched/u_ready``
     - bit by bit
   * - nh_sched_bind
     - ``u_sched/u_bind``
     - bit by bit
   * - nh_sched_exec
     - the four ``u_sched/gen_exec[*].u_exec``
     - bit by bit, latest input and earliest output of the four, which is
       conservative
   * - nh_sched_core
     - ``u_sched``, less every child but ``u_room``, whose pins are the
       part's ports ``<child>__<pin>`` with their direction turned round
     - bit by bit

The runs go in this order:

.. code-block:: sh

   make synth            # units, joined block, figures
   make budget           # syn/budget/<run>.sdc from the joined block
   make synth-units      # unit runs timed again with their budgets
   make pnr UNIT=<run>

``make synth`` times its unit runs with the budget files in the tree, which
come from an earlier joined block, so the verdict on a unit's port-to-port
paths is only final once ``make budget`` has been run on the same RTL and
the unit runs have been timed again. Budget files are generated and
committed, and ``make budget`` must be run again after a change of the RTL
of a unit or of its neighbours, or of L. The flow itself does not see the budget file, so ``make pnr``
starts a run again from scratch when its budget file is newer than the run's
synthesis.

Layout
------

``make pnr UNIT=<run>`` takes one unit or part through the stock flow to the
final report, and ``make pnr-report`` reads each run into the table below:
cells and area without fillers, taps and decaps, utilization of the core,
worst setup and hold slack at the slow and fast corners from the extracted
parasitics, router DRC count and unrouted nets. A missing report, an
unparsed line, a negative slack, a DRC or an unrouted net fails it. A run
named ``<unit>_proof`` lays out that unit at the proof-size configuration
from the same files, and a part with a budget file is laid out with it.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Area (um2)
     - Util. (%)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - DRC
     - Unrouted
     - Earliest clock
     - Input latency
   * - nh_replay
     - 1925
     - 206
     - 66.6
     - +277.5
     - +52.3
     - +515.7
     - +15.6
     - 0
     - 0
     -
     -
   * - nh_regs
     - 6006
     - 699
     - 51.7
     - +27.7
     - +17.1
     - +401.9
     - +15.8
     - 0
     - 0
     - 65.3
     - 65.3
   * - nh_reconfig
     - 5164
     - 564
     - 54.5
     - +656.4
     - +16.2
     - +1260.9
     - +13.9
     - 0
     - 0
     - 65.9
     - 65.9
   * - nh_recover
     - 10821
     - 1151
     - 56.3
     - +387.7
     - +94.2
     - +1109.8
     - +14.7
     - 0
     - 0
     -
     -
   * - nh_sb
     - 25619
     - 3376
     - 33.4
     - +386.9
     - +26.8
     - +574.6
     - +16.2
     - 0
     - 0
     - 109.7
     - 109.7
   * - nh_sq_proof
     - 14481
     - 1712
     - 45.0
     - +62.4
     - +24.2
     - +422.6
     - +16.4
     - 0
     - 0
     - 82.6
     - 82.6
   * - nh_lq_proof
     - 21772
     - 2474
     - 33.5
     - +75.6
     - +23.2
     - +428.3
     - +13.0
     - 0
     - 0
     - 98.0
     - 98.0
   * - nh_rename_proof
     - 27056
     - 2993
     - 37.6
     - +31.4
     - +31.3
     - +382.6
     - +10.6
     - 0
     - 0
     - 99.7
     - 99.7
   * - nh_freelist_proof
     - 26036
     - 3027
     - 42.4
     - +51.2
     - +30.6
     - +415.8
     - +15.1
     - 0
     - 0
     - 94.8
     - 94.8
   * - nh_rob_proof (fails)
     - 20519
     - 2527
     - 34.5
     - -11.4
     - +32.7
     - +375.4
     - +17.1
     - 0
     - 0
     - 93.6
     - 93.6
   * - nh_sched_exec
     - 1571
     - 160
     - 62.5
     - +323.8
     - +51.3
     - +539.5
     - +17.8
     - 0
     - 0
     -
     -
   * - nh_sched_bind, RTL before the move bit, no budget (fails)
     - 2299
     - 230
     - 55.7
     - -317.7
     - +156.1
     - +243.5
     - +98.7
     - 0
     - 0
     -
     -
   * - nh_sched_bind, with its budget (fails)
     - 1669
     - 178
     - 44.6
     - -6.0
     - +144.0
     - +383.6
     - +93.2
     - 0
     - 0
     - none
     - 0.0

The RAM-macro column of ``make pnr-report`` is 0 in every row. The last two
columns give the measured earliest register clock arrival and the input clock
latency used. Rows without them were laid out before the input clock latency
was modelled, with the minimum input delay against the ideal clock, so every
registered input then took 100 to 130 ps of hold buffering. On nh_replay, run
to clock-tree synthesis both ways, the latency (59.4 ps) cut the hold buffers
from 855 to 615 and the worst hold slack before repair from -134.8 to
-75.4 ps. The rest of the buffering comes from the spread of the unit's own
tree (59.4 to 132.4 ps), the 50 ps uncertainty and the 20 ps repair margin.

Runs of this release
~~~~~~~~~~~~~~~~~~~~

nh_regs and nh_reconfig were laid out again on this release's RTL, with the
predictor's and the move-elimination registers, side by side at the default
utilization with three cores each, in 8 and 6 minutes. Both are clean. nh_regs
grew from 3,921 to 6,006 cells with the two sets of counters and their commit
inputs.

nh_rename_proof and nh_freelist_proof were laid out side by side on this
release's RTL of nh_rename and nh_freelist, with move elimination, with three
cores each. nh_rename_proof ran at 30% and 0.45 and nh_freelist_proof at the
default utilization. Both are clean. With the input clock latency, clock-tree
synthesis repaired hold with 5,322 buffers on 1,929 endpoints of
nh_rename_proof and 1,629 on 893 of nh_freelist_proof, and global route then
added 15 and 5. Detailed route needs 7.8 to 8.4 GB for either, and the
kernel's out-of-memory handler killed it twice in nh_rename_proof and once in
nh_freelist_proof while simulation builds shared the machine. Each restart
resumed from the global-route results, and the last, with the simulation
builds made the handler's first choice, took 44 minutes for both.

nh_sq_proof and nh_lq_proof were laid out on this release's RTL of nh_sq and
of the split nh_lq, beside one other layout and simulations, with three cores
each. nh_sq_proof ran at the default utilization in 46 minutes, and
nh_lq_proof at 30% and 0.45 in 40 minutes. Both are clean.

nh_sb and nh_rob_proof were laid out side by side on the RTL of this
release's nh_sb and nh_rob, at 30% and 0.45, with three cores each and
nothing else but simulations on the machine. nh_sb took 1 hour 34 minutes and
nh_rob_proof 1 hour 13 minutes. Both first detailed-route passes again left
over 8,000 violations (mostly end-of-line keep-out on M2), and the later
passes cleared them. nh_sb is clean. nh_rob_proof fails setup by 11.4 ps at
the slow corner on a path from the input ``lq_redo_i`` straight to the output
``commit_tag_o``, the unit's port-to-port commit path, which the run charged
1000 ps at each end, because the run had no budget. Timed by path group on
the routed netlist at the slow corner (``find_timing_paths`` on the run's
final database and parasitics, outside ``make pnr``), register to register
has +886.1 ps, input to register +618.0 ps and register to output +241.5 ps,
so only the port-to-port group fails. That run was made on the RTL before the
move bit and has not been repeated with a budget.

nh_recover was laid out from its RTL with the per-thread flush copy, in 35
minutes and 3.6 GB. nh_recover and nh_sb were laid out with the setup repair
capped at 300 steps a call. The three units above them in the table were laid
out before the cap and were not run again.

nh_sched_exec and nh_sched_bind, two parts of the scheduler, were laid out at
full size. nh_sched_bind fails setup by 317.7 ps at the slow corner on a path
from ``placed_count_i`` to ``placed_count_o``, on its RTL before the move bit.
The part is logic between ports, and the run charged 1000 ps of input and
output delay, which leaves 778 ps for a path that takes about 1100 ps. In the
block its inputs and outputs are inside the scheduler, so this figure does
not carry over, but the row fails as the flow measures it. Laid out again on
this release's RTL, it stopped in clock-tree synthesis, because the part has
no registers and the input clock latency step found no register arrival to
measure. That step now leaves the latency at zero in a design with no
register (see Constraints).

nh_sched_bind was then laid out on this release's RTL with its budget file
(``make through`` figures, 24 pairs) with two cores, in about 12 minutes on
a loaded machine. Clock-tree synthesis logged the zero latency, and the part
routed with no DRC and met hold at both corners (+144.0 ps and +93.2 ps) and
setup at the fast corner (+383.6 ps). It fails setup at the slow corner by
6.0 ps on a path from ``port_count_i`` to ``disp_fits_o``. That pair meets
in the part's own synthesis, so it has no budget and is still charged
1000 ps at each end, while the wires of the layout make it fail. A budget
for the pairs that come close to failing in the own run, and not only for
those that fail, would cover it.

Runs that did not finish
~~~~~~~~~~~~~~~~~~~~~~~~

Three more runs did not reach the final report. Their figures at the last
stage each reached are below, from the flow's own metrics (worst setup slack
at the slow corner and worst hold slack at the fast corner, before
extraction). The first two were made on the RTL of the last release before
the input clock latency, and the third on this release's nh_mdp with it.
nh_rename_proof has since been laid out clean.

.. list-table::
   :header-rows: 1

   * - Run
     - Last stage reached
     - Utilization (%)
     - Setup
     - Hold
     - Detailed-route violations
     - How it ended
   * - nh_rename_proof
     - global route
     - 43.9 after clock-tree synthesis
     - +21.7 after clock-tree synthesis
     - -101.0 after clock-tree synthesis
     -
     - failed, routing congestion
   * - nh_mdp
     - clock-tree synthesis
     - 46.8
     - +24.9
     - -275.2, not repaired
     -
     - stopped in global route
   * - nh_mdp (this release)
     - first detailed-route pass
     - 34.0 after global route
     - +57.3 after global route
     - +20.2 after global route
     - 10,124 at 40% of the first pass
     - killed for want of memory

nh_rename_proof failed global route twice. At 40% utilization and a placement
density of 0.55 it overflowed the first global route, and at 30% and 0.45 the
first global route had no overflow, but the hold repair then added 4,737
buffers and the incremental route overflowed. nh_mdp (37,403 cells then,
under the 40,000 that are laid out at full size) could not repair hold on all
4,789 endpoints that needed it after clock-tree synthesis, and its worst,
-275 ps, is at ``mode_q``, fed straight from ``live_i``. Both hold failures
came from the minimum input delay against the ideal clock, which the input
clock latency now relaxes. With it, this release's nh_mdp (39,684 cells, at
30% and 0.45, four cores) repaired hold after clock-tree synthesis with 5,876
buffers on 4,703 endpoints, and met setup and hold at global route with an
input clock latency of 171.8 ps. Its detailed route, 21 minutes in, was
killed by the kernel's out-of-memory handler at 12.5 GB, while a second
layout and several simulations shared the 24 GB machine.

The scheduler by its parts
~~~~~~~~~~~~~~~~~~~~~~~~~~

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
step, with slack from ``syn/timing.tcl``. Both runs called the flow's
``synth`` target and then ``syn/timing.tcl`` as ``make synth UNIT=nh_sched``
does, with the run named ``nh_sched_proof``, which selects the proof-size
configuration. They were made on the same machine one after the other, the
first on the RTL before these changes.

.. list-table::
   :header-rows: 1

   * - Part of nh_sched at the proof size
     - Cells before
     - Cells after
   * - Half A, own logic and age matrix
     - 20,807
     - 20,181
   * - Half B, own logic and age matrix
     - 19,693
     - 19,470
   * - Ready table (two before, one after)
     - 18,440
     - 9,982
   * - nh_sched own logic (issue registers, dispatch preparation, free
       search)
     - 8,409
     - 8,155
   * - Result booking (four ports)
     - 3,040
     - 2,997
   * - Room
     - 1,480
     - 1,554
   * - Port binding
     - 910
     - 940
   * - Whole scheduler
     - 72,779
     - 63,279
   * - Flops
     - 5,517
     - 5,165
   * - Worst slack, port-charged
     - -64.7
     - -88.6
   * - Worst slack, register to register
     - +970.4
     - +929.6

At full size, ``make synth UNIT=nh_sched`` on the RTL with the shared table
and the pair bits, but before the OR in the pair write and before the room's
registered counts, gave 232,040 cells and 15,567 flops against 248,604 and
16,903 before, a worst slack of -362 ps (before -345) and a
register-to-register slack of +709 ps (before +757), on a path from the
room's placed counts through the port binding and the dispatch write enables
into the age matrix of half A. The final RTL, with the registered counts as
well, is 238,350 cells in the synthesis table above, where the drop counts
set the scheduler's worst paths.

Only the halves grow with the entry count, about 2,500 cells an entry, and
the rest is about 23,600 cells at the proof size, so no entry count brings
the whole scheduler under the 30,000 cells that this machine routes in an
hour. We therefore lay out the scheduler by its parts, from the same files.
Together the runs below hold every cell of the scheduler once, with the
booking laid out once for its four identical instances. The cells are those
after the flow's synthesis step of each run.

.. list-table::
   :header-rows: 1
   :widths: 35 45 20

   * - Run
     - Part and size
     - Cells after synthesis
   * - ``make pnr UNIT=nh_sched_half_a_proof``
     - half A (int0, int1, ld0, st), 8 entries, two threads
     - 20,369
   * - ``make pnr UNIT=nh_sched_half_b_proof``
     - half B (int2, fp, ld1), 8 entries, two threads
     - 19,428
   * - ``make pnr UNIT=nh_sched_ready``
     - ready table, both classes, full size
     - 29,584
   * - ``make pnr UNIT=nh_sched_exec``
     - booking of one execution port
     - 780
   * - ``make pnr UNIT=nh_sched_bind``
     - port binding, full size
     - 1,509
   * - ``make pnr UNIT=nh_sched_core``
     - nh_sched's own logic and nh_sched_room, full size
     - 26,545 (``make synth UNIT=nh_sched_core``)

The halves are laid out at the proof size, because at full size a half is
about 92,000 cells, beyond this machine. Laying out the rest of nh_sched
with the halves and the ready table as hard blocks in the flow's
hierarchical mode is not set up, so the rest is a part of its own.

nh_sched_core is nh_sched with its halves, ready table, port binding and the
four booking instances cut out in the flow's synthesis step
(``syn/core.tcl``). Each cut instance is made a black box and then removed,
and its pins become ports of the part named ``<instance>__<pin>``, so the
part holds nh_sched's own logic and nh_sched_room and nothing that another
run holds. It is laid out at full size, because it fits the 30,000 cells, but
the cut leaves it 9,968 port bits, so its die is sized for the pins (see
Constraints). On its own the part fails port to port only from each half's
``valid_o`` to its ``write_slot_i`` (the free-slot search, -30.6 ps for half A
and -27.0 ps for half B), and meets every other group (register to register
+1536.4 ps, input to register +780.3 ps, register to output +580.7 ps).

The two halves were laid out side by side on this release's RTL at 40% and
0.55 with four cores each. Half B routed clean (24,961 cells, 47.1%, 0 DRC,
hold met at both corners, BC setup +255.7 ps) but fails setup at the slow
corner by 247.2 ps on a path from ``rob_head_i`` straight to
``grant_payload_o``, which the run charged 1000 ps at each end, because it had
no budget yet. Half A left 15,186 violations after its first detailed-route
pass and 3,828 after its third, and was stopped there when the time for it
ran out, so it is now spread at 30% and 0.45 for its next run. The ready
table and nh_sched_core have not been laid out.

Proof-size runs
~~~~~~~~~~~~~~~

After synthesis the proof-size units are 11,070 cells (nh_sq, before the
predictor state), 18,667 (nh_lq), 16,923 (nh_rob), 18,571 (nh_rename) and
19,208 (nh_freelist), and their layouts took one to two and a half hours each
on a shared machine. nh_lq_proof had 27,434 cells without taps and end caps
after global route in an earlier run, 3,073 of them hold buffers, and its
worst setup path was port to port (``alloc_i`` to ``alloc_lq_idx_o``, with
+964 ps register to register). The proof-size whole block was 170,112 cells
before the scheduler changes above. Detailed route of a proof-size unit needs
7.8 to 8.4 GB, and three of this release's routes were killed for want of
memory while simulation builds shared the machine.

Not laid out on this release's RTL
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

nh_rob_proof, nh_mdp, nh_sched_half_a_proof, nh_sched_half_b_proof with its
budget, the ready table and nh_sched_core have no layout of this release's
RTL. The commands that lay them out with their budgets are under Budget
runs.

Gate-level runs
---------------

``make netlist-regress`` passed all 24 runs of ``dv/netlist/tests.txt``, the
predictor tests ``mdp_train_smt1`` and ``mdp_isolation_wait`` among them, and
``make netlist-reset`` passed from X in Icarus, on the joined netlist of this
release's whole-block ``make synth``, with every unit behind a Verilator
library wrapper. Only the runs of that list went on the netlist, not the
whole test list, no timing is simulated, and ``make netlist-unit-test`` was
not run on this netlist. The Gate-level simulation section of the
Verification document gives each run with its time and memory.
