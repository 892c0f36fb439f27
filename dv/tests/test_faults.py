"""Top-level tests of accelerator faults, flushes, resets and timeouts under traffic."""

import itertools
import random
from dataclasses import replace

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from cocotbext.axi import AxiStreamFrame
from pyuvm import uvm_root

from env.accelerator import FLUSH_START_CYCLES, TIMEOUT_ACT_CYCLES, TIMEOUT_ACT_REAL_CYCLES, Packet, packet_beats
from env.environment import Settings, TopTest, YtdEnv
from env.ingress import pause_pattern
from env.traffic import FrameTraffic, random_stream
from model.spec import (
    ACC_CELLS, ACC_CTRL, ACC_JOBS, ACC_STATUS, BLOCK_ID, COUNTER_INDEX, COUNTER_NAMES, INGRESS_MASK, NUM_ACCS,
    NUM_PORTS, NUM_STREAMS, REG_ID, REG_TIMEOUT, AccConfig, ClassConfig, payload_beats, reg_acc, reg_counter,
    unpack_acc_header,
)
from model.ytd_model import ADMITTED, OPEN, result_image, result_packet
from test_top import plain_stream, streams_of, tile_header

# Decided tiles an accelerator can lose at a flush: two not yet presented and one cut
LOST_PER_FLUSH = 3

# A flush whose cause is this close to a tile's last B may count the tile in CAS_LOST
CAS_LOST_CYCLES = 4

# First header a flush can let through, counted from its end. A decision in flight at the start fails its checks
# even when the flush is over by then, so only a turn after the end dispatches. That turn needs the job credits,
# which load one cycle past the end, and its commit is on the bus 10 cycles later, decided in the cycle before.
HEADER_AFTER_END_CYCLES = 1 + 10

# Results are held from this long before a frame's deadline close. It covers the cycles from the model's verdict
# to the header's handshake, including a port held quiet around a flush cause.
CLOSE_HOLD_CYCLES = 32


class FaultEnv(YtdEnv):
    """The top-level environment with flush accounting in the accelerators and open outcomes settled."""

    fault_accounting = True

    async def counter_values(self, names):
        return {name: await self.regs.read(reg_counter(COUNTER_INDEX[name])) for name in names}

    async def final_checks(self):
        await self.settle_choices()
        await super().final_checks()

    async def settle_choices(self):
        """Picks, among the outcomes the specification leaves open, the one the counters show."""
        model = self.model
        values = dict(zip(COUNTER_NAMES, await self.regs.counters()))

        # Tiles lost at a flush count for the accelerator they were decided for
        lost = [tile for tile in model.tiles if tile.lost]
        if lost:
            extra = {index: values[f"ACC_TILES{index}"] - model.counters[f"ACC_TILES{index}"]
                     for index in range(NUM_ACCS)}
            if self.assign_lost(lost, dict(extra)):
                for index, count in extra.items():
                    model.counters[f"ACC_TILES{index}"] += count
                self.log.info("%d tiles lost at flushes, per accelerator %s", len(lost),
                              {index: count for index, count in extra.items() if count})
            else:
                model.error(f"ACC_TILES {[values[f'ACC_TILES{index}'] for index in range(NUM_ACCS)]} fit no "
                            f"flush for the {len(lost)} tiles never presented")

        if not model.choices:
            return
        names = sorted({name for _, outcomes in model.choices for outcome in outcomes for name in outcome})
        for pick in itertools.product(*[outcomes for _, outcomes in model.choices]):
            total = {name: sum(outcome.get(name, 0) for outcome in pick) for name in names}
            if all(model.counters[name] + total[name] == values[name] for name in names):
                for name in names:
                    model.counters[name] += total[name]
                self.log.info("open outcomes settled as %s", list(zip([what for what, _ in model.choices], pick)))
                return
        model.error(f"counters {[(name, values[name], model.counters[name]) for name in names]} fit none of the "
                    f"open outcomes {model.choices}")

    def assign_lost(self, lost, extra):
        events = self.model.flush_events
        room = [LOST_PER_FLUSH] * len(events)

        def candidates(tile):
            return [number for number, (index, cause) in enumerate(events)
                    if self.model.accs[index].accepts(tile.header.model, tile.cells)
                    and tile.end_cycle < cause + FLUSH_START_CYCLES + 2]

        def place(position):
            if position == len(lost):
                return all(count == 0 for count in extra.values())
            for number in candidates(lost[position]):
                index = events[number][0]
                if room[number] and extra.get(index, 0) > 0:
                    room[number] -= 1
                    extra[index] -= 1
                    if place(position + 1):
                        return True
                    room[number] += 1
                    extra[index] += 1
            return False

        return place(0)


class FaultTest(TopTest):

    flushes_caused = 0

    def build_phase(self):
        self.env = FaultEnv("env", self)

    async def set_timeout(self, cycles):
        env = self.env
        await env.regs.write(REG_TIMEOUT, cycles)
        await ClockCycles(env.dut.clk, 2)
        for agent in env.accs:
            agent.timeout = cycles

    async def register_flush(self, index):
        env = self.env
        agent = env.accs[index]
        await agent.quiesce()
        await env.regs.write(reg_acc(index, ACC_CTRL), 0b11)
        agent.start_flush(env.cycle())
        await ClockCycles(env.dut.clk, FLUSH_START_CYCLES + 4)
        agent.thaw()

    async def fault(self, index, kind):
        env = self.env
        env.log.info("acc %d: %s at cycle %d", index, kind, env.cycle())
        self.flushes_caused += 1
        if kind == "register":
            await self.register_flush(index)
        else:
            await env.accs[index].fail(kind)

    async def settle_lost(self, quiet=1500, step=64, limit=30_000):
        """Waits until nothing moves but tiles never presented, then ends those at their flushes."""
        env = self.env
        await env.wait_ingress_idle()
        calm_for = 0
        before = None
        start = env.cycle()
        while calm_for < quiet:
            await ClockCycles(env.dut.clk, step)
            tiles, _ = env.model.unresolved()
            state = (len(tiles), sum(1 for tile in env.model.tiles if tile.acc is not None), env.surface.bursts)
            busy = [(agent.index, len(agent.jobs), agent.jobs_held, agent.credits_due, agent.driver.idle())
                    for agent in env.accs if not agent.idle()]
            calm = all(tile.acc is None for tile in tiles) and not busy and env.memory.idle()
            calm_for = calm_for + step if calm and state == before else 0
            before = state
            if env.cycle() - start > limit:
                env.model.error(f"traffic still moving {limit} cycles after the last tile: accelerators {busy}, "
                                f"{len(tiles)} tiles without outcome")
                break
        lost = env.model.declare_lost()
        if lost:
            env.log.info("%d tiles never presented, lost at flushes", len(lost))

    async def wait_until(self, condition, limit, what):
        for _ in range(limit):
            if condition():
                return True
            await RisingEdge(self.env.dut.clk)
        self.env.model.error(f"{what} not reached within {limit} cycles")
        return False

    async def compare_counters(self, names, when):
        """Counters checked before a fabric reset clears them."""
        model = self.env.model
        values = await self.env.counter_values(names)
        wrong = [f"{name} {values[name]} (expected {model.counters[name]})" for name in names
                 if values[name] != model.counters[name]]
        if wrong:
            model.error(f"counters {when}: " + ", ".join(wrong))

    async def counters_delta(self, before):
        after = await self.env.counter_values(list(before))
        return {name: after[name] - before[name] for name in before if after[name] != before[name]}


# RANDOM FAULTS
class RandomFaults(FaultTest):
    """Random frames on several streams while accelerators fail, reset themselves and are flushed."""

    settings = Settings(seed="random-faults", watchdog=160_000, ingress_pause=0.2, acc_pause=0.2,
                        result_pause=0.2, memory_pause=0.2, memory_latency=(10, 80), result_latency=(4, 120))
    stream_count = 3
    frame_count = 5
    fault_count = 8
    kinds = ("error", "reset", "register")
    error_rate = 0.04

    def configuration(self):
        rng = random.Random(f"{self.settings.seed}-config")
        classes = [ClassConfig(weight=rng.randint(1, 8)) for _ in range(4)]
        self.models = [1, 4, 7, 11]
        accs = []
        for index in range(NUM_ACCS):
            affinity = (1 << self.models[index % 4]) | (1 << rng.choice(self.models))
            accs.append(AccConfig(affinity=affinity, jobs=rng.randint(1, 5), cells=rng.randint(24, 160)))
        streams = [None] * NUM_STREAMS
        self.streams = {}
        for index in rng.sample(range(NUM_STREAMS), self.stream_count):
            config = replace(random_stream(rng, index, max_grid=3), budget=14_000, grace=400)
            streams[index] = self.streams[index] = config
        self.first_frames = {index: rng.getrandbits(16) for index in self.streams}
        return classes, accs, streams

    def fault_target(self, rng):
        return rng.randrange(NUM_ACCS)

    async def inject(self, rng):
        env = self.env
        kinds = [self.kinds[number % len(self.kinds)] for number in range(self.fault_count)]
        rng.shuffle(kinds)
        for kind in kinds:
            await ClockCycles(env.dut.clk, rng.randint(600, 1800))
            index = self.fault_target(rng)
            if index is not None:
                await self.fault(index, kind)

    async def prepare(self, rng):
        env = self.env
        for agent in env.accs:
            agent.reset_delay = (10, 150)
            agent.error_when = lambda job, rng=random.Random(f"{self.settings.seed}-tuser{agent.index}"): \
                rng.random() < self.error_rate

    async def finish(self, rng):
        pass

    async def scenario(self):
        env = self.env
        rng = random.Random(f"{self.settings.seed}-faults")
        await self.prepare(rng)
        traffic = FrameTraffic(env, random.Random(self.settings.seed), self.streams, self.first_frames,
                               self.frame_count, self.models, list(range(4)))
        injector = cocotb.start_soon(self.inject(rng))
        await traffic.run()
        await injector
        await self.finish(rng)
        await self.settle_lost()
        await env.wait_quiet()
        model = env.model
        flushes = len(model.flush_events)
        self.flushes_caused += sum(len(agent.cuts) for agent in env.accs)
        if flushes != self.flushes_caused:
            model.error(f"{flushes} flushes seen for {self.flushes_caused} faults")
        missing = sum(1 for tile in model.tiles if tile.final == "missing")
        written = sum(1 for tile in model.tiles if tile.final == "written")
        env.log.info("%d flushes, %d tiles written, %d missing", flushes, written, missing)
        if not written or not missing:
            model.error(f"{written} tiles written and {missing} missing, the faults did not mix with traffic")


class RandomFaultsShortResults(RandomFaults):
    """Another draw with four streams, more faults and results that end a row early."""

    settings = replace(RandomFaults.settings, seed="random-faults-short", result_latency=(4, 60))
    stream_count = 4
    frame_count = 4
    fault_count = 10
    short_rate = 0.03

    async def prepare(self, rng):
        await super().prepare(rng)
        for agent in self.env.accs:
            agent.short_when = lambda job, rng=random.Random(f"{self.settings.seed}-short{agent.index}"): \
                rng.random() < self.short_rate


class RandomResetCuts(RandomFaults):
    """Random traffic in which accelerators reset themselves in the middle of a result."""

    settings = replace(RandomFaults.settings, seed="reset-cuts", reset_cut=0.05)
    fault_count = 0
    frame_count = 6

    async def prepare(self, rng):
        await super().prepare(rng)
        self.polling = True
        self.poller = cocotb.start_soon(self.poll_status(random.Random(f"{self.settings.seed}-poll")))

    async def poll_status(self, rng):
        """ACC_STATUS reads in traffic, each checked against the credits in flight and the decided tiles."""
        while self.polling:
            await ClockCycles(self.env.dut.clk, rng.randint(60, 240))
            await self.env.regs.read(reg_acc(rng.randrange(NUM_ACCS), ACC_STATUS))

    async def finish(self, rng):
        self.polling = False
        await self.poller

    async def scenario(self):
        await super().scenario()
        env = self.env
        model = env.model
        checks = env.invariants.checks
        env.log.info("%d ACC_STATUS reads in traffic matched the next headers, %d of them with decided tiles "
                     "not yet presented", checks["decided tiles"], checks["decided tiles seen"])
        if not checks["decided tiles seen"]:
            model.error("no ACC_STATUS read caught a decided tile before its header")
        cuts = [(agent.index, tile, rows) for agent in env.accs for tile, rows in agent.cuts]
        env.log.info("%d results cut by a reset: %s", len(cuts),
                     [(index, tile.uid, rows) for index, tile, rows in cuts])
        if len(cuts) < 4 or len({index for index, _, _ in cuts}) < 2:
            model.error(f"{len(cuts)} results cut on {len({index for index, _, _ in cuts})} accelerators, "
                        f"too few for the test")
        if not any(rows > 1 for _, _, rows in cuts):
            model.error("no result was cut after its first row")
        for index, tile, rows in cuts:
            entry = env.invariants.tiles.get(tile.uid)
            if tile.final != "missing" or entry is None or entry.written_cycle is not None:
                model.error(f"acc {index}: tile {tile.uid} cut after {rows} rows ends {tile.final}, written at "
                            f"{entry.written_cycle if entry else None}")


class RandomTimeouts(RandomFaults):
    """Random traffic with results that never come, come after the timeout or stop half way."""

    settings = Settings(seed="random-timeouts", watchdog=100_000, ingress_pause=0.1, acc_pause=0.1,
                        result_pause=0.1, memory_pause=0.1, memory_latency=(10, 60), result_latency=(4, 80))
    timeout_cycles = 900
    fault_count = 4
    kinds = ("error", "reset", "register", "sink-stall")
    error_rate = 0.0

    def planned(self, job):
        roll = self.plan_rng.random()
        beyond = self.timeout_cycles + TIMEOUT_ACT_CYCLES
        if roll < 0.03:
            return "silent"
        if roll < 0.07:
            return ("late", self.plan_rng.randint(40, 400))
        if roll < 0.11:
            return ("stall", self.plan_rng.randint(0, 2), beyond + self.plan_rng.randint(40, 400))
        return None

    def fault_target(self, rng):
        """An accelerator with no planned timeout pending, so a flush never meets one."""
        quiet = [agent.index for agent in self.env.accs
                 if not any(job.plan for job in agent.jobs)
                 and not (agent.sending is not None and agent.sending.plan)]
        return rng.choice(quiet) if quiet else None

    async def fault(self, index, kind):
        if kind != "sink-stall":
            await super().fault(index, kind)
            return
        env = self.env
        agent = env.accs[index]
        env.log.info("acc %d: tile stream held for %d cycles at %d", index, self.timeout_cycles + 300, env.cycle())
        agent.sink.pause = True
        await ClockCycles(env.dut.clk, self.timeout_cycles + 300)
        agent.sink.pause = False

    async def prepare(self, rng):
        await super().prepare(rng)
        await self.set_timeout(self.timeout_cycles)
        self.plan_rng = random.Random(f"{self.settings.seed}-plans")
        for agent in self.env.accs:
            agent.plan = self.planned

    async def finish(self, rng):
        """Silent jobs keep their tags until their accelerator is flushed."""
        env = self.env
        await env.wait_ingress_idle()
        for agent in env.accs:
            agent.plan = None
        for agent in env.accs:
            while True:
                await env.wait_for(lambda: agent.driver.idle() and not [job for job in agent.jobs
                                                                     if job.plan != "silent"], step=32)
                silent = [job for job in agent.jobs if job.plan == "silent"]
                if not silent:
                    break
                due = max(job.last_beat for job in silent) + self.timeout_cycles + TIMEOUT_ACT_CYCLES + 40
                await env.wait_for(lambda: env.cycle() >= due, step=16)
                await self.fault(agent.index, rng.choice(("error", "reset", "register")))
                await env.wait_for(lambda: not agent.flushing, step=8)
        timed_out = sum(1 for tile in env.model.tiles if tile.timed_out)
        env.log.info("%d tiles timed out", timed_out)
        if not timed_out:
            env.model.error("no tile timed out")


# RESETS WITH AN ACCESS IN THE FIRST CYCLE
class FirstCycleAfterReset(FaultTest):
    """One reset in the middle of traffic, then an access on every port in the first cycle after it."""

    settings = Settings(seed="first-cycle", watchdog=80_000, acc_pause=0.2, result_pause=0.2, memory_pause=0.2,
                        memory_latency=(10, 60))
    cause = "fabric"
    target = 3

    def configuration(self):
        classes, _, _ = super().configuration()
        accs = [AccConfig(jobs=3, cells=128) for _ in range(NUM_ACCS)]
        self.layout = (classes, accs, streams_of(s8=plain_stream(8, budget=8000, grace=200),
                                                 s9=plain_stream(9, bytes_per_pixel=3, budget=8000, grace=200)))
        return self.layout

    async def frames(self, first, count):
        env = self.env
        for frame in range(first, first + count):
            for stream in (8, 9):
                for level, tile_x, tile_y in env.model.streams[stream].tiles():
                    await env.send(env.rng.randrange(4), tile_header(stream, frame, tile_x, tile_y,
                                                                      length=env.rng.randint(1, 2048)))

    def drive_header(self, port, header):
        """Puts a header beat on an idle port now and hands the payload to the port's source."""
        env = self.env
        dut = env.dut
        agent = env.ingress[port]
        head, payload = agent.build_packet(header)
        agent.queued.append(payload)
        getattr(dut, f"in{port}_tdata").value = int.from_bytes(head, "little")
        getattr(dut, f"in{port}_tlast").value = 0
        getattr(dut, f"in{port}_tvalid").value = 1
        agent.source.send_nowait(AxiStreamFrame(payload))

    def present_result(self, index, tag, generation, beats=2):
        """Puts a result header beat on an idle result port now."""
        driver = self.env.accs[index].driver
        packet = Packet(packet_beats((tag | generation << 10).to_bytes(16, "little") + bytes(16 * beats)))
        return driver.present_now(packet)

    def return_credit(self, index, jobs, cells):
        agent = self.env.accs[index]
        agent.credit_valid.value = 1
        agent.credit_jobs.value = jobs
        agent.credit_cells.value = cells

        async def clear():
            await RisingEdge(self.env.dut.clk)
            agent.credit_valid.value = 0
            agent.credit_jobs.value = 0
            agent.credit_cells.value = 0
        cocotb.start_soon(clear())

    async def apb_read_now(self, address):
        """An APB read whose setup phase is in the current cycle, with the bus lock already held."""
        dut = self.env.dut
        dut.paddr.value = address
        dut.pwrite.value = 0
        dut.pprot.value = 0
        dut.pstrb.value = 0
        dut.psel.value = 1
        dut.penable.value = 0
        await RisingEdge(dut.clk)
        dut.penable.value = 1
        waited = 0
        while True:
            await RisingEdge(dut.clk)
            waited += 1
            if dut.pready.value == 1:
                data = int(dut.prdata.value)
                error = int(dut.pslverr.value)
                break
            if waited > 8:
                data, error = None, None
                break
        dut.psel.value = 0
        dut.penable.value = 0
        if waited > 2 or error:
            self.env.model.error(f"APB read of {address:#x} in the first cycle: pready after {waited} cycles, "
                                 f"PSLVERR {error}")
        return data

    def stale_tag(self, index):
        """A tag and generation no tile of this accelerator holds."""
        model = self.env.model
        for tile in model.tags.values():
            if tile.acc is not None and tile.acc != index:
                return tile.tag, tile.generation
        unused = next(tag for tag in range(1024) if tag not in model.tags)
        return unused, 63

    async def first_cycle_accesses(self):
        """Every port gets an access in the cycle in which the reset has just ended."""
        env = self.env
        model = env.model
        fabric = self.cause == "fabric"
        self.first_headers = []
        for port in range(NUM_PORTS):
            header = tile_header(8 + port % 2, self.next_frame, port // 2, 1, length=64 + 16 * port)
            self.first_headers.append(header)
            self.drive_header(port, header)
        self.first_packets = []
        for index in range(NUM_ACCS):
            flushed = fabric or index == self.target
            tag, generation = (0, 0) if flushed else self.stale_tag(index)
            self.first_packets.append(self.present_result(index, tag, generation))
            self.return_credit(index, *((1, 1) if flushed else (0, 0)))

        if fabric:
            block_id = await self.apb_read_now(REG_ID)
            if block_id != BLOCK_ID:
                model.error(f"ID {block_id} in the first cycle after reset")
        else:
            status = await self.apb_read_now(reg_acc(self.target, ACC_STATUS))
            config = model.accs[self.target]
            fields = (status & 0x1F, status >> 16 & 0x7FFF, status >> 8 & 1)
            if fields not in ((config.jobs, config.cells, 0), (0, 0, 1)):
                model.error(f"acc {self.target}: ACC_STATUS {status:#x} in the cycle its flush ends")

    async def scenario(self):
        env = self.env
        model = env.model
        await self.frames(0, 2)
        await env.wait_for(lambda: env.surface.bursts > 20 and any(agent.jobs for agent in env.accs), step=4)
        env.log.info("%s reset at cycle %d with %d bursts seen", self.cause, env.cycle(), env.surface.bursts)
        if self.cause == "fabric":
            self.next_frame = 0
            await env.wait_ingress_idle()
            await env.reset_fabric(*self.layout, first_cycle=self.first_cycle_accesses)
        else:
            self.next_frame = 2
            await self.accelerator_reset()
        model = env.model
        await env.wait_for(lambda: all(packet.done.is_set() for packet in self.first_packets), step=4)
        await env.wait_ingress_idle()

        firsts = [tile for tile in model.tiles if tile.header in self.first_headers]
        want = "DROP_DISABLED" if self.cause == "fabric" else ADMITTED
        if len(firsts) != NUM_PORTS or any(tile.outcome != want for tile in firsts):
            model.error(f"first-cycle tiles {[tile.outcome for tile in firsts]}, expected {NUM_PORTS} {want}")

        if self.cause == "fabric":
            for name in ("FLUSH_RESULT", "FLUSH_CREDIT"):
                if model.counters[name] != NUM_ACCS:
                    model.error(f"{model.counters[name]} first-cycle accesses seen taken for {name}")
            for index in range(NUM_ACCS):
                status = await env.regs.read(reg_acc(index, ACC_STATUS))
                config = model.accs[index]
                if (status & 0x1F, status >> 16 & 0x7FFF, status >> 8 & 1) != (config.jobs, config.cells, 0):
                    model.error(f"acc {index}: ACC_STATUS {status:#x} after a credit return in the first cycle")
            await self.frames(0, 2)
            return

        # The target's result came in the cycle its flush ended, so either counter may take it
        model.counters["FLUSH_RESULT"] -= self.flush_results_seen
        model.allow("result header in the cycle the flush ends", [{"FLUSH_RESULT": 1}, {"STALE_RESULT": 1}])
        model.counters["STALE_RESULT"] += NUM_ACCS - 1
        for level, tile_x, tile_y in model.streams[8].tiles():
            for stream in (8, 9):
                if not any((header.stream, header.tile_x, header.tile_y) == (stream, tile_x, tile_y)
                           for header in self.first_headers):
                    await env.send(env.rng.randrange(4), tile_header(stream, self.next_frame, tile_x, tile_y,
                                                                      length=env.rng.randint(1, 2048)))
        await self.frames(self.next_frame + 1, 1)

        # The tile cut by the reset never reaches the accelerator agent, and tiles queued behind it are never
        # presented, so both are ended at the flush once nothing else moves
        await self.settle_lost()

    async def accelerator_reset(self):
        env = self.env
        agent = env.accs[self.target]
        for other in env.accs:
            await other.quiesce()
        if self.cause == "reset":
            await agent.pulse_reset()
        else:
            agent.error_input.value = 1
            await env.wait_for(lambda: agent.reset_seen and agent.reset.value == 0, step=1)
        await env.wait_ingress_idle()
        await ClockCycles(env.dut.clk, 30)
        before = env.model.counters["FLUSH_RESULT"]
        async with env.regs.lock:
            if self.cause == "reset":
                agent.release_reset()
            else:
                agent.error_input.value = 0
            await self.first_cycle_accesses()
        await env.wait_for(lambda: all(packet.done.is_set() for packet in self.first_packets), step=1)
        self.flush_results_seen = env.model.counters["FLUSH_RESULT"] - before
        for other in env.accs:
            other.thaw()
        env.log.info("acc %d: flush ends at cycle %s, result headers presented at %s", self.target, agent.flush_end,
                     [packet.presented for packet in self.first_packets])
        if agent.flush_end is None or agent.flushing:
            env.model.error(f"acc {self.target}: flush did not end")


# REVIEW CASES
class DirectedFaultTest(FaultTest):
    """One stream whose tiles of model m go to accelerator m only."""

    settings = Settings(seed="directed", watchdog=60_000, memory_latency=(4, 30), result_latency=(4, 20))
    budget = 20_000
    grace = 200

    def configuration(self):
        classes, _, _ = super().configuration()
        accs = [AccConfig(affinity=1 << index, jobs=4, cells=128) for index in range(NUM_ACCS)]
        return classes, accs, streams_of(s20=plain_stream(20, frame_width=64, frame_height=24, budget=self.budget,
                                                          grace=self.grace))

    async def send_tile(self, frame, tile_x, tile_y, acc, length=300, port=0, stream=20):
        env = self.env
        count = len(env.model.tiles)
        last_row = env.model.streams[stream].levels[0].tiles_y - 1
        await env.send(port, tile_header(stream, frame, tile_x, tile_y, length=length, model=acc,
                                         halo_bottom=0 if tile_y == last_row else 2))
        await env.wait_for(lambda: len(env.model.tiles) > count and env.model.tiles[count].acc is not None, step=4)
        return env.model.tiles[count]

    def watch_bursts(self):
        """Keeps every burst the write master issues, with its AW cycle."""
        self.issued = []
        surface = self.env.surface
        original = surface.aw

        def aw(*args):
            original(*args)
            self.issued.append(surface.outstanding[-1])
        surface.aw = aw

    def check_no_burst_after(self, tile, cycle, what):
        late = [(hex(burst.address), burst.aw_cycle) for burst in self.issued
                if tile.uid in {uid for uid, row in burst.tiles} and burst.aw_cycle > cycle]
        if late:
            self.env.model.error(f"tile {tile.uid}: bursts issued after {what} at {cycle}: {late}")

    async def wait_record(self, frame):
        env = self.env
        await env.wait_for(lambda: any(stream == 20 and fields["frame"] == frame
                                       for stream, fields in env.model.records), step=16)

    async def result_of(self, index, tile, rows_before_stall=None, stall=0):
        """Sends the held result of a tile now, with an optional stall after some rows."""
        env = self.env
        agent = env.accs[index]
        job = next(job for job in agent.jobs if job.tile is tile)
        agent.jobs.remove(job)
        stream = env.model.streams[job.header.stream]
        image = result_image(job.header, job.payload, job.core_width, job.core_height, stream.bytes_per_pixel)
        item = Packet(packet_beats(result_packet(image, job.tag, job.generation)))
        if rows_before_stall is not None:
            item.stall_beat = 1 + rows_before_stall * payload_beats(image.shape[1])
            item.stall_cycles = stall
        return job, item

    def returned(self, agent, job):
        agent.jobs_held -= 1
        agent.give_credit(1, 0)

    async def present_after_timeout(self, index, tile, offset, before):
        """Presents the held result of a tile offset cycles after its wait reaches TIMEOUT, and
        returns the job, the packet and the counters moved since before once the fabric has acted."""
        env = self.env
        agent = env.accs[index]
        job, item = await self.result_of(index, tile)
        present = job.last_beat + self.timeout_cycles + offset
        if env.cycle() >= present - 2:
            env.model.error(f"offset {offset}: setup took past the presentation cycle")
        while env.cycle() < present - 2:
            await RisingEdge(env.dut.clk)
        env.model.result(index, job.tag, job.generation)
        env.surface.expect_tile(tile)
        agent.driver.send(item)
        await item.done.wait()
        self.returned(agent, job)
        await ClockCycles(env.dut.clk, TIMEOUT_ACT_CYCLES + 40)
        await env.wait_for(lambda: env.memory.idle(), step=4)
        return job, item, await self.counters_delta(before)


class ReviewR6FlushMidResult(DirectedFaultTest):

    settings = Settings(seed="r6", watchdog=60_000, memory_latency=(4, 30), result_latency=(4, 20))
    budget = 3000

    async def scenario(self):
        env = self.env
        model = env.model
        self.watch_bursts()
        for agent in env.accs:
            agent.hold = lambda job: True

        for cause, index, tile_x in (("error", 0, 0), ("reset", 1, 1)):
            agent = env.accs[index]
            tile = await self.send_tile(0, tile_x, 0, index)
            await env.wait_for(lambda: any(job.tile is tile for job in agent.jobs), step=4)
            job, item = await self.result_of(index, tile, rows_before_stall=3, stall=400)
            verdict_tile, verdict = model.result(index, job.tag, job.generation)
            env.surface.expect_tile(verdict_tile)
            agent.sending = job
            agent.finish_before_reset = cause == "error"
            agent.driver.send(item)
            await env.wait_for(lambda: agent.driver.stall_left > 0, step=1)
            await ClockCycles(env.dut.clk, 60)
            rows_written = len({row for burst in self.issued for uid, row in burst.tiles if uid == tile.uid})
            env.log.info("acc %d: %s with %d rows of the result written", index, cause, rows_written)
            if not rows_written:
                model.error(f"acc {index}: no row written before the {cause}")
            cause_cycle = env.cycle()
            env.log.info("acc %d: %s at cycle %d", index, cause, cause_cycle)
            if cause == "error":
                await agent.error_cut(item)
            else:
                await agent.pulse_reset(12)
                if not item.done.is_set():
                    model.error(f"acc {index}: the reset left its result on the port")
            agent.sending = None
            await env.wait_for(lambda: not agent.flushing, step=4)
            self.check_no_burst_after(tile, cause_cycle + FLUSH_START_CYCLES + 1, f"the {cause}")
            if tile.final != "missing":
                model.error(f"acc {index}: tile {tile.uid} ends {tile.final}")

        # The ports work again after the flush
        for agent in env.accs:
            agent.hold = None
        await self.send_tile(0, 2, 0, 0)
        await self.send_tile(0, 3, 0, 1)
        await env.wait_for(lambda: all(agent.idle() for agent in env.accs), step=16)
        # The surface checker also holds the record back until the B of every burst of the cut tiles
        await self.wait_record(0)
        fields = [fields for stream, fields in model.records if stream == 20][0]
        if fields["missing"] != model.streams[20].expected_tiles() - 2:
            model.error(f"frame 0 record {fields['written']} written, {fields['missing']} missing")
        expected_written = {(2, 0), (3, 0)}
        if {(tile.header.tile_x, tile.header.tile_y) for tile in model.tiles if tile.final == "written"} \
                != expected_written:
            model.error("tiles written other than (2,0) and (3,0)")


class ReviewR7TimeoutMeetsResult(DirectedFaultTest):

    settings = Settings(seed="r7", watchdog=120_000, memory_latency=(4, 20), result_latency=(4, 20))
    timeout_cycles = 200
    offsets = (-40, -8, -2, -1, 0, 1, 2, 3, 4, 5, 6, 7, 8, 9, 10, 11, 12, 13, 14, 16, 60, 159, 160, 164, 240)
    budget = 20_000

    def configuration(self):
        classes, accs, _ = super().configuration()
        level_stream = plain_stream(20, frame_width=16 * 8, frame_height=12 * 4, budget=self.budget, grace=100)
        return classes, accs, streams_of(s20=level_stream)

    async def scenario(self):
        env = self.env
        model = env.model
        agent = env.accs[0]
        agent.hold = lambda job: True
        await self.set_timeout(self.timeout_cycles)
        names = ["WRITTEN", "STALE_RESULT", "TIMEOUT", "MISSING", "CAS_LOST"]
        outcomes = []
        for number, offset in enumerate(self.offsets):
            tile = await self.send_tile(0, number % 8, number // 8, 0, length=100)
            await env.wait_for(lambda: any(job.tile is tile for job in agent.jobs), step=1)
            before = await env.counter_values(names)
            job, item, delta = await self.present_after_timeout(0, tile, offset, before)
            lost = delta.pop("CAS_LOST", 0)
            waited = item.presented - job.last_beat
            counted = agent.wait_history[item.presented] - agent.wait_history[job.last_beat]
            taken = delta == {"WRITTEN": 1}
            timed_out = delta == {"STALE_RESULT": 1, "TIMEOUT": 1, "MISSING": 1}
            outcomes.append((offset, waited, lost, "taken" if taken else "timed out" if timed_out else delta))
            if not (taken or timed_out):
                model.error(f"offset {offset}: header presented {waited} cycles after the last beat, counters "
                            f"moved by {delta}, neither one outcome nor the other")
            elif waited < self.timeout_cycles and not taken:
                model.error(f"offset {offset}: header presented after {waited} cycles, under TIMEOUT, timed out")
            # Only a timeout that found the tile already taken loses its compare-and-set
            if lost > 1 or (lost and (timed_out or waited < self.timeout_cycles)):
                model.error(f"offset {offset}: CAS_LOST moved by {lost} with the tile "
                            f"{'timed out' if timed_out else 'taken'} after {waited} cycles")
            elif counted > self.timeout_cycles + TIMEOUT_ACT_CYCLES + 2 and not timed_out:
                model.error(f"offset {offset}: header presented after {waited} cycles ({counted} not held back "
                            f"by res_tready), past the time the fabric must have acted, was taken")

            # The model took the result, and follows the fabric when it chose the timeout
            if timed_out:
                written = [address for address, data in tile.writes for offset_byte in range(len(data))
                           if env.surface.expected.get(address + offset_byte, [0, 0])[1]]
                if written:
                    model.error(f"offset {offset}: timed-out tile {tile.uid} has {len(written)} bytes written")
                model.tile_timeout(tile)
                model.counters["STALE_RESULT"] += 1
                model.forbid_rows(tile, 0, env.surface)
        env.log.info("outcomes by offset: %s", outcomes)
        agent.hold = None
        # Complete the frame so that it closes
        sent = len(self.offsets)
        for number in range(sent, 32):
            await self.send_tile(0, number % 8, number // 8, 0, length=100)


class ReviewR8FlushHandshake(DirectedFaultTest):

    settings = Settings(seed="r8", watchdog=60_000, memory_latency=(4, 30), result_latency=(4, 20))

    async def status(self, index):
        value = await self.env.regs.read(reg_acc(index, ACC_STATUS))
        return value & 0x1F, value >> 16 & 0x7FFF, value >> 8 & 1

    async def expect_zero(self, index, when):
        status = await self.status(index)
        if status != (0, 0, 1):
            self.env.model.error(f"acc {index}: ACC_STATUS credits {status[0]} and {status[1]}, flushing {status[2]} "
                                 f"{when}")

    async def expect_loaded(self, index):
        config = self.env.model.accs[index]
        status = await self.status(index)
        if status != (config.jobs, config.cells, 0):
            self.env.model.error(f"acc {index}: ACC_STATUS {status} after the flush, expected "
                                 f"{(config.jobs, config.cells, 0)}")

    async def watch_tvalid(self, index, stop):
        """tvalid must be low in every cycle after the first in which acc_reset is high."""
        env = self.env
        dut = env.dut
        high_for = 0
        while not stop():
            await RisingEdge(dut.clk)
            reset = getattr(dut, f"acc{index}_reset").value == 1
            high_for = high_for + 1 if reset else 0
            if high_for > 1 and getattr(dut, f"acc{index}_tvalid").value == 1:
                env.model.error(f"acc {index}: acc_tvalid high at {env.cycle()} with acc_reset high")

    async def scenario(self):
        env = self.env
        model = env.model
        dut = env.dut
        for agent in env.accs:
            agent.hold = lambda job: True

        # Register flush with jobs held and a slow reset: credits stay zero until acc_reset falls
        agent = env.accs[0]
        agent.reset_delay = (120, 120)
        await self.send_tile(0, 0, 0, 0)
        await self.send_tile(0, 1, 0, 0)
        await env.wait_for(lambda: len(agent.jobs) == 2 and agent.credits_due == [0, 0], step=4)
        await agent.quiesce()
        await env.regs.write(reg_acc(0, ACC_CTRL), 0b11)
        written = env.cycle()
        agent.start_flush(written)
        await env.wait_for(lambda: agent.reset_request.value == 1 or env.cycle() > written + 8, step=1)
        if agent.reset_request.value != 1:
            model.error("acc 0: acc_reset_req not raised within 8 cycles of the FLUSH write")
        await ClockCycles(dut.clk, FLUSH_START_CYCLES + 4)
        await self.expect_zero(0, "before acc_reset")
        agent.thaw()
        agent.give_credit(1, 16)
        await ClockCycles(dut.clk, 8)
        await self.expect_zero(0, "after a credit return in the flush")

        # An error that comes and goes inside the flush joins it
        agent.error_input.value = 1
        await ClockCycles(dut.clk, 20)
        agent.error_input.value = 0
        if agent.reset.value == 1:
            model.error("acc 0: reset came before the joined error ended, the test lost its point")
        await env.wait_for(lambda: agent.reset.value == 1, step=1)
        await self.expect_zero(0, "while acc_reset is high")
        await env.wait_for(lambda: not agent.flushing, step=1)
        await self.expect_loaded(0)

        # Error in the middle of a tile with the stream held: tvalid drops only under acc_reset
        agent = env.accs[1]
        agent.reset_delay = (30, 30)
        agent.sink.pause = True
        count = len(model.tiles)
        await env.send(0, tile_header(20, 0, 2, 0, length=900, model=1))
        await env.wait_for(lambda: len(model.tiles) > count and model.tiles[count].end_cycle is not None
                           and getattr(dut, "acc1_tvalid").value == 1, step=1)
        agent.sink.pause = False
        await ClockCycles(dut.clk, 6)
        agent.sink.pause = True
        if not agent.sink.active:
            model.error("acc 1: tile finished before the error")
        await agent.quiesce()
        watcher = cocotb.start_soon(self.watch_tvalid(1, lambda: not agent.flushing and agent.reset.value == 0))
        agent.error_input.value = 1
        await agent.wait_for(lambda: agent.reset_request.value == 1, limit=16)
        await ClockCycles(dut.clk, 4)
        if getattr(dut, "acc1_tvalid").value != 1:
            model.error("acc 1: acc_tvalid dropped before acc_reset")
        await env.wait_for(lambda: agent.reset_seen and agent.reset.value == 0, step=1)
        agent.sink.pause = False
        await ClockCycles(dut.clk, 6)
        await self.expect_zero(1, "with acc_error still high after the reset")

        # A FLUSH write during the flush joins it, and the end still waits for acc_error
        await env.regs.write(reg_acc(1, ACC_CTRL), 0b11)
        await ClockCycles(dut.clk, 8)
        await self.expect_zero(1, "after a FLUSH write joined the flush")
        agent.error_input.value = 0
        await env.wait_for(lambda: not agent.flushing, step=1)
        agent.thaw()
        await watcher
        await ClockCycles(dut.clk, 4)
        await self.expect_loaded(1)

        # The tile cut by the reset ends missing at accelerator 1
        lost = model.declare_lost()
        model.counters["ACC_TILES1"] += len(lost)
        if len(lost) != 1:
            model.error(f"{len(lost)} tiles cut at accelerator 1, one expected")
        await self.compare_counters(["FLUSH", "FLUSH_CREDIT", "FLUSH_RESULT", "CREDIT_ERROR", "MISSING", "WRITTEN",
                                     "ACC_TILES0", "ACC_TILES1", "DISPATCH_TILES0"], "before the fabric's reset")

        # An old job's result after the fabric's reset
        agent = env.accs[2]
        tile = await self.send_tile(0, 3, 0, 2)
        await env.wait_for(lambda: any(job.tile is tile for job in agent.jobs), step=4)
        old = (tile.tag, tile.generation)
        env.log.info("old job tag %d generation %d", *old)
        for other in env.accs:
            other.hold = None
        for other in env.accs:
            other.reset_delay = (300, 300) if other.index == 2 else (1, 4)
        await env.wait_for(lambda: all(other.idle() or other.index == 2 for other in env.accs)
                           and env.memory.idle(), step=16)
        layout = self.configuration()

        async def old_result_in_flush():
            # Accelerator 2 has not been reset yet, so its old result goes out in the flush
            await RisingEdge(dut.clk)
            await RisingEdge(dut.clk)
            cocotb.start_soon(env.accs[2].send_raw(*old, 3))
        await env.reset_fabric(*layout, first_cycle=old_result_in_flush)
        if env.model.counters["FLUSH_RESULT"] != 1:
            env.model.error(f"the old result in the flush after reset was not seen discarded")
        for other in env.accs:
            other.reset_delay = (1, 4)
        await env.accs[2].send_raw(*old, 3)
        env.model.counters["STALE_RESULT"] += 1
        await ClockCycles(dut.clk, 40)
        for tile_x in range(4):
            for tile_y in range(2):
                await env.send(0, tile_header(20, 0, tile_x, tile_y, length=200, model=tile_x,
                                              halo_bottom=0 if tile_y else 2))


class ReviewS2TimeoutMidResult(DirectedFaultTest):

    settings = Settings(seed="s2", watchdog=60_000, memory_latency=(4, 30), result_latency=(4, 20))
    timeout_cycles = 400
    budget = 600
    grace = 100

    def configuration(self):
        classes, accs, _ = super().configuration()
        return classes, accs, streams_of(s20=plain_stream(20, frame_width=32, frame_height=12, budget=self.budget,
                                                          grace=self.grace))

    async def scenario(self):
        env = self.env
        model = env.model
        self.watch_bursts()
        await self.set_timeout(self.timeout_cycles)
        agent = env.accs[0]
        agent.hold = lambda job: True
        stall = self.timeout_cycles + TIMEOUT_ACT_CYCLES + 700
        tile = await self.send_tile(0, 0, 0, 0, length=300)
        await self.send_tile(0, 1, 0, 1, length=300)
        await env.wait_for(lambda: any(job.tile is tile for job in agent.jobs), step=4)
        job, item = await self.result_of(0, tile, rows_before_stall=2, stall=stall)
        verdict_tile, verdict = model.result(0, job.tag, job.generation)
        env.surface.expect_tile(verdict_tile)
        stall_start = []
        item.on_stall = lambda cycle: stall_start.append(cycle) or model.forbid_rows(tile, 2, env.surface)
        agent.driver.send(item)
        await env.wait_for(lambda: stall_start, step=1)
        due = self.timeout_cycles + TIMEOUT_ACT_CYCLES + 1
        await env.wait_for(lambda: agent.counted_since(stall_start[0]) >= due, step=8)
        acted = env.cycle()
        model.tile_timeout(tile)
        await self.wait_record(0)
        record_cycle = env.cycle()
        resume = stall_start[0] + stall
        if record_cycle >= resume:
            model.error(f"record of frame 0 at {record_cycle}, after the rest of the result at {resume}")
        await item.done.wait()
        self.returned(agent, job)
        await ClockCycles(env.dut.clk, 200)
        self.check_no_burst_after(tile, acted, "the timeout")
        rows = {row for burst in self.issued for uid, row in burst.tiles if uid == tile.uid}
        if rows - {0, 1}:
            model.error(f"rows {sorted(rows)} of the timed-out tile written, only rows 0 and 1 came before the stall")
        if tile.final != "missing" or not tile.timed_out:
            model.error(f"tile {tile.uid} ends {tile.final}")
        agent.hold = None

        # The buffer is used again once the record is freed
        for frame in range(1, 5):
            await self.send_tile(frame, 0, 0, 0, length=300)
            await self.send_tile(frame, 1, 0, 1, length=300)


class FlushMidTileAndMidResult(DirectedFaultTest):
    """Accelerator 3 is flushed with a tile half sent to it and the result of an older tile half written."""

    settings = Settings(seed="flush-tile-result", watchdog=60_000, memory_latency=(4, 30), result_latency=(4, 20))
    budget = 4000
    index = 3

    async def scenario(self):
        env = self.env
        model = env.model
        dut = env.dut
        self.watch_bursts()
        agent = env.accs[self.index]
        agent.hold = lambda job: True

        # The older tile's result stops after three rows
        older = await self.send_tile(0, 0, 0, self.index)
        await env.wait_for(lambda: any(job.tile is older for job in agent.jobs), step=4)
        job, item = await self.result_of(self.index, older, rows_before_stall=3, stall=20_000)
        verdict_tile, verdict = model.result(self.index, job.tag, job.generation)
        env.surface.expect_tile(verdict_tile)
        agent.sending = job
        agent.driver.send(item)
        await env.wait_for(lambda: agent.driver.stall_left > 0, step=1)
        await ClockCycles(dut.clk, 60)
        rows_written = len({row for burst in self.issued for uid, row in burst.tiles if uid == older.uid})
        if verdict != "ok" or not rows_written:
            model.error(f"older result {verdict} with {rows_written} rows written before the flush")

        # A second tile stops half way on the tile stream
        count = len(model.tiles)
        await env.send(1, tile_header(20, 0, 1, 0, length=1500, model=self.index, halo_bottom=2))
        await env.wait_for(lambda: agent.sink.active, step=1)
        agent.sink.pause = True
        await ClockCycles(dut.clk, 4)
        half = model.tiles[count]
        if not agent.sink.active:
            model.error("the second tile was not half sent at the flush")

        # Flush by register, then the accelerator's reset cuts both
        env.log.info("acc %d: flush at %d with %d rows of tile %d written and tile %d half sent", self.index,
                     env.cycle(), rows_written, older.uid, half.uid)
        await env.regs.write(reg_acc(self.index, ACC_CTRL), 0b11)
        agent.start_flush(env.cycle())
        cause = agent.flush_cause
        await env.wait_for(lambda: agent.reset.value == 1, step=1)
        agent.sink.pause = False
        await env.wait_for(lambda: not agent.flushing, step=4)
        if not item.done.is_set():
            model.error("the reset left the older result on the port")
        agent.sending = None
        self.check_no_burst_after(older, cause + 2 + FLUSH_START_CYCLES + 1, "the flush")
        if older.final != "missing":
            model.error(f"older tile {older.uid} ends {older.final}")

        # The accelerator works again with every credit back
        agent.hold = None
        again = await self.send_tile(0, 2, 0, self.index)
        await env.wait_for(lambda: again.final is not None, step=16)
        await self.settle_lost()
        if half.final != "missing" or half.dispatch_cycle is not None or not half.lost:
            model.error(f"half sent tile {half.uid}: {half.final}, presented whole at {half.dispatch_cycle}")
        await self.wait_record(0)
        fields = [fields for stream, fields in model.records if stream == 20][0]
        expected = model.streams[20].expected_tiles()
        if again.final != "written" or (fields["written"], fields["missing"]) != (1, expected - 1):
            model.error(f"tile after the flush {again.final}, record {fields['written']} written and "
                        f"{fields['missing']} missing")


class StatusAtFlushEnd(FaultTest):
    """Every accelerator starts disabled, so its flush ends at the write that sets ENABLE. ACC_STATUS is read
    back to back from the cycle after that write, with no tile anywhere."""

    settings = Settings(seed="status-flush-end", watchdog=20_000)
    reads = 6

    def configuration(self):
        classes, _, streams = super().configuration()
        return classes, [AccConfig(enable=False, jobs=4, cells=256) for _ in range(NUM_ACCS)], streams

    async def scenario(self):
        env = self.env
        model = env.model
        for index in range(NUM_ACCS):
            model.accs[index].enable = True
            await env.regs.write(reg_acc(index, ACC_CTRL), 1)
            values = [await env.regs.read(reg_acc(index, ACC_STATUS)) for _ in range(self.reads)]
            env.log.info("acc %d: ACC_STATUS after the write of ENABLE %s", index, [hex(value) for value in values])

            # In a flush the counters read zero with bit 8 set, after it they read the advertised values
            wrong = [hex(value) for value in values if value not in (0x100, 256 << 16 | 4)]
            if wrong:
                model.error(f"acc {index}: ACC_STATUS {wrong} at the end of its flush, neither in the flush nor "
                            f"with the credits loaded")
            if values[-1] != 256 << 16 | 4:
                model.error(f"acc {index}: ACC_STATUS {values[-1]:#x} {self.reads} reads after the flush end")


class TimeoutOnlyWhileWaiting(DirectedFaultTest):
    """Waits in the ready list, on a held tile stream and inside results, each under TIMEOUT, never time out."""

    settings = Settings(seed="timeout-waits", watchdog=60_000, memory_latency=(4, 30), result_latency=(100, 150))
    timeout_cycles = 500
    gap = 200

    def configuration(self):
        classes, accs, streams = super().configuration()
        accs[0].jobs = 2
        return classes, accs, streams

    async def scenario(self):
        env = self.env
        model = env.model
        dut = env.dut
        await self.set_timeout(self.timeout_cycles)
        agent = env.accs[0]
        plans = iter([None, ("gap", 1, self.gap), None, ("gap", 0, self.gap), ("gap", 3, self.gap), None])
        agent.plan = lambda job: next(plans, None)

        # The first tile stops half way for three timeouts, and the rest queue in the fabric behind it
        agent.sink.pause = True
        for tile_x in range(4):
            for tile_y in range(2):
                last_row = tile_y == 1
                await env.send(tile_x % 4, tile_header(20, 0, tile_x, tile_y, length=600,
                                                       halo_bottom=0 if last_row else 2))
        await env.wait_for(lambda: dut.acc0_tvalid.value == 1, step=1)
        agent.sink.pause = False
        await ClockCycles(dut.clk, 5)
        agent.sink.pause = True
        held = env.cycle()
        await ClockCycles(dut.clk, 3 * self.timeout_cycles)
        agent.sink.pause = False
        await env.wait_for(lambda: all(tile.final is not None for tile in model.tiles), step=32)
        waits = sorted(tile.dispatch_cycle - tile.end_cycle for tile in model.tiles)
        env.log.info("tile stream held from %d for %d cycles, ready list waits %s", held,
                     3 * self.timeout_cycles, waits)
        if agent.driver.stalls != 3:
            model.error(f"{agent.driver.stalls} results stopped inside, 3 planned")
        if waits[-1] <= self.timeout_cycles:
            model.error(f"no tile waited in the ready list for more than TIMEOUT, longest {waits[-1]}")
        if any(tile.final != "written" for tile in model.tiles):
            model.error(f"tiles {[(tile.uid, tile.final) for tile in model.tiles if tile.final != 'written']} "
                        f"not written")


class FlushAtTileEnd(DirectedFaultTest):
    """acc_error rises around the B of a tile's last burst, long after the result's tlast was taken.
    The tile ends written, and CAS_LOST moves by at most one, and only when the cause is within four
    cycles of the last B.

    The memory answers every burst after a fixed latency, so the cycle of the last B is known once the
    tile's last burst is written, and each case raises the error a cycle earlier or later. A flush starts
    within four cycles of its cause, so the flush starts fall on both sides of the cycle in which the
    writer ends the tile.
    """

    settings = Settings(seed="flush-at-tile-end", watchdog=80_000, memory_latency=(30, 30), result_latency=(4, 20))
    offsets = tuple(range(-7, 9))
    budget = 60_000

    def configuration(self):
        classes, accs, _ = super().configuration()
        return classes, accs, streams_of(s20=plain_stream(20, frame_width=64, frame_height=48, budget=self.budget,
                                                          grace=self.grace))

    async def watch_b(self):
        dut = self.env.dut
        self.b_cycles = []
        while True:
            await RisingEdge(dut.clk)
            if dut.m_axi_bvalid.value == 1 and dut.m_axi_bready.value == 1:
                self.b_cycles.append(self.env.cycle())

    def rows_issued(self, tile):
        return {row for burst in self.issued for uid, row in burst.tiles if uid == tile.uid}

    async def scenario(self):
        env = self.env
        model = env.model
        memory = env.memory
        self.watch_bursts()
        watcher = cocotb.start_soon(self.watch_b())
        names = ["WRITTEN", "MISSING", "FLUSH", "FLUSH_RESULT", "STALE_RESULT", "CAS_LOST"]
        rows = []
        for number, offset in enumerate(self.offsets):
            index = number % NUM_ACCS
            agent = env.accs[index]
            agent.hold = lambda job: True
            tile = await self.send_tile(0, number % 4, number // 4, index)
            await env.wait_for(lambda: any(job.tile is tile for job in agent.jobs), step=4)
            before = await env.counter_values(names)
            job, item = await self.result_of(index, tile)
            verdict_tile, _ = model.result(index, job.tag, job.generation)
            env.surface.expect_tile(verdict_tile)
            agent.driver.send(item)
            await item.done.wait()
            tlast_taken = env.cycle()
            self.returned(agent, job)

            # Every burst of the tile written, so the last queued response is its last B
            await env.wait_for(lambda: len(self.rows_issued(tile)) == len(tile.writes), step=1)
            await env.wait_for(lambda: memory.responses.queue
                               and len(memory.responses.queue) == len(env.surface.outstanding), step=1)
            due = memory.responses.queue[-1][0]
            cause = due + offset
            if env.cycle() >= cause:
                model.error(f"offset {offset}: the last burst was written after the planned cause at {cause}")
            agent.frozen = True
            while env.cycle() < cause:
                await RisingEdge(env.dut.clk)
            agent.error_input.value = 1
            await env.wait_for(lambda: agent.flushing and agent.flush_cause is not None, step=1)
            await ClockCycles(env.dut.clk, FLUSH_START_CYCLES + 4)
            agent.thaw()
            await env.wait_for(lambda: agent.reset_seen, step=1)
            await ClockCycles(env.dut.clk, 10)
            agent.error_input.value = 0
            await env.wait_for(lambda: not agent.flushing, step=4)
            await env.wait_for(lambda: memory.idle(), step=4)
            await ClockCycles(env.dut.clk, 40)

            # The result's tlast came before the flush, so the tile ends written
            last_b = max(cycle for cycle in self.b_cycles if cycle <= due + 4)
            delta = await self.counters_delta(before)
            lost = delta.pop("CAS_LOST", 0)
            rows.append((offset, agent.flush_cause - last_b, tlast_taken - last_b, lost))
            if delta != {"WRITTEN": 1, "FLUSH": 1}:
                model.error(f"offset {offset}: acc_error {agent.flush_cause - last_b} cycles from the last B, "
                            f"counters moved by {delta}, expected the tile written and one flush")

            # CAS_LOST may count one only for a cause within four cycles of the last B
            distance = agent.flush_cause - last_b
            allowed = (0, 1) if abs(distance) <= CAS_LOST_CYCLES else (0,)
            if lost not in allowed:
                model.error(f"offset {offset}: acc_error {distance} cycles from the last B, CAS_LOST moved by "
                            f"{lost}, expected {' or '.join(map(str, allowed))}")
            agent.hold = None
        watcher.cancel()
        env.log.info("offset, acc_error and tlast against the last B, CAS_LOST: %s", rows)

        for number in range(len(self.offsets), 16):
            await self.send_tile(0, number % 4, number // 4, number % NUM_ACCS)


class CounterReadsAroundEvent(DirectedFaultTest):
    """STALE_RESULT is read back to back over APB while a stale result header is taken, each header at
    another phase of the reads. Every read returns the count before or after the increment, no read
    returns the old count after one has returned the new, and the count moves by one per header."""

    settings = Settings(seed="counter-reads", watchdog=40_000)
    events = 8

    async def scenario(self):
        env = self.env
        model = env.model
        agent = env.accs[0]
        address = reg_counter(COUNTER_INDEX["STALE_RESULT"])
        spanned = 0
        latencies = []
        for number in range(self.events):
            start = await env.regs.read(address)
            reads = []
            presented = []
            state = {"running": True}

            async def reader():
                while state["running"]:
                    first = env.cycle()
                    value = await env.regs.read(address)
                    reads.append((first, env.cycle(), value))

            task = cocotb.start_soon(reader())
            await ClockCycles(env.dut.clk, 8 + number)

            # A tag that no accelerator holds, so the result is stale
            tag = 1000 + number
            model.result(0, tag, 0)
            packet = tag.to_bytes(16, "little") + bytes(32)
            item = agent.driver.send(Packet(packet_beats(packet), on_present=presented.append))
            await item.done.wait()
            await ClockCycles(env.dut.clk, 60)
            state["running"] = False
            await task

            header = presented[0]
            values = [value for _, _, value in reads]
            changed = [position for position, value in enumerate(values) if value != start]
            if any(value not in (start, start + 1) for value in values) or values[-1] != start + 1 \
                    or (changed and any(value == start for value in values[changed[0]:])):
                model.error(f"header {number} at {header}: STALE_RESULT reads {values} from {start}")
            if any(first <= header <= last for first, last, _ in reads):
                spanned += 1
            if changed:
                latencies.append(reads[changed[0]][1] - header)
        env.log.info("reads spanning the header cycle in %d of %d cases, first new value %s cycles after the "
                     "header", spanned, self.events, latencies)
        if not spanned:
            model.error("no read spanned the cycle of a stale header, the case was not reached")


class StaleResultAtFlush(DirectedFaultTest):
    """A second result for a tile that was already written is still on the port when its accelerator's
    flush starts, once after acc_error and once after a register flush. The result is stale anyway, and
    it is counted once, in STALE_RESULT or in FLUSH_RESULT."""

    settings = Settings(seed="stale-at-flush", watchdog=60_000, memory_latency=(4, 30), result_latency=(4, 20))

    async def scenario(self):
        env = self.env
        model = env.model
        names = ["STALE_RESULT", "FLUSH_RESULT", "FLUSH", "MISSING", "WRITTEN", "CAS_LOST"]
        for tile_x, (cause, index) in enumerate((("error", 1), ("register", 2))):
            agent = env.accs[index]
            agent.hold = lambda job: True
            tile = await self.send_tile(0, tile_x, 0, index)
            await env.wait_for(lambda: any(job.tile is tile for job in agent.jobs), step=4)
            job, item = await self.result_of(index, tile)
            verdict_tile, _ = model.result(index, job.tag, job.generation)
            env.surface.expect_tile(verdict_tile)
            agent.driver.send(item)
            await item.done.wait()
            self.returned(agent, job)
            await env.wait_for(lambda: env.memory.idle(), step=4)
            await ClockCycles(env.dut.clk, 40)

            # The same result again, held on the port after its first row
            stream = model.streams[job.header.stream]
            image = result_image(job.header, job.payload, job.core_width, job.core_height, stream.bytes_per_pixel)
            repeat = Packet(packet_beats(result_packet(image, job.tag, job.generation)))
            repeat.stall_beat = 1 + payload_beats(image.shape[1])
            repeat.stall_cycles = 400
            before = await env.counter_values(names)
            agent.sending = None
            agent.finish_before_reset = True
            agent.driver.send(repeat)
            await env.wait_for(lambda: agent.driver.stall_left > 0, step=1)
            await ClockCycles(env.dut.clk, 30)

            agent.frozen = True
            if cause == "error":
                agent.error_input.value = 1
                await env.wait_for(lambda: agent.flushing and agent.flush_cause is not None, step=1)
            else:
                await env.regs.write(reg_acc(index, ACC_CTRL), 0b11)
                agent.start_flush(env.cycle())
            await ClockCycles(env.dut.clk, FLUSH_START_CYCLES + 4)
            agent.thaw()
            agent.driver.stall_left = 0
            await repeat.done.wait()
            await env.wait_for(lambda: agent.reset_seen, step=1)
            await ClockCycles(env.dut.clk, 10)
            agent.error_input.value = 0
            agent.finish_before_reset = False
            await env.wait_for(lambda: not agent.flushing, step=4)
            await env.wait_for(lambda: env.memory.idle(), step=4)
            await ClockCycles(env.dut.clk, 40)

            delta = await self.counters_delta(before)
            delta.pop("CAS_LOST", None)
            counted = delta.get("STALE_RESULT", 0) + delta.get("FLUSH_RESULT", 0)
            env.log.info("acc %d: stale result cut by a %s flush, counters moved by %s", index, cause, delta)
            if counted != 1 or delta.get("FLUSH") != 1 or set(delta) - {"STALE_RESULT", "FLUSH_RESULT", "FLUSH"}:
                model.error(f"acc {index}: a stale result in progress at a {cause} flush moved the counters by "
                            f"{delta}, expected one flush and one count in STALE_RESULT or FLUSH_RESULT")
            model.allow(f"stale result at a {cause} flush of acc {index}", [{"STALE_RESULT": 1}, {"FLUSH_RESULT": 1}])
            agent.hold = None

        for number in range(2, 8):
            await self.send_tile(0, number % 4, number // 4, number % NUM_ACCS)


class RecordsAtFullRing(DirectedFaultTest):
    """Three one-tile frames of a stream with a two-slot ring complete in quick succession while the
    memory answers each burst 150 cycles late and software holds RING_READ.

    Records 0 and 1 take both slots before either B returns, so record 2 must wait for RING_READ and
    not go into slot 0 while record 0 is unread. WRITTEN is read as soon as each interrupt rises and
    must already count every tile of the frames whose records have their B.
    """

    settings = Settings(seed="records-full-ring", watchdog=60_000, memory_latency=(150, 150), result_latency=(4, 8))
    stream = 21

    def configuration(self):
        classes, accs, _ = super().configuration()
        config = plain_stream(self.stream, frame_width=16, frame_height=12, budget=20_000, grace=200, ring_log2=1)
        return classes, accs, streams_of(s21=config)

    async def watch_irq(self):
        env = self.env
        self.irq_reads = []
        while True:
            await RisingEdge(env.dut.irq)
            records = sum(1 for stream, _ in env.model.records if stream == self.stream)
            written = await env.regs.read(reg_counter(COUNTER_INDEX["WRITTEN"]))
            self.irq_reads.append((env.cycle(), records, written))

    def record_bursts(self):
        return [(burst.slot, burst.aw_cycle) for burst in self.issued
                if burst.kind == "record" and burst.stream == self.stream]

    async def scenario(self):
        env = self.env
        model = env.model
        self.watch_bursts()
        env.software.consume[self.stream] = False
        watcher = cocotb.start_soon(self.watch_irq())
        before = await env.counter_values(["RING_STALL"])
        for frame in range(3):
            await env.send(frame % 4, tile_header(self.stream, frame, 0, 0, length=200, model=frame))

        # Records 0 and 1 fill the ring, record 2 waits
        await env.wait_for(lambda: model.frames[self.stream].ring_write >= 2, step=8)
        await env.wait_for(lambda: all(tile.final is not None for tile in model.tiles), step=8)
        await ClockCycles(env.dut.clk, 400)
        held = self.record_bursts()
        stall = (await self.counters_delta(before)).get("RING_STALL", 0)
        if len(held) != 2 or model.frames[self.stream].ring_write != 2:
            model.error(f"record bursts {held} with RING_READ at 0 and a two-slot ring, expected records 0 and 1 "
                        f"only")
        if not stall:
            model.error("RING_STALL did not move while record 2 waited")

        # One slot back, and record 2 goes into slot 0
        freed = env.cycle()
        env.software.consume[self.stream] = True
        await env.software.free(self.stream, 1)
        await env.wait_for(lambda: model.frames[self.stream].ring_write >= 3, step=8)
        bursts = self.record_bursts()
        env.log.info("record bursts (slot, AW cycle) %s, RING_READ written at %d, %d cycles of RING_STALL, "
                     "interrupts (cycle, records seen, WRITTEN) %s", bursts, freed, stall, self.irq_reads)
        if len(bursts) != 3 or bursts[2][0] != 0 or bursts[2][1] < freed:
            model.error(f"record 2 burst {bursts[2:]} not in slot 0 after RING_READ moved at {freed}")
        for cycle, records, written in self.irq_reads:
            if written < records:
                model.error(f"interrupt at {cycle}: WRITTEN {written} with {records} one-tile frames recorded")
        if not self.irq_reads:
            model.error("no interrupt seen")
        watcher.cancel()


class FrameDoneMeetsLaterClose(DirectedFaultTest):
    """The last tiles of two consecutive one-tile frames of a stream are written side by side, the result
    of the older frame started from 4 cycles before to 4 cycles after that of the newer one, so their last
    B responses fall in neighbouring cycles in either order. The newer frame can then complete in the
    cycle the older frame's done leaves the writer, and the records must still go out in frame order."""

    settings = Settings(seed="frame-done-close", watchdog=60_000, memory_latency=(40, 40), result_latency=(4, 8))
    stream = 22
    offsets = tuple(range(-4, 5))

    def configuration(self):
        classes, accs, _ = super().configuration()
        config = plain_stream(self.stream, frame_width=16, frame_height=12, budget=20_000, grace=200)
        return classes, accs, streams_of(s22=config)

    def watch_responses(self):
        """Keeps the cycle of every B with its burst."""
        self.responses = []
        surface = self.env.surface
        original = surface.b

        def b(response, cycle):
            burst = surface.outstanding[0] if surface.outstanding else None
            result = original(response, cycle)
            if burst is not None:
                self.responses.append((burst, cycle))
            return result
        surface.b = b

    def last_b(self, tile):
        return max(cycle for burst, cycle in self.responses if tile.uid in {uid for uid, _ in burst.tiles})

    async def scenario(self):
        env = self.env
        model = env.model
        frames = model.frames[self.stream]
        self.watch_responses()
        for index in (0, 1):
            env.accs[index].hold = lambda job: True
        rows = []
        for number, offset in enumerate(self.offsets):
            older, newer = 2 * number, 2 * number + 1
            await env.wait_for(lambda: env.software.idle(), step=4)
            tiles = []
            for frame, index in ((older, 0), (newer, 1)):
                count = len(model.tiles)
                await env.send(0, tile_header(self.stream, frame, 0, 0, length=200, model=index))
                await env.wait_for(lambda: len(model.tiles) > count and model.tiles[count].acc is not None, step=2)
                tiles.append(model.tiles[count])
            sends = []
            for tile, index in zip(tiles, (0, 1)):
                await env.wait_for(lambda: any(job.tile is tile for job in env.accs[index].jobs), step=2)
                job, item = await self.result_of(index, tile)
                model.result(index, job.tag, job.generation)
                env.surface.expect_tile(tile)
                sends.append((index, job, item))

            # The newer frame's result first, the older one offset cycles later
            records = frames.ring_write
            start = env.cycle() + 2
            order = sorted(zip((start + offset, start), sends), key=lambda pair: pair[0])
            for cycle, (index, job, item) in order:
                while env.cycle() < cycle:
                    await RisingEdge(env.dut.clk)
                env.accs[index].driver.send(item)
            for index, job, item in sends:
                await item.done.wait()
                self.returned(env.accs[index], job)
            await env.wait_for(lambda: (frames.ring_write - records) & 0xFFFF >= 2, step=4)
            gap = self.last_b(tiles[0]) - self.last_b(tiles[1])
            rows.append((offset, gap))
            if any(tile.final != "written" for tile in tiles):
                model.error(f"offset {offset}: tiles ended {[tile.final for tile in tiles]}")
        for index in (0, 1):
            env.accs[index].hold = None
        env.log.info("offset of the older frame's result, its last B after the newer frame's: %s", rows)

        # Records came in frame order, which the model and the invariant checker check at each record
        if not any(abs(gap) <= 1 for _, gap in rows) or not any(gap > 0 for _, gap in rows):
            model.error(f"last B gaps {rows} do not put the older frame's done next to the newer frame's "
                        f"close, the case was not reached")


# FLUSH START
class FlushStartTest(FaultTest):
    """Fault tests that also fail on a header beat first presented between a flush start and the first header of
    a decision whose turn follows the flush end."""

    def watch_headers(self):
        env = self.env
        self.headers = [[] for _ in range(NUM_ACCS)]       # (cycle, header word) of every header presented
        presented = env.invariants.presented

        def checked(acc, word, cycle):
            presented(acc, word, cycle)
            self.headers[acc].append((cycle, word))
            agent = env.accs[acc]
            cause = agent.flush_cause
            if cause is None or cycle <= cause + FLUSH_START_CYCLES + 2:
                return
            if agent.flushing or cycle < agent.flush_end + HEADER_AFTER_END_CYCLES:
                fields = unpack_acc_header(word)
                end = "not ended" if agent.flushing else f"ended {agent.flush_end}"
                env.model.error(f"acc {acc}: header of stream {fields['stream']} frame {fields['frame']:#x} tile "
                                f"({fields['tile_x']},{fields['tile_y']}) tag {fields['tag']} presented at {cycle}, "
                                f"after the flush caused at {cause} had started (by {cause + FLUSH_START_CYCLES + 2})"
                                f" and before a decision whose turn follows its end can present one ({end}, first "
                                f"header allowed {HEADER_AFTER_END_CYCLES} cycles after the end)")

        env.invariants.presented = checked

    async def poll_status(self, rng):
        """ACC_STATUS of a random accelerator in traffic, each read checked by the invariant checker."""
        while self.polling:
            await ClockCycles(self.env.dut.clk, rng.randint(60, 240))
            await self.env.regs.read(reg_acc(rng.randrange(NUM_ACCS), ACC_STATUS))


class FlushQueuedTiles(FlushStartTest):
    """Tile A goes out slowly to accelerator 0, and tiles B and C of the same stream wait in its dispatch
    queue when ACC_CTRL.FLUSH is written."""

    settings = Settings(seed="flush-queued", watchdog=40_000, memory_latency=(4, 30), result_latency=(4, 20))
    stream = 21

    def configuration(self):
        classes, _, _ = super().configuration()

        # Class 0 fits exactly A, B and C (38 cells, 3 tags), so D, E and F after the flush are admitted only
        # when all three have given back their cells and tags. Its quantum covers A, so that B and C are decided
        # at once and do not wait on the deficit.
        classes[0] = ClassConfig(weight=256, limit=38, tag_limit=3)
        accs = [AccConfig(enable=index == 0, jobs=4, cells=4096) for index in range(NUM_ACCS)]
        return classes, accs, streams_of(s21=plain_stream(self.stream, budget=5000, grace=100, max_payload=4096))

    async def send_tile(self, tile_x, tile_y, length):
        env = self.env
        count = len(env.model.tiles)
        await env.send(tile_x, tile_header(self.stream, 0, tile_x, tile_y, length=length))
        await env.wait_for(lambda: len(env.model.tiles) > count and env.model.tiles[count].end_cycle is not None,
                           step=2)
        return env.model.tiles[count]

    async def scenario(self):
        env = self.env
        model = env.model
        dut = env.dut
        agent = env.accs[0]
        self.watch_headers()
        agent.hold = lambda job: True
        agent.reset_delay = (200, 200)
        agent.sink.set_pause_generator(pause_pattern(random.Random(f"{self.settings.seed}-ready"), 0.92))

        # A at 8% ready, then B and C decided behind it
        tile_a = await self.send_tile(0, 0, 1920)
        await env.wait_for(lambda: dut.acc0_tvalid.value == 1, step=1)
        tile_b = await self.send_tile(1, 0, 256)
        tile_c = await self.send_tile(2, 0, 256)
        names = {tile_a.uid: "A", tile_b.uid: "B", tile_c.uid: "C"}
        status = None
        for _ in range(20):
            value = await env.regs.read(reg_acc(0, ACC_STATUS))
            status = (value & 0x1F, value >> 16 & 0x7FFF)
            if status == (1, 4096 - 38):
                break
            await ClockCycles(dut.clk, 8)

        # The credits taken tell which tiles are decided, and a tile left in the ready list is sent after the flush
        queued = {(2, 4096 - 34): [tile_b], (1, 4096 - 38): [tile_b, tile_c]}.get(status)
        if queued is None:
            model.error(f"acc 0: ACC_STATUS {status} with A sent, expected B or B and C decided")
            queued = [tile_b, tile_c]
        env.log.info("acc 0: ACC_STATUS %s at %d, decided behind A: %s", status, env.cycle(),
                     [names[tile.uid] for tile in queued])

        # No decision in flight at the flush
        model.accs[0].enable = False
        await env.regs.write(reg_acc(0, ACC_CTRL), 0)
        await ClockCycles(dut.clk, 80)
        model.accs[0].enable = True
        await self.register_flush(0)
        cause = agent.flush_cause
        start = cause + 2 + FLUSH_START_CYCLES
        env.log.info("acc 0: FLUSH written at %d, the flush starts by %d", cause, start)
        request = env.invariants.accs[0].request_cycle
        if request is None or request > start + 1:
            model.error(f"acc 0: acc_reset_req rose at {request}, not by {start + 1}")
        if tile_a.acc is not None:
            model.error(f"acc 0: A's last beat went at {tile_a.dispatch_cycle}, before the flush start, so the "
                        f"test lost its point")

        # Ten cycles after the write, tready held high
        await ClockCycles(dut.clk, 2)
        agent.sink.clear_pause_generator()
        agent.sink.pause = False
        await env.wait_for(lambda: agent.reset.value == 1, step=1)
        reset_cycle = env.cycle()
        if tile_a.acc != 0:
            model.error(f"acc 0: A was not sent to its last beat before acc_reset at {reset_cycle}")
        await env.wait_for(lambda: not agent.flushing, step=1)
        agent.hold = None
        for tile in queued:
            key = tile.header.pack() & INGRESS_MASK
            for cycle, word in self.headers[0]:
                if word & INGRESS_MASK == key:
                    model.error(f"acc 0: header of {names[tile.uid]} presented at {cycle}, {cycle - cause} cycles "
                                f"after the FLUSH write at {cause}, acc_reset at {reset_cycle}")

        # A and the queued tiles end missing, and a tile left in the ready list goes out after the flush
        if tile_c not in queued:
            await self.wait_until(lambda: tile_c.acc is not None, 2000, "C sent after the flush")
        expected = 1 + len(queued)
        missing = 0
        for _ in range(60):
            missing = (await env.counter_values(["MISSING"]))["MISSING"]
            if missing >= expected:
                break
            await ClockCycles(dut.clk, 8)
        flushed = model.flushed_queue(0)
        env.log.info("acc 0: flush ended at %d, MISSING %d, tiles never presented %s", agent.flush_end, missing,
                     [names.get(tile.uid, tile.uid) for tile in flushed])
        if missing != expected or any(tile.final != "missing" for tile in [tile_a] + queued):
            model.error(f"MISSING {missing} after the flush, expected {expected} for A and the tiles decided "
                        f"behind it, which ended {[(names[tile.uid], tile.final) for tile in [tile_a] + queued]}")

        # Their cells and tags are back, so D, E and F fill class 0 again
        await self.wait_until(lambda: all(tile.final is not None for tile in (tile_a, tile_b, tile_c)), 2000,
                              "the end of A, B and C")
        await ClockCycles(dut.clk, 40)
        rest = [await self.send_tile(tile_x, 1, length) for tile_x, length in ((0, 36 * 64), (1, 64), (2, 64))]
        await ClockCycles(dut.clk, 30)
        values = await env.counter_values(["ADMIT_TILES0", "ADMIT_CELLS0", "DROP_CLASS_LIMIT"])
        if (values["ADMIT_TILES0"], values["ADMIT_CELLS0"], values["DROP_CLASS_LIMIT"]) != (6, 76, 0):
            model.error(f"class 0 after the flush: {values}, expected every cell and tag of A, B and C back "
                        f"(6 tiles and 76 cells admitted, none dropped)")

        # Frame 0 closes at its deadline with A and the queued tiles missing
        await env.wait_for(lambda: any(stream == self.stream for stream, _ in model.records), step=32)
        fields = next(fields for stream, fields in model.records if stream == self.stream)
        bitmap = sum(1 << tile.index for tile in [tile_a] + queued)
        if (fields["written"], fields["missing"], fields["bitmap"]) != (6 - expected, expected, bitmap):
            model.error(f"record of frame 0: {fields['written']} written, {fields['missing']} missing, bitmap "
                        f"{fields['bitmap']:#x}, expected bitmap {bitmap:#x}")
        if any(tile.final != "written" for tile in rest):
            model.error(f"tiles after the flush ended {[tile.final for tile in rest]}")


class FlushStorm(FlushStartTest):
    """Every 20 to 200 cycles a flush of a random accelerator while four streams of small tiles run."""

    settings = Settings(seed="flush-storm", watchdog=80_000, memory_latency=(4, 40), result_latency=(1, 20))
    kinds = ("register",)
    stream_count = 4
    frame_count = 12
    gap = (20, 200)
    reset_delay = (2, 30)

    def configuration(self):
        rng = random.Random(f"{self.settings.seed}-config")
        classes = [ClassConfig(weight=rng.randint(1, 8)) for _ in range(4)]
        self.models = [2, 6, 9, 13]
        accs = [AccConfig(jobs=16, cells=4096) for _ in range(NUM_ACCS)]
        streams = [None] * NUM_STREAMS
        self.streams = {}
        for index in rng.sample(range(NUM_STREAMS), self.stream_count):
            config = replace(random_stream(rng, index, max_grid=3), max_payload=64, budget=1500, grace=100)
            streams[index] = self.streams[index] = config
        self.first_frames = {index: rng.getrandbits(16) for index in self.streams}
        return classes, accs, streams

    async def cause(self, index, kind):
        env = self.env
        agent = env.accs[index]
        if kind == "pulse":
            env.log.info("acc %d: one-cycle acc_reset at cycle %d", index, env.cycle())
            self.flushes_caused += 1
            await agent.quiesce()
            await agent.pulse_reset(1)
            await ClockCycles(env.dut.clk, FLUSH_START_CYCLES + 8)
            agent.thaw()
        else:
            await self.fault(index, kind)
        await env.wait_for(lambda: not agent.flushing, step=4)
        self.busy.discard(index)

    def hold_near_close(self, job):
        """A result due from shortly before its frame's deadline close is held until the record, so that its
        header is never taken in the cycles where the close can go either way. The model judges a result when it
        is started, against the frame as its last record left it."""
        model = self.env.model
        state = model.frames[job.header.stream].frames.get(job.header.frame)
        if state is None or state.status != OPEN:
            return False
        config = model.streams[job.header.stream]
        return self.env.cycle() >= state.opened_after + config.budget + config.grace - CLOSE_HOLD_CYCLES

    async def storm(self, rng):
        env = self.env
        self.busy = set()
        tasks = []
        while self.running:
            await ClockCycles(env.dut.clk, rng.randint(*self.gap))
            now = env.cycle()

            # A cause near the end of a flush could join it or start another, so it goes to a quiet accelerator
            quiet = [agent.index for agent in env.accs if agent.index not in self.busy and not agent.flushing
                     and (agent.flush_end is None or now - agent.flush_end > 16)]
            if quiet:
                index = rng.choice(quiet)
                self.busy.add(index)
                tasks.append(cocotb.start_soon(self.cause(index, rng.choice(self.kinds))))
        for task in tasks:
            await task

    async def scenario(self):
        env = self.env
        model = env.model
        self.watch_headers()
        for agent in env.accs:
            agent.reset_delay = self.reset_delay
            agent.hold = self.hold_near_close
        traffic = FrameTraffic(env, random.Random(self.settings.seed), self.streams, self.first_frames,
                               self.frame_count, self.models, list(range(4)))
        self.running = self.polling = True
        storm = cocotb.start_soon(self.storm(random.Random(f"{self.settings.seed}-storm")))
        poller = cocotb.start_soon(self.poll_status(random.Random(f"{self.settings.seed}-poll")))
        await traffic.run()
        await env.wait_ingress_idle()
        self.running = self.polling = False
        await storm
        await poller
        await self.settle_lost()
        await env.wait_quiet()

        values = await env.counter_values(["STALE_RESULT", "CREDIT_ERROR", "FLUSH"])
        flushes = len(model.flush_events)
        missing = sum(1 for tile in model.tiles if tile.final == "missing")
        written = sum(1 for tile in model.tiles if tile.final == "written")
        env.log.info("%d flushes, %d tiles written, %d missing, %d never presented, counters %s", flushes, written,
                     missing, sum(1 for tile in model.tiles if tile.lost), values)
        if values["STALE_RESULT"] or values["CREDIT_ERROR"]:
            model.error(f"STALE_RESULT {values['STALE_RESULT']} and CREDIT_ERROR {values['CREDIT_ERROR']} after "
                        f"{flushes} flushes, tiles reached an accelerator after its flush start")
        if flushes != self.flushes_caused or values["FLUSH"] != flushes:
            model.error(f"{flushes} flushes seen and FLUSH {values['FLUSH']} for {self.flushes_caused} causes")
        if flushes < 20 or not written or not missing:
            model.error(f"{flushes} flushes, {written} tiles written and {missing} missing, too few for the test")


class FlushStormMixed(FlushStorm):
    """The same storm with FLUSH writes, acc_error and one-cycle acc_reset pulses."""

    settings = replace(FlushStorm.settings, seed="flush-storm-mixed")
    kinds = ("register", "error", "pulse")


# LIVE CREDIT WRITES
class LiveCreditTest(FaultTest):
    """Accelerator 0 alone runs model 0, and the tiles of stream 22 fill whole frames in order."""

    settings = Settings(seed="live-credits", watchdog=80_000, memory_latency=(4, 20), result_latency=(4, 20),
                        credit_delay=(1, 3))
    stream = 22
    jobs = 4
    cells = 100

    def configuration(self):
        classes, _, _ = super().configuration()
        accs = [AccConfig(affinity=1 << index, jobs=4, cells=128) for index in range(NUM_ACCS)]
        accs[0] = AccConfig(affinity=1, jobs=self.jobs, cells=self.cells)
        self.sent = 0
        return classes, accs, streams_of(s22=plain_stream(self.stream, frame_width=128, frame_height=48,
                                                          budget=400_000, max_payload=16384))

    async def send_tiles(self, count, length):
        env = self.env
        first = len(env.model.tiles)
        for _ in range(count):
            frame, index = divmod(self.sent, 32)
            self.sent += 1
            await env.send(self.sent % 4, tile_header(self.stream, frame, index % 8, index // 8, length=length))
        await env.wait_for(lambda: len(env.model.tiles) >= first + count
                           and all(tile.end_cycle is not None for tile in env.model.tiles[first:]), step=4)
        return env.model.tiles[first:]

    async def finish_frame(self):
        await self.send_tiles(-self.sent % 32, 64)

    async def status(self):
        value = await self.env.regs.read(reg_acc(0, ACC_STATUS))
        return value & 0x1F, value >> 16 & 0x7FFF, value >> 8 & 1

    async def expect_status(self, jobs, cells, when):
        status = await self.status()
        if status != (jobs, cells, 0):
            self.env.model.error(f"acc 0: ACC_STATUS jobs {status[0]}, cells {status[1]}, flushing {status[2]} "
                                 f"{when}, expected {jobs} and {cells}")

    async def settle(self):
        env = self.env
        agent = env.accs[0]
        await self.wait_until(lambda: not env.model.unresolved()[0] and agent.idle() and agent.credit_valid.value == 0,
                              3000, "every tile ended and accelerator 0 idle")
        await ClockCycles(env.dut.clk, 8)

    async def held(self, count, when, limit=1500):
        """Waits until the accelerator holds count jobs with every cell credit returned, and for 100 more cycles."""
        env = self.env
        agent = env.accs[0]
        await self.wait_until(lambda: len(agent.jobs) >= count, limit, f"{count} tiles on accelerator 0 {when}")
        await ClockCycles(env.dut.clk, 100)
        if len(agent.jobs) != count:
            env.model.error(f"acc 0: {len(agent.jobs)} tiles taken {when}, expected {count}")

    async def write(self, offset, value):
        config = self.env.model.accs[0]
        await self.env.regs.write(reg_acc(0, offset), value)
        self.env.log.info("acc 0: %s written %d, access completed at %d", "ACC_JOBS" if offset == ACC_JOBS
                          else "ACC_CELLS", value, self.env.cycle())
        if offset == ACC_JOBS:
            config.jobs = value
        else:
            config.cells = value

        # Decisions 16 or more cycles after the access use the written ACC_CELLS
        await ClockCycles(self.env.dut.clk, 20)

    async def flush(self):
        env = self.env
        agent = env.accs[0]
        await self.register_flush(0)
        await self.wait_until(lambda: not agent.flushing, 2000, "end of the flush of accelerator 0")
        await ClockCycles(env.dut.clk, 4)

    async def over_return(self, jobs, cells, when):
        """A credit return onto full counters, so it passes the loaded value and is counted once."""
        env = self.env
        agent = env.accs[0]
        before = (await env.counter_values(["CREDIT_ERROR"]))["CREDIT_ERROR"]
        agent.give_credit(jobs, cells)
        await self.wait_until(lambda: agent.credits_due == [0, 0] and agent.credit_valid.value == 0, 100,
                              "the credit return")
        await ClockCycles(env.dut.clk, 30)
        env.model.counters["CREDIT_ERROR"] += 1
        after = (await env.counter_values(["CREDIT_ERROR"]))["CREDIT_ERROR"]
        if after - before != 1:
            env.model.error(f"acc 0: CREDIT_ERROR moved by {after - before} for a return {when}, expected 1")


class LiveCellsRaise(LiveCreditTest):
    """ACC_CELLS raised from 100 to 5000 while accelerator 0 runs."""

    async def scenario(self):
        env = self.env
        model = env.model
        agent = env.accs[0]
        await self.send_tiles(4, 640)
        await self.settle()
        await self.expect_status(4, 100, "after the flush that loaded them")

        # Counters and clamp stay at the loaded 100
        await self.write(ACC_CELLS, 5000)
        await self.expect_status(4, 100, "after ACC_CELLS was raised to 5000")
        await self.over_return(0, 1, "of one cell onto 100 loaded cells with 5000 written")
        await self.expect_status(4, 100, "after a return clamped at the loaded value")

        # A head of 120 cells is eligible but waits for the next flush, and the tile behind it waits too
        big, small = await self.send_tiles(1, 120 * 64) + await self.send_tiles(1, 64)
        await ClockCycles(env.dut.clk, 400)
        early = [tile.uid for tile in (big, small) if tile.acc is not None]
        if early or agent.sink.active:
            model.error(f"acc 0: tiles {early} of a 120-cell head and the tile behind it taken with 100 cells "
                        f"loaded")
        await self.expect_status(4, 100, "with a head of 120 cells waiting")

        # The flush loads 5000
        await self.flush()
        end = agent.flush_end
        await self.wait_until(lambda: small.acc is not None, 2000, "the 120-cell head after the flush")
        if big.dispatch_cycle is None or big.dispatch_cycle < end:
            model.error(f"acc 0: the 120-cell head went at {big.dispatch_cycle}, the flush ended at {end}")
        await self.settle()
        await self.expect_status(4, 5000, "after the flush that loaded 5000")
        await self.over_return(0, 1, "of one cell onto 5000 loaded cells")
        await self.finish_frame()


class LiveJobsLower(LiveCreditTest):
    """ACC_JOBS written from 8 down to each of 1 to 7 while accelerator 0 runs."""

    settings = replace(LiveCreditTest.settings, seed="live-jobs")
    jobs = 8
    cells = 1024
    values = range(1, 8)

    async def scenario(self):
        env = self.env
        model = env.model
        agent = env.accs[0]
        await self.send_tiles(4, 64)
        await self.settle()
        for written in self.values:
            await self.write(ACC_JOBS, written)
            await self.expect_status(8, 1024, f"after ACC_JOBS was written {written}")

            # Eight jobs still go out, and their return past the written value is no error
            agent.hold = lambda job: True
            await self.send_tiles(8, 64)
            await self.held(8, f"with 8 jobs loaded and {written} written")
            await self.expect_status(0, 1024, f"with 8 jobs held and ACC_JOBS {written}")
            agent.hold = None
            await self.settle()
            await self.compare_counters(["CREDIT_ERROR"], f"after 8 jobs came back with ACC_JOBS {written}")
            await self.expect_status(8, 1024, f"after 8 jobs came back with ACC_JOBS {written}")
            await self.over_return(1, 0, f"of one job onto 8 loaded jobs with {written} written")

            # The flush loads the written value
            await self.flush()
            await self.expect_status(written, 1024, f"after the flush that loaded ACC_JOBS {written}")
            agent.hold = lambda job: True
            await self.send_tiles(written + 1, 64)
            await self.held(written, f"with {written} jobs loaded")
            await self.expect_status(0, 1024, f"with {written} jobs loaded and held")
            agent.hold = None
            await self.settle()
            await self.over_return(1, 0, f"of one job onto {written} loaded jobs")

            await self.write(ACC_JOBS, 8)
            await self.flush()
            await self.expect_status(8, 1024, "after the flush that loaded ACC_JOBS 8 again")
        await self.finish_frame()


class LiveCellsLower(LiveCreditTest):
    """ACC_CELLS written from 256 down to values from 64 to 255 while accelerator 0 runs."""

    settings = replace(LiveCreditTest.settings, seed="live-cells")
    jobs = 8
    cells = 256
    values = (64, 95, 128, 200, 255)
    tile_cells = 32

    async def scenario(self):
        env = self.env
        agent = env.accs[0]
        size = self.tile_cells
        await self.send_tiles(4, 64)
        await self.settle()
        for written in self.values:
            await self.write(ACC_CELLS, written)
            await self.expect_status(8, 256, f"after ACC_CELLS was written {written}")

            # 256 cells still go out, and their return past the written value is no error
            agent.frozen = True
            await self.send_tiles(8, size * 64)
            await self.held(8, f"with 256 cells loaded and {written} written")
            await self.expect_status(0, 0, f"with 256 cells held and ACC_CELLS {written}")
            agent.thaw()
            await self.settle()
            await self.compare_counters(["CREDIT_ERROR"], f"after 256 cells came back with ACC_CELLS {written}")
            await self.expect_status(8, 256, f"after 256 cells came back with ACC_CELLS {written}")
            await self.over_return(0, 1, f"of one cell onto 256 loaded cells with {written} written")

            # The flush loads the written value, and the tile past it waits
            await self.flush()
            await self.expect_status(8, written, f"after the flush that loaded ACC_CELLS {written}")
            fit = written // size
            agent.frozen = True
            await self.send_tiles(fit + 1, size * 64)
            await self.held(fit, f"with {written} cells loaded")
            await self.expect_status(8 - fit, written - fit * size, f"with {fit} tiles held of {written} cells")
            agent.thaw()
            await self.settle()
            await self.over_return(0, 1, f"of one cell onto {written} loaded cells")

            await self.write(ACC_CELLS, 256)
            await self.flush()
            await self.expect_status(8, 256, "after the flush that loaded ACC_CELLS 256 again")
        await self.finish_frame()


# TESTS
# RESULT CHECKS THAT WAIT FOR THE TAG STATE
class WaitingCheckTest(DirectedFaultTest):
    """Accelerators 2 to 7 hold 16 tiles each, and one write of TIMEOUT times them all out just before the result
    header of tile A on accelerator 1 is taken, so that A's check waits behind 96 timeouts."""

    settings = Settings(seed="waiting-check", watchdog=40_000, memory_latency=(4, 30), result_latency=(4, 20))
    budget = 8000
    grace = 200
    index = 1
    holders = range(2, NUM_ACCS)
    held = 16
    counted = ["STALE_RESULT", "FLUSH_RESULT", "WRITTEN", "MISSING", "FLUSH", "LATE_RESULT", "TIMEOUT"]

    # A's own wait for its header is this far from TIMEOUT when the write applies
    margin = 80
    raise_cycles = 12
    companions = ()                    # accelerators given one fresh tile each, sent with A

    def configuration(self):
        classes, _, _ = super().configuration()

        # One job credit on accelerator 1, so a second tile of model 1 waits in its ready list until the flush
        accs = [AccConfig(affinity=1 << index, jobs=1 if index == self.index else 16, cells=4096)
                for index in range(NUM_ACCS)]

        # Stream 20 carries A and B, and stream 21 the held tiles, so that B at the head of its ready list
        # blocks none of them
        pair = plain_stream(20, frame_width=64, frame_height=24, budget=self.budget, grace=self.grace)
        holders = plain_stream(21, frame_width=256, frame_height=96, budget=self.budget, grace=self.grace)
        return classes, accs, streams_of(s20=pair, s21=holders)

    async def fill_holders(self):
        """Sends 16 small tiles to each of accelerators 2 to 7 on all four ports and waits until each holds them."""
        env = self.env
        places = [(tile_x, tile_y) for tile_y in range(8) for tile_x in range(16)]
        headers = [[] for _ in range(NUM_PORTS)]
        for number, (tile_x, tile_y) in enumerate(places[:len(self.holders) * self.held]):
            acc = self.holders[number % len(self.holders)]
            header = tile_header(21, 0, tile_x, tile_y, length=16, model=acc, halo_bottom=0 if tile_y == 7 else 2)
            headers[number % NUM_PORTS].append(header)

        async def port_sends(port):
            for header in headers[port]:
                await env.send(port, header)
        tasks = [cocotb.start_soon(port_sends(port)) for port in range(NUM_PORTS)]
        for task in tasks:
            await task
        await self.wait_until(lambda: all(len(env.accs[acc].jobs) == self.held for acc in self.holders), 3000,
                              f"{self.held} tiles held by each of accelerators {list(self.holders)}")

    async def setup_pair(self):
        """Tile A sent to accelerator 1 and held there, tile B of the same model admitted behind it."""
        env = self.env
        model = env.model
        for agent in env.accs:
            agent.hold = lambda job: True
        agent = env.accs[self.index]
        await self.fill_holders()
        await ClockCycles(env.dut.clk, 2 * self.margin)
        tile_a = await self.send_tile(0, 0, 0, self.index, length=16)
        await env.wait_for(lambda: any(job.tile is tile_a for job in agent.jobs), step=1)
        count = len(model.tiles)
        await env.send(1, tile_header(20, 0, 1, 0, length=16, model=self.index, halo_bottom=2))
        await env.wait_for(lambda: len(model.tiles) > count and model.tiles[count].end_cycle is not None, step=1)
        tile_b = model.tiles[count]
        self.fresh = []
        for number, acc in enumerate(self.companions):
            place = len(self.holders) * self.held + number
            self.fresh.append(await self.send_tile(0, place % 16, place // 16, acc, length=16, stream=21))
        await ClockCycles(env.dut.clk, 40)
        if tile_b.acc is not None:
            model.error(f"B was dispatched at {tile_b.dispatch_cycle} with the job credit of accelerator 1 held")
        return tile_a, tile_b

    async def time_out_holders(self, tile_a):
        """Writes a TIMEOUT that every held tile has waited past and A has not, then presents A's header."""
        env = self.env
        model = env.model
        held = [job for acc in self.holders for job in env.accs[acc].jobs if job.tile not in self.fresh]
        job_a = next(job for job in env.accs[self.index].jobs if job.tile is tile_a)
        timeout = env.cycle() - job_a.last_beat + self.margin
        newest = max(job.last_beat for job in held)
        if env.cycle() - newest <= timeout + 2 * FLUSH_START_CYCLES:
            model.error(f"held tiles sent too late: the newest at {newest}, TIMEOUT {timeout} at {env.cycle()}")
        await env.regs.write(REG_TIMEOUT, timeout)
        self.timeout_written = env.cycle()
        for job in held:
            model.tile_timeout(job.tile)
        env.log.info("TIMEOUT %d written at %d, %d held tiles time out", timeout, self.timeout_written, len(held))

        # The timeouts are raised from 9 to 26 cycles after the access, and A's check is to queue behind them
        await ClockCycles(env.dut.clk, self.raise_cycles)

    async def clear_timeout(self):
        """Every timeout acted on, then TIMEOUT off and the held tiles flushed to free their tags."""
        env = self.env
        while env.cycle() < self.timeout_written + TIMEOUT_ACT_REAL_CYCLES:
            await ClockCycles(env.dut.clk, 16)
        await env.regs.write(REG_TIMEOUT, 0)
        for acc in self.holders:
            await self.register_flush(acc)
        for acc in self.holders:
            await env.wait_for(lambda: not env.accs[acc].flushing, step=4)

    async def present_held(self, tile, stall=None, now=False, index=None):
        """Puts the held result of a tile on its port, optionally stopped after the header beat."""
        env = self.env
        index = self.index if index is None else index
        agent = env.accs[index]
        job, item = await self.result_of(index, tile)
        if stall is not None:
            item.stall_beat = 1
            item.stall_cycles = stall
        verdict_tile, verdict = env.model.result(index, job.tag, job.generation)
        env.surface.expect_tile(verdict_tile)
        if verdict != "ok":
            env.model.error(f"tile {tile.uid}: result expected {verdict}")
        agent.sending = job
        if now and agent.driver.idle():
            agent.driver.present_now(item)
        else:
            agent.driver.send(item)
        return job, item

    async def header_taken(self, item, limit=400):
        await self.wait_until(lambda: item.position >= 1, limit, "the result header taken")
        return self.env.cycle()

    async def ready_low_since(self, cycle):
        """Cycles from the given one until res_tready of accelerator 1 is next high."""
        env = self.env
        ready = getattr(env.dut, f"res{self.index}_tready")
        while ready.value != 1 and env.cycle() - cycle < 4000:
            await RisingEdge(env.dut.clk)
        return env.cycle() - cycle

    async def present_fresh(self):
        """Results of the fresh tiles on their ports, so that their checks queue ahead of A's."""
        items = []
        for tile, acc in zip(self.fresh, self.companions):
            items.append((acc, *await self.present_held(tile, now=True, index=acc)))
        await ClockCycles(self.env.dut.clk, 2)
        return items

    async def finish_fresh(self, items):
        for acc, job, item in items:
            await self.wait_until(lambda: item.done.is_set(), 3000, f"the result of acc {acc} taken")
            self.env.accs[acc].sending = None
            self.returned(self.env.accs[acc], job)

    async def check_records(self, written):
        """The tiles left unsent keep both frames open until their deadline, then their records are checked."""
        env = self.env
        model = env.model
        for agent in env.accs:
            agent.hold = None
        for stream, count in ((20, written), (21, len(self.companions))):
            await env.wait_for(lambda: any(number == stream for number, _ in model.records), step=16)
            fields = next(fields for number, fields in model.records if number == stream)
            if (fields["written"], fields["missing"]) != (count, model.streams[stream].expected_tiles() - count):
                model.error(f"record of stream {stream} frame 0: {fields['written']} written, {fields['missing']} "
                            f"missing, expected {count} written")


class ResetCutsWaitingResult(WaitingCheckTest):
    """A result cut by acc_reset while its check waits, then the next tile's result header held on the port."""

    async def scenario(self):
        env = self.env
        model = env.model
        dut = env.dut
        agent = env.accs[self.index]
        tile_a, tile_b = await self.setup_pair()
        before = await env.counter_values(self.counted)

        # 96 timeouts, then A's header
        await self.time_out_holders(tile_a)
        job_a, item_a = await self.present_held(tile_a, stall=20_000, now=True)
        taken = await self.header_taken(item_a)

        # A one-cycle acc_reset cuts A after its header
        await agent.pulse_reset(1)
        reset_cycle = env.cycle()
        if tile_a.final != "missing":
            model.error(f"A ends {tile_a.final} after the reset cut its result")

        # B goes out after the flush and its result header is presented at once
        await self.wait_until(lambda: not agent.flushing and any(job.tile is tile_b for job in agent.jobs), 2000,
                              "B sent after the flush of accelerator 1")
        job_b, item_b = await self.present_held(tile_b, now=True)
        presented = env.cycle() + 1
        low = await self.ready_low_since(taken)
        env.log.info("acc %d: A (tag %d) header taken at %d, acc_reset at %d, flush ended at %s, B (tag %d) "
                     "presented at %d, res_tready low from A's header for %d cycles", self.index, job_a.tag, taken,
                     reset_cycle, agent.flush_end, job_b.tag, presented, low)
        await self.wait_until(lambda: item_b.done.is_set(), 3000, "every beat of B's result taken")
        agent.sending = None
        self.returned(agent, job_b)
        await self.clear_timeout()
        await ClockCycles(dut.clk, 200)

        # B checked and written, A and the held tiles missing, nothing stale
        delta = await self.counters_delta(before)
        env.log.info("counters moved by %s", delta)
        held = len(self.holders) * self.held
        expected = {"FLUSH": 1 + len(self.holders), "FLUSH_RESULT": 1, "WRITTEN": 1, "TIMEOUT": held,
                    "MISSING": 1 + held}
        if delta != expected:
            model.error(f"after A's cut and B's result the counters moved by {delta}, expected {expected}")
        await self.check_records(1)


class FlushMeetsWaitingCheck(WaitingCheckTest):
    """A's header is taken, and the flush of accelerator 1 starts while A's check still waits behind timeouts. The
    rest of A goes out during the flush, before the accelerator answers acc_reset_req. Fresh results on the
    other seven ports are checked first, so A's check can wait before it reaches the tag state."""

    held = 15
    companions = (0, 2, 3, 4, 5, 6, 7)

    async def scenario(self):
        env = self.env
        model = env.model
        dut = env.dut
        agent = env.accs[self.index]
        self.watch_bursts()
        tile_a, tile_b = await self.setup_pair()
        before = await env.counter_values(self.counted)

        # 90 timeouts, seven fresh results, then A's header, held after it
        await self.time_out_holders(tile_a)
        fresh = await self.present_fresh()
        job_a, item_a = await self.present_held(tile_a, stall=20_000, now=True)
        taken = await self.header_taken(item_a)

        # FLUSH written at once, and the rest of A sent to tlast once the flush has surely started
        agent.finish_before_reset = True
        agent.reset_delay = (30, 30)
        await env.regs.write(reg_acc(self.index, ACC_CTRL), 0b11)
        agent.start_flush(env.cycle())
        cause = agent.flush_cause
        await ClockCycles(dut.clk, FLUSH_START_CYCLES + 4)
        agent.driver.stall_left = 0
        await self.wait_until(lambda: item_a.done.is_set(), 3000, "the rest of A taken during the flush")
        low = await self.ready_low_since(taken)
        env.log.info("acc %d: A (tag %d) header taken at %d, FLUSH written at %d, A's tlast taken by %d, res_tready "
                     "low from A's header for %d cycles", self.index, job_a.tag, taken, cause, env.cycle(), low)
        agent.sending = None
        await self.finish_fresh(fresh)
        await self.wait_until(lambda: not agent.flushing, 2000, "the end of the flush of accelerator 1")
        agent.finish_before_reset = False
        if tile_a.final != "missing":
            model.error(f"A ends {tile_a.final} after a flush met its result")

        # B is sent after the flush and answered as usual
        agent.hold = None
        await self.wait_until(lambda: tile_b.final is not None, 3000, "B's outcome")
        await self.clear_timeout()
        await ClockCycles(dut.clk, 200)
        self.check_no_burst_after(tile_a, cause + FLUSH_START_CYCLES, "the FLUSH write")

        # A counted once in FLUSH_RESULT and ended missing, nothing stale
        delta = await self.counters_delta(before)
        env.log.info("counters moved by %s", delta)
        held = len(self.holders) * self.held
        expected = {"FLUSH": 1 + len(self.holders), "FLUSH_RESULT": 1, "WRITTEN": 1 + len(self.companions),
                    "TIMEOUT": held, "MISSING": 1 + held}
        if delta != expected:
            model.error(f"after a flush met A's waiting check the counters moved by {delta}, expected {expected}")
        await self.check_records(1)


class FlushStormInResults(FlushStorm):
    """FLUSH writes every 20 to 200 cycles with results in progress, each accelerator answering with a one-cycle
    acc_reset."""

    settings = Settings(seed="storm-in-results-1", watchdog=60_000, memory_latency=(4, 40), result_latency=(1, 20),
                        result_pause=0.2)
    frame_count = 10
    reset_delay = (1, 4)

    async def cause(self, index, kind):
        """The port goes quiet before the write, so that no result beat falls in the cycles where the flush can
        start, and a result whose header is taken stays in progress across the flush start."""
        env = self.env
        agent = env.accs[index]
        driver = agent.driver
        self.flushes_caused += 1
        agent.frozen = True
        driver.held = True
        await env.wait_for(lambda: driver.valid.value != 1, step=1)
        await env.regs.write(reg_acc(index, ACC_CTRL), 0b11)
        agent.start_flush(env.cycle())

        # A result started before the cause and not yet presented is discarded at its header, or never presented
        job = agent.sending
        if job is not None and not agent.packet_open and job.tile not in agent.discarded:
            env.model.result_cut(job.tile, 0, env.surface)
            agent.discarded.append(job.tile)
        await ClockCycles(env.dut.clk, FLUSH_START_CYCLES + 4)
        driver.held = False
        agent.thaw()
        await env.wait_for(lambda: not agent.flushing, step=4)
        self.busy.discard(index)

    async def scenario(self):
        for agent in self.env.accs:
            agent.reset_cycles = (1, 1)
        await super().scenario()


class FlushStormInResultsSecond(FlushStormInResults):
    """The same storm on a second seed."""

    settings = replace(FlushStormInResults.settings, seed="storm-in-results-2")


@cocotb.test()
async def test_random_faults(dut):
    """Random traffic while accelerators report errors, reset themselves and are flushed by register."""
    await uvm_root().run_test(RandomFaults)


@cocotb.test()
async def test_random_faults_short_results(dut):
    """A second draw of random faults with four streams, ten faults and short results."""
    await uvm_root().run_test(RandomFaultsShortResults)


@cocotb.test()
async def test_random_timeouts(dut):
    """Random traffic with silent, late and stalled results under TIMEOUT, a held tile stream and flushes."""
    await uvm_root().run_test(RandomTimeouts)


class FirstCycleAfterAcceleratorReset(FirstCycleAfterReset):
    settings = replace(FirstCycleAfterReset.settings, seed="first-cycle-reset")
    cause = "reset"


class FirstCycleAfterAcceleratorError(FirstCycleAfterReset):
    settings = replace(FirstCycleAfterReset.settings, seed="first-cycle-error")
    cause = "error"


@cocotb.test()
async def test_timeout_waits(dut):
    """Only waits on the accelerator count: a held tile stream, a long ready list and gaps in results never time out."""
    await uvm_root().run_test(TimeoutOnlyWhileWaiting)


@cocotb.test()
async def test_fabric_reset_first_cycle(dut):
    """Fabric reset in traffic, then a header beat, result beat, credit return and APB read in its first cycle."""
    await uvm_root().run_test(FirstCycleAfterReset)


@cocotb.test()
async def test_acc_reset_first_cycle(dut):
    """An accelerator resets itself in traffic, then every port is accessed in the cycle its flush ends."""
    await uvm_root().run_test(FirstCycleAfterAcceleratorReset)


@cocotb.test()
async def test_acc_error_first_cycle(dut):
    """An accelerator reports an error in traffic, then every port is accessed in the cycle acc_error falls."""
    await uvm_root().run_test(FirstCycleAfterAcceleratorError)


@cocotb.test()
async def test_reset_cuts_results(dut):
    """Accelerators reset themselves inside results at random: each tile written once or missing, credits back."""
    await uvm_root().run_test(RandomResetCuts)


@cocotb.test()
async def test_flush_mid_tile_and_result(dut):
    """A flush meets a tile half sent and a result half written on one accelerator."""
    await uvm_root().run_test(FlushMidTileAndMidResult)


@cocotb.test()
async def test_status_at_flush_end(dut):
    """ACC_STATUS read back to back at the end of a flush shows the flush or the loaded credits, never neither."""
    await uvm_root().run_test(StatusAtFlushEnd)


@cocotb.test()
async def test_r6_flush_mid_result(dut):
    """R6: an error and a reset each meet a half-received result: bursts stop, the tile ends missing, frame closes."""
    await uvm_root().run_test(ReviewR6FlushMidResult)


@cocotb.test()
async def test_r7_timeout_meets_result(dut):
    """R7: result headers presented around the timeout of their tile end it exactly once."""
    await uvm_root().run_test(ReviewR7TimeoutMeetsResult)


@cocotb.test()
async def test_r8_flush_handshake(dut):
    """R8: credits read zero until acc_reset falls, tvalid drops only under acc_reset, old results are discarded."""
    await uvm_root().run_test(ReviewR8FlushHandshake)


@cocotb.test()
async def test_s2_timeout_mid_result(dut):
    """S2: a result stops after two rows and times out, and its rest is discarded without a write."""
    await uvm_root().run_test(ReviewS2TimeoutMidResult)


@cocotb.test()
async def test_flush_at_tile_end(dut):
    """acc_error around the last B of a tile whose result was fully taken: the tile ends written."""
    await uvm_root().run_test(FlushAtTileEnd)


@cocotb.test()
async def test_counter_reads_around_event(dut):
    """STALE_RESULT read back to back across stale headers: before or after, never back, one per header."""
    await uvm_root().run_test(CounterReadsAroundEvent)


@cocotb.test()
async def test_stale_result_at_flush(dut):
    """A stale result in progress at its accelerator's flush counts once, in STALE_RESULT or FLUSH_RESULT."""
    await uvm_root().run_test(StaleResultAtFlush)


@cocotb.test()
async def test_records_at_full_ring(dut):
    """Records issued without their B fill a two-slot ring, and the next record waits for RING_READ."""
    await uvm_root().run_test(RecordsAtFullRing)


@cocotb.test()
async def test_frame_done_meets_later_close(dut):
    """The older frame's last tile ends next to the newer frame's completion, and records stay in frame order."""
    await uvm_root().run_test(FrameDoneMeetsLaterClose)


@cocotb.test()
async def test_flush_queued_tiles(dut):
    """Tiles decided behind a slow tile and not presented at a FLUSH write are never sent and end missing."""
    await uvm_root().run_test(FlushQueuedTiles)


@cocotb.test()
async def test_flush_storm(dut):
    """FLUSH writes every 20 to 200 cycles: no header after a flush start, no stale result or clamped return."""
    await uvm_root().run_test(FlushStorm)


@cocotb.test()
async def test_flush_storm_mixed(dut):
    """The flush storm with FLUSH writes, acc_error and one-cycle acc_reset pulses."""
    await uvm_root().run_test(FlushStormMixed)


@cocotb.test()
async def test_live_cells_raise(dut):
    """ACC_CELLS raised in traffic: counters and clamp keep the loaded value, a larger head waits for the flush."""
    await uvm_root().run_test(LiveCellsRaise)


@cocotb.test()
async def test_live_jobs_lower(dut):
    """ACC_JOBS lowered in traffic: counters and clamp keep the loaded value until the next flush."""
    await uvm_root().run_test(LiveJobsLower)


@cocotb.test()
async def test_live_cells_lower(dut):
    """ACC_CELLS lowered in traffic: counters and clamp keep the loaded value until the next flush."""
    await uvm_root().run_test(LiveCellsLower)


@cocotb.test()
async def test_reset_cuts_waiting_result(dut):
    """A result cut by acc_reset while its check waits does not take the next packet's header."""
    await uvm_root().run_test(ResetCutsWaitingResult)


@cocotb.test()
async def test_flush_meets_waiting_check(dut):
    """A result whose header was taken before its flush counts once in FLUSH_RESULT, not in STALE_RESULT."""
    await uvm_root().run_test(FlushMeetsWaitingCheck)


@cocotb.test()
async def test_flush_storm_in_results(dut):
    """FLUSH writes in mid-result: no stale result, every tile written or missing once, no assertion."""
    await uvm_root().run_test(FlushStormInResults)


@cocotb.test()
async def test_flush_storm_in_results_second(dut):
    """The storm of FLUSH writes in mid-result on a second seed."""
    await uvm_root().run_test(FlushStormInResultsSecond)
