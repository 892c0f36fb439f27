Yvetot-TDF architecture
=======================

Yvetot-TDF takes camera tiles on four 128-bit ingress ports, cuts them into
64-byte cells in a 1 MiB buffer, and sends each tile to one of eight
accelerators under job and cell credits. Results come back on eight result
ports and are written by one 256-bit AXI4 write master into per-stream
surfaces, placed by tile coordinate. Frames complete in order per stream, and
each completed frame leaves a record in a memory ring and an interrupt. What
is seen at the ports and registers is given in the interface specification.

Everything runs on one clock, ``clk``, aimed at 600 MHz in ASAP7 (1,667 ps at
the slow corner), with one synchronous active-low reset. A free-running
32-bit counter ``now`` is the time base for deadlines, late times and
timeouts. Every time comparison is a signed 32-bit difference, so it stays
correct across the wrap.

Block diagram
-------------

The ``ytd_`` prefix is left out of the module names below.

::

                +--------------------------------------------------------------+
     APB4 ----->|                             regs                             |----> irq
                +--------------------------------------------------------------+
                  configuration to every unit, event counts and status back

             +---------------+  cells   +-----------------+  words  +----------------+
   in x4 --->| ingress_port  |--------->|   cell_buffer   |-------->|   dispatcher   |---> acc x8
             |      x4       |          | 16 banks, chains|         |   8 engines    |<--- credit x8
             +---------------+          +-----------------+         +----------------+
               | admit    | enq       frees |     ^ reclaim           ^ commit    | sent
               v          v                 v     |                   |           v
             +---------------+ reserve  +-----------------+  heads  +----------------+
             | tile_tracker  |<-------->|  queue_manager  |-------->|   scheduler    |
             +---------------+          +-----------------+         +----------------+
               ^ result    ^ window
               | check,    +-----------------------------------+
               v end                                           v
             +---------------+  frame check, done, records  +-----------------+
   res x8 -->| result_writer |<---------------------------->| frame_sequencer |
             +---------------+                              +-----------------+
                     |
                     v AXI4 write master

The tracker broadcasts each admission grant to the queue manager, the
dispatcher and the writer, and each scheduler commit is taken by the queue
manager, the tracker and the dispatcher in the same cycle.

Units
-----

.. list-table::
   :header-rows: 1

   * - Unit
     - Module
     - Holds
   * - registers
     - ``ytd_regs``
     - APB4 slave, configuration flops, counters, interrupt status
   * - ingress tile port (four)
     - ``ytd_ingress_port``
     - header checks, admission request, cell assembly and staging
   * - cell buffer
     - ``ytd_cell_buffer``
     - 16 banks and the slot rotation, quarter free lists, chain RAMs, eight
       egress readers, four reclaim walkers
   * - queue manager
     - ``ytd_queue_manager``
     - 32 ready lists, stream head file, class cell accounting, reclaim jobs
   * - tile tracker
     - ``ytd_tile_tracker``
     - tag pool, admission arbiter, tag state and generations, job slots,
       flush handshake, timeouts
   * - scheduler
     - ``ytd_scheduler``
     - accelerator turns, eligibility, selection, commit
   * - dispatcher
     - ``ytd_dispatcher``
     - eight egress engines, credit counters
   * - result writer
     - ``ytd_result_writer``
     - result admission, crop and alignment, burst buffers, AXI AW, W and B
   * - frame sequencer
     - ``ytd_frame_sequencer``
     - 128 frame contexts, tile bitmaps, frame close, completion records

The top level ``ytd_top`` has flat ports only. Sizes, fields, formats,
counter indices and register addresses sit in the package ``ytd_pkg``. RAMs
are instantiated through ``ytd_ram_1rw`` (single port) and ``ytd_ram_1r1w``
(one read and one write port). Both return read data one cycle after the
address, and a 1R1W read of the address being written returns the old word.
Assertions sit in checker modules bound to each unit.

Unit interfaces
~~~~~~~~~~~~~~~

Units talk through SystemVerilog interfaces with modports. Each one carries
the contract given below.

.. list-table::
   :header-rows: 1

   * - Interface
     - Between
     - Contract
   * - ``ytd_cfg_if``
     - registers to every unit
     - configuration, the smallest estimate per model over enabled
       accelerators, a one-cycle pulse per register flush, ``now``
   * - ``ytd_status_if``
     - sequencer and writer to registers
     - ring write indices, interrupt sets, window starts, busy contexts,
       write master idle
   * - ``ytd_acc_status_if``
     - dispatcher and tracker to scheduler
     - credit counters, dispatch queue room, flushing, free job slot
   * - ``ytd_admit_if``
     - each port and the tracker
     - request held until its one-cycle response, and the end of an
       admitted tag that never reached its ready list
   * - ``ytd_reserve_if``
     - tracker and queue manager
     - class cell request answered in the next cycle, and whole
       reservations released at any cycle
   * - ``ytd_window_if``
     - tracker and sequencer
     - frame window check answered in the next cycle, with the context and
       the frame deadline
   * - ``ytd_grant_if``
     - tracker to every reader of the descriptor
     - at most one grant per cycle, with descriptor, context, deadline, late
       time and admission time
   * - ``ytd_cell_wr_if``
     - each port and the cell buffer
     - staged cell held until taken at a window start of the port's slot,
       with the cell number returned
   * - ``ytd_enq_if``
     - each port and the queue manager
     - a complete tile with its head cell, or a malformed tile's written
       cells and unwritten count
   * - ``ytd_buffer_queue_if``
     - cell buffer and queue manager
     - cell frees per quarter, pending chain links, reclaim jobs
   * - ``ytd_head_if``
     - queue manager to scheduler
     - stream head file, queued flags, room for a drop
   * - ``ytd_commit_if``
     - scheduler to queue manager, tracker and dispatcher
     - one commit per cycle without a handshake, dispatch or drop
   * - ``ytd_cell_rd_if``
     - each egress engine and the cell buffer
     - tile start, FIFO room for four words, cell issue, words in order
   * - ``ytd_sent_if``
     - dispatcher to tracker
     - last beat taken by the accelerator, tile discarded by a flush
   * - ``ytd_result_if``
     - writer and tracker
     - result header check answered in order, tag end, and tiles ended
       missing while their result is in progress
   * - ``ytd_frame_if``
     - writer and sequencer
     - frame check answered in order, tile outcome, record write and its B

Counters are not wired one by one. Each unit drives a vector of per-counter
increments every cycle, and the registers add the vectors of all units.

Tile life cycle
---------------

#. The ingress port takes the header beat and checks it against the
   stream's registers. A bad header drops the tile whole, with a count per
   reason, and its payload is taken at full rate and thrown away.
#. The port asks the tracker's admission arbiter for a tag, a class
   reservation of the tile's cells and a frame context. The arbiter takes
   one request per cycle, round robin over the ports, and grants all three
   or none. Only an empty tag pool makes a port wait. A tile that fails its
   class rule for cells or tags, or whose frame is outside the stream's
   window, is dropped whole and counted.
#. The port cuts the payload into cells and writes them through its bank
   slot. After the last cell and its chain link are written, the port hands
   the tile to the queue manager, which appends its tag to the stream's
   ready list. A payload whose ``tlast`` comes early or late is malformed.
   Its written cells go to a reclaim walker, the reservation of the cells
   never written is released at once, and the tag ends missing.
#. The scheduler picks a head for one accelerator and commits. The queue
   manager dequeues it, and that accelerator's egress engine sends a header
   beat and the payload, freeing each cell as its last word leaves the bank.
#. The accelerator returns the result, tag and generation in its first
   beat. The writer checks the tag with the tracker and the frame with the
   sequencer, crops the halo, and writes the rows as bursts into the frame's
   surface buffer.
#. When the B of the tile's last burst returns, the tile is written. The
   sequencer sets its bit in the frame's bitmap, and the tracker ends the
   tag.

A tag ends exactly once, written or missing. Every transition that ends a
tag or accepts a result is a compare-and-set on state and generation through
the tracker's single tag-state write port. A second attempt (a timeout
meeting a result, a flush meeting a last B) finds the state changed, does
nothing and is counted in ``CAS_LOST``. The tag states are free, admitted,
queued, dispatched, sent and writing. A 6-bit generation advances at every
end, so a stale result is recognised.

Cell buffer and slot rotation
-----------------------------

The buffer holds 16,384 cells in sixteen single-port banks of 4,096 by 128
bits. There are 16 slots, and slot ``p`` owns bank ``(p + now) mod 16`` in
each cycle, so every bank has exactly one owner per cycle and never sees two
accesses. The ingress writers hold slots 0, 4, 8 and 12. The egress readers
of accelerators 0 to 7 and the four reclaim walkers hold the other twelve.

Cell ``c`` lives in quarter ``c[1:0]``, at row ``c[13:2]`` of that quarter's
four banks, with word ``k`` in bank ``4 * quarter + k``. A slot crosses the
four banks of one quarter in four consecutive cycles, its window on that
quarter. A writer writes one whole cell in a window and a reader reads one.
In each cycle exactly one slot starts a window on each quarter and one slot
ends one, so the per-quarter structures need only one access per cycle.
Because the writers sit four slots apart, each quarter sees a writer window
once every four cycles.

- Each quarter keeps its free rows in a FIFO in 1R1W RAM behind a registered
  head, plus a counter of rows never handed out since reset, so no RAM is
  initialised. A pop comes only from a writer starting a window and a push
  only from the follower ending one.
- Each quarter has a chain RAM of 4,096 next pointers of 14 bits. A writer
  links its previous cell to the new one during the new cell's window.
  Writer ``k`` writes its link in cycle ``k`` of the window, so a chain RAM
  takes one write per cycle even when two writers' previous cells share a
  quarter.
- A port stages up to two cells and writes each in the next window of its
  slot on a quarter with a free row. At line rate successive cells land in
  successive quarters, and the reader later streams them at 16 bytes per
  cycle. A gap only makes the reader wait for the right window.
- A reader reads the next pointer during a cell's window and has it before
  its next window. The last cell's pointer is never read, because it may
  never have been written.
- Reclaim walkers free the chains of tiles dropped after their cells were
  written (malformed payload, late or frame-close drop, flush before or
  during the send). They follow a chain at one cell per window and read no
  data.

Queue manager
-------------

Ready lists are linked lists in tag space, with a next-tag RAM of 1,024 by 10
bits (1R1W) and a head, tail and entry count per stream. A head file in flops
holds the first two entries of each stream with what the scheduler needs:
tag, head cell, cells, model, class, frame, deadline, late time and
admission time. The frame comes from the grant's descriptor, and the
context of the head is that of its stream for the frame mod 4. A dequeue promotes the entry behind the head, so the head is
valid again in the next cycle. Every append to a list that is not empty
writes the old tail's link, and an append goes straight into the head file
only when every entry of its list is already there.

An enqueue passes two register stages before it joins its list. We count
cycles from the cycle in which the enqueue is taken (cycle 0):

- Cycle 0. The enqueue reads its descriptor copy, the stream included.
- Cycle 1, the fetch stage. The descriptor returns from the RAM and is
  registered. The head cell is written to the head cell RAM.
- Cycle 2, the append stage. The registered descriptor steers the list. The
  count, the tail and the head file take the entry at the end of the cycle,
  and the old tail's link is written at the same edge.
- Cycle 3. The head and ``queued`` show the entry.

The RAM's read data only loads registers, so no descriptor bit reaches the
stream select of the head file in the cycle it is read. Every decision of the
append (link or not, straight into the head file or not) is taken in cycle 2
from the list as it stands in that cycle. Nothing is forwarded from the fetch
stage, because the list state that the fetch stage could see is never used.

A stream with room in its head file and entries beyond it asks for a refill.
A request in cycle r reads the link of the last cached entry. In cycle r + 1
the link returns and reads that entry's head cell and descriptor, and in
cycle r + 2 they land and the head file takes them at the end of the cycle.
Refills are served one per cycle, round robin after the last stream served,
so a request can wait for up to 31 others. The stream being dequeued goes
ahead of the round robin whenever it is waiting for a refill. Its link is
therefore read no later than the cycle that dequeues its last cached entry,
while the tag is still in the list. A later read could follow a link that
was rewritten after the tag was released, granted to another stream and
appended to there.

A stream has at most one refill in flight. It asks for no other refill from
its request until the end of the landing cycle, because a second request
would read the same link and land one entry twice. A dequeue in that time
needs no request of its own, since the link of the entry in flight has
already been read. The refill reads the head cell and the descriptor from
RAMs of its own, written at the grant (the descriptor) and in the fetch
stage (the head cell). The enqueue's descriptor copy is a separate RAM, so
an enqueue taken in a refill's read cycle reads its own copy and neither
read waits. Each copy keeps the 16-bit frame in a RAM of its own beside the
descriptor, because a descriptor with the frame is wider than two macro
columns.

In one cycle a stream can see a dequeue, a landing refill and an append. They
apply in that order, each filling the first free place of the head file. The
cases that the append stage opens work out as follows, and a drop is a
dequeue here.

- A dequeue in the fetch cycle of an enqueue of the same stream acts on the
  list without the new entry. The append in the next cycle finds the smaller
  count, and when the list is now empty it goes straight to the head.
- A dequeue in the append cycle applies first. When it takes the last entry,
  the appended entry is the head in the next cycle and the count stays at
  one. The append still writes the link of the dequeued tag, which is never
  read, because a refill reads a tag's link only when an entry was appended
  behind it, and that append rewrites the link.
- An append meets a refill in flight whose entry is the old tail. The append
  is not taken into the head file while that refill has not landed, because
  the count then exceeds the cached entries. It is only linked behind the old
  tail. The refill lands the old tail, and the next refill reads its link,
  written at the end of the append cycle, at the earliest in the cycle after
  the landing.
- The head cell of a tag is written in its fetch cycle, and a refill reads
  it at the earliest two cycles after the append that links the tag.

The bound checker of the queue manager holds these cases as assertions: an
append links the old tail exactly when its list holds entries in the append
cycle, an append to a list that is empty after that cycle's dequeue is the
head in the next cycle, an append never enters the head file ahead of a
refill of its stream in flight, and a stream never asks for a refill while
one of its own is in flight.

Class accounting counts cells per class. Cells are reserved at admission,
released one by one as the buffer frees them, and released in one step for
the cells a malformed tile never wrote. Each class has a reservation and a
limit. Up to its reservation a class is always admitted, because the unused
reservations are kept free. Above it, a tile is admitted while its class
stays within its limit and the shared part has room. Tags are shared the same
way, with a reservation and a limit per class in ``CLASS_TAGS``, and the
tracker applies that rule. One class whose tiles cannot be served therefore
cannot take every tag and stop the ports of the others.

The request is compared against a room per part. The reserve and limit rooms
hold every admission and release up to the previous cycle. The shared room is
registered one admission behind, with the other classes' counts two cycles
old and the last two admissions added back, and sees a whole release one
cycle after the class rooms. Cell frees reach the counts a few cycles late.
Both delays can only refuse more.

The request is compared with the rooms of all four classes at once, and its
class then picks the outcome and the count to update, because the class
arrives from the tracker as late as the cell count. The rooms are built so
that no carry chain lies between a late input and the compare:

- A whole release is registered into the decrement, beside the frees and
  the abort releases, and leaves the used count one cycle later than it
  arrives. The grown count is the kept count plus the request, so one carry
  chain follows the request.
- The reserve and limit rooms are registers. Their next value is the class
  size less the count after this cycle's decrement, release and admission,
  summed in carry-save steps, and its last add is split in halves. The lower
  half is registered with its carry and the upper half for both carries.
  Both outcomes of the admission are registered, and the registered
  admission and carry pick the room in the next cycle.
- The shared room behind sums its six terms in carry-save steps ahead of a
  single carry chain. The share of the last admission that each class takes
  off it is a register per class, so no class compare stands in front of
  that subtract.

The answers are those of a used count that takes the release in its own
cycle, because the class rooms add the release from the port. The class
rooms take the class sizes of ``CLASS_CELLS`` from the configuration into
their registers, so a write reaches them one cycle later. The shared room
reads a register copy of the sizes. A ready list count changes by flipping the bits of its increment or
decrement, picked by the append and the dequeue.

Reclaim jobs wait in a FIFO of four. A drop is pushed in the cycle of its
commit. An abort with written cells takes its place and its count in the
cycle in which it is taken, so the rooms for drops and aborts are unchanged,
and the job is written into that place in the next cycle, because the abort
arbiter is too late for the write of every entry. The walk is held while its
read pointer names the place of an abort job not yet written. A drop in the
cycle of that write goes behind the abort job, as it would have if the abort
had been written in its own cycle.

Scheduler
---------

The scheduler makes one decision per cycle, each for one accelerator. The
accelerator is chosen round robin among those that are enabled, not
flushing, hold a job credit and a free job slot, have room in their dispatch
queue, and have no decision already in the pipeline. A decision takes ten
cycles from the turn to the commit, so eight accelerators keep at most eight
decisions in flight and reach 0.8 decisions per cycle between them. The
stages, counted from the turn in cycle ``t``, are:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Stage
   * - ``t``
     - turn, round robin over the ready accelerators
   * - ``t + 1``
     - configuration read (affinity, advertised cells, the estimate of each
       head's model) and head snapshot (``deadline - now`` in two halves,
       late and drop flags)
   * - ``t + 2``
     - leaf: eligibility per class, the estimate subtracted in three parts
       and the parts joined into the slack key and its saturation flag
   * - ``t + 3`` to ``t + 7``
     - four 32-way min-trees, one comparator level per stage, each giving a
       winner and a runner-up by stream number
   * - ``t + 8``
     - winner fetch: tile fields of both candidates of each class, their
       check against the head file and the commit on the bus, the charge
       terms of each candidate, and the accelerator's cell credits
   * - ``t + 9``
     - class pick, deficit update and commit
   * - ``t + 10``
     - commit on the bus

The scheduler is split into modules along these stages. The top holds the
turns, the configuration read, the trees with the tag and cell line beside
them, and the decision carried to the check stage.

.. list-table::
   :header-rows: 1

   * - Module
     - Holds
   * - ``ytd_scheduler_slack``
     - local time, head snapshot with late and drop flags, slack and
       eligibility of the leaves
   * - ``ytd_scheduler_min_tree``
     - one class min-tree with its winner and runner-up
   * - ``ytd_scheduler_class_pick``
     - class quanta, charge terms, queued classes, class pick and deficits
   * - ``ytd_scheduler_commit``
     - winner fetch, drop scan, candidate checks, commit and counter events

The local time is counted in ``ytd_scheduler_slack``, so the slack
subtractions start at a flop. It loads its reset value from the scheduler's
``now_reset`` input in every reset cycle. The top ties that input to zero,
the reset value of ``now`` in the register block, and the unit testbench
ties it to the value that its own time base loads. The value is not taken
from ``now``, because ``now`` still shows its old value during the first
reset cycle and ``rst_n`` may be low for a single cycle.

The class is picked at the commit stage, so the deficits form a one-cycle
loop there and every decision sees the charges of the decisions before it.
Each deficit carries its sign flags (positive now, positive once the quantum
is added) as state, so the round robin reads flops only and the sums run
beside it. We keep that loop to one carry chain:

- The winner fetch adds up everything a dispatch adds besides the deficit
  itself (the quantum less the cells, the ceiling less the cells, and the
  terms of the flags listed below), for both candidates. The weights pass
  two registers, so these terms and the deficit update see the same weight.
- Every sum in the update then has two terms and is a carry-select sum of
  half width. A sign taken from the sum less one replaces the zero detect.
- The sums of the two candidates are kept apart, so the late choice between
  winner and runner-up selects results and does not reach the adders.
- The sums that give only a sign read a copy of the deficit registers, so
  the deficit flops drive only the sums of the next value.
- The cell credits are read one cycle early, so their compare runs beside
  the candidate checks. Only a credit return or a flush can change them in
  that cycle, and neither lets a tile exceed its credits.
- The class served is found as a one-hot mask from the classes ahead of
  each class in the turn, which depend on the last class served alone. Each
  class then has its own dispatch select, and that select is the last mux
  in front of its deficit.
- The accelerator of the check stage is also held one-hot, so its turn
  conditions are picked by an AND-OR.

The flag "positive once the quantum is added" is read by the next decision,
which adds the quantum of the next cycle. By Decision timing that quantum is
the weight one cycle younger than the one the update adds, and it sits in
the first of the two weight registers. Every flag is therefore formed from
the quantum in the first register (the next quantum), never from the one
being added:

.. list-table::
   :header-rows: 1

   * - Update
     - New deficit
     - Flag after the quantum
   * - none
     - ``d``
     - ``d + next > 0``
   * - quanta added
     - ``d + q``
     - ``d + q + next > 0``
   * - charged
     - ``d - cells``
     - ``d + next - cells > 0``
   * - quanta added and charged
     - ``d + q - cells``
     - ``d + q + next - cells > 0``
   * - lowered to the ceiling, then charged
     - ``q + 128 - cells``
     - ``q + 128 + next - cells > 0``
   * - idle, positive cleared
     - 0
     - ``next > 0``

``q + next - 1`` and ``next - 1`` are registered beside the weights. The
charge terms with ``next`` take the weight from the configuration in the
winner fetch cycle and add three operands through one carry-save row, so
the deficit update still holds a single carry chain per sum. A flag formed
from the quantum being added would go stale for one decision after every
``CLASS_WEIGHT`` write, and that decision could serve a class whose deficit
after the quantum step is not positive.

The slack arithmetic follows the same rule. The scheduler keeps its own copy
of ``now`` in a register, loaded each cycle with the port's value plus one,
so it equals ``now`` in every cycle and the subtractions start at a flop. A
checker assertion holds the copy to the port, and the register block's
checker holds the time base to one step a cycle. ``deadline - now`` is
formed in halves with the upper half for both borrows. The late flag is the
sign of a plain ``late_time - now``. The estimate is subtracted in three parts with the middle and
top parts for both borrows, which the borrows then pick. The trees rank each
entry by one unsigned number (invalid, then not saturated, then the slack
with its sign bit inverted), so each node holds a single byte-wise compare
and no stage holds more than a 16-bit chain. Saturated slacks must tie, so
the first tree level clears their key bits as it stores them and compares
the leaves with a tie term instead. The clear then runs beside that compare
and not after the slack sums, whose saturation flag comes last. Synthesis
builds each sum for the clock it sees, and that clock is relaxed when
another unit misses it, so we keep the stages short by construction rather
than by the adders it chooses.

We keep a hand-built structure only where the unit run shows that its plain
form loses the margin. Each figure below is the worst slack of ``make
pnr-synth-scheduler`` with that one piece written plainly, against 124.0 ps
for the split scheduler with every piece kept:

.. list-table::
   :header-rows: 1

   * - Piece
     - Plain form
     - Worst slack
   * - late flag from four slices for both borrows
     - one 32-bit subtraction (now used)
     - 156.9 ps
   * - local time counted in the unit from the reset value of ``now``, held twice,
       in halves with a registered carry
     - a copy loaded from ``now`` in every cycle and reset to zero
     - 79.4 ps
   * - estimate subtracted in three kept parts
     - parts not kept
     - -110.6 ps
   * - byte-wise rank compare in the trees
     - one compare
     - -79.4 ps
   * - kept sums of each candidate
     - sums not kept
     - -70.5 ps
   * - copy of the deficits for the sign sums
     - no copy
     - -9.9 ps
   * - carry-select deficit sums
     - plain sums
     - 10.9 ps
   * - three-operand charge terms through a carry-save row
     - plain sums
     - 10.2 ps

The figures for the parts not kept and the sums not kept were taken with the
plain late flag in place.

With these pieces the unit run gave 192.5 ps with the local time as its
worst start, 66.7 ps with the flush notice in the turn conditions, where the
worst path runs from the commit's stream into the copy of the deficits, and
117.7 ps on the RTL of this release, from the local time into the slack
snapshot. Figures of this unit have moved by more than
100 ps between runs of nearly the same RTL, so neither meets the 167 ps we
aim at by construction.

The trees carry the stream number alone, which keeps the load on each
node's select small. The tags and cells of the leaves pass beside the trees
in a line shared by the four classes. The root of each tree looks up the
cells of its four inputs beside its compares and registers those of the
winner and the runner-up, so the charge terms start at a register. It also
keeps both streams one-hot, and these pick the tags for the winner fetch.

The commit checks the candidates once more against the commit on
the bus and the drop flags, and the accelerator against its credits. A
decision that fails costs that accelerator one turn, and a winner that does
not fit the current cell credits makes the accelerator take nothing in that
turn, so a large tile is not passed over for ever. The late time held in the
head file (deadline minus the model's smallest estimate) keeps the late flag
to one compare.

Each class keeps a signed deficit. A class with nothing queued has a positive
deficit cleared but keeps a negative one, so it cannot shed a debt by going
idle. A positive deficit saturates just above the quantum, so a class that was
held back cannot starve the others when it returns. A turn that finds no
eligible class with a positive deficit adds the quanta whether or not it
commits, because small quanta would otherwise recover only on the turns of
the few accelerators that can take the class. Late heads of a stream that
drops late tiles, and heads whose frame has closed, are dropped without
needing an accelerator, when the queue manager signals room for a drop. The
rules and the cycle in which each input is read are given in the interface
specification, section Scheduling.

A head carries the sequence number of its frame (Frame sequencer, below)
and not the frame number. Its frame counts as closed when the sequencer shows
the context of the number's low two bits as not open, or when the number
less the stream's window start number, as an unsigned 32-bit value, is 4 or
more. A context returns while heads of its frame can still be queued, and it
can then be opened for frame ``f + 4``, or for ``f`` itself after an enable
or window restarts. The window test keeps those heads closed, because the
release that frees the context moves the window start number past the
frame's in the same cycle, and no open ever gives a number again. The
scheduler reads the window start number from its register, without the open
being written. An open that would move it is of a stream that held no
frame, whose heads all lie below the new start, and a context freed by a
release cannot open in the next cycle. The test is a pick of one of four
flags and, per stream, equality compares of the high 30 bits with the start's
and with one above them, in the snapshot stage, so no carry chain enters it. The
top-level checker counts the opens of every context, keeps the count of the
open that each tag's grant found, and asserts for every valid head that the
scheduler sees it closed exactly when its context is open for that very
open. A head can only look open again when its stream opens 2^32 - 4 frames
while it is still queued.

Dispatcher
----------

Each of the eight egress engines has five job places. Three hold the tile
being sent and the two decided tiles whose header beat has not been
presented, which is as many as the scheduler may decide. The other two hold
tiles that a flush or reset has discarded until their cells are read out.
An engine sends the header beat (the ingress header fields, tag and
generation, clipped core size) and then the payload in 128-bit beats with
``tkeep`` on the last one.
It reads cells through its slot into an egress FIFO, and starts a cell only
when the FIFO has room for all four words. Once ``acc_tvalid`` is raised it
stays raised until the handshake, except while that accelerator's
``acc_reset`` is high, when the rest of the tile is discarded.

The jobs take the places in turn, and cell read starts and word arrivals
follow that order through two pointers. Beats are loaded from the oldest job,
and from the next one once the oldest has its last beat loaded and the last
word of its last cell read. The oldest job then leaves its place in the cycle
after its last handshake, so at most one place holds a job whose header beat
was presented and not discarded. The flag that moves the loader to the next
job is a register, which keeps the job state off the load path. It is loaded
from the next state of the job that will be oldest, so it rises in the cycle
the last beat enters the output register. With ``acc_tready`` high, the next
header beat then follows the last beat of the previous tile with no idle
cycle when the words of that tile have arrived. The oldest place is also
kept as a one-hot register, and a last-beat flag beside the count of bytes
left to load, both to keep the load decision short.

A discarded job leaves the place it holds only when it is the oldest, its
discard is reported and its words have arrived. Until then it stops the
loader, so the next tile's header beat waits behind the cell reads of every
discarded job ahead of it.

The engine reports its queue (held jobs with no header beat loaded and not
discarded) and its free places. The dispatch queue room that the scheduler
reads (``queue_room``) is set while fewer than two jobs are queued, counting
the one being pushed, and a place is free beside the one that the push
takes. Every push therefore finds a free place. One flush discards at most
three jobs (the tile in progress and two queued), so after a single flush the
accelerator takes its turns at once. Only flushes that come again before the
cells of earlier discards are read out can fill all five places, and the turn
then waits for a place.

The engine checker asserts that the flag equals the state it stands for, and
that the next header beat is loaded in the cycle the last beat is taken when
no flush is near. It also asserts that during a flush every held job without
a loaded header beat is discarded, and that a discarded job leaves its place
within 20 cycles in which it waits on nothing outside the engine (cell read
starts and words, report handshakes and the tile in progress ahead of it).
For the places it asserts that a push never lands on a held place, that the
queue holds two jobs at most and never a discarded one, and that its count
matches the pushes, header beats and discards. The dispatcher checker
asserts that ``queue_room`` follows the rule above.

A header beat is loaded into the output register one cycle before it is
presented, so each engine takes the tracker's flush notice (``flush_next``)
as well as the flush itself. From the cycle of the notice on, the engine
loads no header beat and marks every job whose header beat is not loaded as
discarded. A push in those cycles is discarded too. A discarded job still
has its cells read and freed, its words are dropped at the sink, and it is
reported to the tracker. The tile whose header beat was already presented
goes on to its last beat or to ``acc_reset``.

Words of a discarded job can already sit in the FIFO behind the tile in
progress. They are never loaded, because no job is pushed until the flush
ends, and the flush does not end before ``acc_reset`` has been high, which
empties the FIFO. Until then they count against the FIFO room, so the cell
reads of the discarded jobs can wait for ``acc_reset``.

The credit counters for jobs and cells are decremented at commit and
incremented by the credit-return port. A return that would take a counter
above the advertised value is clamped and counted. During a flush the
counters read zero, returns are ignored and the limits follow ``ACC_JOBS``
and ``ACC_CELLS``. A return is registered before it is added, so one taken in
the notice cycle (``flush_next``) would land in the first cycle of the flush,
when the counters clear. It is therefore taken as falling at the flush start,
ignored and counted in ``FLUSH_CREDIT``. The counters load the limits in the
cycle after the flush ends, and the job clamp, the cell room and the limits
keep those values until the next flush, so a write while the accelerator runs
moves no bound.

The commit bus arrives late in the cycle, so its cells never enter an adder
directly. They are decoded by accelerator into a take register, and the cell
counter and the cell room take them one cycle after the commit. The job
counter still takes its credit in the commit cycle.

- The cell room register stands before the last take. The clamp is the sign
  of room plus take less return, one three-input sum of registers, and the
  room becomes that sum or zero. The return's cells are registered as zero
  when no return is taken, so the sum does not wait for the valid.
- ``ACC_STATUS`` shows the counter less the take plus the clamped return, so
  a take shows in the same cycle as its job credit and a return as before.
- The scheduler reads the counter register, which can still lack the last
  take. It reads an accelerator's counter in ``t + 8`` of a decision, when
  the previous commit of that accelerator is at least eight cycles old, so
  the take has landed.

With this structure ``make pnr-synth-dispatcher`` gives +164.4 ps, short of
the aim of 167 ps, and ``make pnr-synth-egress`` +322.2 ps. In both the worst
path runs from an engine's sink pointer through the word sink decision into
the write enable of an egress FIFO word. The sink pointer and a flag beside the sink length
keep the egress FIFO write enables off the queue order. The push entry is
kept one-hot, because each entry enable fans out to a whole job, and every
entry is read through a one-hot select of its pointer.

Tile tracker
------------

The tracker owns the tag pool, the admission arbiter and the tag state. The
pool hands out never-used tags after reset and then ended tags from a FIFO in
RAM, with a short staging buffer. The arbiter takes a tag with the request,
asks the queue manager for the cells and the sequencer for the window, and
gives the tag back when the tile is refused. A grant writes the descriptor
into each reader's own RAM copy.

The cell request goes to the queue manager from its own copy of the class
and cell count, apart from the descriptor that the tag rule reads. The late
time, the deadline less the smallest estimate of the model, is formed in
16-bit halves. Only the lower half is taken from the sequencer's answer in
its cycle, and it is registered with its borrow. The upper half, with and
without the borrow, is taken from the registered deadline in the grant
cycle, and the borrow picks one. In the
tag rule, the shared tags in use are compared with the shared total in one
three-input sum, and a take only picks which bits of the class count flip.
The tag rule reads a register copy of the class sizes of ``CLASS_TAGS``, so
a write reaches it one cycle later.

Each accelerator has a table of 16 job slots. A slot is taken at commit and
freed one cycle after the tile's tag ends, written or missing. The scheduler's
turn condition asks for a free slot, so it counts every tile the accelerator
holds. This includes a tile whose result is still being written after a flush
and a tile whose flush report has not been served yet. Both keep their slot
until the tag state ends them, also when the flush itself has ended. The
tracker's checker counts the held tiles of each accelerator from the tag
state writes, apart from the slot tables, and asserts that no commit is on
the bus for an accelerator that holds 16.

The timer keeps a wait flag, start time and generation per job slot. Each
accelerator's port time counts the cycles in which its result port was
ready. The bits that a ready flips (the trailing ones of the count and the
bit above them) are kept in a register of their own, and a ready picks
between the two next values of the count and of those bits. The late ready
therefore drives no carry chain. The
dispatcher's report of a tile's last beat starts a wait, and the writer's
report of a result header stops it. Both are matched to a slot by tag, and
the matches are registered before the generations are compared and the
table is written, so no tag compare reaches a timeout request in the same
cycle. A slot also keeps the generation of the last header seen for its tag,
and a start for that generation starts no wait. This covers an accelerator
that presents its result before it takes the tile's last beat.

A sweep reads one slot of every accelerator per cycle, so each slot is read
once in 16 cycles, and compares its elapsed port time with ``TIMEOUT`` in
16-bit halves over four register stages. An expired slot is flagged until
its request is raised. Each accelerator picks its lowest flagged slot into a
register and raises it in the next cycle into a queue of two requests for
the tag state port, from registered flags only. The start, stop or release
that reaches the wait table at the picked slot in the cycle of the request
is found with the pick one cycle earlier, from the tag matches before their
registers and from the wait flag and generation that the slot will hold.
A slot restarted, answered for the waited generation, or released (a flush,
or a slot freed and taken again) in that cycle therefore raises no request,
and its flag is cleared. A header or release that is matched only in the
cycle of the request is not seen there, and the request then loses its
compare-and-set.

A header that stops a wait also drops the slot from every stage of the sweep
and clears its expiry flag. The sweep reads port time two cycles late and
needs six more cycles to raise a request, so a header taken up to five
cycles after the wait reached ``TIMEOUT`` still raises no request. A header
taken later meets the raised request at the tag state port, where the first
of the two to be served wins.

The tag state port serves one request per cycle. Its requester queues and
round robin form a module of their own, beside the read and compare stages. Commits always go first.
Every other request is chosen one cycle ahead into a registered turn, so
that no ready to another unit depends on the round robin. A turn goes only to
a requester whose request is raised in the cycle of the choice. Timeouts come
first, round robin over the accelerators, then flush reports and result
checks, then the grants and the other requests, which take turns. A requester is not chosen
for the cycle after it was served. The round robin is two priority picks,
one over the requesters at and above the pointer and one over all, and the
first pick wins when it finds one. Result checks wait in a queue of two
whose ready is a register, because the writer's result port takes a header
in the cycle its check is accepted. The time to act on a timeout is
derived in the interface specification, section Timeouts.

The port reads the tag state in one cycle and compares and writes it in the
next. A RAM read in the cycle of a write to the same tag returns the old
record, so the compare stage takes the record of the previous cycle's write
when the tags match. The two tags are compared as the request moves from the
read stage to the compare stage, so no tag compare sits in front of the
record pick. A flag per tag tells whether its record was ever written, and a
tag never written reads as free. The flag is set one cycle after the record
write, from registers, because the write enable comes from the compare of
the record and would otherwise drive the enable of all 1,024 flags. A read in
that cycle takes the flag from the held write. Requests for one tag in back-to-back cycles therefore
see each other's writes, and no request waits for a pending write.

A flush report waits while a check of its accelerator is in the check queue
or offered by the writer and not yet accepted. The writer takes no header of
an accelerator in a flush, so such a check had its header taken before the
flush started. It finds the tile as it was before the flush, and the flush
report then abandons a result being written. The accelerators of the checks
in flight are kept in an 8-bit register, which holds the queue after the
cycle's push and pop and the check offered in that cycle, so the block adds
only a select to the turn. A flush turn is not chosen while its accelerator's
bit is set, and a flush turn held through a commit is dropped when the bit
is set, so that the check can take the next turn. A check first offered in
the cycle of a report is not in the register. Its header was taken after the
start of that report's flush, because a report is queued no sooner than three
cycles after its flush starts.

Flush reports and checks take turns while both wait. After a flush report is
served, the next of the two turns goes to a check when one is queued, and
grants still get every other cycle. A queued check therefore waits for at
most one flush report per check ahead of it. A flush report waits for one
check per report served before it, and for the checks of its own
accelerator in flight, at most three.

A timeout is accepted for a tile that is dispatched or sent with the wait's
generation, because the wait starts at the handshake of the last beat while
its report may still wait for the port. A report that arrives after the
timeout finds the tile timed out and changes nothing.

The reports of the accelerator port count nothing in ``CAS_LOST``. A last-beat
report sets a dispatched tile of its generation to sent. A discard ends a
tile only while it is dispatched to that accelerator, because a discarded
tile never had its last beat taken. Either report changes nothing when the
tile has already been taken on by its result, a timeout or a flush, or when
its tag has gone to a new tile.

An accelerator is flushed when its ``acc_error`` rises, when ``acc_reset``
rises outside a flush, and on a register flush. Every flush includes a reset
of the accelerator. The tracker raises ``acc_reset_req`` until it sees
``acc_reset`` high, and the flush ends only after ``acc_reset`` is low again,
``acc_error`` is low and the accelerator is enabled. During the flush the
accelerator takes no decisions, its queued jobs are reclaimed, and every
occupied job slot ends missing. A result in progress is abandoned. The writer
issues no more of its bursts, and its tag ends once the B of its last issued
burst returns. After the fabric's reset every accelerator starts in a flush,
so no accelerator gets a tile before it has been reset once.

A cause is registered into ``flush_next``, and the flush starts in the next
cycle, the second after the cause. A cause in the notice cycle joins the
flush, and an ``acc_reset`` seen in the cause or notice cycle counts for the
handshake, which raises ``acc_reset_req`` with the flush. The scheduler reads
its turn conditions in ``t + 9``, one cycle before its commit is on the bus,
and takes ``flush_next`` as a closed turn. A flag per accelerator, cleared at
its turn, records any cycle of a flush or its notice since then, so a flush
that starts and ends inside the ten cycles of a decision also closes it. No
commit is therefore on the bus in any cycle of a flush, and no tile decided
before a flush start is sent after it. A commit in the notice cycle allocates its job slot
before the flush starts, so the flush ends that tile too. The egress engine
uses the same notice to stop header beats (Dispatcher). A queued job that the
engine discards is thus ended missing by the flush report of its slot, and
the engine's discard report for it then finds the tag ended and counts in
``CAS_LOST``, or the other way round.

Result writer
-------------

A shared admission stage takes one result start per cycle. It checks the tag
with the tracker and the frame with the sequencer, which counts the write in
flight in the same step, and loads the tile's geometry. The frame check does
not wait for the tag check. A result whose frame check was accepted and whose
tag check was refused is discarded as stale, and it still sends a tile outcome
that releases its write in flight and sets no bitmap bit, so a frame whose
tile timed out closes and gets its record as usual. A row engine per port
drops the halo rows and columns, rotates the bytes to the destination
alignment and fills a burst buffer with 32-byte beats and strobes. A burst
stops at 16 beats, at a 4 KB boundary and at the end of the row. The
destination of pixel (x, y) is the surface base plus ``(frame mod 4)`` buffer
pitches, plus ``y`` strides, plus ``x`` pixels.

The admission's round robin over the headers is registered. It picks among
the ports that present a header and were not taken, so a header is taken no
sooner than the cycle after it is first presented. The port's ``res_tready``
stays low in that first cycle, which the specification allows. A flush or the
accelerator's reset can withdraw a header in the cycle of its pick, so a
picked port is only taken while it still presents its header out of a flush.
The next pick is made for both outcomes of the current check and selected by
whether the check is free.

The geometry is formed in seven register stages after the descriptor read:

- the descriptor itself, registered before the configuration select behind it
- the stream's and level's configuration
- the grid products and the pixels left of the tile, the latter as a sum word
  and a carry word
- the partial products of the row offset and of the column offset in bytes,
  each reduced by a tree of carry-save adders
- the row origin as one sum word and one carry word
- the low and then the high half of the final sum

No stage holds more than one carry chain, and none of 40 bits. The row engines
step the row address through 12-bit carry-select halves and add the carry into
the high bits at the following row, so that their increment starts from a
flop.

A row engine is built from three parts: the row position with its beat
decode and lane masks, the port control with the packet state, flushes,
timeouts and the tile outcome, and the port queue. The emit decision, burst
formation and the room check stay in the row engine itself.

The row engine works in two stages:

- In the cycle in which it takes a beat, it decides which output beats the
  beat closes and which it leaves open. Everything it reads there is a
  flop. Whether the beat holds core bytes, which output beats they reach,
  the row end and the next row's address are registered when the position
  moves, one beat ahead.
- In the next cycle, burst formation counts the emitted beat into its burst
  and pushes a complete burst, a cut burst or a tile end token into the
  port queue. In the same cycle the data stage rotates the input bytes
  through a one-hot select per lane and forms the strobes and bytes of the
  emitted beat and of the open one. The lane masks that it needs are formed
  from the position registers of the taken beat.

The room check that gates a take is a register. It counts the beat written
and the push staged in the cycle before, but a buffer read or a queue pop of
that cycle frees its slot for the room check one cycle later. A port's
``res_tready`` can therefore stay low one cycle longer than the free slots
alone would need, which the specification allows. Bursts reach the port
queue and the issue stage in the same cycles as with a combinational check.

A flush counts the result in progress in ``FLUSH_RESULT`` when it starts,
except a result that the tracker refused, which counts in ``STALE_RESULT``
alone. A result whose tag and frame checks are still open at the flush start
is counted when they are answered, in the cycle of its decision.

A port takes no beat while its ``acc_reset`` is high, and no further beat of
a packet that the reset has cut. A cut packet that waits for its decision
or its token goes idle after them, without the discard state in between. A
cut packet in ``PORT_ROWS``
holds ``res_tready`` low until the flush that the reset causes cuts it at
its start and counts it. The next beat is therefore taken as a header.

The burst buffer counts a beat in the cycle of the decision, but writes its
RAM two cycles later, once the data stage has delivered the bytes and they
have been registered again in front of the macro. A burst is read no sooner
than three cycles after the decision on its last beat, one cycle after that
write.

One issue stage arbitrates complete bursts of the eight ports and the
sequencer's record writes, sends AW and then W, and pushes each burst into a
64-entry outstanding FIFO. B responses come back in order on the single ID.
While ``CTRL.DRAIN`` is set no new burst starts. When the B of a tile's last
burst returns, the tile ends written, unless a burst had an error response,
the result flagged an error, its length was wrong, or it was abandoned.

The port queue holds eight entries. Its head is read from the storage at the
read pointer, so a pop only moves the pointer. The head's token flag, and the
kill flag of the head's packet, are held in registers of their own. The kill
flag register takes the flag of the next cycle's head under the next cycle's
kill flags, so a kill set in the cycle in which its packet reaches the head
is seen at once. A port's pop is formed from its own head, the grant
conditions and its bit of the one-hot pick, so no port's head depends on
another port's queue in the same cycle.

The round robin of the issue stage is registered. Its one-hot pick is
granted in the next cycle if that source still requests, and the next pick
is made from both possible bases, selected by the grant. When no source can
go, the pick is placed on a burst that only waits for the outstanding limit,
so that a B that frees a place is followed by an AW one cycle later, as
without the register. A burst, token or record therefore reaches the
outstanding FIFO one cycle later than the request alone would allow. We
register the writer's event pulses once before counting them, so its
counters move two cycles after the event.

Frame sequencer
---------------

Context ``stream * 4 + (frame mod 4)`` holds one frame of one stream and
selects the frame's surface buffer. Each stream has a window of up to four
frames from its oldest held frame. A tile past the newest open frame opens
every frame up to its own, each with deadline ``now + BUDGET`` and the
stream's expected tile count. A stream that holds no context restarts its
window. A tile up to three frames after the last one opened opens the frames
in between, and a tile further on opens its own frame only and counts a
skip, so a stream that fell behind is never locked out. The first tile after
a stream is enabled opens its own frame.

Every opened frame also gets a 32-bit sequence number, which tells the
frames of one number apart over time. Each stream keeps the number of its
next frame and of its window start. An open of frame ``f`` numbers it as the
next frame's number plus ``(f - next) mod 4``, the frames opened in between
take the numbers up to it, and the next frame's number moves to one past it.
A restart or the first open after an enable thus skips at most three
numbers, and a number never repeats, while its low two bits always equal
those of the frame and name the same context. The window answer carries the
number to the tracker, which hands it to the ready lists and the result
writer with the tile's grant. The scheduler's closed test and the result
frame check use the number, and the window rules and records keep to frame
numbers, which are unambiguous within a window.

The unit is built from four modules around its top, which holds the context
and stream registers and their updates:

.. list-table::
   :header-rows: 1

   * - Module
     - Contents
   * - ``ytd_frame_sequencer_window``
     - window check, window answer, open write stage and open deadline
   * - ``ytd_frame_sequencer_outcome``
     - result frame check, tile bitmap RAM, tile outcome stages and the
       bitmap word flags
   * - ``ytd_frame_sequencer_sweep``
     - deadline and release sweep
   * - ``ytd_frame_sequencer_records``
     - record pick and fetch, bitmap copy, record engine and the FIFO of
       records waiting for their B

Window check
~~~~~~~~~~~~

The window check answers in the cycle after the request. The request's
stream picks its registered state before the check, so that the late request
frame drives few loads. Each stream forms the parts of its state that do not
depend on the request ahead of the pick (its next frame's high bits plus one
and minus one, whether it holds frames and how many). The pick leaves out
the lowest stream bit, the two streams that remain are checked in parallel,
and the lowest bit then picks one answer. The pending open is checked beside
them for its own stream. We use equality compares of the high frame bits
against the stream's next frame, that value plus one and minus one, and a
comparator tree for the sign, because a subtract of the late request frame
did not fit in front of the opens. The window start enters only through the
number of frames held, which is 1 to 4 while a stream holds any. The
picked view is registered as flags (old, ahead, closed, opens its own
frame), and the answer's status and deadline are formed from these
registers.

An open is written into its contexts and into the stream's next frame and
window start one cycle after the request, from registers, because the
decision comes too late in its cycle to enable the wide context registers.
The open write stage holds the slot mask of the open, and a pending open is
a non-zero mask. The stream's started flag is set at the end of the write
cycle if the stream was enabled in both cycles. In the cycle of that write:

- A request of the same stream is checked against the pending open instead
  of the stream's registers, with the window start as the registers hold it
  when the stream already held frames, since a release may move it.
- The open writes the window start only when the stream held no frame at
  the request, where the window restarts at the first frame opened. No
  release can meet that write, because the stream holds no context. On a
  stream that held frames only a release moves the window start, so a
  release in the request cycle or in the write cycle is kept. The checker
  asserts that a restart and a release of one stream never fall in one
  cycle.
- The window answer and a result frame check take a context whose open is
  pending as open, and the answer gives the pending deadline.
- The busy contexts and window starts of the status show the pending open,
  so nothing changes at the ports.
- Tile outcomes and the deadline sweep treat a context as opened in the
  cycle in which it is written. A sweep that reads the context in that
  cycle still reads the old deadline, and it counts the open as one made
  since its read, so its act leaves the new frame alone.

The open deadline ``now + BUDGET`` is added in 4-bit parts with both sums of
each part registered, and the carries pick the parts after the register.
The carries into the parts come from a three-level prefix tree over the
registered carry outs, so the answer's deadline comes through that tree, one
carry pick and one more mux after its registers. The tracker subtracts it
from its late time in the same cycle.

Frame checks, tile outcomes and bitmaps
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Each context compares the high 30 bits of its frame's sequence number for a
result frame check. The result is registered one-hot by context
(``check_counted``), the answer's ``ok`` is the OR of these flops, and the
check is counted into its context's writes in flight at the end of the
answer cycle. The number of a check comes from
the writer's descriptor RAM late in its cycle, and neither the 128 counters
nor a 128-input OR fit behind it.

Each context has a 1,024-bit bitmap in a 1R1W RAM of 4,096 by 32 bits,
updated by read-modify-write with forwarding and cleared at open through
per-word valid flags. The 4,096 flags are flops cleared by the unit's
reset, which adds no cycle after the reset at any port. A written tile sets
its bit and counts only on a 0 to 1 change, one cycle after its bit test.
The outcome's context reads its written and expected counts into registers
in the cycle of the outcome, beside the RAM read. The full test in the next
cycle adds to the written count read the tiles of the same context counted
since, one at the end of the read cycle and one at the end of the test
cycle, so it needs no 128-way select.
A frame closes when its written count reaches the expected count, or when
its deadline plus the stream's grace has passed, found by a sweep that
visits each context once every 128 cycles. The sweep reads a context, takes
the time difference in two halves and acts three cycles after the read.
The act is dropped when an open of the context was written in the read
cycle or in any cycle up to the one before the act, since the frame read is
then not the frame held. An open written in the act cycle meets a context
that is still free, which the act never closes. The act closes a context
only if its state flop shows it open in the act cycle, and a close by the
last tile in the same cycle takes priority. A frame therefore closes once,
and its reason and close time are those of its first close. A last tile
whose close falls in or before the act cycle is recorded as complete with
its own close time. The checker asserts that a closed context keeps its
reason and close time until it is freed.

Records
~~~~~~~

A closing frame refuses new tiles and results. A context is quiet when it is
closing, has no write in flight, and has neither a written tile nor a check
counted in the current cycle. It writes its record once it is quiet, it is
the stream's oldest unrecorded frame, and the ring has room. The record is
fetched in steps that each end in a register, so no 128-way select of
context fields feeds a register in one cycle. For a context that becomes
quiet in cycle ``q``:

.. list-table::
   :header-rows: 1

   * - Cycle
     - Step
     - Registered at its end
   * - ``q``
     - candidate of each stream, ring room
     - ready and stall flag per stream
   * - ``q + 1``
     - round robin over the ready streams, from the stream after the one
       started last
     - picked stream
   * - ``q + 2``
     - stream step: the four contexts of the picked stream through a 32-way
       select, and the stream's oldest unrecorded frame, ring base and ring
       slot
     - close time, expected and written count and reason of four contexts
   * - ``q + 3``
     - slot step: one of the four by the low bits of the frame
     - record header, record context
   * - ``q + 4`` or later
     - record start, once the engine is idle
     - context to writing, stream's record frame and ring issue index on

No pick is made while a picked stream, a stream step or a fetched record is
pending, nor in the cycle after a start, because the ready flags are then
one cycle old. The next record is fetched while the engine reads or sends
the current one, so the added steps cost time only when the engine is idle.
The engine reads the bitmap copy for eight cycles and presents the record
11 cycles after its start unless every outstanding record slot is taken.
The record goes through the writer's issue stage. When its B returns, the
ring write index advances and the stream's interrupt bit is set. The same
sweep returns a context, and with it the surface buffer, once software has
moved the ring read index past its record. A full ring holds back that
stream's records only. Tiles of the frame can still be queued when its
context returns. No later use of the context comes from them: a drop frees
cells and a tag only, and a dispatched tile's result is checked by its
frame's sequence number, so it is discarded once the frame has closed, also
when the context holds the same frame number again. The window start number
and the closed flags of ``ytd_status_if`` tell the scheduler that their frame
has returned (Scheduler, above).

The fetch reads the context's fields up to three cycles after they were
found quiet, which is safe because a quiet context stays quiet, with the
same fields, until its record starts:

- Only a free context is opened, and only an open one is closed by the
  sweep.
- A frame check is accepted only on an open context or on one whose open
  is being written. A check accepted in the cycle of the close is counted in
  the next cycle, and ``check_counted`` keeps the context from quiet in that
  cycle.
- A tile outcome needs a write in flight. The last outcome's count lands one
  cycle after its write in flight is released, and the context is not quiet
  in that cycle either.

The sequencer's checker asserts that a quiet context stays quiet until its
record starts and that the stream step reads the fields that the context
holds. ``test_check_in_close_cycle`` in the sequencer testbench puts a
check in each cycle around the close by the last tile and by the deadline.

Every context field is a flop. The close time and the reason are written at
the close, and a tile close and a deadline close of two contexts can fall in
the same cycle, which a register file with one write port cannot take.

.. list-table::
   :header-rows: 1

   * - Field
     - Written
     - Read
   * - state
     - open, close, record start, record B, release
     - every cycle by the window check, frame checks, quiet flags and status
   * - frame
     - open
     - every cycle by each context's frame check, the sweep
   * - deadline
     - open
     - window answer, sweep
   * - expected count
     - open
     - tile outcome read stage, record stream step
   * - written count
     - open, written tile
     - tile outcome read stage, record stream step
   * - writes in flight
     - open, counted check, tile outcome
     - quiet flag of its own context
   * - close time, reason
     - close
     - record stream step
   * - record index
     - record start
     - sweep

Registers
---------

The APB4 slave completes each access in three cycles, with ``pready`` in
the third. An APB requester that is not reset with the fabric can keep
``psel`` and ``penable`` high across ``rst_n``. The first cycle after reset
therefore takes ``psel`` as a setup phase whatever ``penable`` shows, so such
an access completes with ``pready`` in the third cycle after reset.
Configuration sits in flops and reaches the units through the
configuration interface. The block is split into modules, which share the
register offsets and the decode of the package ``ytd_regs_pkg``:

.. list-table::
   :header-rows: 1

   * - Module
     - Holds
   * - ``ytd_regs_access``
     - setup and access stages, read words, write check, merged words, write
       apply stage, and the counters with their read port
   * - ``ytd_regs_config``
     - global, class, accelerator, estimate, stream and level flops,
       interrupt status and flush requests
   * - ``ytd_regs_tables``
     - level tile counts and bases, the tile limit flag of each level, and
       the smallest estimate per model

The top holds the time base and drives the configuration interface. The
access is pipelined as follows:

- The setup edge registers the address and its decode. The small groups
  (global, class, accelerator, estimate) also register their read word
  there, from ``paddr``. These words follow ``paddr`` outside an access and
  hold from the setup edge, so ``psel`` is not on their load enable.
- The stream and level groups hold most of the configuration. Their whole
  read mux runs in the access cycle from a registered copy of the address,
  and ``prdata`` is registered at the end of that cycle.
- The access cycle also checks a write (mapping, locked stream registers,
  the tile limit on ``ENABLE``) and merges its bytes. The checked write is
  registered and applied one cycle later, at the end of the cycle with
  ``pready``, which keeps the check off the load enables of the
  configuration flops. The next access reads at its setup edge, one cycle
  later at the earliest, so it sees the write.
- A ``LEVEL_GRID`` write passes its grid to the tile counts from the access
  cycle, not from the apply stage, so the counts settle before the next
  access can check ``ENABLE``.
- The tile limit of that check is compared beside each running total and
  held as one flag per level, so the write check reads a flag of the stream
  and not a wide total.

  access can check ``ENABLE``. Only a write that passes the mapping and
  lock checks reaches them, with its bytes merged by ``pstrb``, so a refused
  write changes neither a tile count nor a ``LEVEL_BASE``.
- ``STATUS.AXI_IDLE`` is formed from flops of the write master (the AW
  register, the write job queue, the W buffer and the outstanding count)
  and registered at the setup edge of the read. A burst granted by the issue
  stage in cycle c has its AW presented from c + 1. A ``DRAIN`` write with
  ``pready`` in cycle c is applied at the end of c, so a grant in c is the
  last one, and the earliest read after the write has its setup in c + 1,
  where that AW already clears ``AXI_IDLE``.

Counters are 32 bits, wrapping and cleared only by reset. The events come
from registers in the other units and arrive after the port delay, so each
counter adds them two sources at a time in the first cycle and sums the
parts from flops in the second. With this and the tile limit flags, ``make
pnr-synth-regs`` gives a worst slack of 117.9 ps with ``rst_n`` timed, from
``paddr`` into the counter read. The interrupt
status is write-one-to-clear, and a set from hardware in the cycle of a
clear wins. An unmapped address gets ``PSLVERR``, as does a write to a
stream's locked registers while the stream is enabled.

The memory system is not reset with the fabric. Either the interconnect port
of the write master is reset together with the fabric, or software sets
``CTRL.DRAIN`` and waits for ``STATUS.AXI_IDLE`` before the reset, so that
no burst is cut in half.

Budgets
-------

These are design figures, not results. The ingress rate is measured by
``test_r10_throughput`` under ``make test``, and timing by ``make synth``.

.. list-table::
   :header-rows: 1

   * - Item
     - Figure
     - Basis
   * - ingress
     - 64 bytes per cycle, 38.4 GB/s
     - four ports of 16 bytes, the header beat is the only overhead (0.4 %
       at 4 KiB)
   * - cell banks
     - 192 of 256 bytes per cycle
     - four writers and eight readers of 16 bytes on sixteen banks
   * - free lists
     - one pop per quarter every four cycles
     - writers on slots 0, 4, 8 and 12
   * - egress
     - 128 bytes per cycle
     - eight engines of 16 bytes, twice the ingress rate
   * - write master
     - 32 bytes per cycle
     - 64 bursts over 300 cycles of latency need 150 bytes per burst on
       average. Rows under that are latency bound at ``64 * row / 300``
       bytes per cycle, 27 at 128-byte rows
   * - scheduler
     - one decision per cycle
     - one decision per accelerator in the pipeline, a turn about every ten
       cycles, against one 4 KiB tile every 64 cycles at line rate
   * - sweeps
     - 128 cycles
     - 128 contexts and 128 job slots, one per cycle
   * - tiles per frame
     - 1,024
     - a 3840 x 2160 stream with 128-pixel tiles over four levels needs
       about 700
   * - timing
     - 1,667 ps per stage
     - one 32-bit add or one comparator level per stage, registered RAM
       outputs, the 16-to-1 bank rotation over two stages

Verification
------------

The reference model and the tests are written from the interface
specification, and where they disagree with the RTL the specification
decides which one is fixed. The testbench is cocotb 2.1 with pyuvm. It runs
on Verilator, which also measures line and branch coverage, and on the
simulator. cocotbext-axi drives the streams and an AXI RAM with random
latency, and cocotbext-apb the registers. One transaction-level model
computes the legal dispatch set at each decision, the completion records and
the expected surfaces, built with NumPy by cropping and placing each tile's
result. Accelerator models take tiles under credits, follow the reset
handshake and return a deterministic function of each tile after random
latency, out of order and now and then with an error.

Only the hardest units get a bench of their own: the cell buffer with the
queue manager, the result writer, and later the scheduler. The bound
checkers on handshakes, FIFOs and invariants are on in every test. The
accelerator link (credits, out-of-order results, timeout, flush and tag
reuse) is a protocol whose rules are a main job of the block. It is
model-checked with a small Murphi model of the link messages, and later one
of the scheduler pipeline, under ``make model`` outside CI. The tests, cover
points and planned cases are listed in the test plan.
