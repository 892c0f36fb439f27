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

Results of ``make pnr`` in ps at 1,667 ps, on this release's RTL. The
scheduler, the egress engine and the bank macro wrapper have no change of RTL
since these layouts.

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
     - 3,629
     - 16
     - 393.2
     - 62.3
     - 855.5
     - 33.6
     - 5,820 of 5,820
     - 0
     - 116 s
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
     - 113,293
     - 0
     - 373.5
     - 29.6
     - 858.4
     - 14.9
     - 124,313 of 124,313
     - 0
     - 509 s

Cells count logic, buffers and clock tree cells, without taps, fillers and
decaps. Layout time is the sum of the flow's steps on a shared machine,
with three cores for the bank and the egress engine and two for the
scheduler.

All three units pass. The least setup slack of the scheduler is on a path
from ``cfg.class_cfg`` into ``pair_less`` at both corners. The least hold
slack is on a path from ``head.head`` straight into ``snap_model`` at WC,
and from ``leaf_cells`` into ``tree_cells`` at BC.

The scheduler's ports carry the whole configuration and head interfaces,
36,712 bits of which most are never read (8,103 have a load). Their pins,
one track apart, set its die. Horizontal pins go on M4 and vertical pins on
M5 and M7, which gives 39,926 places on a die of 350 um square. M6 takes no
pins, because the platform's power grid brings its M6 straps out as pins on
the left and right edges. The clock tree reaches the registers 341 ps to
354 ps after the edge at WC, and hold repair inserted 455 buffers.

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

- The registers, the ingress ports, the rest of the cell buffer (chain RAMs,
  free lists, readers and the slot rotation), the queue manager, the tile
  tracker, the dispatcher outside its engines, the result writer and the
  frame sequencer were not laid out.
- In ``make synth`` of the full design on this release's RTL the frame
  sequencer misses the clock by 116.8 ps (its record builder's context
  pick), the queue manager by 40.0 ps, the tile tracker by 33.0 ps and the
  result writer by 15.6 ps. These paths must be fixed in the RTL. Runs of
  ``make synth`` that differ only in other units' RTL have moved a unit's
  worst slack by more than 100 ps (the tile tracker read -52.3, -59.0 and
  -156.1 ps in three such runs), so a figure per unit from one run is a
  sample.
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
     - equivalent for all three units, on the layouts above (5 s for the
       bank, 13 s for the egress engine, 2 minutes for the scheduler). The
       scheduler's three earlier layouts on earlier versions of its RTL were
       proved equivalent as well.
   * - The full synthesized netlist runs ``test_registers_after_reset`` of the
       top-level bench in the simulator
     - ``make netlist-test``
     - passed (12,385 ns simulated in 543 s, 10 minutes for the
       target)
   * - The full synthesized netlist, started from unknown state with unknown
       data inputs, leaves a 16-cycle reset with every control output known
       for 64 cycles
     - ``make netlist-reset-x``
     - passed (9 s for the target)

Both netlist simulations ran on the netlist of ``make synth`` of this
release's RTL. That synthesis misses the clock by 116.8 ps (771,769 cells).
It exits with an error because of the miss, but writes the netlist first, so
the simulations can run on it. Both simulations also passed on the netlists
of three earlier versions of this release's RTL, where ``make netlist-test``
took 10 to 24 minutes and ``make netlist-reset-x`` 9 s to 25 s.

Both netlist simulations need the netlist of ``make synth`` and refuse one
that is older than any RTL file. They run without
timing checks, with the platform's cell models and the RAM macro models of
``dv/gate/ytd_macro_models.sv``. The control outputs checked after reset are
``in_tready``, ``acc_tvalid``, ``res_tready``, ``acc_reset_req``,
``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, ``pready``,
``pslverr`` and ``irq``. Data, keep, last, IDs and the AW fields other than
valid are left out, because they only count while their valid is asserted.
To see that the check can fail, we ran a copy of the testbench, outside the
repository, in which ``rst_n`` is high from the start, on each of the three netlists.
It reported unknown control outputs in all 64 cycles and exited 1.

No simulation of a routed netlist, and none with back-annotated delays, was
run.
