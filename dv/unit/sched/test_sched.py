import os
import random
from collections import deque
from dataclasses import replace

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from sched_model import (
    DECISION_WINDOW,
    DROP_DECIDE_CYCLES,
    NUM_CONTEXTS,
    SEQ_MASK,
    TIME_MASK,
    AccState,
    Commit,
    Config,
    LegalSet,
    ModelError,
    Snapshot,
    Tile,
    is_late,
)
from ytd_fields import HEAD, NUM_ACCS, NUM_CLASSES, NUM_STREAMS, pack_array

NUM_MODELS = 16
MAX_JOBS = 16
QUEUE_DEPTH = 2

# Cycles without a commit while some head can be taken, before the bench gives up
WATCHDOG_CYCLES = 2000

STRESS_CYCLES = 30000
# Sequence numbers of stress heads against their window: inside it, one below, one window ahead, and
# earlier frames of the same context and frame number
FRAME_SEQ_STEPS = (-1, 0, 0, 1, 1, 2, 3, 4, 5, -4, -(1 << 16))
RATE_CYCLES = 4000

# Cycles for a configuration write to reach every decision
SETTLE_CYCLES = DECISION_WINDOW + 4


class CheckError(AssertionError):
    pass


def pack_grid(values, bits):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << bits) - 1)) << (index * bits)
    return word


# ACCELERATOR SIDE, AS THE DISPATCHER AND TRACKER SHOW IT
class Accelerator:
    def __init__(self, index, jobs, cells):
        self.index = index
        self.jobs = jobs
        self.cells = cells
        self.job_credits = jobs
        self.cell_credits = cells
        self.queue = 0
        self.held = 0
        self.outstanding = deque()
        self.flushing = False
        self.return_rate = 0.1
        self.send_rate = 0.5
        self.returns_enabled = True
        self.forced_queue_room = None
        self.forced_slot_free = None

    def status(self):
        return AccState(
            job_credits=0 if self.flushing else self.job_credits,
            cell_credits=0 if self.flushing else self.cell_credits,
            queue_room=self.queue_room(),
            flushing=self.flushing,
            slot_free=self.slot_free(),
        )

    def queue_room(self):
        return self.queue < QUEUE_DEPTH if self.forced_queue_room is None else self.forced_queue_room

    def slot_free(self):
        return self.held < MAX_JOBS if self.forced_slot_free is None else self.forced_slot_free

    def take(self, cells):
        if self.flushing:
            return
        self.job_credits -= 1
        self.cell_credits -= cells
        self.queue += 1
        self.held += 1
        self.outstanding.append(cells)

    def advance(self, rng):
        if self.flushing:
            return
        if self.queue and rng.random() < self.send_rate:
            self.queue -= 1
        if self.returns_enabled and len(self.outstanding) > self.queue and rng.random() < self.return_rate:
            cells = self.outstanding.popleft()
            self.job_credits = min(self.jobs, self.job_credits + 1)
            self.cell_credits = min(self.cells, self.cell_credits + cells)
            self.held -= 1

    def start_flush(self):
        self.flushing = True

    def end_flush(self):
        self.flushing = False
        self.queue = 0
        self.held = 0
        self.outstanding.clear()
        self.job_credits = self.jobs
        self.cell_credits = self.cells


class Bench:
    def __init__(self, dut, seed, config=None, now_start=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.config = config or Config()
        self.now_start = now_start & TIME_MASK
        self.cycle = 0
        self.now = self.now_start
        self.model = LegalSet()
        self.accs = [Accelerator(index, MAX_JOBS, self.config.acc_cells[index]) for index in range(NUM_ACCS)]
        self.queues = [deque() for _ in range(NUM_STREAMS)]
        self.heads = [None] * NUM_STREAMS
        self.stale = [{} for _ in range(NUM_STREAMS)]
        self.refill_at = [None] * NUM_STREAMS
        self.refilling = [False] * NUM_STREAMS
        self.heads_changed = True
        self.refill_delay = (2, 4)
        self.closed = frozenset()
        self.window_seq = [0] * NUM_STREAMS
        self.drop_room = True
        self.drop_room_busy = 0.0
        self.next_uid = 0
        self.commits = []
        self.last_commit_cycle = 0
        self.taken = set()
        self.written = {}
        if os.environ.get("SCHED_TRACE"):
            self.model.trace = dut._log.info

    # DRIVE
    def drive(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    def read(self, name):
        value = getattr(self.dut, name).value
        if not value.is_resolvable:
            raise CheckError(f"cycle {self.cycle}: {name} is unknown ({value})")
        return int(value)

    def apply(self):
        config = self.config
        self.drive("acc_enable", pack_grid(config.enable, 1))
        self.drive("acc_affinity", pack_grid(config.affinity, NUM_MODELS))
        self.drive("acc_cells", pack_grid(config.acc_cells, 15))
        self.drive("estimate", pack_grid([value for row in config.estimate for value in row], 24))
        self.drive("class_weight", pack_grid(config.weight, 16))
        self.drive("late_drop", pack_grid(config.late_drop, 1))
        self.drive("now_start", self.now_start)

        if self.heads_changed:
            rows = []
            for stream in range(NUM_STREAMS):
                tile = self.heads[stream]
                rows.append(tile.head_fields() if tile else dict(self.stale[stream], valid=0))
            self.drive("head", pack_array(HEAD, rows))
            self.heads_changed = False
        self.drive("head_queued", pack_grid([int(self.queued(s)) for s in range(NUM_STREAMS)], 1))
        self.drive("head_drop_room", int(self.drop_room))

        statuses = [acc.status() for acc in self.accs]
        self.drive("job_credits", pack_grid([s.job_credits for s in statuses], 5))
        self.drive("cell_credits", pack_grid([s.cell_credits for s in statuses], 15))
        self.drive("queue_room", pack_grid([int(s.queue_room) for s in statuses], 1))
        self.drive("flushing", pack_grid([int(s.flushing) for s in statuses], 1))
        self.drive("flush_next", 0)
        self.drive("slot_free", pack_grid([int(s.slot_free) for s in statuses], 1))
        self.drive("frame_closed", pack_grid([int(c in self.closed) for c in range(NUM_CONTEXTS)], 1))
        self.drive("window_seq", pack_grid(self.window_seq, 32))

    def queued(self, stream):
        return self.heads[stream] is not None or (self.refilling[stream] and bool(self.queues[stream]))

    async def start(self, reset_cycles=6, clock=True):
        if clock:
            Clock(self.dut.clk, 2, unit="ns").start()
        self.drive("rst_n", 0)
        self.apply()
        for _ in range(reset_cycles):
            await RisingEdge(self.dut.clk)

        # The first cycle with rst_n high can already give a turn, so the model sees it as cycle 0
        self.drive("rst_n", 1)
        await ReadOnly()
        self.now = self.read("now")
        if self.now != self.now_start:
            raise CheckError(f"now reads {self.now:#x} in the first cycle after reset, "
                             f"expected {self.now_start:#x}")
        self.observe()

    # TRAFFIC
    def enqueue(self, stream, cells, tile_class=0, model=0, budget=100000, late_in=None, frame_seq=0):
        """A tile admitted now with its deadline budget cycles ahead."""
        deadline = (self.now + budget) & TIME_MASK
        if late_in is None:
            late_time = (deadline - self.config.min_estimate(model)) & TIME_MASK
        else:
            late_time = (self.now + late_in) & TIME_MASK
        uid = self.next_uid
        self.next_uid += 1
        tile = Tile(uid=uid, stream=stream, tag=uid % 1024, cells=cells, model=model, tile_class=tile_class,
                    frame_seq=frame_seq & SEQ_MASK, deadline=deadline, late_time=late_time,
                    head_cell=self.rng.getrandbits(14), admit_time=self.now)
        self.queues[stream].append(tile)
        return tile

    def set_config(self, **changes):
        self.config = replace(self.config, **changes)
        # A change of ACC_CELLS comes with a flush, which loads the new value
        for acc in self.accs:
            if acc.cells != self.config.acc_cells[acc.index]:
                acc.cells = self.config.acc_cells[acc.index]
                acc.cell_credits = acc.cells

    def pending(self):
        return sum(len(queue) for queue in self.queues) + sum(tile is not None for tile in self.heads)

    # CYCLE
    async def step(self):
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        self.now = (self.now + 1) & TIME_MASK
        self.apply()
        await ReadOnly()
        self.observe()

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until(self, condition, limit, what):
        start = self.cycle
        while not condition():
            if self.cycle - start > limit:
                raise CheckError(f"cycle {self.cycle}: watchdog, {what} not reached in {limit} cycles, "
                                 f"{self.pending()} tiles queued")
            await self.step()

    async def drain(self, limit=20000):
        await self.run_until(lambda: self.pending() == 0, limit, "empty head file")

    def snapshot(self):
        return Snapshot(cycle=self.cycle, now=self.now, heads=tuple(self.heads),
                        queued=tuple(self.queued(stream) for stream in range(NUM_STREAMS)), config=self.config,
                        closed=self.closed, window_seq=tuple(self.window_seq), drop_room=self.drop_room,
                        accs=tuple(acc.status() for acc in self.accs))

    def observe(self):
        if self.cycle % 1024 == 0 and self.read("now") != self.now:
            raise CheckError(f"cycle {self.cycle}: now reads {self.read('now'):#x}, expected {self.now:#x}")
        snapshot = self.snapshot()

        commit = None
        if self.read("commit_valid"):
            commit = Commit(
                cycle=self.cycle,
                drop=bool(self.read("commit_drop")),
                late=bool(self.read("commit_late")),
                acc=self.read("commit_acc"),
                stream=self.read("commit_stream"),
                tag=self.read("commit_tag"),
                head_cell=self.read("commit_head_cell"),
                cells=self.read("commit_cells"),
                tile_class=self.read("commit_class"),
            )
        try:
            self.model.observe(snapshot, commit)
        except ModelError as error:
            raise CheckError(str(error)) from None
        if commit is not None:
            tile = self.heads[commit.stream]
            if tile.uid in self.taken:
                raise CheckError(f"cycle {self.cycle}: stream {commit.stream} tag {commit.tag} committed twice")
            self.taken.add(tile.uid)
            self.take(commit)

        self.watchdog(snapshot, snapshot.accs)
        self.advance()

    def take(self, commit):
        tile = self.heads[commit.stream]
        self.commits.append((commit, tile))
        self.last_commit_cycle = self.cycle
        self.stale[commit.stream] = tile.head_fields()
        self.heads[commit.stream] = None
        self.refilling[commit.stream] = bool(self.queues[commit.stream])
        self.heads_changed = True
        if commit.drop:
            if self.rng.random() < self.drop_room_busy:
                self.drop_room = False
        else:
            self.accs[commit.acc].take(tile.cells)

    def advance(self):
        for acc in self.accs:
            acc.advance(self.rng)
        if not self.drop_room and self.drop_room_busy and self.rng.random() < 0.3:
            self.drop_room = True
        # A tile enqueued on an empty list shows as head and as queued in the same cycle, as the
        # queue manager loads it directly. Only the entry behind a dequeued head takes a refill.
        for stream in range(NUM_STREAMS):
            if self.heads[stream] is not None or not self.queues[stream]:
                self.refill_at[stream] = None
                continue
            if self.refill_at[stream] is None:
                delay = self.rng.randint(*self.refill_delay) if self.refilling[stream] else 1
                self.refill_at[stream] = self.cycle + delay
            if self.cycle + 1 >= self.refill_at[stream]:
                self.heads[stream] = self.queues[stream].popleft()
                self.heads_changed = True
                self.refill_at[stream] = None
                self.refilling[stream] = False

    def takeable(self, snapshot, statuses):
        for tile in snapshot.heads:
            if tile is None:
                continue
            if snapshot.droppable(tile):
                if self.drop_room:
                    return tile
                continue
            for acc in range(NUM_ACCS):
                status = statuses[acc]
                if (snapshot.config.enable[acc] and snapshot.eligible(tile, acc) and not status.flushing
                        and status.job_credits and status.slot_free and status.queue_room):
                    return tile
        return None

    def watchdog(self, snapshot, statuses):
        if self.cycle - self.last_commit_cycle < WATCHDOG_CYCLES:
            return
        tile = self.takeable(snapshot, statuses)
        if tile is not None:
            raise CheckError(f"cycle {self.cycle}: watchdog, no commit for {WATCHDOG_CYCLES} cycles while "
                             f"stream {tile.stream} tag {tile.tag} can be taken")

    # RESULTS
    def dispatched(self, since=0):
        return [(commit, tile) for commit, tile in self.commits if not commit.drop and commit.cycle >= since]

    def dropped(self, since=0):
        return [(commit, tile) for commit, tile in self.commits if commit.drop and commit.cycle >= since]


async def make_bench(dut, config=None, now_start=0, seed=None):
    seed = cocotb.RANDOM_SEED if seed is None else seed
    bench = Bench(dut, seed, config, now_start)
    await bench.start()
    return bench


def expect(condition, message):
    if not condition:
        raise CheckError(message)


def only_accs(*indices):
    return tuple(int(index in indices) for index in range(NUM_ACCS))


def quiet(bench, *indices):
    """Accelerators that keep their credits, so the order of decisions shows."""
    for index in indices:
        bench.accs[index].returns_enabled = False
        bench.accs[index].send_rate = 1.0


# BASIC DISPATCH
@cocotb.test()
async def test_single_tile(dut):
    """One tile on one accelerator, with every commit field checked against the head."""
    bench = await make_bench(dut, Config(enable=only_accs(3)))
    await bench.run(SETTLE_CYCLES)
    tile = bench.enqueue(stream=7, cells=5, tile_class=2, model=4)
    loaded = None
    while not bench.commits:
        await bench.step()
        if loaded is None and bench.heads[7] is not None:
            loaded = bench.cycle
        expect(bench.cycle < 500, "the tile was not dispatched in 500 cycles")
    commit, taken = bench.commits[0]
    expect(taken.uid == tile.uid and commit.acc == 3 and not commit.drop and not commit.late,
           f"unexpected commit {commit}")
    dut._log.info(f"head loaded at cycle {loaded}, committed at cycle {commit.cycle}")
    await bench.run(100)
    expect(len(bench.commits) == 1, "a second commit without a second tile")


# RESET
# Flops of the local time and of the bench's time base, given random values before a reset
LOCAL_TIME_FLOPS = ("time_count", "time_now", "time_carry")


@cocotb.test()
async def test_single_reset_cycle(dut):
    """After rst_n is low for a single cycle the local time equals now in every cycle, and eight tiles with
    200,000 cycles of budget on a LATE_DROP stream are dispatched on time. The first reset is at power-up, from
    the simulator's random start state. Each later one follows traffic, with the bench's time base and the
    local time flops set to random values just before it. The time base resets to zero or to a random value."""
    rng = random.Random(cocotb.RANDOM_SEED)
    slack = dut.u_scheduler.u_slack
    config = Config(enable=only_accs(0), acc_cells=(4096,) * NUM_ACCS,
                    late_drop=tuple(int(s == 2) for s in range(NUM_STREAMS)))

    # Exactly one rising edge with rst_n low at power-up
    dut.rst_n.value = 0
    Clock(dut.clk, 2, unit="ns").start(start_high=False)

    for trial in range(8):
        if trial:
            await RisingEdge(dut.clk)
            dut.now.value = rng.getrandbits(32)
            for name in LOCAL_TIME_FLOPS:
                flop = getattr(slack, name)
                flop.value = rng.getrandbits(len(flop))
        now_start = 0 if trial % 2 == 0 else rng.getrandbits(32)
        bench = Bench(dut, rng.getrandbits(32), config, now_start)
        bench.accs[0].jobs = bench.accs[0].job_credits = 4
        await bench.start(reset_cycles=1, clock=False)

        tiles = [bench.enqueue(stream=2, cells=rng.randint(1, 8), budget=200000) for _ in range(8)]
        for _ in range(3000):
            local = int(slack.time_now.value)
            expect(local == bench.now, f"power-up {trial}, cycle {bench.cycle} after reset: local time "
                                       f"{local:#x} differs from now {bench.now:#x}")
            if len(bench.commits) == len(tiles):
                break
            await bench.step()
        late = [commit for commit, tile in bench.commits if commit.drop or commit.late]
        expect(not late, f"power-up {trial}: late or dropped commits {late[:2]}")
        expect(len(bench.dispatched()) == len(tiles),
               f"power-up {trial}: {len(bench.dispatched())} of {len(tiles)} tiles dispatched in 3000 cycles")
        await bench.run(rng.randint(0, 40))


# ELIGIBILITY
async def blocked_then_released(dut, block, release, cells=4, model=0, expected_acc=None, label=""):
    """No commit while the block holds, then the tile goes once it is released."""
    bench = await make_bench(dut, Config(enable=only_accs(0, 1)))
    block(bench)
    await bench.run(SETTLE_CYCLES)
    bench.enqueue(stream=2, cells=cells, model=model)
    await bench.run(400)
    expect(not bench.commits, f"{label}: commit {bench.commits[:1]} while blocked")
    release(bench)
    await bench.run_until(lambda: bench.commits, 400, f"{label}: commit after release")
    commit = bench.commits[0][0]
    if expected_acc is not None:
        expect(commit.acc == expected_acc, f"{label}: went to accelerator {commit.acc}")


@cocotb.test()
async def test_affinity(dut):
    """A head goes only to an accelerator whose affinity holds its model."""
    def block(bench):
        bench.set_config(affinity=(0b10, 0b10) + (0xFFFF,) * 6)

    def release(bench):
        bench.set_config(affinity=(0b10, 0b101) + (0xFFFF,) * 6)

    await blocked_then_released(dut, block, release, model=2, expected_acc=1, label="affinity")


@cocotb.test()
async def test_advertised_cells(dut):
    """A head larger than an accelerator's advertised cells is never offered to it."""
    def block(bench):
        bench.set_config(acc_cells=(64, 64) + (1024,) * 6)

    def release(bench):
        bench.set_config(acc_cells=(64, 200) + (1024,) * 6)

    await blocked_then_released(dut, block, release, cells=100, expected_acc=1, label="advertised cells")


@cocotb.test()
async def test_enable(dut):
    """A disabled accelerator takes nothing once the write has settled."""
    def block(bench):
        bench.set_config(enable=only_accs())

    def release(bench):
        bench.set_config(enable=only_accs(0))

    await blocked_then_released(dut, block, release, expected_acc=0, label="enable")


@cocotb.test()
async def test_flushing(dut):
    """An accelerator in a flush takes nothing."""
    def block(bench):
        for acc in bench.accs[:2]:
            acc.start_flush()

    def release(bench):
        bench.accs[1].end_flush()

    await blocked_then_released(dut, block, release, expected_acc=1, label="flushing")


@cocotb.test()
async def test_job_credit(dut):
    """An accelerator without a job credit takes nothing."""
    def block(bench):
        for acc in bench.accs[:2]:
            acc.job_credits = 0
            acc.returns_enabled = False

    def release(bench):
        bench.accs[0].job_credits = 1

    await blocked_then_released(dut, block, release, expected_acc=0, label="job credit")


@cocotb.test()
async def test_slot_free(dut):
    """An accelerator without a free job slot takes nothing."""
    def block(bench):
        for acc in bench.accs[:2]:
            acc.forced_slot_free = False

    def release(bench):
        bench.accs[1].forced_slot_free = None

    await blocked_then_released(dut, block, release, expected_acc=1, label="slot free")


@cocotb.test()
async def test_queue_room(dut):
    """An accelerator whose dispatch queue is full takes nothing."""
    def block(bench):
        for acc in bench.accs[:2]:
            acc.forced_queue_room = False

    def release(bench):
        bench.accs[0].forced_queue_room = None

    await blocked_then_released(dut, block, release, expected_acc=0, label="queue room")


# LEAST SLACK
@cocotb.test()
async def test_least_slack_order(dut):
    """Within one class the least slack goes first, slack taken with the estimate of that accelerator."""
    estimate = [[0] * NUM_MODELS for _ in range(NUM_ACCS)]
    estimate[0][1] = 5000
    estimate[0][2] = 100
    bench = await make_bench(dut, Config(enable=only_accs(0), estimate=tuple(tuple(row) for row in estimate)))
    quiet(bench, 0)
    bench.accs[0].job_credits = 0
    await bench.run(SETTLE_CYCLES)

    # Slack on accelerator 0: stream 9 has 3000, 4 has 4000, 12 has 4000 (tie), 20 has 9900
    bench.enqueue(stream=4, cells=2, model=0, budget=4000)
    bench.enqueue(stream=9, cells=2, model=1, budget=8000)
    bench.enqueue(stream=12, cells=2, model=0, budget=4000)
    bench.enqueue(stream=20, cells=2, model=2, budget=10000)
    await bench.run(20)
    bench.accs[0].job_credits = MAX_JOBS
    await bench.run_until(lambda: len(bench.commits) == 4, 500, "four dispatches")
    order = [commit.stream for commit, _ in bench.commits]
    expect(order == [9, 4, 12, 20], f"dispatch order {order}, expected [9, 4, 12, 20]")


@cocotb.test()
async def test_slack_saturation(dut):
    """Slacks past the signed range saturate and tie, and the tie goes to the lower stream, across the wrap of now."""
    estimate = [[0] * NUM_MODELS for _ in range(NUM_ACCS)]
    estimate[0][3] = (1 << 24) - 1
    bench = await make_bench(dut, Config(enable=only_accs(0), estimate=tuple(tuple(row) for row in estimate)),
                             now_start=(1 << 32) - 40)
    quiet(bench, 0)
    bench.accs[0].job_credits = 0
    await bench.run(SETTLE_CYCLES)

    # Both slacks fall below -2^31 and saturate, so stream 5 wins over stream 11 on the tie
    bench.enqueue(stream=11, cells=1, model=3, budget=-(1 << 31) + 1000)
    bench.enqueue(stream=5, cells=1, model=3, budget=-(1 << 31) + 5000)
    # Stream 8 ends near the top of the range and goes last
    bench.enqueue(stream=8, cells=1, model=0, budget=(1 << 31) - 1000)
    await bench.run(20)
    bench.accs[0].job_credits = MAX_JOBS
    await bench.run_until(lambda: len(bench.commits) == 3, 500, "three dispatches")
    order = [commit.stream for commit, _ in bench.commits]
    expect(order == [5, 11, 8], f"dispatch order {order}, expected [5, 11, 8]")
    expect(bench.now < 1000, "now did not wrap during the test")


# HOLD FOR A LARGE TILE
@cocotb.test()
async def test_hold_large_tile(dut):
    """A large least-slack tile holds its accelerator's turns until the cell credits cover it."""
    bench = await make_bench(dut, Config(enable=only_accs(0), acc_cells=(512,) * NUM_ACCS))
    accelerator = bench.accs[0]
    quiet(bench, 0)
    await bench.run(SETTLE_CYCLES)

    # Take the credits down to 128 cells with tiles of another stream
    for _ in range(6):
        bench.enqueue(stream=1, cells=64, budget=50000)
    await bench.run_until(lambda: len(bench.commits) == 6, 1000, "six warm-up dispatches")
    expect(accelerator.cell_credits == 128, f"credits at {accelerator.cell_credits} after warm-up")

    # The large tile has the least slack, the small ones keep coming behind it
    start = bench.cycle + 1
    big = bench.enqueue(stream=3, cells=384, budget=2000)
    for stream in (4, 5, 6):
        for _ in range(20):
            bench.enqueue(stream=stream, cells=8, budget=60000)
    await bench.run(600)
    taken = [tile.stream for _, tile in bench.dispatched(since=start)]
    expect(not taken, f"streams {taken} dispatched while the large tile waits on credits")

    # One return brings the credits to 384, and the large tile goes first
    accelerator.returns_enabled = True
    accelerator.return_rate = 1.0
    await bench.run(4)
    accelerator.returns_enabled = False
    await bench.run_until(lambda: bench.dispatched(since=start), 500, "dispatch after the return")
    first = bench.dispatched(since=start)[0][1]
    expect(first.uid == big.uid, f"stream {first.stream} went before the large tile")


# LATE POLICY
@cocotb.test()
async def test_late_dispatch(dut):
    """With LATE_DROP clear a late head is dispatched with the late flag, others without it."""
    bench = await make_bench(dut, Config(enable=only_accs(2)))
    await bench.run(SETTLE_CYCLES)
    late = bench.enqueue(stream=0, cells=3, late_in=-50)
    on_time = bench.enqueue(stream=1, cells=3, late_in=100000)
    await bench.run_until(lambda: len(bench.commits) == 2, 500, "two dispatches")
    flags = {tile.uid: commit.late for commit, tile in bench.commits}
    expect(flags == {late.uid: True, on_time.uid: False}, f"late flags {flags}")
    expect(not bench.dropped(), "a head dropped with LATE_DROP clear")


@cocotb.test()
async def test_late_drop(dut):
    """With LATE_DROP set a late head is dropped without a turn, once drop_room allows."""
    config = Config(enable=only_accs(), late_drop=tuple(int(s == 6) for s in range(NUM_STREAMS)))
    bench = await make_bench(dut, config)
    bench.drop_room = False
    await bench.run(SETTLE_CYCLES)
    late = bench.enqueue(stream=6, cells=3, late_in=-50)
    kept = bench.enqueue(stream=7, cells=3, late_in=-50)
    await bench.run(300)
    expect(not bench.commits, f"commit {bench.commits[:1]} while drop_room is low and no accelerator is enabled")
    bench.drop_room = True
    await bench.run_until(lambda: bench.commits, 300, "the late drop")
    commit, tile = bench.commits[0]
    expect(commit.drop and tile.uid == late.uid, f"unexpected commit {commit}")
    await bench.run(300)
    expect(len(bench.commits) == 1, "the late head of a stream without LATE_DROP went without an accelerator")

    bench.set_config(enable=only_accs(1))
    await bench.run_until(lambda: len(bench.commits) == 2, 300, "the late dispatch")
    commit, tile = bench.commits[1]
    expect(not commit.drop and commit.late and tile.uid == kept.uid, f"unexpected commit {commit}")


@cocotb.test()
async def test_late_becomes(dut):
    """A head that turns late while it waits is dropped, not dispatched, once LATE_DROP applies."""
    config = Config(enable=only_accs(0), late_drop=(1,) * NUM_STREAMS)
    bench = await make_bench(dut, config)
    bench.accs[0].forced_slot_free = False
    await bench.run(SETTLE_CYCLES)
    tile = bench.enqueue(stream=9, cells=2, late_in=200)
    await bench.run_until(lambda: bench.commits, 600, "the drop")
    commit = bench.commits[0][0]
    expect(commit.drop and bench.commits[0][1].uid == tile.uid, f"unexpected commit {commit}")
    expect(is_late(bench.now, tile.late_time), "dropped before its late time")


@cocotb.test()
async def test_closed_frame_drop(dut):
    """A head of a closed frame is dropped whatever the late policy, and other frames go on."""
    bench = await make_bench(dut, Config(enable=only_accs(0)))
    bench.accs[0].forced_slot_free = False
    await bench.run(SETTLE_CYCLES)
    closed = bench.enqueue(stream=3, cells=2, frame_seq=1)
    opened = bench.enqueue(stream=4, cells=2, frame_seq=1)
    bench.closed = frozenset({3 * 4 + 1})
    await bench.run_until(lambda: bench.commits, 300, "the drop")
    commit, tile = bench.commits[0]
    expect(commit.drop and tile.uid == closed.uid, f"unexpected commit {commit}")
    await bench.run(100)
    expect(len(bench.commits) == 1, "the head of an open frame went without a slot")
    bench.accs[0].forced_slot_free = None
    await bench.run_until(lambda: len(bench.commits) == 2, 300, "the dispatch")
    commit, tile = bench.commits[1]
    expect(not commit.drop and tile.uid == opened.uid, f"unexpected commit {commit}")



@cocotb.test()
async def test_returned_frame_heads(dut):
    """Heads of a frame whose context has returned are dropped, also once the context is open for a later
    frame, across the wrap of the sequence number and after a window restart. A head of an open frame in
    the window stays. No accelerator is enabled, so only a drop can take a head."""
    bench = await make_bench(dut, Config(enable=only_accs()))
    await bench.run(SETTLE_CYCLES)

    # Stream 5 holds sequence numbers 0xFFFFFFFE to 0x00000001, stream 6 holds 0xFFFFFFFF to 0x00000002
    bench.window_seq[5] = 0xFFFF_FFFE
    bench.window_seq[6] = 0xFFFF_FFFF
    returned = bench.enqueue(stream=5, cells=1, frame_seq=0xFFFF_FFFF)
    restarted = bench.enqueue(stream=6, cells=1, frame_seq=0xFFFF_FFFF)
    await bench.run(40)
    expect(not bench.commits, f"a head of an open frame was dropped: {bench.commits}")

    # 0xFFFFFFFE and 0xFFFFFFFF of stream 5 return, and context 3 opens for 0x00000003 in the next cycle
    bench.window_seq[5] = 0xFFFF_FFFF
    await bench.run(20)
    expect(not bench.commits, "a head of the window's oldest frame was dropped")
    bench.window_seq[5] = 0x0000_0000
    bench.closed = frozenset({5 * 4 + 3})
    await bench.step()
    first = bench.cycle
    bench.closed = frozenset()
    await bench.run(40)
    drops = [(commit.cycle - first, tile.uid) for commit, tile in bench.dropped()]
    expect(drops == [(DROP_DECIDE_CYCLES, returned.uid)],
           f"head of a returned frame after its context reopened: drops {drops}, expected "
           f"{[(DROP_DECIDE_CYCLES, returned.uid)]}")

    # Stream 6 returns every frame and restarts, so context 3 holds 0x00000007
    bench.window_seq[6] = 0x0000_0007
    await bench.step()
    first = bench.cycle
    await bench.run(40)
    drops = [(commit.cycle - first, tile.uid) for commit, tile in bench.dropped(since=first)]
    expect(drops == [(DROP_DECIDE_CYCLES, restarted.uid)],
           f"head of a frame before a restarted window: drops {drops}")

    # A head of 0x00000001 in stream 5's window, context open, stays
    kept = bench.enqueue(stream=5, cells=1, frame_seq=0x0000_0001)
    await bench.run(60)
    expect(bench.heads[5] is kept and len(bench.commits) == 2, f"head of an open frame taken: {bench.commits}")


@cocotb.test()
async def test_old_frame_instance_dropped(dut):
    """A head of an earlier frame that had the frame number of a frame open now is dropped, although the
    context of that number is open. Its sequence number lies below the window's: after a re-enable that opens
    the same frame number again, after a window restart that lands on it, after the 16-bit frame number wraps,
    and across the wrap of the sequence number. The heads reach the head file only after the context has
    reopened. A head of the open frame stays. No accelerator is enabled, so only a drop can take a head."""
    bench = await make_bench(dut, Config(enable=only_accs()))
    await bench.run(SETTLE_CYCLES)

    # Earlier and current sequence numbers of one frame number, and the window start
    cases = {
        8: (0x0000_0005, 0x0000_0009, 0x0000_0009),  # re-enabled at the same frame number
        9: (0x0000_1236, 0x0000_4A3E, 0x0000_4A3C),  # window restarted onto it
        10: (0x0000_1234, 0x0001_1234, 0x0001_1233),  # frame number wrapped
        11: (0xFFFF_FFFE, 0x0000_0002, 0x0000_0000),  # sequence number wrapped
    }
    for stream, (_, _, start) in cases.items():
        bench.window_seq[stream] = start
    await bench.run(4)
    stale = [bench.enqueue(stream=stream, cells=1, frame_seq=earlier)
             for stream, (earlier, _, _) in cases.items()]
    await bench.run(60)
    drops = sorted(tile.uid for _, tile in bench.dropped())
    expect(drops == sorted(tile.uid for tile in stale),
           f"heads of earlier frames dropped {drops}, expected {sorted(tile.uid for tile in stale)}")

    kept = {stream: bench.enqueue(stream=stream, cells=1, frame_seq=current)
            for stream, (_, current, _) in cases.items()}
    await bench.run(60)
    expect(all(bench.heads[stream] is tile for stream, tile in kept.items()) and len(bench.commits) == len(stale),
           f"head of an open frame taken: {bench.commits[len(stale):]}")


# DEFICIT-WEIGHTED ROUND ROBIN
def class_streams(tile_class, count=4):
    return [tile_class * 8 + index for index in range(count)]


def keep_backlog(bench, classes, depth, cells, budget=1 << 20):
    for tile_class in classes:
        for stream in class_streams(tile_class):
            while len(bench.queues[stream]) < depth:
                size = cells(bench.rng) if callable(cells) else cells
                bench.enqueue(stream=stream, cells=size, tile_class=tile_class, budget=budget)


def shares(window):
    total = sum(cells for _, cells in window)
    counts = [0] * NUM_CLASSES
    for tile_class, cells in window:
        counts[tile_class] += cells
    return [count / total for count in counts]


@cocotb.test()
async def test_dwrr_order(dut):
    """The class sequence follows the deficits on one accelerator with equal tiles."""
    bench = await make_bench(dut, Config(enable=only_accs(0), weight=(32, 16, 8, 1)))
    quiet(bench, 0)
    bench.accs[0].returns_enabled = True
    bench.accs[0].return_rate = 1.0
    await bench.run(SETTLE_CYCLES)
    keep_backlog(bench, (0, 1, 2), 4, 8)
    while len(bench.commits) < 140:
        keep_backlog(bench, (0, 1, 2), 4, 8)
        await bench.step()
        expect(bench.cycle < 20000, "fewer than 140 dispatches in 20,000 cycles")
    counts = [0] * NUM_CLASSES
    for commit, _ in bench.commits[:140]:
        counts[commit.tile_class] += 1
    expect(counts[:3] == [80, 40, 20], f"tiles per class {counts[:3]} over 140 dispatches, expected [80, 40, 20]")


@cocotb.test()
async def test_dwrr_reset_start(dut):
    """The first dispatch after reset serves class 0, then the classes follow in order."""
    bench = await make_bench(dut, Config(enable=only_accs(), weight=(16,) * NUM_CLASSES))
    quiet(bench, 0)
    streams = [class_streams(tile_class)[0] for tile_class in range(NUM_CLASSES)]
    for tile_class, stream in enumerate(streams):
        bench.enqueue(stream=stream, cells=4, tile_class=tile_class, late_in=1 << 20)
    await bench.run(SETTLE_CYCLES)
    expect(all(bench.heads[stream] is not None for stream in streams), "a head is not loaded before the turn")

    # Every class is eligible at the first decision, so only the start position picks the class
    bench.set_config(enable=only_accs(0))
    await bench.run_until(lambda: len(bench.commits) >= NUM_CLASSES, 400, "four dispatches")
    classes = [commit.tile_class for commit, _ in bench.commits]
    expect(classes == list(range(NUM_CLASSES)), f"class sequence {classes} after reset, expected [0, 1, 2, 3]")


@cocotb.test()
async def test_dwrr_rotation(dut):
    """With equal weights and tiles the classes rotate strictly, also with two accelerators deciding."""
    bench = await make_bench(dut, Config(enable=only_accs(0, 1), weight=(32, 32, 32, 1)))
    for index in (0, 1):
        quiet(bench, index)
        bench.accs[index].returns_enabled = True
        bench.accs[index].return_rate = 1.0
    await bench.run(SETTLE_CYCLES)
    while len(bench.commits) < 60:
        keep_backlog(bench, (0, 1, 2), 4, 8)
        await bench.step()
        expect(bench.cycle < 20000, "fewer than 60 dispatches in 20,000 cycles")
    classes = [commit.tile_class for commit, _ in bench.commits[:60]]
    repeats = sum(earlier == later for earlier, later in zip(classes, classes[1:]))
    dut._log.info(f"class sequence {''.join(map(str, classes))}")
    expect(repeats == 0, f"{repeats} back-to-back commits of one class in {''.join(map(str, classes))}")


@cocotb.test()
async def test_dwrr_zero_deficit(dut):
    """A class whose deficit is exactly zero is passed over, also with two accelerators deciding."""
    bench = await make_bench(dut, Config(enable=only_accs(0, 1), weight=(64, 32, 16, 1)))
    for index in (0, 1):
        quiet(bench, index)
        bench.accs[index].returns_enabled = True
        bench.accs[index].return_rate = 1.0
    await bench.run(SETTLE_CYCLES)

    # Tiles of 8 cells bring every deficit to zero at the end of each round of 14 tiles
    while len(bench.commits) < 56:
        keep_backlog(bench, (0, 1, 2), 3, 8)
        await bench.step()
        expect(bench.cycle < 20000, "fewer than 56 dispatches in 20,000 cycles")
    counts = [0] * 3
    for commit, _ in bench.commits[:56]:
        counts[commit.tile_class] += 1
    dut._log.info(f"tiles per class over four rounds {counts}, "
                  f"sequence {''.join(str(commit.tile_class) for commit, _ in bench.commits[:56])}")
    expect(counts == [32, 16, 8], f"tiles per class {counts} over four rounds, expected [32, 16, 8]")


@cocotb.test()
async def test_dwrr_class_not_stream(dut):
    """Deficits follow the tile's class when stream numbers do not line up with classes."""
    bench = await make_bench(dut, Config(enable=only_accs(0), weight=(16, 16, 1, 1)))
    quiet(bench, 0)
    bench.accs[0].returns_enabled = True
    bench.accs[0].return_rate = 1.0
    await bench.run(SETTLE_CYCLES)

    # Class 0 on stream 8 with 16-cell tiles, class 1 on stream 0 with 64-cell tiles, equal weights
    while len(bench.commits) < 50:
        for stream, tile_class, cells in ((8, 0, 16), (0, 1, 64)):
            while len(bench.queues[stream]) < 3:
                bench.enqueue(stream=stream, cells=cells, tile_class=tile_class)
        await bench.step()
        expect(bench.cycle < 20000, "fewer than 50 dispatches in 20,000 cycles")
    cells = [0, 0]
    for commit, tile in bench.commits[:50]:
        cells[tile.tile_class] += tile.cells
    dut._log.info(f"cells per class over 50 dispatches {cells}")
    expect(abs(cells[0] - cells[1]) <= 64 + 16, f"cells per class {cells} with equal weights")


@cocotb.test()
async def test_dwrr_share(dut):
    """Three backlogged classes weighted 4:2:1 keep within 3 points of their share in every 8,192-cell window."""
    bench = await make_bench(dut, Config(weight=(64, 32, 16, 1)))
    for accelerator in bench.accs:
        accelerator.return_rate = 0.2
    await bench.run(SETTLE_CYCLES)
    target = [4 / 7, 2 / 7, 1 / 7]
    window = deque()
    window_cells = 0
    worst = [0.0] * 3
    checked = 0
    total = 0
    seen = 0
    while total < 6 * 8192:
        keep_backlog(bench, (0, 1, 2), 3, lambda rng: rng.randint(4, 32))
        await bench.step()
        expect(bench.cycle < 200000, f"only {total} cells dispatched in 200,000 cycles")
        for commit, tile in bench.commits[seen:]:
            if commit.drop:
                continue
            window.append((tile.tile_class, tile.cells))
            window_cells += tile.cells
            total += tile.cells
            while window_cells - window[0][1] >= 8192:
                window_cells -= window.popleft()[1]
            if window_cells >= 8192:
                checked += 1
                for index, share in enumerate(shares(window)[:3]):
                    worst[index] = max(worst[index], abs(share - target[index]))
        seen = len(bench.commits)
    dut._log.info(f"{checked} windows, worst distance from the share per class "
                  f"{[round(100 * value, 2) for value in worst]} points")
    expect(checked > 0, "no full window")
    expect(max(worst) <= 0.03, f"share off by {100 * max(worst):.2f} points")


@cocotb.test()
async def test_s5_negative_deficit(dut):
    """A class that empties with a negative deficit keeps it, and waits for the quanta on its return."""
    bench = await make_bench(dut, Config(enable=only_accs(0), weight=(16, 16, 1, 1)))
    quiet(bench, 0)
    bench.accs[0].returns_enabled = True
    bench.accs[0].return_rate = 1.0
    await bench.run(SETTLE_CYCLES)

    # One large class-0 tile takes its deficit to -496, then class 0 is empty
    bench.enqueue(stream=0, cells=512, tile_class=0)
    await bench.run_until(lambda: bench.commits, 500, "the large tile")
    for _ in range(10):
        keep_backlog(bench, (1,), 4, 16)
        await bench.run(20)

    # Class 0 comes back, and class 1 must get about 496 cells before class 0 runs again
    back = bench.cycle
    while True:
        keep_backlog(bench, (0, 1), 4, 16)
        await bench.step()
        if any(commit.tile_class == 0 for commit, _ in bench.dispatched(since=back)):
            break
        expect(bench.cycle - back < 20000, "class 0 never served after its return")
    before = sum(tile.cells for commit, tile in bench.dispatched(since=back) if commit.tile_class == 1)
    dut._log.info(f"class 1 took {before} cells after class 0 came back")
    expect(before >= 496 - 16, f"class 1 took only {before} cells before class 0 ran again")


@cocotb.test()
async def test_s6_saturation(dut):
    """A class blocked by affinity saturates its deficit and gets at most 128 cells past its quantum."""
    affinity = (0b011,) * NUM_ACCS
    bench = await make_bench(dut, Config(enable=only_accs(0, 1), weight=(16, 16, 16, 1), affinity=affinity))
    await bench.run(SETTLE_CYCLES)

    # Class 2 uses model 2, which no accelerator holds yet
    for stream in class_streams(2):
        for _ in range(40):
            bench.enqueue(stream=stream, cells=8, tile_class=2, model=2)
    for _ in range(100):
        keep_backlog(bench, (0, 1), 3, 8)
        await bench.run(10)
    expect(not any(commit.tile_class == 2 for commit, _ in bench.commits), "class 2 went without affinity")

    # Both run on the same tile size once model 2 is loaded
    bench.set_config(affinity=(0b111,) * NUM_ACCS)
    start = bench.cycle
    while len(bench.dispatched(since=start)) < 200:
        keep_backlog(bench, (0, 1), 3, 8)
        await bench.step()
        expect(bench.cycle - start < 30000, "fewer than 200 dispatches after the release")
    run = 0
    longest = 0
    for commit, tile in bench.dispatched(since=start):
        run = run + tile.cells if commit.tile_class == 2 else 0
        longest = max(longest, run)
    classes = [commit.tile_class for commit, _ in bench.dispatched(since=start)]
    dut._log.info(f"longest run of class 2 after the release: {longest} cells")
    expect(longest <= 16 + 128 + 8, f"class 2 ran {longest} cells ahead of the others")
    expect(classes[100:].count(0) >= 20 and classes[100:].count(1) >= 20,
           f"classes 0 and 1 starved after the release: {classes[100:]}")


@cocotb.test()
async def test_u4_weight_write_negative_deficit(dut):
    """CLASS_WEIGHT of a class with a negative deficit written in each of 16 cycles after its charge, every commit checked."""
    high, low = 64, 8
    bench = await make_bench(dut, Config(weight=(4, high, 1, 1)))
    for accelerator in bench.accs:
        quiet(bench, accelerator.index)
        accelerator.returns_enabled = True
        accelerator.return_rate = 1.0
    await bench.run(SETTLE_CYCLES)

    # Class 0 falls to zero at every dispatch, so most decisions add the quanta
    def backlog():
        for stream in class_streams(0):
            while len(bench.queues[stream]) < 2:
                bench.enqueue(stream=stream, cells=4, tile_class=0)
        for stream in class_streams(1):
            while len(bench.queues[stream]) < 2:
                bench.enqueue(stream=stream, cells=100, tile_class=1)

    def class_one_negative():
        backlog()
        return all(state.values[1] < 0 for state in bench.model.states)

    async def run_with_backlog(cycles):
        for _ in range(cycles):
            backlog()
            await bench.step()

    writes = 0
    start = bench.cycle
    for offset in range(16):
        for _ in range(6):
            await bench.run_until(class_one_negative, 2000, "a negative class 1 deficit")
            await run_with_backlog(offset)
            bench.set_config(weight=(4, low, 1, 1))
            await run_with_backlog(24)
            bench.set_config(weight=(4, high, 1, 1))
            await run_with_backlog(24)
            writes += 2
    classes = [commit.tile_class for commit, _ in bench.dispatched(since=start)]
    dut._log.info(f"{writes} weight writes, {classes.count(0)} class 0 and {classes.count(1)} class 1 dispatches "
                  f"checked, {bench.model.additions} quantum additions")
    expect(classes.count(1) >= 96 and classes.count(0) >= 96,
           f"too few dispatches around the writes: {classes.count(0)} of class 0, {classes.count(1)} of class 1")


# PIPELINE
@cocotb.test()
async def test_r12_one_decision_per_acc(dut):
    """An accelerator has one decision in the pipeline, so its next commit waits for the previous one."""
    bench = await make_bench(dut, Config(enable=only_accs(0)))
    quiet(bench, 0)
    bench.accs[0].returns_enabled = True
    bench.accs[0].return_rate = 1.0
    await bench.run(SETTLE_CYCLES)

    # Shortest latency of a lone decision, over loads at several phases of the turns
    latency = None
    for trial in range(8):
        bench.enqueue(stream=trial, cells=1)
        await bench.run_until(lambda: bench.heads[trial] is not None, 50, "the head load")
        loaded = bench.cycle
        await bench.run_until(lambda: len(bench.commits) > trial, 200, "a lone dispatch")
        lone = bench.commits[trial][0].cycle - loaded
        latency = lone if latency is None else min(latency, lone)
        await bench.run(bench.rng.randint(20, 40))

    # Every stream backlogged, one accelerator
    start = bench.cycle
    while len(bench.dispatched(since=start)) < 100:
        for stream in range(NUM_STREAMS):
            while len(bench.queues[stream]) < 2:
                bench.enqueue(stream=stream, cells=1)
        await bench.step()
        expect(bench.cycle - start < 20000, "fewer than 100 dispatches")
    cycles = [commit.cycle for commit, _ in bench.dispatched(since=start)]
    gaps = [later - earlier for earlier, later in zip(cycles, cycles[1:])]
    dut._log.info(f"decision latency {latency} cycles, commit gaps from {min(gaps)} to {max(gaps)}")
    expect(latency >= 2, f"decision latency of {latency} cycles")
    expect(min(gaps) >= latency - 1, f"two commits {min(gaps)} cycles apart on one accelerator, "
                                     f"below a decision's latency of {latency}")


@cocotb.test()
async def test_decisions_in_flight(dut):
    """Eight accelerators deciding back to back on backlogged streams, each commit checked, the dispatch rate printed."""
    bench = await make_bench(dut, Config(weight=(32, 32, 32, 32)))
    for accelerator in bench.accs:
        quiet(bench, accelerator.index)
        accelerator.returns_enabled = True
        accelerator.return_rate = 1.0
    await bench.run(SETTLE_CYCLES)
    start = bench.cycle
    while bench.cycle - start < RATE_CYCLES:
        for stream in range(NUM_STREAMS):
            while len(bench.queues[stream]) < 2:
                bench.enqueue(stream=stream, cells=4, tile_class=stream % NUM_CLASSES)
        await bench.step()
    rate = len(bench.dispatched(since=start)) / RATE_CYCLES
    dut._log.info(f"{rate:.3f} dispatches per cycle with eight accelerators deciding")


# RANDOM STRESS
@cocotb.test()
async def test_random_stress(dut):
    """Random traffic, credits, flushes, closes and configuration, with every commit checked."""
    rng = random.Random(cocotb.RANDOM_SEED + 7)
    estimate = tuple(tuple(rng.randrange(0, 4000) for _ in range(NUM_MODELS)) for _ in range(NUM_ACCS))
    affinity = [rng.getrandbits(NUM_MODELS) | (1 << index) | (1 << (index + 8)) for index in range(NUM_ACCS)]
    affinity[0] = 0xFFFF
    config = Config(estimate=estimate, affinity=tuple(affinity), acc_cells=(1024,) * NUM_ACCS,
                    weight=(48, 24, 12, 6), late_drop=tuple(rng.randrange(2) for _ in range(NUM_STREAMS)))
    bench = await make_bench(dut, config, now_start=rng.getrandbits(32))
    bench.drop_room_busy = 0.3
    bench.refill_delay = (2, 6)
    bench.window_seq = [rng.choice((0, 0xFFFF_FFFD, rng.getrandbits(32))) for _ in range(NUM_STREAMS)]
    for accelerator in bench.accs:
        accelerator.return_rate = rng.uniform(0.05, 0.3)
        accelerator.send_rate = rng.uniform(0.2, 0.9)
    await bench.run(SETTLE_CYCLES)

    for cycle in range(STRESS_CYCLES):
        if cycle % 2000 == 0:
            dut._log.info(f"cycle {bench.cycle}: {len(bench.dispatched())} dispatches, {len(bench.dropped())} drops, "
                          f"{bench.model.turns} turns")
        if bench.pending() < 96 and rng.random() < 0.5:
            stream = rng.randrange(NUM_STREAMS)
            cells = rng.choice([rng.randint(1, 16), rng.randint(16, 128), rng.randint(128, 1024)])
            bench.enqueue(stream=stream, cells=cells, tile_class=stream % NUM_CLASSES, model=rng.randrange(NUM_MODELS),
                          budget=rng.randint(-2000, 20000),
                          frame_seq=bench.window_seq[stream] + rng.choice(FRAME_SEQ_STEPS))
        roll = rng.random()
        if roll < 0.002:
            accelerator = bench.accs[rng.randrange(1, NUM_ACCS)]
            if accelerator.flushing:
                accelerator.end_flush()
            else:
                accelerator.start_flush()
        elif roll < 0.003:
            bench.closed = frozenset(rng.sample(range(NUM_CONTEXTS), rng.randint(0, 12)))
        elif roll < 0.0032:
            stream = rng.randrange(NUM_STREAMS)
            step = rng.choice((1, 1, 2, 4, rng.getrandbits(16)))
            bench.window_seq[stream] = (bench.window_seq[stream] + step) & SEQ_MASK
        elif roll < 0.0035:
            enable = list(bench.config.enable)
            enable[rng.randrange(1, NUM_ACCS)] ^= 1
            bench.set_config(enable=tuple(enable))
        elif roll < 0.004:
            bench.set_config(weight=tuple(rng.choice((1, 6, 12, 24, 48, 96)) for _ in range(NUM_CLASSES)))
        elif roll < 0.0045:
            affinity = list(bench.config.affinity)
            affinity[rng.randrange(1, NUM_ACCS)] ^= 1 << rng.randrange(NUM_MODELS)
            bench.set_config(affinity=tuple(affinity))
        await bench.step()
    for accelerator in bench.accs:
        if accelerator.flushing:
            accelerator.end_flush()
    bench.set_config(enable=(1,) * NUM_ACCS)
    await bench.drain(40000)
    dispatches = len(bench.dispatched())
    drops = len(bench.dropped())
    model = bench.model
    dut._log.info(f"{model.checked_dispatches} dispatches and {model.checked_drops} drops checked, "
                  f"{model.turns} turns, {model.additions} of them adding quanta")
    dut._log.info(f"turn outcomes {dict(model.outcomes)}")
    expect(dispatches > 500 and drops > 20, f"too little traffic: {dispatches} dispatches, {drops} drops")


@cocotb.test()
async def test_drop_read_cycle(dut):
    """A head that is to be dropped for one to six cycles only, by a closed frame or by LATE_DROP set while it
    is late, is dropped 3 cycles after the first of them when it lasts two cycles or more, and not at all when
    it lasts one. No accelerator is enabled, so only a drop can take the head."""
    bench = await make_bench(dut, Config(enable=only_accs()))
    await bench.run(SETTLE_CYCLES)
    seen = []
    streams = iter(range(1, NUM_STREAMS))
    for kind in ("closed", "late"):
        for width in (1, 2, 3, 4, 5, 6):
            for phase in range(2):
                stream = next(streams)
                tile = bench.enqueue(stream=stream, cells=1, frame_seq=1, late_in=-20 if kind == "late" else None)
                await bench.run(12 + phase)
                expect(bench.heads[stream] is tile, f"stream {stream}: head not loaded")
                count = len(bench.commits)
                first = bench.cycle + 1
                for _ in range(width):
                    if kind == "closed":
                        bench.closed = frozenset({stream * 4 + 1})
                    else:
                        bench.set_config(late_drop=tuple(int(s == stream) for s in range(NUM_STREAMS)))
                    await bench.step()
                bench.closed = frozenset()
                bench.set_config(late_drop=(0,) * NUM_STREAMS)
                await bench.run(40)
                drops = [commit.cycle - first for commit, taken in bench.commits[count:] if commit.drop]
                expect(len(bench.commits) - count == len(drops), f"{kind}: a dispatch with no accelerator enabled")
                expected = [] if width == 1 else [DROP_DECIDE_CYCLES]
                seen.append((kind, width, drops))
                expect(drops == expected, f"{kind} for {width} cycles from cycle {first}: drops on the bus "
                                          f"{drops} cycles after the first droppable cycle, expected {expected}")
    dut._log.info(f"kind, droppable cycles, drop on the bus after the first: {seen}")
