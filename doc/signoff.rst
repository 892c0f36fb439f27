Sign-off
========

The full design is synthesized and timed at the ASAP7 slow corner by
``make synth``. Layout and the netlist checks run outside CI, on the units
listed below and on the full synthesized netlist. Which tool runs each step is
given in ``tools/README.rst``.

Layout
------

At about 785,000 cells the full design is too large to lay out whole, so we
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

There is one timing exception. Paths from ``rst_n`` are not timed through
floorplan and global placement, because the reset reaches every register of a
unit through one unbuffered net until placement builds its buffer tree.
``pnr/time_resets.tcl`` takes the exception back before the clock tree is
built, so the clock tree, every later repair and the sign-off timing include
``rst_n`` with the delays above.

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

Results of ``make pnr`` in ps at 1,667 ps. These layouts, their equivalence
checks and the netlist simulations below ran on the RTL before this
release's timing changes to the tile tracker, result writer, scheduler,
queue manager and frame sequencer, and were not run again on the merged
RTL, which still misses the clock in ``make synth``:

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
     - 6,924
     - 16
     - 144.5
     - 96.3
     - 736.2
     - 88.4
     - 9,115 of 9,115
     - 0
     - 189 s
   * - egress
     - 11,164
     - 0
     - 674.8
     - 34.9
     - 942.2
     - 21.3
     - 11,467 of 11,467
     - 0
     - 176 s
   * - scheduler
     - 136,405
     - 0
     - -120.8
     - -324.6
     - 648.4
     - -197.6
     - 145,502 of 145,502
     - 0
     - 3,082 s

Cells count logic, buffers and clock tree cells, without taps, fillers and
decaps. Layout time is the sum of the flow's steps on two cores of a shared
machine.

The bank and the egress engine pass. The scheduler is routed with no router
DRC violation but misses both setup and hold, after one layout.

- Setup misses by 120.8 ps at WC on the slack subtraction, from ``cfg.now``
  through a ripple carry chain into ``snap_remain``. The unit's own synthesis
  misses by 171.4 ps on the same logic, and ``make synth`` of the full design
  by 116.5 ps into ``leaf_key``. This must be fixed in the RTL.
- Hold misses by 324.6 ps at WC and 197.6 ps at BC on paths from input ports
  (``head.head`` into ``snap_remain``). The scheduler's ports carry the whole
  configuration and head interfaces, 36,712 bits of which most are never
  read. Their pins, one track apart, set the die at 470 um square, far larger
  than the cells need, and its clock tree reaches the registers 436 ps after
  the edge at WC. The port delays are given against the ideal clock, so an
  input's 40 ps minimum delay is met against that whole latency. Hold repair
  stopped at its limit of 22,515 buffers. In the full design these inputs come
  from registers on the same tree, so we expect this miss to come from laying
  the unit out alone. No run has checked that.

What the layout leaves out
~~~~~~~~~~~~~~~~~~~~~~~~~~

- The registers, the ingress ports, the rest of the cell buffer (chain RAMs,
  free lists, readers and the slot rotation), the queue manager, the tile
  tracker, the dispatcher outside its engines, the result writer and the
  frame sequencer were not laid out. The tile tracker, result writer, queue
  manager and frame sequencer miss the clock in ``make synth``.
- The wiring between units and across the top level is not laid out, so no
  path between units is timed after layout.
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
     - equivalent for all three units
   * - The full synthesized netlist runs ``test_registers_after_reset`` of the
       top-level bench in the simulator
     - ``make netlist-test``
     - passed (12,385 ns simulated, in 30 minutes)
   * - The full synthesized netlist, started from unknown state with unknown
       data inputs, leaves a 16-cycle reset with every control output known
       for 64 cycles
     - ``make netlist-reset-x``
     - passed

Both netlist simulations need the netlist of ``make synth`` and run without
timing checks, with the platform's cell models and the RAM macro models of
``dv/gate/ytd_macro_models.sv``. The control outputs checked after reset are
``in_tready``, ``acc_tvalid``, ``res_tready``, ``acc_reset_req``,
``m_axi_awvalid``, ``m_axi_wvalid``, ``m_axi_bready``, ``pready``,
``pslverr`` and ``irq``. Data, keep, last, IDs and the AW fields other than
valid are left out, because they only count while their valid is asserted.
To see that the check can fail, we ran a copy of the testbench with the reset
left out by hand. It reported unknown control outputs in all 64 cycles.

No simulation of a routed netlist, and none with back-annotated delays, was
run.
