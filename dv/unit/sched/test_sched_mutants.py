import cocotb

from model.spec import COUNTER_INDEX, NUM_COUNTERS
from sched_model import Config
from test_sched import SETTLE_CYCLES, Bench, CheckError, expect
from ytd_fields import NUM_ACCS, NUM_CLASSES, NUM_STREAMS

COUNT_STEP_W = 12
EVENT_NAMES = ([f"DISPATCH_TILES{c}" for c in range(NUM_CLASSES)]
               + [f"DISPATCH_CELLS{c}" for c in range(NUM_CLASSES)]
               + [f"ACC_TILES{a}" for a in range(NUM_ACCS)]
               + ["LATE_DISPATCH", "LATE_DROP"])

# Cycles after the last commit for its events to arrive
EVENT_SETTLE = 8


class CountingBench(Bench):
    """The scheduler bench with the counter events summed over the run."""

    def __init__(self, *args, **kwargs):
        super().__init__(*args, **kwargs)
        self.event_totals = [0] * NUM_COUNTERS

    def observe(self):
        super().observe()
        events = self.read("events")
        for index in range(NUM_COUNTERS):
            self.event_totals[index] += events >> (index * COUNT_STEP_W) & ((1 << COUNT_STEP_W) - 1)


@cocotb.test()
async def test_counter_events(dut):
    """Dispatch, late and drop counts of mixed traffic, with closed frames on streams of both late policies."""
    late_drop = tuple(stream % 2 for stream in range(NUM_STREAMS))
    bench = CountingBench(dut, cocotb.RANDOM_SEED, Config(late_drop=late_drop))
    await bench.start()
    await bench.run(SETTLE_CYCLES)

    # Frame 1 of every stream is closed before its tiles reach the heads
    bench.closed = frozenset(stream * 4 + 1 for stream in range(NUM_STREAMS))
    expected = dict.fromkeys(EVENT_NAMES, 0)
    kinds = ("on time", "late", "closed on time")
    fates = {}
    for round_index in range(6):
        for stream in range(NUM_STREAMS):
            kind = kinds[(stream + round_index) % len(kinds)]
            tile_class = stream // 8 % NUM_CLASSES
            cells = bench.rng.randint(1, 40)
            if kind == "on time":
                tile = bench.enqueue(stream, cells, tile_class=tile_class)
            elif kind == "late":
                tile = bench.enqueue(stream, cells, tile_class=tile_class, late_in=-50)
            else:
                tile = bench.enqueue(stream, cells, tile_class=tile_class, frame_seq=1)
            fates[tile.uid] = (kind, tile)
    await bench.drain()
    await bench.run(EVENT_SETTLE)

    # Expected counts from the tiles' own kinds and the accelerators that took them
    for commit, tile in bench.commits:
        kind = fates[tile.uid][0]
        dropped = kind == "closed on time" or (kind == "late" and late_drop[tile.stream])
        expect(commit.drop == dropped, f"stream {tile.stream} tag {tile.tag} ({kind}): drop {commit.drop}")
        if dropped:
            expected["LATE_DROP"] += int(kind == "late")
        else:
            expected[f"DISPATCH_TILES{tile.tile_class}"] += 1
            expected[f"DISPATCH_CELLS{tile.tile_class}"] += tile.cells
            expected[f"ACC_TILES{commit.acc}"] += 1
            expected["LATE_DISPATCH"] += int(kind == "late")
    expect(len(bench.commits) == len(fates), f"{len(bench.commits)} commits for {len(fates)} tiles")

    wrong = [f"{name} {bench.event_totals[COUNTER_INDEX[name]]} (expected {value})"
             for name, value in expected.items() if bench.event_totals[COUNTER_INDEX[name]] != value]
    others = [name for name, index in COUNTER_INDEX.items()
              if name not in expected and bench.event_totals[index]]
    dut._log.info(f"{len(fates)} tiles, counts {expected}")

    if wrong or others:
        raise CheckError(f"counter events: {', '.join(wrong)}; counted outside the scheduler's own: {others}")
