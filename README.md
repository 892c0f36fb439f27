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
| Deadlines, 85% load in bursts of loose and tight frames, feasible budgets | at least 99% on time | 99.09% (1,522 of 1,536, 14 misses on one tight stream). Admission order would reach 84.11% on the same arrivals | `make test` (`test_deadlines`) |
| Sharing, 4:2:1 at 150% load | every class within 3 points per 8,192-cell window | worst window 0.59 points off | `make test` (`test_sharing_weights`) |
| Scheduler, eight accelerators deciding back to back | one decision per cycle, at most one per accelerator in the pipeline | 0.798 dispatches per cycle | `make test` (`test_decisions_in_flight`) |
| Completion records with a tile outcome in every cycle | records are not held back | 11 to 26 cycles from due to the writer | `make test` (`test_records_under_outcome_stream`) |
| Synthesis, ASAP7 slow corner, 1,667 ps | no negative slack | -257.2 ps worst slack, total negative slack -57,670 ps, 785,081 cells, 172,437 registers and 482 macros (known issue, per unit below) | `make synth` |
| Layout of one cell buffer bank (4,096 x 128, 16 RAM macros) and one egress engine, WC and BC, RTL before this release's timing changes | every net routed, no router DRC violation, no negative setup or hold slack | both pass. Least slack 144.5 ps setup and 88.4 ps hold (bank), 674.8 ps and 21.3 ps (egress) | `make pnr` |
| Layout of the scheduler, WC and BC, RTL before this release's timing changes | as above | routed, no DRC violation, setup -120.8 ps at WC, hold -324.6 ps at WC and -197.6 ps at BC (known issue) | `make pnr-scheduler` |
| Routed netlists against their RTL | equivalent | equivalent for all three units (same RTL as the layouts) | `make pnr-equiv` |
| Synthesized netlist, top-level test | passes | `test_registers_after_reset` passes on the netlist of the RTL before this release's timing changes, not rerun | `make netlist-test` |
| Synthesized netlist started from X | every control output known after reset | known in all 64 cycles after a 16-cycle reset, same netlist as above | `make netlist-reset-x` |
| Formal proofs, reduced sizes | every property proved or held to its stated depth | free lists, tag state and credit counters proved, tag pool held for 14 cycles, ready lists for 15 and the writer's outcome order for 12, in 27 s (record order in the sequencer and scheduler progress not proved, known issue) | `make formal` |
| Protocol models | no error | no error (12.2 million and 1.5 million states) | `make model` |
| Mutants, 30 rows after the second draw (rows 16, 17, 18 and 27 left, their lines gone) | every mutant killed or proved equivalent, at most two waived | 24 rows killed (15 by their own test, 9 by the test that answers them), 3 proved equivalent (rows 15, 20 and 29, on the RTL before the last tracker and scheduler fixes), 2 waived, row 23 open (known issue) | `make mutants-ci` (the 24 rows), `make mutants` (the proofs) |
| CI, `make lint elab test coverage formal mutants-ci` on a clean checkout | about half an hour | 27 min 29 s, 122 tests passed | `.ci/run` |
| Line and branch coverage of the design, every bench on Verilator | at least 90% of lines and of branches, for the design and for each unit | 99.6% of lines (1,860 of 1,868) and 98.8% of branches (1,129 of 1,143), lowest unit `regs` with 96.9% of branches (per unit in the test plan) | `make coverage` |
| Cover points of the test plan | every bin hit | 182 of 182 bins in 11 covergroups | `make coverage` |

The throughput, deadline, sharing and scheduler figures are printed by their
tests in the `make test` run on Verilator.

## Synthesis

`make synth` prints the worst setup slack and the cell, register and macro
count of each unit at the ASAP7 slow corner, with ideal clocks and before
layout. The figures below are from one run on this release's RTL.

| Unit | Cells | Registers | Macros | Worst slack (ps) | Worst path ends in |
|---|---|---|---|---|---|
| registers | 140,692 | 40,135 | 0 | -143.3 | the level block's read word, from `psel` |
| ingress ports (four) | 47,539 | 9,372 | 0 | -18.3 | the tile origin, from the header |
| cell buffer | 50,630 | 6,200 | 320 | +138.7 | a bank macro's write data |
| queue manager | 36,180 | 9,098 | 36 | -94.2 | a class's used count, from the admission descriptor |
| tile tracker | 53,195 | 12,727 | 6 | -52.3 | the admission late time, from the frame window's deadline |
| scheduler | 101,224 | 21,071 | 0 | +38.3 | a min-tree node |
| dispatcher engines (eight) | 72,798 | 20,776 | 0 | +205.2 | an engine's beat queue |
| dispatcher | 3,808 | 940 | 16 | +214.5 | the cell room, from the commit |
| result writer | 131,383 | 26,523 | 72 | -257.2 | a row engine's push, from its state |
| frame sequencer | 123,522 | 26,077 | 32 | -144.5 | a context's expected count, from the admission descriptor |
| top-level glue | 24,110 | 0 | 0 | +230.1 | `res_tready`, from `res_tvalid` |

Three units hold half the cells:

- The registers keep the whole configuration map in 40,135 flops. The level
  block alone (32 streams by 4 levels of geometry and surface settings) is
  20,224 flops, then the stream block (4,704), the accelerator block (3,368)
  and the service estimates with their offered copies (3,072). The APB read
  multiplexer and the tables derived from the registers (smallest service
  estimates, tile totals per level) make up the other cells.
- The result writer's fifteen queues take about 33,000 cells and its eight
  row engines about 28,000, with about 15,400 flops for byte rotation, beat
  masks and addresses. The writer's own header and port logic takes about
  26,600, the admission's geometry 16,600, and the data stages and burst
  buffers about 9,000 each.
- The frame sequencer keeps its 128 contexts in flops (deadline and close
  time, 4,096 each, the 4,096 word flags, frame numbers, counts and record
  indexes), about 105,000 cells with the logic that updates and selects
  them. The record builder is about 16,000 cells.

## Known issues

- 600 MHz is not met in synthesis after two attempts at each failing unit
  (`make synth`, ASAP7 slow corner, ideal clocks, before layout): -257.2 ps
  worst slack in the last run. The failing paths end in the result
  writer's row engines, the frame sequencer's context counts and the queue
  manager's class counts (both fed by the tracker's admission descriptor),
  the register block's read word, the tracker's admission late time (fed
  by the frame window) and the ingress tile origin. Figures move by 20 to
  more than 200 ps between runs of nearly the same RTL (the register block
  went from +92.0 to -143.3 ps with no change of its own), so each unit's
  figure is one sample. Layout of the merged design waits on this.
- `dv/run.py` exits 0 when a test fails in Python while the simulator
  itself ends cleanly, so only the results files (`dv/summary.py`) show
  such a failure.
- A decision in flight takes the runner-up of its class when an earlier
  commit took the winner. A third decision on the same class in the
  pipeline loses its turn.
- Completion records are still built one at a time, 11 cycles each.
- The time to act on a timeout is 160 cycles only when commit cycles are
  left out. Commits are not held back for pending timeouts, so the bound in
  real time is 1,348 cycles (interface specification, section Timeouts).
- `make formal` has no proof yet of scheduler progress (an eligible head
  with a ready accelerator committed within a bound) or of record order in
  the frame sequencer (records in frame order, each after every B of its
  frame). Only the writer's half, outcomes after their B responses, is
  held for 12 cycles. The cell proof
  covers the free lists alone, with the tile chains and reclaim walks
  outside it.
- The tag pool and ready list proofs are bounded at 14 and 15 cycles, and
  the writer's outcome order at 12. PDR did not close the first two within
  four minutes and was not tried on the third, and k-induction needs
  invariants of the buffers and list links that are not written yet.
- In simulation each proof checker follows one row, tag or stream drawn at
  reset, and the free list's repeat check probes one RAM address per
  cycle, so a simulation samples these properties.
- `test_deadlines` passes by a small margin (99.09% on Verilator in the
  last run, 99.22% before this release's timing changes, and 99.15% on the
  simulator before them). Its misses are tight tiles of one stream presented
  up to 149 cycles late, while the model's least-slack replay
  of the same arrivals meets every deadline. The replay has fixed service
  times and no decision pipeline, so whether the fabric decided wrongly
  there is not settled. With a class quantum of 1 cell the same workload
  reached 97.20%, because each dispatch then waits one decision per cell.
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
- The scheduler misses 600 MHz after layout on its own: -120.8 ps setup at
  WC on the slack subtraction from `cfg.now` into `snap_remain`
  (`make pnr-scheduler`). The RTL must be fixed.
- The scheduler laid out alone misses hold by 324.6 ps at WC and 197.6 ps at
  BC on paths from its input ports. Its 36,712 port bits set a 470 um die
  whose clock tree arrives 436 ps late, while port delays are given against
  the ideal clock. Hold repair stopped at its buffer limit.
- Only one cell buffer bank, one egress engine and the scheduler are laid
  out. The other units and the wiring between units have no layout, and the
  router's DRC is the only layout rule check (no LVS).
- Reachable logic that no test reaches, under the 10% that the target
  leaves: in the register block, writes to read-only or unused offsets of
  the accelerator, stream and level blocks, and a later accelerator with the
  smaller service estimate; in the result writer's row engine, a flush or a
  stale result that meets a packet at its header beat or at its end token;
  in the tracker, two tag releases of one class in one cycle, and a commit
  that loses its compare-and-set on the tag state port's B side.
- Some cover points of the earlier plan are not collected yet (listed in
  the test plan under Cover points).
- The cover module reads the tag pool's `available` and the queue manager's
  class counts through the instance names `u_tile_tracker.u_pool` and
  `u_queue_manager.u_accounting`. A rename there breaks the coverage build.
- `cg_tag_pool` takes a reservation as held when a class with a nonzero
  reserve has cells in use, which is weaker than the corner case of a class
  that has filled its reservation.
- CI runs `make mutants-ci`, the 24 rows that a test kills, and not
  `make mutants`. The four proofs of `make mutants` take 30 s to over
  45 minutes each, and one of them (row 23) is open.
- `make mutants` takes about 45 minutes at four jobs on a shared machine,
  not the few minutes a CI target should take. Each top-level row builds the
  whole design in 4 to 6 minutes, and the scheduler's induction proof (row
  15) takes 17 minutes.
- Mutant row 23 is open. Its induction proof on the merged frame sequencer
  was stopped after 913 s with a quarter of its cells tried, and its own
  test was not run again.
- Mutant rows 31 and 36 are waived, not proved. Row 36 could be proved by
  induction like row 15, but that proof was not run.
- The mutant proofs' controls (rows 25 and 12) were not run on the merged
  RTL, so no proof check was shown to fail on it.
- The scheduler bench checks a drop against the head states of the 16
  cycles before it, because the interface specification gives no read cycle
  for a drop. A drop that reads its head a few cycles off is not caught.
- The interface specification now starts the class round robin after
  class 3, but the scheduler bench still accepts any start position after
  reset.
- The simulator runs only the reset tests of the top, faults, cell buffer
  and writer benches in `make test`, to keep CI near half an hour. Every
  other test runs on Verilator only.
- The result writer's added output cycle (tile ends, frame done and record
  ready one cycle later, its counters two cycles after their events) had no
  fresh review from the documents.
- A result that is stale anyway and still in progress when its
  accelerator's flush starts is counted in both `FLUSH_RESULT` and
  `STALE_RESULT`. This was found by reading the writer and has no test.
- No directed test is shown to reach a timeout and a result check of one
  tag in back-to-back cycles at the tag state port. Only the assertion
  `a_cas_reads_last_write` covers that case in the random tests.
- The scheduler's positive slack depends on a kept copy of its deficits,
  because synthesis builds the deficit sums as ripple chains. The proof of
  scheduler mutant row 15 was not run again after its flag logic changed.

## Not built yet

- Layout of this release's RTL. The three units laid out (one cell buffer
  bank, one egress engine and the scheduler) ran on the RTL before its
  timing changes, and the other units and the full design have no layout.
- Proofs of scheduler progress, of record order in the frame sequencer, and
  of the cells held in tile chains and reclaim walks.
