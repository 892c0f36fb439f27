Yvetot-TDF test plan
====================

Every test is a self-checking cocotb 2.1 bench. ``make test`` runs every bench
on Verilator with line, branch and cover point collection on, and the reset
tests listed under Simulators below also on the team's simulator, all on
fixed seeds and with the bound checkers on. Traffic is directed and random,
with backpressure on every port, errors, and resets under traffic. Expected values come from the reference model or
from a bench's own model, both written from the interface specification and
never from the RTL. A new test that fails stays in the suite and is listed
under Known issues below.

Each bench run exits non-zero when one of its tests fails, is skipped or
leaves no readable result, on Verilator and on the simulator alike. The
summary of ``make test`` prints the passed and failed counts and fails on
every failure except the tests listed in ``dv/known_failures.txt``, each
with its reason. A listed test that passes is reported, so that it can be
taken off the list.

Simulators
----------

Every bench runs once on Verilator, with the line, branch and cover point
collection on, from a random start state (``--x-assign unique``,
``--x-initial unique`` and ``+verilator+rand+reset+2``). That run measures the
targets of the requirements and the coverage, and the mutants run on it too.

The team's simulator runs only the reset tests again (``SIM_TESTS`` in the
Makefile), in four states and from an unknown start. A register or RAM read
that a reset should have set, or an unknown value that reaches a port in the
first cycles after a reset, shows there as X, where Verilator hides it behind
a random value. The other tests run on Verilator alone. A second run of them
would drive the same RTL with the same traffic, and the time goes to the
coverage build instead.

.. list-table::
   :header-rows: 1

   * - Bench
     - Verilator
     - Simulator
   * - ``top``
     - every test
     - ``test_registers_after_reset``, ``test_reset_under_traffic``
   * - ``faults``
     - every test
     - ``test_fabric_reset_first_cycle``, ``test_acc_reset_first_cycle``,
       ``test_acc_error_first_cycle``
   * - ``cbqm``
     - every test
     - ``test_reset_mid_traffic``
   * - ``writer``
     - every test
     - ``test_reset_mid_traffic``
   * - ``corners``, ``rules``, ``sched``, ``seq``, ``sched_mutants``,
       ``writer_mutants``, ``top_mutants``, ``cover_admission``, ``cover_flush``
     - every test
     - none

Reference model
---------------

The model's own checks (``dv/model/test_model.py``, pytest) cover core
clipping, tile indices and level bases, the header checks, the class rules
for cells and tags, the frame window with wrap and restart, result placement,
the record format, and a predictor that must reject a wrong dispatch.

The model follows the fabric's waits and drops from what it sees at the
ports:

- A header taken while every tag is held leaves the tile waiting. It is
  checked against the class rules and the frame window when a tag ends, and
  its ``tlast`` before that is an error. The model ends a tag when the
  result starts, so it never admits later than the fabric.
- When a frame's record arrives, its tiles still queued are dropped as
  heads, counted in ``MISSING`` and give back their cells and tags. A tile
  that a flush could have taken as a decision is left to the flush
  accounting, and a dropped head that is presented after all is taken back
  as a dispatch, whose result then comes late. The model takes it back
  however late it comes, so the closed-head tests check that time
  themselves.
- A context returns 160 cycles after ``RING_READ`` passes its record, or
  160 cycles after the last admitted tile of its frame has ended at
  ingress, whichever is later. A tile still coming in when its frame
  closes is only queued, and dropped, at its ``tlast``.
- Each admitted tile keeps the frame it was admitted to. A frame number
  can open again in the same context after an enable or a window restart,
  and a result or a tile end of the old frame is judged by the old frame,
  which stays closed.

``dv/model/service.py`` replays an arrival trace on the accelerators with
fixed service times, in admission order or in least-slack order. The
deadline test uses it to show what admission order would reach on the same
arrivals.

Model checks of their own cover a port waiting for a tag, a close that drops
a queued head and takes it back when it is presented, a close that leaves a
possible flush loss to the flush, a result of a frame whose number has
opened again, and the two replay orders.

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
   * - ``test_writer.py::test_flush_at_header_pick``
     - a flush that starts in the cycle after a header is first presented,
       the cycle of the registered header pick, discards the result whole
   * - ``test_writer.py::test_flush_sweep_queued_bursts``
     - a flush and abandon swept over the first 52 cycles of a result whose
       bursts wait behind a held AW, and the result never ends written
   * - ``test_writer.py::test_reset_cut_then_header``
     - a packet cut by ``acc_reset`` takes no further beat, and the next
       packet's header is taken as a header: a stale packet waiting for its
       decision with its frame open and closed, a stale packet being
       discarded, and a packet discarded during a flush
   * - ``test_seq.py::test_records_under_outcome_stream``
     - a tile outcome in every cycle does not hold records back, each record
       reaches the writer 11 cycles after it starts
   * - ``test_seq.py::test_records_behind_slow_b``
     - all 16 outstanding records in use behind slow B responses
   * - ``test_seq.py::test_reopen_during_sweep``
     - a context reopened while the deadline sweep reads it closes on its
       new deadline
   * - ``test_seq.py::test_window_back_to_back``
     - window requests in nearly every cycle, mostly on the stream of the
       request before, around the next frame, half the frame range away and
       across the frame number wrap, each answer checked against the model
       and each status answered at least 20 times
   * - ``test_seq.py::test_return_with_tiles_queued``
     - frames 0 to 3 each keep eleven of twelve tiles queued, frame 0 closes
       at its deadline, is recorded and passed by ``RING_READ``, and its
       context returns within the model's bound all the same. A frame 4
       tile then reopens the context, and the status never shows frame 0
       open to the scheduler from its close on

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

The credit check counts a tile from its header beat, and each ``ACC_STATUS``
read covers the tiles decided before it. What the counters lack against the
credits in flight, in some cycle of the read, must be zero to two tiles, and
the next header beats on that port must carry exactly those jobs and cells.
A flush ends the open checks, and so does a return of more credits than are
in flight, until the next flush. A read with the flush bit clear, both
counters at zero and nothing in flight is counted and not checked, because
the fabric shows it once at the end of a flush (Known issues).

Each check was shown to fail on a copy of the testbench with its expected
value corrupted. For the check at ``ACC_STATUS`` reads the copy counted one
cell more for every header beat, and ``test_reset_cuts_results`` failed on
it at its first read with a decided tile.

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
   * - ``test_top.py::test_rg1_grid_then_enable``
     - a ``LEVEL_GRID`` write in the access just before ``ENABLE`` is seen
       by the tile limit, over the limit and back under it. It failed at
       its first ``ENABLE``, accepted without ``PSLVERR`` with 1,028 tiles,
       on a copy of the register block whose tile count took the grid from
       the applied ``LEVEL_GRID`` register in the cycle of the write (RG1)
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
   * - ``test_top.py::test_deadlines``, ``test_deadlines_seed2``,
       ``test_deadlines_seed3``
     - the deadline target at 85 % load on three fixed seeds of the traffic
       and the accelerator models. Twelve bursts each bring a frame
       of two loose streams (budget 6,000 cycles) and then of two tight
       streams (2,400) on the same models, so tiles queue. Every miss and
       the on-time fraction are printed, and the test fails below 99 %. The
       same arrivals are replayed in the model, and the test also fails when
       admission order would reach 99 %, or least slack would not. Every
       scheduler decision is checked against the legal set (Deadline
       target below)

Deadline target
~~~~~~~~~~~~~~~

The deadline tests follow the scheduler from the end of the reset. Every
cycle they read the head file, the commit bus, the accelerator status, the
frame closes and ``now`` inside the fabric, through the interface instances
between the units (``head_file``, ``commit``, ``acc_status``, ``status`` and
``cfg`` of the top level). The legal set of the scheduler bench
(``dv/unit/sched/sched_model.py``) runs turn by turn on these inputs. Every
commit must be one of the outcomes that the interface specification allows
for the decision that ends there, and a decision outside that set fails the
test as a design fault. The legal set then carries on from the fabric's
choice, so that later decisions are judged on their own.

For every miss the test takes the decisions whose view comes after the
tile's ready time (the cycle in which its last beat was taken at ingress)
and whose commit comes no later than its latest start. It prints for each
miss how many of those decisions left it out and why, and whether one of
them was outside the legal set. The reasons are:

- behind a tile of its stream. Only the head of a ready list is considered,
  so the tile waited in the queue of its own stream.
- not eligible on the accelerator, or two heads of its class with less
  slack.
- another class served, under the deficit round robin.
- the winner of its class had less slack, or the winner was gone at its
  checks and the runner-up was taken.
- the decision of its class ended without a dispatch (cell credits, a lost
  turn, a drop on the bus, or winner and runner-up gone).
- committed before its latest start, then presented after it because the
  dispatch queue of the accelerator was still sending.
- no decision at all, because no accelerator could take a turn.

A miss is allowed by the specification when none of those decisions left
the legal set, and is otherwise reported as a design fault.

On the three seeds, in one run of each test on Verilator (``dv/run.py
--bench top --test ...``, the same runs as in ``make test``):

.. list-table::
   :header-rows: 1

   * - Test
     - On time
     - Misses
     - Admission order replayed
     - Decisions followed
   * - ``test_deadlines``
     - 99.22 % (1,524 of 1,536)
     - 12, all of stream 27
     - 84.11 %
     - 10,570
   * - ``test_deadlines_seed2``
     - 99.74 % (1,532 of 1,536)
     - 4, three of stream 27 and one of stream 26
     - 86.85 %
     - 10,703
   * - ``test_deadlines_seed3``
     - 99.35 % (1,526 of 1,536)
     - 10, all of stream 27
     - 86.46 %
     - 10,557

Least slack replayed reaches 100 % on all three. Every dispatch (1,536 per
test) was inside the legal set, and every miss is allowed by the
specification. Of the 26 misses, 20 were behind a tile of their own stream
until after their latest start. Five were committed one to six cycles
before their latest start and presented 4 to 53 cycles after their commit,
behind the tile that the accelerator was still sending. One (seed 2,
stream 26) saw no decision at all between its ready time and its latest
start, because no accelerator could take a turn. The misses fall on
stream 27 because streams 26 and 27 carry the same deadlines and a tie
goes to the lower stream. The replay in the model takes any queued tile
and not only the heads, and has no decision pipeline, which is why it
meets every deadline on the same arrivals.

Each check was shown to fail on a copy of the testbench: with the deadline
of every stream 26 head read 3,000 cycles late, the first test stopped on
decisions outside the legal set.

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
       no free tag waits on its port, in the model too, and is admitted
       after the first tile ends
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
       accelerator, in the model as in ``MISSING``, and their cells and tags
       admit a full frame again (S4)
   * - ``test_result_edge_meetings``
     - ``acc_error`` raised in the cycle of a result's header beat and in
       the cycle of its ``tlast``. At the header the result counts once in
       ``FLUSH_RESULT`` and its tile ends missing on either side of the flush
       start. At the ``tlast`` it does so too, or ends written by its own B
       responses. Then a stale result on another port with the same tag and
       generation, presented one cycle before, in and one cycle after the
       header beat and the ``tlast`` of the tile's own result. Each stale
       result counts once and the tile is written
   * - ``test_two_tag_releases_one_class``
     - class 1 may hold two tags, and its two tiles on accelerators 4 and 5
       end missing when ``acc_error`` rises on both in one cycle. Two more
       tiles of class 1 are then admitted and a third is dropped at the tag
       limit, so both tags came back. The ports do not show whether the two
       releases fall in one cycle inside the fabric
   * - ``test_later_acc_smaller_estimate``
     - on a stream with ``LATE_DROP`` set, a tile whose model only
       accelerator 7 runs, with the smallest estimate (100 cycles against
       5,000 on the others and a budget of 3,000), is not late and is
       written. A tile whose smallest estimate exceeds the budget is dropped
       and counted in ``LATE_DROP``, as the model predicts from the late time
   * - ``test_read_only_and_unused_writes``
     - all ones written to every read-only register and every unused offset
       of the global block, the accelerator blocks, the counters, every
       stream block and the level blocks of streams 0, 1, 30 and 31. Unused
       offsets answer ``PSLVERR`` to writes and reads, and no mapped register
       changes. The class and estimate blocks have no read-only register and
       no unused offset
   * - ``test_closed_frame_heads``
     - 30 tiles of 20 cells, of a model that no enabled accelerator runs,
       wait as heads when their frame closes at its deadline, with class 0
       limited to exactly their cells and tags. ``RING_READ`` passes the
       record at once. The record shows every tile missing, ``MISSING``
       moves by exactly 30, and ``STREAM_STATUS`` never shows the context
       back before the last head is dropped, then shows it back within 160
       cycles. Ten tiles of frame 1 behind them are written, and a repeat
       of frame 0 is admitted whole while one more cell is refused at the
       class limit, so every cell and tag came back
   * - ``test_closed_frame_heads_one_cell``,
       ``test_closed_frame_heads_large``
     - the same with 33 heads of one cell, and with 30 heads of 31 to 60
       cells
   * - ``test_closed_frame_heads_one_job``
     - two streams send a whole frame of 32 tiles of 16 to 32 cells to
       accelerator 0, which takes one job at a time and answers 200 to 300
       cycles after each tile. No header beat of a tile of a closed frame
       is presented more than 38 cycles after the close in its record
       (16 cycles of the specification, the ten-cycle decision, 8 cycles
       for the packet to start and 4 of ``NOW`` tolerance). The tiles of
       frame 1 sent after the records are all written. Results that would
       fall in the 160 cycles where the close can go either way are held
       to the record, while their job credit goes back on time
   * - ``test_closed_frame_heads_one_job_four``,
       ``test_closed_frame_heads_one_job_six``
     - the same with four and six streams of tiles of 16 to 256 bytes
   * - ``test_heads_of_frame_enabled_again``
     - 35 heads of 38 cells of frame 63941, of a model that no accelerator
       has loaded, are queued when the frame closes at its deadline.
       ``RING_READ`` passes its record at once, and once ``STREAM_STATUS``
       shows no context held the stream is disabled, programmed again and
       enabled. Its first tile opens frame 63941 anew, and accelerator 0
       then loads the heads' model. No header of an old head is presented,
       ``MISSING`` counts each old head once, no byte of an old head's core
       changes, and the new tile is written and counted alone in the new
       frame's record
   * - ``test_heads_of_frame_after_restarts``
     - the same with 100 heads of one cell of frame 2, and frame 2 opened
       anew by window restarts to frames 21848, 43694 and 2, each after the
       frame before has closed and returned. Three other streams close
       frames of 40 heads of 64 cells 300 cycles ahead of frame 2, so that
       frame 2's heads are still queued at the third restart. The new tile
       is written, or missing at its frame's deadline while the old heads
       in front of it are still dropped, and the counters are polled until
       every drop is counted
   * - ``test_result_of_frame_enabled_again``
     - a tile of frame 63941 sent before its frame closes has its result
       held until the stream was enabled again and its first tile opened
       63941 anew. The result counts in ``LATE_RESULT`` and its tile in
       ``MISSING``, no byte of its core changes, and the new frame's record
       counts the new tile alone
   * - ``test_flushed_dispatch_queue``
     - accelerator 0 (16 jobs, 4,096 cells) holds tile A presented with
       ``acc_tready`` low, tiles B and C of 200 cells are decided behind it
       and tile D waits in the ready list when ``FLUSH`` is written.
       ``ACC_STATUS`` is read back to back from the rise of ``acc_reset``,
       and D must be decided (15 job credits) at most 20 cycles after the
       first read that shows the flush ended. A, B and C end missing and
       are never presented again, ``MISSING`` counts three, and D is sent
       and written
   * - ``test_flushed_dispatch_queue_twice``
     - the same, then a second ``FLUSH`` as soon as D is decided, while the
       cells of B and C may still be read out, with ``acc_reset`` 40 cycles
       after ``acc_reset_req`` and tile E sent after the flush start. D
       ends missing, no tile is presented twice and ``MISSING`` counts
       four. E is decided within 20 cycles of the second flush end,
       because A, B, C and D hold at most four of the five job places, and
       is then sent and written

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
   * - ``test_reset_cuts_results``
     - random frames on three streams while each accelerator resets itself
       inside one result in twenty, at a random beat after the header. Each
       cut tile ends missing and unwritten, the next results are written
       whole, and ``ACC_STATUS`` is read in traffic every 60 to 240 cycles
       (T1, T4)
   * - ``test_flush_mid_tile_and_result``
     - a register flush of accelerator 3 with a tile half sent and an older
       result half written. No burst of the older result follows the flush
       start, both tiles end missing, and the next tile is written (T2)
   * - ``test_status_at_flush_end``
     - ``ACC_STATUS`` read six times back to back after the write of
       ``ENABLE`` that ends each accelerator's flush. Every read shows the
       flush with zero credits or the advertised credits, and the last one
       the advertised credits
   * - ``test_flush_at_tile_end``
     - ``acc_error`` raised in each cycle from 8 before to 7 after the B of
       a tile's last burst, with the result's ``tlast`` taken 35 to 40
       cycles before that B. Each tile ends written and counts once, and
       the flush counts once. ``CAS_LOST`` moves by at most one, and by none
       when the cause is more than four cycles from the last B. It moved by
       one for causes from 1 before to 3 after the B (W1)
   * - ``test_counter_reads_around_event``
     - ``STALE_RESULT`` read back to back while a stale result header is
       taken, eight times at different phases of the reads. Each read
       returns the count before or after the increment, no read goes back
       to the old count, and each header counts once (W2)
   * - ``test_frame_done_meets_later_close``
     - nine pairs of consecutive one-tile frames of a stream, the older
       frame's result started 4 cycles before to 4 cycles after the newer
       one's, so the last B responses of the two frames come one cycle
       apart in either order. Records go out in frame order (W4)
   * - ``test_records_at_full_ring``
     - three one-tile frames of a stream with a two-slot ring, the memory
       answering 150 cycles late and software holding ``RING_READ``.
       Records 0 and 1 are issued before either B, record 2 waits and
       counts ``RING_STALL`` until ``RING_READ`` moves, then goes into
       slot 0. ``WRITTEN`` read as soon as ``irq`` rises already counts
       the recorded frames' tiles (W3, W5)
   * - ``test_stale_result_at_flush``
     - a second result for a written tile, held on the port after its
       first row, when ``acc_error`` or a register flush starts the flush
       of its accelerator. The result counts once, in ``STALE_RESULT`` or
       in ``FLUSH_RESULT``, and writes nothing
   * - ``test_flush_queued_tiles``
     - tile A of 1,920 bytes goes to accelerator 0 at 8 % ready, and the
       tiles decided behind it (B, and C when ``ACC_STATUS`` shows it
       decided) wait in its dispatch queue. ``ENABLE`` is cleared for 80
       cycles, then ``ENABLE`` and ``FLUSH`` are written and ``tready`` is
       held high ten cycles later, so A ends before ``acc_reset``, which
       comes 200 cycles after ``acc_reset_req``. ``acc_reset_req`` is high
       and no header of a queued tile is presented after the flush start,
       taken as six cycles after the write completes. A and the queued
       tiles end missing and are missing in the record. Class 0 fits
       exactly A, B and C (38 cells, 3 tags), and three tiles of 38 cells
       are admitted to it after the flush
   * - ``test_flush_storm``
     - four streams of 1 to 64-byte tiles on eight accelerators with 16
       jobs and 4,096 cells, results after 1 to 20 cycles, and a write of
       ``ENABLE`` and ``FLUSH`` to a random quiet accelerator every 20 to
       200 cycles, at least 20 flushes in all. No header is first presented
       after a flush start (``acc_reset_req`` high, or six cycles after the
       cause) and less than ten cycles after the flush end. ``ACC_STATUS``
       read every 60 to 240 cycles stays within the loaded credits less
       those in flight, ``STALE_RESULT`` and ``CREDIT_ERROR`` stay zero, and
       every tile is written once or reported missing
   * - ``test_flush_storm_mixed``
     - the same storm with the causes mixed: ``FLUSH`` writes,
       ``acc_error`` and one-cycle ``acc_reset`` pulses
   * - ``test_live_cells_raise``
     - ``ACC_CELLS`` of accelerator 0 raised from 100 to 5,000 after its
       flush. ``ACC_STATUS`` keeps 100 cells, a return of one cell onto
       full counters counts in ``CREDIT_ERROR``, and a head of 120 cells,
       with a tile behind it, waits until the next flush loads 5,000
   * - ``test_live_jobs_lower``
     - ``ACC_JOBS`` written from 8 down to each of 1 to 7 in turn. Until
       the next flush ``ACC_STATUS`` shows 8 jobs, eight held tiles are
       taken, their returns past the written value count nothing, and one
       more job counts in ``CREDIT_ERROR``. After the flush exactly the
       written number of tiles is taken and the clamp is at that number.
       A flush then loads 8 again
   * - ``test_live_cells_lower``
     - the same for ``ACC_CELLS`` written from 256 down to 64, 95, 128,
       200 and 255 (five of the 192 values), with tiles of 32 cells and
       the accelerator's credit returns held back while the tiles are
       counted

Timeouts (``test_timeouts.py``) read the tag state port's commits and
timeout writes inside the fabric to measure the time to act.

.. list-table::
   :header-rows: 1

   * - Test
     - Shows
   * - ``test_timeouts_under_load``
     - 16 silent tiles on each of accelerators 0 to 3 wait under a long
       ``TIMEOUT``, and a write of 400 puts every wait past it in the same
       cycle, while accelerators 4 to 7 commit and send results and 7 is
       flushed. Each timeout is written within 160 cycles of the new value
       applying, not counting commit cycles (T8), and within 1,348 cycles
       counting them (U1)
   * - ``test_early_result_header``
     - result headers taken while 2 to 4 beats of the tile are still
       unsent, with the tail held 4 to 15 cycles and ``TIMEOUT`` at 40. Each
       tile is written, and ``TIMEOUT`` and ``CAS_LOST`` do not move (T9)
   * - ``test_timeout_before_last_beat_report``
     - 96 silent tiles on accelerators 0 to 5 time out together under a
       ``TIMEOUT`` of 2, and the last beat of a tile on accelerator 6 is let
       go once the first of them is taken. Its timeout is taken before its
       last-beat report, and ``TIMEOUT`` and ``MISSING`` move by 97 with no
       ``CAS_LOST`` (U5)
   * - ``test_check_ahead_of_flush_report``
     - a result header on accelerator 6 taken during a storm of 96
       timeouts, with ``acc_error`` raised in the next cycle. The flush
       report is pending before the check is served, the check is served
       first, the tile ends missing and only ``FLUSH_RESULT`` counts the
       result (U3)
   * - ``test_timeout_result_sweep``
     - one tile at a time on accelerator 0, each last beat taken in the
       same phase of 16 cycles, with the result header presented in every
       cycle from 6 before to 30 after the wait reaches ``TIMEOUT``
       (200). Each tile is taken or timed out exactly once, written once or
       not at all, ``ACC_STATUS`` shows every credit back after each tile,
       and class 0 may hold one tag only, so a tag that does not come back
       stops the next tile. The test reads when the tag state port served
       each check and wrote each timeout, and fails unless a check is
       served right behind the timeout of its own tag (U6)

Rule tests (``test_rules.py``) check rules of the interface specification
on which discarded results count where, by which cycle a counter shows its
event, how an APB access and the fabric behave across a reset, and what a
result header presented early and a window restart leave in the counters
and records.

.. list-table::
   :header-rows: 1

   * - Test
     - Shows
   * - ``test_results_cut_by_flush``
     - two tiles held past the deadline close of their frame, and two tiles
       of open frames. Each result stalls after two rows and is cut by
       ``acc_error`` or by the accelerator's own reset. A late result counts
       in ``LATE_RESULT`` alone, and an accepted result cut by the reset
       counts once in ``FLUSH_RESULT`` although its packet ends before the
       flush starts. The counters move by what the model predicts, and no
       burst of a cut tile follows the cut (Known issues)
   * - ``test_counter_timing``
     - eleven counters, each read back to back across its event at the
       ports and then once by an access whose setup is in the first cycle
       that the interface specification allows (24 cycles after the event,
       40 for ``STALE_RESULT``). That read must already return the final
       count. The events are a disabled stream's header, an early ``tlast``,
       an admission, a tile header on an accelerator port, a stale result
       header, a result ``tlast`` with ``tuser``, a clamped credit return,
       ``acc_error``, a credit return in a flush, a tile's last B and a
       record's B. The first read with the new count started 4 to 17
       cycles after the event (W2)
   * - ``test_apb_read_across_reset``
     - a read of ``ID`` whose setup phase is in the cycle before ``rst_n``
       falls, with ``psel`` and ``penable`` held high through resets of 2 to
       6 cycles, as a requester that is not reset with the fabric holds
       them. ``pready`` must come in the second or third cycle after reset,
       with 0x5954_4446 and no ``PSLVERR``
   * - ``test_apb_setup_in_reset``
     - the same read with its setup phase in the first or in the last cycle
       of the reset
   * - ``test_apb_write_across_reset``
     - a write of ``IRQ_ENABLE`` held the same way, with its setup phase
       before the reset, in its first or in its last cycle. ``pready`` comes
       as for the read, and the register reads back the written value
   * - ``test_apb_across_one_cycle_reset``
     - reads of ``ID`` and writes of ``IRQ_ENABLE`` held across a reset of
       one cycle, with the setup phase before it or in it
   * - ``test_result_header_before_last_beat``
     - accelerators 0 and 1 with ``ACC_JOBS`` 4 and ``ACC_CELLS`` 1,024
       take the eight tiles of one frame, 200 to 600 bytes each, with
       ``acc_tready`` high in half the cycles. Each result header is
       presented in the cycle after its tile's header beat is taken, with
       the rows right behind it, and must come before the tile's last beat.
       Every tile is written, record and surfaces match the model, and
       ``CAS_LOST`` and ``TIMEOUT`` stay at 0
   * - ``test_one_cycle_reset``
     - ``rst_n`` low for one clock edge while streams 0 and 9 have tiles,
       results and bursts in flight. No assertion may fire, every register
       of the map must read its reset value after it (``NOW`` within 4
       cycles of the time since reset), and three frames of each stream
       sent after it must end in correct records and surfaces
   * - ``test_one_cycle_reset_repeated``
     - one-cycle resets while tiles come in, at the first dispatch, under
       result bursts, right after the first record and with the fabric
       idle, each followed by traffic. After each reset the global, class,
       accelerator and counter registers and those of stream 0 and its
       levels are read back
   * - ``test_window_restart_every_stream``
     - one-tile frames on all 32 streams at once. Frame F of each stream is
       written, its record freed and its context returned, then a tile of F
       + 0x8000 restarts the window, ten times over, so that the record
       order checker meets a restart whichever stream it watches. The
       records must name the eleven frames of each stream in order, each
       complete with its tile written, and ``FRAMES_SKIPPED`` must read 320

Review cases V1 to V9
---------------------

Each test below was run on the RTL, where it passes, and once against a copy
of the RTL with its fault planted (a deliberate test bug), where it fails.
For V1, V3 and V8 an existing checker assertion stopped the planted run
before the test's own check.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
     - Shows
   * - V1
     - ``test_seq.py::test_release_meets_open``
     - a release and an open of one stream meet, and only a release moves
       the window start of a stream that holds frames
   * - V2
     - ``test_corners.py::test_refused_tile_opens_no_frame``
     - a tile refused by the cell or tag rule opens no frame
   * - V3
     - ``test_seq.py::test_last_tile_at_sweep``
     - the last tile lands in the cycles around the sweep's deadline close,
       and the frame closes once
   * - V4
     - ``test_seq.py::test_open_in_sweep_read_cycle``
     - an open in the sweep's read cycle drops the sweep's act on that
       context
   * - V5
     - ``test_cbqm.py::test_refill_in_flight``
     - one refill in flight per stream, with dequeues during it
   * - V6
     - ``test_cbqm.py::test_enqueue_meets_refill_read``
     - at least 200 enqueues in a refill's read cycle
   * - V7
     - ``test_corners.py::test_locked_grid_write``
     - a refused grid write changes neither a tile count nor ``LEVEL_BASE``
   * - V8
     - ``test_corners.py::test_drain_then_status``
     - ``STATUS.AXI_IDLE`` read right after a ``DRAIN`` write with an AW
       starting in the read's setup cycle
   * - V9
     - ``test_corners.py::test_stale_result_open_frame``
     - a stale result of an open frame releases its write in flight, so the
       frame still closes and records

Review cases Q1 to R2
---------------------

Each top-level test below was written from the interface specification
alone, failed on the RTL before its fix for the reason the case gives, and
passes after it. Unit tests and assertions of the same cases are named in
the design review.

.. list-table::
   :header-rows: 1

   * - Case
     - Test
     - Shows
   * - Q1
     - ``test_faults.py::test_reset_cuts_waiting_result``
     - a result header taken while its check waits behind 96 timeouts is
       cut by ``acc_reset``, the next tile's result header is held on the
       port while the stale decision is owed, and it is taken as a header,
       checked and written, with nothing counted in ``STALE_RESULT``
   * - Q2
     - ``test_faults.py::test_flush_storm_in_results`` and ``_second``
     - ``FLUSH`` writes with results in progress on eight accelerators that
       answer with a one-cycle ``acc_reset``: no ``STALE_RESULT``, every
       tile written or missing once, no header of a tile decided before a
       flush start, and no assertion
   * - Q3
     - ``test_corners.py::test_context_return_with_queued_heads`` and
       ``test_context_reopened_with_queued_heads``
     - frame 0's context returns within 160 cycles after ``RING_READ``
       passes its record while its heads are queued, a frame 4 tile is
       admitted, a late frame 0 tile counts in ``DROP_FRAME_OLD``, and every
       frame 0 head ends missing once and is never sent, also once frame 4
       holds the context
   * - Q4
     - ``test_rules.py::test_power_up_one_low_cycle_state3`` to ``_state83``
     - eight power-up states, each with ``rst_n`` low for one edge, then
       eight tiles on a ``LATE_DROP`` stream with 200,000 cycles of budget
       written on time. Seeds 3, 17, 29 and 83 failed before the fix
   * - Q5
     - ``test_rules.py::test_credit_return_around_flush_start``
     - credit returns from one cycle before each flush cause to well after
       its start, for ``acc_reset``, ``acc_error`` and a ``FLUSH`` write,
       each counted exactly once
   * - Q6
     - ``test_corners.py::test_dispatch_queue_two_decided`` and
       ``test_dispatch_queue_three_accelerators``
     - with ``acc_tready`` low, ``ACC_STATUS`` shows the presented tile and
       two decided tiles taken from the job credits, and every tile is sent
       in order and written once when it rises
   * - Q7
     - ``test_faults.py::test_flush_storm_in_results_second``
     - the header check of the storm, and the scheduler checker's
       assertion, which fired on a copy of the RTL without the fix
       (a deliberate test bug)
   * - R1
     - ``test_corners.py::test_heads_of_frame_enabled_again``,
       ``test_heads_of_frame_after_restarts`` and
       ``test_result_of_frame_enabled_again``
     - heads and a held result of a frame whose context returned stay
       closed once the stream's enable or three window restarts open the
       same frame number again. All three failed before the fix, with old
       heads sent and written into the new frame's surface
   * - R2
     - ``test_corners.py::test_flushed_dispatch_queue`` and
       ``test_flushed_dispatch_queue_twice``
     - the next tile is decided within 20 cycles of a flush end that
       discarded tiles of 200 cells. Both failed before the fix, at 807 and
       747 cycles

The reset tests ``test_rules.py::test_power_up_one_low_cycle_stateN`` start
from the random state of their own seed N (a test whose name ends in
``_stateN``), where every other test takes the bench seed, and hold
``rst_n`` low for the first clock edge only.

Cover points
------------

The cover points are covergroups in ``dv/cover/``, built into every Verilator
bench of ``make test``. ``ytd_cover_top`` is bound to the top level and reads
its ports, the unit interfaces and the event counts of each unit, and two unit
ports inside the tracker and the queue manager (the tag pool's ``available``
and the class counts ``used``). ``ytd_cover_scheduler`` is bound to the
scheduler's own ports, so the scheduler bench hits its points as well as the
top-level benches. Verilator ignores ``binsof``, so every cross is plain and
every bin of it must be hit. ``make coverage`` reads the bins from the merged
data file and fails on any bin that no test hits.

.. list-table::
   :header-rows: 1

   * - Covergroup
     - Points
   * - ``cg_admission``
     - each of the eleven drop reasons from ``DROP_DISABLED`` to
       ``DROP_MALFORMED`` and an admission of each class, crossed with each
       ingress port
   * - ``cg_dispatch``
     - each class dispatched to each accelerator
   * - ``cg_late``
     - a late tile run and a late tile dropped
   * - ``cg_flush``
     - a flush caused by ``acc_error``, by ``acc_reset`` and by a register
       write, crossed with the accelerator port idle, a tile half sent and a
       result half received when the flush starts
   * - ``cg_flush_credit``
     - a credit return in the first and in the last cycle of a flush
   * - ``cg_results``
     - an event of each counter from ``TIMEOUT`` to ``CAS_LOST`` (``LATE_RESULT``
       is a result for a closed frame)
   * - ``cg_window``
     - window answers open, old, ahead and closed, one frame and several
       frames of a stream opened by one tile, a context taken again after
       its release, a frame number wrap with four frames of a stream in flight,
       and a ring slot index wrap
   * - ``cg_malformed``
     - a header beat with ``tlast``, ``tlast`` before the last payload beat
       and ``tlast`` missing on it, at the ingress ports
   * - ``cg_tag_pool``
     - the tag pool empty and every cell of the buffer held while a class
       with a nonzero reservation holds at least its reservation, and on its
       own a port waiting for admission
   * - ``cg_burst``
     - the first byte of a burst even and odd, crossed with the burst ending
       at a 4 KB boundary (a row at an odd byte offset crossing 4 KB),
       bursts of one, two to fifteen and sixteen beats, and a partial last
       beat
   * - ``cg_outstanding``
     - none, 1 to 47, 48 to 63 and 64 writes outstanding
   * - ``cg_concurrency``
     - a credit return meeting a dispatch to the same accelerator, and two
       ports waiting for admission in one cycle

Some points of the earlier list were taken out, because neither the ports
nor the unit ports that the cover module reads show them:

- A tile failing the cell and the tag rule together. The counters and the
  admission answer name only the first failing rule.
- A frame closing, a restart without a skip and the first tile after enable.
  The window answer does not tell these from an open, and a restart with a
  skip is already the ``FRAMES_SKIPPED`` point of ``cg_results``.
- A flush with queued jobs. The dispatch queue is not read by the cover
  module. ``test_top.py::test_flush_mid_tile`` and
  ``test_faults.py::test_r6_flush_mid_result`` end queued tiles at a flush.
- Records closed complete and by deadline told apart, and room made by
  ``RING_READ``. The record fields and ``RING_READ`` are not read. The
  model checks the close reason of every record.
- Each ``STALE_RESULT`` cause told apart, an ``IRQ_STATUS`` set meeting its
  clear, and an enqueue meeting a dequeue of one stream. These meet inside
  the tracker, the register block and the queue manager.

The per-port admission points need the header, class and window drops on
every port, where the top-level tests send each of them on one or two ports.
``test_cover_admission.py`` runs ``test_header_checks_and_malformed``,
``test_class_limits_and_room`` and ``test_s1_window_restart`` again with
every tile moved one, two and three ports up, with the same checks against
the model. ``test_cover_flush.py::test_cover_register_flush_mid_result`` is
the register cause of ``test_r6_flush_mid_result``: ``ACC_CTRL.FLUSH`` is
written while accelerator 0 stalls in a result, no burst of the tile follows
the flush start, the tile ends missing, and the next tile on the port is
written.

Line and branch coverage
------------------------

Verilator's line and branch points of the design files of ``rtl/ytd.f`` are
summed over instances and over every test of every bench. The bound checkers,
the testbench and the cover modules are left out. A line counts as hit when
every block that holds it ran, so a line shared by a taken and an untaken
block is a miss. Continuous assignments carry no point in Verilator. The
branches are both arms of every ``if`` and every ``?:``, and every case item.
The target is 90 % of lines and 90 % of branches for the whole design and for
each unit. A unit is a top-level unit with its submodules and package
(``ytd_result_writer_row_engine`` is counted in ``result_writer``), and the
RAM wrappers and the top level count as units of their own.

An exclusion names a file, the text of exactly one of its lines and a reason,
in ``dv/cover/exclusions.txt``. It is only for a line that no input can
reach, such as the reset of an unreachable state. A reachable line that no
test reaches gets a test instead. ``make coverage`` fails on an exclusion
whose text no longer matches exactly one line.

The figures below were measured by ``make coverage`` on the data of one
``make test`` run of this release's RTL.

.. list-table::
   :header-rows: 1

   * - Unit
     - Lines
     - Branches
   * - ``cell_buffer``
     - 79 of 79 (100.0 %)
     - 58 of 58 (100.0 %)
   * - ``dispatcher``
     - 93 of 93 (100.0 %)
     - 30 of 30 (100.0 %)
   * - ``egress_engine``
     - 48 of 48 (100.0 %)
     - 68 of 68 (100.0 %)
   * - ``frame_sequencer``
     - 161 of 161 (100.0 %)
     - 127 of 127 (100.0 %)
   * - ``ingress_port``
     - 107 of 107 (100.0 %)
     - 94 of 94 (100.0 %)
   * - ``queue_manager``
     - 147 of 147 (100.0 %)
     - 80 of 80 (100.0 %)
   * - RAM wrappers
     - 2 of 2 (100.0 %)
     - 8 of 8 (100.0 %)
   * - ``regs``
     - 219 of 222 (98.6 %)
     - 135 of 139 (97.1 %)
   * - ``result_writer``
     - 502 of 513 (97.9 %)
     - 283 of 288 (98.3 %)
   * - ``scheduler``
     - 225 of 225 (100.0 %)
     - 100 of 100 (100.0 %)
   * - ``tile_tracker``
     - 422 of 422 (100.0 %)
     - 223 of 229 (97.4 %)
   * - top level
     - none
     - 8 of 8 (100.0 %)
   * - whole design
     - 2005 of 2019 (99.3 %)
     - 1214 of 1229 (98.8 %)

Scheduler unit tests
--------------------

The scheduler runs alone (``test_sched.py``). The bench plays the queue
manager, the dispatcher and the tracker. Its model runs the scheduler of the
interface specification turn by turn from the scheduler's inputs and the
commit bus alone:

- it gives the accelerator turns in round-robin order from the turn
  conditions it sees, and holds an accelerator out while its own decision is
  in flight,
- it reads each decision's view, candidate checks, cell credits and
  ``CLASS_WEIGHT`` in the cycles that the interface specification gives
  under Decision timing,
- it updates the deficits at the end of every cycle, with the quantum
  additions of turns that commit nothing, the bound, the charge and the
  clear of idle classes.

Every commit is asserted. A dispatch must be exactly the tile, accelerator
and late flag that its turn gives, a turn that must dispatch may not leave
the bus empty unless a drop takes it, and a dispatch without a turn fails.
The model starts the class round robin after class 3, the position that
the interface specification gives for reset, so class 0 is served first. A
copy of the model that started after class 1 failed ``test_dwrr_reset_start``
and ``test_dwrr_order`` at their first dispatch, while ``test_random_stress``
still passed on it.

A drop passes when its head was the same and was to be dropped three and
two cycles before the commit cycle, the read cycles that the interface
specification gives under Decision timing, with ``head_drop_room`` high in
the commit cycle and the late flag of two cycles before.

.. list-table::
   :header-rows: 1

   * - Test
     - Shows
   * - ``test_single_tile``
     - one tile on one accelerator with every commit field checked
   * - ``test_dwrr_reset_start``
     - one head in each class before the first turn after reset, then
       dispatches in class order 0, 1, 2, 3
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
   * - ``test_returned_frame_heads``
     - heads of a frame whose context has returned are dropped, also once
       the context holds a later frame, across the 16-bit frame wrap and
       after a window restart, while a head of an open frame stays
   * - ``test_single_reset_cycle``
     - eight resets of a single cycle, the first at power-up from the
       simulator's random start state and the others after traffic with
       the bench's time base and the local time set to random values just
       before. The local time equals ``now`` in every cycle after each, and
       eight tiles on a ``LATE_DROP`` stream with 200,000 cycles of budget
       are dispatched on time
   * - ``test_drop_read_cycle``
     - a head that is to be dropped for one to six cycles only, by a closed
       frame or by ``LATE_DROP`` set while it is late, at two phases each.
       It is dropped three cycles after the first of them when they are two
       or more, and not at all for one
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
   * - ``test_u4_weight_write_negative_deficit``
     - ``CLASS_WEIGHT`` of a class in debt written in each of the 16 cycles
       after its charge, six times per cycle, with eight accelerators
       deciding back to back (U4)
   * - ``test_r12_one_decision_per_acc``
     - one decision per accelerator in the pipeline (R12)
   * - ``test_decisions_in_flight``
     - eight accelerators deciding back to back take the runner-up of a
       class when an earlier commit took the winner, and the dispatch rate
       is printed
   * - ``test_random_stress``
     - random traffic, credits, flushes, closes, and changes of
       ``ACC_CTRL.ENABLE``, ``ACC_AFFINITY`` and ``CLASS_WEIGHT``, with
       every commit checked. It prints the turns and what each turn did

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

Formal proofs
-------------

``make formal`` runs every proof of ``dv/formal`` with SymbiYosys, one solver
per core (``FORMAL_JOBS``), and prints one line per property with its
result. Each proof reads one unit, a wrapper that plays its neighbours under
the assumptions below, and a proof checker of ``rtl/assert``. The checkers are also bound in every
simulation through ``rtl/ytd_assert.f``, on Verilator and on the team's
simulator. Because the proofs read SystemVerilog through ``read_slang``, each
proved property is a clocked ``assert property`` of one expression, which the
simulations run as concurrent SVA.

The target also runs two checks of the proofs themselves:

- Covers. A bounded proof whose checker holds cover statements is run again
  in cover mode at its own depth, and every cover must be reached. The covers
  name the case that the depth is there for (two records of one stream, say),
  so a change of the RTL's latency that pushes the case past the depth fails
  the target instead of leaving a proof that checks nothing.
- Controls. Every proof is run once more on a copy of its sources with a
  deliberate test bug planted in one unit (table below), and must fail on one
  of the properties named there. A proof by induction runs its control as a
  bounded proof of 20 cycles, because its base case reaches only a few cycles.

The target fails on a failed property, an undecided proof, a time-out, an
unreached cover, a control that is not caught, or a proof that produced no
result.

Most properties follow one item (a row, a tag, a stream or a head cell). In a
proof the item is a register with no reset that the solver picks freely, so
the proof holds for every item. A simulation draws the item at each reset, so
it samples one item per run instead of covering all of them.

The proofs run at reduced sizes, which the package selects when
``YTD_FORMAL_SIZES`` is defined. The shipped build never defines it.

.. list-table::
   :header-rows: 1

   * - Size
     - Shipped
     - Formal
     - Left out by the reduction
   * - ``NUM_ACCS``
     - 8
     - 2
     - counters of accelerators 2 to 7, which are copies of the same logic,
       and cell buffer readers on six of the twelve follower slots (the
       reduced buffer keeps two readers and four walkers, on slots 1, 2, 3,
       5, 6 and 7)
   * - ``NUM_STREAMS``
     - 32
     - 4
     - the refill round robin over more than four lists
   * - ``NUM_TAGS``
     - 1,024
     - 4
     - pointer and count values above 4, so RAM FIFOs wrap after 4 tags
   * - ``ROWS_PER_QUARTER``
     - 4,096
     - 4
     - the same for the free lists (``NUM_CELLS`` becomes 16)
   * - ``NUM_CONTEXTS``
     - 128
     - 16
     - nothing proved, kept at four contexts per stream
   * - ``MAX_JOBS``
     - 16
     - 4
     - job slot numbers above 3
   * - ``AXI_OUTSTANDING``
     - 64
     - 4
     - a table of more than 8 entries, the token queue keeps its 32
   * - ``TILES_PER_FRAME``
     - 1,024
     - 256
     - bitmaps of more than 8 words, so a record reads its bitmap in 2
       steps instead of 8
   * - ``RECORD_BEATS``
     - 5
     - 2
     - records with more than one beat of missing-tile bitmap
   * - ``RING_IDX_W``
     - 16
     - 4
     - ring indexes above 15, so they wrap after 16 records

The generation stays 6 bits wide, so no bounded proof reaches a generation
wrap.

.. list-table::
   :header-rows: 1

   * - Proof
     - Unit
     - Properties
     - Result
     - Time
   * - ``free_list``
     - ``ytd_cell_buffer_free_list``
     - a row is in exactly one place (fresh, RAM, read in flight, head or
       held by the buffer), is never handed out while held, and the free
       count plus the rows held equals the list size
     - proved (pdr)
     - 6 s, control 1 s
   * - ``pool``
     - ``ytd_tile_tracker_pool``
     - a tag is never taken while it has an owner, and a taken tag carries
       the generation of its last end
     - bounded, 14 cycles (bmc3)
     - 9 s, control 1 s
   * - ``state``
     - ``ytd_tile_tracker_state``
     - a check, end or timeout of another generation never writes the tag,
       never ends it and is never accepted, and a write keeps the
       generation except at a grant or an end (one more)
     - proved (pdr)
     - 1 s, control 1 s
   * - ``ready_list``
     - ``ytd_queue_manager_ready_lists``
     - the count of a list equals its entries, ``queued`` follows the count,
       and a dequeue takes the oldest entry, so an enqueue and a dequeue in
       one cycle lose and repeat nothing
     - bounded, 15 cycles (bmc3)
     - 3 s, control 2 s
   * - ``handover``
     - ``ytd_queue_manager``
     - a tile closed by a port (an enqueue, or an abort with written cells)
       leaves exactly once, by a dispatch of its head or by a reclaim job.
       Its head shows on one stream only while it is listed, with the cells
       of its grant, and its stream stays queued. A dropped or aborted tile
       keeps the job queue valid, leaves in its turn behind the jobs pushed
       before it, and carries its full cell count
     - bounded, 9 cycles (bmc3), covers reached
     - 6 s, covers 3 s, control 4 s
   * - ``outstanding``
     - ``ytd_result_writer_outstanding``
     - a tile outcome to the sequencer leaves only after the B of every
       burst pushed before it, and never without a token behind it
     - bounded, 12 cycles (bmc3)
     - 3 s, control 1 s
   * - ``credit``
     - ``ytd_dispatcher``
     - the job and cell credits of each accelerator never exceed its
       advertised values, and every credit return presented is counted
       exactly once, in the counters, in ``CREDIT_ERROR`` or in
       ``FLUSH_CREDIT``
     - proved (k-induction, 3 cycles)
     - 2 s, control 1 s
   * - ``cells``
     - ``ytd_cell_buffer``
     - a cell is taken only while free and by one port at a time, never
       shows at a free list head while it is out, is freed only by the
       reader or walker that started its tile, and is freed within four
       cycles of that follower's last issue
     - bounded, 28 cycles (bmc3)
     - 27 s, control 2 s
   * - ``progress``
     - ``ytd_scheduler``
     - an accelerator that stays ready with an eligible head sees a dispatch
       on the commit bus within the progress bound (Progress bound below)
     - bounded, 18 cycles (bmc3)
     - 39 s, control 15 s
   * - ``records``
     - ``ytd_frame_sequencer``
     - a record of the watched stream leaves only when no write of its frame
       is in flight
     - bounded, 18 cycles (bmc3), covers reached
     - 19 s, covers 5 s, control 13 s
   * - ``order``
     - ``ytd_frame_sequencer``
     - a record of the watched stream leaves only with a later frame than
       the stream's record before it
     - bounded, 24 cycles (bmc3), covers reached
     - 15 s, covers 9 s, control 15 s

The times are the wall time of the proof, its covers and its control in one
``make formal`` at three jobs (Cost of the proofs below).

Assumptions, each made in the proof's wrapper:

- Every proof starts with one cycle of reset and never resets again.
- ``free_list``: the buffer pops only a valid head and pushes only rows it
  holds. The step also needs every other row in one place, which the
  wrapper asserts over all rows.
- ``pool``: a tag is taken only when one is available, a failed admission
  gives its tag back within three cycles of the take, and the state unit
  frees only tags that are out, with the generation one above the one
  taken, never the tag given back in that cycle.
- ``state``: every request port is free, including requests of stale
  generations, repeats and requests in any order. Grants arrive only while
  the grant queue has room (``grant_backlog`` below 4).
- ``ready_list``: a tag is granted only while free, enqueued once after its
  grant, and a dequeue names a stream whose head is valid. A dequeued tag
  can be granted again in the next cycle, which is the reuse that the known
  issue on refill links warns of. No failure was found within the 15
  cycles.
- ``handover``: the tracker grants only free tags, and a tag dequeued in a
  cycle is not granted in it. A port enqueues only a granted tag that no
  other port presents, never presents an enqueue and an abort at once, and
  closes a tile only on a head cell that is not inside the queue manager
  (the ``cells`` proof shows that the cell buffer hands out a cell only while
  it is free). The scheduler commits only a valid head, with that head's
  tag, head cell, cells and class, and drops only with ``drop_room``. The
  class configuration, reservations and cell frees stay at zero, because
  they steer only the class accounting. Link status, the walker's ready and
  the request timing are free.
- ``outstanding``: the issue stage pushes only with room in the table and
  for its kind of entry. B responses, the tracker and the sequencer are
  free. The proof counts outcomes in 5 bits, the simulation in 32.
- ``credit``: ``ACC_JOBS`` and ``ACC_CELLS`` are free in every cycle, every
  accelerator is in a flush in the first cycle after reset, a commit that
  takes credits names an accelerator that shows a job credit and at least
  the tile's cells, and no accelerator gets commits in two cycles in a
  row. Credit returns, flushes and accelerator traffic are free,
  including returns above the advertised values. The step uses the
  counter and clamp-room relations of the dispatcher as lemmas, asserted
  in the wrapper.
- ``progress``: the head file changes a valid head only in the cycle after
  a commit takes it, and any head may appear on an empty stream. The
  configuration is constant, with no stream under ``LATE_DROP`` and no
  frame closing, so no head is dropped. Credits, job slots, queue room,
  flushes, the queued flags and the drop room are free in every cycle.
  ``now`` stays at zero, while the slack stage counts its own time from
  its reset value, so time advances by one a cycle from zero. Deadlines,
  late times and estimates are below 16, weights below 64 and tiles below 32 cells, so the 32-bit slack
  arithmetic folds away. Heads use models 0 to 3 only.
- ``records`` and ``order``: the writer sends a tile outcome only for a
  write in flight and a record B only for a record taken, and frame checks,
  tile indexes, ``record_ready`` and the window requests are otherwise free. A stream's
  requested frame moves by less than 4,096 from its previous request. The
  stream configuration is constant apart from ``RING_READ``, which either
  holds or jumps to ``RING_WRITE``, and ``now`` counts from zero at reset.
- ``cells``: a port closes its tile (its enqueue or abort) only after the
  link of its last cell is written, and starts the next tile with a first
  cell. Every closed tile is started once, on one reader or through the
  walk queue, with its head cell and its full cell count, and two
  followers never start one tile in the same cycle. Port data, reader
  room and the timing of each request are free. These assumptions stand
  in for the ingress ports, the queue manager, the scheduler, the
  dispatcher and the egress engines, so the proof does not cover a tile
  handed over twice or with a wrong head cell by those units. The
  ``handover`` proof discharges the queue manager's part of this: each
  closed tile leaves it once, as a dispatch of its head or as one reclaim
  job with its full cell count. The scheduler's commit of the head it names
  and the dispatcher's start of a reader for each dispatch stay assumed.

The ``cells`` proof follows one cell through its life: free, taken into
the chain of one port's tile (the checker keeps the tile's head cell),
waiting while the tile waits, on the reader or walker that started the
tile, and freed. A cover run of the same wrapper (SymbiYosys cover mode,
run by hand) first took the watched cell a second time at step 21,
because the free lists hand out every fresh row before a freed one. The
28 cycles therefore reach one reuse of a cell, not two. A port takes at
most one cell in four cycles, so no tile of more than seven cells is
reached either. The same proof run by hand at 32 cycles also held, but
took 6 min 18 s, against 79 s at 28 cycles, and each added cycle roughly
doubles the time.

In simulation the checker starts on cell 0 at reset. Whenever its cell
is free and not at a free list head, it moves at random cycles to the
head of a random free list, so a run follows many cells from before
their take. It also asserts, in simulation only, that a tile is started
only while it waits (``p_cell_start_chain``): a start names the watched
cell only if that cell heads a waiting chain, and the watched cell's
tile is started on one follower and not again before its head cell is
freed. The wrapper assumes this, so the proof does not check it. Because
one cell is followed, a tile walked twice shows only when the watched
cell is in that tile.

In simulation the credit properties are held off for an accelerator from a
change of its advertised values until its next flush, because the counters
take the new values only at a flush.

The ``handover`` proof follows one head cell through the queue manager: out,
listed in a ready list after an enqueue, or waiting in the reclaim job queue
after an abort with written cells or a drop. The checker counts the jobs
ahead of the watched one from the port events, so the job queue is checked
against an order of its own rather than against its pointers. Its covers
show that the 9 cycles reach a tile that leaves by each route after an
earlier tile on the same head cell has left (the walk route at step 5 and
the dispatch route at step 7 of the target's cover run). An enqueued tile
joins its list in the append stage, two cycles after the enqueue, so the
checker expects its stream to show as queued only from then on.
Each added cycle roughly triples the time (the eighth cycle took 2 s, the
ninth 8 s).

In simulation the ``handover`` checker takes a tile at random as it enters,
and checks nothing before the first one, because the cell drawn at reset can
head a tile already inside. The cell buffer and queue manager bench passed
all its tests with the checker bound. How many tiles a run watches was not
measured.

Controls
~~~~~~~~

Each control is a deliberate test bug, applied to a copy under the build
folder by ``dv/formal/run.py``, never to the RTL.

.. list-table::
   :header-rows: 1

   * - Proof
     - Planted fault
     - Fails on
   * - ``free_list``
     - the fresh row counter does not advance, so one row is handed out
       twice
     - ``p_row_one_place``
   * - ``pool``
     - a tag taken from the return buffer stays in it
     - ``p_tag_one_owner`` (run on the SMT engine, because the witness
       converter stops with an error on the bmc3 trace of this wrapper)
   * - ``state``
     - every request matches the tag's generation
     - ``p_stale_refused`` and ``p_stale_no_write``
   * - ``ready_list``
     - ``queued`` is set only from two entries
     - ``p_list_queued``
   * - ``handover``
     - a dispatch also pushes a reclaim job, so its tile leaves twice
     - ``p_handover_walk_once``
   * - ``outstanding``
     - a burst entry at the head of the table retires as a token, so its
       outcome leaves before its B
     - ``p_done_after_responses``
   * - ``credit``
     - a credit return is not clamped to the advertised value
     - the lemma ``p_room``, which the bounded run reaches before
       ``p_job_credits_advertised``
   * - ``cells``
     - a writer take does not pop its free list
     - ``p_cell_head_free``
   * - ``progress``
     - a head of exactly the accelerator's ``ACC_CELLS`` is never eligible
     - ``p_dispatch_within_bound``
   * - ``records``
     - a context counts as quiet with writes still in flight
     - ``p_record_after_outcomes``
   * - ``order``
     - a record carries the frame of its pair partner (frame XOR 1), so
       frames f and f + 1 leave as f + 1, f
     - ``p_record_frame_order``

Progress bound
~~~~~~~~~~~~~~

A decision takes ``D = STREAM_W + 5`` cycles from its turn to its commit on
the bus: the turn, the configuration read, eligibility and slack, the leaf
register, one cycle per min-tree level, and the winner fetch with its check.
That is 10 cycles at the shipped size, as in the interface specification
(Decision timing), and 7 at the formal size. The accelerator can take its
next turn in the cycle of the commit.

Let an accelerator be ready from cycle ``w`` on, with a head eligible for
it. The worst case is as follows:

- Its previous decision took its turn in ``w - 2`` and read the heads in
  ``w - 1``, before the eligible head was there, so it may end without a
  dispatch. The accelerator is busy until ``w - 2 + D``.
- The other accelerators then take up to ``NUM_ACCS - 1`` turns ahead of
  it, one per cycle, because the turn pointer moves past each accelerator
  that it serves.
- Its own decision reads the eligible head and commits ``D`` cycles after
  its turn.

That decision dispatches. A class's deficit never falls below one less the
largest tile dispatched from the class, because a class is charged only
while its deficit is positive. With a quantum at least that large, one
quantum addition makes the class of the eligible head positive, so some
class is served. Its winner or runner-up passes the checks unless a commit
of another accelerator took it, and that commit is itself a dispatch. The
dispatch is therefore on the bus at ``w - 2 + D + (NUM_ACCS - 1) + D``, and
the bound is

``B = 2D + NUM_ACCS - 3``

which is 25 cycles at the shipped size and 13 at the formal size. One more
decision stage adds 2. The bound is reached: run with 12 in place of 13, the
proof fails at its cycle 16 with exactly the case above, a decision that
read the heads just before the eligible one arrived and one turn taken by
the other accelerator. The checker
(``ytd_scheduler_progress_proof_checker``) computes ``B`` from ``STREAM_W``
and ``NUM_ACCS``, and takes ``D`` as a parameter.

The checker counts, for each accelerator, the cycles in a row in which all
of the following hold, and fails when the count passes ``B``:

- the accelerator's turn conditions hold (``ENABLE``, no flush, a job
  credit, a free job slot and dispatch queue room), and its cell credit
  counter covers every head eligible for it,
- a head is eligible for it (model in ``ACC_AFFINITY``, cells within
  ``ACC_CELLS``, not taken by the commit on the bus) whose class has a
  nonzero ``CLASS_WEIGHT`` at least the head's cells and the largest tile
  dispatched from the class since reset,
- no head is to be dropped, in this cycle or the two before,
- ``ENABLE``, ``ACC_AFFINITY``, ``ACC_CELLS``, ``CLASS_WEIGHT`` and
  ``LATE_DROP`` have not changed for ``16 + D`` cycles,
- no dispatch is on the commit bus.

In simulation the count runs only in cycles that meet all of these
conditions, so a bench with quanta below its tile sizes, or with
accelerators that hold few credits, gives the checker little to count. How
many cycles of each bench it counts was not measured.

The bound is on dispatches of the fabric, not on the wait of one head. A
head of a class whose deficit is below zero can wait while other classes
take their share, and with a quantum smaller than the class's tiles every
missing quantum costs one more decision. Neither is bounded here.

The proof is bounded at 18 cycles, not an induction, so it reaches only waits
that start in the first four cycles after reset. In those waits the decision
pipeline holds only decisions of the first cycles, each deficit is at most a
few dispatches from its reset value, and the largest-tile registers hold
little. A wait that starts after a long history of dispatches, with deficits
anywhere in their range and the turn pointer anywhere, is not reached. We
tried a proof by pdr with the same wrapper and stopped it unfinished after
about five minutes. An induction with the checker's counter as an invariant
and a depth of the bound plus the time to fill the formal sizes were not
tried, because each added cycle roughly doubles the time of this proof.

Record order
~~~~~~~~~~~~

The requirement that each record follows every B response of its frame is
checked in two halves, each bounded, that are put together by argument. The
sequencer and the writer's outstanding table were not tried in one proof,
because the sequencer alone needs 18 cycles to reach its first record. The
halves are:

- ``outstanding`` (writer): a tile outcome goes to the sequencer only after
  the B of every burst pushed before it.
- ``records`` (sequencer): a record leaves only when every write of its
  frame that passed the frame check has its tile outcome.

A write of a frame is counted from its accepted frame check, so each of its
bursts is pushed after that check and its outcome comes after their B
responses. A record that waits for every outcome of its frame therefore
follows every B of the frame's accepted results. The argument relies on the
writer checking the frame before it pushes a burst, which neither proof
shows.

At the formal sizes a record reads its bitmap in 2 steps, after a fetch of a
stream step and a slot step that each end in a register. The first record of
a stream leaves at step 16 after reset at the earliest, the second at step 22
and the third at step 28 (a cover run by hand at 30 cycles, with a cover of
the third record added to a copy of the checker). A clocked
assertion of a proof sees each cycle one step later, so a proof must run one
cycle past the record it is to check. ``records`` runs 18 cycles, which
reaches the first record of a stream. ``order`` runs 24 cycles, which
reaches a second record of the watched stream, so the proof compares at
least one pair. The cover of each proof checks this, and fails the target
if a change of the record builder's latency moves the records
past the depth.

The control of ``order`` writes each record with the frame of its pair
partner (frame f XOR 1) in the slot step, so frames f and f + 1 leave as
f + 1, f. The frame of a record is taken from the stream's oldest frame
without a record (``record_frame``), not from the context that the engine
reads. A record engine that reads the fields of the wrong context therefore
still writes the right frame, and ``order`` does not see that fault. The swap
of contexts that was tried by hand on the earlier record engine, which took
the frame from the context, was not repeated on this one.

The third record of the watched stream leaves at step 28, so a bounded proof
must run 30 cycles to compare a second pair. We tried this once on the
present RTL, on a machine with a load average near 20:

- A bounded run of ``order`` at 30 cycles (bmc3) spent 10 s on its first 24
  cycles and 35 s on the 25th, about four times the cycle before. It was
  stopped 50 s into the 26th cycle. At that growth the last cycles would
  take hours.
- A proof by pdr of the same wrapper was stopped at a time-out of five
  minutes. It had timed out on frame 9 eleven times without closing it.

An induction with invariants on the record builder's state, a simpler
environment in the wrapper and smaller sizes were not tried. The read steps
of a record cannot go below two, because a frame of fewer than 256 tiles
leaves the record engine one read step, for which its step index has no
width. So ``order`` compares the first pair of a stream's records only,
and seeing three records of one stream is still open. A fault that shows
only later, for instance after a restart of the stream or once the ring
index wraps, is left to the assertion in simulation.

Cost of the proofs
~~~~~~~~~~~~~~~~~~

``make formal FORMAL_JOBS=3`` took 70 s of wall time, with its covers and
controls, on a machine shared with other jobs (load average between 6 and
13 on 8 cores). The times per proof are in the table above. ``progress``,
``order``, ``cells`` and ``records`` take most of it, and each spends nearly
all its time in the last two or three cycles of its depth. Each added cycle
of depth roughly doubles or triples their time, so none can go much deeper
without making the target several times longer. A control ends at its first
failure and takes seconds, except those of ``progress``, ``records`` and
``order``.

Not yet proved:

- the ``cells`` property past 28 cycles, and the ``handover`` properties
  past 9.
- the scheduler's commit of the head it names and the dispatcher's start of
  one reader for each dispatch, which the ``cells`` proof still assumes
  (the ``handover`` proof covers the queue manager's part of the hand-over).
- progress of the scheduler for a wait that starts later than four cycles
  after reset, and the wait of one head under the class shares.
- frame order beyond the first two records of a stream (Record order
  above), and record order over the sequencer and the writer together,
  which is put together by argument.
- the fields of a record (counts, close time and bitmap) against the
  context of its frame. Neither record proof would see a record engine that
  reads the wrong context, because both follow the frame of the record.

Mutants
-------

One-line faults planted in copies of the RTL judge the testbenches. They are
deliberate test bugs, described with their table, proofs and results in
``dv/mutants/README.rst``. ``make mutants``, a target of its own outside
``make test``, runs every row against its own test, every survivor against
the test or proof that answers it in ``survivors.csv``, and two proof
controls that must fail. It fails unless each row is killed, proved
equivalent or waived, with at most two waivers, and it stops before any
build when a row's line has no single place in the RTL. ``make mutants-draw``
then retires such rows and draws new ones up to 30, 15 of them in control
logic.

Survivors of a row's own test were given directed tests in their own benches:

.. list-table::
   :header-rows: 1

   * - Test
     - Shows
   * - ``test_sched_mutants.py::test_counter_events``
     - dispatch, late and drop counts of mixed traffic, with closed frames on
       streams of both late policies, and every commit checked by the model
   * - ``test_writer_mutants.py::test_w_held_off``
     - W held off for hundreds of cycles at a time while AW and B run, with
       the memory taking AW far ahead of W, and every byte still in place
   * - ``test_writer_mutants.py::test_flush_with_bursts_queued``
     - a flush while AW is held and the result's bursts wait in the writer,
       after which none of them is issued
   * - ``test_mutants.py::test_tag_reuse``
     - every tag held at once, twice, with the results kept back, then new
       tiles once they end

Row 41 is answered by an assertion of the tracker's checker instead of a new
test. A turn of the tag state port must go to a requester that was requesting
in the cycle the turn was chosen (``a_turn_to_requester``). The mutant gives
turns to the flush requester with no flush report raised, and its own test
``test_random_traffic`` fails on the assertion.

Continuous integration
----------------------

``.ci/run`` installs the packages of the build on a clean checkout, with an
empty HOME, and runs ``make lint elab test coverage formal mutants`` one
target after another, printing the core count and the time of each target.
It must finish within half an hour on an 8-core machine.

The job counts of the Makefile follow the core count (``nproc``) and can be
set on the command line:

.. list-table::
   :header-rows: 1

   * - Variable
     - Default
     - Sets
   * - ``TEST_JOBS``
     - cores
     - benches started at once by ``make test``
   * - ``BENCH_JOBS``
     - cores
     - Verilator simulators at once, over all the benches of the run
       together (lock files in the build folder)
   * - ``BUILD_JOBS``
     - half the cores, at least 2
     - C++ compile jobs of one simulator build
   * - ``FORMAL_JOBS``
     - cores
     - proofs of ``make formal`` at once
   * - ``MUTANT_JOBS``
     - cores
     - mutant runs, builds and proofs of ``make mutants`` at once

The top level's build is the critical path of ``make test``, because seven
benches wait for it, and the top bench's tests take longest. The limit on
simulators is shared by all the benches, so that the top bench gets every
core once the unit benches are done.

``make mutants`` builds each toplevel once from the unmutated RTL and
queues a row only once the builds of its benches have ended, so that no row
holds a job while it waits. The queue takes the top-level build first, then
the top-level rows, the proofs and controls, the other builds and the unit
rows. A row's build takes every object from the object cache
(``dv/object_cache.py``) except those of the C++ files that the mutation
changed. Row 1 recompiled one of the 96 objects of the top level. The
equivalence checker has 1,500 s per proof in this target, because the
proof of row 20 ran out of its default 900 s at eight jobs on a shared
machine.

Measured on this machine (8 cores) at the default job counts, on a clean
checkout of commit 54b9a0f with an empty HOME, in one run of ``.ci/run``,
with a netlist simulation running beside it for its first 11 minutes.

.. list-table::
   :header-rows: 1

   * - Target
     - Wall time
   * - ``make lint``
     - 40 s
   * - ``make elab``
     - 1 s
   * - ``make test`` (209 tests passed)
     - 695 s
   * - ``make coverage``
     - 6 s
   * - ``make formal`` (60 properties held, 11 of 11 controls killed)
     - 71 s
   * - ``make mutants`` (30 rows and 2 controls, passed)
     - 648 s
   * - all of the above, with ``make venv`` and the package installs
     - 1,486 s (24 min 46 s)

On a 2-core machine the job counts fall to two, and the CPU time of the
earlier runs here (about 47 minutes for test, formal and mutants) bounds the
wall time from below. That was not measured on such a machine.

Known issues
------------

- The frame sequencer's assertions that a stream's sequence numbers never
  step back and that no context opens in the cycle after a release of its
  stream's window start did not fire on any fault planted in a copy of the
  RTL, so they are not shown to be able to fail. The other new sequencer
  assertions each fired on such a copy.
- The sequencer bench's model and the sequencer's sequence numbers were
  written together, so that bench does not check them independently. The
  top-level tests of design review R1 were written from the specification
  alone.
- The deadline tests meet 99 % by a small margin on each of their three
  seeds (99.09 % at the least). Every miss is allowed by the
  specification, most of them because only the head of a ready list is
  considered.
- No bound is given for a head drop after a close, so the closed-head tests
  wait 2,000 cycles for the drops. The 38-cycle limit on a header after the
  close takes 8 cycles from commit to header beat with nothing queued, a
  figure the specification does not give.
- ``test_closed_frame_heads`` sees the cells and tags of class 0 come back
  through its limits. The free list and tag pool as a whole are not seen
  at the registers.
- ``test_counter_timing`` checks the counter bound of one event at a time
  with no request pending at the tag state, so the longer bound under load
  is not measured.
- No test reaches a commit that loses its compare-and-set at the tag state
  port. The interface specification gives no case at the ports in which a
  commit finds its tag changed, so no stimulus for it was found.
- The simulator runs only the reset tests of four benches in ``make test``
  (Simulators above), so the other tests have no second simulator in CI.
- Mutant rows 31 and 36 are waived, not proved. The induction of row 36 was
  started and stopped unfinished, because ``write_q`` gates every register
  write and the whole register file lies in its fan-out.
- The lines of mutant rows 7 and 34 occur twice in their files. They are
  placed by their line number, and a row of them leaves the table once an
  edit above it moves that line.
- The flush storm tests with results in progress hold back a result due
  within 32 cycles of its frame's deadline close until the frame's record,
  because the reference model judges a result when it starts and the
  fabric when its header is taken. A result near a close is therefore not
  reached there.
- ``test_flush_meets_waiting_check`` passed on the RTL before its fix too.
  Its directed stimulus did not keep the check waiting in the fabric at the
  flush start, so the case of review Q2 is reached only by the two random
  in-results storms.
- The flush storms choose only accelerators that are not flushing and
  whose last flush ended more than 16 cycles before, so a cause that joins
  a running flush or falls next to its end is not reached there.
- The environment's own record order check follows the last record of
  each stream and is not told when a stream is enabled again, although
  the first tile after an enable may open any frame. The tests that enable
  a stream again clear that check's last record of the stream themselves.
- ``test_heads_of_frame_after_restarts`` reaches its case only while frame
  2's heads are dropped more slowly than the three restarts take. The
  specification gives no rate for head drops, so the test relies on the
  frames of three other streams closing just ahead with 7,680 cells of
  heads. A fabric that drops faster passes it without the case. Those drops
  are still going on at the new frame 2's deadline, so its tile ends missing
  there, and the test accepts the tile written or missing at that deadline.
