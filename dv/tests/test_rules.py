"""Top-level tests of the counting rules and counter timing of the interface specification."""

from collections import defaultdict

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from pyuvm import uvm_root

from env.accelerator import FLUSH_START_CYCLES, Packet, packet_beats
from env.environment import Settings
from model.spec import COUNTER_INDEX, NUM_ACCS, reg_counter
from test_faults import DirectedFaultTest
from test_top import plain_stream, tile_header

# Cycles from an event at a port to the first read that must count it (Registers, Counter timing)
COUNT_CYCLES = 24
RESULT_COUNT_CYCLES = 40


def deltas(after, before, names):
    return {name: after[name] - before[name] for name in names if after[name] != before[name]}


class RuleTest(DirectedFaultTest):
    """Stream 20 as in the directed fault tests, and stream 21 with one-tile frames and a long budget."""

    def configuration(self):
        classes, accs, streams = super().configuration()
        streams[21] = plain_stream(21, frame_width=16, frame_height=12, budget=8000, grace=200)
        return classes, accs, streams

    async def send_to(self, stream, frame, tile_x, tile_y, acc, length=300, port=0, **fields):
        env = self.env
        count = len(env.model.tiles)
        await env.send(port, tile_header(stream, frame, tile_x, tile_y, length=length, model=acc, **fields))
        await env.wait_for(lambda: len(env.model.tiles) > count and env.model.tiles[count].acc is not None, step=2)
        return env.model.tiles[count]

    def model_counts(self, names):
        return {name: self.env.model.counters[name] for name in names}


# RESULTS CUT BY A FLUSH
class ResultsCutByFlush(RuleTest):
    """A late result and an accepted result, each stalled after two rows, are cut by acc_error and by the
    accelerator's own reset. A late result counts in LATE_RESULT alone, and an accepted one cut by a reset
    counts once in FLUSH_RESULT although its packet ends before the flush starts."""

    settings = Settings(seed="results-cut", watchdog=80_000, memory_latency=(4, 30), result_latency=(4, 20))
    budget = 2500
    grace = 100
    names = ["LATE_RESULT", "FLUSH_RESULT", "STALE_RESULT", "MISSING", "WRITTEN", "FLUSH", "RESULT_ERROR"]

    async def cut(self, index, tile, cause):
        env = self.env
        model = env.model
        agent = env.accs[index]
        job, item = await self.result_of(index, tile, rows_before_stall=2, stall=400)
        verdict_tile, verdict = model.result(index, job.tag, job.generation)
        if verdict != "late":
            env.surface.expect_tile(verdict_tile)
        agent.sending = job
        agent.finish_before_reset = cause == "error"
        agent.driver.send(item)
        await env.wait_for(lambda: agent.driver.stall_left > 0, step=1)
        await ClockCycles(env.dut.clk, 40)
        if cause == "error":
            await agent.error_cut(item)
        else:
            await agent.pulse_reset(12)
        agent.sending = None
        agent.finish_before_reset = False
        await env.wait_for(lambda: not agent.flushing, step=4)
        await env.wait_for(lambda: env.memory.idle(), step=4)
        await ClockCycles(env.dut.clk, 60)
        return verdict

    async def scenario(self):
        env = self.env
        model = env.model
        self.watch_bursts()
        for agent in env.accs:
            agent.hold = lambda job: True

        # Two tiles of frame 0 of stream 20 held until the frame closes by its deadline
        late_tiles = [await self.send_tile(0, index, 0, index) for index in (0, 1)]
        await self.wait_record(0)

        # One-tile frames of stream 21 whose results are taken
        taken = [await self.send_to(21, frame, 0, 0, index) for frame, index in ((0, 2), (1, 3))]
        cases = [(0, late_tiles[0], "error", "late"), (1, late_tiles[1], "reset", "late"),
                 (2, taken[0], "reset", "ok"), (3, taken[1], "error", "ok")]
        for index, tile, cause, expected_verdict in cases:
            agent = env.accs[index]
            await env.wait_for(lambda: any(job.tile is tile for job in agent.jobs), step=4)
            before = await env.counter_values(self.names)
            expected_before = self.model_counts(self.names)
            cycle = env.cycle()
            verdict = await self.cut(index, tile, cause)
            after = await env.counter_values(self.names)
            seen = deltas(after, before, self.names)
            expected = deltas(self.model_counts(self.names), expected_before, self.names)
            env.log.info("acc %d: %s result cut by %s, counters moved by %s, expected %s", index, verdict, cause,
                         seen, expected)
            if verdict != expected_verdict:
                model.error(f"acc {index}: result verdict {verdict}, expected {expected_verdict}")
            if seen != expected:
                model.error(f"acc {index}: {verdict} result cut by {cause}: counters moved by {seen}, "
                            f"expected {expected}")
            self.check_no_burst_after(tile, cycle + 200, f"the {cause} of acc {index}")
            if tile.final != "missing":
                model.error(f"acc {index}: tile {tile.uid} ends {tile.final}")

        # The ports work again after the flushes
        for agent in env.accs:
            agent.hold = None
        for index in range(2):
            await self.send_to(21, 2 + index, 0, 0, index)


# COUNTER TIMING
class CounterTiming(RuleTest):
    """Each counter is read back to back across its event, and once with the access starting in the first
    cycle by which the counter must show the event. That read must already return the final count."""

    settings = Settings(seed="counter-timing", watchdog=120_000, memory_latency=(20, 20), result_latency=(8, 8))

    async def watch_ports(self):
        dut = self.env.dut
        env = self.env
        self.seen = defaultdict(list)
        ingress_first = True
        result_first = [True] * NUM_ACCS
        acc_first = [True] * NUM_ACCS
        while True:
            await RisingEdge(dut.clk)
            cycle = env.cycle()
            if dut.in0_tvalid.value == 1 and dut.in0_tready.value == 1:
                if ingress_first:
                    self.seen["ingress header"].append(cycle)
                ingress_first = dut.in0_tlast.value == 1
                if ingress_first:
                    self.seen["ingress tlast"].append(cycle)
            for index in range(NUM_ACCS):
                if getattr(dut, f"res{index}_tvalid").value == 1 and getattr(dut, f"res{index}_tready").value == 1:
                    if result_first[index]:
                        self.seen[f"result header {index}"].append(cycle)
                    result_first[index] = getattr(dut, f"res{index}_tlast").value == 1
                    if result_first[index]:
                        self.seen[f"result tlast {index}"].append(cycle)
                if getattr(dut, f"acc{index}_tvalid").value == 1 and getattr(dut, f"acc{index}_tready").value == 1:
                    if acc_first[index]:
                        self.seen[f"tile header {index}"].append(cycle)
                    acc_first[index] = getattr(dut, f"acc{index}_tlast").value == 1
                if getattr(dut, f"acc{index}_credit_valid").value == 1:
                    self.seen[f"credit {index}"].append(cycle)
                if getattr(dut, f"acc{index}_error").value == 1:
                    self.seen[f"error {index}"].append(cycle)

    def watch_responses(self):
        surface = self.env.surface
        original = surface.b

        def b(response, cycle):
            item = original(response, cycle)
            if item is not None:
                self.seen["record b" if item.kind == "record" else "surface b"].append(cycle)
            return item
        surface.b = b

    async def read_now(self, address):
        """An APB read whose setup phase is in the next cycle, with the bus lock held. Returns that cycle."""
        dut = self.env.dut

        # The environment's APB master ends its access one edge after it returns the data
        while dut.psel.value == 1:
            await RisingEdge(dut.clk)
        setup = self.env.cycle() + 1
        dut.paddr.value = address
        dut.pwrite.value = 0
        dut.pprot.value = 0
        dut.pstrb.value = 0
        dut.psel.value = 1
        dut.penable.value = 0
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        # pready and the data are sampled in the middle of the cycle, as the APB master of the environment does
        for _ in range(8):
            await FallingEdge(dut.clk)
            if dut.pready.value == 1:
                break
            await RisingEdge(dut.clk)
        else:
            self.env.model.error(f"APB read of {address:#x}: no pready")
        data = int(dut.prdata.value)
        await RisingEdge(dut.clk)
        dut.psel.value = 0
        dut.penable.value = 0
        return setup, data

    async def read_at(self, address, setup):
        env = self.env
        async with env.regs.lock:
            if env.cycle() >= setup:
                env.model.error(f"read of {address:#x} due with its setup in cycle {setup}, now {env.cycle()}")
            while env.cycle() < setup - 1:
                await RisingEdge(env.dut.clk)
            return await self.read_now(address)

    async def event_cycle(self, key, count, limit=4000):
        """The cycle of the first event of that kind after the given number of them."""
        env = self.env
        for _ in range(limit):
            if len(self.seen[key]) > count:
                return self.seen[key][count]
            await RisingEdge(env.dut.clk)
        env.model.error(f"no {key} within {limit} cycles")
        return None

    # EVENTS
    async def drop_disabled(self):
        await self.env.send(0, tile_header(5, 0, 0, 0, length=32))

    async def drop_malformed(self):
        self.column += 1
        await self.env.send(0, tile_header(20, 0, self.column, 0, length=64, model=1), beats=2)

    async def admit(self):
        self.number += 1
        await self.env.send(0, tile_header(21, self.number, 0, 0, length=100, model=0))

    async def stale(self):
        agent = self.env.accs[0]
        self.stale_count += 1
        tag = 1000 + self.stale_count
        self.env.model.result(0, tag, 0)
        packet = tag.to_bytes(16, "little") + bytes(32)
        agent.driver.send(Packet(packet_beats(packet)))

    async def result_error(self):
        agent = self.env.accs[2]
        agent.error_when = lambda job: True
        self.column += 1
        await self.env.send(0, tile_header(20, 0, self.column, 0, length=100, model=2))

    async def credit_error(self):
        env = self.env
        agent = env.accs[4]
        env.model.counters["CREDIT_ERROR"] += 1
        await RisingEdge(env.dut.clk)
        agent.credit_valid.value = 1
        agent.credit_jobs.value = 1
        agent.credit_cells.value = 0
        await RisingEdge(env.dut.clk)
        agent.credit_valid.value = 0
        agent.credit_jobs.value = 0

    async def flush(self):
        env = self.env
        agent = env.accs[5]
        await RisingEdge(env.dut.clk)
        agent.error_input.value = 1
        cocotb.start_soon(self.end_flush(agent))

    async def end_flush(self, agent):
        env = self.env
        await env.wait_for(lambda: agent.reset_seen, step=1)
        await ClockCycles(env.dut.clk, 10)
        agent.error_input.value = 0
        await env.wait_for(lambda: not agent.flushing, step=4)

    async def flush_credit(self):
        env = self.env
        agent = env.accs[6]
        agent.frozen = True
        agent.reset_delay = (200, 200)
        await RisingEdge(env.dut.clk)
        agent.error_input.value = 1
        await ClockCycles(env.dut.clk, FLUSH_START_CYCLES + 8)
        agent.credit_valid.value = 1
        agent.credit_jobs.value = 1
        agent.credit_cells.value = 1
        await RisingEdge(env.dut.clk)
        agent.credit_valid.value = 0
        agent.credit_jobs.value = 0
        agent.credit_cells.value = 0
        agent.reset_delay = (1, 4)
        agent.frozen = False
        cocotb.start_soon(self.end_flush(agent))

    async def written(self):
        self.number += 1
        await self.env.send(0, tile_header(21, self.number, 0, 0, length=100, model=3))

    def cases(self):
        """Counter, event kind at the ports, trigger and the rule's bound."""
        return [
            ("DROP_DISABLED", "ingress header", self.drop_disabled, COUNT_CYCLES),
            ("DROP_MALFORMED", "ingress tlast", self.drop_malformed, COUNT_CYCLES),
            ("ADMIT_TILES0", "ingress header", self.admit, COUNT_CYCLES),
            ("ACC_TILES0", "tile header 0", self.admit, COUNT_CYCLES),
            ("STALE_RESULT", "result header 0", self.stale, RESULT_COUNT_CYCLES),
            ("RESULT_ERROR", "result tlast 2", self.result_error, COUNT_CYCLES),
            ("CREDIT_ERROR", "credit 4", self.credit_error, COUNT_CYCLES),
            ("FLUSH", "error 5", self.flush, COUNT_CYCLES),
            ("FLUSH_CREDIT", "credit 6", self.flush_credit, COUNT_CYCLES),
            ("WRITTEN", "surface b", self.written, COUNT_CYCLES),
            ("RECORDS", "record b", self.written, COUNT_CYCLES),
        ]

    def last_surface_b(self, count):
        cycles = self.seen["surface b"][count:]
        return cycles[-1] if cycles else None

    async def tile_end(self, count):
        """The B of the last burst of the newest tile, seen in the cycle after it."""
        env = self.env
        tile = env.model.tiles[-1]

        def ended():
            rows = {row for burst in self.issued for uid, row in burst.tiles if uid == tile.uid}
            return len(rows) == len(tile.writes) and not any(tile.uid in {uid for uid, _ in burst.tiles}
                                                             for burst in env.surface.outstanding)
        await env.wait_for(lambda: tile.writes and ended(), step=1)
        return self.last_surface_b(count)

    async def settle(self):
        env = self.env
        await ClockCycles(env.dut.clk, 100)
        await env.wait_for(lambda: env.memory.idle() and all(agent.idle() for agent in env.accs)
                           and all(not agent.flushing for agent in env.accs) and env.software.idle(), step=8)
        await ClockCycles(env.dut.clk, 100)

    async def scenario(self):
        env = self.env
        model = env.model
        self.number = 0
        self.column = -1
        self.stale_count = 0
        self.watch_bursts()
        self.watch_responses()
        cocotb.start_soon(self.watch_ports())
        measured = []
        for name, key, trigger, bound in self.cases():
            address = reg_counter(COUNTER_INDEX[name])

            # Back-to-back reads across the event
            await self.settle()
            start = await env.regs.read(address)
            count = len(self.seen[key])
            reads = []
            state = {"running": True}

            async def reader():
                while state["running"]:
                    async with env.regs.lock:
                        reads.append(await self.read_now(address))

            task = cocotb.start_soon(reader())
            await trigger()
            event = await self.event_cycle(key, count)
            if key == "surface b":
                await self.settle()
                event = self.last_surface_b(count)
            await ClockCycles(env.dut.clk, 200)
            state["running"] = False
            await task
            final = await env.regs.read(address)
            first = next((setup for setup, value in reads if value == final), None)
            latency = None if first is None or event is None else first - event
            measured.append((name, key, latency))
            if final == start:
                model.error(f"{name}: did not move for its {key}")

            # One read in the first cycle that the rule allows
            await self.settle()
            start = await env.regs.read(address)
            count = len(self.seen[key])
            await trigger()
            event = await self.event_cycle(key, count)
            if key == "surface b":
                event = await self.tile_end(count)
            if event is None:
                continue
            setup, value = await self.read_at(address, event + bound)
            await self.settle()
            final = await env.regs.read(address)
            env.log.info("%s: %s in cycle %d, read in %d returned %d, final %d (from %d)", name, key, event, setup,
                         value, final, start)
            if value != final:
                model.error(f"{name}: a read whose setup is {setup - event} cycles after its {key} returned "
                            f"{value}, the count is {final} (from {start})")
        env.log.info("counter, event, cycles from the event to the setup of the first read with the count: %s",
                     measured)
        for agent in env.accs:
            agent.error_when = None


# TESTS
@cocotb.test()
async def test_results_cut_by_flush(dut):
    """Late and accepted results cut by acc_error and by an accelerator reset each count in one counter."""
    await uvm_root().run_test(ResultsCutByFlush)


@cocotb.test()
async def test_counter_timing(dut):
    """Each counter shows its event to a read that starts the rule's number of cycles after it."""
    await uvm_root().run_test(CounterTiming)
