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
  32 ready lists in tag space and a head file.
- Class reservations and limits in cells and in tags.
- A pipelined scheduler with one decision per cycle: accelerator turns,
  eligibility by affinity and advertised cell credits, least slack within a
  class through four 32-way min-trees, the class chosen at commit by
  deficit-weighted round robin with bounded deficits, the per-stream late
  policy, and drops of heads whose frame has closed.
- Eight egress engines with job queues and job and cell credit counters that
  never exceed the advertised values.
- A tile tracker with 1,024 tags and generations, compare-and-set tag state,
  16 job slots per accelerator, and the accelerator flush with its reset
  handshake.
- A result writer with eight row engines (halo crop, edge clip, byte
  alignment, strobes), bursts split at 16 beats, 4 KB and the row end, 64
  bursts outstanding, in-order B, and a drain control with an idle flag.
- A frame sequencer with 128 contexts, frame windows with wrap and restart,
  1,024-bit tile bitmaps, close on completion or deadline plus grace,
  completion records in frame order and per-stream rings.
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
`N passed, N failed`. Outside CI, `make synth` synthesizes the full design
for ASAP7 and `make model` runs the protocol models. Which tool runs each
step, with versions, is in `tools/README.rst`. The Python packages are in
`dv/requirements.txt` and are installed into `build/venv` by `make venv`.

## Measured results

| Figure | Target | Measured | Make target |
|---|---|---|---|
| Ingress, four ports, back-to-back tiles | at least 95% of 64 bytes per cycle | 63.44 bytes per cycle over 20,000 cycles (99.1%) | `make test` (`test_r10_throughput`) |
| Cell buffer writers after the fresh rows are used | 16 bytes per cycle per port | 16.0 | `make test` (`test_bandwidth`) |
| Writer with 128-byte rows and 300-cycle memory latency | about 64 x 128 / 300 = 27.3 bytes per cycle | 27.39 | `make test` (`test_short_rows_latency_bound`) |
| Deadlines, 85% load, feasible budgets | at least 99% on time | 100% (2,048 of 2,048) | `make test` (`test_deadlines`) |
| Sharing, 4:2:1 at 150% load | every class within 3 points per 8,192-cell window | worst window 17.5 points off (known issue) | `make test` (`test_sharing_weights`) |
| Synthesis, ASAP7 slow corner, 1,667 ps | no negative slack | -159.4 ps worst slack, 666,049 cells and 466 macros (known issue) | `make synth` |
| Protocol models | no error | no error (12.2 million and 1.2 million states) | `make model` |
| Mutants, first draw of 30 | every mutant killed, at most two waived | 14 killed, 15 survived, 1 invalid (its line occurs twice) | `make mutants` |

The throughput, deadline and sharing figures are printed by their tests in
the `make test` run on Verilator.

## Known issues

- Sharing target missed (`make test`, `test_sharing_weights`, marked as an
  expected failure): with one stream per class, classes weighted 4:2:1 at
  150% load get 40.8, 39.5 and 19.7% of the cells, worst 8,192-cell window
  17.5 points off against 3. After a dispatch the class's only head is
  refilled and not eligible for a few cycles, and decisions in that time
  add the quanta and serve another class. With two streams per class the
  run stays within 0.42 points.
- Three scheduler unit tests (`test_dwrr_zero_deficit`, `test_dwrr_share`,
  `test_random_stress`) fail for the same reason and are marked as expected
  failures.
- 600 MHz is not met after two attempts at the failing paths: worst slack
  of -159.4 ps at the ASAP7 slow corner, with ideal clocks and before
  layout (`make synth`). The worst paths are in the result writer's row
  engines and burst arbiter, the queue manager's class check, the
  scheduler's slack subtraction and the frame sequencer's writes in flight.
- While several accelerators have decisions in the pipeline they pick the
  same winner per class, so only the first commits, about 0.25 dispatches
  per cycle in the scheduler's own test. That is far above the tile rate of
  the targets, but it costs turns.
- `FLUSH_RESULT` counts a result packet only when it starts during a flush,
  not one in progress when the flush starts, which the interface
  specification also counts.
- A completion record reads its bitmap only in cycles without a tile
  outcome, so a steady stream of outcomes can hold records back, and
  records are written one at a time.
- `ACC_STATUS` shows a credit return one cycle late.
- `test_deadlines` arrives smoothly and leaves little queueing, so it barely
  exercises the least-slack order; the scheduler's unit tests check that
  order decision by decision.

## Not built yet

- Timeouts, and a timed-out result handled like a flush (the rules are in
  the interface specification).
- Line and branch coverage, formal proofs, and the mutants' share of CI.
  The 15 survivors of the first draw have no new test or equivalence proof
  yet. Four are caught by other existing tests than the one the table
  names, four need a new test, and seven look equivalent by reasoning
  alone.
- Layout, equivalence checks and a gate-level test.
