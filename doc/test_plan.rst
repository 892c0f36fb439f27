Yvetot-TDF test plan
====================

Every test is a self-checking cocotb 2.1 bench. ``make test`` runs each bench
on Verilator and on the simulator, on fixed seeds, with the bound checkers
on. Traffic is directed and random, with backpressure on every port, errors,
and resets under traffic. Expected values come from the reference model or
from a bench's own model, both written from the interface specification and
never from the RTL. A new test that fails stays in the suite and goes into
the known-issues list of the README.

Reference model
---------------

The model's own checks (``dv/model/test_model.py``, pytest) cover core
clipping, tile indices and level bases, the header checks, the class rules
for cells and tags, the frame window with wrap and restart, result placement,
the record format, and a predictor that must reject a wrong dispatch.

Unit tests
----------

The cell buffer runs with the queue manager (``test_cbqm.py``), and the
result writer alone (``test_writer.py``).

.. list-table::
   :header-rows: 1

   * - Test
     - Shows
   * - ``test_cbqm.py::test_line_rate_integrity``
     - four ports at line rate into every stream with readers under
       backpressure, all 400 tiles read back, then the class counts probed
       at their edges
   * - ``test_cbqm.py::test_reservation_edges``
     - the class rule at its reservation, limit and shared room, with
       back-to-back requests and whole releases
   * - ``test_cbqm.py::test_release_then_request``
     - a request one or more cycles after a release sees the cells given back
   * - ``test_cbqm.py::test_back_to_back_reservations``
     - a request every cycle walking into the limits and the shared room
   * - ``test_cbqm.py::test_r2_one_entry_race``
     - the dequeue of a one-entry list meeting an enqueue in the same and
       the following cycles loses no tile and sends none twice
   * - ``test_cbqm.py::test_r9_abort_release``
     - a malformed tile's written cells are reclaimed and the rest of its
       reservation is released at once
   * - ``test_cbqm.py::test_late_drops_and_fill``
     - dropped chains are reclaimed, then every cell of the buffer is in use
       at once
   * - ``test_cbqm.py::test_r10_writer_bandwidth``
     - after the fresh rows are used, four writers keep 95 % of 64 bytes per
       cycle and each reader 95 % of 16
   * - ``test_writer.py::test_r13_short_rows``
     - rows short enough to make the write master latency bound, checked
       against the model's surface

Top-level tests
---------------

.. list-table::
   :header-rows: 1

   * - Test
     - Shows
   * - ``test_top.py::test_r1_surface_buffers``
     - frames of one stream in flight together write separate surface
       buffers, and a buffer is reused only after ``RING_READ`` passes
   * - ``test_top.py::test_r2_enqueue_meets_dequeue``
     - tiles enqueued as their stream's only tile is dispatched are each
       dispatched once
   * - ``test_top.py::test_r4_class_limit_no_stall``
     - a class at its limit is dropped at admission while the other classes
       keep flowing on the same ports
   * - ``test_top.py::test_r9_malformed_releases``
     - early and late ``tlast`` end the tile missing and give its cells back
   * - ``test_top.py::test_r10_throughput``
     - the throughput target, at least 95 % of 64 bytes per cycle over
       20,000 cycles after warm-up, with 4 to 24 KiB tiles on all four ports
   * - ``test_top.py::test_r14_tile_limit``
     - a stream whose levels hold more than 1,024 tiles cannot be enabled
   * - ``test_top.py::test_s1_window_restart``
     - a stream more than four frames behind restarts its window and counts
       ``FRAMES_SKIPPED``
   * - ``test_top.py::test_s3_drain_idle``
     - with ``CTRL.DRAIN`` set no burst starts, and ``STATUS.AXI_IDLE`` comes
       only when none is outstanding
   * - ``test_top.py::test_s4_tag_reservation``
     - a class that cannot be served stops at its tag limit, and the other
       classes keep their reserved tags

Cover points
------------

We intend to collect these in the testbench from the ports and counters, and
from cover properties in the bound checkers where a point is internal. Each
point must be hit at least once in ``make test``.

.. list-table::
   :header-rows: 1

   * - Group
     - Points
   * - admission
     - admitted per class, every drop counter from ``DROP_DISABLED`` to
       ``DROP_MALFORMED``, ``tlast`` early and late, a header beat with
       ``tlast``, a port waiting on the empty tag pool, a tile failing the
       cell and the tag rule together
   * - frame window
     - frame older than the window, past it, open, closing, closed, a tile
       opening one to three new frames, frame number wrap with four frames
       in flight, restart with and without a skip, first tile after enable
   * - bursts
     - split at a 4 KB boundary, split at 16 beats, first byte at an odd
       offset, last beat partial, a one-beat burst, an edge tile with no
       halo
   * - flush
     - caused by ``acc_error``, by ``acc_reset`` and by a register write,
       during the send (header presented, mid-payload), after the last beat,
       during a result, with queued jobs, a credit return in the first and
       last cycle of the flush
   * - results
     - each ``STALE_RESULT`` cause, ``LATE_RESULT``, ``RESULT_LENGTH`` early
       and late, ``RESULT_ERROR``, ``WRITE_ERROR``, ``CREDIT_ERROR``,
       ``CAS_LOST``
   * - records
     - close complete and by deadline, a record waiting on a full ring,
       room made by ``RING_READ``, ring slot index wrap, a context reused
       after its release
   * - concurrency
     - an enqueue meeting a dequeue of one stream, two ports asking in one
       cycle, an ``IRQ_STATUS`` set meeting its clear, a credit return
       meeting a dispatch

Planned
-------

These cases cover parts that are not built yet or checks that are not
written yet. Their rules are settled in the interface specification.

.. list-table::
   :header-rows: 1

   * - Case
     - Planned test
     - Shows
   * - R3
     - ``test_top.py::test_r3_early_credit_return``
     - an accelerator returning job credits before its results gets no more
       than 16 tiles
   * - R5
     - ``test_scheduler.py::test_r5_large_tile_holds_turn``
     - a least-slack tile larger than the current credits holds the turn
       until it fits
   * - R6
     - ``test_top.py::test_r6_flush_mid_result``
     - a flush during a result ends the tag after its last issued B, and the
       frame closes
   * - R7
     - ``test_top.py::test_r7_timeout_meets_result``
     - a timeout and a result header of one tag end it once
   * - R8
     - ``test_top.py::test_r8_flush_handshake``
     - every flush cause raises ``acc_reset_req``, credits read zero until
       the reset is released, and a mid-packet reset drops ``tvalid``
   * - R11
     - ``test_scheduler.py::test_r11_late_flag`` and ``make synth``
     - the late flag against the model, and the late-flag path within one
       stage
   * - R12
     - ``test_scheduler.py::test_r12_one_decision_in_flight``
     - an accelerator has no turn while its decision is in the pipeline
   * - S2
     - ``test_top.py::test_s2_timeout_mid_result``
     - a result that stops and times out is discarded to ``tlast``, and no
       byte reaches the surface after its last issued burst
   * - S4
     - ``test_top.py::test_s4_head_drop_at_close``
     - queued heads of a closed frame are dropped without an eligible
       accelerator and give their tags back
   * - S5
     - ``test_scheduler.py::test_s5_debt_kept``
     - a class that goes idle in debt pays it back when it returns
   * - S6
     - ``test_scheduler.py::test_s6_deficit_bound``
     - a class held back by affinity gets at most 128 cells ahead of its
       share when it returns
   * - sharing target
     - ``test_top.py::test_sharing_weights``
     - three backlogged classes weighted 4:2:1 at 150 % load stay within 3
       percentage points in every 8,192-cell window
   * - deadline target
     - ``test_top.py::test_deadlines``
     - at 85 % load with feasible deadlines, 99 % of tiles go out on time,
       and misses are printed
   * - least slack
     - ``test_scheduler.py::test_least_slack_order``
     - each dispatch is in the legal set of the model at its decision
   * - late policy
     - ``test_top.py::test_late_policy``
     - late tiles run and count with ``LATE_DROP`` clear, and are dropped
       with it set
   * - timeouts
     - ``test_top.py::test_timeout_waits``
     - only waits on the accelerator count, and a wait under ``TIMEOUT``
       never times out
   * - fabric reset
     - ``test_top.py::test_reset_mid_traffic``
     - a reset in mid-traffic, and an access on every port and register in
       the first cycle after it ends
   * - link protocol
     - ``make model``
     - the Murphi models of the accelerator link and of the scheduler
       pipeline find no broken credit bound, double outcome or deadlock

Once every unit runs at the top level, CI adds ``make coverage`` (90 % of
lines and branches, and the cover points above), ``make formal`` and
``make mutants``. None of these targets exists yet.
