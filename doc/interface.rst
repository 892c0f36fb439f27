Yvetot-TDF interface specification
==================================

Yvetot-TDF takes camera tiles on four ingress ports, keeps them in a 1 MiB
cell buffer, sends each one to one of eight accelerators, and writes the
results into per-stream surfaces through one AXI4 write master. Frames
complete in order per stream, and each completed frame leaves a completion
record in memory and an interrupt.

This document says what is seen at the ports and registers. Everything in it
can be checked from outside the block. Sizes are those of the ``ytd_pkg``
package.

Clock and reset
---------------

Every port is synchronous to ``clk``. ``rst_n`` is a synchronous active-low
reset. While ``rst_n`` is low every valid and ready output of the block is
low, ``acc_reset_req`` is high, ``irq`` is low and ``pready`` is low.
``rst_n`` may be low for a single cycle. An APB access in progress when
``rst_n`` rises is carried out as one whose setup phase is the first cycle
after reset.

A time base ``now`` counts clock cycles from zero after reset and wraps at
2\ :sup:`32`. Every comparison of two times is made on their signed 32-bit
difference, so it holds across the wrap for intervals under 2\ :sup:`31`
cycles.

Ports
-----

Ports of one kind are packed arrays indexed by port or accelerator number.

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``, ``rst_n``
     - in
     - 1
     - clock, synchronous active-low reset
   * - ``in_tvalid``, ``in_tready``, ``in_tlast``
     - in, out, in
     - 4 x 1
     - ingress AXI4-Stream handshake and packet end
   * - ``in_tdata``
     - in
     - 4 x 128
     - ingress header beat, then payload
   * - ``in_tkeep``
     - in
     - 4 x 16
     - ignored, the header gives the payload length
   * - ``acc_tvalid``, ``acc_tready``, ``acc_tlast``
     - out, in, out
     - 8 x 1
     - tile stream to each accelerator
   * - ``acc_tdata``, ``acc_tkeep``
     - out
     - 8 x 128, 8 x 16
     - accelerator header beat, then payload
   * - ``credit_valid``
     - in
     - 8 x 1
     - a credit return, always taken
   * - ``credit_jobs``, ``credit_cells``
     - in
     - 8 x 5, 8 x 15
     - job and cell credits returned
   * - ``res_tvalid``, ``res_tready``, ``res_tlast``
     - in, out, in
     - 8 x 1
     - result stream from each accelerator
   * - ``res_tdata``
     - in
     - 8 x 128
     - result header beat, then result rows
   * - ``res_tkeep``
     - in
     - 8 x 16
     - ignored, the geometry gives the row length
   * - ``res_tuser``
     - in
     - 8 x 1
     - on the last beat, the accelerator reports an error
   * - ``acc_error``
     - in
     - 8 x 1
     - the accelerator has failed
   * - ``acc_reset``
     - in
     - 8 x 1
     - the accelerator is held in reset
   * - ``acc_reset_req``
     - out
     - 8 x 1
     - the fabric asks for a reset of the accelerator
   * - ``m_axi_aw*``, ``m_axi_w*``, ``m_axi_b*``
     - 
     - 
     - AXI4 write master, 40-bit address, 256-bit data, 4-bit ID
   * - ``psel`` ... ``pslverr``
     - 
     - 
     - APB4 slave, 16-bit address, 32-bit data
   * - ``irq``
     - out
     - 1
     - high while any enabled interrupt status bit is set

The write master has no read channels. ``m_axi_awid`` is always zero,
``m_axi_awburst`` is INCR, ``m_axi_awsize`` is 5 (32 bytes), and
``m_axi_awlock``, ``m_axi_awprot`` and ``m_axi_awqos`` are zero.
``m_axi_awcache`` is 0011 (normal, non-cacheable, bufferable).

Ingress tile ports
------------------

A tile is one AXI4-Stream packet: a header beat, then the payload in 128-bit
beats, ``tlast`` on the last payload beat. The payload is ``ceil(length/16)``
beats and its content is opaque to the fabric. Bytes past the length in the
last beat are don't-care.

.. list-table:: Ingress header beat
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 15:0
     - frame
     - frame number, wrapping
   * - 20:16
     - stream
     - 0 to 31
   * - 22:21
     - level
     - pyramid level
   * - 27:23
     - tile_x
     - column in the level's grid
   * - 32:28
     - tile_y
     - row in the level's grid
   * - 36:33
     - model
     - model to run
   * - 38:37
     - class
     - traffic class
   * - 39
     - spare
     - ignored
   * - 55:40
     - length
     - payload bytes
   * - 63:56
     - halo_left
     - pixels
   * - 71:64
     - halo_right
     - pixels
   * - 79:72
     - halo_top
     - pixels
   * - 87:80
     - halo_bottom
     - pixels
   * - 127:88
     - reserved
     - ignored

Header checks
~~~~~~~~~~~~~

The port checks the header against the stream's registers. The first failing
check, in this order, drops the tile and counts it.

.. list-table::
   :header-rows: 1

   * - Check
     - Counter
   * - the stream is enabled
     - ``DROP_DISABLED``
   * - level is at most the stream's ``LAST_LEVEL``
     - ``DROP_LEVEL``
   * - tile_x is below the level's ``TILES_X`` and tile_y below ``TILES_Y``
     - ``DROP_TILE``
   * - every halo is at most ``MAX_HALO``, and the halo on an outer edge of
       the grid is zero (left in column 0, right in the last column, top in
       row 0, bottom in the last row)
     - ``DROP_HALO``
   * - length is nonzero and at most ``MAX_PAYLOAD``
     - ``DROP_LENGTH``

A tile that passes asks for admission. Admission takes a tag, a reservation
of ``ceil(length/64)`` cells in the tile's class, and a frame context, all
together or none. The tile is dropped and counted when its class cannot take
the cells or the tag, or when its frame is outside the stream's window (see
Frames). A port waits only while no tag is free.

A dropped tile's payload is taken at full rate and discarded up to ``tlast``.
An admitted tile's payload is taken as the cell buffer accepts it.

Admission takes one request per cycle, round robin over the ports. Two ports
that admit tiles of one stream in nearby cycles may reach its ready list in
either order.

Malformed payload
~~~~~~~~~~~~~~~~~

``tlast`` on a beat before beat ``ceil(length/16)`` of the payload, or its
absence on that beat, makes the tile malformed. In the late case the beats
after it are discarded up to and including ``tlast``. A malformed tile is
counted in ``DROP_MALFORMED``. Its written cells are freed, the reservation
of the cells it never wrote is released at once, its tag ends, and the tile
is missing from its frame. A header beat with ``tlast`` asks for no
admission. It is counted in ``DROP_MALFORMED`` when the header passes its
checks, and under the failing check otherwise.

Cell buffer and classes
-----------------------

The buffer holds 16,384 cells of 64 bytes. A tile holds ``ceil(length/64)``
cells from admission until each cell is read out to its accelerator or freed
by a drop.

Each class has a reservation and a limit, in cells. Let ``used[c]`` be the
cells class ``c`` holds and ``shared`` be 16,384 minus the sum of all
reservations. The part of a class above its reservation,
``max(0, used[c] - reserve[c])``, is taken from the shared part. A tile of
``n`` cells in class ``c`` is admitted when

- ``used[c] + n`` is at most ``reserve[c]``, or
- ``used[c] + n`` is at most ``limit[c]`` (otherwise ``DROP_CLASS_LIMIT``),
  and the shared cells used by all classes, with this tile, stay within
  ``shared`` (otherwise ``DROP_NO_ROOM``).

Tags are shared out the same way. Each class has a tag reservation and a tag
limit, and the 1,024 tags take the place of the 16,384 cells in the rule
above. A tile that fails the tag rule is dropped with the same counter as for
cells, so one class whose tiles cannot be served cannot take every tag and
stop the ports for the others.

A tile that fails more than one admission rule is counted once, by the first
failing rule in this order: the cell rule, the tag rule, the frame window.

Software keeps the sum of the reservations at or below 16,384 cells and 1,024
tags, and each limit at or above its reservation.

Accelerator ports
-----------------

Dispatch
~~~~~~~~

The fabric sends a tile as one packet: the accelerator header beat, then the
payload exactly as it came in, ``ceil(length/16)`` beats. ``tkeep`` is all
ones except on the last payload beat, where it marks the ``length mod 16``
valid bytes when that is nonzero. ``tlast`` is on the last payload beat.
Once ``acc_tvalid`` is high it stays high with the same data until the
handshake, except while ``acc_reset`` is high.

.. list-table:: Accelerator header beat
   :header-rows: 1

   * - Bits
     - Field
     - Meaning
   * - 87:0
     - 
     - as the ingress header, with bit 39 zero
   * - 97:88
     - tag
     - tag of the tile
   * - 103:98
     - generation
     - generation of the tag
   * - 115:104
     - core_width
     - pixels of the tile's core, clipped at the frame's right edge
   * - 127:116
     - core_height
     - pixels of the tile's core, clipped at the frame's bottom edge

The core of tile (tx, ty) has its origin at (tx * ``TILE_WIDTH``, ty *
``TILE_HEIGHT``) of its level. Its width is ``TILE_WIDTH``, or
``FRAME_WIDTH - tx * TILE_WIDTH`` in the last column, and likewise its
height.

Credits
~~~~~~~

Each accelerator has a job credit counter and a cell credit counter. A
dispatch takes one job credit and ``ceil(length/64)`` cell credits at the
decision. A tile is only dispatched to an accelerator that holds both. A
credit return adds ``credit_jobs`` and ``credit_cells``. A counter never
exceeds the accelerator's advertised value (``ACC_JOBS``, ``ACC_CELLS``): a
return that would take it above is clamped there and counted once in
``CREDIT_ERROR``. The counters and their clamp keep the ``ACC_JOBS`` and
``ACC_CELLS`` loaded at the end of the last flush until the next flush.
Eligibility uses ``ACC_CELLS`` as written, so after a live raise a head above
the loaded value waits for the next flush.

A tile is only considered for an accelerator whose ``ACC_AFFINITY`` has the
tile's model bit set and whose advertised cell credits cover the tile.

Results
~~~~~~~

A result is one packet on the accelerator's result port: a header beat with
the tile's tag and generation in bits 15:0 (tag in 9:0, generation in 15:10,
other bits ignored), then the result rows. The result tile is
``halo_left + core_width + halo_right`` pixels wide and ``halo_top +
core_height + halo_bottom`` rows high, at the stream's ``BYTES_PER_PIXEL``.
Each row starts on a new beat, byte 0 of the row in bits 7:0, and takes
``ceil(width * BYTES_PER_PIXEL / 16)`` beats. ``tlast`` is on the last beat
of the last row, and ``tuser`` there reports an error.

The fabric may hold ``res_tready`` low at any beat.

A result is accepted when its tag is dispatched to that accelerator with that
generation and has no result yet, and its frame is open. Otherwise it is
discarded to ``tlast`` and counted:

.. list-table::
   :header-rows: 1

   * - Case
     - Outcome
     - Counter
   * - tag not dispatched, wrong generation, another accelerator's tile, or
       a second result for the tile
     - discarded, the tag is unchanged
     - ``STALE_RESULT``
   * - the tile's frame is closing or closed
     - discarded, the tile ends missing
     - ``LATE_RESULT``
   * - ``tlast`` early or late
     - the tile ends missing, bytes already written stay
     - ``RESULT_LENGTH``
   * - ``tuser`` on the last beat
     - the tile ends missing, its bytes are written
     - ``RESULT_ERROR``

A result that fits more than one case is counted in the first one listed.

Flush and accelerator reset
~~~~~~~~~~~~~~~~~~~~~~~~~~~

An accelerator is flushed after the fabric's reset, when ``acc_error`` rises,
when ``acc_reset`` rises outside a flush, and on a write of 1 to
``ACC_CTRL.FLUSH``. A flush raises ``acc_reset_req`` until ``acc_reset`` is
seen high. The flush ends in the first cycle in which ``acc_reset`` has been
high and is low again, ``acc_error`` is low, and ``ACC_CTRL.ENABLE`` is set.
Its credit counters then load ``ACC_JOBS`` and ``ACC_CELLS``. During a flush
the accelerator gets no tile, its credit counters read zero, its credit
returns are ignored and counted in ``FLUSH_CREDIT``, and its result beats are
discarded and counted in ``FLUSH_RESULT`` once per packet. Every flush other
than those that follow the fabric's reset is counted in ``FLUSH``.
``ACC_STATUS`` keeps its flushing bit one cycle past the end of the flush, the
cycle in which the counters load, so a read never shows a finished flush with
zero credits.

While ``acc_reset`` is high the fabric drops ``acc_tvalid`` and discards the
rest of the tile in progress. That tile, the tiles queued for the accelerator
and every tile the accelerator holds are missing, and their tags end, except
a tile whose result's ``tlast`` was taken before the flush start, which ends
by its own B responses.

A result packet in progress when ``acc_reset`` rises ends there without
``tlast``, and the port takes its next beat after the reset as a header. The
cut packet is counted once in ``FLUSH_RESULT`` and its tile ends missing,
also when the flush that the reset causes starts after the packet has ended.
The discarded tail of a timed-out result is counted only as Timeouts says.
A packet that starts after ``acc_reset`` has fallen, while the flush is still
on, is discarded whole up to its ``tlast`` and counted once.

A result packet is counted at most once in ``STALE_RESULT``,
``LATE_RESULT`` and ``FLUSH_RESULT`` together. A packet refused at its header
as stale or late is counted there alone, even when a flush or a reset of its
accelerator cuts it later.

Scheduling
----------

The tiles of a stream wait in its ready list, and only the head of each list
is considered. The scheduler makes at most one decision per cycle. A decision
dispatches one head to one accelerator or drops one head. A tile's deadline
is the deadline of its frame. A decision always comes before the tile's
header beat is presented, and each accelerator holds at most two decided
tiles whose header beat has not been presented yet.

Accelerator turns
~~~~~~~~~~~~~~~~~

Accelerators take turns in round-robin order. An accelerator can take a turn
in a cycle in which

- ``ACC_CTRL.ENABLE`` is set and it is not in a flush,
- its job credit counter is at least 1,
- it holds fewer than 16 tiles. A tile is held from its dispatch until its
  tag ends, written or missing,
- its dispatch queue has room. The queue holds the decided tiles whose
  header beat has not been presented and that no flush or reset has
  discarded, two at most,
- it has a free job place. Each accelerator has five. A tile holds one from
  its decision until the second cycle after its last beat is taken or, when
  a flush or reset discards it, until its cells are read out. Places are
  given back in decision order,
- it has no decision of its own in the pipeline.

In each cycle the turn goes to the first accelerator that can take one,
counting from the accelerator after the one given the last turn (from
accelerator 0 after reset). A cycle in which no accelerator can take a turn
gives none.

A head is eligible for the accelerator when the accelerator's
``ACC_AFFINITY`` has the head's model bit set, its ``ACC_CELLS`` covers the
head's cells, and the head is not to be dropped (Dropped heads). The current
cell credit counter plays no part in the choice. When the chosen head needs
more cells than the counter holds, the accelerator takes nothing in that
turn, so a large tile is not passed over for ever by smaller ones. A turn
with no eligible head also passes without a dispatch.

Selection
~~~~~~~~~

The class is chosen first, by deficit-weighted round robin among the classes
that have an eligible head, and within that class the head with the least
slack is taken. On accelerator ``a`` the slack of a head is

``deadline - now - ESTIMATE[model][a]``

where ``deadline - now`` is taken modulo 2^32 as a signed 32-bit value. The
estimate is then subtracted and the result saturates at -2^31, so the slack
always lies in the signed 32-bit range. Ties go to the lower stream number.
The head with the next least slack of the class, by the same order, is the
runner-up.

Each class has a signed deficit in cells, zero after reset. Its quantum ``q``
is its ``CLASS_WEIGHT`` and its ceiling is ``q + 128`` cells. A decision
works on two sets of classes:

- the eligible classes, which have a head eligible for the accelerator,
- the backlogged classes, which are the eligible classes and every class
  with a tile queued. A stream has a tile queued while its ready list is not
  empty. It counts for the class of its head, and while it shows no valid
  head, for the class of its last valid head (class 0 after reset).

A decision then goes through these steps:

#. When no eligible class has a positive deficit, the decision adds the
   quanta. Every backlogged class gets ``d = min(d + q, q + 128)``. This
   includes a decision that finds no eligible class at all.
#. The class served is the first eligible class, in round-robin order after
   the class of the last dispatch, whose deficit is now positive. After
   reset the class of the last dispatch is class 3, so class 0 comes first.
   When there is none, the decision dispatches nothing.
#. The tile taken is the winner of the served class when it passes its
   checks (Decision timing), and otherwise the runner-up when that one
   passes them. A candidate fails them when an earlier commit took it or it
   has become a head to be dropped. When neither passes, or the tile needs
   more cells than the credit counter holds, or the accelerator can no
   longer take a turn, or a drop goes out in the same cycle, the decision
   dispatches nothing. The served class is then not charged, the
   round-robin position does not move, and the additions of step 1 stand.
#. A dispatch subtracts the tile's cells from the served class's deficit,
   as step 1 left it or, without an addition, as lowered to its ceiling. The
   served class becomes the class of the last dispatch.

Every other class, and every class in a cycle without a decision, changes as
follows:

- A class that is not backlogged has a positive deficit cleared to zero and
  keeps a negative one. A negative deficit recovers only through the quantum
  additions, once the class has tiles queued again.
- A backlogged class that gets no quantum and no charge keeps its deficit,
  lowered to its ceiling if it is above it. A deficit is above its ceiling only after
  ``CLASS_WEIGHT`` was lowered.

A class that has an eligible head at every quantum addition never holds more
than its quantum, so a class that was held back by affinity or cell counts
gets at most 128 cells ahead of its share when it can run again. That is 1.6
percentage points of an 8,192-cell window, inside the 3-point sharing
target, where the quantum plus the largest tile (1,024 cells) would allow
12.5 points.

Software sets the quanta in the ratio of the class shares. A quantum well
below the usual tile size is legal, but it costs decisions, because each
decision adds the quanta only once.

For the deadline target a tile is on time when its header beat is first
presented no later than its deadline minus the ``ESTIMATE`` of its model on
the accelerator that takes it.

Decision timing
~~~~~~~~~~~~~~~

A decision is pipelined over ten cycles, and every input is read in a fixed
cycle of it. Numbered from the cycle ``t`` in which the accelerator is given
its turn, the decision reads these inputs of the scheduler:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Inputs read
   * - ``t``
     - the turn conditions of every accelerator (``ENABLE``, a flush in
       progress or starting in the next cycle, job credits, free job slot,
       dispatch queue room)
   * - ``t + 1``
     - the view: every head with ``now``, the frame closes, ``LATE_DROP``,
       and the accelerator's ``ACC_AFFINITY``, ``ACC_CELLS`` and
       ``ESTIMATE``. A head taken by the commit of this cycle is not in the
       view. The eligible classes, the winners and the runners-up come from
       the view alone.
   * - ``t + 7``
     - ``CLASS_WEIGHT``, for the quanta and ceilings of the decision
   * - ``t + 8``
     - the queued streams and their head classes, for the backlogged
       classes, and the accelerator's cell credit counter. Each candidate
       is checked against the heads of this cycle (its stream must still
       hold its tag), the commit of this cycle, and the drop state of the
       heads of ``t + 7``
   * - ``t + 9``
     - the deficits after every update up to ``t + 8``, the accelerator's
       turn conditions (other than its own decision), the commit of this
       cycle, the drop state of the heads of ``t + 8``, and whether a drop
       goes out (a drop on the commit bus in ``t + 10``)
   * - ``t + 10``
     - the commit of the decision is on the commit bus, and the accelerator
       can take its next turn

A candidate passes its checks when its head is still there and is not to be
dropped. The deficits are updated at the end of every cycle, so a decision
ending in cycle ``t + 9`` sees every change made by the decisions that ended
before it. In the update at the end of cycle ``c`` the backlogged classes are
those with a tile queued in cycle ``c - 1``, together with the eligible
classes of the decision ending in ``c``, if there is one, and the quanta and
ceilings are those of the ``CLASS_WEIGHT`` of cycle ``c - 2``.

The cell credit counter is read one cycle before the rest of the check
because the accelerator has no other decision in flight, so only a credit
return or a flush can change it in that cycle. A return only adds, and a
flush that starts by ``t + 10`` fails the turn conditions of ``t + 9``, so a
tile never exceeds the credits it is dispatched against and no commit for an
accelerator is on the commit bus in a cycle of its flush.

The commit bus carries one commit per cycle, the dispatch or drop decided in
the cycle before. Its fields are the stream, tag, head cell, cells and class
of the head, the accelerator of the turn (of no meaning for a drop), the
drop flag and the late flag. The late flag of a dispatch is the head's late
state in cycle ``t + 7``, and that of a drop the head's late state two
cycles before the drop is on the bus. Every decision that adds quanta or
dispatches is thus known from the turn conditions and the heads, and the
commit bus shows only its outcome.

A drop takes no turn and reads the heads in two fixed cycles. A drop on the
commit bus in cycle ``c`` is chosen from the heads of cycle ``c - 3`` and
checked against those of cycle ``c - 2``, and the head must qualify for the
drop in both. A head that qualifies in one cycle only, such as a late head
while ``LATE_DROP`` is set for a single cycle, is not dropped.

Late tiles
~~~~~~~~~~

A tile's late time is its deadline minus the smallest ``ESTIMATE`` of its
model over the accelerators whose ``ENABLE`` is set, taken when the tile is
admitted, or the deadline itself while no accelerator is enabled. A head is
late once ``now`` is past its late time.

- With ``LATE_DROP`` clear, a late head is dispatched like any other and
  counted in ``LATE_DISPATCH``.
- With ``LATE_DROP`` set, a late head is dropped and counted in
  ``LATE_DROP``, also when its frame has closed.

Dropped heads
~~~~~~~~~~~~~

A late head of a stream with ``LATE_DROP`` set, and a head whose frame is
closing or closed, are dropped instead of dispatched. The state is that of
the head's own frame, however late the head is reached. A frame whose
context has returned stays closed, also while the context holds a later
frame. A drop needs no accelerator turn and no eligible accelerator. Drops
go ahead of dispatches, in any order among themselves. They can wait while the cells of earlier drops
are freed, but a head that must be dropped is not dispatched, apart from the
16 cycles allowed in Concurrent requests. A dropped
tile's cells are freed, its tag ends missing and it is counted in
``MISSING``. No credit, job slot or deficit is charged for it.

Timeouts
~~~~~~~~

When ``TIMEOUT`` is nonzero, the timer of a dispatched tile runs only while
the tile waits on its accelerator:

- from the handshake of its last beat until its result header beat is
  presented,
- while its result is in progress and ``res_tvalid`` is low.

Each wait starts the timer from zero. Cycles in which the fabric holds
``res_tready`` low never count, and they pause a wait without restarting it.
While no result is in progress on a port, the fabric holds ``res_tready``
high, so the wait for a header counts every cycle in which the port is free.
An accelerator may present a result header before the handshake of the
tile's last beat. No wait for the header then starts, and the report of the
last beat changes nothing and counts in no counter.

A tile times out when one wait reaches ``TIMEOUT`` cycles, and the fabric
acts on it within 160 cycles after that. Cycles in which the scheduler
commits a dispatch or a drop are not counted, because commits never wait for
the tag state. The bound holds however many tiles time out together. A wait
that ends sooner never times the tile out.

The worst case is every job slot of every accelerator timing out in the same
cycle while every other request for the tag state is pending:

- The wait is seen 2 cycles after the port. Each job slot is looked at once
  in 16 cycles and its timeout is raised 7 cycles later, so at most 24
  cycles pass before it is raised.
- An accelerator raises its timeouts one at a time, lowest job slot first.
  A slot cannot time out twice while another slot of its accelerator waits
  to be raised, so at most 15 of its own go first.
- Timeouts go ahead of every other request except commits, round robin
  over the accelerators, so each accelerator has one taken in every 8
  cycles. Requests are chosen one cycle ahead, and one request of another
  kind can already be chosen when the first timeout is raised, which adds
  2 cycles.
- The tag state is written 2 cycles after the request is taken.

That gives at most 24 + 2 + 16 x 8 - 1 + 2 = 155 cycles. The tiles that a
flush ends missing are ended after the pending timeouts and after the
checks of that accelerator queued before the flush, so they can end up to
132 cycles later under the same load.

In real time every commit in that interval adds one cycle. The scheduler can
commit in every cycle, but each commit takes a tile from a ready list, so the
number of commits is limited by the tiles that can be queued:

- At most 1,024 tiles are queued when the wait reaches ``TIMEOUT``, one per
  tag.
- A tile is admitted only while fewer than 4 grants are in flight or wait
  to be written to the tag state, and a grant is written only in a cycle
  without a commit.
  At most 160 cycles without a commit fall in the interval, so at most 164
  more tiles are admitted.

The fabric therefore acts on a timeout within 160 + 1,024 + 164 = 1,348
cycles after the wait reaches ``TIMEOUT``. Software and testbenches that
need a bound in real time use this figure.

The wait starts at the handshake of the last beat, not when the tracker
records the tile as sent. A tile can therefore time out while the report of
its last beat still waits for the tag state. The timeout is taken for a tile
that is dispatched or sent, and the later report changes nothing and counts
in no counter.

A timed-out tile ends missing and is counted in ``TIMEOUT`` and ``MISSING``.
Its tag and job slot stay held until its result arrives or its accelerator
is flushed, and only then does the tag's generation advance and the tag go
back to the pool. The late result is discarded to ``tlast`` and counted in
``STALE_RESULT``. The job credit is not given back by the fabric, because
the accelerator still holds the job and returns the credit itself. A timeout
does not flush the accelerator.

Note that a tag freed at the timeout could be reused, and its generation
wrap, while the accelerator still holds the old job. The old result would
then match the new tile. The link model found this case, so the tag is held
instead.

A result in progress that times out is handled like a flush of that tile
alone. The rest of its beats are discarded up to ``tlast`` and counted in
no discard counter, unless a flush starts before its ``tlast``, which counts
it once in ``FLUSH_RESULT``. No further burst of it is issued, and its tag ends
missing once the B of its last issued burst has returned. Bytes already
written stay.

Protocol models
~~~~~~~~~~~~~~~

Two small protocol models (``make model``) check the accelerator link and the
scheduler pipeline for credit bounds, exactly one outcome per tile, stream
order and deadlock. They settled these rules, which the accelerator and the
fabric must both follow.

- Results and credit returns that the accelerator has not presented when its
  reset is asserted are lost with that reset. A credit return held back over
  the reset and presented after the flush ends would add credits for a job
  the accelerator no longer holds, and the clamp at the advertised value
  would not catch it once a new job was dispatched.
- A timed-out tag is held until its result or a flush, as Timeouts states.
- A commit dispatches its winner, or the runner-up of its class when an
  earlier commit took the winner, only when that stream's head still holds
  the same tag. A head taken by a commit is not seen by a decision that starts in
  the same cycle, and an enqueue loads an empty head directly only when no
  refill of that head is pending.

The link model has one accelerator, two tags, two job and three cell credits
and four generations. It leaves out the cell buffer, the frame and the bursts
of a result, which it takes as one step. The scheduler model has two
accelerators, two streams with two entries each, three stages and a refill of
two cycles, with every head eligible everywhere and one class. Both run in
under a minute.

Surfaces
--------

Each stream and level has four surface buffers. Frame ``f`` writes buffer
``f mod 4``. The byte of result pixel (x, y) of the core, counted from the
core's origin (X, Y) in the level, goes to

``SURFACE + (f mod 4) * BUFFER_PITCH + (Y + y) * STRIDE + (X + x) * BYTES_PER_PIXEL``

plus the byte's place in the pixel. Halo rows and columns are not written.
Every byte of the core of a written tile is written exactly once, and no
other byte is written.

Write master rules
~~~~~~~~~~~~~~~~~~

- A burst covers part of one row of one tile, or one completion record.
- Its address is the 32-byte aligned address of its first byte, and
  ``awlen`` is at most 15.
- No burst crosses a 4 KB boundary.
- ``wstrb`` marks exactly the bytes written.
- W beats follow the order of the AW they belong to.
- At most 64 bursts are outstanding (AW sent, B not yet returned).
- Responses come back in order on the single ID. A response other than OKAY
  makes the tile missing and is counted in ``WRITE_ERROR``.

A tile is written when the B of its last burst returns and none of its
bursts, nor the result, had an error.

While ``CTRL.DRAIN`` is set the master starts no new burst. A burst whose AW
was sent completes its W beats. ``STATUS.AXI_IDLE`` is set when no burst is
outstanding and no W beat is owed.

Frames
------

A frame context holds one frame of one stream. A stream has four contexts,
and frame ``f`` uses context ``f mod 4`` and surface buffer ``f mod 4``.

The window of a stream starts at its oldest held frame and is four frames
long. A tile of frame ``f`` is admitted to the window as follows, with every
frame difference taken as a signed 16-bit value.

- If the stream holds a context, ``d = f - oldest``. With ``d < 0`` the tile
  is dropped (``DROP_FRAME_OLD``), and with ``d > 3`` it is dropped
  (``DROP_FRAME_AHEAD``). If ``f`` is open it is admitted. If ``f`` is
  closing or closed the tile is dropped (``DROP_FRAME_CLOSED``). If ``f`` is
  newer than the newest held frame, every frame up to ``f`` is opened and the
  tile admitted.
- If the stream holds no context, let ``next`` be the frame after the last
  one opened. With ``f - next < 0`` the tile is dropped (``DROP_FRAME_OLD``).
  With ``f - next`` from 0 to 3 every frame from ``next`` to ``f`` is opened.
  With ``f - next > 3`` only ``f`` is opened, and ``FRAMES_SKIPPED`` counts
  the restart. The frames skipped get no record.
- The first tile after a stream is enabled opens its own frame only.

Only an admitted tile opens frames. A tile dropped by a header check or by
the cell or tag rule of its class (``DROP_CLASS_LIMIT``, ``DROP_NO_ROOM``)
opens no frame and does not count as the first tile after an enable, so the
frames open with the next admitted tile and get the deadline of its
admission.

An opened frame gets the deadline ``now + BUDGET`` and the stream's expected
tile count, the sum of ``TILES_X * TILES_Y`` over its levels. Tile (tx, ty)
of level ``l`` has index ``LEVEL_BASE[l] + ty * TILES_X + tx``, where
``LEVEL_BASE`` is the tile count of the lower levels.

A frame closes when every expected tile is written, or when ``now`` passes its
deadline plus the stream's ``GRACE``. The deadline close is made within 160
cycles after that time and never before it. A frame closes once, and its
record gives the reason and ``now`` of that close. When the last expected tile
is written in those 160 cycles, either reason can be recorded. A closing frame
takes no more tiles and no more results. Its record is written once no result
of the frame is in flight, every earlier frame of the stream has its record,
and the stream's ring has room.

Completion records
~~~~~~~~~~~~~~~~~~

A record takes a 256-byte slot of the stream's ring and is written as one
5-beat burst with every strobe set. A B response other than OKAY for a record
is counted in ``WRITE_ERROR``, and the ring advances as for any other record.

.. list-table:: Record, beat 0
   :header-rows: 1

   * - Bits
     - Field
   * - 15:0
     - frame
   * - 20:16
     - stream
   * - 23:22
     - surface buffer (frame mod 4)
   * - 24
     - close reason: 0 complete, 1 deadline
   * - 42:32
     - tiles written
   * - 58:48
     - tiles missing
   * - 74:64
     - tiles expected
   * - 127:96
     - ``now`` at close
   * - 255:128
     - zero

Beats 1 to 4 hold the missing bitmap: bit ``i`` of the 1,024 bits (beat 1
bit 0 is tile 0) is set when tile ``i`` is expected and was not written.

The ring has ``2^RING_SIZE`` slots at ``RING_BASE``. ``RING_WRITE`` and
``RING_READ`` are 16-bit free-running indices, and record ``i`` goes to slot
``i mod 2^RING_SIZE``. The ring is full when ``RING_WRITE - RING_READ``
equals the size. When a record's B returns, ``RING_WRITE`` advances and the
stream's ``IRQ_STATUS`` bit is set. The frame's context and surface buffer
return to the fabric when ``RING_READ`` passes the record's index. Software
keeps ``RING_WRITE - RING_READ`` between 0 and the size.

Registers
---------

APB4, 32-bit data, with ``pready`` high in the second or third cycle of each
access. An access to an unmapped address gets ``PSLVERR`` and changes
nothing. A write to a read-only register is ignored. ``pstrb`` is honoured
per byte. Reset values are zero unless given.

Global
~~~~~~

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Fields
   * - 0x0000
     - ``ID``
     - RO
     - 0x5954_4446
   * - 0x0004
     - ``CTRL``
     - RW
     - bit 0 ``DRAIN``
   * - 0x0008
     - ``STATUS``
     - RO
     - bit 0 ``AXI_IDLE``
   * - 0x000C
     - ``TIMEOUT``
     - RW
     - cycles a tile may wait on its accelerator, 0 for none
   * - 0x0010
     - ``IRQ_STATUS``
     - W1C
     - bit s: stream s wrote a record
   * - 0x0014
     - ``IRQ_ENABLE``
     - RW
     - bit s enables stream s
   * - 0x0018
     - ``NOW``
     - RO
     - the time base

Class ``c`` at 0x0040 + 16 * c:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x0
     - ``CLASS_WEIGHT``
     - 15:0 quantum in cells, reset 1
   * - 0x4
     - ``CLASS_RESERVE``
     - 14:0 reserved cells
   * - 0x8
     - ``CLASS_LIMIT``
     - 14:0 most cells held, reset 16,384
   * - 0xC
     - ``CLASS_TAGS``
     - 10:0 reserved tags (reset 0), 26:16 most tags held (reset 1,024)

Accelerator ``a`` at 0x0100 + 32 * a:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x00
     - ``ACC_CTRL``
     - bit 0 ``ENABLE``, bit 1 ``FLUSH`` (write 1 to flush, reads 0)
   * - 0x04
     - ``ACC_AFFINITY``
     - 15:0 loaded models
   * - 0x08
     - ``ACC_JOBS``
     - 4:0 advertised job credits, 1 to 16
   * - 0x0C
     - ``ACC_CELLS``
     - 14:0 advertised cell credits
   * - 0x10
     - ``ACC_STATUS``
     - RO: 4:0 job credits, 8 flushing, 30:16 cell credits

``ESTIMATE`` of model ``m`` on accelerator ``a`` at 0x0400 + 4 * (16 * a +
m), bits 23:0, the service time in cycles.

Counter ``i`` at 0x0800 + 4 * i, read-only, 32 bits, wrapping, cleared by
reset only.

.. list-table:: Counters
   :header-rows: 1

   * - Index
     - Name
     - Counts
   * - 0
     - ``DROP_DISABLED``
     - tiles dropped, stream disabled
   * - 1
     - ``DROP_LEVEL``
     - tiles dropped, level out of range
   * - 2
     - ``DROP_TILE``
     - tiles dropped, tile outside the grid
   * - 3
     - ``DROP_HALO``
     - tiles dropped, halo too wide or on an outer edge
   * - 4
     - ``DROP_LENGTH``
     - tiles dropped, length zero or too long
   * - 5
     - ``DROP_CLASS_LIMIT``
     - tiles dropped, class over its limit
   * - 6
     - ``DROP_NO_ROOM``
     - tiles dropped, no shared room
   * - 7
     - ``DROP_FRAME_OLD``
     - tiles dropped, frame older than the window
   * - 8
     - ``DROP_FRAME_AHEAD``
     - tiles dropped, frame past the window
   * - 9
     - ``DROP_FRAME_CLOSED``
     - tiles dropped, frame closing or closed
   * - 10
     - ``DROP_MALFORMED``
     - tiles with a malformed payload, and header beats with ``tlast``
   * - 11-14
     - ``ADMIT_TILES[c]``
     - tiles admitted per class
   * - 15-18
     - ``ADMIT_CELLS[c]``
     - cells admitted per class
   * - 19-22
     - ``DISPATCH_TILES[c]``
     - tiles dispatched per class
   * - 23-26
     - ``DISPATCH_CELLS[c]``
     - cells dispatched per class
   * - 27-34
     - ``ACC_TILES[a]``
     - tiles dispatched per accelerator
   * - 35
     - ``LATE_DISPATCH``
     - late tiles dispatched
   * - 36
     - ``LATE_DROP``
     - late tiles dropped
   * - 37
     - ``TIMEOUT``
     - tiles timed out
   * - 38
     - ``FLUSH``
     - flushes
   * - 39
     - ``MISSING``
     - admitted tiles that ended missing
   * - 40
     - ``WRITTEN``
     - tiles written
   * - 41
     - ``LATE_RESULT``
     - results for a closing or closed frame
   * - 42
     - ``STALE_RESULT``
     - results with a tag not dispatched to that port
   * - 43
     - ``FLUSH_RESULT``
     - result packets discarded during a flush
   * - 44
     - ``RESULT_ERROR``
     - results with ``tuser`` set
   * - 45
     - ``RESULT_LENGTH``
     - results of the wrong length
   * - 46
     - ``WRITE_ERROR``
     - B responses other than OKAY
   * - 47
     - ``CREDIT_ERROR``
     - credit returns clamped
   * - 48
     - ``FLUSH_CREDIT``
     - credit returns ignored during a flush
   * - 49
     - ``RECORDS``
     - completion records written
   * - 50
     - ``RING_STALL``
     - cycles a record waited on a full ring
   * - 51
     - ``FRAMES_SKIPPED``
     - window restarts past skipped frames
   * - 52
     - ``CAS_LOST``
     - tag events that found the tag already changed

A counter shows an event at the ports within a fixed number of cycles. A
read whose setup phase (``psel`` high, ``penable`` low) comes that many
cycles or more after the cycle of the event returns a count that includes
it:

.. list-table::
   :header-rows: 1

   * - Counters
     - Event at the ports
     - Cycles
   * - ``DROP_DISABLED`` to ``DROP_FRAME_CLOSED``, ``ADMIT_TILES``,
       ``ADMIT_CELLS``, ``FRAMES_SKIPPED``
     - the tile's header beat, taken while a tag is free
     - 24
   * - ``DROP_MALFORMED``
     - the beat with ``tlast`` that ends the payload, or the header beat
       with ``tlast``
     - 24
   * - ``DISPATCH_TILES``, ``DISPATCH_CELLS``, ``ACC_TILES``,
       ``LATE_DISPATCH``
     - the tile's header beat on the accelerator port, which follows the
       decision that counts it
     - 24
   * - ``STALE_RESULT``, ``LATE_RESULT``
     - the result's header beat
     - 40
   * - ``RESULT_ERROR``, ``RESULT_LENGTH``
     - the result's ``tlast``, or the beat that should have carried it
     - 24
   * - ``WRITTEN``, ``WRITE_ERROR``, ``RECORDS``
     - the B of the tile's last burst, the B with the error, the B of the
       record
     - 24
   * - ``CREDIT_ERROR``, ``FLUSH_CREDIT``
     - the credit return
     - 24
   * - ``FLUSH``
     - the cause of the flush
     - 24

A result check waits for the tag state behind timeouts, flush reports and
grants, as Timeouts describes. The 40 cycles of ``STALE_RESULT`` and
``LATE_RESULT`` hold while none of these is pending, and under load the
count can move up to the 1,348 cycles of Timeouts later. ``MISSING`` moves
with the counter of the event that ends the tile, and for a tile that a
timeout, a flush or a head drop ends, within 24 cycles after the fabric has
acted on it. ``TIMEOUT``, ``LATE_DROP``, ``RING_STALL`` and ``CAS_LOST`` have
no event at the ports.

Stream ``s`` at 0x1000 + 64 * s:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x00
     - ``STREAM_CTRL``
     - bit 0 ``ENABLE``, bit 1 ``LATE_DROP``, 5:4 ``LAST_LEVEL``, 10:8
       ``BYTES_PER_PIXEL`` (1 to 4)
   * - 0x04
     - ``BUDGET``
     - cycles from a frame's open to its deadline
   * - 0x08
     - ``GRACE``
     - cycles after the deadline before the frame closes
   * - 0x0C
     - ``STREAM_LIMITS``
     - 15:0 ``MAX_PAYLOAD`` bytes, 23:16 ``MAX_HALO`` pixels
   * - 0x10
     - ``RING_BASE_LO``
     - 31:8 of the ring base, 7:0 read zero
   * - 0x14
     - ``RING_BASE_HI``
     - 7:0, address bits 39:32
   * - 0x18
     - ``RING_SIZE``
     - 3:0 log2 of the slot count, at most 12
   * - 0x1C
     - ``RING_WRITE``
     - RO 15:0
   * - 0x20
     - ``RING_READ``
     - 15:0
   * - 0x24
     - ``STREAM_STATUS``
     - RO: 15:0 oldest held frame, 19:16 one bit per context held (bit
       ``k`` for context ``f mod 4 = k``), 30:20 expected tiles

Level ``l`` of stream ``s`` at 0x2000 + 256 * s + 64 * l:

.. list-table::
   :header-rows: 1

   * - Offset
     - Name
     - Fields
   * - 0x00
     - ``LEVEL_GRID``
     - 5:0 ``TILES_X`` (1 to 32), 13:8 ``TILES_Y`` (1 to 32)
   * - 0x04
     - ``LEVEL_TILE``
     - 11:0 ``TILE_WIDTH``, 27:16 ``TILE_HEIGHT``
   * - 0x08
     - ``LEVEL_FRAME``
     - 12:0 ``FRAME_WIDTH``, 28:16 ``FRAME_HEIGHT``
   * - 0x0C
     - ``SURFACE_LO``
     - 31:0 of the surface base
   * - 0x10
     - ``SURFACE_HI``
     - 7:0, address bits 39:32
   * - 0x14
     - ``BUFFER_PITCH``
     - 31:0 bytes between surface buffers
   * - 0x18
     - ``STRIDE``
     - 23:0 bytes between rows
   * - 0x1C
     - ``LEVEL_BASE``
     - RO 10:0, tile index of the level's first tile

The stream's registers other than ``STREAM_CTRL``, ``RING_READ`` and the
read-only ones, and its level registers, take writes only while the stream
is disabled. A write while it is enabled is ignored and gets ``PSLVERR``.
While the stream is enabled, also in a write that clears ``ENABLE``, writes to
``LAST_LEVEL`` and ``BYTES_PER_PIXEL`` are ignored. Setting ``ENABLE`` is
refused with ``PSLVERR``, and the whole write is ignored, when the levels up
to ``LAST_LEVEL`` hold more than 1,024 tiles.
Software programs ``TILES_X`` as ``ceil(FRAME_WIDTH / TILE_WIDTH)`` and
``TILES_Y`` likewise. Software enables a stream again only once
``STREAM_STATUS`` shows no context held.

Reset
-----

After reset every register has its reset value, every counter is zero, no
frame is open, every tag is free, every accelerator is in a flush with
``acc_reset_req`` high and zero credits, and the first tile of each stream
opens the window.

The memory system is not reset by the fabric. The interconnect port that
serves the write master must be reset together with the fabric. Where that
cannot be done, software sets ``CTRL.DRAIN`` and waits for
``STATUS.AXI_IDLE`` before it resets the fabric, so that no burst is cut.

Concurrent requests
-------------------

Where two requests meet on one register, counter, queue, credit or tile, the
outcome is the one given here. Where a case says that either outcome can
happen, the testbench accepts both, and every invariant of the block still
holds.

A register write takes effect within two cycles after the cycle in which its
access completes, unless a case below says otherwise, and an event in those
two cycles can see the old or the new value. Writes of ``ACC_CTRL.ENABLE``,
``ACC_AFFINITY``, ``ACC_CELLS``, ``ESTIMATE``, ``CLASS_WEIGHT`` and
``LATE_DROP`` apply to every decision made 16 or more cycles after the
access.

A flush starts within four cycles after its cause, which is the first cycle
in which ``acc_error`` or ``acc_reset`` is high, or the cycle in which the
``ACC_CTRL.FLUSH`` write takes effect. An event of that accelerator in those
cycles can fall on either side of the start.

Registers
~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - a counter increment and a read of the counter
     - The read returns the count before or after the increment. No
       increment is lost, and increments of one counter from several units in
       one cycle all count.
   * - a hardware set of an ``IRQ_STATUS`` bit and a write of 1 that clears
       it
     - A set in the cycle in which the clear takes effect wins, and the bit
       stays set. A set in an earlier cycle is cleared, so software clears
       the bit before it reads ``RING_WRITE``.
   * - a write of ``RING_READ`` and the B of a record of the same stream
     - Both take effect. ``RING_WRITE`` advances by one and ``RING_READ``
       takes the written value.
   * - a write of 1 to ``ACC_CTRL.FLUSH`` and ``acc_error`` or ``acc_reset``
       rising, or a flush in progress
     - They make one flush, counted once in ``FLUSH``. A cause that comes
       during a flush joins it. It neither restarts the reset handshake nor
       changes the end of the flush, which still needs ``acc_error`` low.
   * - a write that clears ``ACC_CTRL.ENABLE`` and a decision for that
       accelerator
     - Decisions made in the 16 cycles after the access can still dispatch
       to it. Tiles already dispatched go on normally, and no flush starts.
   * - a write of ``TIMEOUT`` and tiles that are waiting
     - From two cycles after the access the new value applies to every
       running wait, counted from the start of that wait.
   * - a write that sets ``CTRL.DRAIN`` and a burst that is ready to issue
     - From the second cycle after the access completes no new AW is
       presented. An AW that is already presented stays presented until it
       is accepted, and its W beats follow. A ``STATUS`` read that starts after the write
       shows ``AXI_IDLE`` only when no AW is presented, no burst is
       outstanding and no W beat is owed.

Admission and ready lists
~~~~~~~~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - tiles of one stream on two ports asking for admission in one cycle
     - Admission takes one request per cycle, so one is taken first, and
       which one is free. The second is checked against the tags, cells and
       frames as the first left them, including any frame the first opened.
   * - two ports asking for the last free tag
     - The first takes it and the other waits until a tag is free. A tile is
       never dropped because the tag pool is empty.
   * - two tiles asking for the last cells or tags of a class, or of the
       shared part
     - The first is admitted. The second is checked against counts that
       include the first, and can be dropped. Which is first is free.
   * - an admission and a release of cells or a tag of its class
     - The admission can see the count before or after the release. Cells
       are released as they are read out for an accelerator, ahead of the
       beats that carry them, and a tag is released within 16 cycles after
       its tile ends. The cells that an admission gives back when a later
       check refuses its tile reach the shared part one cycle after the
       class count, so an admission in the next cycle can still be refused
       for shared room. The testbench accepts either outcome while the margin
       lies within the cells of tiles being sent, the cells of malformed
       tiles and dropped heads not yet freed, and the tags of tiles that
       ended in the last 16 cycles.
   * - tiles of one stream ending on two ports
     - Tiles that come in on one port reach the ready list in the order in
       which they came in. Tiles on different ports reach it in the order in
       which their last payload beats were taken, except that two whose last
       beats were taken fewer than 64 cycles apart can reach it in either
       order.
   * - an enqueue and a dequeue of one stream in the same cycle
     - Both take effect. The new tile goes behind every tile already queued,
       and when the dequeue takes the last entry the new tile becomes the
       head. No tile is lost or dispatched twice.
   * - a decision and a head that becomes late or whose frame closes
     - A head whose state changed fewer than 16 cycles before the decision
       can be dispatched or dropped. A dispatched tile of a closed frame ends
       missing when its result is discarded as ``LATE_RESULT``.

Accelerators
~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - a credit return and a dispatch to the same accelerator in one cycle
     - Both apply. Each counter becomes ``min(old + returned, advertised) -
       taken``. A return for which ``old + returned`` exceeds the advertised
       value of either counter is counted once in ``CREDIT_ERROR``.
   * - a credit return in the cycle in which a flush starts or ends
     - The return is ignored and counted in ``FLUSH_CREDIT``. At the end of
       the flush the counters load ``ACC_JOBS`` and ``ACC_CELLS``, and a
       return from the next cycle on adds to them and is clamped as usual.
   * - a decision for an accelerator and the start of its flush
     - A tile whose header beat was not presented before the flush start is
       not sent. It ends missing, its cells are freed, and it can count one
       in ``CAS_LOST``, because the flush and its discard both end it. A tile whose header
       beat was presented is sent on until its last beat or until
       ``acc_reset`` is high, and it ends missing too.
   * - the last beat of a tile and ``acc_reset`` rising
     - The tile ends missing, whether or not the beat was taken.
   * - a result and a flush of its accelerator
     - A result whose header beat is taken at or after the flush start is
       discarded up to ``tlast`` and counted once in ``FLUSH_RESULT``. A
       result in progress at the flush start issues no further burst, the
       rest of its beats are discarded up to ``tlast`` and counted once in
       ``FLUSH_RESULT``, and its tag ends missing after the B of its last
       issued burst. Its tag is checked before the flush ends any tile of the
       accelerator, so a result that was valid when its header was taken is
       not counted in ``STALE_RESULT``. A result refused at its header, as
       stale or as late, is counted in ``STALE_RESULT`` or ``LATE_RESULT``
       alone, even when the flush starts before its ``tlast``. A result whose
       ``tlast`` was taken before the flush start is not affected and ends
       by its own B responses.
   * - the B of the last burst of a tile and a flush of its accelerator
     - A tile whose result's ``tlast`` was taken before the flush start ends
       written and counts once in ``WRITTEN``. A flush whose cause comes
       within four cycles of that B, before or after it, can also count one
       in ``CAS_LOST``, because its end of the tile's job finds the tag
       already ended. A flush whose cause is further from that B counts
       nothing in ``CAS_LOST`` for the tile.
   * - a timeout and a result header of the same tile
     - A header presented before the wait reaches ``TIMEOUT`` stops the
       timer, and the result is taken. A header presented after that, but
       before the fabric has acted on the timeout, is either taken with no
       timeout, or discarded as ``STALE_RESULT`` with the tile timed out.
       Exactly one of the two happens, and a timeout that finds the tag
       already changed is counted in ``CAS_LOST``.
   * - a result header and the last beat of the same tile
     - A header presented before the last beat is taken is checked like
       any other, and no wait for the header starts. The tile does not time
       out while its result is presented, and nothing is counted in
       ``CAS_LOST`` or ``TIMEOUT``.
   * - a timeout and a flush of the same tile
     - The tile ends missing once and ``MISSING`` counts it once. Whether
       ``TIMEOUT`` also counts it is free.

Results and frames
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - Requests that meet
     - Outcome
   * - a result header and the deadline close of its frame
     - The frame is checked when the header beat is taken. A result taken
       before the close, or in the cycle of the close, is accepted, and the
       frame's record waits for its outcome. A later result is discarded as
       ``LATE_RESULT`` and its tile ends missing. Results taken in the 160
       cycles after the deadline plus ``GRACE`` can go either way.
   * - the end of a tile and the deadline close of its frame
     - A tile whose result was accepted ends written or missing by its own
       outcome, and the record counts it so. The record follows the B of
       every burst of the frame's accepted results.
   * - an admission and the deadline close of its frame
     - A tile checked before the close, or in the cycle of the close, is
       admitted. A later one is dropped and counted in
       ``DROP_FRAME_CLOSED``. Tiles checked in the 160 cycles after the
       deadline plus ``GRACE`` can go either way.
   * - a record waiting on a full ring and a write of ``RING_READ`` that
       makes room
     - The record is issued once the write has taken effect. ``RING_STALL``
       counts every cycle in which the record waited, so the cycles of the
       write itself may or may not count.
   * - a write of ``RING_READ`` past a record and a tile that needs the
       record's context
     - Contexts return in frame order. Each returns within 160 cycles after
       ``RING_READ`` has passed its record and the older contexts of the
       stream have returned. A tile checked before its context returns is
       dropped as ``DROP_FRAME_AHEAD``.
   * - tiles of one frame ending in the same cycle
     - Each of them sets its bit in the frame's bitmap and is counted in
       the record.
   * - bursts of several results and records at the write master
     - The order between tiles, between the bursts of one tile, and between
       records of different streams is free. A record follows the B of every
       burst of its frame's accepted results, and the records of one stream
       go out in frame order.
