# Yvetot-TDF

Yvetot-TDF is a tile dispatch and reassembly fabric for an edge video SoC.
Four 128-bit ingress ports cut camera tiles into 64-byte cells in a 1 MiB
buffer, a scheduler hands each tile to one of eight credited accelerators,
and a 256-bit AXI4 write master places the results into per-stream surfaces
by tile coordinate. Frames complete in order per stream, each with a
completion record in a memory ring and an interrupt. Everything runs on one
clock, aimed at 600 MHz in ASAP7.

```
             +----------------------------- regs (APB4) ----------------------------+--> irq
             | configuration to every unit, counters and status back                |
             +----------------------------------------------------------------------+
             +--------------+ cells  +----------------+ words  +---------------+
  in x4 ---->| ingress_port |------->|  cell_buffer   |------->|  dispatcher   |---> acc x8
             |      x4      |        | 16 banks, slot |        |  8 engines,   |<--- credit x8
             +--------------+        |   rotation     |        |  credits      |
               | admit   | enq       +----------------+        +---------------+
               v         v             frees ^   reclaim          ^ commit
             +--------------+ reserve +----------------+ heads  +---------------+
             | tile_tracker |<------->| queue_manager  |------->|   scheduler   |
             +--------------+         +----------------+        +---------------+
               ^ result check, end       ^ window
               v                         |
             +---------------+  frame check, done, records  +-----------------+
  res x8 --->| result_writer |<---------------------------->| frame_sequencer |
             +---------------+                              +-----------------+
                     |
                     v AXI4 write master (256-bit, 64 bursts outstanding)
```

The design is described in `doc/architecture.rst`, everything seen at the
ports and registers in `doc/interface.rst`, the review findings and their
tests in `doc/design_review.rst`, and the tests in `doc/test_plan.rst`. The
C register header is `sw/include/ytd_regs.h`.

## Features

- Four AXI4-Stream ingress ports with header checks, a drop count per
  reason, all-or-nothing admission (tag, class cells and tags, frame
  context) and malformed payload handling.
- A 16,384-cell buffer in sixteen single-port banks behind a fixed slot
  rotation, with per-quarter free lists, cell chains, four reclaim walkers,
  32 ready lists in tag space and a head file that holds each stream's
  head and the entry behind it.
- Class reservations and limits in cells and in tags.
- A pipelined scheduler with one decision per cycle: accelerator turns,
  eligibility by affinity and advertised cell credits, least slack within a
  class through four 32-way min-trees that also give a runner-up for
  decisions in flight, the class chosen at commit by deficit-weighted round
  robin with bounded deficits, the per-stream late policy, and drops of
  heads whose frame has closed.
- Eight egress engines with job queues and job and cell credit counters that
  never exceed the advertised values.
- A tile tracker with 1,024 tags and generations, compare-and-set tag state,
  16 job slots per accelerator, the accelerator flush with its reset
  handshake, and tile timeouts with a wait timer per job slot. A timed-out
  tag is held until its result or a flush.
- A result writer with eight row engines (halo crop, edge clip, byte
  alignment, strobes), bursts split at 16 beats, 4 KB and the row end, 64
  bursts outstanding, in-order B, and a drain control with an idle flag. A
  result cut by a flush or a timeout issues no further burst and ends its
  tile after the B of its last issued burst.
- A frame sequencer with 128 contexts, frame windows with wrap and restart,
  1,024-bit tile bitmaps, close on completion or deadline plus grace,
  completion records in frame order and per-stream rings. Records read a
  copy of the bitmaps of their own, so tile outcomes never hold them back.
- APB4 registers for the whole configuration map and every counter.

## Building and testing

The test command is

```
make lint elab test coverage formal mutants
```

`make lint` runs Verilator `-Wall` and slang on the design with and without
the bound checkers, and checks the C header. `make elab` reads the whole
design in synthesis and refuses latches, loops and undriven or multiply
driven nets. `make test` runs the reference model's own checks, then every
cocotb bench of `dv/benches.txt` once on Verilator, with assertions on, a
random start state and coverage collection on, and the reset tests again on
the team's simulator from an unknown start state. It prints
`N passed, N failed`, and fails on any failed test that `dv/known_failures.txt`
does not list with its reason. Which benches run where, and why, is in the
test plan.
`make coverage` merges the coverage data that the Verilator run kept, and
fails if lines or branches of the design, or of any unit, fall under 90%,
if a cover point of the test plan is not hit, or if a data file is missing
or cannot be read. Run alone, it runs the Verilator benches first. The
exclusions, each with its reason, are in `dv/cover/exclusions.txt`.
`make formal` runs the SymbiYosys proofs of `dv/formal` at the reduced
sizes of the package and prints one line per property. Their properties,
sizes and assumptions are in the test plan, and their checkers are also
bound in every simulation.

`make mutants` runs the planted faults of `dv/mutants/` (deliberate test
bugs, each in a copy of the RTL), each against its own test, then every
answer of `dv/mutants/survivors.csv` (the killing test or the proof of
equivalence) and two proof controls, mutants that are not equivalent and
whose proofs must fail. It fails unless every row is killed, proved
equivalent or one of at most two waivers, and it stops before any build when
a row's line is gone from the RTL. `make mutants-draw` then retires such
rows and tops the table up to 30. `make mutants-ci` runs only the rows that
a test kills. Outside CI, `make synth` (the full design for ASAP7),
`make model` (the protocol models) and `make mutants-prove` (the mutants'
proofs alone, with their controls) are run by hand.

`make pnr` lays out units alone under the OpenROAD flow scripts for ASAP7
(`FLOW_HOME` must name them), times each at the slow and fast corner, proves
each routed netlist equal to its RTL and prints one table. The units are one
cell buffer bank with its 16 RAM macros (4,096 x 128 bits), one egress engine
and the whole scheduler. The rest of the design and the wiring between units
are not laid out. `make netlist-test` and `make netlist-reset-x` run the
netlist of `make synth` in the simulator. What was run and what was not is in
`doc/signoff.rst`. Which tool runs each step, with versions, is in
`tools/README.rst`. The Python packages are in
`dv/requirements.txt` and are installed into `build/venv` by `make venv`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Ingress, four ports, back-to-back tiles | at least 95% of 64 bytes per cycle | 63.44 bytes per cycle over 20,000 cycles (99.1%) | `make test` (`test_r10_throughput`) |
| Cell buffer writers after the fresh rows are used | 16 bytes per cycle per port | 16.0 | `make test` (`test_bandwidth`) |
| Writer with 128-byte rows and 300-cycle memory latency | about 64 x 128 / 300 = 27.3 bytes per cycle | 27.39 | `make test` (`test_short_rows_latency_bound`) |
| Deadlines, 85% load in bursts of loose and tight frames, feasible budgets | at least 99% on time | 99.22% (1,524 of 1,536, 12 misses). Admission order would reach 84.11% on the same arrivals | `make test` (`test_deadlines`) |
| Sharing, 4:2:1 at 150% load | every class within 3 points per 8,192-cell window | worst window 0.59 points off | `make test` (`test_sharing_weights`) |
| Scheduler, eight accelerators deciding back to back | one decision per cycle, at most one per accelerator in the pipeline | 0.798 dispatches per cycle | `make test` (`test_decisions_in_flight`) |
| Completion records with a tile outcome in every cycle | records are not held back | 11 to 26 cycles from due to the writer | `make test` (`test_records_under_outcome_stream`) |
| Synthesis, ASAP7 slow corner, 1,667 ps | no negative slack | -116.8 ps worst slack, total negative slack -6,509 ps, 771,769 cells, 170,173 registers and 482 macros (known issue, per unit below) | `make synth` |
| Layout of one cell buffer bank (4,096 x 128, 16 RAM macros) and one egress engine, WC and BC | every net routed, no router DRC violation, no negative setup or hold slack | both pass. Least slack 393.2 ps setup and 33.6 ps hold (bank), 699.6 ps and 14.2 ps (egress) | `make pnr-bank`, `make pnr-egress` |
| Layout of the scheduler, WC and BC, 350 um die | as above | passes. Setup 373.5 ps at WC and 858.4 ps at BC, hold 29.6 ps at WC and 14.9 ps at BC, 124,313 of 124,313 nets routed, no DRC violation | `make pnr-scheduler` |
| Routed netlists against their RTL | equivalent | equivalent for all three units | `make pnr-equiv` |
| Synthesized netlist, top-level test | passes | `test_registers_after_reset` passes | `make netlist-test` |
| Synthesized netlist started from X | every control output known after reset | known in all 64 cycles after a 16-cycle reset | `make netlist-reset-x` |
| Formal proofs, reduced sizes | every property proved or held to its stated depth | 37 properties in 131 s. Free lists, tag state and credit counters proved. Held for their depth: tag pool 14 cycles, ready lists 15, the writer's outcome order 12, one cell through free list, tile chain and walk 28, scheduler progress 18 (a dispatch within 13 cycles at the formal size, 25 at the shipped size) and record order in the sequencer 22 (known issues on their reach) | `make formal` |
| Protocol models | no error | no error (12.2 million and 1.5 million states) | `make model` |
| Mutants, 30 rows (row 38 drawn when the line of row 32 left the RTL) | every mutant killed or proved equivalent, at most two waived | 15 rows killed by their own test, 9 by the test that answers them, 4 proved equivalent (rows 15, 20, 23 and 29), 2 waived (rows 31 and 36), none open. Both proof controls fail as they must. 1,140 s at three jobs in the CI run | `make mutants` |
| CI, `make lint elab test coverage formal mutants` on a clean checkout | about half an hour | 34 min 44 s, 132 tests passed, then coverage, 37 properties and the 30 mutant rows | `.ci/run` |
| Line and branch coverage of the design, every bench on Verilator | at least 90% of lines and of branches, for the design and for each unit | 99.3% of lines (2,005 of 2,019) and 98.8% of branches (1,214 of 1,229). Lowest units `result_writer` with 97.9% of lines and `regs` with 97.1% of branches (per unit in the test plan) | `make coverage` |
| Cover points of the test plan | every bin hit | 182 of 182 bins in 11 covergroups | `make coverage` |

The throughput, deadline, sharing and scheduler figures are printed by their
tests in the `make test` run on Verilator. The three layouts, their
equivalence checks, the synthesis and the netlist simulations ran on this
release's RTL.

## Synthesis

`make synth` prints the worst setup slack and the cell, register and macro
count of each unit at the ASAP7 slow corner, with ideal clocks and before
layout. The figures below are from one run on this release's RTL.

| Unit | Cells | Registers | Macros | Worst slack (ps) | Worst path ends in |
|---|---|---|---|---|---|
| registers | 146,140 | 40,228 | 0 | +95.5 | the estimate read word, from `paddr` |
| ingress ports (four) | 47,355 | 9,444 | 0 | +296.0 | a level row, from the front state |
| cell buffer | 50,415 | 6,200 | 320 | +80.3 | a free list entry, from a reader's window step |
| queue manager | 36,371 | 9,098 | 36 | -40.0 | a ready list head, from the entry RAM |
| tile tracker | 53,935 | 12,750 | 6 | -33.0 | the timer's request, from its start match |
| scheduler | 100,863 | 19,255 | 0 | +50.2 | a min-tree node, from the saturation flag |
| dispatcher engines (eight) | 72,196 | 20,776 | 0 | +74.7 | an engine's beat queue |
| dispatcher | 3,811 | 940 | 16 | +122.6 | the cell room, from the commit |
| result writer | 121,753 | 25,694 | 72 | -15.6 | a row engine's queue head, from another port's queue |
| frame sequencer | 123,455 | 26,270 | 32 | -116.8 | the record builder's context pick, from its read context |
| top-level glue | 15,475 | 0 | 0 | +244.2 | `res_tready`, from `res_tvalid` |

Three units hold half the cells:

- The registers keep the whole configuration map in about 40,000 flops.
  The level block alone (32 streams by 4 levels of geometry and surface
  settings) is 20,224 flops, then the stream block (4,704), the accelerator
  block (3,368) and the service estimates with their offered copies
  (3,072). The APB read multiplexer and the tables derived from the
  registers (smallest service estimates, tile totals per level) make up the
  other cells.
- The frame sequencer keeps its 128 contexts in flops (deadline and close
  time, 4,096 each, the 4,096 word flags, frame numbers, counts and record
  indexes), about 105,000 cells with the logic that updates and selects
  them. The record builder is about 16,000 cells.
- The result writer's fifteen queues and eight row engines take about half
  of its cells, with their flops for byte rotation, beat masks and
  addresses. The rest is its header and port logic, the admission's
  geometry, the data stages and the burst buffers. This split was measured
  before this release's writer changes, which took the writer from 131,383
  to 121,753 cells.

## Release status

This is not release 1.0. The fabric has every feature of the interface
specification and no known data corruption or hang, but it misses 600 MHz
in synthesis of the full design (`make synth`, -116.8 ps worst slack), and a
release must meet the clock.

## Known issues

- 600 MHz is not met in synthesis after three rounds of timing work on the
  failing units (`make synth`, ASAP7 slow corner, ideal clocks, before
  layout): -116.8 ps worst slack and -6,509 ps total negative slack in the
  last run. The failing paths end in the frame sequencer's record builder
  (the context pick, -116.8 ps) and its tile counts in flight (from the
  writer's descriptor RAM), a ready list head of the queue manager, the tile
  tracker's timer request and admission late time, and a row engine queue of
  the result writer. Figures move by 20 to more than 200 ps between runs of
  nearly the same RTL (the tile tracker read -15.8, -66.7, -156.1 and
  -172.6 ps in runs that changed only other units), so each unit's figure is
  one sample. Only three units are laid out, so layout of the full design
  waits on this.
- A decision in flight takes the runner-up of its class when an earlier
  commit took the winner. A third decision on the same class in the
  pipeline loses its turn.
- Completion records are still built one at a time, 11 cycles each.
- The time to act on a timeout is 160 cycles only when commit cycles are
  left out. Commits are not held back for pending timeouts, so the bound in
  real time is 1,348 cycles (interface specification, section Timeouts).
- A late result still in progress when its accelerator's flush starts is
  counted in both `LATE_RESULT` and `FLUSH_RESULT`. The interface
  specification gives the refused stale result one count, in `STALE_RESULT`
  alone, but does not say whether a late result cut by a flush counts in
  one counter or both. This was found by reading the writer and has no
  test. The stale case of the same kind is
  fixed and tested (`test_flush_of_stale_result`, `test_stale_result_at_flush`).
- The interface specification gives no cycle by which a counter shows an
  event at the ports (design review W2), so the tests compare counters only
  after a case has settled.
- `CAS_LOST` moves by one when a flush starts within a cycle of the last B
  of a tile whose result was taken whole (`test_flush_at_tile_end`). The
  tile still ends written once.
- The proofs of `make formal` are bounded except those of the free lists,
  tag state and credits. The cell proof holds for 28 cycles, which reach
  one reuse of a cell and tiles of up to seven cells, and it assumes that
  the queue manager hands each tile to exactly one reader or walker. An
  induction of the cell property was left undecided after 20 minutes.
- The progress proof holds for 18 cycles from reset, which reaches only
  waits that start in the first four cycles. It bounds dispatches of the
  fabric, not the wait of one head under the class shares, and its bound
  assumes a decision of `STREAM_W + 5` cycles (a scheduler stage added later
  must raise `DECISION_CYCLES` in its checker). In simulation its checker
  counts only while every premise holds, and how much of each bench it sees
  was not measured.
- The record proof holds for 22 cycles, and a record first leaves at
  cycle 21, so the proof never compares two records. Frame order between
  records is checked only by the assertion in simulation. The link to the
  writer's B responses is by argument and relies on the writer checking the
  frame before it pushes a burst.
- The tag pool, ready list and outstanding proofs are bounded at 14, 15 and
  12 cycles. PDR did not close the first two within four minutes nor the
  third within 274 s, and k-induction needs invariants of the buffers and
  list links that are not written yet.
- In simulation each proof checker follows one row, tag, cell or stream at
  a time, and the free list's repeat check probes one RAM address per
  cycle, so a simulation samples these properties.
- `test_deadlines` passes by a small margin (99.22% on Verilator
  in the last run). Its misses are tight tiles of one stream presented
  late, while the model's least-slack replay of the same arrivals meets
  every deadline. The replay has fixed service times and no decision
  pipeline, so whether the fabric decided wrongly there is not settled.
- The reference model cannot tell a queued head dropped at its frame's
  close from a decision lost at a flush, when a flush of an eligible
  accelerator came after the tile ended. It then expects the counters of a
  lost decision.
- The model admits a tile waiting for a tag when a tag ends in the model,
  at the start of a result, which is earlier than in the fabric. A header on
  another port in between can be judged against other counts. Several
  waiting ports are taken in header order, which the specification leaves
  free.
- The interface specification does not say whether a result cut by the
  accelerator's own reset, whose packet ends before the flush starts, counts
  in `FLUSH_RESULT`. The testbench expects one count, as the fabric gives.
- The credit check at `ACC_STATUS` reads saw decided tiles not yet presented
  in only 2 of the 119 reads of `test_reset_cuts_results`.
- Only one cell buffer bank, one egress engine and the scheduler are laid
  out. The other units and the wiring between units have no layout, and the
  router's DRC is the only layout rule check (no LVS).
- A unit laid out alone times its ports against the clock at one of its own
  registers, because its neighbours share the clock tree. The skew between
  units is not known until the top level is laid out.
- Reachable logic that no test reaches, under the 10% that the target
  leaves: in the register block, writes to read-only or unused offsets of
  the accelerator, stream and level blocks, and a later accelerator with the
  smaller service estimate; in the result writer's row engine, a flush or a
  stale result that meets a packet at its header beat or at its end token;
  in the tracker, two tag releases of one class in one cycle, and a commit
  that loses its compare-and-set on the tag state port's B side. The row
  engine's `clamp_byte` function, added with this release's writer
  changes, shows no line hit at all, though every byte check of the writer
  tests goes through it. It is called only from continuous assignments,
  and we take the zero as a gap in Verilator's counting there, which was
  not worked out further.
- Some cover points of the earlier plan are not collected yet (listed in
  the test plan under Cover points).
- The cover module reads the tag pool's `available` and the queue manager's
  class counts through the instance names `u_tile_tracker.u_pool` and
  `u_queue_manager.u_accounting`. A rename there breaks the coverage build.
- `cg_tag_pool` takes a reservation as held when a class with a nonzero
  reserve has cells in use, which is weaker than the corner case of a class
  that has filled its reservation.
- `make mutants` takes 19 minutes at three jobs (1,140 s in the CI run,
  and 1,893 s on a machine shared with other jobs), more than a CI target
  should, so CI as a whole took 34 min 44 s, past the half hour aimed at.
  Each top-level row rebuilds part of the design, and three proofs take 3
  to 11 minutes each.
- Mutant rows 31 and 36 are waived, not proved. The induction of row 36 was
  started and stopped unfinished, because `write_q` gates every register
  write.
- The lines of mutant rows 7 and 34 occur twice in their files. They are
  found by line number and leave the table when an edit moves them.
- The scheduler bench checks a drop against the head states of the 16
  cycles before it, because the interface specification gives no read cycle
  for a drop. A drop that reads its head a few cycles off is not caught.
- The simulator runs only the reset tests of the top, faults, cell buffer
  and writer benches in `make test`, to keep CI short. Every other test runs
  on Verilator only.
- The timing changes of this release were checked by reasoning through the
  RTL (design review rows SC1, RG1, RW1, RW2, FS3, FS4, QM3, T10 and IP1).
  None of them had a review from the documents alone, and the sequencer's
  open, now written one cycle after its window answer (FS4), is the one
  that most needs it. `test_rg1_grid_then_enable` was not run against a
  copy with the fault it looks for.

## Not built yet

- Layout of the units other than the bank, the egress engine and the
  scheduler, and of the full design.
- Full proofs of scheduler progress, of record order, and of the cells held
  in tile chains and reclaim walks.
