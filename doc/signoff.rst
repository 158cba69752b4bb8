Sign-off
========

The block is timed for 360 MHz (a 2,778 ps period) at the slow corner of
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
given on a virtual clock ``clk_io`` whose source latency L stands for the
insertion delay of the whole block's clock tree, and before the clock tree
exists ``clk_i`` has the same ideal latency. A signal that leaves one unit
and enters another is therefore timed in the two runs from the same
reference, and the sender's check plus the receiver's check is the joined
block's check when both trees reach L.

The tree is about twice as slow at the slow corner as at the fast one, so a
layout takes one L per corner, L\ :sub:`WC` = 140 ps and
L\ :sub:`BC` = 60 ps. The flow reads the libraries of both corners into a
single set of constraints, so ``syn/pnr_modes.tcl``, which the flow sources
at every step's design load, reads the step's SDC into one mode per corner,
sets each mode's latency, and joins each corner's libraries to its mode in a
scene named after the corner. Every repair and report of the flow, and the
final figures, then time each corner with its own latency. The two figures
are the mean register clock arrival of the six runs with registers in this
release's first layout attempt, averaged over the runs (139 ps at WC and
65 ps at BC, from per-run means of 121 to 165 ps and 50 to 87 ps), rounded to
the nearest 20 ps. ``make pnr`` prints each run's earliest and latest
register clock arrival to check them.

Synthesis and the budget split take L = 100 ps. Before layout every clock is
ideal, so L moves every register and port together and changes no slack, and
in the split it only decides each side's share (see Budgets).

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Constraint
     - Value and reason
   * - Period and uncertainty
     - 2,778 ps and 50 ps (U), the same in every run.
   * - Clock latency
     - In layout, 140 ps in the WC mode and 60 ps in the BC mode, the source
       latency of ``clk_io`` and the ideal latency of ``clk_i`` until
       clock-tree synthesis, after which the flow propagates ``clk_i``. In
       synthesis and the budget split, L = 100 ps.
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
     - Over twice as many cells as nh_sb.
   * - nh_lq_proof
     - 30%, 0.45
     - Left 6,590 violations after its first detailed-route pass at 40%.
   * - nh_sched_half_a_proof
     - 30%, 0.45
     - Left 15,186 violations after its first pass and 3,828 after its
       third at 40% and 0.55.
   * - nh_sched_core
     - 4%, 0.55
     - 10,106 port bits. The pin placer keeps pins two tracks apart on M4
       and M5, and at 5% the die had 9,684 pin positions, so the run stopped
       in pin placement.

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
reset net has no buffers and no wire, and its port has an ideal driver, so the
reset is in effect an ideal network there: recovery is checked against the
port's 1000 ps and the flop's arc alone. Removal is a hold check, and like
every hold check it is judged only after the clock tree, in ``make pnr``,
where the flow has buffered the reset net (in its ``repair_design`` step) and
the routed figures include the buffered tree. The joined block is judged on
its worst setup slack, which covers every group but removal. A run with
asynchronous reset pins and no recovery or removal path, a budget file that
names a port the run lacks, and a missing or unparsed report line all fail the
verdict. The joined block is timed with its hierarchy kept
(``OPENROAD_HIERARCHICAL``), so that the pins of each unit and part can be
named, and it also prints each unit's worst port-to-port path.

Results of this release
~~~~~~~~~~~~~~~~~~~~~~~

The nh_smt row below is the joined netlist of one ``make synth`` on this
release's RTL (commit 5b71eaf), judged on its worst slack. The unit rows are
the unit runs of ``make synth-units`` on the same netlists, each timed with
the budget file that ``make budget`` then wrote from that joined block (the
files in the tree). A second ``make synth`` on the same RTL, from an empty
build folder, gave the same nh_smt row and the same unit figures. Slack is
in ps at the slow corner.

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
     - Recovery
     - Removal (shown)
     - Reset-to-out
   * - nh_smt
     - 1013496
     - 125221
     - 86686
     - +48
     - +48
     - +366
     - +271
     - +119
     - +1735
     - -43
     - +705
   * - nh_rename
     - 145473
     - 18438
     - 15773
     - +48
     - +1032
     - +89
     - +48
     - +119
     - +1735
     - -43
     - none
   * - nh_freelist
     - 161175
     - 18924
     - 9548
     - +51
     - +1041
     - +82
     - +280
     - +51
     - +1735
     - -28
     - none
   * - nh_rob
     - 179223
     - 21993
     - 19435
     - +27
     - +760
     - +107
     - +27
     - +72
     - +1735
     - -43
     - none
   * - nh_recover
     - 6467
     - 826
     - 812
     - +97
     - +1726
     - +952
     - +97
     - none
     - +1735
     - -28
     - none
   * - nh_sched
     - 237295
     - 29888
     - 16982
     - +30
     - +704
     - +86
     - +265
     - +30
     - +1735
     - -43
     - none
   * - nh_replay
     - 773
     - 126
     - 191
     - +74
     - +2290
     - +74
     - +184
     - +92
     - +1735
     - -28
     - none
   * - nh_lq
     - 120621
     - 14167
     - 7693
     - +26
     - +1088
     - +38
     - +26
     - +50
     - +1735
     - -43
     - none
   * - nh_sq
     - 87222
     - 10204
     - 6733
     - +5
     - +1525
     - +67
     - +168
     - +5
     - +1735
     - -43
     - none
   * - nh_sb
     - 21186
     - 2962
     - 2751
     - +12
     - +1511
     - +12
     - +43
     - +45
     - +1735
     - -43
     - none
   * - nh_reconfig
     - 3159
     - 424
     - 441
     - +34
     - +2000
     - +115
     - +34
     - none
     - +1735
     - -43
     - none
   * - nh_regs
     - 3833
     - 544
     - 573
     - +105
     - +1930
     - +105
     - +380
     - +140
     - +1735
     - -43
     - +705
   * - nh_mdp
     - 46732
     - 6604
     - 5422
     - +151
     - +680
     - +175
     - +151
     - none
     - +1735
     - -43
     - none

The whole block meets 360 MHz before layout, with +48 ps at worst, and every
unit meets its judged groups against its budget, nh_sq with the least margin
(+5 ps port to port) and nh_sb next (+12 ps input to register, from
``sb_enq_i``). The removal column is the ideal reset network before placement
and is judged only in layout. The parts cut from the scheduler
(nh_sched_half_a_proof, nh_sched_half_b_proof, nh_sched_ready, nh_sched_bind,
nh_sched_core) have no row, because on this RTL they were synthesized only as
the first step of their layouts (see The scheduler by its parts). Each unit's
worst path from an input to an output in the joined block is below.
nh_recover, nh_reconfig and nh_mdp have none.

.. list-table::
   :header-rows: 1

   * - Unit
     - Slack in the joined block
     - Startpoint
     - Endpoint
   * - nh_rename
     - +119.3
     - ``fe_uop_i[753]``
     - ``fe_take_count_o[1]``
   * - nh_freelist
     - +297.8
     - ``u_rename/fl_pop_thread_o[0]$_DFFE_PN0P_/QN``
     - ``fe_take_count_o[2]``
   * - nh_rob
     - +359.0
     - ``u_lq/redo_o[63]$_DFF_PN0_/QN``
     - ``u_sb/slot_region_q[8]$_DFFE_PN0P_/D``
   * - nh_sched
     - +363.0
     - ``u_rename/r2_valid_q$_DFF_PN0_/QN``
     - ``fe_take_count_o[2]``
   * - nh_replay
     - +723.1
     - ``u_lq/gen_pipe[0].u_pipe/outcome_o[1]$_DFF_PN0_/QN``
     - ``u_sched/u_half_a/ready1_q[20]$_DFFE_PN0P_/D``
   * - nh_lq
     - +306.0
     - ``u_rename/r2_valid_q$_DFF_PN0_/QN``
     - ``fe_take_count_o[2]``
   * - nh_sq
     - +48.3
     - ``u_rob/u_window/window_valid_q[3]$_DFF_PN0_/QN``
     - ``u_sb/slot_region_q[8]$_DFFE_PN0P_/D``
   * - nh_sb
     - +493.5
     - ``u_reconfig/live_o[39]$_DFFE_PN0P_/QN``
     - ``u_sb/slot_region_q[8]$_DFFE_PN0P_/D``
   * - nh_regs
     - +139.5
     - ``paddr_i[3]``
     - ``prdata_o[4]``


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
parasitics, recovery and removal at both corners, the paths from ``rst_ni``
to the outputs, router DRC count, unrouted nets, and the earliest and latest
register clock arrival over both corners. A missing report, an unparsed line,
a negative slack, a DRC or an unrouted net fails it. A run named
``<unit>_proof`` lays out that unit at the proof-size configuration from the
same files.

Runs of this release
~~~~~~~~~~~~~~~~~~~~

Every run below was made with the constraints above, a clock latency for
each corner, on the RTL of this release (commit 5b71eaf) and with the budget
files of the tree, which ``make budget`` wrote from the joined block of the
``make synth`` of that RTL. The proof-size runs keep the default port delays
(see Budgets). The runs went side by side in one clone, with two
cores each. Slack is in ps, and the register clock columns give the earliest
and the latest arrival over both corners.

.. list-table::
   :header-rows: 1

   * - Run
     - Cells
     - Util. (%)
     - WC setup
     - WC hold
     - BC setup
     - BC hold
     - Recovery WC / BC
     - Removal WC / BC
     - DRC
     - Register clock
     - Verdict
   * - nh_regs
     - 6023
     - 51.8
     - +31.8
     - +56.6
     - +387.7
     - +13.3
     - +1171.3 / +1469.5
     - +97.2 / +31.7
     - 0
     - 65.0 to 145.3
     - passes, reset to outputs +572.5 setup and +52.1 hold
   * - nh_sched_bind
     - 1570
     - 42.9
     - +120.1
     - +75.8
     - +162.5
     - +38.1
     - none
     - none
     - 0
     - no register
     - passes
   * - nh_sq_proof
     - 15093
     - 46.2
     - +646.7
     - +83.9
     - +1194.4
     - +18.3
     - +1439.1 / +1608.8
     - +164.4 / +55.3
     - 0
     - 82.1 to 173.1
     - passes, at the default port delays of a proof-size run
   * - nh_lq_proof
     - 24805
     - 36.6
     - +238.8
     - +90.3
     - +1068.9
     - +17.6
     - +1075.5 / +1450.1
     - +196.8 / +61.8
     - 0
     - 94.1 to 194.9
     - passes
   * - nh_rob_proof
     - 23468
     - 36.9
     - +300.6
     - +91.5
     - +1014.9
     - +15.8
     - +1145.0 / +1463.2
     - +238.8 / +88.3
     - 0
     - 97.1 to 200.0
     - passes
   * - nh_rename_proof
     - 33601
     - 43.6
     - +173.5
     - +95.1
     - +946.3
     - +14.4
     - +1023.3 / +1423.8
     - +219.8 / +69.9
     - 0
     - 100.0 to 198.6
     - passes
   * - nh_freelist_proof
     - 26765
     - 43.1
     - +355.5
     - +84.1
     - +1117.0
     - +15.5
     - +1085.7 / +1434.5
     - +170.4 / +56.8
     - 0
     - 94.3 to 194.6
     - passes
   * - nh_sched_half_b_proof
     - 29585
     - 48.8
     - +316.7
     - +91.1
     - +1062.5
     - +13.7
     - +1050.1 / +1432.8
     - +161.9 / +49.9
     - 0
     - 89.1 to 188.2
     - passes
   * - nh_replay
     - 1580
     - 58.6
     - +15.7
     - +15.0
     - +60.1
     - +1.6
     - +1453.5 / +1601.8
     - +77.1 / +32.1
     - 0
     - 52.2 to 129.7
     - passes
   * - nh_sched_exec
     - 1208
     - 52.2
     - +17.2
     - +44.0
     - +80.2
     - +1.0
     - +1380.2 / +1569.1
     - +68.4 / +29.3
     - 0
     - 49.0 to 122.7
     - passes
   * - nh_recover
     - 8620
     - 48.4
     - +67.9
     - +45.8
     - +124.0
     - +10.7
     - +1132.7 / +1450.6
     - +113.0 / +38.4
     - 0
     - 64.8 to 138.2
     - passes
   * - nh_reconfig
     - 5354
     - 55.3
     - -5.9
     - +59.8
     - +61.4
     - +13.0
     - +1266.6 / +1527.6
     - +83.6 / +31.0
     - 0
     - 65.4 to 152.2
     - fails

nh_reconfig fails setup at the slow corner by 5.9 ps at ``live_o[143]``. The
path starts at a register (``DFFASRHQNx1``, clock to output 94.5 ps) whose
clock arrives at 149.9 ps, 9.9 ps later than L\ :sub:`WC`, and goes through
one inverter and one output buffer, while its budget leaves the sender 144 ps
after the edge. This is the second attempt at its figures and the better of
the two, because the first, below, failed by 65.2 ps.

The first attempt took one latency, L = 100 ps, at both corners, with the
budgets written from the joined block of the RTL before this release's
repairs. nh_regs, nh_sched_bind and nh_sq_proof passed. nh_replay failed
hold at the slow corner by 25.7 ps, nh_sched_exec hold at the fast corner by
48.4 ps, nh_recover hold at the fast corner by 25.6 ps, and nh_reconfig
setup at the slow corner by 65.2 ps and hold at the fast corner by 25.9 ps.
Each failure came from a register clock far from L: the earliest arrivals
were 49 to 83 ps at the fast corner and the latest 124 to 171 ps at the slow
one, so at the fast corner a sending register was asked to hold its output
until L + H = 150 ps although its clock came about 50 ps before L, and at the
slow corner a receiving register whose clock came after L was asked for more
hold delay on its inputs, which the hold repair then put on paths short of
setup margin. The latency of each corner above is the fix.

The runs below have no final figures of this release:

* nh_sb: its detailed route was killed by the kernel's out-of-memory
  handler after 18 minutes, at 9.1 GB, while two other layouts routed beside
  it. Its first pass left 9,475 violations and its second was ending with
  8,403. Its runs at 40% and 0.55 had left more than 9,000 after the first
  pass as well.
* nh_sched_half_a_proof: stopped in detailed route after 50 minutes, at
  9.4 GB, during its second pass, with 13,525 violations left by its first,
  to leave memory to the unit runs. Its first attempt, at 40% and 0.55, left
  15,186 violations after its first pass and 3,828 after its third.
* nh_mdp: stopped in detailed route after 20 minutes at 20% of its first
  pass, when it had grown to 13.5 GB and the machine had 1 GB left. It has
  about 47,000 cells after synthesis, above the 30,000 that this machine
  routes in an hour.
* nh_sched_core: its detailed route was killed by the kernel's
  out-of-memory handler at 20.8 GB, early in its first pass. Its die is
  sized for 10,106 pins at 4% utilization.
* nh_sched_ready: its first detailed route was killed by the kernel's
  out-of-memory handler after 37 minutes, at 8.7 GB, while the joined timing
  of ``make synth`` shared the machine. The second left 27,406 violations
  after its first pass and 10,405 after its second, and was still routing
  (9.7 GB) when these figures were taken.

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
well, is 237,295 cells in the synthesis table above, where the drop counts
set the scheduler's worst paths.

Only the halves grow with the entry count, about 2,500 cells an entry, and
the rest is about 23,600 cells at the proof size, so no entry count brings
the whole scheduler under the 30,000 cells that this machine routes in an
hour. We therefore lay out the scheduler by its parts, from the same files.
Together the runs below hold every cell of the scheduler once, with the
booking laid out once for its four identical instances. The cells are those
after the flow's synthesis step of each run of this release.

.. list-table::
   :header-rows: 1
   :widths: 35 45 20

   * - Run
     - Part and size
     - Cells after synthesis
   * - ``make pnr UNIT=nh_sched_half_a_proof``
     - half A (int0, int1, ld0, st), 8 entries, two threads
     - 22,583
   * - ``make pnr UNIT=nh_sched_half_b_proof``
     - half B (int2, fp, ld1), 8 entries, two threads
     - 21,907
   * - ``make pnr UNIT=nh_sched_ready``
     - ready table, both classes, full size
     - 29,584
   * - ``make pnr UNIT=nh_sched_exec``
     - booking of one execution port
     - 780
   * - ``make pnr UNIT=nh_sched_bind``
     - port binding, full size
     - 1,412
   * - ``make pnr UNIT=nh_sched_core``
     - nh_sched's own logic and nh_sched_room, full size
     - 23,476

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
the cut leaves it 10,106 port bits, so its die is sized for the pins (see
Constraints).

Of the scheduler's parts, half B, nh_sched_bind and nh_sched_exec have
passing layouts in this release (Runs of this release). Half A, the ready
table and nh_sched_core have none, for the reasons given there.

Gate-level runs
---------------

Both runs below used the joined netlist of the ``make synth`` of this
release's RTL (commit 5b71eaf, 1,013,496 cells), whose figures are those of
Results of this release above, and the testbench of the tree.

``make netlist-regress`` built the netlist from an empty folder with
``SIM_JOBS=2``, every unit behind a library wrapper, and ran the 30 tests of
``dv/netlist/tests.txt`` one at a time, the tests of this release's repairs
among them. All 30 pass, in 2.2 s (smoke) to 202 s (reconfig_smt4_to_smt2),
at most 108 MB each, and the whole target took 72 minutes.
retain_after_amo 801 met its AMO write at 9 of its 35 sweep points, with no
wrong load value. The target's own last step, the reset check, stopped
before Icarus because 8.5 GB were free against the 12 GiB it asks for, so the
target failed on that step alone.

``make netlist-reset UNIT=nh_smt``, run on its own afterwards, passes: started
from X in Icarus, every control output was known and idle through reset, and
the build after reset ended by cycle 87. Icarus took 75 s and 11.0 GB to
compile the netlist and 150 s and 4.0 GB to run it.

``make netlist-unit-test``, one unit's netlist with the PDK's cell models
among the RTL of the others, was not run on this netlist.

An earlier run of the same list on a netlist of the same RTL, whose build
folder and logs were lost with its machine, was seen to fail retain_after_amo
801 at the sweep points of the AMO's write cycle. The run above does not
repeat it, and its cause was not found.
