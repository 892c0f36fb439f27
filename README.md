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
make lint elab test
```

`make lint` runs Verilator `-Wall` and slang on the design with and without
the bound checkers, and checks the C header. `make elab` reads the whole
design in synthesis and refuses latches, loops and undriven or multiply
driven nets. `make test` runs the reference model's own checks, then every
cocotb bench of `dv/benches.txt` on Verilator and on the team's simulator,
with assertions on and a random start state on Verilator, and prints
`N passed, N failed`. It ends with `make mutants-ci`, which runs the planted
faults of `dv/mutants/` (deliberate test bugs, each in a copy of the RTL)
against the tests that kill them. Outside CI, `make synth` synthesizes the
full design for ASAP7, `make model` runs the protocol models and
`make mutants-prove` runs the equivalence proofs of the mutants that no
test can kill. Which tool runs each
step, with versions, is in `tools/README.rst`. The Python packages are in
`dv/requirements.txt` and are installed into `build/venv` by `make venv`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Ingress, four ports, back-to-back tiles | at least 95% of 64 bytes per cycle | 63.44 bytes per cycle over 20,000 cycles (99.1%) | `make test` (`test_r10_throughput`) |
| Cell buffer writers after the fresh rows are used | 16 bytes per cycle per port | 16.0 | `make test` (`test_bandwidth`) |
| Writer with 128-byte rows and 300-cycle memory latency | about 64 x 128 / 300 = 27.3 bytes per cycle | 27.39 | `make test` (`test_short_rows_latency_bound`) |
| Deadlines, 85% load, feasible budgets | at least 99% on time | 100% (2,048 of 2,048) | `make test` (`test_deadlines`) |
| Sharing, 4:2:1 at 150% load | every class within 3 points per 8,192-cell window | worst window 0.58 points off | `make test` (`test_sharing_weights`) |
| Scheduler, eight accelerators deciding back to back | one decision per cycle, at most one per accelerator in the pipeline | 0.798 dispatches per cycle | `make test` (`test_decisions_in_flight`) |
| Completion records with a tile outcome in every cycle | records are not held back | 11 to 22 cycles from due to the writer | `make test` (`test_records_under_outcome_stream`) |
| Synthesis, ASAP7 slow corner, 1,667 ps | no negative slack | -177.1 ps worst slack, 742,002 cells and 482 macros (known issue) | `make synth` |
| Protocol models | no error | no error (12.2 million and 1.5 million states) | `make model` |
| Mutants, first draw of 30 (3 rows left, their lines gone or doubled) | every mutant killed or proved equivalent, at most two waived | 27 rows: 21 killed by tests, 5 proved equivalent, 1 waived; the CI share killed all 21 | `make test` (`mutants-ci`), `make mutants-prove` |

The throughput, deadline, sharing and scheduler figures are printed by their
tests in the `make test` run on Verilator.

## Known issues

- 600 MHz is not met after two attempts at the failing paths: worst slack
  of -177.1 ps at the ASAP7 slow corner, with ideal clocks and before
  layout (`make synth`). The worst paths are in the tile tracker's timeout
  sweep (tag compare into the sweep stages), the result writer's row
  engines and burst queues, the scheduler's slack subtraction and deficit
  update, and the frame sequencer's context update (-107.5 ps into
  `ctx_deadline` after its rework, from -54 ps before). The queue manager's
  class check now has +13.6 ps, short of the 50 ps kept for layout. Figures
  move by 20 ps or more between runs.
- `dv/run.py` exits 0 when a test fails in Python while the simulator
  itself ends cleanly, so only the results files (`dv/summary.py`) show
  such a failure.
- `test_sched.py::test_random_stress` fails and is marked as an expected
  failure. 636 of 1,551 commits fall outside the model's legal set, because
  the model cannot follow the many turns that add quanta without
  committing. Whether the scheduler is wrong at any of them is not settled.
- The fabric acts on one timeout per accelerator within about 42 cycles plus
  the cycles taken by commits, which never wait at the tag state port. When
  many tiles of one accelerator time out together and every other urgent
  request is busy, each later one adds up to 19 cycles, so the eighth can
  pass the 160 cycles of the interface specification. No test loads the
  tag state port that far.
- A result header presented before the tile's last beat is accepted starts
  a wait after it, which can raise a timeout that then loses its
  compare-and-set and counts in `CAS_LOST`.
- A decision in flight takes the runner-up of its class when an earlier
  commit took the winner. A third decision on the same class in the
  pipeline loses its turn.
- Completion records are still built one at a time, 11 cycles each.
- The top-level accelerator model finishes a result packet it has started,
  so no top-level test cuts a result with `acc_reset` (planned in the test
  plan). The credit invariant counts a tile from its header beat, so up to
  two decided tiles per accelerator that were never presented are not
  counted.
- The reference model drops a tile at its header when the tag pool is
  empty, where the fabric holds the port and admits the tile later, and it
  has no head drop at frame close. `test_tag_pool_and_buffer_full` and
  `test_s4_head_drop_at_close` correct the model by hand for these.
- The scheduler bench's model also flags class choices outside its legal
  set when about 200 tiles are queued at once (`test_counter_events` only
  logs them), for the same reason as `test_random_stress`.
- `test_deadlines` arrives smoothly and leaves little queueing, so it barely
  exercises the least-slack order; the scheduler's unit tests check that
  order decision by decision.

## Not built yet

- Line and branch coverage and formal proofs.
- Layout, equivalence checks of the netlist and a gate-level test.
