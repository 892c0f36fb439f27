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
nets. ``pnr/platform_drc.tcl`` then reads the routed layout again with the
platform's own macro views and checks it against every design rule of the
technology (below). ``pnr/report.py`` prints one table for every unit and
fails on a missing report, a missing section or a line that it cannot parse.

A unit passes when every net of two pins or more is routed with no wiring
fault, neither the router nor the check against the platform's views finds
a DRC violation, and setup and hold slack are zero or more at both corners.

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
any other register or macro. In the layouts of the table below it is
2.6 ps in the egress engine, 5.5 ps in the ingress port, 8.7 ps in the
scheduler, 9.9 ps in the tile tracker and 12.9 ps in the register block,
and 239.4 ps to 268.5 ps in the six other units, whose trees reach RAM or
register-file macros far earlier than their registers (figures of the
clock tree step). The bank's tree reaches its macros about 250 ps before its registers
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

Results of ``make pnr`` in ps at 1,667 ps, from one run of plain ``make
synth`` and then ``make pnr`` on a clean checkout of this release, on an
8-core machine. Every unit passes, and every routed netlist is equal to its
RTL (below). ``make pnr`` took 2,687 s for the eleven layouts and their
equivalence proofs. After that run, only the way ``pnr/report.py``
reads the check against the platform's views changed (commit 567bae6). Of
the units, only the tile tracker was laid out again through that change
(``make pnr-tracker``), with the same figures.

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
     - DRC on the platform's views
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
     - 0
     - 33 s
   * - egress
     - 12,259
     - 0
     - 739.0
     - 55.0
     - 909.2
     - 16.6
     - 12,568 of 12,568
     - 0
     - 0
     - 26 s
   * - scheduler
     - 116,016
     - 0
     - 251.0
     - 31.2
     - 774.0
     - 13.5
     - 128,674 of 128,674
     - 0
     - 0
     - 163 s
   * - ingress
     - 26,281
     - 0
     - 570.6
     - 35.0
     - 954.9
     - 14.8
     - 36,371 of 36,371
     - 0
     - 0
     - 77 s
   * - cellbuf
     - 60,715
     - 80
     - 306.1
     - 32.5
     - 695.3
     - 32.7
     - 68,449 of 68,449
     - 0
     - 0
     - 101 s
   * - dispatcher
     - 108,357
     - 16
     - 297.2
     - 27.3
     - 751.3
     - 20.5
     - 111,489 of 111,489
     - 0
     - 0
     - 162 s
   * - qm
     - 73,344
     - 44
     - 124.6
     - 35.7
     - 633.0
     - 13.7
     - 77,619 of 77,619
     - 0
     - 0
     - 151 s
   * - tracker
     - 60,221
     - 6
     - 417.4
     - 18.0
     - 723.9
     - 14.2
     - 62,578 of 62,578
     - 0
     - 0
     - 107 s
   * - writer
     - 159,294
     - 72
     - 152.1
     - 9.2
     - 641.9
     - 11.6
     - 181,741 of 181,741
     - 0
     - 0
     - 220 s
   * - sequencer
     - 172,763
     - 32
     - 200.2
     - 45.8
     - 775.7
     - 16.4
     - 181,035 of 181,035
     - 0
     - 0
     - 227 s
   * - regs
     - 229,367
     - 0
     - 230.9
     - 44.1
     - 738.2
     - 21.1
     - 244,406 of 244,406
     - 0
     - 0
     - 267 s

Cells count logic, buffers and clock tree cells, without taps, fillers and
decaps. Layout time is the sum of the flow's steps, with eight cores for one
unit at a time.

The register block at a placement density of 0.60 ended detailed routing
with one violation left, and the flow stopped at extraction on two shorts
(``status.ring_write`` and ``status.window_start``). At 0.50, which its
pin-bound die leaves room for, it routes clean.

The least slacks lie on these paths:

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
   * - cellbuf
     - ``phase`` into a free list's ``stored`` at WC, ``cell_wr.cell_valid``
       to ``cell_wr.cell_take`` at BC
     - ``cell_rd.start_head_cell`` into a reader's ``current_cell`` at WC,
       ``cell_wr.cell_data`` into a bank macro at BC
   * - dispatcher
     - ``cell_taken`` to ``acc_status.cell_credits_shown`` at WC,
       ``acc_status.flushing`` to ``acc_status.cell_credits`` at BC
     - ``cfg.acc_cfg`` into ``cell_limit`` at WC, an engine's ``out_keep``
       to ``acc_tkeep`` at BC
   * - qm
     - a ready list ``count`` into the next-tag RAM's address at WC,
       ``enq.abort_written`` to ``enq.abort_ready`` at BC
     - ``enq.abort_head_cell`` into ``abort_job_held`` at WC,
       ``u_ready_lists.fetch_tag`` into the head cell RAM at BC
   * - tracker
     - ``u_admit.o_late_borrow`` to ``grant.late_time`` at WC,
       ``sent.sent_valid`` to ``sent.sent_ready`` at BC
     - ``result.header_tag_id`` into ``u_timer.stop_tag_id`` at WC, the
       pool's ``write_pointer`` into the free tag RAM at BC
   * - writer
     - ``cfg.global_cfg`` into a row engine's ``abandon_pending`` at WC,
       ``rst_n`` to ``res_tready`` at BC
     - ``res_tdata`` into a data stage's ``data_in`` at WC, a burst buffer's
       ``ram_write_beat`` into its RAM at BC
   * - sequencer
     - ``cfg.stream_cfg`` into ``u_records.record_stall`` at both corners
     - ``frame.done_tile_index`` into ``u_outcome.d1_bit`` at WC,
       ``u_records.rec_addr`` to ``frame.record_addr`` at BC
   * - regs
     - ``rst_n`` into ``u_config.level_q`` at both corners
     - ``status.irq_set`` into ``u_config.irq_status`` at WC,
       ``u_config.level_q`` to ``cfg.level_cfg`` at BC

The scheduler's ports carry the whole configuration and head interfaces,
37,744 bits, most of which are never read. Their pins, one track apart, set
its die. Horizontal pins go on M4 and vertical pins on M5 and M7, which
gives 39,926 places on a die of 350 um square. M6 takes no pins, because
the platform's power grid brings its M6 straps out as pins on the left and
right edges.

Register-file macros
~~~~~~~~~~~~~~~~~~~~

Every 1R1W array of the design over 4,096 bits is held in the platform's
register-file macros, which six units contain: the cell buffer (64), the
dispatcher (16), the queue manager (44), the tile tracker (6), the result
writer (72) and the frame sequencer (32). Their pins lie on one edge, three
M4 tracks apart. Their M4 supply stripes end 0.048 um inside that edge, and
their M4 obstruction starts only 0.1 um inside it, so the router may place
metal in the gap. Routed against these views, it landed pin wires next to
the stripe ends, with corner spacing, end-of-line and metal spacing faults
at every pin beside a stripe. The tile tracker ended with 310 violations and
the dispatcher with 2,348, and the flow stopped at extraction. The RAM
macros of the same platform, with the same stripe ends, block M4 over the
whole macro, and the bank routes beside them with no violation.

The router therefore works on copies of the three register-file views in
which M4 is blocked over the whole macro, as at the RAM macros. They are
written into the unit's build folder by ``pnr/routing_abstracts.py`` from
the platform's files, and only that one obstruction differs. Pins, supply
stripes and every other layer are unchanged. After the flow,
``pnr/platform_drc.tcl`` reads the finished ``6_final.def`` with the
platform's own views and checks the whole layout. The table above counts
its violations, and ``pnr/report.py`` fails a unit on any. Run on the
tracker layout that was routed against the platform's views, this check
found the router's 310 violations. On every layout of the table it finds
none.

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

- Three of the four ingress ports are not laid out, because every port runs
  the same logic.
- The cell buffer's banks are laid out at 256 rows, as described above.
- ``make synth`` of the full design on this release's RTL meets the clock
  with +43.5 ps, a job slot release of the tile tracker, when it builds for
  100 ps of margin. Without the margin the same RTL missed the clock by
  99.5 ps, and runs that differ only in other units' RTL have moved a
  unit's worst slack by 100 ps and more, so a figure per unit from one run
  is a sample.
- The top level's own logic (17,283 cells of glue in ``make synth``) and
  the wiring between units are not laid out, so no path between units is
  timed after layout.
- A unit laid out alone stands in for its neighbours with one of its own
  registers. In the full design the neighbours sit elsewhere on a larger
  tree, and the skew between units is not known until the top level is laid
  out.
- The router's DRC and the same design rule check of the finished layout
  against the platform's own views are the only layout rule checks. No
  LVS, no DRC deck beyond these and no IR drop analysis was run.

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
     - equivalent for all eleven layouts of the table above, in the same
       ``make pnr`` run on a clean checkout. The bank is compared without a
       reset.
   * - The full synthesized netlist runs ``test_one_frame_end_to_end`` of
       the top-level bench in the simulator: two tiles of one frame are
       admitted, dispatched, written, and their completion record is read
       and freed by the ring software model
     - ``make netlist-test``
     - passed (12,485 ns simulated in 633 s, beside a CI run)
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
