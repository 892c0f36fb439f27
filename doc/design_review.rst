Yvetot-TDF design review
========================

The plan was checked against the requirements before design work by
working concrete cases through it, and a fault was kept only when a failing
case showed it (R1 to R14). A second pass over the plan added six cases (S1
to S6). Every fault led to a change in the plan or the specification, except
where the table gives the reason for none.

Cases T1 to T5 were worked through when the top-level tests were extended.
Each is a case that a design built against the plan could get wrong and that
no earlier test could catch. The specification already held the rule for T1
to T4, so they changed the testbench and not the plan. T5 is a fault that
the new credit check found in the fabric. S7 is the scheduler testbench's
view of turns that add quanta without a commit.

T6 to T9, QM1, QM2, FS1 and FS2 came from closing the clock in synthesis and
from hazards found by reasoning in the tile tracker, the queue manager and
the frame sequencer. The changes to the tag state port and to the cycles in
which a scheduler decision reads its inputs were then checked again from the
architecture and the interface specification alone, and that check found U1
to U6.

Cases W1 to W6 come from a review of the result writer's added output
cycle, made from the architecture and the interface specification alone.
Tile ends, frame done and record ready now leave the writer one cycle
later, and its counters move two cycles after their events. Each case puts
one of these late outputs against another request in the cycle it now
arrives.

Cases U1, U2, U3, U5 and U6 were raised against the tag state port with
its registered turn and check queue, from the documents alone. We worked
each one through the RTL. Where the RTL already handled a case, the row gives
the mechanism and the assertion that now holds it.

Cases marked U come from a later review of the documents alone, made after
the scheduler's slack and deficit arithmetic was pipelined.

QM4 to QM7 and T11 come from the structural changes made to close the clock
in the queue manager and the tile tracker, each unit synthesized alone under
the layout constraints. QM5 to QM7 and T12 are the cases that the added
register stages open, worked through the RTL one by one.

QM8 to QM10 and T13 to T15 come from a second round of structural changes
in the same two units. QM8, QM9 and T15 are the cases that the held release,
the abort job stage and the held written flag open, worked through the RTL.
QM10 is a fault of a proof checker that the first round left behind.

SC1 and RG1 are hazards found by reasoning while the scheduler's time copy
and the register block's write stage were added. These changes keep the
cycles in which a scheduler decision reads its inputs, and the register
timing stays inside the interface specification, section Registers, so they
did not get a check from the documents alone.

RW1 was found by reading the result writer, and RW2 is the port cycle that
moved when the writer's row engines were pipelined for the clock. Neither
got a check from the documents alone.

FS3, FS4, QM3, T10 and IP1 came from closing the admission paths of the
ingress port, the tracker, the queue manager and the frame sequencer in
synthesis. The sequencer now writes an open one cycle after its window
answer, inside the unit and with no change at its ports. We worked the cases
of FS4 through the RTL. No review from the documents alone was made for
them.

FS5 to FS7 came from the frame sequencer's record fetch, check count and
tile count pipelines, added to meet the clock in synthesis. They are hazards
found by reasoning, each worked through the RTL.

WR1 to WR3 came from giving the result writer its margin in synthesis. WR1
is the timing case, WR2 and WR3 are hazards of the registers it added, found
by reasoning. No review from the documents alone was made for them.

Cases V1 to V9 come from a review of the architecture and the interface
specification alone, made after the frame sequencer's record fetch (stream
and slot steps) and the queue manager's fetch stage changed their pipelines,
together with the tile tracker's registered timer pick. We worked a record
pick against a tile outcome on the same context, a deadline close while the
record is fetched, a dequeue and an append of one stream in each cycle in
which a RAM read returns, and a flush in each of these cycles. The same pass
took the earlier changes that had no review from the documents alone: the
sequencer's open written one cycle after the window check, the register
block's write stage, the scheduler's time copy and the tracker's split late
time. The documents decided none of V1 to V9, and no RTL was read to find
them. Each case was then worked through the RTL, which had none of the
faults. The rule that decides each one is now in the architecture or the
interface specification, and each test in the last column was also run
against a copy of the RTL with the fault planted (a deliberate test bug),
where it failed. For V1, V3 and V8 an existing checker assertion stopped
that run before the test's own check.

Cases Q1 to Q6 were found the same way in the next round, and Q7 by the
top-level tests written for them. R1 and R2 were found the same way in the
round after, where the fixes of Q3 and Q6 were not complete. Q3 replaces the fix of P1, because
holding a context for its queued heads broke the specification's bound on
the context return.

Cases P1 to P8 were found by running the top level against the interface
specification. Each top-level test in the last column was written from the
specification alone and failed on the RTL before its fix. P9 to P11 are
hazards of the same kind found by reasoning while P1 to P6 were fixed, and
P12 is a fault of the unit synthesis script.

These cases were worked in the same pass and held, by the mechanism named:

- A record pick and a tile outcome on the same context in one cycle. A quiet
  context has no write in flight, a closing one takes no check, and an
  outcome needs a write in flight, so no outcome reaches a context after it
  was found quiet.
- The last tile's outcome in cycle ``o`` and the record fetch. The tile's
  count lands at the end of ``o + 2`` and keeps the context from quiet in
  that cycle, so the stream step in ``o + 5`` reads the landed count.
- Two outcomes of one context in ``o`` and ``o + 1`` that fill the frame. The
  full test of the second adds the count that lands at the end of its own
  cycle (FS7).
- A check accepted in the cycle of a deadline close, then the record pick.
  ``check_counted`` blocks quiet in the next cycle and the write in flight
  after it (FS5).
- A deadline close of another context of the picked stream during the stream
  step. The slot step keeps only the quiet context's fields.
- A release during the record fetch. A release needs the record's B, and the
  context being fetched is still closing.
- A pick in the cycle after a record start. No pick is made then, and the
  flags of that cycle already see the context writing.
- A dequeue and an append (of an earlier enqueue) of one stream in an
  enqueue's fetch cycle. The fetch stage only registers, and the append stage
  applies the dequeue first (QM5).
- A dequeue of the last cached entry and an append in the cycle the refill's
  link returns. The append finds an entry outside the head file and only
  links behind the tail, and the next refill reads that link after the
  landing.
- A dequeue, a landing refill and an append in one cycle. They apply in that
  order, and the append counts the landing entry (QM7). With both an append
  and a dequeue the count keeps its value.
- A refill that reads the old tail's link in the cycle an append writes it.
  It cannot happen, because a tail with no entry behind it asks for no
  refill.
- A flush in each of the queue manager's cycles above. A flush acts on the
  dispatch queue and the job slots, not on ready lists. A commit on the bus
  in the flush's first cycle dequeues as usual, and its job is reclaimed with
  the queue.
- A flush in each of the sequencer's cycles above. A result in progress ends
  by a missing outcome after its last issued B, which releases its write in
  flight, and a check queued before the flush is answered first (U3).
- Back-to-back window requests of one stream, and a frame check, a window
  answer or a status read in an open's write cycle. They take the pending
  open (FS4). An outcome or a record pick never meets a pending open,
  because only free contexts are opened.
- The register write stage. The next access reads at its setup edge, one
  cycle after the apply, so it sees the write, and a second write merges its
  bytes with the first. A W1C clear applied at the end of the ``pready``
  cycle loses to a set in that cycle, and a set before it leaves
  ``RING_WRITE`` advanced for the next read. Writes reach the register copies
  of the class sizes within the two cycles that the specification allows.
- The scheduler's time copy. ``now`` steps by one from reset and cannot be
  written (SC1). In the first cycle after reset no list holds a head and
  every accelerator is in a flush, so the copy's value in that cycle is
  never used.
- The tracker's split late time. Both upper results and the lower half come
  from the same cycle's deadline and smallest estimate, so the borrow picks
  exactly the deadline less the estimate, modulo 2\ :sup:`32`.
- A header or release matched only in the cycle of the timer's request. The
  header comes at least six cycles after the wait reached ``TIMEOUT``, where
  the specification allows either outcome.

The last column names the tests that exist for a case, at the unit or the
top level. Where a test shows only part of a case, the row says which part
has no test yet. A test that fails is listed under Known issues in the
Yvetot-TDF test plan.

.. list-table::
   :header-rows: 1
   :widths: 5 40 11 30 14

   * - ID
     - Failing case
     - Severity
     - Fix
     - Test
   * - R1
     - Frames 7 and 8 of stream 0 are open. Frame 8's tile (3,2) is
       written, then frame 7's slower tile (3,2) lands on the same bytes, so
       frame 8's surface holds frame 7's data.
     - data corruption
     - Four surface buffers per stream and level, chosen by frame mod 4. A
       context and its buffer return only when ``RING_READ`` passes the
       frame's record.
     - ``test_top.py::test_r1_surface_buffers``
   * - R2
     - A ready list holds one tile. The scheduler dequeues it in the cycle a
       port enqueues the next. The dequeue sees head equal to tail and
       empties the list, losing the new tile, or a refill reads a stale next
       pointer and an old tile is sent twice.
     - data corruption, hang
     - Entry count per stream. The head file holds each stream's head and
       the entry behind it, so a dequeue promotes the next entry at once. An
       enqueue goes straight into the head file only when every entry of its
       list is already there.
     - ``test_top.py::test_r2_enqueue_meets_dequeue``,
       ``test_cbqm.py::test_one_entry_list``,
       ``test_cbqm.py::test_prefetch_edges``
   * - R3
     - An accelerator holding 16 jobs returns a job credit before its result
       starts. A 17th tile is committed with no job slot and escapes
       timeout and flush.
     - wrong result
     - Job slot taken at commit. An accelerator has a turn only with a job
       credit and a free job slot.
     - ``test_corners.py::test_r3_early_credit_return``
   * - R4
     - Classes A, B and C are mixed on every port at 150 % load. C reaches
       its buffer limit, and every port stalls on a C header with A and B
       behind it, so dispatched cells settle at 1:1:1. A full ring of one
       stream stalls a port for every stream on it.
     - target missed, hang
     - A port waits only on the empty tag pool. A tile over its class limit,
       without room, or outside its frame window is dropped whole and
       counted.
     - ``test_top.py::test_r4_class_limit_no_stall``,
       ``test_top.py::test_class_limits_and_room``,
       ``test_corners.py::test_r4_full_ring``
   * - R5
     - The least-slack head needs 384 cells and every accelerator keeps more
       than 128 cells outstanding. Smaller tiles keep winning, and the large
       tile passes its latest start time.
     - target missed
     - Eligibility uses the advertised cell credits. A winner that does not
       fit the current credits holds that accelerator's turn.
     - ``test_sched.py::test_hold_large_tile``
   * - R6
     - A result is half received when its accelerator is reset. Its job slot
       was freed at result start, so the flush skips it. The tag never ends,
       writes in flight never reach zero, and the frame never closes.
     - hang
     - The job slot is held until the result is received. A flush or
       timeout of a result in progress stops its bursts, and the tag ends
       missing when the B of its last issued burst returns.
     - ``test_faults.py::test_r6_flush_mid_result``,
       ``test_writer.py::test_flush_abandon``,
       ``test_writer.py::test_result_timeout``
   * - R7
     - The timeout sweep finds tag 5 expired in the cycle a result header
       finds it dispatched. Both act, tag 5 is freed twice, and two new
       tiles share it.
     - data corruption
     - Every transition that ends a tag or accepts a result is a
       compare-and-set on state and generation through the tracker's single
       tag-state write port. The loser does nothing and is counted.
     - ``test_faults.py::test_r7_timeout_meets_result``
   * - R8
     - A register flush of an accelerator that was never reset reloads 16
       job credits while it still holds 16 jobs. A ``tvalid`` drop in the
       middle of a packet breaks AXI4-Stream. After the fabric's reset, tag 0
       generation 0 matches an old job's result.
     - invariant broken, data corruption
     - Every flush resets the accelerator through ``acc_reset_req`` and ends
       only after ``acc_reset`` was seen high and low again. Credits read
       zero until then, ``tvalid`` drops only while ``acc_reset`` is high,
       and every accelerator starts in a flush after the fabric's reset.
     - ``test_faults.py::test_r8_flush_handshake``,
       ``test_top.py::test_flush_mid_tile``,
       ``test_top.py::test_error_flush_mid_tile``
   * - R9
     - A 384-cell tile ends with ``tlast`` after two cells. The walker frees
       two cells and 382 stay reserved. Eleven such tiles lock the class out
       for good.
     - hang
     - A malformed tile releases the reservation of the cells it never wrote
       in one step.
     - ``test_top.py::test_r9_malformed_releases``,
       ``test_cbqm.py::test_abort_releases_reservation``
   * - R10
     - Writers on slots 0 to 3 reach one quarter in four consecutive cycles.
       A free-list head refilled in two cycles serves two of them, so
       ingress falls to 32 bytes per cycle once the fresh rows are used.
     - target missed
     - Writers on slots 0, 4, 8 and 12, which reach each quarter once every
       four cycles.
     - ``test_top.py::test_r10_throughput``,
       ``test_cbqm.py::test_bandwidth``
   * - R11
     - The late flag chained deadline minus ``now`` into a second subtract
       after a 16-to-1 estimate select, about 2.4 ns against 1.667 ns.
     - timing
     - The head file holds the late time (deadline minus the model's
       smallest estimate), so the late flag is one compare.
     - ``test_sched.py::test_late_becomes``, ``test_sched.py::test_late_drop``
       and the scheduler's paths in ``make synth``
   * - R12
     - Nine pipeline stages against an eight-cycle accelerator turn. The
       next decision reads credits from before the previous commit, and half
       the decisions fail at commit.
     - minor
     - An accelerator with a decision in the pipeline has no turn until that
       decision commits.
     - ``test_sched.py::test_r12_one_decision_per_acc``
   * - R13
     - The writer budget assumed 512-byte bursts. With 64 outstanding, rows
       under about 150 bytes are latency bound, for example 27 bytes per
       cycle at 128-byte rows.
     - minor
     - Budget corrected, and a writer test with short rows.
     - ``test_writer.py::test_short_rows_latency_bound``
   * - R14
     - A 32 x 32 grid at level 0 plus three smaller levels needs 1,360 bits
       against a 1,024-bit bitmap.
     - capacity
     - No change to the size, which the requirements fix. The tiles of all
       levels of a frame are limited to 1,024, and a stream configured above
       that cannot be enabled. A 3840 x 2160 stream with 128-pixel tiles
       needs about 700.
     - ``test_top.py::test_r14_tile_limit``
   * - S1
     - Stream 3 stalls upstream and all its frames close and are released.
       Its next tile is frame 20, while the last frame opened was 9. Every
       tile is more than three frames past the window, so the stream is
       dropped for good.
     - hang
     - A stream that holds no context restarts its window. A tile more than
       three frames ahead opens its own frame only and is counted in
       ``FRAMES_SKIPPED``.
     - ``test_top.py::test_s1_window_restart``
   * - S2
     - Tile 40's result stops after two rows and its timer expires. The tag
       ends, the frame closes and software reuses the buffer. When the rest
       of the result arrives, the writer either blocks its port waiting on
       an ended tag or writes into a surface that is in use again.
     - hang, data corruption
     - A timed-out result is handled like a flush. The rest is discarded up
       to ``tlast``, no more bursts are issued, and the tag ends missing
       after the B of its last issued burst.
     - ``test_faults.py::test_s2_timeout_mid_result``,
       ``test_writer.py::test_result_timeout``
   * - S3
     - The fabric is reset with bursts outstanding and W beats owed. The
       interconnect still waits for those beats, and the first burst after
       the reset supplies them to the old AW, so new data lands at an old
       address.
     - data corruption
     - The interconnect port of the write master is reset with the fabric.
       Where it cannot be, software sets ``CTRL.DRAIN`` and waits for
       ``STATUS.AXI_IDLE`` before the reset.
     - ``test_top.py::test_s3_drain_idle``,
       ``test_top.py::test_reset_under_traffic``,
       ``test_writer.py::test_drain_and_idle``,
       ``test_writer.py::test_reset_mid_traffic``
   * - S4
     - The model of class 2 is loaded on no accelerator. Its tiles are
       admitted and queue up until they hold all 1,024 tags, and every port
       then waits on the empty pool with classes 0, 1 and 3 behind.
     - hang
     - A tag reservation and a tag limit per class (``CLASS_TAGS``). A
       queued head whose frame has closed is dropped, which frees the tags
       of a class that cannot run.
     - ``test_top.py::test_s4_tag_reservation``,
       ``test_top.py::test_class_limits_and_room``,
       ``test_sched.py::test_closed_frame_drop``,
       ``test_corners.py::test_s4_head_drop_at_close``
   * - S5
     - Class 1 has a quantum of 64 cells, sends one 384-cell tile and goes
       idle at -320. Clearing the deficit forgives the debt, so a class that
       sends in short bursts gets more than its weight.
     - target missed
     - An idle class keeps a negative deficit, which recovers through the
       quantum additions. Only a positive deficit is cleared.
     - ``test_sched.py::test_s5_negative_deficit``
   * - S6
     - The model of class 0 is loaded on no accelerator for 10,000 decisions
       while its tiles stay queued, and its deficit grows at every quantum
       addition. Once an accelerator loads the model, class 0 wins every
       decision until the deficit is spent, and classes 1 and 2 get nothing
       for thousands of cells.
     - target missed
     - A positive deficit saturates at ``CLASS_WEIGHT`` plus 128 cells, at
       most 1.6 percentage points of an 8,192-cell window.
     - ``test_sched.py::test_s6_saturation``
   * - T1
     - Accelerator 5 is reset by its own logic after three rows of a
       result. The packet stops without ``tlast``. A result port that waits
       for ``tlast`` takes the next result's header as a row beat, and the
       cut tile can end written or hold its tag for good.
     - data corruption, hang
     - None in the plan. The packet ends at the reset and the next beat is
       a header (interface specification, Flush and accelerator reset). The
       accelerator model now cuts results at random under its own reset.
     - ``test_faults.py::test_reset_cuts_results``,
       ``test_faults.py::test_r6_flush_mid_result``
   * - T2
     - Accelerator 3 is flushed while a tile is half sent to it and the
       result of an older tile is half written. Both tiles must end missing
       once, no burst of the older result may follow the flush start, and
       the credits must come back to the advertised values.
     - invariant broken
     - None in the plan (interface specification, Concurrent requests,
       Accelerators).
     - ``test_faults.py::test_flush_mid_tile_and_result``
   * - T3
     - Two loose frames arrive in a burst with two tight frames right behind
       them on the same models. Taken in admission order, the tight tiles
       wait behind the loose backlog and about one tile in six misses its
       latest start, at 85 % load with budgets that least slack meets. The
       old deadline test offered smooth arrivals, which admission order
       also passes.
     - target missed
     - None in the plan, which takes the least slack within a class. The
       deadline test now queues tiles this way and fails when admission
       order would reach 99 % on the same arrivals.
     - ``test_top.py::test_deadlines``
   * - T4
     - A decision takes its credits up to two tiles before their header
       beats. A credit check that counts a tile from its header beat passes
       a fabric that takes the wrong cell count at the decision, or holds a
       third decided tile.
     - invariant unchecked
     - None in the plan. Every ``ACC_STATUS`` read in traffic now leaves
       what the counters lack to decided tiles, at most two, whose header
       beats must then carry exactly the missing cells.
     - every top-level test, with status reads in traffic in
       ``test_faults.py::test_reset_cuts_results``
   * - T5
     - Accelerator 0 starts disabled, so its flush ends at the write of
       ``ENABLE``. The first ``ACC_STATUS`` read after that write returns 0,
       the flush bit clear and both counters at zero, and the next one the
       advertised credits. Software that waits for the flush end can see no
       credits.
     - minor
     - ``ACC_STATUS`` keeps its flush bit for the cycle in which the
       counters load, so a read shows the flush or the loaded counters
       (interface specification, Flush and accelerator reset).
     - ``test_faults.py::test_status_at_flush_end``, and the credit check
       at every status read
   * - S7
     - Accelerator turns that find no eligible class with a positive
       deficit add the quanta whether or not they commit, and many end
       without a commit (cell credits short, candidates taken, no eligible
       head). The scheduler testbench sees only the commits, so it cannot
       tell how often the quanta were added, and in a random run 636 of
       1,551 commits fell outside the legal set it could compute.
     - unverified
     - The interface specification gives the turn order and the cycle in
       which a decision reads each input, so every turn and every quantum
       addition follows from the scheduler's inputs, and the commit bus
       shows the outcome.
     - ``test_sched.py::test_random_stress``,
       ``test_sched_mutants.py::test_counter_events`` and the other
       scheduler unit tests, which check every commit against the turn
       that made it
   * - T6
     - The timer compared a start tag with the slot table, then the header's
       generation with the chosen one, and the result gated the pick of an
       expired slot, which fed back into the sweep flags. Synthesis put this
       at -177.1 ps at the slow corner, 21 levels.
     - timing
     - Tag matches are registered, and the generations are compared and the
       wait table written in the next cycle. A timeout request is raised from
       registered flags only. A header or release in the cycle of the
       request is caught by the compare-and-set at the tag state port.
     - ``make synth`` (tracker paths),
       ``test_faults.py::test_r7_timeout_meets_result``,
       ``test_faults.py::test_timeout_waits``,
       ``test_faults.py::test_random_timeouts``
   * - T7
     - The layout estimate of synthesis ran from the round robin pointer of
       the tag state port through ``check_ready`` and the writer's header
       take to ``res_tready[4]``, -37.5 ps.
     - timing
     - Result checks wait in a queue of two in the tracker, whose ready is a
       register. The tag state port chooses every request but commits one
       cycle ahead into a registered turn, so no ready to another unit
       depends on its round robin. A check is answered two cycles later at
       the earliest, and no requester is served in two consecutive cycles.
     - ``make synth`` (estimate report),
       ``test_faults.py::test_r7_timeout_meets_result``,
       ``test_faults.py::test_r6_flush_mid_result``
   * - T8
     - Sixteen tiles of accelerator 0 time out together while flush reports
       and the other accelerators' timeouts keep the tag state port busy. The
       accelerator raised one timeout at a time, and each waited up to 19
       cycles, so the eighth passed the 160 cycles of the interface
       specification and the sixteenth took about 330.
     - bound missed
     - Timeouts go ahead of every request but commits, round robin over the
       accelerators, and each accelerator queues two requests. The worst
       case is 155 cycles without commits, as derived in the interface
       specification, section Timeouts.
     - ``test_timeouts.py::test_timeouts_under_load``, assertion
       ``a_timeout_acted``
   * - T9
     - An accelerator presents the result of a tile while the fabric still
       sends the tile's last beats. The header found no wait and was
       dropped, and the last beat then started one. After ``TIMEOUT`` the
       tag was timed out while its result was being written, lost its
       compare-and-set and counted in ``CAS_LOST``, as did the last beat's
       report.
     - wrong count
     - Each job slot keeps the generation of the last header seen for its
       tag, and a start for that generation starts no wait. A last-beat
       report for a tag whose result is already being written changes
       nothing and is not counted.
     - ``test_timeouts.py::test_early_result_header``, assertions
       ``a_header_stops_wait`` and ``a_answered_no_wait``
   * - QM1
     - Stream 3 holds three tiles and waits for a refill behind the round
       robin, which can take about 31 cycles. Its head is dropped at frame
       close and the entry behind it is dispatched in that time. The dropped
       tag is granted to a tile of stream 9 and a second tile is appended
       behind it, so the link that stream 3's refill then reads points into
       stream 9's list, and a stream 9 tile is dispatched twice.
     - data corruption
     - A stream dequeued while it waits for a refill goes ahead of the
       round robin, so its link is read no later than the dequeue of its
       last cached entry, before the tag can be released.
     - ``test_cbqm.py::test_refill_tag_reuse`` and the queue manager
       checker's assertions on listed tags. There is no top-level test,
       because the dequeue order that holds a refill back is chosen by the
       scheduler and cannot be set from the ports.
   * - QM2
     - The limit room of each class was summed in one cycle from the used
       count, the frees and the whole release that the tile tracker's
       admission stage drives late in the cycle (``limit_behind``, 23
       levels, -34.1 ps at 600 MHz).
     - timing
     - The reserve and limit rooms are taken from the used count, which
       already holds the previous cycle's admission and release. The release
       is left out of the registered shared room and reaches it through the
       used count one cycle later, which can only refuse more. Rooms, counts
       and the take use prefix adders, because synthesis builds ripple-carry
       adders there.
     - ``make synth`` (the queue manager's worst path went from -34.1 ps
       to +13.6 ps, now into ``used``),
       ``test_cbqm.py::test_release_then_request``,
       ``test_cbqm.py::test_reservation_edges``
   * - FS1
     - The 4,096 bitmap word flags had no reset. An open clears a context's
       flags before an outcome or a record reads them, so no port showed a
       fault, but control state was left to initial values.
     - rule
     - The flags are flops cleared by the unit's reset. Nothing changes at
       the ports after a reset.
     - checker assertion on the reset cycle, every ``test_seq.py`` test from
       a random start state on Verilator
   * - FS2
     - An open enabled the wide context registers through the window
       check's stream mux, frame subtraction and slot mask
       (``ctx_expected``, 29 levels, -54.3 ps at 600 MHz).
     - timing
     - The open mask is worked out for all 32 streams in parallel, with
       prefix subtractors, and picked at each context by the request's
       stream. A written tile is counted a cycle after its bit test, with a
       forward for the next tile of the same context, and a context is not
       taken for its record while a count is pending. The window answer and
       the context update keep their cycles.
     - ``make synth`` (three runs, worst frame sequencer path -54.9 ps,
       -22.5 ps and -107.5 ps, the last into ``ctx_deadline`` behind the
       request frame's fan-out to the 64 subtractors, so not met),
       ``test_seq.py``
   * - U1
     - The time to act on a timeout leaves out cycles with a commit, and
       commits can take the tag state port in most cycles, so the bound of
       160 cycles cannot be used in real time.
     - bound missed
     - No change to the scheduler. The interface specification, section
       Timeouts, now gives the real-time bound of 1,348 cycles with its
       derivation (commits limited by the 1,024 tags and the grants written
       in the interval).
     - assertion ``a_timeout_acted_real``,
       ``test_timeouts.py::test_timeouts_under_load`` (real-time check)
   * - U2
     - Tile X's header is taken one cycle before its wait reaches
       ``TIMEOUT``, the sweep raises the timeout anyway, and the timeout is
       served ahead of X's queued check and wins, so a result that the
       specification takes is discarded as ``STALE_RESULT``.
     - none, the RTL handles it
     - The header's stop drops the slot from every stage of the sweep and
       clears its expiry flag, and a request is raised only from a flag
       that is still set, so a header taken up to five cycles after the
       wait reached ``TIMEOUT`` raises no request.
     - assertion ``a_header_stops_request``,
       ``test_faults.py::test_r7_timeout_meets_result``
   * - U3
     - Tile Y's header is taken and its check queued, then Y's accelerator
       is flushed while timeouts hold the check. The flush report ends Y
       missing and advances its generation, the check answers stale, and
       the writer counts ``STALE_RESULT`` as well as ``FLUSH_RESULT``.
     - wrong count
     - A flush report is not chosen while a queued check names its
       accelerator, and the check takes the report's turn.
     - assertion ``a_check_before_report``,
       ``test_timeouts.py::test_check_ahead_of_flush_report``
   * - U4
     - Class 1 has a deficit of -100 and its ``CLASS_WEIGHT`` goes from 64
       to 8, read first in cycle ``t + 8`` of decision A. A ends in
       ``t + 9`` with a quantum of 64, adds the quanta (class 1 to -36) and
       serves class 0. Its flag "positive once the quantum is added" came
       from twice the quantum being added, -100 + 128. Decision B ends in
       ``t + 10``, adds the quantum of 8 (class 1 to -28) and serves class 1
       on the stale flag. The new test failed on the design before the fix
       at its first write, with class 1 served from -16 after the quantum
       step.
     - wrong result
     - Every flag after the quantum is formed from the quantum that the next
       update adds (the weight in the first register), as set out in the
       Yvetot-TDF architecture, section Scheduler. One decision per cycle
       and the stages are kept, and the sign sums read a copy of the
       deficit registers to keep the deficit loop within the clock
       (scheduler worst slack +17.2 ps in ``make synth``). No rule changed.
     - ``test_sched.py::test_u4_weight_write_negative_deficit``, assertions
       ``a_charge_positive`` and ``a_grown_flag`` (now also in the cycles
       after a weight write)
   * - U5
     - A tile's last-beat report waits behind a storm of timeouts while
       its own wait reaches ``TIMEOUT``. The timeout is taken on the
       dispatched tile, and the late report then lost its compare-and-set
       and counted in ``CAS_LOST``.
     - wrong count
     - The timeout was already accepted on a dispatched tile, and the wait
       starts at the handshake of the last beat, so the bound held. A
       last-beat report for a timed-out tile of its generation now changes
       nothing and counts nothing.
     - assertion ``a_sent_after_timeout_quiet``,
       ``test_timeouts.py::test_timeout_before_last_beat_report``
   * - U6
     - A timeout of tag Z is taken in one cycle and a check of Z in the
       next. The check's RAM read returns the record from before the
       timeout's write, so it accepts the result of a timed-out tile.
     - none, the RTL handles it
     - The compare stage takes the record of the previous cycle's write
       when the tags match, so back-to-back requests for one tag see each
       other's writes.
     - assertion ``a_cas_reads_last_write``, run in every top-level test,
       and ``test_timeouts.py::test_timeout_result_sweep``, where the check
       of a tile is served in the cycle after its timeout
   * - W1
     - The result of tile A on accelerator 2 was taken to ``tlast``. The B
       of its last burst returns in cycle ``c``, and the writer's tile end
       now reaches the tracker in ``c + 1``. ``acc_error`` of accelerator 2
       makes its flush start in ``c + 1``. If the flush reported A as a
       tile of the accelerator before the tile end reached the tag state
       port, A would end missing with every byte written, against the rule
       that a result whose ``tlast`` was taken before the flush start is
       not affected.
     - wrong result
     - None needed from the documents. A job slot is freed when the tile's
       result has been received, so a tile past its ``tlast`` should not be
       among the tiles the flush ends, and any meeting that is left is
       decided by the compare-and-set on state and generation.
     - ``test_faults.py::test_flush_at_tile_end`` (new), with ``acc_error``
       from 8 cycles before to 7 cycles after the last B taken at the
       write master. Every tile ended written and counted once. With the
       error from 1 cycle before to 3 cycles after the cycle of the last B,
       ``CAS_LOST`` moved by one. We read this as a flush report for the
       tile that found it already ended, which the freeing of job slots at
       the result does not explain. The ports do not show which request
       lost. The interface specification now allows one count in
       ``CAS_LOST`` for a flush whose cause is within four cycles of the
       last B and none further away, and the test checks that bound.
   * - W2
     - A stale result header is taken in cycle ``h``, and ``STALE_RESULT``
       is read over APB in an access that ends in ``h`` or a few cycles
       later. The count moves only after the check at the tag state port
       and the writer's two registers, so a read ending after ``h`` can
       still return the old count. The interface specification lets a read
       that meets an increment return either count, but it gives no cycle
       by which an event at a port is counted, so neither software nor a
       testbench can tell a late increment from a lost one without waiting.
     - unverified
     - No change to the design. The interface specification, section
       Registers, now gives the cycles after its event at the ports by
       which each counter has moved: 24 for most counters and 40 for the
       result checks, which wait for the tag state and can take longer
       under load.
     - ``test_faults.py::test_counter_reads_around_event``, which
       reads ``STALE_RESULT`` back to back across eight stale headers,
       each at another phase of the reads. In every case a read spanned the
       header cycle, and the first read with the new count ended 15 to 17
       cycles after the header. No read went back to the old count and
       each header counted once. ``test_rules.py::test_counter_timing``
       reads eleven counters with the setup of the access in the first
       cycle that the bound allows, and each read returned the new count.
   * - W3
     - Software takes the interrupt of frame 5's record and reads
       ``WRITTEN`` and ``MISSING`` at once. The last tile of frame 5 ended
       in cycle ``c``, and its count now moves in ``c + 2``.
     - none
     - None. The record follows the tile end through the sequencer, an AW,
       five W beats and the record's B, and the interrupt follows the
       record's B by one more cycle, so the counters have moved long
       before software can read them.
     - ``test_faults.py::test_records_at_full_ring`` (new) reads
       ``WRITTEN`` as soon as ``irq`` rises, and it already counted every
       tile of the recorded frames. Every top-level test compares all
       counters with the model at its end.
   * - W4
     - Frame 7 of a stream has one tile left, whose last B returns in
       ``c``, and frame 8 of the same stream completes in ``c + 1``, the
       cycle in which frame 7's done now reaches the sequencer. A sequencer
       that took frame 8 as ready in that cycle would write its record
       before frame 7's.
     - none
     - None. A record is written only for the stream's oldest frame without
       a record, once that frame's writes in flight are zero, so the added
       cycle delays frame 7's record and frame 8's waits behind it.
     - ``test_faults.py::test_frame_done_meets_later_close`` (new), nine
       pairs of one-tile frames whose last B responses come one cycle apart
       in either order (older frame's last B 1 cycle before the newer
       frame's in five pairs, 1 cycle after in two). All 18 records came in
       frame order. ``test_corners.py::test_frame_wrap_four_in_flight`` and
       the record order check of the invariant checker in every top-level
       test.
   * - W5
     - The B of record ``i`` of a stream returns in ``c``, and record ready
       reaches the sequencer in ``c + 1``, while record ``i + 1`` waits for
       the last free slot of the ring. A room test that left out records
       issued without record ready would see one more free slot until
       ``c + 1`` and could send record ``i + 2`` into a slot that software
       has not read. If ``RING_WRITE`` and the interrupt bit moved in
       different cycles, software that clears the bit and then reads
       ``RING_WRITE`` could miss record ``i``.
     - data corruption, hang
     - None from the documents. ``RING_WRITE`` advances and the bit is set
       together when the record's B has returned, and both come one cycle
       later now. The documents do not say whether the ring's room counts
       records that are issued but have no B yet, so only the tests below
       show it.
     - ``test_faults.py::test_records_at_full_ring`` (new), where the
       memory answers 150 cycles late and records 0 and 1 of a two-slot
       ring are both issued before either B. Record 2 waited until
       ``RING_READ`` moved and then went into slot 0.
       ``test_corners.py::test_r4_full_ring``, and in every top-level test
       the ring software's check that ``RING_WRITE`` never passes a record
       before its B.
   * - W6
     - Accelerator 4 holds 16 tiles and returns one job credit with the
       last beat of a result. The tile is held until its tag ends, which is
       now one cycle later after its last B. A fabric that released the
       held tile at the result's ``tlast`` would give a 17th tile a turn.
     - none
     - None. A turn needs a free job slot as well as a job credit (R3), and
       the added cycle only holds the slot longer.
     - ``test_corners.py::test_r3_early_credit_return``, and the credit
       check against ``ACC_JOBS`` and ``ACC_CELLS`` in every top-level
       test.
   * - SC1
     - The scheduler forms ``deadline - now`` and the late flag from its own
       register, loaded with the time base plus one. If the time base ever
       held or jumped, that register would be one step off ``now`` and
       every slack and late flag of the next decision would be off by one.
     - none, the RTL handles it
     - The time base counts up by one from reset and software cannot write
       it, so the register equals ``now`` in every cycle. Both facts are
       held by assertions.
     - assertions ``a_time_copy`` (scheduler checker) and the register
       checker's time base step, run in every scheduler and top-level test
   * - RG1
     - A ``LEVEL_GRID`` write is followed at once by a ``STREAM_CTRL`` write
       that sets ``ENABLE``. With writes applied one cycle after their
       access, tile counts formed from the applied level registers would
       settle one cycle after the ``ENABLE`` check, which would pass a
       stream over the 1,024-tile limit.
     - wrong result
     - The tile counts take the grid from the access cycle, as before the
       write stage was added, so they settle before the next access can
       check ``ENABLE``.
     - ``test_top.py::test_rg1_grid_then_enable``, where the
       ``LEVEL_GRID`` write is the access just before ``ENABLE``, once
       taking the stream over the limit (refused) and once back under it
       (accepted, 996 tiles). On a copy whose tile count took the grid
       from the applied ``LEVEL_GRID`` register in the cycle of the write,
       so that the count held the old grid, the test failed at its first
       ``ENABLE``, which was accepted without ``PSLVERR``.
       ``test_top.py::test_r14_tile_limit`` checks the limit itself
   * - RW1
     - A result that the tracker refuses is still sending beats when the
       flush of its accelerator starts. The writer counted it once in
       ``STALE_RESULT`` at its decision and once more in ``FLUSH_RESULT``
       at the flush start.
     - wrong count
     - A refused result counts in ``STALE_RESULT`` alone, as the interface
       specification now states. A result whose checks are still open at
       the flush start is counted in ``FLUSH_RESULT`` at its decision,
       unless it is refused. The new test failed on a copy of the writer
       with the old count, with ``FLUSH_RESULT`` counted 1 against 0.
     - ``test_writer.py::test_flush_of_stale_result``
   * - RW2
     - A port one slot short of its buffer or queue limit takes no beat
       while a read or a pop frees a slot, because the room check of its
       take is now a register that counts that slot one cycle later. The
       port's ``res_tready`` stays low for that cycle.
     - none, the specification allows it
     - No rule changed. Bursts, tile ends, frame done and records keep
       their cycles for the beats that are taken.
     - ``test_writer.py::test_surfaces_random_geometry`` (with result, AW,
       W and B backpressure), ``test_writer.py::test_short_rows_latency_bound``
   * - FS3
     - An open was decided and written in the cycle of its request. The
       request frame fanned out to two subtractors per stream, and the open
       mask then enabled the stream and context registers (``ctx_expected``,
       20 levels, -144.5 ps at 600 MHz).
     - timing
     - Each stream compares the request frame for equality with its next
       frame, plus one and minus one in the high bits, with a comparator
       tree for the sign, and the window start enters through the held
       count. The open is written one cycle after the request from
       registers. The open deadline is added in 4-bit parts that are picked
       after the register, and each context compares its own frame for a
       frame check. The window answer keeps its cycle.
     - ``make synth`` (worst frame sequencer path +10.5 ps, the request
       frame into ``started``, short of the 80 ps margin that we aim for),
       ``test_seq.py``
   * - FS4
     - With the open written a cycle late, a request of the same stream in
       that cycle is checked against the old next frame and window start,
       so an open frame is answered as old or opened twice. A frame check
       in that cycle finds the context free, and the status shows a context
       free for a cycle after its answer.
     - none, the RTL handles it
     - A request of the stream whose open is pending is checked against
       that open, with the window start from the registers when the stream
       already held frames, because a release may move it. A pending
       context counts as open for the window answer, its deadline and the
       frame check, and the status shows the pending open. Only free
       contexts are opened, and a tile outcome needs a write in flight, so
       no outcome meets a pending open.
     - ``test_seq.py::test_window_back_to_back`` (requests in back-to-back
       cycles, each answer checked against the model, run once against a
       copy of the RTL without the pending next frame, where it failed),
       ``test_seq.py::test_records_under_outcome_stream`` (a frame check in
       the cycle after the open), ``test_seq.py::test_reopen_during_sweep``,
       checker assertions that an open finds its contexts free and not
       pending and that an admitted frame is held by its context in the
       cycle after the answer
   * - FS5
     - A result check is counted into its context's writes in flight one
       cycle after the check, because its frame comes late from the writer's
       descriptor RAM. A check accepted in the cycle in which its frame
       closes, with no other result of the frame in flight, leaves the
       context closing with no write in flight for one cycle, and the record
       could be started before the result's outcome.
     - data corruption
     - The accepted check is registered one-hot by context, and a context
       with a check counted in the current cycle is not quiet, so no record
       is picked for it.
     - checker assertions that a quiet context stays quiet until its record
       starts and that a counted check is on a held context that is not
       quiet, ``test_seq.py::test_check_in_close_cycle`` (by the last tile
       and by the deadline)
   * - FS6
     - The record builder picked its stream and read the closing context's
       fields through 128-way selects in the cycle after the pick (the
       context pick, -116.8 ps in ``make synth``). Reading the fields over
       more cycles is safe only if they cannot change between the quiet
       test and the start: a tile outcome in the cycle of the pick, a
       deadline close during the read, or an open of the context.
     - timing
     - The pick takes the lowest ready stream by a tree, then a stream step
       reads the four contexts of the stream through 32-way selects and a
       slot step takes one of them, each into a register. A quiet context
       is closing, so neither the sweep nor an open touches it, and a tile
       outcome's count keeps it from quiet as in FS2.
     - checker assertions on the stream step's fields and on quiet
       contexts, ``test_seq.py`` (every test),
       ``test_top.py::test_s1_window_restart``
   * - FS7
     - With the record pick and the check count fixed, the full test of a
       tile outcome was the sequencer's worst path in ``make synth``
       (``d2_full`` through the 128-way select of the written and expected
       counts, -8.9 ps). Reading the counts one cycle earlier misses a tile
       of the same context that is counted at the end of that cycle.
     - timing
     - The counts are read with the outcome's context into registers, with
       a flag for a tile of the same context counted in that cycle, and the
       full test adds that tile and the one counted in its own cycle.
     - ``test_seq.py`` (``test_records_under_outcome_stream`` has an
       outcome in every cycle and frames that close on their last tile),
       ``test_top.py::test_random_traffic``
   * - QM3
     - The cell request reached the class rooms through a mux by the late
       class and a ripple compare before the used count (``used``, 29
       levels, -94.2 ps).
     - timing
     - The request is compared with the rooms of all four classes and the
       class picks the outcome. The tracker drives the class and the cell
       count from registers of their own. The shared room behind is one
       five-term sum. A ready list count flips the bits of its increment or
       decrement, because synthesis turned the pick between the count and
       the count plus one into an add behind the late append.
     - ``make synth`` (no admission path is the queue manager's worst any
       more, which is -88.8 ps from the scheduler's commit into the ready
       list head file), ``test_cbqm.py``
   * - T10
     - Synthesis joined the two halves of the late time subtract into one
       32-bit carry chain behind the sequencer's deadline answer
       (``o_late_time``, 34 levels, -52.3 ps). With that fixed, the tag rule
       came next, with two carry chains around the shared room test
       (``used``, -77.5 ps in one run).
     - timing
     - Both upper results and the lower half with its borrow are
       registered, and the borrow picks the upper half on the way to the
       grant. The shared tags in use are compared with the shared total in
       one three-input sum, and a take only flips bits of the class count.
     - ``make synth`` (no admission path is the tracker's worst any more,
       which moved between runs from -15.8 ps in the timer to -172.6 ps in
       the tag state), ``test_top.py::test_deadlines``
   * - IP1
     - The tile origin, tile number times tile width, was multiplied after
       the level select in one check step (``origin_y``, 19 levels, -18.3
       ps).
     - timing
     - The origin is registered as two partial products in the third check
       step and summed in the fourth with the subtract from the frame edge.
       The port keeps its four check steps.
     - ``make synth`` (worst ingress port path +368.5 ps),
       ``test_corners.py::test_edge_tiles_odd_offsets``
   * - QM4
     - The stream read from the descriptor RAM steered the head file, the
       tail and the next-tag write in the cycle of the read (``head``, -40.0
       ps in ``make synth``). Synthesized alone, the queue manager's worst
       path ran from the enqueue arbiter to the write of every head cell
       macro (-1,245.9 ps), and the class sizes and the whole release
       reached the class rooms through chained carry chains.
     - timing
     - The descriptor is registered in a fetch stage and the list takes the
       entry in the append stage, two cycles after the enqueue. The head
       cell RAM is written from the fetch stage. The accounting reads a
       register copy of the class sizes, adds the release and the request
       in one carry-save step and sums the shared room behind in
       carry-save steps.
     - ``make pnr-synth-qm`` (worst slack from -1,245.9 ps to -40.0 ps, now
       from the abort arbiter into the reclaim job FIFO and from the cell
       request into the used count, both from input ports), ``test_cbqm.py``
   * - QM5
     - A dequeue of a stream in the fetch cycle of an enqueue of the same
       stream, dispatch or drop. A list decision taken from the fetch stage
       would see the entry that the dequeue takes. When that is the last
       one, the append links the tail of an empty list and keeps the new
       entry out of the head file.
     - data corruption
     - The fetch stage only registers. Every decision of the append is made
       in the append stage from the list as it stands there, so the
       dequeue of the fetch cycle is already in the count.
     - ``test_cbqm.py::test_append_stage_hazards`` (fetch-cycle dispatches
       and drops on lists of one to four entries; run once against a copy
       of the RTL that takes the link decision in the fetch stage, where
       the checker stopped it), checker assertions that an append links
       the old tail exactly when its list holds entries
   * - QM6
     - An append meets the dequeue of the last entry of its list in the
       append cycle, dispatch or drop. The entry must become the head in
       the next cycle with a count of one, and the link that the append
       writes for the dequeued tag must never be followed.
     - data corruption
     - The dequeue applies before the append, which then finds an empty
       head file and goes straight in. A tag's link is read only when an
       entry was appended behind it, and that append rewrites the link.
     - ``test_cbqm.py::test_append_stage_hazards`` (last-entry cases),
       checker assertion that an append to a list emptied in its cycle is
       the head in the next cycle, the ready list proof
   * - QM7
     - An append to a stream whose refill of the old tail is in flight,
       with a dispatch or drop of the stream in the append cycle. Taken
       into the head file, the new entry would pass the old tail.
     - data corruption
     - An append enters the head file only when its list holds no entry
       outside it, counting a refill that lands in that cycle. Otherwise it
       is only linked behind the old tail, and the next refill reads that
       link at the earliest in the cycle after the landing.
     - ``test_cbqm.py::test_append_stage_hazards`` (appends behind a refill
       in flight, with and without a commit in the append cycle), checker
       assertion that an append never enters the head file ahead of a
       refill in flight, ``test_top.py::test_r2_enqueue_meets_dequeue``
   * - T11
     - Synthesized alone, the tracker failed on the class sizes into the
       tag rule (``shared_step_last``, -112.7 ps), the compare of
       back-to-back tags in front of the record pick of the tag state port
       (``last_write_record``, -86.0 ps), the port ready into the port time
       add (-68.2 ps) and the rotating round robin of the tag state port
       (-26.5 ps). In ``make synth`` the timer's request ran from its start
       match (-33.0 ps).
     - timing
     - The tag rule reads a register copy of the class sizes. The tags of
       back-to-back requests are compared in the read stage. A port ready
       only picks the bits of the port time that flip. The round robin is
       two priority picks. The start, stop and release that reach the
       picked slot in the cycle of its request are found with the pick and
       registered. The requester queues and round robin of the tag state
       port moved to a module of their own.
     - ``make pnr-synth-tracker`` (worst slack from -112.7 ps to -55.1 ps,
       now the port ready into the port time and the tag state read into
       the record written), equivalence of the round robin and of the
       timer to their earlier RTL at the proof sizes, ``state.sby``
   * - T12
     - A start of a new wait, a header of the waited generation or a
       release of the slot (a flush, or a slot freed and taken again) in
       the cycle in which the picked slot's request is raised. The touch
       registered with the pick must be the touch of that cycle, or a
       request is raised for a wait that has ended.
     - wrong result
     - The registered touch is formed from the matches before their
       registers and from the wait flag and generation that the slot
       holds in the request cycle, so it equals the touch of that cycle.
     - checker assertions that the registered touch equals the touch of
       its cycle and that no request is raised for a touched slot,
       ``test_timeouts.py``, ``test_faults.py::test_random_timeouts``
   * - WR1
     - A port's queue head was loaded by its pop, and the pop was the
       issue stage's grant, which ORed the requests, kill lookups and token
       flags of all eight heads. Every head thus depended in the same cycle
       on the other ports' queues (the head register of one port from the
       pick, -15.6 ps in the full design).
     - timing
     - A port's pop is formed from its own head, the shared grant conditions
       and its bit of the one-hot pick. The head is read at the read pointer
       and only its token flag and its packet's kill flag are registers. The
       admission's header pick and the issue stage's requests start from
       registers too.
     - ``make pnr-synth-writer``, ``test_writer.py``
   * - WR2
     - The admission's header pick is registered. A port presents a header,
       is picked, and in the cycle of the pick its flush starts or the
       accelerator's reset withdraws the header. A take made from the pick
       alone would admit the header during the flush, or a header that is
       no longer there.
     - data corruption
     - A picked port is only taken while it still requests in that cycle,
       that is, idle, with ``res_tvalid`` and out of a flush. The flush
       discard takes the header instead. Assertions
       ``header_take_requested`` and ``header_take_one``.
     - ``test_writer.py::test_flush_at_header_pick`` (the flush only, no
       test withdraws a header by reset in the cycle of its pick)
   * - WR3
     - The kill flag of the packet at a queue head is a register. A flush
       or abandon kills a packet in the cycle in which its first burst is
       pushed into the empty queue, or in which a pop and a push in one
       cycle bring its burst to the head, or in which the token of the
       packet before it leaves and clears its own flag. A flag read from the
       old head would issue a killed burst.
     - data corruption
     - The register takes the flag of the next cycle's head under the next
       cycle's flags, with the set winning over the clear. Assertions
       ``head_killed_held``, ``kill_at_new_head``, ``last_entry_replaced``
       and ``empty_push_at_head`` in the port queue's checker.
     - ``test_writer.py::test_flush_sweep_queued_bursts`` (the sweep does
       not show which of the three meetings it reached)
   * - V1
     - Stream 2 holds frames 5 and 6 (window start 5, next frame 7), and
       ``RING_READ`` has passed frame 5's record. A tile of frame 7 is
       checked in cycle 10 and its open is written at the end of cycle 11.
       The sweep releases frame 5's context at the end of cycle 10 or 11,
       which moves the window start to 6. The open also writes the window
       start, and the documents do not say how the two writes combine. If
       the open writes the start it read in cycle 10, the start is 5 again
       from cycle 12 while frame 5's context is free. A tile of frame 9 in
       cycle 20 is then dropped as ``DROP_FRAME_AHEAD`` (9 - 5 = 4) inside
       a window of 6 to 9, and ``STREAM_STATUS`` shows frame 5 as held.
     - wrong result (not decided by the documents)
     - No fault in the fabric. The open writes the window start only when the
       stream held nothing at the request, where no release can meet it, and on
       the held path only a release moves the start. The architecture, section
       Window check, now says so, and the sequencer's checker asserts that a
       restart and a release of one stream never fall in one cycle.
     - ``test_seq.py::test_release_meets_open`` (release one cycle before, in,
       one and two cycles after the request; window start 6, frame 9 admitted,
       frame 10 ahead), checker assertion on restart and release
   * - V2
     - Stream 0 holds frame 5 only. A class 2 tile of frame 7 asks for
       admission in cycle 10 while class 2 is at its limit. The window check
       decides in cycle 10 to open frames 6 and 7, and the open is written
       at the end of cycle 11 from registers, with no input from the grant.
       The cell rule refuses the tile in cycle 11 (``DROP_CLASS_LIMIT``),
       yet frames 6 and 7 open with the deadline 10 + ``BUDGET``. The
       interface specification, section Frames, opens frames together with
       an admitted tile, so the model opens frame 6 with its next tile, say
       in cycle 500. A result of frame 6 taken between the two deadline
       closes is ``LATE_RESULT`` in the fabric and accepted by the model.
     - wrong result
     - No fault in the fabric. The tracker asks the window only for a tile that
       holds its cells and its tag, so a tile refused by the cell or tag rule
       opens nothing, and the model already worked so. The interface
       specification, section Frames, now says that only an admitted tile opens
       frames and counts as the first tile after an enable.
     - ``test_corners.py::test_refused_tile_opens_no_frame`` (class limit and
       tag limit refusals ahead of the next frame and as the first tiles after
       an enable, ``STREAM_STATUS`` and records checked)
   * - V3
     - The sweep reads context 9 in cycle 100, finds it open with its
       deadline plus ``GRACE`` passed, and acts in cycle 103. The last
       tile's full test is in cycle 100, so the context is closing from 101
       (complete, close time 100), its count lands at the end of 101, it is
       quiet in 102, picked in 103 and read by the stream step in 104. The
       act only checks that the context was not opened again, and the field
       table does not list the sweep as a reader of the state. If the act
       closes the context again in 103, the record gives the reason deadline
       and close time 103 for a frame whose every tile was written, and the
       fields changed after the context was found quiet. With the full test
       in cycle 103 itself, both closes write the same fields at one edge,
       and no priority is given.
     - wrong result (not decided by the documents)
     - No fault in the fabric. The act closes a context only if its state flop
       is open in the act cycle, and a tile close in that cycle wins. The
       architecture, section Frame checks, tile outcomes and bitmaps, gives
       this rule, and the interface specification, section Frames, says that a
       frame closes once and that either reason can be recorded when the last
       tile is written in the deadline close's 160 cycles. The sequencer's
       checker asserts that a closed context keeps its reason and close time.
     - ``test_seq.py::test_last_tile_at_sweep`` (tile close from the sweep's
       read to one cycle after its act, reason and close time checked), checker
       assertion that a closed context keeps its reason and close time
   * - V4
     - Context 6 was released long ago and holds its old frame's deadline.
       An open of context 6 is decided in cycle 40 and written at the end
       of cycle 41, and the sweep reads context 6 in cycle 41. The sweep
       treats a context as opened in its write cycle, but the deadline it
       reads is the register, which holds the old deadline until the end of
       41. If the sweep takes the context as open with that deadline, its
       act in cycle 44 finds no open after its read and closes the new
       frame before its deadline plus ``GRACE``. Its later tiles are dropped
       as ``DROP_FRAME_CLOSED`` and its record reports every tile missing.
     - wrong result (not decided by the documents)
     - No fault in the fabric. An open written in the sweep's read cycle counts
       as an open since the read (``s0_open``), as do opens in the two cycles
       after, so the act is dropped. An open written in the act cycle meets a
       free context, which is never closed. The architecture, sections Window
       check and Frame checks, tile outcomes and bitmaps, now gives these
       cycles.
     - ``test_seq.py::test_open_in_sweep_read_cycle`` (open written from one
       cycle before to three after the sweep's read), and
       ``test_seq.py::test_reopen_during_sweep``
   * - V5
     - Stream 4 holds tiles A, B and C, with A and B in the head file. A is
       dispatched in cycle 50, the refill request in cycle 51 reads B's link,
       and C lands at the end of cycle 53. In cycle 52 the stream still has
       room in its head file and an entry beyond it, which is the stated
       rule for a refill request, and B is still the last cached entry. A
       second request in 52 reads B's link again, C lands twice and is
       dispatched twice. The architecture implies one refill in flight per
       stream (the next refill reads the old tail's link after the landing)
       but never states it.
     - data corruption (not decided by the documents)
     - No fault in the fabric. The stream's ``busy`` flag keeps it from asking
       for a refill from its request until the end of the landing cycle. The
       architecture, section Queue manager, now states one refill in flight per
       stream, and the queue manager's checker asserts it from the refill
       pipeline's own stages.
     - ``test_cbqm.py::test_refill_in_flight`` (one dequeue, and a second one
       to four cycles after it), checker assertion of one refill in flight per
       stream
   * - V6
     - A refill of stream 7 requested in cycle 60 reads the landing entry's
       descriptor in cycle 61, and an enqueue of stream 12 taken in cycle 61
       reads its own descriptor in its cycle 0, also 61. Both read the queue
       manager's descriptor copy, and the RAM wrappers have one read port.
       The documents do not say whether the copy has a second port or a
       second copy, or which read waits. If the enqueue's address wins, the
       refill lands stream 12's tile in stream 7's head file.
     - data corruption (not decided by the documents)
     - No fault in the fabric. The refills read a head cell RAM and a
       descriptor copy of their own, separate from the enqueue's descriptor
       copy, so neither read waits. The architecture, section Queue manager,
       now says so.
     - ``test_cbqm.py::test_enqueue_meets_refill_read`` (200 or more enqueues
       taken in a refill's read cycle of another stream, heads checked against
       the model every cycle)
   * - V7
     - Stream 3 is enabled with levels 0 and 1 of 16 x 9 and 8 x 5 tiles
       (184). A write of 32 x 18 to level 0's ``LEVEL_GRID`` gets
       ``PSLVERR`` and must be ignored. The grid reaches the tile counts
       from the access cycle, not from the checked write of the apply
       stage, and the documents do not say that the lock check gates it. If
       it does not, the expected count becomes 616 and level 1's
       ``LEVEL_BASE`` becomes 576, so every later frame waits for tiles that
       cannot come and level 1 tiles set the wrong bitmap bits.
     - data corruption (not decided by the documents)
     - No fault in the fabric. The grid reaches the tile counts only from a
       write that passed the mapping and lock checks (``write_enable``), with
       its bytes merged by ``pstrb``. The architecture, section Registers, now
       says so.
     - ``test_corners.py::test_locked_grid_write`` (whole and byte writes, then
       ``LEVEL_GRID``, ``LEVEL_BASE``, ``STREAM_STATUS`` and the next record)
   * - V8
     - A write that sets ``CTRL.DRAIN`` has ``pready`` in cycle 3 and is
       applied at the end of cycle 3, so ``DRAIN`` takes effect in cycle 4
       with no cycle to spare. In cycle 3 the issue stage, with ``DRAIN``
       still clear, grants a burst whose AW is presented from cycle 4. A
       ``STATUS`` read with its setup in cycle 4 registers its read word at
       that edge. If the write master idle reaches the registers through a
       register formed in cycle 3, the read shows ``AXI_IDLE`` with an AW
       presented, and a fabric reset then cuts the burst. The documents do
       not give the cycle of the idle on the status interface.
     - data corruption (not decided by the documents)
     - No fault in the fabric. ``AXI_IDLE`` is formed from the AW register, the
       write job queue, the W buffer and the outstanding count, and registered
       at the setup edge of the read, so an AW granted in the ``pready`` cycle
       of the ``DRAIN`` write clears it from the next cycle, the earliest setup
       of a read. The architecture, section Registers, now gives these cycles.
       The interface specification, section Concurrent requests, already held
       the rule at the ports.
     - ``test_corners.py::test_drain_then_status`` (``AXI_IDLE`` checked
       against AW, outstanding bursts and owed W beats in the read's setup
       cycle, and no AW started under ``DRAIN``)
   * - V9
     - Tile T of frame 9 of stream 0 times out and ends missing, and its
       result header is taken in cycle 200 while frame 9 is still open. The
       writer checks the tag with the tracker and the frame with the
       sequencer in one step, and the sequencer counts a write in flight
       for frame 9. The tracker refuses the tag, and the result is
       discarded as ``STALE_RESULT`` with no burst. The documents name no
       outcome that releases that write in flight, so frame 9 is never
       quiet after its deadline close and the stream's records stop.
     - hang (not decided by the documents)
     - No fault in the fabric. A stale result whose frame check was accepted
       sends a tile outcome that releases its write in flight and sets no bit
       (``send_done`` with ``written`` clear). The architecture, section Result
       writer, now says so, and that the frame check does not wait for the tag
       check.
     - ``test_corners.py::test_stale_result_open_frame`` (timed-out tile's
       result taken while its frame is open, then its deadline record)
   * - QM8
     - A whole release reached the used count through a decode and two
       carry chains in its own cycle (``used``, -88.2 ps in
       ``make pnr-synth-qm``). Held one cycle, it must still reach an
       admission in the next cycle, and a room built from the used count
       alone would refuse that admission.
     - timing, then wrong answer
     - The release is registered into the decrement. The reserve and limit
       rooms are registers whose next value adds the release from the port,
       so an admission in the next cycle sees it. A first version
       subtracted the release there and was caught by the bench.
     - ``make pnr-synth-qm`` (worst path of the unit from -88.2 ps to
       +41.6 ps with the other changes of this round), ``make synth`` (queue
       manager from -93.8 ps to -9.6 ps, now the tracker's release into the
       registered class rooms), ``test_cbqm.py::test_release_then_request`` (strict for one to
       seven cycles after the release; failed on the first version at one
       cycle), ``test_cbqm.py::test_reservation_edges``,
       ``test_cbqm.py::test_back_to_back_reservations``
   * - QM9
     - The abort arbiter steered the write of every reclaim job entry
       (``jobs``, -31.7 ps). With the abort job written one cycle late, the
       walk could read the entry before it is written, and a drop in that
       cycle could pass the abort job.
     - data corruption
     - The abort job takes its place and its count in its own cycle and is
       written there in the next one. The walk is held while its read
       pointer names that place. The drop of the write cycle goes into the
       next place.
     - checker assertions that the job count equals the pushes less the
       walks, that jobs leave in push order, and that the walk is held only
       in the cycle after an abort,
       ``test_cbqm.py::test_abort_job_stage`` (a drop in the write cycle and
       the walk at the abort job's place; run once against a copy of the RTL
       without the hold of the walk, where the order assertion stopped it)
   * - QM10
     - The hand-over proof checker required ``queued`` one cycle after the
       enqueue, but the fetch and append stages show it three cycles after.
       ``test_cbqm.py::test_line_rate_integrity`` failed on it at 70 ns on
       the RTL of the first round.
     - checker fault
     - The checker waits three cycles after an enqueue before it requires
       ``queued``. It keeps its wait of two cycles after a drop or an abort
       before it requires the walk, which also covers the abort job stage of
       QM9.
     - ``test_cbqm.py::test_line_rate_integrity``
   * - T13
     - The port ready was the carry-in of an add that synthesis built from
       the flip bits of the port time (``port_time``, -55.0 ps in
       ``make pnr-synth-tracker``, 33 levels).
     - timing
     - The flip bits are a register beside the port time, and the ready
       picks between the two next values of both.
     - ``make pnr-synth-tracker`` (worst path of the unit from -55.0 ps to
       +3.9 ps with the other changes of this round), checker assertions that the flip bits are those of an
       increment and that a ready advances the port time by one,
       ``test_timeouts.py``
   * - T14
     - In ``make synth`` the upper half of the late time was subtracted from
       the sequencer's deadline answer in its cycle (``o_late_high``,
       -68.5 ps).
     - timing
     - Only the lower half and its borrow are formed from the answer. The
       upper half, with and without the borrow, is formed from the
       registered deadline in the grant cycle.
     - ``make synth`` (tracker from -68.5 ps to -46.5 ps, now the tag state
       read into the record written), ``test_top.py::test_deadlines``
   * - T15
     - In ``make synth`` the tag state read ran through the compare to the
       write enable of all 1,024 written flags (``written``, -72.3 ps). Set
       one cycle later, a flag would be missed by a read of the same tag in
       the cycle after the write, and a tag just written would read as free
       with generation zero.
     - wrong result
     - The flag is set from the held write, and the read stage ORs in the
       held write when its tag matches. A read in the write's own cycle
       already takes the written record through the back-to-back pick.
     - checker assertion that every read sees the flags of all earlier
       writes. No test reaches the case, because the first write of a tag
       is its grant and no request for the tag follows in the next cycle in
       any bench traffic. A copy of the RTL without the forward passed
       ``test_top.py::test_random_traffic``.
   * - P1
     - Frame 0 of stream 3 closes at its deadline with 30 heads queued whose
       model no enabled accelerator runs. Drops wait for the reclaim walkers,
       and software moves ``RING_READ`` past the record at once, so the
       context returns with 18 heads left. They read a free context as open
       and are never dropped, and the stream's later tiles wait behind them
       for ever. Where an accelerator runs them they are sent thousands of
       cycles after the close, refused as ``LATE_RESULT``, and every later
       frame of the stream is recorded with no tile written. A context
       reopened for frame f + 4 would take them as its own.
     - hang, wrong result
     - A head carries its frame's sequence number (R1), and the scheduler
       takes it as closed when its context is not open or the number lies
       outside the stream's window (Q3). A returned frame is before the
       window, so its heads are dropped whatever the context holds later.
     - ``test_corners.py::test_closed_frame_heads``, ``_one_cell``,
       ``_large``, ``_one_job``, ``_one_job_four`` and ``_one_job_six``,
       and the tests of Q3
   * - P2
     - Tile A of accelerator 0 is being sent and B waits in its dispatch
       queue when ``ACC_CTRL.FLUSH`` is written. The egress engine discarded
       jobs only while ``acc_reset`` was high, so B's header beat was
       presented after the flush start. Under flush storms a commit reached
       the bus in the first cycle of a flush, because the scheduler checked
       the flush one cycle before its commit, and tiles reached the
       accelerator after the fabric had ended them and reloaded its credits.
     - invariant broken (credits), wrong result
     - A flush cause is registered into a notice, and the flush starts in the
       next cycle, two cycles after its cause. The scheduler's turn conditions
       read the notice, so no commit falls in a flush. From the notice on the
       engine loads no header beat and discards every job whose header was
       not presented, freeing its cells.
     - ``test_faults.py::test_flush_queued_tiles``, ``test_flush_storm``,
       ``test_flush_storm_mixed``, ``a_commit_not_flushing``, engine checker
       assertion that no header beat is first presented in a flush
   * - P3
     - An APB requester that is not reset with the fabric holds ``psel`` and
       ``penable`` across ``rst_n``. The register block started an access
       only from a setup phase seen with ``penable`` low, so the access never
       completed.
     - hang
     - In the first cycle after reset ``psel`` alone starts an access. The
       register checker takes the same view. The specification states the
       rule in Clock and reset.
     - ``test_rules.py::test_apb_read_across_reset``,
       ``test_apb_setup_in_reset``, ``test_apb_write_across_reset``,
       ``test_apb_across_one_cycle_reset``
   * - P4
     - Each result header is presented right after its tile's header beat.
       The later report of the last beat found the tile already ended by its
       result and counted ``CAS_LOST``.
     - wrong count
     - A last-beat report or a discard that finds its tile taken on by a
       result, a timeout or a flush, or its tag at another generation,
       changes nothing and counts nothing. Only a dispatched tile can be
       discarded.
     - ``test_rules.py::test_result_header_before_last_beat``
   * - P5
     - Accelerator 0 leaves its flush with ``ACC_JOBS`` 4 and ``ACC_CELLS``
       100, then ``ACC_CELLS`` is written 5000. The dispatcher took its
       limits from the registers in every cycle, so the job clamp followed a
       live ``ACC_JOBS`` and the credit checks compared with live values.
     - invariant checks wrong, wrong clamp
     - The limits load with the counters at the end of a flush and hold
       until the next one. The checker and the credit proof compare with the
       loaded values, and the proof takes the registers as free inputs.
     - ``test_faults.py::test_live_cells_raise``, ``test_live_jobs_lower``,
       ``test_live_cells_lower``, ``make formal`` (credit proof), checker
       assertion that the limits change only in a flush
   * - P6
     - ``rst_n`` is low for a single edge in mid traffic. The scheduler's
       local time loaded ``now`` in reset while ``now`` cleared in the same
       edge, and the register checker compared with values sampled before
       the reset.
     - wrong result for one cycle, false assertions
     - The local time counts from its own reset value and equals ``now`` in
       every cycle. The register and sequencer checkers skip comparisons that
       reach back into a reset cycle.
     - ``test_rules.py::test_one_cycle_reset``,
       ``test_one_cycle_reset_repeated``, ``a_time_copy``
   * - P7
     - Stream 11 writes frame F, frees its context, then a tile of frame F +
       0x8000 restarts the window. The record order checker restarted its
       order only at a stream disable and read 0x8000 frames ahead as older.
     - false assertion
     - Once the watched stream has held no context, the next record may lie
       1 to 0x8000 frames past the last one. Otherwise it must be newer.
     - ``test_rules.py::test_window_restart_every_stream``, ``make formal``
       (order proof and its planted control)
   * - P8
     - A discard report waits in its engine while the flush ends the tile,
       the tag is admitted again and dispatched to the same accelerator. The
       report carried no generation, so it would end the new tile.
     - wrong result
     - The discard report carries the generation, and the tag state ends the
       tile only at that generation.
     - engine and tracker checker assertions that a report holds its tag and
       generation. No test reaches the reuse, because the flush ends a
       discarded tile's tag in the same interval. The flush tests of P2 pass
       with the generation check.
   * - P9
     - The queue manager's class size copy and rooms loaded the class
       configuration in reset, while the register block clears it in the
       same edge, so after a single reset cycle they held the old sizes for
       up to two cycles.
     - wrong result for two cycles
     - They reset to the class registers' reset values, one package
       constant shared with the register block.
     - ``test_rules.py::test_one_cycle_reset``. No admission falls in those
       two cycles in any test.
   * - P10
     - A grant for a context in flight while the context returns would be
       lost from a count of tiles pending per context.
     - hang
     - No such count remains (Q3).
     - none needed
   * - P11
     - The ingress port keeps the context of each admitted tile until its
       last cell, for the abort of a malformed tile. More than four tiles in
       the port's pipeline would overwrite one.
     - wrong count
     - No abort carries a context any more (Q3), so the FIFO is gone.
     - none needed
   * - P12
     - Unit synthesis read the layout SDC, whose false path from ``rst_n``
       the layout flow takes back before the clock tree, and never took it
       back, so no unit figure timed ``rst_n``.
     - timing not checked
     - The unit synthesis script takes the exception back after reading the
       SDC and writes the worst path from ``rst_n``.
     - ``make pnr-synth-UNIT`` (``reset_path.rpt``)
   * - Q1
     - A result header is taken on a port while its check waits, and
       ``acc_reset`` cuts the packet. When the stale decision comes, the port
       goes on to discard the cut packet and takes the next packet's header
       beat as part of it, then a row beat as a header. That tile is never
       checked and keeps its job slot, and a row whose bits matched a live
       tag would be written as that tile's result.
     - wrong result, lost tile
     - A packet that ``acc_reset`` has ended goes idle at its decision, a
       port in discard takes no beat while ``acc_reset`` is high, and no
       header is taken during it.
     - ``test_faults.py::test_reset_cuts_waiting_result``,
       ``test_writer.py::test_reset_cut_then_header``, writer checker
       assertions that the next beat after a cut is a header and that no
       header is taken during ``acc_reset``
   * - Q2
     - A result header is taken before its accelerator's flush starts, and
       its check waits in the writer's check stage while the tracker serves
       the flush reports, which end the tile missing first. The result is
       counted in ``STALE_RESULT``. A flush turn chosen a cycle ahead, or
       held through a commit, was served without looking at a check queued
       meanwhile.
     - wrong count
     - A register of the accelerators with a check in flight (the tracker's
       check queue and the check the writer offers) holds their flush
       reports back, both at the turn choice and on a held turn. After each
       flush report a waiting check goes first.
     - ``test_faults.py::test_flush_storm_in_results`` and ``_second``,
       tracker assertions that every check in flight goes before its
       accelerator's flush reports and that no two reports pass a waiting
       check
   * - Q3
     - A context is held until every queued head of its frame is dropped
       (P1), so it returns hundreds of cycles after ``RING_READ`` passed its
       record, with no bound, and tiles of frame f + 4 are dropped as
       ``DROP_FRAME_AHEAD``.
     - broken bound
     - Heads carry their frame (P1), the per-context counts and the hold
       are gone, and the specification's rule of Completion records and
       Concurrent requests is as it stood.
     - ``test_corners.py::test_context_return_with_queued_heads`` and
       ``test_context_reopened_with_queued_heads``,
       ``test_sched.py::test_returned_frame_heads``,
       ``test_seq.py::test_return_with_tiles_queued``, top checker assertion
       that the scheduler sees a head closed exactly when its context is not
       open for the head's own frame
   * - Q4
     - After a single reset cycle at power-up the scheduler's local time
       started from the time base's value before the reset when an unreset
       flag powered up high, and every head's slack stayed off by it.
     - wrong result
     - The local time loads the time base's reset value from a port, tied
       to zero at the top. A reading of every unit found no other register
       whose value after one reset cycle depends on its value before it.
     - ``test_rules.py::test_power_up_one_low_cycle_state3``, ``_state7``,
       ``_state13``, ``_state17``, ``_state29``, ``_state31``, ``_state47`` and
       ``_state83`` (eight power-up states, of which 3, 17, 29 and 83 failed
       before the fix), ``test_sched.py::test_single_reset_cycle``,
       scheduler checker assertion on the local time after reset
   * - Q5
     - A credit return in the flush notice cycle, between a cause and the
       flush start, was registered but neither added nor counted in
       ``FLUSH_CREDIT``.
     - wrong count
     - A return in the notice cycle falls at the flush start and is counted
       in ``FLUSH_CREDIT``.
     - ``test_rules.py::test_credit_return_around_flush_start``, credit
       proof that every return is counted exactly once
   * - Q6
     - The egress engine had two job places and the tile being sent held
       one, so an accelerator with one decided tile behind it took no turn.
     - specification not met
     - Three job places, and the queue room counts the decided tiles whose
       header beat has not been presented. The next header beat follows the
       last beat of the tile before with no idle cycle.
     - ``test_corners.py::test_dispatch_queue_two_decided`` and
       ``test_dispatch_queue_three_accelerators``, engine assertions on the
       decided jobs, the queue room and the flush discard, and the three
       deadline tests
   * - Q7
     - A flush that starts and ends within the ten cycles of a decision left
       the turn conditions open again at the check, so the decision
       committed after the flush and its tile was sent, although the flush
       started after its turn.
     - specification not met
     - A flag per accelerator records a flush or its notice since the turn,
       and the check reads it.
     - ``test_faults.py::test_flush_storm_in_results_second`` (the header
       check and the assertion), scheduler checker assertion that no
       dispatch has a flush cycle in the ten cycles before it
   * - R1
     - Frame F of stream 3 closes at its deadline with 35 heads queued whose
       model no accelerator runs, and its context returns while 23 are
       left. Software enables the stream again and its first tile opens
       frame F anew. The old heads read as open, since their frame number
       lies in the window again, and are sent once an accelerator loads
       their model, with their rows written into the new frame's surface.
       Three window restarts that come back to F, and a held result of the
       old F taken after the enable, do the same.
     - wrong result
     - Every opened frame gets a 32-bit sequence number that never repeats,
       with the frame's low two bits. Heads, the result writer's
       descriptors and the result frame check carry it in place of the
       frame number, and the scheduler tests it against the window start's
       number.
     - ``test_corners.py::test_heads_of_frame_enabled_again``,
       ``test_heads_of_frame_after_restarts`` and
       ``test_result_of_frame_enabled_again``,
       ``test_sched.py::test_old_frame_instance_dropped``,
       ``test_seq.py::test_old_result_after_enable``,
       ``test_old_result_after_restart`` and ``test_sequence_numbers``,
       ``test_writer.py::test_old_frame_sequence_refused``, top checker
       assertion that a head is open exactly while its context holds the
       open that its grant found, scheduler and sequencer checker assertions
       on the numbers
   * - R2
     - Tiles A, B and C of accelerator 0 are discarded by a flush while B
       and C, of 200 cells each, are still to be read. Their job places were
       held until their cells were read out and counted in the dispatch
       queue, so the next tile was decided about 800 cycles after the flush
       end although the queue was empty.
     - specification not met
     - Five job places per egress engine, and the queue counts only the
       decided tiles that no flush or reset has discarded. A turn also needs
       a free place, which the specification now states. One flush
       discards at most three tiles, so two places are free at its end.
     - ``test_corners.py::test_flushed_dispatch_queue`` and
       ``test_flushed_dispatch_queue_twice``, engine assertions that a push
       finds a free place and that the queue holds at most two tiles and no
       discarded one, dispatcher assertion on the queue room
