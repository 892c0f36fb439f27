Sign-off
========

The full design is synthesized and timed at the ASAP7 slow corner by
``make synth``. Layout and the netlist checks run outside CI, on the units
listed below and on the full synthesized netlist. Which tool runs each step is
given in ``tools/README.rst``.

Layout
------

At about 780,000 cells the full design is too large to lay out whole, so we
lay it out unit by unit. Each unit is synthesized alone with the layout
constraints, then placed and routed under the stock OpenROAD flow scripts for
ASAP7 from one configuration (``pnr/config.mk``, with the units in
``pnr/units.mk``) and one SDC (``pnr/ytd.sdc``). After the flow,
``pnr/signoff.tcl`` times the routed design with its extracted parasitics at
the slow (WC) and the fast (BC) corner, and counts cells, macros and routed
nets. ``pnr/report.py`` prints one table for every unit and fails on a
missing report, a missing section or a line that it cannot parse.

A unit passes when every net of two pins or more is routed with no wiring
fault, the router reports no DRC violation, and setup and hold slack are
zero or more at both corners.

Constraints
~~~~~~~~~~~

The clock is 1,667 ps (600 MHz). Every port of a unit meets a register of the
neighbouring block on the same clock.

.. list-table::
   :header-rows: 1

   * - Delay
     - Value
     - Reason
   * - Input, maximum
     - 333 ps
     - the neighbour takes a fifth of the period
   * - Output, maximum
     - 333 ps
     - the neighbour takes a fifth of the period
   * - Input, minimum
     - 40 ps
     - fastest clock-to-output of the neighbour
   * - Output, minimum
     - -30 ps
     - hold time of the neighbour

The delays count from the clock's arrival at one register of the unit, the
first register clock pin in name order, and not from the ideal clock edge.
The RAM macros count as registers here, so the bank's reference is the
clock pin of its first macro. The neighbour's registers hang on the same
clock tree as the unit's own, so
their launch and capture carry the same insertion delay. Against the ideal
clock, the whole insertion delay of a unit's tree would count against input
hold and output setup, and in favour of input setup and output hold. The
scheduler's tree reaches its registers about 350 ps after the edge at WC, so
the error is a fifth of the period. Before the clock tree is built, the
clock is ideal at the reference pin too. The spread of latencies of a unit's
tree bounds how far the reference can differ from any other register or
macro: 2.3 ps in the egress engine, 13.7 ps in the scheduler and 220.6 ps in
the bank (figures of the clock tree step). The bank's tree reaches its
macros about 250 ps before its registers at WC, so its inputs are timed
against the early end of its tree.

Two settings change what is timed, each for the reason given:

- Port delays are given against the clock at a register of the unit, for
  the reason above (``-reference_pin`` of the port delays in
  ``pnr/ytd.sdc``).
- Paths from ``rst_n`` are not timed through floorplan and global placement,
  because the reset reaches every register of a unit through one unbuffered
  net until placement builds its buffer tree. ``pnr/time_resets.tcl`` takes
  the exception back before the clock tree is built, so the clock tree, every
  later repair and the sign-off timing include ``rst_n`` with the delays
  above.

Unit synthesis reads the same SDC but times ``rst_n`` from the start. It
builds its own buffer trees, so it takes the false path back as soon as the
SDC is read, and every unit netlist handed to layout is built with the paths
from ``rst_n`` timed at the input delay above. Earlier unit runs kept the
exception, so their netlists and unit-run slacks left ``rst_n`` untimed.
The layout flow keeps the exception until the clock tree as before.

With ``rst_n`` timed, no unit's worst path starts at ``rst_n``. The least
slack of a path from ``rst_n`` is 286.8 ps, in the scheduler, where the
reset meets the min-tree's merge selects (``make pnr-synth-scheduler``).
The timed reset still moves a unit's other paths, because synthesis builds
the unit differently around a reset input that arrives a fifth of the
period late. The worst slack of the result writer fell from 110.9 ps to
-56.5 ps with no change of RTL.

Units
~~~~~

.. list-table::
   :header-rows: 1

   * - Unit
     - Top and size
     - Make target
   * - bank
     - ``ytd_ram_1rw`` with 4,096 rows of 128 bits, one of the sixteen cell
       buffer banks, in 16 RAM macros
     - ``make pnr-bank``
   * - egress
     - ``ytd_egress_engine``, one of the dispatcher's eight engines
     - ``make pnr-egress``
   * - scheduler
     - ``ytd_scheduler``, whole
     - ``make pnr-scheduler``
   * - ingress
     - ``ytd_ingress_port``, one of the four ports
     - ``make pnr-ingress``
   * - cellbuf
     - ``ytd_cell_buffer`` with ``BANK_ROWS=256``: free lists, chain RAMs,
       readers, walkers and the slot rotation, with banks of 256 rows in
       one RAM macro each
     - ``make pnr-cellbuf``
   * - dispatcher
     - ``ytd_dispatcher``, whole, with its credit counters, turn logic and
       eight egress engines
     - ``make pnr-dispatcher``
   * - qm
     - ``ytd_queue_manager``, whole
     - ``make pnr-qm``
   * - tracker
     - ``ytd_tile_tracker``, whole
     - ``make pnr-tracker``
   * - writer
     - ``ytd_result_writer``, whole
     - ``make pnr-writer``
   * - sequencer
     - ``ytd_frame_sequencer``, whole
     - ``make pnr-sequencer``
   * - regs
     - ``ytd_regs``, whole
     - ``make pnr-regs``

Results of ``make pnr`` in ps at 1,667 ps. The bank and the ingress port
were laid out again on commit e98fa9c ("Interface: a frame's context returns
only once every tile admitted to it has been dispatched or dropped"), from
unit netlists synthesized with ``rst_n`` timed. Their RTL has not changed
since their earlier layouts. The egress engine, the scheduler and the
register block were laid out on this release's RTL from unit netlists
synthesized with ``rst_n`` untimed, and they were not laid out again. The
cell buffer, the dispatcher, the queue manager, the tile tracker, the result
writer and the frame sequencer stop in the router and have no row here
(below). A unit whose flow stopped before the sign-off timing has no
slacks, and ``pnr/report.py`` fails on it.

.. list-table::
   :header-rows: 1

   * - Unit
     - Cells
     - Macros
     - Setup WC
     - Hold WC
     - Setup BC
     - Hold BC
     - Routed nets
     - Router DRC
     - Layout time
   * - bank
     - 3,492
     - 16
     - 407.5
     - 56.9
     - 877.0
     - 27.0
     - 5,683 of 5,683
     - 0
     - 106 s
   * - egress
     - 10,216
     - 0
     - 699.6
     - 47.7
     - 950.4
     - 14.2
     - 10,519 of 10,519
     - 0
     - 62 s
   * - scheduler
     - 112,268
     - 0
     - 218.1
     - 32.9
     - 750.6
     - 15.6
     - 123,102 of 123,102
     - 0
     - 186 s
   * - ingress
     - 26,281
     - 0
     - 570.6
     - 35.0
     - 954.9
     - 14.8
     - 36,371 of 36,371
     - 0
     - 286 s
   * - regs
     - 228,712
     - 0
     - 236.2
     - 28.9
     - 738.1
     - 10.7
     - 243,756 of 243,756
     - 0
     - 299 s

Cells count logic, buffers and clock tree cells, without taps, fillers and
decaps. Layout time is the sum of the flow's steps on a shared machine,
with two cores for the bank, four for the ingress port, three for the
egress engine and the register block, and two for the scheduler. The
target took 166 s for the bank and 370 s for the ingress port, unit
synthesis included.

The register block at a placement density of 0.60 ended detailed routing
with one violation left, and the flow stopped at extraction on two shorts
(``status.ring_write`` and ``status.window_start``). At 0.50, which its
pin-bound die leaves room for, it routes clean.

The bank, the egress engine and the scheduler pass. The least setup slack
of the scheduler is on a path from ``head.head`` into ``u_slack.drop_flag``
at both corners. The least hold slack is on a path from ``head.head``
straight into ``u_slack.snap_cells`` at WC.

The scheduler's ports carry the whole configuration and head interfaces,
36,712 bits of which most are never read (8,103 have a load). Their pins,
one track apart, set its die. Horizontal pins go on M4 and vertical pins on
M5 and M7, which gives 39,926 places on a die of 350 um square. M6 takes no
pins, because the platform's power grid brings its M6 straps out as pins on
the left and right edges. The clock tree reaches the registers 341 ps to
354 ps after the edge at WC, and hold repair inserted 455 buffers.

The ingress port and the register block pass. The least setup slack of
the ingress port is on a path from ``cell_wr.cell_take`` into
``cells_left`` at both corners, and that of the register block on a path
from the registered read address into ``prdata`` at WC. The least hold
slack of the register block is on a path from ``pwdata`` into ``wdata_q``
at WC.

The units with the platform's register-file macros, which hold every
1R1W array of the design over 4,096 bits, do not route clean: the cell buffer, the
dispatcher, the queue manager, the tile tracker, the result writer and the
frame sequencer. The router stops with violations left because their count
no longer falls, and the flow then stops, at the extraction of parasitics
or, for the queue manager, the result writer and the frame sequencer, at
the end of detailed routing with nets left unrouted. These units have no sign-off timing and no sign-off report. Nearly all
violations lie at the pin edges of those macros. In the dispatcher, 2,015
of the 2,032 violations lie within 0.3 um of a macro's pin edge, and 1,147
of them involve the macro's own M4 power stripes. The register-file macros
bring their pins out three M4 tracks apart, and their M4 power stripes
start 0.048 um inside the pin edge, level with some of the pins. The RAM
macros of the bank, with pins six tracks apart and M4 blocked over the whole
macro, route with no violation. With a 2 um halo the dispatcher ended at
2,139 violations, and with 10 um in front of each pin edge at 2,032. An M4
routing obstruction over each register-file macro from 0.048 um inward made
it worse (more than 5,000 violations part way), so that run was stopped and
the obstruction dropped. These six layouts are unfinished for this release.
In all six, placement, the clock tree and global routing ran through, so
their dies and pin settings work.

Where each of these layouts stopped, from ``make pnr-UNIT``. The cell
buffer and the result writer ran on commit e98fa9c with four cores, from
unit netlists synthesized with ``rst_n`` timed. The other four ran on
commit df91801 with one core and were not run again. The time is the wall
time of the target, unit synthesis included.
The setup slack is the estimate of the global route step at WC, which the
flow prints before detailed routing. It is not a sign-off figure, and
there is none for hold.

.. list-table::
   :header-rows: 1

   * - Unit
     - Register-file macros
     - Violations left
     - Where the flow stopped
     - Setup WC after global route
     - Time to the stop
   * - cellbuf
     - 64 (and 16 RAM macros of the banks)
     - 6,532
     - extraction, 370 faults of the layout
     - 344.1 ps
     - 1,458 s
   * - dispatcher
     - 16
     - 2,032
     - extraction, 271 faults of the layout
     - 130.6 ps
     - 473 s
   * - qm
     - 36
     - 4,215
     - detailed route, with nets left unrouted
     - 83.7 ps
     - 1,022 s
   * - tracker
     - 6
     - 258
     - extraction, 52 faults of the layout
     - 94.9 ps
     - 202 s
   * - writer
     - 72
     - 1,733
     - detailed route, with nets left unrouted
     - 163.4 ps
     - 1,175 s
   * - sequencer
     - 32
     - 3,205
     - detailed route, with nets left unrouted
     - 224.9 ps
     - 669 s

Every unit that takes the configuration interface whole has its die set by
its pins, as the scheduler has, with pins one track apart on M4, M5 and M7.
Most of those bits are never read in the unit, so the die is far larger than
its cells need. The ports are left as they are for this release.

.. list-table::
   :header-rows: 1

   * - Unit
     - Pins
     - Die
     - Cell area after unit synthesis
   * - ingress
     - 32,588
     - 320 um square
     - 1,924 um2
   * - dispatcher
     - 35,155
     - 340 um square
     - 16,028 um2
   * - qm
     - 36,993
     - 350 um square
     - 16,798 um2
   * - tracker
     - 33,387
     - 330 um square
     - 9,345 um2
   * - writer
     - 35,385
     - 340 um square
     - 27,049 um2
   * - sequencer
     - 34,432
     - 340 um square
     - 26,684 um2
   * - regs
     - 38,985
     - 370 um square
     - 23,968 um2

The areas include the RAM macros of each unit. The cell buffer has 3,459
pins and takes its die from a core utilization of 30 %.

The cell buffer is laid out with ``BANK_ROWS=256``, a parameter of
``ytd_cell_buffer`` that sets the rows of its sixteen banks and defaults to
the full 4,096, so the shipped build is unchanged. Each bank is then one
RAM macro of 256 rows instead of sixteen, 16 macros in place of 256. This
leaves out the 240 other macros of the banks, the wiring from the slot
rotation to them, and the upper four row bits of every bank address with
their multiplexers, which synthesis removes because no bank reads them. One
full bank is laid out alone as the unit ``bank``. The free lists and the
chain RAMs keep their full depth.

The scheduler one change earlier ("Scheduler: local copy of now, late
test in byte slices, trees carry stream numbers only") passed on the same
die: 114,681 cells, setup 319.9 ps and hold 26.7 ps at WC, setup 828.8 ps
and hold 16.4 ps at BC, 125,700 of 125,700 nets routed, no router DRC
violation, 590 s. On that RTL, with vertical pins on M5 alone and a die of
470 um square, it passed too: 115,630 cells, setup 220.2 ps and hold
20.4 ps at WC, setup 814.1 ps and hold 16.9 ps at BC, 126,651 of
126,651 nets routed, no router DRC violation, 946 s. Its tree reached the
registers 384 ps to 408 ps after the edge, and hold repair inserted 277
buffers.

The scheduler was also laid out once on its RTL before this release's
scheduler timing changes, with the same constraints and the 470 um die. It passed as
well: 119,329 cells, setup 156.9 ps and hold 37.1 ps at WC, setup 694.6 ps
and hold 18.4 ps at BC, 130,068 of 130,068 nets routed, no router DRC
violation, 1,626 s. Timed once more by hand with the port delays against
the ideal clock, that routed scheduler misses hold
by 319.1 ps at WC and 179.8 ps at BC, and shows 106.6 ps more setup slack at
WC than it has. The layout before the change of constraints, on the RTL
before this release's timing changes, missed hold by 324.6 ps at WC and
197.6 ps at BC on paths from input ports and stopped at its limit of 22,515
hold buffers. Its setup figure of -120.8 ps had 412 ps of tree latency in
its favour on the path from ``cfg.now``.

What the layout leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~

- The cell buffer, the dispatcher, the queue manager, the tile tracker, the
  result writer and the frame sequencer have no routed layout free of
  violations and no sign-off timing, as described above.
- Three of the four ingress ports are not laid out, because every port runs
  the same logic.
- The cell buffer's banks are laid out at 256 rows, as described above.
- The queue manager, the tile tracker and the frame sequencer were
  restructured after their layout runs, which stopped at the register-file
  macros, and they were not laid out again on this release's RTL.
- In ``make synth`` of the full design on this release's RTL the result
  writer misses the clock by 72.9 ps (a row engine's emitted-beat address),
  the queue manager by 11.1 ps (the tracker's admission descriptor into the
  class rooms) and the tile tracker by 9.8 ps (the tag state port's turn).
  Runs of ``make synth`` that differ only in other units' RTL have moved a
  unit's worst slack by about 100 ps (the result writer read -48.5, -88.2,
  -149.3 and -72.9 ps in four runs of this release with its RTL unchanged),
  so a figure per unit from one run is a sample.
- The wiring between units and across the top level is not laid out, so no
  path between units is timed after layout.
- A unit laid out alone stands in for its neighbours with one of its own
  registers. In the full design the neighbours sit elsewhere on a larger
  tree, and the skew between units is not known until the top level is laid
  out.
- The flow's router DRC is the only layout rule check. No LVS, no DRC deck
  beyond the router's and no IR drop analysis was run.

Netlist checks
--------------

.. list-table::
   :header-rows: 1

   * - Check
     - Make target
     - Result
   * - Each routed netlist equal to the RTL of its unit, from a reset of two
       cycles on ``rst_n`` (the bank has no reset), macros compared at their
       pins
     - ``make pnr-equiv``
     - equivalent for the bank (3 s), the ingress port (168 s) and the
       cell buffer at ``BANK_ROWS=256`` (20 s) on their layouts of commit
       e98fa9c, the cell buffer's with violations left. Equivalent for the
       register block (130 s), the egress engine (13 s) and the scheduler
       (2 minutes) on their layouts of this release, and for the
       scheduler's three earlier layouts on earlier versions of its RTL.
       The routed netlists of the dispatcher (15 s) and the tile tracker
       (18 s), from their layouts of commit df91801 with violations left,
       were proved equivalent as well. The result writer's layout of commit e98fa9c,
       the queue manager and the frame sequencer have no routed netlist, so
       their checks fail.
   * - The full synthesized netlist runs ``test_one_frame_end_to_end`` of
       the top-level bench in the simulator: two tiles of one frame are
       admitted, dispatched, written, and their completion record is read
       and freed by the ring software model
     - ``make netlist-test``
     - passed (12,485 ns simulated in 283 s, about 6 minutes for the
       target)
   * - The full synthesized netlist, started from unknown state with unknown
       data inputs, leaves a 16-cycle reset with every control output known
       for 64 cycles
     - ``make netlist-reset-x``
     - passed

Both netlist simulations ran on the netlist of ``make synth`` of this
release's RTL, which misses the clock by 72.9 ps (770,739 cells). The
synthesis exits with an error because of the miss, but writes the netlist
first, so the simulations can run on it. The one-frame test also passes on
the RTL in ``make test``. It replaces ``test_registers_after_reset``, which
moves no tile, as the test of ``make netlist-test``. On the netlist of
commit df91801 the same test took 855 s on a loaded machine, and the
register test took 10 to 24 minutes on three earlier netlists.

Both netlist simulations need the netlist of ``make synth`` and refuse one
that is older than any RTL file. They run without
timing checks, with the platform's cell models and the RAM macro models of
``dv/gate/ytd_macro_models.sv``. The control outputs checked after reset are
``in_tready``, ``acc_tvalid``, ``res_tready``, ``acc_reset_req``,
``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, ``pready``,
``pslverr`` and ``irq``. Data, keep, last, IDs and the AW fields other than
valid are left out, because they only count while their valid is asserted.
To see that the check can fail, we ran a copy of the testbench, outside the
repository, in which ``rst_n`` is high from the start, on each of the three
earlier netlists. It reported unknown control outputs in all 64 cycles and
exited 1. That copy was not run on this release's netlist.

No simulation of a routed netlist, and none with back-annotated delays, was
run.
