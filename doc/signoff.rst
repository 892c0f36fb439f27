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
The RAM macros count as registers here, so the bank's reference is the clock
pin of its first macro. The neighbour's registers hang on the same clock
tree as the unit's own, so their launch and capture carry the same insertion
delay. Against the ideal clock, the whole insertion delay of a unit's tree
would count against input hold and output setup, and in favour of input
setup and output hold. The scheduler's tree reaches its registers about 380
ps after the edge at WC, so the error is a fifth of the period. Before the
clock tree is built, the clock is ideal at the reference pin too. The spread
of latencies of a unit's tree bounds how far the reference can differ from
any other register or macro: 4.6 ps in the egress engine, 11.6 ps in the
scheduler, 12.9 ps in the register block, 247.7 ps in the dispatcher, 253.4
ps in the queue manager and 220.6 ps in the bank (figures of the clock tree
step). The bank's tree reaches its macros about 250 ps before its registers
at WC, so its inputs are timed against the early end of its tree.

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

With ``rst_n`` timed, no unit's worst path in unit synthesis starts at
``rst_n``. On commit a883cb9 the least slack of a path from ``rst_n`` is
237.1 ps, in the register block, into the tables' ``min_all`` flags
(``make pnr-synth-regs``). The scheduler's is 341.7 ps, into a min-tree
node. After layout, the register block's least setup slack at both corners
is on a path from ``rst_n`` (below). The timed reset still moves a unit's
other paths, because synthesis builds the unit differently around a reset
input that arrives a fifth of the period late. The worst slack of the result
writer fell from 110.9 ps to -56.5 ps with no change of RTL.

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

Results of ``make pnr`` in ps at 1,667 ps. The egress engine and the
scheduler were laid out in this release on its final RTL, from unit
netlists synthesized with ``rst_n`` timed. The ingress port was laid out on
commit facf1f1, the bank on commit e98fa9c and the register block on commit
a883cb9, also with ``rst_n`` timed, and their RTL has not changed since. The
cell buffer, the dispatcher, the queue manager, the tile tracker, the result
writer and the frame sequencer stop in the router and have no row here
(below). A unit whose flow stopped before the sign-off timing has no
slacks, and ``pnr/report.py`` fails on it, so ``make pnr-report`` exits 1
for this release.

Five of the eleven units pass sign-off: the bank, the egress engine, the
scheduler, the ingress port and the register block. The other six do not.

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
     - 12,259
     - 0
     - 739.0
     - 55.0
     - 909.2
     - 16.6
     - 12,568 of 12,568
     - 0
     - 22 s
   * - scheduler
     - 116,016
     - 0
     - 251.0
     - 31.2
     - 774.0
     - 13.5
     - 128,674 of 128,674
     - 0
     - 193 s
   * - ingress
     - 26,281
     - 0
     - 570.6
     - 35.0
     - 954.9
     - 14.8
     - 36,371 of 36,371
     - 0
     - 79 s
   * - regs
     - 229,367
     - 0
     - 230.9
     - 44.1
     - 738.2
     - 21.1
     - 244,406 of 244,406
     - 0
     - 580 s

Cells count logic, buffers and clock tree cells, without taps, fillers and
decaps. Layout time is the sum of the flow's steps on a shared machine. The
units of this release ran with two or three cores each, up to three layouts
at a time beside test runs. The bank ran with two cores.

The register block at a placement density of 0.60 ended detailed routing
with one violation left, and the flow stopped at extraction on two shorts
(``status.ring_write`` and ``status.window_start``). At 0.50, which its
pin-bound die leaves room for, it routes clean.

The least slacks of the passing units lie on these paths:

.. list-table::
   :header-rows: 1

   * - Unit
     - Least setup slack
     - Least hold slack
   * - egress
     - ``flush_next`` into ``out_data`` at WC, ``acc_reset`` to ``tvalid``
       at BC
     - ``push_header`` into ``job_header`` at WC, ``out_keep`` to ``tkeep``
       at BC
   * - scheduler
     - ``head.head`` into ``u_slack.drop_flag`` at both corners
     - ``head.head`` into ``u_slack.snap_tag`` at WC, between two
       ``tree_tag`` registers at BC
   * - ingress
     - ``cell_wr.cell_take`` into ``cells_left`` at both corners
     - ``admit.resp_tag_id`` into ``tile_tag`` at WC, ``cells_taken`` to
       ``enq.abort_written`` at BC
   * - regs
     - ``rst_n`` into ``u_config.level_q`` at both corners
     - ``status.irq_set`` into ``u_config.irq_status`` at WC,
       ``u_config.level_q`` to ``cfg.level_cfg`` at BC

The scheduler's ports carry the whole configuration and head interfaces,
37,744 bits, most of which are never read. Their pins, one track apart, set
its die. Horizontal pins go on M4 and vertical pins on M5 and M7, which
gives 39,926 places on a die of 350 um square. M6 takes no pins, because
the platform's power grid brings its M6 straps out as pins on the left and
right edges. In the layout of the release before, the clock tree reached
the registers 377 ps to 388 ps after the edge at WC, and hold repair
inserted 187 buffers.

Six units with the platform's register-file macros, which hold every 1R1W
array of the design over 4,096 bits, do not route clean: the cell buffer,
the dispatcher, the queue manager, the tile tracker, the result writer and
the frame sequencer. The router stops with violations left because their
count no longer falls. The flow then stops at the extraction of parasitics,
or, for the result writer and the frame sequencer, at the end of detailed
routing with nets left unrouted. These units have no sign-off timing, and
no sign-off report but one tracker run's. The tile tracker, with six such
macros, routed clean in the release before. On this release's RTL it ended
with 310 violations (``make pnr-tracker``) and, in five more runs, with 301
to 909 (a die of 340 um, a placement density of 0.55, a macro halo of
14 um, and ``OR_SEED`` 7 and 11). The run with ``OR_SEED=11`` passed
extraction and timed at +439.4 ps setup and +17.5 ps hold at WC and +738.6
ps and +13.1 ps at BC, with 308 router violations left.

Nearly every violation lies at the edge of a register-file macro. On commit
a883cb9, 1,712 of the dispatcher's 1,715 violations lay within 0.3 um of a
macro, as did 1,831 of the queue manager's 1,848 and 3,723 of the frame
sequencer's 3,734. About half to two thirds of them involve a supply net.
The register-file macros bring their pins out three M4 tracks apart, and
their M4 power stripes start 0.048 um inside the pin edge, level with some
of the pins. The RAM macros of the bank, with pins six tracks apart and M4
blocked over the whole macro, route with no violation. The violations of
this release's runs were not placed against the macros again.

On earlier RTL the dispatcher ended at 2,139 violations with a 2 um halo and
at 2,032 with 10 um in front of each pin edge. An M4 routing obstruction
over each register-file macro from 0.048 um inward made it worse (more than
5,000 violations part way), so that run was stopped and the obstruction
dropped. These six layouts are unfinished for this release. In all six,
placement, the clock tree and global routing ran through, so their dies and
pin settings work.

Where each of these layouts stopped, from ``make pnr-UNIT``. The
dispatcher, the queue manager, the tile tracker, the result writer and the
frame sequencer ran on this release's final RTL, with two cores each, up to
four layouts at a time on a loaded machine. The cell buffer ran on commit
e98fa9c with four cores, and its modules have not changed since. All were
synthesized with ``rst_n`` timed. The setup slack is the estimate of
the global route step at WC, which the flow prints before detailed routing.
It is not a sign-off figure, and there is none for hold. The time is the
flow's wall time from the unit netlist to the stop.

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
     - 2,348
     - extraction, 215 faults of the layout
     - 288.9 ps
     - 220 s
   * - qm
     - 44
     - 4,337
     - extraction, 540 faults of the layout
     - 178.2 ps
     - 1,183 s
   * - tracker
     - 6
     - 310
     - extraction, 5 faults of the layout
     - 435.9 ps
     - 430 s
   * - writer
     - 72
     - 1,048
     - detailed route, with nets left unrouted
     - 130.4 ps
     - 273 s
   * - sequencer
     - 32
     - 3,747
     - detailed route, with nets left unrouted
     - 186.6 ps
     - 434 s

The queue manager, the dispatcher and the tile tracker wrote routed
netlists, and each is equal to its RTL (``make pnr-equiv-UNIT``). Against the release before, the violations
left rose in the dispatcher (1,336), the queue manager (2,769) and the frame
sequencer (2,412) and fell in the result writer (1,199). The queue
manager's four more macros hold the wider frame sequence numbers of its
ready lists.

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
     - 32,595
     - 320 um square
     - 1,945 um2
   * - dispatcher
     - 35,211
     - 340 um square
     - 16,064 um2
   * - qm
     - 37,149
     - 350 um square
     - 18,523 um2
   * - tracker
     - 33,443
     - 330 um square
     - 9,566 um2
   * - writer
     - 35,385
     - 340 um square
     - 27,049 um2
   * - sequencer
     - 34,560
     - 340 um square
     - 26,619 um2
   * - regs
     - 38,993
     - 370 um square
     - 24,480 um2

Pins are counted as port bits, clock and reset included. The areas include
the RAM macros of each unit. Every row but the result writer's is from
commit a883cb9, and the writer's is from commit e98fa9c. The cell buffer
has 3,459 pins and takes its die from a core utilization of 30 %.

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
- ``make synth`` of the full design on this release's RTL meets the clock
  with +43.5 ps, a job slot release of the tile tracker, when it builds for
  100 ps of margin. Without the margin the same RTL missed the clock by
  99.5 ps, and runs that differ only in other units' RTL have moved a
  unit's worst slack by 100 ps and more, so a figure per unit from one run
  is a sample.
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
     - equivalent on this release's layouts for the egress engine and the
       scheduler, and for the dispatcher, the queue manager and the tile
       tracker, whose routed netlists still hold router violations. The
       result writer and the frame sequencer stopped with nets unrouted and
       wrote no routed netlist, so their checks fail. Equivalent for the
       ingress port on commit facf1f1 and the register block on commit
       a883cb9, and for the bank and the cell buffer at ``BANK_ROWS=256`` on
       their layouts of commit e98fa9c, the cell buffer's with violations
       left. The scheduler's earlier layouts were proved equivalent to the
       earlier versions of its RTL that they were built from.
   * - The full synthesized netlist runs ``test_one_frame_end_to_end`` of
       the top-level bench in the simulator: two tiles of one frame are
       admitted, dispatched, written, and their completion record is read
       and freed by the ring software model
     - ``make netlist-test``
     - passed (12,485 ns simulated in 327 s, on a machine loaded by layout
       and test runs)
   * - The full synthesized netlist, started from unknown state with unknown
       data inputs, leaves a 16-cycle reset with every control output known
       for 64 cycles
     - ``make netlist-reset-x``
     - passed

Both netlist simulations ran on the netlist of ``make synth`` of this
release's final RTL, which meets the clock with +43.5 ps (818,735 cells). The one-frame test also passes on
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
