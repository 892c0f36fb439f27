Yvetot-TDF test plan
====================

Every test is a self-checking cocotb 2.1 bench. ``make test`` runs each bench
on Verilator and on the simulator, on fixed seeds, with the bound checkers
on. Traffic is directed and random, with backpressure on every port, errors,
and resets under traffic. Expected values come from the reference model or
from a bench's own model, both written from the interface specification and
never from the RTL. A new test that fails stays in the suite and is listed
under Known issues below.

Reference model
---------------

The model's own checks (``dv/model/test_model.py``, pytest) cover core
clipping, tile indices and level bases, the header checks, the class rules
for cells and tags, the frame window with wrap and restart, result placement,
the record format, and a predictor that must reject a wrong dispatch.

Unit tests
----------

The cell buffer runs with the queue manager (``test_cbqm.py``), the result
writer alone (``test_writer.py``), and the frame sequencer alone
(``test_seq.py``).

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
   * - ``test_cbqm.py::test_abort_releases_reservation``
     - a malformed tile's written cells are reclaimed and the rest of its
       reservation is released at once (R9)
   * - ``test_cbqm.py::test_one_entry_list``
     - the dequeue of a one-entry list meets an enqueue in the same cycle
       and one and two cycles later, and every tile is read back (R2)
   * - ``test_cbqm.py::test_prefetch_edges``
     - one- and two-entry lists, an enqueue meeting a dequeue two cycles
       before to two cycles after, drops of a promoted head, and a head valid
       in the cycle after each dequeue
   * - ``test_cbqm.py::test_late_drops_and_fill``
     - dropped chains are reclaimed, then every cell of the buffer is in use
       at once
   * - ``test_cbqm.py::test_bandwidth``
     - after the fresh rows are used, four writers keep 95 % of 64 bytes per
       cycle over 4,000 cycles, and the readers 95 % of 16 from the first to
       the last word of a tile (R10)
   * - ``test_cbqm.py::test_reset_mid_traffic``
     - a reset in the middle of traffic, then a request in the first cycle
       after it
   * - ``test_cbqm.py::test_refill_tag_reuse``
     - stream 3's last cached entry is dropped while its refill waits behind
       a run of refill requests from higher streams, its tag is given to a
       stream 9 tile and linked to a second one within 24 cycles, and
       stream 3 still presents only its own tiles and every tile ends once
   * - ``test_writer.py::test_surfaces_random_geometry``
     - every pixel size with random geometry and halos, every byte of every
       surface against the model
   * - ``test_writer.py::test_edge_tiles_odd_offsets``
     - edge tiles without halo on rows that start at odd offsets and cross
       4 KB boundaries
   * - ``test_writer.py::test_result_faults``
     - ``tuser``, short and long results, and B errors make their tiles
       missing
   * - ``test_writer.py::test_stale_and_late_results``
     - stale results are refused whole and late results end missing, and
       neither writes a byte
   * - ``test_writer.py::test_records_interleaved``
     - completion records between tile bursts, with a B error on some of
       them
   * - ``test_writer.py::test_drain_and_idle``
     - no burst starts while the drain is set, and ``axi_idle`` rises once
       the bursts complete
   * - ``test_writer.py::test_flush_abandon``
     - a flush abandons a result in progress and discards the port's beats,
       and the port recovers
   * - ``test_writer.py::test_late_abandon_new_packet``
     - a flush report that reaches the port after the next header, or names
       another generation, leaves the new packet whole
   * - ``test_writer.py::test_flush_cut_late_abandon``
     - a flush cuts the result in progress at its start, beats before it are
       written and beats after it discarded, with the report arriving late
   * - ``test_writer.py::test_result_timeout``
     - a stall in a result shorter than ``TIMEOUT`` does not time out, a
       longer one ends the tag missing after its last issued B, and no burst
       starts after it
   * - ``test_writer.py::test_timed_out_result_is_stale``
     - the late result of a timed-out tag is discarded as stale, and the tag
       then serves its next generation
   * - ``test_writer.py::test_short_rows_latency_bound``
     - 128-byte rows against 300 cycles of B latency reach at least 80 % of
       the bound set by 64 outstanding bursts (R13)
   * - ``test_writer.py::test_reset_mid_traffic``
     - a reset with bursts in flight, then a grant and a result in the first
       cycles after it
   * - ``test_seq.py::test_records_under_outcome_stream``
     - a tile outcome in every cycle does not hold records back, each record
       reaches the writer 11 cycles after it starts
   * - ``test_seq.py::test_records_behind_slow_b``
     - all 16 outstanding records in use behind slow B responses
   * - ``test_seq.py::test_reopen_during_sweep``
     - a context reopened while the deadline sweep reads it closes on its
       new deadline

The queue manager's checker backs the ready list tests in every bench that
holds the unit. It keeps a flag per tag from its append to its dequeue, and
asserts that a refill reads only the link of a listed tag, and that a stream
whose last cached entry is dequeued with entries left has its refill in
flight or requested in that cycle.

The frame sequencer's checker asserts that a reset cycle clears every bitmap
word flag. On Verilator every register starts from a random value, so the
flags hold random values until the first reset cycle of every
``test_seq.py`` test.

Top-level tests
---------------

Every top-level test ends with the same checks against the model: every
counter except ``RING_STALL`` and ``CAS_LOST``, every byte of every written
tile written exactly once, the order in which tiles of a stream reach an
accelerator, ``STREAM_STATUS`` of each enabled stream, the credits of each
enabled accelerator back and ``STATUS.AXI_IDLE`` set. Records and bursts are checked
as they arrive. A cycle watchdog ends a test that stalls.

The three invariants of the requirements are checked at the ports as events
happen, in every top-level test (``dv/env/invariants.py``):

- An admitted tile reaches an accelerator at most once, gets no more bytes
  than its core, and ends written or missing, never both and never neither.
  A record's bitmap bit is set exactly when a tile of that index was not
  written with an OKAY B, and nothing of a frame is written after its
  record.
- Jobs and cells in flight on an accelerator, from header beat to credit
  return, never exceed ``ACC_JOBS`` and ``ACC_CELLS``. No header beat is
  presented during a flush, and every ``ACC_STATUS`` read stays within the
  advertised values less what is in flight and reads zero in a flush.
- Records of a stream arrive in frame order, and each after the B of every
  burst of its frame.

Each check was shown to fail on a copy of the testbench with its expected
value corrupted. The credit check counts a tile from its header beat, so up
to two decided tiles per accelerator that were never presented are not
counted.

.. list-table::
   :header-rows: 1

   * - Test
     - Shows
   * - ``test_top.py::test_registers_after_reset``
     - reset values, read-only and write-one-to-clear registers, byte
       strobes, unmapped addresses and ``LEVEL_BASE``
   * - ``test_top.py::test_random_traffic``
     - five streams on four ports and eight accelerators with random
       geometry, levels and backpressure everywhere, and every burst shape
   * - ``test_top.py::test_header_checks_and_malformed``
     - each header drop reason, dropped payloads discarded up to ``tlast``,
       and early and late ``tlast``
   * - ``test_top.py::test_header_only_tlast``
     - a header beat with ``tlast`` whose header passes is counted malformed
       and asks for no admission
   * - ``test_top.py::test_class_limits_and_room``
     - drops at the cell limit, the shared room and the tag limit with exact
       counts, then the dropped tiles admitted once room is back
   * - ``test_top.py::test_result_errors_and_credits``
     - a result with ``tuser``, a short result, stale and late results,
       deadline closes and clamped credit returns
   * - ``test_top.py::test_flush_mid_tile``
     - a register flush of an accelerator while a tile is half sent, after
       which its held, queued and cut tiles end missing
   * - ``test_top.py::test_error_flush_mid_tile``
     - the same flush caused by ``acc_error``, with the same outcome
   * - ``test_top.py::test_reset_under_traffic``
     - a fabric reset in the middle of traffic, outputs low during it, a
       register access right after it, then clean frames
   * - ``test_top.py::test_write_errors``
     - ``SLVERR`` on one burst of a tile ends the tile missing, and
       ``SLVERR`` on a record still advances the ring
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
     - window drops (old, ahead, closed), four frames in flight across the
       wrap, a restart after a stall and deadline closes
   * - ``test_top.py::test_s3_drain_idle``
     - with ``CTRL.DRAIN`` set no burst starts, and ``STATUS.AXI_IDLE`` comes
       only when none is outstanding
   * - ``test_top.py::test_s4_tag_reservation``
     - class 0, whose model only disabled accelerators run, holds every tag
       outside the reservations of classes 1 to 3 (256 of 1,024). Its
       further tiles are dropped in ``DROP_CLASS_LIMIT`` while tiles of
       classes 1 to 3 are admitted, dispatched and written from all four
       ports. Then class 0 is served.

Corner cases (``test_corners.py``) are the five of the requirements and the
review cases that need the whole fabric.

.. list-table::
   :header-rows: 1

   * - Test
     - Shows
   * - ``test_late_result_closed_frame``
     - results of a frame closed by its deadline, once with its context
       held and once after a later frame reused context and buffer, count
       in ``LATE_RESULT``, end missing and write no byte
   * - ``test_flush_half_sent_older_result``
     - a flush with a tile half sent, just after an older result's ``tlast``.
       The older tile is written by its own B responses, and the held,
       queued and cut tiles end missing
   * - ``test_tag_pool_and_buffer_full``
     - one class uses up the shared tags and cells while class 1 fills its
       reservation. Other classes drop in ``DROP_NO_ROOM``, and a tile with
       no free tag waits on its port and is admitted later
   * - ``test_edge_tiles_odd_offsets``
     - edge tiles without halo at 3 bytes per pixel, odd base, stride and
       pitch, 20 rows crossing 4 KB, every byte read back
   * - ``test_frame_wrap_four_in_flight``
     - frames 0xfffe to 0x0001 in flight together and finished newest
       first, records in frame order, frame 0x0002 dropped as ahead and
       admitted after the release
   * - ``test_r3_early_credit_return``
     - with 16 jobs held and their credits returned early, no 17th tile is
       sent (R3)
   * - ``test_r4_full_ring``
     - a full two-slot ring drops the stream's next frame as ahead and
       counts ``RING_STALL``, while another stream on the same port completes
       three frames (R4)
   * - ``test_s4_head_drop_at_close``
     - queued heads of a closed frame are dropped with no eligible
       accelerator, counted in ``MISSING``, and their cells and tags admit a
       full frame again (S4)

Faults, resets and timeouts (``test_faults.py``) run with accelerator models
that report errors, reset themselves, stay silent or stall in a result, and
compare every counter with the model.

.. list-table::
   :header-rows: 1

   * - Test
     - Shows
   * - ``test_random_faults``
     - random frames on three streams while accelerators raise
       ``acc_error``, reset themselves or get a register flush (8 faults),
       with ``tuser`` errors, and results and credit returns during flushes
   * - ``test_random_faults_short_results``
     - a second draw with four streams, ten faults and results that end a
       row early
   * - ``test_random_timeouts``
     - ``TIMEOUT`` of 900 with silent, late and stalled results, a held tile
       stream and flushes
   * - ``test_timeout_waits``
     - a held tile stream, waits in the ready list past ``TIMEOUT`` and gaps
       in results under ``TIMEOUT`` never time a tile out. It can only fail
       on a design that times out too early
   * - ``test_fabric_reset_first_cycle``
     - the fabric's reset in traffic, then in its first cycle a header beat
       on every ingress port, a result beat and a credit return on every
       accelerator and an APB read
   * - ``test_acc_reset_first_cycle``, ``test_acc_error_first_cycle``
     - the same accesses in the cycle an accelerator's flush ends, after
       its own reset and after ``acc_error``
   * - ``test_r6_flush_mid_result``
     - ``acc_error`` and a self-reset each meet a half-received result. No
       burst follows the flush start, the tile ends missing, ``FLUSH_RESULT``
       counts it once and the frame closes (R6)
   * - ``test_r7_timeout_meets_result``
     - result headers at 25 offsets around ``TIMEOUT`` each end the tile
       exactly once (R7)
   * - ``test_r8_flush_handshake``
     - ``acc_reset_req`` for register and error causes, credits zero until
       the reset is released and ``acc_error`` is low, causes that join a
       running flush, ``acc_tvalid`` dropped only under ``acc_reset``, and an
       old job's result after the fabric's reset discarded (R8)
   * - ``test_s2_timeout_mid_result``
     - a result that stops after two rows times out, its record comes before
       the rest arrives, and the rest writes nothing (S2)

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

Scheduler unit tests
--------------------

The scheduler runs alone (``test_sched.py``). The bench plays the queue
manager, the dispatcher and the tracker, and checks every commit against the
model's legal set, taken over the head-file and configuration states of the
16 cycles before the commit.

.. list-table::
   :header-rows: 1

   * - Test
     - Shows
   * - ``test_single_tile``
     - one tile on one accelerator with every commit field checked
   * - ``test_affinity``, ``test_advertised_cells``, ``test_enable``,
       ``test_flushing``, ``test_job_credit``, ``test_slot_free``,
       ``test_queue_room``
     - each eligibility rule alone
   * - ``test_least_slack_order``
     - least slack first within a class, with the estimate of the
       accelerator that decides
   * - ``test_slack_saturation``
     - saturated slacks tie and go to the lower stream, across the wrap of
       ``now``
   * - ``test_hold_large_tile``
     - a large least-slack tile holds its accelerator's turns until the
       credits cover it (R5)
   * - ``test_late_dispatch``, ``test_late_drop``, ``test_late_becomes``
     - the late policy, and a head that turns late while it waits (R11)
   * - ``test_closed_frame_drop``
     - a head of a closed frame is dropped whatever the late policy (S4)
   * - ``test_dwrr_order``, ``test_dwrr_rotation``,
       ``test_dwrr_zero_deficit``, ``test_dwrr_class_not_stream``
     - the class sequence of deficit-weighted round robin
   * - ``test_dwrr_share``
     - classes weighted 4:2:1 stay within 3 points in every 8,192-cell
       window
   * - ``test_s5_negative_deficit``
     - a class that empties in debt keeps it (S5)
   * - ``test_s6_saturation``
     - a class blocked by affinity gets at most 128 cells past its quantum
       (S6)
   * - ``test_r12_one_decision_per_acc``
     - one decision per accelerator in the pipeline (R12)
   * - ``test_decisions_in_flight``
     - eight accelerators deciding back to back take the runner-up of a
       class when an earlier commit took the winner, and the dispatch rate
       is printed
   * - ``test_random_stress``
     - random traffic, credits, flushes, closes and configuration

Planned
-------

.. list-table::
   :header-rows: 1

   * - Case
     - Planned test
     - Shows
   * - late policy
     - ``test_top.py::test_late_policy``
     - late tiles run and count with ``LATE_DROP`` clear, and are dropped
       with it set. The scheduler's unit tests check both today
   * - result cut by ``acc_reset``
     - ``test_faults.py::test_result_cut_by_reset``
     - a result packet cut by the accelerator's reset without ``tlast``, and
       the next result after the flush written whole. The accelerator model
       finishes a packet it has started today
   * - tag state port under load
     - ``test_faults.py::test_timeouts_under_commits``
     - timeouts and flush reports act within their bounds while commits and
       grants use the tag state port in most cycles

Line and branch coverage (``make coverage``, 90 % and the cover points
above) and formal proofs (``make formal``) do not exist yet.

Mutants
-------

One-line faults planted in copies of the RTL judge the testbenches. They are
deliberate test bugs, described with their table, proofs and results in
``dv/mutants/README.rst``. ``make test`` ends with ``make mutants-ci``, which
runs every mutant of the units in its list against the test that kills it
and fails unless each is killed. Survivors of a row's own test were given
directed tests in their own benches:

.. list-table::
   :header-rows: 1

   * - Test
     - Shows
   * - ``test_sched_mutants.py::test_counter_events``
     - dispatch, late and drop counts of mixed traffic, with closed frames on
       streams of both late policies
   * - ``test_writer_mutants.py::test_w_held_off``
     - W held off for hundreds of cycles at a time while AW and B run, with
       the memory taking AW far ahead of W, and every byte still in place
   * - ``test_writer_mutants.py::test_flush_with_bursts_queued``
     - a flush while AW is held and the result's bursts wait in the writer,
       after which none of them is issued
   * - ``test_mutants.py::test_tag_reuse``
     - every tag held at once, twice, with the results kept back, then new
       tiles once they end

Known issues
------------

- ``test_sched.py::test_random_stress`` fails and is marked as an expected
  failure. 636 of 1,551 commits fall outside the model's legal set, because
  the model cannot follow the many turns that add quanta without
  committing. Whether the scheduler is wrong at any of those commits is not
  settled.
