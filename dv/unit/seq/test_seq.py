import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from seq_model import (
    CONTEXTS_PER_STREAM,
    RING_MASK,
    SEQ_MASK,
    TIME_MASK,
    ModelError,
    SequencerModel,
    StreamConfig,
    unpack_record,
)
from ytd_fields import NUM_STREAMS

NUM_CONTEXTS = NUM_STREAMS * CONTEXTS_PER_STREAM
SWEEP_PERIOD = NUM_CONTEXTS

# The bench stops this many cycles after the model's first error, so that the checkers bound to the
# RTL can report the same fault
ERROR_DRAIN = 4

# Cycles from the moment a record may be written until it is presented. The writer side of this
# bench takes a record at once or after a short random wait, so the limit covers the sequencer.
RECORD_LIMIT = 400

# Records that can wait for their B at once
RECORD_SLOTS = 16


class CheckError(AssertionError):
    pass


def pack(values, bits):
    word = 0
    for index, value in enumerate(values):
        word |= (value & ((1 << bits) - 1)) << (index * bits)
    return word


def unpack(word, bits, count):
    return [word >> (index * bits) & ((1 << bits) - 1) for index in range(count)]


class Bench:
    def __init__(self, dut, seed, now_start=0):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = SequencerModel(NUM_STREAMS)
        self.now_start = now_start
        self.now = now_start
        self.cycle = 0
        self.ready_rate = 1.0
        self.b_latency = (20, 80)
        self.software_delay = (5, 60)
        self.in_flight = []  # accepted results waiting for their outcome
        self.b_queue = deque()  # (due cycle, stream) of records taken
        self.last_b_due = 0
        self.pending_window = None
        self.pending_check = None
        self.window_seq_before = None  # (stream, window sequence number) until an open is written
        self.answers = []  # (stream, frame, status, sequence number) of every window answer
        self.check_answers = []  # (stream, sequence number, accepted) of every frame check
        self.done_stream = None
        self.software = {}  # stream to (cycle, ring read) of its next RING_READ write
        self.presented = set()
        self.latencies = []
        self.outcome_cycles = 0
        self.first_error = None
        self.record_limit = RECORD_LIMIT

    def drive(self, name, value):
        getattr(self.dut, name).value = value

    def read(self, name):
        return int(getattr(self.dut, name).value)

    def configure(self, index, config):
        self.model.streams[index].config = config

    def apply_config(self):
        streams = [stream.config for stream in self.model.streams]
        self.drive("stream_enable", pack([int(config.enable) for config in streams], 1))
        self.drive("stream_budget", pack([config.budget for config in streams], 32))
        self.drive("stream_grace", pack([config.grace for config in streams], 32))
        self.drive("ring_base", pack([config.ring_base for config in streams], 40))
        self.drive("ring_log2", pack([config.ring_log2 for config in streams], 4))
        self.drive("ring_read", pack([stream.ring_read for stream in self.model.streams], 16))
        self.drive("expected_tiles", pack([config.expected for config in streams], 11))

    async def start(self):
        Clock(self.dut.clk, 2, unit="ns").start()
        self.drive("rst_n", 0)
        self.drive("now_start", self.now_start)
        self.apply_config()
        for name in ("window_req_valid", "window_req_stream", "window_req_frame", "check_valid", "check_stream",
                     "check_seq", "done_valid", "done_context", "done_tile_index", "done_written",
                     "record_ready", "record_done"):
            self.drive(name, 0)
        for _ in range(6):
            await RisingEdge(self.dut.clk)
        self.drive("rst_n", 1)
        # Cycle 0 is the first cycle out of reset, in which the deadline sweep reads context 0
        await ReadOnly()
        self.now = self.read("now")
        self.cycle = 0

    def sweep_context(self, cycle):
        return cycle % SWEEP_PERIOD

    # CYCLE
    async def step(self, window=None, check=None, done=True):
        """One cycle. window is (stream, frame), check is (stream, frame, tile, written) with the
        sequence number of the held frame, or (stream, frame, tile, written, sequence number), and done
        takes an outcome for a result in flight when there is one."""
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        self.now = (self.now + 1) & TIME_MASK

        # SOFTWARE
        for stream_index, (due, value) in list(self.software.items()):
            if self.cycle >= due:
                stream = self.model.streams[stream_index]
                stream.ring_read = value
                stream.ring_read_since = self.cycle
                del self.software[stream_index]
        self.apply_config()

        # REQUESTS
        self.drive("window_req_valid", int(window is not None))
        if window is not None:
            self.drive("window_req_stream", window[0])
            self.drive("window_req_frame", window[1])
        if check is not None and len(check) == 4:
            frame = self.model.streams[check[0]].held.get(check[1])
            if frame is None:
                raise CheckError(f"bench checks stream {check[0]} frame {check[1]}, which holds no sequence number")
            check = (*check, frame.seq)
        self.drive("check_valid", int(check is not None))
        if check is not None:
            self.drive("check_stream", check[0])
            self.drive("check_seq", check[4])
        outcome = None
        if done and self.in_flight:
            outcome = self.in_flight.pop(self.rng.randrange(len(self.in_flight)))
        self.drive("done_valid", int(outcome is not None))
        if outcome is not None:
            frame, tile, written = outcome
            self.drive("done_context", frame.context)
            self.drive("done_tile_index", tile)
            self.drive("done_written", int(written))
            self.outcome_cycles += 1
        self.drive("record_ready", int(self.rng.random() < self.ready_rate))
        b_stream = None
        if self.b_queue and self.b_queue[0][0] <= self.cycle:
            b_stream = self.b_queue.popleft()[1]
        self.drive("record_done", int(b_stream is not None))

        await ReadOnly()
        self.observe(window, check, outcome, b_stream)
        if self.model.errors:
            if self.first_error is None:
                self.first_error = self.cycle
                self.dut._log.error("cycle %d: %s", self.cycle, self.model.errors[0])
            elif self.cycle - self.first_error >= ERROR_DRAIN:
                raise ModelError(self.model.errors[0])

    def observe(self, window, check, outcome, b_stream):
        model = self.model
        now = self.read("now")
        if now != self.now:
            raise CheckError(f"time base reads {now:#x}, expected {self.now:#x}")

        # RING WRITE AND INTERRUPTS, from the B responses of earlier cycles
        ring_write = unpack(self.read("ring_write"), 16, NUM_STREAMS)
        irq_set = self.read("irq_set")
        for stream in model.streams:
            if ring_write[stream.index] != stream.ring_write:
                raise CheckError(f"stream {stream.index} RING_WRITE {ring_write[stream.index]}, "
                                 f"expected {stream.ring_write}")
        expected_irq = 0 if self.done_stream is None else 1 << self.done_stream
        if irq_set != expected_irq:
            raise CheckError(f"interrupt set {irq_set:#x}, expected {expected_irq:#x}")
        self.done_stream = b_stream
        if b_stream is not None:
            model.record_done(b_stream)
            stream = model.streams[b_stream]
            delay = self.rng.randint(*self.software_delay)
            self.software[b_stream] = (self.cycle + delay, stream.ring_write)

        # CLOSES AND CONTEXT RETURNS SEEN IN THIS CYCLE
        busy_word = self.read("context_busy")
        closed_word = self.read("frame_closed")
        busy = {context for context in range(NUM_CONTEXTS) if busy_word >> context & 1}
        closed = {context for context in range(NUM_CONTEXTS) if closed_word >> context & 1}
        model.returns(busy, self.cycle)
        model.closes(closed, now, self.cycle)

        # WINDOW SEQUENCE NUMBERS
        # The status shows an open of a stream that held nothing from the cycle after its answer
        window_seq = unpack(self.read("window_seq"), 32, NUM_STREAMS)
        for stream in model.streams:
            expected = stream.window_seq()
            if self.window_seq_before is not None and self.window_seq_before[0] == stream.index:
                expected = self.window_seq_before[1]
            if window_seq[stream.index] != expected:
                raise CheckError(f"stream {stream.index} window sequence number {window_seq[stream.index]}, "
                                 f"expected {expected}")
        self.window_seq_before = None

        # ANSWERS TO THE REQUESTS OF THE LAST CYCLE
        if self.pending_window is not None:
            expected_status, _, deadline, seq, request = self.pending_window
            if not self.read("window_resp_valid"):
                raise CheckError("window request not answered in the next cycle")
            status = self.read("window_resp_status")
            resp_seq = self.read("window_resp_seq")
            self.answers.append((*request, status, resp_seq))
            if status != expected_status:
                raise CheckError(f"window answer {status}, expected {expected_status}")
            if deadline is not None and self.read("window_resp_deadline") != deadline:
                raise CheckError(f"window answer deadline {self.read('window_resp_deadline'):#x}, "
                                 f"expected {deadline:#x}")
            if seq is not None and resp_seq != seq:
                raise CheckError(f"stream {request[0]} frame {request[1]:#x}: window answer sequence number "
                                 f"{resp_seq}, expected {seq}")
        elif self.read("window_resp_valid"):
            raise CheckError("window answer without a request")
        if self.pending_check is not None:
            frame, legal, tile, written, request = self.pending_check
            accepted = bool(self.read("check_resp_ok"))
            if not self.read("check_resp_valid"):
                raise CheckError("frame check not answered in the next cycle")
            self.check_answers.append((*request, accepted))
            if accepted != legal:
                raise CheckError(f"stream {request[0]} sequence number {request[1]}: frame check answered "
                                 f"{accepted}, expected {legal}")
            if accepted:
                frame.in_flight += 1
                if self.read("check_resp_context") != frame.context:
                    raise CheckError("frame check answered with another context")
                self.in_flight.append((frame, tile, written))

        # REQUESTS OF THIS CYCLE, against the state seen in this cycle
        self.pending_window = None
        if window is not None:
            stream_index, number = window
            stream = model.streams[stream_index]
            if not stream.held:
                self.window_seq_before = (stream_index, stream.window_seq())
            status = model.apply_window(stream_index, number, now, self.cycle)
            frame = stream.held.get(number)
            deadline = frame.deadline if frame is not None and status == 0 else None
            seq = frame.seq if frame is not None and status == 0 else None
            context = stream_index * CONTEXTS_PER_STREAM + number % CONTEXTS_PER_STREAM
            self.pending_window = (status, context, deadline, seq, window)
        self.pending_check = None
        if check is not None:
            stream_index, _, tile, written, seq = check
            frame, legal = model.check(stream_index, seq)
            self.pending_check = (frame, legal, tile, written, (stream_index, seq))
        if outcome is not None:
            model.outcome(outcome[0], outcome[1], outcome[2], self.cycle)

        # RECORDS
        for stream in model.streams:
            for frame in stream.held.values():
                if frame.recordable_since is None and model.recordable(stream, frame):
                    frame.recordable_since = self.cycle
        if self.read("record_valid"):
            record = unpack_record(self.read("record_addr"), self.read("record_data"))
            frame = model.streams[record.stream].held.get(record.frame)
            key = (record.stream, record.frame, frame.opened if frame else None)
            if key not in self.presented:
                self.presented.add(key)
                if frame is None or frame.recordable_since is None:
                    raise CheckError(f"record for stream {record.stream} frame {record.frame} presented "
                                     "before it may be written")
                self.latencies.append(self.cycle - frame.recordable_since)
            if self.read("record_ready"):
                model.take_record(record, now, self.cycle)
                self.last_b_due = max(self.last_b_due + 1, self.cycle + self.rng.randint(*self.b_latency))
                self.b_queue.append((self.last_b_due, record.stream))
        for stream in model.streams:
            for frame in stream.held.values():
                if (frame.recordable_since is not None and frame.record_index is None
                        and self.cycle - frame.recordable_since > self.record_limit):
                    raise CheckError(f"stream {stream.index} frame {frame.number} may be written since cycle "
                                     f"{frame.recordable_since} and has no record after {self.record_limit} cycles")

    async def idle(self, cycles):
        for _ in range(cycles):
            await self.step()


async def make_bench(dut, seed, now_start=0):
    bench = Bench(dut, seed, now_start)
    await bench.start()
    return bench


# RECORDS UNDER A STEADY STREAM OF TILE OUTCOMES
class FramePlan:
    def __init__(self, rng, stream, number, expected, complete):
        self.stream = stream
        self.number = number
        tiles = list(range(expected))
        if complete:
            sends = [(tile, True) for tile in tiles]
        else:
            sends = [(tile, rng.random() < 0.7) for tile in rng.sample(tiles, rng.randint(0, expected - 1))]
        # Refused and repeated results on the way
        sends += [(rng.randrange(expected), False) for _ in range(expected // 8)]
        sends += [(rng.randrange(expected), True) for _ in range(expected // 16)]
        rng.shuffle(sends)
        self.sends = deque(sends)
        self.seen = False


async def record_traffic(bench, record_streams, frames_wanted):
    """Record streams open, complete or time out frames while stream 0 keeps a result outcome on
    the port in every cycle. Returns the most records waiting for their B at once."""
    rng = bench.rng
    dut = bench.dut
    busy_stream = 0
    bench.configure(busy_stream, StreamConfig(enable=True, budget=1 << 28, expected=1024,
                                              ring_base=0x12_3456_7800))

    # Results of the busy stream in flight before the measured run
    await bench.step(window=(busy_stream, 0))
    for _ in range(128):
        await bench.step(check=(busy_stream, 0, rng.randrange(512), rng.random() < 0.5), done=False)

    plans = {index: deque() for index in record_streams}
    next_frame = {index: 0 for index in record_streams}
    opened = {index: 0 for index in record_streams}
    start_outcomes = bench.outcome_cycles
    start_cycle = bench.cycle
    turn = 0
    most_waiting = 0
    for _ in range(60000):
        done_streams = [index for index in record_streams
                        if opened[index] >= frames_wanted and not bench.model.streams[index].held]
        if len(done_streams) == len(record_streams):
            break

        # Frames: at most two planned per stream, opened when their context is free
        window = None
        turn = (turn + 1) % len(record_streams)
        index = record_streams[turn]
        stream = bench.model.streams[index]
        context_free = next_frame[index] not in stream.held and all(
            frame.number % CONTEXTS_PER_STREAM != next_frame[index] % CONTEXTS_PER_STREAM
            for frame in stream.held.values())
        if opened[index] < frames_wanted and len(plans[index]) < 2 and context_free:
            window = (index, next_frame[index])
            plans[index].append(FramePlan(rng, index, next_frame[index], stream.config.expected,
                                          complete=rng.random() < 0.6 and stream.config.expected < 1024))
            next_frame[index] += 1
            opened[index] += 1

        # Results: planned tiles first, the busy stream otherwise
        check = None
        for plan_index in rng.sample(record_streams, len(record_streams)):
            queue = plans[plan_index]
            if queue and queue[0].sends and (window is None or window[0] != plan_index):
                plan = queue[0]
                held = bench.model.streams[plan_index].held.get(plan.number)
                if held is not None and not held.closed:
                    tile, written = plan.sends.popleft()
                    check = (plan_index, plan.number, tile, written)
                    break
        if check is None:
            check = (busy_stream, 0, rng.randrange(512), rng.random() < 0.5)
        for plan_index in record_streams:
            queue = plans[plan_index]
            while queue:
                held = bench.model.streams[plan_index].held.get(queue[0].number)
                queue[0].seen |= held is not None
                if queue[0].sends and not (queue[0].seen and (held is None or held.closed)):
                    break
                queue.popleft()

        await bench.step(window=window, check=check)
        most_waiting = max(most_waiting, len(bench.b_queue))
        if not bench.in_flight:
            raise CheckError("bench ran out of results in flight")
    else:
        raise CheckError("records still missing after the cycle limit")

    cycles = bench.cycle - start_cycle
    outcomes = bench.outcome_cycles - start_outcomes
    records = len(bench.model.records)
    dut._log.info("%d records in %d cycles with a tile outcome in %d of them, record wait %d to %d cycles",
                  records, cycles, outcomes, min(bench.latencies), max(bench.latencies))
    if outcomes != cycles:
        raise CheckError(f"tile outcome in {outcomes} of {cycles} cycles, the test needs one in every cycle")
    if records != frames_wanted * len(record_streams):
        raise CheckError(f"{records} records, expected {frames_wanted * len(record_streams)}")
    if bench.model.errors:
        raise ModelError(bench.model.errors[0])
    return most_waiting


@cocotb.test()
async def test_records_under_outcome_stream(dut):
    """Four streams with frames of 5 to 1,024 tiles, each record within the limit."""
    bench = await make_bench(dut, seed=11, now_start=(1 << 32) - 3000)
    record_streams = [1, 2, 3, 4]
    for index, (expected, budget, grace, log2) in zip(record_streams, [(200, 900, 40, 2), (37, 500, 0, 1),
                                                                       (5, 300, 100, 3), (1024, 400, 20, 2)]):
        bench.configure(index, StreamConfig(enable=True, budget=budget, grace=grace, expected=expected,
                                            ring_log2=log2, ring_base=0x40_0000_0000 + index * 0x10_0000))
    bench.ready_rate = 0.6
    await record_traffic(bench, record_streams, frames_wanted=8)


@cocotb.test()
async def test_records_behind_slow_b(dut):
    """Twelve streams of short frames with B responses 400 to 700 cycles late, so that every
    outstanding record slot is taken and records wait for a B before they are presented."""
    bench = await make_bench(dut, seed=23)
    record_streams = list(range(1, 13))
    for index in record_streams:
        bench.configure(index, StreamConfig(enable=True, budget=150, grace=5, expected=1 + index % 3,
                                            ring_log2=4, ring_base=0x2_0000_0000 + index * 0x1_0000))
    bench.b_latency = (400, 700)
    # A record also waits for the B of the oldest outstanding one while every slot is taken
    bench.record_limit = RECORD_LIMIT + 700
    bench.ready_rate = 0.9
    most_waiting = await record_traffic(bench, record_streams, frames_wanted=6)
    dut._log.info("at most %d records waited for their B", most_waiting)
    if most_waiting < RECORD_SLOTS:
        raise CheckError(f"at most {most_waiting} records waited for their B, the test needs {RECORD_SLOTS}")


# A CONTEXT REOPENED WHILE THE DEADLINE SWEEP HOLDS ITS OLD DEADLINE
@cocotb.test()
async def test_reopen_during_sweep(dut):
    """A stream is disabled and enabled again after its frame closed on its deadline, and the same
    frame number opens the context again in each cycle around the sweep's read of it. The new
    frame must stay open until its own deadline."""
    bench = await make_bench(dut, seed=5)
    index = 5
    bench.configure(index, StreamConfig(enable=True, budget=60, grace=10, expected=4, ring_log2=2,
                                        ring_base=0x7700))
    model = bench.model
    stream = model.streams[index]
    context = index * CONTEXTS_PER_STREAM
    for offset in (0, 1, 2, 3, 4, 5):
        # Open at the sweep's read of the context plus offset
        while bench.sweep_context(bench.cycle + 1) != (context + offset) % SWEEP_PERIOD:
            await bench.step()
        await bench.step(window=(index, 0))
        frame = stream.held[0]

        # One tile written, then the frame must stay open until its deadline
        await bench.step()
        await bench.step(check=(index, 0, 1, True))
        while not frame.closed or model.errors:
            await bench.step()
        if frame.close_reason != 1:
            raise CheckError(f"offset {offset}: frame closed by reason {frame.close_reason}")

        # Record, B, read index and context return
        while stream.held:
            await bench.step()
            if bench.cycle > 200000:
                raise CheckError("context never returned")

        # Disable and enable, which restarts the window at the next frame opened
        stream.config.enable = False
        model.set_enable(index, False)
        await bench.idle(3)
        stream.config.enable = True
        model.set_enable(index, True)
        await bench.idle(2)
    if len(model.records) != 6:
        raise CheckError(f"{len(model.records)} records, expected 6")
    if model.errors:
        raise ModelError(model.errors[0])


# WINDOW REQUESTS IN BACK-TO-BACK CYCLES
@cocotb.test()
async def test_window_back_to_back(dut):
    """Window requests in nearly every cycle on four streams, mostly on the stream of the request
    before, at frames around each stream's next frame, half the frame range away and across the
    frame number wrap. Each request meets the open of the one before it, and short budgets close
    and return contexts all the time."""
    bench = await make_bench(dut, seed=31)
    rng = bench.rng
    streams = [2, 3, 6, 7]
    for index in streams:
        bench.configure(index, StreamConfig(enable=True, budget=rng.randint(30, 90), grace=rng.randint(0, 10),
                                            expected=4, ring_log2=3, ring_base=0x3_0000_0000 + index * 0x1_0000))
    offsets = list(range(-6, 7)) + [0x7FFB, 0x7FFC, 0x7FFE, 0x7FFF, 0x8000, 0x8001, 0x8004, 40, -40]
    index = streams[0]
    first_frames = {2: 0, 3: 0xFFFD, 6: 0x7FFE, 7: 0x8002}
    answers = {}
    for _ in range(6000):
        if rng.random() < 0.08:
            await bench.step()
            continue
        if rng.random() < 0.35:
            index = rng.choice(streams)
        stream = bench.model.streams[index]
        base = stream.next if stream.started else first_frames[index]
        frame = (base + rng.choice(offsets)) & 0xFFFF
        await bench.step(window=(index, frame))
        status = bench.pending_window[0]
        answers[status] = answers.get(status, 0) + 1
    await bench.idle(4)
    dut._log.info("window answers by status: %s, frames skipped %d", answers, bench.model.skipped)
    for status in range(4):
        if answers.get(status, 0) < 20:
            raise CheckError(f"window status {status} answered {answers.get(status, 0)} times, the test needs 20")
    if bench.model.errors:
        raise ModelError(bench.model.errors[0])


# A FRAME CHECK IN THE CYCLE OF ITS FRAME'S CLOSE
async def check_around_close(bench, index, number, close_cycle, written, offsets_done):
    """Checks one tile of an open frame at close_cycle, holds its outcome back for 40 cycles and
    waits until the context returns. The outcome of a flushed result is not written. Returns
    whether the check was accepted in the cycle in which the close was decided, which the status
    shows one cycle later."""
    stream = bench.model.streams[index]
    frame = stream.held[number]
    while bench.cycle + 1 < close_cycle:
        await bench.step(done=False)
    await bench.step(check=(index, number, 0, written), done=False)
    closed_before = frame.closed
    await bench.step(done=False)
    hit = not closed_before and frame.closed and bool(bench.in_flight)
    for _ in range(40):
        await bench.step(done=False)
    if bench.in_flight and frame.record_index is not None:
        raise CheckError(f"frame {number} recorded with a result in flight")
    while stream.held:
        await bench.step()
        if bench.cycle > 400000:
            raise CheckError(f"frame {number} never returned its context")
    offsets_done.append(hit)
    return hit


@cocotb.test()
async def test_check_in_close_cycle(dut):
    """A frame check in each cycle around the close of its frame, by the last tile and by the
    deadline, with no other result of the frame in flight and its outcome written or, as after a
    flush, not written. A check accepted in the cycle of the close is counted into the writes in
    flight one cycle late, and the record must still wait for its outcome."""
    bench = await make_bench(dut, seed=41)
    index = 9
    bench.configure(index, StreamConfig(enable=True, budget=20, grace=0, expected=3, ring_log2=2,
                                        ring_base=0x5_0000_0000))
    model = bench.model
    stream = model.streams[index]
    number = 0
    complete_hits = []
    deadline_hits = []

    # Close by the last tile, decided two cycles after its outcome
    stream.config.budget = 5000
    for offset in (0, 1, 2, 3, 4):
        await bench.step(window=(index, number))
        for tile in range(2):
            await bench.step(check=(index, number, tile, True), done=False)
        await bench.step(check=(index, number, 2, True), done=False)
        await bench.step(done=False)
        while bench.in_flight:
            await bench.step()
        await check_around_close(bench, index, number, bench.cycle + 1 + offset, offset % 2 == 0,
                                 complete_hits)
        number += 1

    # Close by the deadline, decided three cycles after the sweep reads the context
    stream.config.budget = 20
    for offset in (1, 2, 3, 4, 5):
        context = index * CONTEXTS_PER_STREAM + number % CONTEXTS_PER_STREAM
        while bench.sweep_context(bench.cycle + 1) != (context + 1) % SWEEP_PERIOD:
            await bench.step()
        await bench.step(window=(index, number))
        visit = bench.cycle + SWEEP_PERIOD - 1
        await check_around_close(bench, index, number, visit + offset, offset % 2 == 1, deadline_hits)
        number += 1

    dut._log.info("checks in the close cycle: by tiles %s, by deadline %s", complete_hits, deadline_hits)
    if not any(complete_hits) or not any(deadline_hits):
        raise CheckError("no check landed in the cycle of a close")
    if len(model.records) != number:
        raise CheckError(f"{len(model.records)} records, expected {number}")
    if model.errors:
        raise ModelError(model.errors[0])


# Cycles from the sweep's read of a context to its act
SWEEP_ACT = 3
# Cycles from a tile outcome to the cycle in which its full test closes the frame
OUTCOME_CLOSE = 2


def sweep_read_cycle(context, after):
    """First cycle after the given one in which the sweep reads the context."""
    return after + 1 + (context - after - 1) % SWEEP_PERIOD


async def step_to(bench, cycle, **requests):
    """Idle until the cycle before the given one, then step into it with the requests."""
    while bench.cycle + 1 < cycle:
        await bench.step(done=False)
    if bench.cycle + 1 != cycle:
        raise CheckError(f"bench at cycle {bench.cycle}, past cycle {cycle}")
    await bench.step(done=False, **requests)


# A RELEASE AROUND AN OPEN OF ITS STREAM
@cocotb.test()
async def test_release_meets_open(dut):
    """A stream holds frames 5 and 6 with frame 5 recorded and passed by the read index. Frame 7 is
    opened with the release of frame 5 in the cycle before the request, in its cycle, in the write
    cycle of the open and one cycle later. The window then runs from 6, so a tile of frame 9 is
    admitted and one of frame 10 is dropped as ahead."""
    bench = await make_bench(dut, seed=53)
    model = bench.model
    for index, offset in zip((2, 3, 4, 5), (-1, 0, 1, 2)):
        bench.configure(index, StreamConfig(enable=True, budget=20000, grace=0, expected=1, ring_log2=2,
                                            ring_base=0x6_0000_0000 + index * 0x1_0000))
        stream = model.streams[index]
        await bench.idle(2)
        await bench.step(window=(index, 5))
        await bench.step()
        await bench.step(window=(index, 6))
        await bench.step(check=(index, 5, 0, True), done=False)
        while index not in bench.software:
            await bench.step()
            if bench.cycle > 100000:
                raise CheckError(f"stream {index}: frame 5 got no B")

        # Read index moved ahead of the sweep visit that must release frame 5
        context = index * CONTEXTS_PER_STREAM + 5 % CONTEXTS_PER_STREAM
        read = sweep_read_cycle(context, bench.cycle + 20)
        release = read + SWEEP_ACT
        bench.software[index] = (read - 10, bench.software[index][1])
        returned = None
        while bench.cycle < release + 3:
            request = (index, 7) if bench.cycle + 1 == release - offset else None
            await bench.step(window=request, done=False)
            if returned is None and 5 not in stream.held:
                returned = bench.cycle
        if returned != release + 1:
            raise CheckError(f"stream {index}: frame 5 returned in cycle {returned}, planned release "
                             f"in cycle {release}")
        window_start = unpack(bench.read("window_start"), 16, NUM_STREAMS)[index]
        if window_start != 6:
            raise CheckError(f"stream {index}, release {offset} cycles after the request: window start "
                             f"{window_start}, expected 6")

        # Frames 6 to 9 are in the window, 10 is not
        await bench.step(window=(index, 9))
        if bench.pending_window[0] != 0:
            raise CheckError(f"stream {index}: frame 9 expected to be admitted, model {bench.pending_window[0]}")
        await bench.step(window=(index, 10))
        await bench.idle(2)
    if model.errors:
        raise ModelError(model.errors[0])


# THE LAST TILE AROUND A DEADLINE CLOSE
@cocotb.test()
async def test_last_tile_at_sweep(dut):
    """A frame of two tiles has passed its deadline when the sweep reads its context, and its last
    tile closes it in each cycle from the read to one cycle after the sweep's act. A tile close up to
    the act cycle is recorded as complete with its own close time, and a later one finds the frame
    closed on its deadline."""
    bench = await make_bench(dut, seed=61)
    model = bench.model
    index = 11
    budget = 40
    bench.configure(index, StreamConfig(enable=True, budget=budget, grace=0, expected=2, ring_log2=3,
                                        ring_base=0x8_0000_0000))
    stream = model.streams[index]
    reasons = {}
    for number, close_offset in enumerate((-3, -2, -1, 0, 1)):
        context = index * CONTEXTS_PER_STREAM + number % CONTEXTS_PER_STREAM
        read = sweep_read_cycle(context, bench.cycle + 70)
        act = read + SWEEP_ACT
        close = act + close_offset

        # Open with a deadline that passes 20 cycles before the read, after the visit before it
        await step_to(bench, read - budget - 20, window=(index, number))
        frame = stream.held[number]
        await bench.step(check=(index, number, 0, True), done=False)
        await bench.step(check=(index, number, 1, True), done=False)
        await bench.step(done=False)
        last = [flight for flight in bench.in_flight if flight[1] == 1]
        bench.in_flight = [flight for flight in bench.in_flight if flight[1] != 1]
        await bench.step(done=True)
        bench.in_flight += last

        # Last tile's outcome, alone in flight
        while bench.cycle + 1 < close - OUTCOME_CLOSE:
            await bench.step(done=False)
        await bench.step(done=True)
        while bench.cycle < close:
            await bench.step(done=False)
        close_now = bench.now
        act_now = (close_now + act - close) & TIME_MASK
        while frame.record_index is None:
            await bench.step()
            if bench.cycle > 200000:
                raise CheckError(f"frame {number} got no record")
        record = model.records[-1][1]
        expected = (0, close_now) if close_offset <= 0 else (1, act_now)
        reasons[close_offset] = record.reason
        if (record.reason, record.close_time) != expected:
            raise CheckError(f"last tile closing {close_offset} cycles after the sweep's act: record reason "
                             f"{record.reason} at {record.close_time:#x}, expected {expected[0]} at "
                             f"{expected[1]:#x}")
        while stream.held:
            await bench.step()
    dut._log.info("record reason by tile close against the act cycle: %s", reasons)
    if model.errors:
        raise ModelError(model.errors[0])


# AN OPEN AROUND THE SWEEP'S READ OF ITS CONTEXT
@cocotb.test()
async def test_open_in_sweep_read_cycle(dut):
    """A context released long ago still holds its old frame's deadline. After a disable and an enable the
    same frame number opens it again, with the open written in each cycle from one before to three after the
    sweep's read of it. The sweep must not close the new frame on the old deadline, and the frame closes on
    its own."""
    bench = await make_bench(dut, seed=67)
    model = bench.model
    index = 1
    budget = 200
    bench.configure(index, StreamConfig(enable=True, budget=budget, grace=0, expected=2, ring_log2=3,
                                        ring_base=0x9_0000_0000))
    stream = model.streams[index]
    context = index * CONTEXTS_PER_STREAM
    for number, write_offset in zip(range(0, 20, CONTEXTS_PER_STREAM), (-1, 0, 1, 2, 3)):
        # An old frame on the context, closed on its deadline and returned
        await bench.step(window=(index, number))
        while stream.held:
            await bench.step()
            if bench.cycle > 400000:
                raise CheckError(f"frame {number} never returned its context")
        await bench.idle(2 * SWEEP_PERIOD)

        # Disable and enable, so that the same frame number opens the context again
        stream.config.enable = False
        model.set_enable(index, False)
        await bench.idle(3)
        stream.config.enable = True
        model.set_enable(index, True)
        await bench.idle(2)
        read = sweep_read_cycle(context, bench.cycle + 10)
        await step_to(bench, read + write_offset - 1, window=(index, number))
        frame = stream.held[number]
        while not frame.closed:
            await bench.step()
        late = time_after(bench.now, frame.deadline)
        if frame.close_reason != 1 or late < 0:
            raise CheckError(f"open written {write_offset} cycles after the sweep's read: frame {number} "
                             f"closed with reason {frame.close_reason}, {late} cycles after its deadline")
        while stream.held:
            await bench.step()
            if bench.cycle > 400000:
                raise CheckError(f"frame {number} never returned its context")

        # The next old frame takes the same context
        stream.config.enable = False
        model.set_enable(index, False)
        await bench.idle(3)
        stream.config.enable = True
        model.set_enable(index, True)
        await bench.idle(2)
    if model.errors:
        raise ModelError(model.errors[0])


def time_after(later, earlier):
    return ((later - earlier + (1 << 31)) & TIME_MASK) - (1 << 31)


def head_closed(bench, index, seq):
    """The scheduler's test of a head of the given sequence number on the status: closed when its
    context is not open or it lies outside the window."""
    window_seq = unpack(bench.read("window_seq"), 32, NUM_STREAMS)[index]
    context = index * CONTEXTS_PER_STREAM + seq % CONTEXTS_PER_STREAM
    return bool(bench.read("frame_closed") >> context & 1) or (seq - window_seq) & SEQ_MASK >= CONTEXTS_PER_STREAM


# A CONTEXT RETURN WITH TILES OF ITS FRAME STILL QUEUED
@cocotb.test()
async def test_return_with_tiles_queued(dut):
    """Frames 0 to 3 of a stream each take twelve tiles, of which one result comes back, so the rest
    stay queued. Frame 0 closes at its deadline, is recorded and passed by the read index, and its
    context returns within the model's bound all the same. A tile of frame 4 then reopens the
    context. From the close on, the status never shows frame 0 as open to the scheduler, whose head
    test takes a frame as closed when its context is not open or it lies outside the window."""
    bench = await make_bench(dut, seed=83)
    model = bench.model
    index = 13
    context = index * CONTEXTS_PER_STREAM
    bench.configure(index, StreamConfig(enable=True, budget=600, grace=50, expected=16, ring_log2=2,
                                        ring_base=0x5_0000_0000))
    stream = model.streams[index]
    await bench.idle(2)

    for frame in range(4):
        for _ in range(12):
            await bench.step(window=(index, frame))
            if bench.pending_window[0] != 0:
                raise CheckError(f"tile of frame {frame} not admitted, model {bench.pending_window[0]}")
    frame0_seq = stream.held[0].seq

    def frame0_closed():
        return head_closed(bench, index, frame0_seq)
    await bench.step(check=(index, 0, 0, True))

    closed_at = None
    while 0 in stream.held:
        await bench.step()
        shown = frame0_closed()
        if closed_at is None and shown:
            closed_at = bench.cycle
        elif closed_at is not None and not shown:
            raise CheckError(f"cycle {bench.cycle}: frame 0 shown open again after its close in cycle {closed_at}")
        if bench.cycle > 20000:
            raise CheckError("frame 0 did not return its context")
    returned = bench.cycle
    if closed_at is None:
        raise CheckError("frame 0 returned without being shown closed")

    await bench.step(window=(index, 4))
    if bench.pending_window[0] != 0:
        raise CheckError(f"tile of frame 4 not admitted after the return, model {bench.pending_window[0]}")
    for _ in range(200):
        await bench.step()
        if not frame0_closed():
            raise CheckError(f"cycle {bench.cycle}: frame 0 shown open after context {context} was reopened")
    if bench.read("frame_closed") >> context & 1:
        raise CheckError(f"context {context} not open for frame 4")
    dut._log.info(f"frame 0 closed in cycle {closed_at}, returned in cycle {returned} with 11 tiles queued")
    if model.errors:
        raise ModelError(model.errors[0])


# SEQUENCE NUMBERS
async def until_returned(bench, index, limit=20000):
    """Steps until every frame of the stream has returned its context."""
    stream = bench.model.streams[index]
    start = bench.cycle
    while stream.held:
        await bench.step()
        if bench.cycle - start > limit:
            raise CheckError(f"stream {index} kept frames {list(stream.held)} for {limit} cycles")
    await bench.idle(2)


async def toggle_enable(bench, index):
    """Disables and enables a stream, so that its next open restarts the window."""
    stream = bench.model.streams[index]
    stream.config.enable = False
    bench.model.set_enable(index, False)
    await bench.idle(3)
    stream.config.enable = True
    bench.model.set_enable(index, True)
    await bench.idle(2)


async def answered(bench, index, number):
    """Window request in this cycle, with its answer read in the next. Returns (status, sequence number)."""
    await bench.step(window=(index, number))
    await bench.step()
    stream, frame, status, seq = bench.answers[-1]
    if (stream, frame) != (index, number):
        raise CheckError(f"answer for stream {stream} frame {frame}, expected stream {index} frame {number}")
    return status, seq


async def checked(bench, index, number, seq):
    """Frame check of one tile with the given sequence number. Returns whether it was accepted."""
    await bench.step(check=(index, number, 0, True, seq), done=False)
    await bench.step(done=False)
    stream, answer_seq, accepted = bench.check_answers[-1]
    if (stream, answer_seq) != (index, seq):
        raise CheckError(f"check answer for stream {stream} number {answer_seq}, expected {index} and {seq}")
    return accepted


async def check_reopened(bench, index, number, old_seq, new_seq):
    """A frame number opened again takes results and heads of its new sequence number only, and the
    frame returns."""
    if await checked(bench, index, number, old_seq):
        raise CheckError(f"result of the old frame {number} (sequence number {old_seq}) accepted by the new one")
    if not await checked(bench, index, number, new_seq):
        raise CheckError(f"result of frame {number} with its own sequence number {new_seq} refused")
    if not head_closed(bench, index, old_seq) or head_closed(bench, index, new_seq):
        raise CheckError(f"status shows a head of the old frame {number} closed {head_closed(bench, index, old_seq)} "
                         f"and one of the new frame closed {head_closed(bench, index, new_seq)}")
    await until_returned(bench, index)
    if bench.model.errors:
        raise ModelError(bench.model.errors[0])


@cocotb.test()
async def test_old_result_after_enable(dut):
    """Frames 0 to 2 of a stream open with sequence numbers 0 to 2. Every frame closes on its deadline
    and returns, the stream is disabled and enabled again, and frame 2 opens again with sequence
    number 3 + (2 - 3 mod 4) = 6. A late result of the old frame 2 must be refused and one of the new
    frame accepted, and the status must show a head of the old frame closed and one of the new frame
    open."""
    bench = await make_bench(dut, seed=71)
    model = bench.model
    index = 6
    number = 2
    bench.configure(index, StreamConfig(enable=True, budget=80, grace=0, expected=2, ring_log2=2,
                                        ring_base=0xA_0000_0000))
    await bench.idle(2)
    for frame in range(number + 1):
        await bench.step(window=(index, frame))
    await bench.idle(2)
    old_seq = model.streams[index].held[number].seq
    if old_seq != number:
        raise CheckError(f"first frame {number} has sequence number {old_seq}, expected {number}")
    await until_returned(bench, index)

    await toggle_enable(bench, index)
    status, new_seq = await answered(bench, index, number)
    if (status, new_seq) != (0, 6):
        raise CheckError(f"frame {number} opened again with answer {status} and sequence number {new_seq}, "
                         "expected 0 and 6")
    await check_reopened(bench, index, number, old_seq, new_seq)


@cocotb.test()
async def test_old_result_after_restart(dut):
    """Frames 0 and 1 of a stream open with sequence numbers 0 and 1 and return. Window restarts to
    frames 0x4000, 0x8000 and 0xC000, each after the frame before has returned, take the frame number
    around its range, and a fourth restart lands on frame 1 again, with sequence number 13. A late
    result of the old frame 1 must be refused and one of the new frame accepted, and the status must
    show a head of the old frame closed and one of the new frame open."""
    bench = await make_bench(dut, seed=73)
    model = bench.model
    index = 12
    bench.configure(index, StreamConfig(enable=True, budget=80, grace=0, expected=2, ring_log2=2,
                                        ring_base=0xB_0000_0000))
    await bench.idle(2)
    await bench.step(window=(index, 0))
    await bench.step(window=(index, 1))
    await bench.idle(2)
    old_seq = model.streams[index].held[1].seq
    await until_returned(bench, index)

    for number, seq in ((0x4000, 4), (0x8000, 8), (0xC000, 12)):
        status, answer_seq = await answered(bench, index, number)
        if (status, answer_seq) != (0, seq):
            raise CheckError(f"restart to frame {number:#x} answered {status} with sequence number "
                             f"{answer_seq}, expected 0 and {seq}")
        await until_returned(bench, index)
    status, new_seq = await answered(bench, index, 1)
    if (status, new_seq) != (0, 13) or model.skipped != 4:
        raise CheckError(f"restart to frame 1 answered {status} with sequence number {new_seq} after "
                         f"{model.skipped} skips, expected 0 and 13 after 4")
    await check_reopened(bench, index, 1, old_seq, new_seq)


@cocotb.test()
async def test_sequence_numbers(dut):
    """Window answers and the window's sequence number on one stream, against values worked out by
    hand: a first open after the enable, back-to-back opens of one and of two frames against the
    pending open, held frames, a restart over skipped frames, a restart after an enable, and opens
    across the frame number wrap."""
    bench = await make_bench(dut, seed=79)
    index = 10
    bench.configure(index, StreamConfig(enable=True, budget=60, grace=0, expected=1, ring_log2=3,
                                        ring_base=0xC_0000_0000))
    await bench.idle(2)

    def window_seq():
        return unpack(bench.read("window_seq"), 32, NUM_STREAMS)[index]

    async def requests(frames, expected_seq, expected_window_seq):
        first = len(bench.answers)
        for number in frames:
            await bench.step(window=(index, number))
        await bench.idle(2)
        seen = [(frame, seq) for _, frame, status, seq in bench.answers[first:] if status == 0]
        wanted = list(zip(frames, expected_seq))
        if seen != wanted:
            raise CheckError(f"frames and sequence numbers {[(hex(f), s) for f, s in seen]}, "
                             f"expected {[(hex(f), s) for f, s in wanted]}")
        if window_seq() != expected_window_seq:
            raise CheckError(f"window sequence number {window_seq()}, expected {expected_window_seq}")

    # First open, then back to back: one frame, two frames, held frames
    await requests([6, 7, 9, 6, 8, 9], [2, 3, 5, 2, 4, 5], 2)
    await until_returned(bench, index)
    if window_seq() != 6:
        raise CheckError(f"window sequence number {window_seq()} with no frame held, expected 6")

    # Restart over frames 10 to 99
    await requests([100, 101, 100], [8, 9, 8], 8)
    await until_returned(bench, index)

    # Restart after an enable, to a frame behind the next one
    await toggle_enable(bench, index)
    await requests([51], [11], 11)
    await until_returned(bench, index)

    # Restarts up to the wrap, then one frame before it and three past it
    await requests([0x7000], [12], 12)
    await until_returned(bench, index)
    await requests([0xE000], [16], 16)
    await until_returned(bench, index)
    await requests([0xFFFE, 0x0001, 0xFFFF, 0x0000], [18, 21, 19, 20], 18)
    await until_returned(bench, index)
    if window_seq() != 22:
        raise CheckError(f"window sequence number {window_seq()} after the last return, expected 22")
    if bench.model.errors:
        raise ModelError(bench.model.errors[0])
