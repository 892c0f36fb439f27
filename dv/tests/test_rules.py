"""Top-level tests of the counting rules and counter timing of the interface specification."""

from collections import defaultdict

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, RisingEdge
from pyuvm import uvm_root

from env.accelerator import FLUSH_START_CYCLES, Packet, packet_beats
from env.environment import Settings, TopTest, YtdEnv
from env.registers import hand_access
from model.fabric import NOW_TOLERANCE
from model.spec import (
    ACC_CTRL, ACC_STATUS, BLOCK_ID, COUNTER_INDEX, COUNTER_NAMES, INGRESS_MASK, NUM_ACCS, NUM_LEVELS, NUM_MODELS,
    NUM_PORTS, NUM_STREAMS, RECORD_BYTES, REG_CTRL, REG_ID, REG_IRQ_ENABLE, REG_IRQ_STATUS, REG_NOW, REG_STATUS,
    REG_TIMEOUT, AccConfig, payload_beats, reg_acc, reg_class, reg_counter, reg_estimate, reg_level, reg_stream,
    unpack_acc_header,
)
from model.ytd_model import ADMITTED, result_packet
from test_faults import DirectedFaultTest
from test_top import plain_stream, streams_of, tile_header

# Cycles from an event at a port to the first read that must count it (Registers, Counter timing)
COUNT_CYCLES = 24
RESULT_COUNT_CYCLES = 40

# Cycles after the access in which a register write takes effect (Concurrent requests)
REGISTER_EFFECT_CYCLES = 2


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
        _, data, _ = await hand_access(self.env, address)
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


# APB ACCESS HELD ACROSS RESET
# Cycles of an access from its setup phase by which pready must have come (Registers)
APB_READY_CYCLES = 3

# Cycles an access held across reset is watched before it is given up
APB_GIVE_UP_CYCLES = 1000


class ApbAcrossReset(TopTest):
    """A requester that is not reset with the fabric holds psel and penable high across rst_n.

    No accelerator is enabled and no stream is programmed, so the resets of the test leave nothing that the
    environment would have to program again."""

    settings = Settings(seed="apb-across-reset", watchdog=60_000)
    cases = ()                     # (cycle of the setup phase, reset cycles, write value or None)

    def configuration(self):
        classes, _, streams = super().configuration()
        return classes, [AccConfig(enable=False) for _ in range(NUM_ACCS)], streams

    def drive(self, address, value, phase):
        dut = self.env.dut
        if phase == "idle":
            # The APB master of the environment drives pwrite only for writes, so a read after this must
            # find it low
            dut.psel.value = 0
            dut.penable.value = 0
            dut.pwrite.value = 0
            dut.pwdata.value = 0
            dut.pstrb.value = 0
            return
        dut.paddr.value = address
        dut.pwrite.value = int(value is not None)
        dut.pwdata.value = 0 if value is None else value
        dut.pstrb.value = 0 if value is None else 0xF
        dut.pprot.value = 0
        dut.psel.value = 1
        dut.penable.value = int(phase == "access")

    async def access_across_reset(self, setup, cycles, address, value=None):
        """Cycle 0 is the one before rst_n falls, and rst_n is low in cycles 1 to cycles. The setup phase is in
        cycle setup. Returns the cycle after reset in which pready was seen (1 is the first), prdata and pslverr."""
        env = self.env
        dut = env.dut
        async with env.regs.lock:
            await RisingEdge(dut.clk)
            env.log.info("%s %#06x, setup phase in cycle %d, rst_n low in cycles 1 to %d, cycle 0 at %d",
                         "read of" if value is None else f"write of {value:#x} to", address, setup, cycles,
                         env.cycle())
            for cycle in range(cycles + 1):
                dut.rst_n.value = int(cycle == 0)
                phase = "idle" if cycle < setup else "setup" if cycle == setup else "access"
                self.drive(address, value, phase)
                await RisingEdge(dut.clk)
            dut.rst_n.value = 1
            self.drive(address, value, "access")

            # pready and prdata are sampled in the middle of the cycle
            seen = None
            for after in range(1, APB_GIVE_UP_CYCLES + 1):
                await FallingEdge(dut.clk)
                if dut.pready.value == 1:
                    seen = after
                    data = int(dut.prdata.value)
                    error = int(dut.pslverr.value)
                    break
                await RisingEdge(dut.clk)
            else:
                data = error = None
            await RisingEdge(dut.clk)
            self.drive(address, value, "idle")
        await ClockCycles(dut.clk, 4)
        return seen, data, error

    def judge(self, what, seen, error):
        model = self.env.model
        if seen is None:
            model.error(f"{what}: no pready in {APB_GIVE_UP_CYCLES} cycles after reset")
        elif not 2 <= seen <= APB_READY_CYCLES:
            model.error(f"{what}: pready in cycle {seen} after reset, expected in cycle 2 or 3 of an access whose "
                        f"setup phase is the first cycle after reset")
        elif error:
            model.error(f"{what}: PSLVERR")

    async def scenario(self):
        env = self.env
        for setup, cycles, value in self.cases:
            where = {0: "before reset", 1: "in the first reset cycle"}.get(setup, "in the last reset cycle")
            if value is None:
                what = f"read of ID, setup phase {where}, rst_n low for {cycles} cycles"
                seen, data, error = await self.access_across_reset(setup, cycles, REG_ID)
                self.judge(what, seen, error)
                if seen is not None and data != BLOCK_ID:
                    env.model.error(f"{what}: read {data:#x}, expected {BLOCK_ID:#x}")
            else:
                what = f"write of IRQ_ENABLE {value:#x}, setup phase {where}, rst_n low for {cycles} cycles"
                seen, _, error = await self.access_across_reset(setup, cycles, REG_IRQ_ENABLE, value)
                self.judge(what, seen, error)
                enable = await env.regs.read(REG_IRQ_ENABLE)
                if enable != value:
                    env.model.error(f"{what}: IRQ_ENABLE reads {enable:#x} after it")
            env.log.info("%s: pready in cycle %s after reset", what, seen)

        # Leave IRQ_ENABLE as the environment programmed it
        await env.regs.write(REG_IRQ_ENABLE, 0)


class ApbReadAcrossReset(ApbAcrossReset):
    cases = tuple((0, cycles, None) for cycles in range(2, 7))


class ApbSetupInReset(ApbAcrossReset):
    cases = tuple((setup, cycles, None) for cycles in range(2, 7) for setup in (1, cycles))


class ApbWriteAcrossReset(ApbAcrossReset):
    cases = tuple((setup, cycles, 0x5A00_0000 | cycles << 8 | setup)
                  for cycles in range(2, 7) for setup in sorted({0, 1, cycles}))


class ApbAcrossOneCycleReset(ApbAcrossReset):
    cases = ((0, 1, None), (1, 1, None), (0, 1, 0x0F0F_00F1), (1, 1, 0x00F0_F0F2))


# RESULT HEADER BEFORE THE LAST BEAT
class ResultHeaderBeforeLastBeat(TopTest):
    """Accelerators 0 and 1 present each result header in the cycle after the tile's header beat is taken, and
    its rows right behind it, with acc_tready high in half the cycles."""

    settings = Settings(seed="early-result-header", watchdog=40_000, acc_pause=0.5, memory_latency=(4, 20))
    stream = 12

    def configuration(self):
        classes, _, _ = super().configuration()
        accs = [AccConfig(enable=index < 2, jobs=4, cells=1024) for index in range(NUM_ACCS)]
        config = plain_stream(self.stream, frame_width=64, frame_height=24)
        return classes, accs, streams_of(**{f"s{self.stream}": config})

    def take_dispatch_at_header(self):
        """The model learns of a dispatch at its header beat, so that a result can be judged before the last
        beat. The packet the accelerator agent completes later is then checked against that dispatch."""
        model = self.env.model
        dispatch = model.dispatch
        self.dispatched = {}

        def at_end(acc, data, keep, cycle):
            tile = self.dispatched.pop((acc, data[:16]), None)
            if tile is None:
                return dispatch(acc, data, keep, cycle)
            length = tile.header.length
            beats = payload_beats(length)
            if len(data) != 16 * (1 + beats) or data[16:16 + length] != tile.payload[:length]:
                model.error(f"acc {acc} tile {tile.uid}: payload differs from the ingress payload")
            valid = length % 16 or 16
            expected_keep = [1] * (16 * beats + valid) + [0] * (16 - valid)
            if keep and list(keep) != expected_keep[:len(keep)]:
                model.error(f"acc {acc} tile {tile.uid}: tkeep pattern wrong")
            return tile

        model.dispatch = at_end
        return dispatch

    async def watch_port(self, index, dispatch):
        env = self.env
        dut = env.dut
        valid = getattr(dut, f"acc{index}_tvalid")
        ready = getattr(dut, f"acc{index}_tready")
        data = getattr(dut, f"acc{index}_tdata")
        last = getattr(dut, f"acc{index}_tlast")
        opening = True
        while True:
            await RisingEdge(dut.clk)
            if valid.value != 1 or ready.value != 1:
                continue
            if opening:
                self.answer(index, int(data.value), dispatch)
            opening = last.value == 1

    def answer(self, index, word, dispatch):
        env = self.env
        model = env.model
        head = word.to_bytes(16, "little")
        candidate = next((tile for tile in model.tiles if tile.outcome == ADMITTED and tile.acc is None
                          and (tile.header.pack() & INGRESS_MASK) == (word & INGRESS_MASK)), None)
        if candidate is None:
            model.error(f"acc {index}: header beat of no admitted tile: {unpack_acc_header(word)}")
            return
        tile = dispatch(index, head + candidate.payload, None, env.cycle())
        if tile is None:
            return
        self.dispatched[(index, head)] = tile
        _, verdict = model.result(index, tile.tag, tile.generation)
        if verdict != "ok":
            model.error(f"acc {index}: result of tile {tile.uid} judged {verdict}")
        env.surface.expect_tile(tile)
        item = Packet(packet_beats(result_packet(model.result_image(tile), tile.tag, tile.generation)))
        self.present(index, item)
        self.tasks.append(cocotb.start_soon(self.finish(index, tile, item)))

    def present(self, index, item):
        """Puts the header beat on the result port now when the port is free, or queues the packet."""
        driver = self.env.accs[index].driver
        if driver.current is not None or driver.packets or driver.driving:
            driver.send(item)
            return
        driver.present_now(item)

    async def finish(self, index, tile, item):
        env = self.env
        agent = env.accs[index]
        await item.done.wait()
        await env.wait_for(lambda: any(job.tile is tile for job in agent.jobs), step=1)
        job = next(job for job in agent.jobs if job.tile is tile)
        agent.jobs.remove(job)
        agent.jobs_held -= 1
        agent.give_credit(1, 0)
        self.early.append((tile.uid, index, item.presented, job.last_beat))

    async def scenario(self):
        env = self.env
        model = env.model
        self.tasks = []
        self.early = []
        for agent in env.accs[:2]:
            agent.hold = lambda job: True
        dispatch = self.take_dispatch_at_header()
        watchers = [cocotb.start_soon(self.watch_port(index, dispatch)) for index in range(2)]

        level = model.streams[self.stream].levels[0]
        count = level.tiles_x * level.tiles_y
        for number in range(count):
            tile_x, tile_y = number % level.tiles_x, number // level.tiles_x
            await env.send(number % NUM_PORTS, tile_header(self.stream, 0, tile_x, tile_y,
                                                           length=env.rng.randint(200, 600), model=number % 2))
        await env.wait_for(lambda: len(self.early) == count, step=8)
        await env.wait_quiet()
        for watcher in watchers:
            watcher.cancel()

        env.log.info("result headers (uid, acc, presented, last beat of the tile): %s", self.early)
        late = [entry for entry in self.early if entry[2] is None or entry[2] >= entry[3]]
        if late:
            model.error(f"result headers not presented before the tile's last beat (uid, acc, presented, last "
                        f"beat): {late}")
        cas_lost = await env.regs.read(reg_counter(COUNTER_INDEX["CAS_LOST"]))
        if cas_lost:
            model.error(f"CAS_LOST {cas_lost} after {count} tiles whose result headers came before their last beat, "
                        f"expected 0")


# ONE-CYCLE RESET
def reset_values(streams=range(NUM_STREAMS), estimates=True):
    """(address, value, mask) of every register after reset, apart from NOW, for the given streams."""
    values = [(REG_ID, BLOCK_ID, 0xFFFF_FFFF), (REG_CTRL, 0, 0xFFFF_FFFF), (REG_STATUS, 1, 1),
              (REG_TIMEOUT, 0, 0xFFFF_FFFF), (REG_IRQ_STATUS, 0, 0xFFFF_FFFF), (REG_IRQ_ENABLE, 0, 0xFFFF_FFFF)]
    for index in range(4):
        values += [(reg_class(index, 0x0), 1, 0xFFFF_FFFF), (reg_class(index, 0x4), 0, 0xFFFF_FFFF),
                   (reg_class(index, 0x8), 16384, 0xFFFF_FFFF), (reg_class(index, 0xC), 1024 << 16, 0xFFFF_FFFF)]
    for index in range(NUM_ACCS):
        values += [(reg_acc(index, offset), 0, 0xFFFF_FFFF) for offset in (0x00, 0x04, 0x08, 0x0C)]
        values.append((reg_acc(index, ACC_STATUS), 1 << 8, 0xFFFF_FFFF))
        if estimates:
            values += [(reg_estimate(index, model), 0, 0xFFFF_FFFF) for model in range(NUM_MODELS)]
    values += [(reg_counter(index), 0, 0xFFFF_FFFF) for index in range(len(COUNTER_NAMES))]
    for stream in streams:
        values += [(reg_stream(stream, offset), 0, 0xFFFF_FFFF) for offset in range(0x00, 0x28, 4)]
        for level in range(NUM_LEVELS):
            values += [(reg_level(stream, level, offset), 0, 0xFFFF_FFFF) for offset in range(0x00, 0x20, 4)]
    return values


class OneCycleReset(TopTest):
    """rst_n low for one clock edge with stream 0 enabled and tiles, results and bursts in flight."""

    settings = Settings(seed="one-cycle-reset", watchdog=120_000, acc_pause=0.2, result_pause=0.2,
                        memory_pause=0.2, memory_latency=(10, 60))
    checked_streams = range(NUM_STREAMS)
    check_estimates = True
    reset_cycles = 1

    def configuration(self):
        classes, accs, _ = super().configuration()
        self.layout = (classes, accs, streams_of(s0=plain_stream(0, budget=20_000, grace=500),
                                                 s9=plain_stream(9, bytes_per_pixel=3, budget=20_000, grace=500)))
        return self.layout

    async def frames(self, first, count):
        env = self.env
        for frame in range(first, first + count):
            for stream in (0, 9):
                for level, tile_x, tile_y in env.model.streams[stream].tiles():
                    await env.send(env.rng.randrange(NUM_PORTS), tile_header(stream, frame, tile_x, tile_y,
                                                                             length=env.rng.randint(1, 2048)))

    async def check_reset_values(self):
        env = self.env
        wrong = []
        registers = reset_values(self.checked_streams, self.check_estimates)
        for address, value, mask in registers:
            read = await env.regs.read(address)
            if read & mask != value:
                wrong.append(f"{address:#06x} reads {read:#x}, expected {value:#x}")
        now = await env.regs.read(REG_NOW)
        if abs(now - env.cycle()) > NOW_TOLERANCE:
            wrong.append(f"NOW reads {now}, {env.cycle()} cycles after reset")
        if wrong:
            env.model.error(f"after a reset of {self.reset_cycles} cycles at {self.point}, {len(wrong)} registers "
                            f"differ from their reset value: {wrong[:8]}")
        env.log.info("after the reset at %s: %d registers read", self.point, len(registers))

    async def reset_once(self, point):
        env = self.env
        self.point = point
        env.log.info("reset of %d cycles at %s, cycle %d, %d bursts seen", self.reset_cycles, point, env.cycle(),
                     env.surface.bursts)
        await env.reset_fabric(*self.layout, cycles=self.reset_cycles, after_reset=self.check_reset_values)

    async def scenario(self):
        env = self.env
        await self.frames(0, 3)
        await env.wait_for(lambda: env.surface.bursts > 20 and any(not agent.idle() for agent in env.accs), step=4)
        await self.reset_once("mid traffic")
        await self.frames(0, 3)


class OneCycleResetRepeated(OneCycleReset):
    """A one-cycle reset while tiles come in, while the first tiles go out, under result bursts, right after a
    record and with the fabric idle, each followed by traffic."""

    settings = Settings(seed="one-cycle-resets", watchdog=200_000, acc_pause=0.2, result_pause=0.2,
                        memory_pause=0.2, memory_latency=(10, 60))
    checked_streams = (0,)
    check_estimates = False

    async def scenario(self):
        env = self.env
        await self.frames(0, 1)
        await env.wait_for(lambda: env.ingress_monitor.accepted[0] + env.ingress_monitor.accepted[1] > 6, step=1)
        await self.reset_once("ingress")

        await self.frames(0, 1)
        await env.wait_for(lambda: any(tile.acc is not None for tile in env.model.tiles), step=1)
        await self.reset_once("first dispatch")

        await self.frames(0, 1)
        await env.wait_for(lambda: env.surface.bursts > 10 and env.surface.outstanding, step=1)
        await self.reset_once("result bursts")

        await self.frames(0, 1)
        await env.wait_for(lambda: env.model.records, step=1)
        await self.reset_once("first record")

        await self.frames(0, 1)
        await env.wait_quiet()
        await self.reset_once("idle")

        await self.frames(0, 2)


# WINDOW RESTART
class WindowRestart(TopTest):
    """One-tile frames of a stream: frame F is written, its record freed and its context returned, then a tile
    of F + 0x8000 restarts the window, ten times over."""

    settings = Settings(seed="window-restart", watchdog=60_000)
    streams = (11,)
    restarts = 10

    def configuration(self):
        classes, accs, _ = super().configuration()
        configs = {f"s{stream}": plain_stream(stream, frame_width=16, frame_height=12, ring_log2=2)
                   for stream in self.streams}
        return classes, accs, streams_of(**configs)

    def chain(self, stream):
        first = (0x0123 + 0x0101 * stream) & 0xFFFF
        return [(first + 0x8000 * step) & 0xFFFF for step in range(self.restarts + 1)]

    async def run_chain(self, stream):
        env = self.env
        model = env.model
        software = env.software
        for step, frame in enumerate(self.chain(stream)):
            await env.send(stream % NUM_PORTS, tile_header(stream, frame, 0, 0, length=64 + stream, model=step % 8))
            await env.wait_for(lambda: sum(1 for record_stream, _ in model.records if record_stream == stream)
                               > step, step=4)
            await software.free(stream, model.frames[stream].ring_write)
            if frame in model.frames[stream].frames:
                model.error(f"stream {stream}: frame {frame:#x} still holds its context after its record was freed")

    async def log_records(self):
        """Logs the AW of every record with its stream and frame, to place a checker failure."""
        env = self.env
        dut = env.dut
        while True:
            await RisingEdge(dut.clk)
            if dut.m_axi_awvalid.value != 1 or dut.m_axi_awready.value != 1:
                continue
            address = int(dut.m_axi_awaddr.value)
            for stream in self.streams:
                config = env.model.streams[stream]
                if config.ring_base <= address < config.ring_base + (RECORD_BYTES << config.ring_log2):
                    index = self.records_issued[stream]
                    self.records_issued[stream] += 1
                    env.log.info("stream %d: AW of record %d (frame %#06x) at cycle %d", stream, index,
                                 self.chain(stream)[index], env.cycle())

    async def scenario(self):
        env = self.env
        model = env.model
        for stream in self.streams:
            env.software.consume[stream] = False
        self.records_issued = defaultdict(int)
        logger = cocotb.start_soon(self.log_records())
        tasks = [cocotb.start_soon(self.run_chain(stream)) for stream in self.streams]
        for task in tasks:
            await task
        logger.cancel()

        for stream in self.streams:
            got = [(fields["frame"], fields["reason"], fields["written"], fields["missing"])
                   for record_stream, fields in model.records if record_stream == stream]
            want = [(frame, 0, 1, 0) for frame in self.chain(stream)]
            if got != want:
                model.error(f"stream {stream}: records (frame, reason, written, missing) {got}, expected {want}")
        skipped = await env.regs.read(reg_counter(COUNTER_INDEX["FRAMES_SKIPPED"]))
        if skipped != self.restarts * len(self.streams):
            model.error(f"FRAMES_SKIPPED {skipped}, expected {self.restarts * len(self.streams)}")


class WindowRestartEveryStream(WindowRestart):
    """The same on all 32 streams at once, so whichever stream the record order checker watches sees it."""

    settings = Settings(seed="window-restart-all", watchdog=120_000)
    streams = tuple(range(NUM_STREAMS))


# POWER-UP WITH A ONE-CYCLE RESET
class PowerUpEnv(YtdEnv):
    power_up = True


class PowerUpOneCycleLow(TopTest):
    """Every flop at its random start value and rst_n low for one cycle, then eight tiles of stream 2, whose
    LATE_DROP is set, for accelerator 0."""

    settings = Settings(seed="power-up", watchdog=10_000)
    stream = 2
    tiles = 8
    dispatch_cycles = 3000

    def build_phase(self):
        self.env = PowerUpEnv("env", self)

    def configuration(self):
        classes, _, _ = super().configuration()
        accs = [AccConfig(enable=index == 0, affinity=1, jobs=4, cells=4096) for index in range(NUM_ACCS)]
        config = plain_stream(self.stream, frame_width=64, frame_height=24, budget=200_000, late_drop=True)
        return classes, accs, streams_of(s2=config)

    async def scenario(self):
        env = self.env
        model = env.model
        level = model.streams[self.stream].levels[0]
        for number in range(self.tiles):
            tile_x, tile_y = number % level.tiles_x, number // level.tiles_x
            await env.send(number % NUM_PORTS, tile_header(self.stream, 0, tile_x, tile_y,
                                                           length=env.rng.randint(200, 1500)))

        # A tile dropped inside the fabric never reaches the model, so the wait for it is bounded
        expected = {"LATE_DROP": 0, "LATE_DISPATCH": 0, "MISSING": 0, "WRITTEN": self.tiles}
        end = env.cycle() + self.dispatch_cycles
        while env.cycle() < end and (len(model.tiles) < self.tiles or any(tile.acc is None for tile in model.tiles)):
            await ClockCycles(env.dut.clk, 16)
        dispatched = sum(1 for tile in model.tiles if tile.acc is not None)
        if dispatched < self.tiles:
            seen = {name: await env.regs.read(reg_counter(COUNTER_INDEX[name])) for name in expected}
            model.error(f"after a one-cycle reset at power-up: {dispatched} of {self.tiles} tiles dispatched "
                        f"within {self.dispatch_cycles} cycles, counters {seen}")
        await env.wait_quiet()

        seen = {name: await env.regs.read(reg_counter(COUNTER_INDEX[name])) for name in expected}
        env.log.info("after the power-up: %s, tiles ended %s", seen, [tile.final for tile in model.tiles])
        if seen != expected:
            model.error(f"after a one-cycle reset at power-up: counters {seen}, expected {expected}")
        unwritten = [(tile.uid, tile.final) for tile in model.tiles if tile.final != "written"]
        if len(model.tiles) != self.tiles or unwritten:
            model.error(f"after a one-cycle reset at power-up: {len(model.tiles)} tiles, not written {unwritten}")


# CREDIT RETURNS AROUND A FLUSH START
# Cycles from the cause to the test's answer to acc_reset_req, past the last return of a sweep
ANSWER_CYCLES = 10


class CreditReturnAroundFlush(TopTest):
    """Accelerator 0 idle with full counters gets a return of 1 to 3 jobs and cells in each cycle from just
    before a flush cause to past the latest flush start, once per flush, for each of the three causes."""

    settings = Settings(seed="credit-around-flush", watchdog=60_000)
    jobs = 4
    cells = 512
    names = ["FLUSH_CREDIT", "CREDIT_ERROR", "FLUSH"]

    # Return cycles relative to the cause, or to the setup phase of the ACC_CTRL write
    sweeps = (("acc_reset", range(-1, 6)), ("acc_error", range(-1, 6)), ("register", range(-1, 10)))

    def configuration(self):
        classes, _, streams = super().configuration()
        accs = [AccConfig(enable=index == 0, affinity=1, jobs=self.jobs, cells=self.cells) for index in range(NUM_ACCS)]
        return classes, accs, streams

    async def before(self, cycle):
        """Waits for the edge before a cycle, so that a value driven now is sampled in that cycle."""
        env = self.env
        if env.cycle() >= cycle:
            env.model.error(f"cycle {cycle} already passed, now {env.cycle()}")
        while env.cycle() < cycle - 1:
            await RisingEdge(env.dut.clk)

    async def present_return(self, cycle, amount):
        agent = self.env.accs[0]
        await self.before(cycle)
        agent.credit_valid.value = 1
        agent.credit_jobs.value = amount
        agent.credit_cells.value = amount
        await RisingEdge(self.env.dut.clk)
        agent.credit_valid.value = 0
        agent.credit_jobs.value = 0
        agent.credit_cells.value = 0

    async def pulse(self, signal, cycle, length):
        await self.before(cycle)
        signal.value = 1
        await ClockCycles(self.env.dut.clk, length)
        signal.value = 0

    async def write_flush(self, setup):
        """ACC_CTRL of accelerator 0 written with ENABLE and FLUSH, the setup phase in the given cycle.
        Returns the cycle in which the access completes."""
        env = self.env
        async with env.regs.lock:
            await self.before(setup)
            completion, _, _ = await hand_access(env, reg_acc(0, ACC_CTRL), write=True, value=0b11)
        return completion

    async def answer_request(self, cause, start):
        """Pulses acc_reset once acc_reset_req is high, well after the return, then drops acc_error."""
        env = self.env
        agent = env.accs[0]
        await self.before(start + ANSWER_CYCLES)
        for _ in range(200):
            if agent.reset_request.value == 1:
                break
            await RisingEdge(env.dut.clk)
        else:
            # The one-cycle acc_reset of the cause may already count as the handshake
            if cause != "acc_reset":
                env.model.error(f"{cause} at {start}: no acc_reset_req within 200 cycles")
        if agent.reset_request.value == 1:
            await self.pulse(agent.reset, env.cycle() + 2, 3)
        if cause == "acc_error":
            await ClockCycles(env.dut.clk, 4)
            agent.error_input.value = 0

    async def flush_end(self, what):
        env = self.env
        for _ in range(100):
            status = await env.regs.read(reg_acc(0, ACC_STATUS))
            if not status >> 8 & 1:
                credits = (status & 0x1F, status >> 16 & 0x7FFF)
                if credits != (self.jobs, self.cells):
                    env.model.error(f"{what}: ACC_STATUS jobs {credits[0]} and cells {credits[1]} after the flush, "
                                    f"expected {self.jobs} and {self.cells}")
                return
            await ClockCycles(env.dut.clk, 16)
        env.model.error(f"{what}: flush not ended")

    async def watch_request(self, first, last):
        """acc_reset_req of accelerator 0 in each cycle from first to last, sampled in the middle of the cycle."""
        env = self.env
        self.request = {}
        while env.cycle() + 1 < first:
            await FallingEdge(env.dut.clk)
        while env.cycle() + 1 <= last:
            self.request[env.cycle() + 1] = int(env.accs[0].reset_request.value)
            await FallingEdge(env.dut.clk)

    def expected(self, cause, cause_cycle, returned, answer):
        """The counter the return must move, or None where the rule allows either."""
        if returned < cause_cycle:
            return "CREDIT_ERROR"

        # Only a flush raises acc_reset_req, and it cannot end before acc_reset is seen high. With the request
        # high from the cycle before the return up to the test's own acc_reset, the return falls inside the flush.
        if all(self.request.get(cycle) for cycle in range(returned - 1, answer)):
            return "FLUSH_CREDIT"
        # The flush ends only after the test's own acc_reset pulse for these two causes
        latest_start = {"acc_error": cause_cycle + FLUSH_START_CYCLES,
                        "register": cause_cycle + REGISTER_EFFECT_CYCLES + FLUSH_START_CYCLES}.get(cause)
        if latest_start is not None and returned > latest_start:
            return "FLUSH_CREDIT"
        return None

    async def run_case(self, cause, offset):
        env = self.env
        model = env.model
        agent = env.accs[0]
        amount = 1 + (offset + 1) % 3
        before = {name: await env.regs.read(reg_counter(COUNTER_INDEX[name])) for name in self.names}
        start = env.cycle() + 8
        returned = start + offset
        task = cocotb.start_soon(self.present_return(returned, amount))
        watcher = cocotb.start_soon(self.watch_request(start - 2, start + ANSWER_CYCLES))
        if cause == "acc_reset":
            await self.pulse(agent.reset, start, 1)
            cause_cycle = start
        elif cause == "acc_error":
            await self.before(start)
            agent.error_input.value = 1
            cause_cycle = start
        else:
            # The access completes within the cycles of its access phase, so the return can fall before it
            completion = await self.write_flush(start)
            cause_cycle = start + 1 if completion is None else completion
        await task
        what = f"{cause} at {cause_cycle}, return of {amount} at {returned}"
        await self.answer_request(cause, start)
        await watcher
        high = [cycle for cycle, value in self.request.items() if value]
        requested = f"acc_reset_req high in {high[0]} to {high[-1]}" if high else "acc_reset_req low"
        await self.flush_end(what)
        await ClockCycles(env.dut.clk, COUNT_CYCLES + 8)
        after = {name: await env.regs.read(reg_counter(COUNTER_INDEX[name])) for name in self.names}
        seen = {name: after[name] - before[name] for name in self.names}

        want = self.expected(cause, cause_cycle, returned, start + ANSWER_CYCLES)
        counted = {name: seen[name] for name in ("FLUSH_CREDIT", "CREDIT_ERROR")}
        if want is not None:
            allowed = [{name: int(name == want) for name in counted}]
        else:
            allowed = [{"FLUSH_CREDIT": 1, "CREDIT_ERROR": 0}, {"FLUSH_CREDIT": 0, "CREDIT_ERROR": 1}]
        env.log.info("%s, %s: counters moved by %s, allowed %s", what, requested, seen, allowed)
        self.outcomes.append((cause, returned - cause_cycle, counted["FLUSH_CREDIT"], counted["CREDIT_ERROR"]))
        if counted not in allowed:
            model.error(f"{what}: FLUSH_CREDIT +{counted['FLUSH_CREDIT']} and CREDIT_ERROR "
                        f"+{counted['CREDIT_ERROR']}, expected {' or '.join(str(case) for case in allowed)}")
        if seen["FLUSH"] != 1:
            model.error(f"{what}: FLUSH +{seen['FLUSH']}, expected 1")

        # A wrong count is reported above, so the final counter check takes these counts as seen
        model.counters["FLUSH"] += 1
        for name, value in counted.items():
            model.counters[name] += value

    async def scenario(self):
        env = self.env
        agent = env.accs[0]

        # The test drives acc_reset, so the agent's own handshake stands aside
        agent.in_reset = True
        self.outcomes = []
        for cause, offsets in self.sweeps:
            for offset in offsets:
                await self.run_case(cause, offset)
        env.log.info("cause, return cycle from the cause, FLUSH_CREDIT and CREDIT_ERROR moved: %s", self.outcomes)
        agent.in_reset = False


# TESTS
@cocotb.test()
async def test_results_cut_by_flush(dut):
    """Late and accepted results cut by acc_error and by an accelerator reset each count in one counter."""
    await uvm_root().run_test(ResultsCutByFlush)


@cocotb.test()
async def test_counter_timing(dut):
    """Each counter shows its event to a read that starts the rule's number of cycles after it."""
    await uvm_root().run_test(CounterTiming)


@cocotb.test()
async def test_apb_read_across_reset(dut):
    """A read of ID whose setup phase comes before rst_n falls, held across resets of 2 to 6 cycles."""
    await uvm_root().run_test(ApbReadAcrossReset)


@cocotb.test()
async def test_apb_setup_in_reset(dut):
    """A read of ID whose setup phase is in the first or the last cycle of resets of 2 to 6 cycles."""
    await uvm_root().run_test(ApbSetupInReset)


@cocotb.test()
async def test_apb_write_across_reset(dut):
    """A write of IRQ_ENABLE held across resets of 2 to 6 cycles takes effect."""
    await uvm_root().run_test(ApbWriteAcrossReset)


@cocotb.test()
async def test_apb_across_one_cycle_reset(dut):
    """Reads of ID and writes of IRQ_ENABLE held across a reset of one cycle."""
    await uvm_root().run_test(ApbAcrossOneCycleReset)


@cocotb.test()
async def test_result_header_before_last_beat(dut):
    """Result headers presented while their tiles are still sent count nothing in CAS_LOST."""
    await uvm_root().run_test(ResultHeaderBeforeLastBeat)


@cocotb.test()
async def test_one_cycle_reset(dut):
    """A one-cycle reset in mid traffic fires no assertion and leaves every register at its reset value."""
    await uvm_root().run_test(OneCycleReset)


@cocotb.test()
async def test_one_cycle_reset_repeated(dut):
    """One-cycle resets at five points of the traffic, each followed by traffic."""
    await uvm_root().run_test(OneCycleResetRepeated)


@cocotb.test()
async def test_window_restart_every_stream(dut):
    """Every stream restarts its window 0x7FFF frames past the next one, ten times over."""
    await uvm_root().run_test(WindowRestartEveryStream)


@cocotb.test()
async def test_credit_return_around_flush_start(dut):
    """Credit returns from one cycle before a flush cause to past the flush start each count exactly once."""
    await uvm_root().run_test(CreditReturnAroundFlush)


@cocotb.test()
async def test_power_up_one_low_cycle_state3(dut):
    """A one-cycle rst_n from the start state of seed 3 leaves every tile written on time."""
    await uvm_root().run_test(PowerUpOneCycleLow)


@cocotb.test()
async def test_power_up_one_low_cycle_state7(dut):
    """A one-cycle rst_n from the start state of seed 7 leaves every tile written on time."""
    await uvm_root().run_test(PowerUpOneCycleLow)


@cocotb.test()
async def test_power_up_one_low_cycle_state13(dut):
    """A one-cycle rst_n from the start state of seed 13 leaves every tile written on time."""
    await uvm_root().run_test(PowerUpOneCycleLow)


@cocotb.test()
async def test_power_up_one_low_cycle_state17(dut):
    """A one-cycle rst_n from the start state of seed 17 leaves every tile written on time."""
    await uvm_root().run_test(PowerUpOneCycleLow)


@cocotb.test()
async def test_power_up_one_low_cycle_state29(dut):
    """A one-cycle rst_n from the start state of seed 29 leaves every tile written on time."""
    await uvm_root().run_test(PowerUpOneCycleLow)


@cocotb.test()
async def test_power_up_one_low_cycle_state31(dut):
    """A one-cycle rst_n from the start state of seed 31 leaves every tile written on time."""
    await uvm_root().run_test(PowerUpOneCycleLow)


@cocotb.test()
async def test_power_up_one_low_cycle_state47(dut):
    """A one-cycle rst_n from the start state of seed 47 leaves every tile written on time."""
    await uvm_root().run_test(PowerUpOneCycleLow)


@cocotb.test()
async def test_power_up_one_low_cycle_state83(dut):
    """A one-cycle rst_n from the start state of seed 83 leaves every tile written on time."""
    await uvm_root().run_test(PowerUpOneCycleLow)
