"""Top-level tests of tile timeouts: the time to act under a busy tag state port, early result headers, late
last-beat reports, result checks queued at a flush and result headers swept across the timeout."""

from dataclasses import replace

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from pyuvm import uvm_root

from env.accelerator import TIMEOUT_ACT_CYCLES, TIMEOUT_ACT_REAL_CYCLES, Packet, packet_beats
from env.environment import Settings
from model.spec import ACC_STATUS, NUM_ACCS, REG_TIMEOUT, payload_beats, reg_acc, unpack_acc_header
from model.ytd_model import result_packet
from test_faults import DirectedFaultTest
from test_top import plain_stream, streams_of, tile_header


def tracker_state(dut):
    return dut.u_top.u_tile_tracker.u_state


class TimeoutsUnderLoad(DirectedFaultTest):
    """Sixteen tiles on each of four accelerators time out in the same cycle while the other four
    accelerators commit and send results and one of them is flushed.

    The tiles leave their accelerators over a few hundred cycles, so they are sent under a TIMEOUT
    that none reaches, and a write of a smaller TIMEOUT puts every wait past it at once. The
    interface specification applies the new value two cycles after the access.
    """

    settings = Settings(seed="timeouts-under-load", watchdog=150_000, memory_latency=(4, 20),
                        result_latency=(4, 20))
    long_timeout = 50_000
    timeout_cycles = 400
    budget = 60_000
    grace = 200
    silent_accs = 4
    jobs = 16
    flushed = 7
    tiles_x = 16
    tiles_y = 9

    def configuration(self):
        classes, accs, _ = super().configuration()
        for index in range(self.silent_accs):
            accs[index].jobs = self.jobs
            accs[index].cells = 64 * self.jobs
        stream = plain_stream(20, frame_width=16 * self.tiles_x, frame_height=12 * self.tiles_y,
                              budget=self.budget, grace=self.grace)
        return classes, accs, streams_of(s20=stream)

    async def watch_port(self):
        """Cycle of every timeout written at the tag state port, by tag, and the commits up to each cycle."""
        dut = self.env.dut
        state = tracker_state(dut)
        self.acted = {}
        self.commits = [0]
        while True:
            await RisingEdge(dut.clk)
            if dut.rst_n.value != 1:
                continue
            cycle = self.env.cycle()
            while len(self.commits) <= cycle:
                self.commits.append(self.commits[-1])
            self.commits[cycle] += int(state.commit_valid.value)
            if state.count_timeout.value == 1:
                self.acted.setdefault(int(state.b_tag.value), cycle)

    def commits_between(self, first, last):
        last = min(last, len(self.commits) - 1)
        return self.commits[last] - self.commits[min(first, last)]

    async def fill_silent(self):
        """Fills every job slot of the silent accelerators with short tiles, which leave them within a few
        cycles, and returns the tile count, the jobs and the cycle of the last beat out."""
        env = self.env
        silent = list(range(self.silent_accs))
        for index in silent:
            env.accs[index].plan = lambda job: "silent"

        silent_count = self.silent_accs * self.jobs
        for number in range(silent_count):
            await self.send_one(number, 16)
        await env.wait_for(lambda: all(len(env.accs[index].jobs) == self.jobs for index in silent), step=4)
        for index in silent:
            env.accs[index].plan = None
        silent_jobs = [job for index in silent for job in env.accs[index].jobs]
        last_out = max(job.last_beat for job in silent_jobs)
        env.log.info("%d silent tiles left their accelerators between cycles %d and %d", len(silent_jobs),
                     min(job.last_beat for job in silent_jobs), last_out)
        return silent_count, silent_jobs, last_out

    async def send_one(self, number, length):
        silent = self.silent_accs * self.jobs
        tile_x, tile_y = number % self.tiles_x, number // self.tiles_x
        acc = number // self.jobs if number < silent else self.silent_accs + number % (NUM_ACCS - self.silent_accs)
        await self.env.send(number % 4, tile_header(20, 0, tile_x, tile_y, length=length, model=acc,
                                                    halo_bottom=0 if tile_y == self.tiles_y - 1 else 2))

    async def send_rest(self, first, total):
        for number in range(first, total):
            await self.send_one(number, 200)

    async def scenario(self):
        env = self.env
        model = env.model
        await self.set_timeout(self.long_timeout)
        watcher = cocotb.start_soon(self.watch_port())
        env.accs[self.flushed].hold = lambda job: True
        silent = list(range(self.silent_accs))
        silent_count, silent_jobs, last_out = await self.fill_silent()

        # Commits, results and a flush around the TIMEOUT write
        write_at = last_out + self.timeout_cycles + 20
        await env.wait_for(lambda: env.cycle() >= write_at - 200, step=4)
        sender = cocotb.start_soon(self.send_rest(silent_count, self.tiles_x * self.tiles_y))
        await env.wait_for(lambda: len(env.accs[self.flushed].jobs) >= 2 or env.cycle() >= write_at - 12, step=2)
        await env.wait_for(lambda: env.cycle() >= write_at - 12, step=1)
        flush = cocotb.start_soon(self.fault(self.flushed, "register"))
        await env.wait_for(lambda: env.cycle() >= write_at, step=1)
        await env.regs.write(REG_TIMEOUT, self.timeout_cycles)
        written = env.cycle()
        for agent in env.accs:
            agent.timeout = self.timeout_cycles
        reached = written + 2
        await env.wait_for(lambda: env.cycle() >= reached + TIMEOUT_ACT_CYCLES + self.commits_between(
            reached, env.cycle()) + 8, step=4)

        # Every silent tile timed out within the bound, not counting commit cycles
        delays = []
        for job in silent_jobs:
            acted = self.acted.get(job.tag)
            if acted is None:
                model.error(f"acc {job.tile.acc}: tag {job.tag} not timed out {env.cycle() - reached} cycles "
                            f"after its wait passed TIMEOUT")
                continue
            if acted < reached:
                model.error(f"acc {job.tile.acc}: tag {job.tag} timed out at {acted}, before TIMEOUT applied")
            commits = self.commits_between(reached, acted)
            delays.append(acted - reached - commits)
            if acted - reached - commits > TIMEOUT_ACT_CYCLES:
                model.error(f"acc {job.tile.acc}: tag {job.tag} timed out {acted - reached} cycles after its wait "
                            f"passed TIMEOUT, {commits} of them with a commit")
            if acted - reached > TIMEOUT_ACT_REAL_CYCLES:
                model.error(f"acc {job.tile.acc}: tag {job.tag} timed out {acted - reached} cycles after its wait "
                            f"passed TIMEOUT, past the bound in real time")
            model.tile_timeout(job.tile)
        window = self.commits_between(reached, reached + max(delays, default=0))
        env.log.info("TIMEOUT written at %d, cycles to each timeout without commits: %s", written, sorted(delays))
        env.log.info("%d commits while the timeouts were taken", window)
        if window < 5:
            model.error(f"only {window} commits while the timeouts were taken, the port was not busy")
        await flush
        env.accs[self.flushed].hold = None
        await sender

        # The silent jobs hold their tags until their accelerators are flushed
        for index in silent:
            await self.fault(index, "register")
            await env.wait_for(lambda: not env.accs[index].flushing, step=8)
        watcher.cancel()
        await self.settle_lost()


class EarlyResultHeader(DirectedFaultTest):
    """The accelerator presents a result header while the fabric still sends the tile's last beats."""

    settings = Settings(seed="early-header", watchdog=60_000, memory_latency=(4, 20), result_latency=(4, 20))
    timeout_cycles = 40
    length = 600
    # Beats of the tile left when the sink stops, and cycles the tail is held after the header is taken.
    # The rows follow the header 20 cycles after the tail, so the model sees the dispatch first, and
    # the stall stays under TIMEOUT.
    cases = ((2, 4), (4, 15), (2, 10))

    def watch_beats(self, index):
        """Counts the beats taken on an accelerator port and keeps the first one of each tile."""
        dut = self.env.dut
        self.beats_taken = 0
        self.first_beat = None
        valid = getattr(dut, f"acc{index}_tvalid")
        ready = getattr(dut, f"acc{index}_tready")
        data = getattr(dut, f"acc{index}_tdata")
        last = getattr(dut, f"acc{index}_tlast")

        async def run():
            opening = True
            while True:
                await RisingEdge(dut.clk)
                if valid.value == 1 and opening and self.first_beat is None:
                    self.first_beat = int(data.value)
                if valid.value == 1 and ready.value == 1:
                    self.beats_taken += 1
                    opening = last.value == 1
        return cocotb.start_soon(run())

    async def scenario(self):
        env = self.env
        model = env.model
        agent = env.accs[0]
        agent.hold = lambda job: True
        await self.set_timeout(self.timeout_cycles)
        watcher = self.watch_beats(0)
        names = ["WRITTEN", "TIMEOUT", "CAS_LOST", "MISSING", "STALE_RESULT"]
        beats = 1 + payload_beats(self.length)

        for number, (left, hold) in enumerate(self.cases):
            before = await env.counter_values(names)
            self.beats_taken = 0
            self.first_beat = None
            count = len(model.tiles)
            await self.send_header(number)
            await env.wait_for(lambda: self.beats_taken >= beats - left - 1, step=1)
            agent.sink.pause = True
            await ClockCycles(env.dut.clk, 4)
            if self.beats_taken >= beats or env.dut.acc0_tvalid.value != 1:
                model.error(f"case {number}: the tile's last beat went before the sink stopped")
            fields = unpack_acc_header(self.first_beat)
            tag, generation = fields["tag"], fields["generation"]
            tile = model.tiles[count]

            # Result header now, rows after a stall shorter than TIMEOUT
            image = model.result_image(tile)
            item = Packet(packet_beats(result_packet(image, tag, generation)))
            item.stall_beat = 1
            item.stall_cycles = hold + 20
            agent.driver.send(item)
            await env.wait_for(lambda: item.position >= 1, step=1)
            header_taken = env.cycle()
            await ClockCycles(env.dut.clk, hold)
            agent.sink.pause = False

            await env.wait_for(lambda: any(job.tile is tile for job in agent.jobs), step=1)
            job = next(job for job in agent.jobs if job.tile is tile)
            agent.jobs.remove(job)
            if job.last_beat <= header_taken:
                model.error(f"case {number}: last beat at {job.last_beat}, not after the header at {header_taken}")
            model.result(0, tag, generation)
            env.surface.expect_tile(tile)
            await item.done.wait()
            self.returned(agent, job)

            await ClockCycles(env.dut.clk, self.timeout_cycles + TIMEOUT_ACT_CYCLES + 60)
            await env.wait_for(lambda: env.memory.idle(), step=4)
            delta = await self.counters_delta(before)
            env.log.info("case %d: header taken at %d, last beat at %d, counters moved by %s", number,
                         header_taken, job.last_beat, delta)
            if delta != {"WRITTEN": 1}:
                model.error(f"case {number}: header taken {job.last_beat - header_taken} cycles before the last "
                            f"beat, counters moved by {delta}, expected only WRITTEN")
        watcher.cancel()

        # The rest of the frame, so that it closes
        agent.hold = None
        for number in range(len(self.cases), 8):
            await self.send_tile(0, number % 4, number // 4, number % NUM_ACCS)

    async def send_header(self, number):
        tile_x, tile_y = number % 4, number // 4
        await self.env.send(0, tile_header(20, 0, tile_x, tile_y, length=self.length, model=0,
                                           halo_bottom=0 if tile_y == 1 else 2))


class TimeoutBeforeLastBeatReport(TimeoutsUnderLoad):
    """A tile times out while the report of its last beat still waits behind a storm of timeouts.

    Six accelerators hold sixteen silent tiles each, and a write of a small TIMEOUT times them out
    together. The last beat of a tile of accelerator 6 is let go once the first of them is taken, so
    its report waits behind the other timeouts while its own wait reaches TIMEOUT and is acted on.
    """

    settings = Settings(seed="timeout-before-sent", watchdog=150_000, memory_latency=(4, 20),
                        result_latency=(4, 20))
    timeout_cycles = 2
    silent_accs = 6
    late_acc = 6
    late_length = 600

    async def watch_sent(self):
        """Cycle in which the tag state port takes each last-beat report of the late accelerator."""
        dut = self.env.dut
        state = tracker_state(dut)
        self.sent_taken = {}
        while True:
            await RisingEdge(dut.clk)
            if dut.rst_n.value != 1:
                continue
            served = int(state.sent_valid.value) & int(state.sent_ready.value)
            if served >> self.late_acc & 1:
                tag = int(state.sent_tag.value) >> (10 * self.late_acc) & 0x3FF
                self.sent_taken.setdefault(tag, self.env.cycle())

    async def scenario(self):
        env = self.env
        model = env.model
        await self.set_timeout(self.long_timeout)
        watcher = cocotb.start_soon(self.watch_port())
        sent_watcher = cocotb.start_soon(self.watch_sent())
        silent = list(range(self.silent_accs))
        silent_count, silent_jobs, last_out = await self.fill_silent()

        # The late tile stops a few beats before its end
        agent = env.accs[self.late_acc]
        agent.hold = lambda job: True
        beats = EarlyResultHeader.watch_beats(self, self.late_acc)
        total = 1 + payload_beats(self.late_length)
        await self.send_one(silent_count, self.late_length)
        await env.wait_for(lambda: self.beats_taken >= total - 3, step=1)
        agent.sink.pause = True

        names = ["TIMEOUT", "CAS_LOST", "MISSING"]
        before = await env.counter_values(names)
        await env.wait_for(lambda: env.cycle() >= last_out + 40, step=4)
        await env.regs.write(REG_TIMEOUT, self.timeout_cycles)
        for each in env.accs:
            each.timeout = self.timeout_cycles
        await env.wait_for(lambda: len(self.acted) > 0, step=1)
        storm = env.cycle()
        agent.sink.pause = False
        await env.wait_for(lambda: len(agent.jobs) == 1, step=1)
        late_job = agent.jobs[0]
        await ClockCycles(env.dut.clk, 2 * TIMEOUT_ACT_CYCLES)
        beats.cancel()

        acted = self.acted.get(late_job.tag)
        taken = self.sent_taken.get(late_job.tag)
        env.log.info("storm from %d, late tile's last beat at %d, timeout taken at %s, report taken at %s",
                     storm, late_job.last_beat, acted, taken)
        if acted is None or taken is None or acted >= taken:
            model.error(f"tag {late_job.tag}: timeout at {acted} not ahead of its last-beat report at {taken}, "
                        f"the case was not reached")
        delta = await self.counters_delta(before)
        expected = {"TIMEOUT": silent_count + 1, "MISSING": silent_count + 1}
        if delta != expected:
            model.error(f"counters moved by {delta}, expected {expected} and no CAS_LOST")
        for job in silent_jobs + [late_job]:
            model.tile_timeout(job.tile)

        # Timed-out tags are held until their accelerators are flushed
        await self.set_timeout(0)
        agent.hold = None
        for index in silent + [self.late_acc]:
            await self.fault(index, "register")
            await env.wait_for(lambda: not env.accs[index].flushing, step=8)
        watcher.cancel()
        sent_watcher.cancel()
        await self.send_rest(silent_count + 1, self.tiles_x * self.tiles_y)
        await self.settle_lost()


class CheckAheadOfFlushReport(TimeoutsUnderLoad):
    """A result header is taken during a storm of timeouts and its accelerator errors in the next cycle.

    The check of the header waits behind the timeouts, and the flush report of the tile arrives while
    it waits. The check must be answered first, so that the result counts once in FLUSH_RESULT and
    its tile ends missing once, with nothing counted in STALE_RESULT.
    """

    settings = Settings(seed="check-ahead-of-flush", watchdog=150_000, memory_latency=(4, 20),
                        result_latency=(4, 20))
    timeout_cycles = 300
    silent_accs = 6
    late_acc = 6

    async def watch_check(self, tag):
        """First cycle with a flush report of the late accelerator, and the cycle the tile's check is served."""
        dut = self.env.dut
        state = tracker_state(dut)
        self.report_seen = None
        self.check_served = None
        while True:
            await RisingEdge(dut.clk)
            if dut.rst_n.value != 1:
                continue
            if self.report_seen is None and state.flush_valid.value == 1 \
                    and int(state.flush_acc.value) == self.late_acc:
                self.report_seen = self.env.cycle()
            if self.check_served is None and state.check_pop.value == 1 \
                    and int(state.check_head_tag_id.value) & 0x3FF == tag:
                self.check_served = self.env.cycle()

    async def scenario(self):
        env = self.env
        model = env.model
        await self.set_timeout(self.long_timeout)
        watcher = cocotb.start_soon(self.watch_port())
        silent = list(range(self.silent_accs))
        silent_count, silent_jobs, last_out = await self.fill_silent()

        # The late tile waits well under TIMEOUT when the storm starts
        agent = env.accs[self.late_acc]
        agent.hold = lambda job: True
        write_at = last_out + self.timeout_cycles + 40
        await env.wait_for(lambda: env.cycle() >= write_at - 100, step=4)
        count = len(model.tiles)
        await self.send_one(silent_count, 300)
        await env.wait_for(lambda: len(agent.jobs) == 1, step=1)
        tile = model.tiles[count]
        job, item = await self.result_of(self.late_acc, tile, rows_before_stall=1, stall=400)
        check_watcher = cocotb.start_soon(self.watch_check(job.tag))

        names = ["TIMEOUT", "CAS_LOST", "MISSING", "STALE_RESULT", "FLUSH_RESULT"]
        before = await env.counter_values(names)
        await env.wait_for(lambda: env.cycle() >= write_at, step=1)
        await env.regs.write(REG_TIMEOUT, self.timeout_cycles)
        for each in env.accs:
            each.timeout = self.timeout_cycles
        await env.wait_for(lambda: len(self.acted) > 0, step=1)

        # Header during the storm, error in the next cycle
        verdict_tile, _ = model.result(self.late_acc, job.tag, job.generation)
        env.surface.expect_tile(verdict_tile)
        agent.sending = job
        agent.finish_before_reset = True
        agent.driver.send(item)
        await env.wait_for(lambda: item.position >= 1, step=1)
        header_taken = env.cycle()
        await agent.error_cut(item)
        agent.sending = None
        await env.wait_for(lambda: not agent.flushing, step=4)
        await ClockCycles(env.dut.clk, 2 * TIMEOUT_ACT_CYCLES)
        await env.wait_for(lambda: env.memory.idle(), step=4)

        env.log.info("header taken at %d, first flush report at %s, check served at %s", header_taken,
                     self.report_seen, self.check_served)
        if self.report_seen is None or self.check_served is None or self.report_seen >= self.check_served:
            model.error(f"flush report at {self.report_seen} not pending before the check at "
                        f"{self.check_served}, the case was not reached")
        delta = await self.counters_delta(before)
        expected = {"TIMEOUT": silent_count, "MISSING": silent_count + 1, "FLUSH_RESULT": 1}
        if delta != expected:
            model.error(f"counters moved by {delta}, expected {expected}")
        if tile.final != "missing":
            model.error(f"tile {tile.uid} ends {tile.final}, not missing")
        for silent_job in silent_jobs:
            model.tile_timeout(silent_job.tile)

        agent.hold = None
        await self.set_timeout(0)
        for index in silent:
            await self.fault(index, "register")
            await env.wait_for(lambda: not env.accs[index].flushing, step=8)
        watcher.cancel()
        check_watcher.cancel()
        await self.send_rest(silent_count + 1, self.tiles_x * self.tiles_y)
        await self.settle_lost()


class TimeoutResultSweep(DirectedFaultTest):
    """A result header presented in every cycle from six before to thirty after its tile's wait reaches
    TIMEOUT, one tile at a time on accelerator 0.

    The last beat of each tile is let go in the same phase of 16 cycles, so the sweep of the job slots
    meets every offset alike and the result check walks across the raised timeout at the tag state port.
    Class 0 may hold one tag only, so a tag that does not come back stops the next tile at admission.
    """

    settings = Settings(seed="timeout-sweep", watchdog=150_000, memory_latency=(4, 20), result_latency=(4, 20))
    timeout_cycles = 200
    offsets = tuple(range(-6, 31))
    tiles_x = 8
    tiles_y = 5
    length = 100
    phase = 5
    budget = 30_000

    def configuration(self):
        classes, accs, _ = super().configuration()
        classes[0] = replace(classes[0], tag_limit=1)
        stream = plain_stream(20, frame_width=16 * self.tiles_x, frame_height=12 * self.tiles_y, budget=self.budget,
                              grace=100)
        return classes, accs, streams_of(s20=stream)

    async def watch_port(self):
        """Cycle of each timeout written and of each result check served at the tag state port, by tag."""
        dut = self.env.dut
        state = tracker_state(dut)
        self.timeouts = {}
        self.checks = {}
        while True:
            await RisingEdge(dut.clk)
            if dut.rst_n.value != 1:
                continue
            cycle = self.env.cycle()
            if state.count_timeout.value == 1:
                self.timeouts.setdefault(int(state.b_tag.value), cycle)
            if state.check_pop.value == 1:
                self.checks.setdefault(int(state.check_head_tag_id.value) & 0x3FF, cycle)

    async def send_held(self, number):
        """Sends a tile whose last beat the accelerator takes at the sweep phase, and returns its tile and job."""
        env = self.env
        agent = env.accs[0]
        beats = 1 + payload_beats(self.length)
        count = len(env.model.tiles)
        self.beats_taken = 0
        tile_x, tile_y = number % self.tiles_x, number // self.tiles_x
        await env.send(0, tile_header(20, 0, tile_x, tile_y, length=self.length, model=0,
                                      halo_bottom=0 if tile_y == self.tiles_y - 1 else 2))
        await env.wait_for(lambda: self.beats_taken >= beats - 3, step=1)
        agent.sink.pause = True
        await ClockCycles(env.dut.clk, 4)
        if self.beats_taken >= beats:
            env.model.error(f"tile {number}: its last beat went before the sink stopped")
        left = beats - self.beats_taken
        while (env.cycle() + left) % 16 != self.phase:
            await RisingEdge(env.dut.clk)
        agent.sink.pause = False
        tile = env.model.tiles[count]
        await env.wait_for(lambda: any(job.tile is tile for job in agent.jobs), step=1)
        return tile

    async def scenario(self):
        env = self.env
        model = env.model
        agent = env.accs[0]
        config = model.accs[0]
        agent.hold = lambda job: True
        await self.set_timeout(self.timeout_cycles)
        watcher = cocotb.start_soon(self.watch_port())
        beats = EarlyResultHeader.watch_beats(self, 0)
        names = ["WRITTEN", "STALE_RESULT", "TIMEOUT", "MISSING", "CAS_LOST", "DROP_CLASS_LIMIT"]
        rows = []
        for number, offset in enumerate(self.offsets):
            before = await env.counter_values(names)
            tile = await self.send_held(number)
            job, item, delta = await self.present_after_timeout(0, tile, offset, before)
            reached = job.last_beat + self.timeout_cycles
            lost = delta.pop("CAS_LOST", 0)
            waited = item.presented - job.last_beat
            taken = delta == {"WRITTEN": 1}
            timed_out = delta == {"STALE_RESULT": 1, "TIMEOUT": 1, "MISSING": 1}

            # One outcome, counted once
            if not (taken or timed_out):
                model.error(f"offset {offset}: header presented {waited} cycles after the last beat, counters "
                            f"moved by {delta}, neither one outcome nor the other")
            elif waited < self.timeout_cycles and not taken:
                model.error(f"offset {offset}: header presented after {waited} cycles, under TIMEOUT, timed out")
            if lost > 1 or (lost and timed_out):
                model.error(f"offset {offset}: CAS_LOST moved by {lost} with the tile "
                            f"{'timed out' if timed_out else 'taken'}")
            if timed_out:
                model.tile_timeout(tile)
                model.counters["STALE_RESULT"] += 1
                model.forbid_rows(tile, 0, env.surface)

            # Credits back at the advertised values once the accelerator has returned them
            await env.wait_for(lambda: agent.credits_due == [0, 0] and agent.cells_held == 0, step=1)
            await ClockCycles(env.dut.clk, 4)
            status = await env.regs.read(reg_acc(0, ACC_STATUS))
            if (status & 0x1F, status >> 16 & 0x7FFF) != (config.jobs, config.cells):
                model.error(f"offset {offset}: ACC_STATUS {status:#x} after the result, expected "
                            f"{config.jobs} jobs and {config.cells} cells")

            timeout_at = self.timeouts.get(job.tag)
            check_at = self.checks.get(job.tag)
            rows.append((offset, waited, "taken" if taken else "timed out" if timed_out else "neither", lost,
                         None if timeout_at is None else timeout_at - reached,
                         None if check_at is None else check_at - reached))
        beats.cancel()
        watcher.cancel()
        env.log.info("offset, wait at the header, outcome, CAS_LOST, timeout written and check served "
                     "(cycles after the wait reached TIMEOUT): %s", rows)

        # The sweep must have put a check right behind the timeout of its own tag
        close = [row for row in rows if row[4] is not None and row[5] is not None and 0 <= row[4] - row[5] <= 2]
        if not close:
            model.error("no offset put the result check within two cycles of its tile's timeout write, "
                        "the case was not reached")
        if not any(row[2] == "taken" for row in rows) or not any(row[2] == "timed out" for row in rows):
            model.error("the sweep did not reach both outcomes")

        # The rest of the frame, so that it closes
        agent.hold = None
        for number in range(len(self.offsets), self.tiles_x * self.tiles_y):
            await self.send_tile(0, number % self.tiles_x, number // self.tiles_x, 0, length=self.length)
            # The model frees the tag at the result start, the fabric only after the last B
            await env.wait_for(lambda: all(tile.final is not None for tile in model.tiles), step=4)
            await ClockCycles(env.dut.clk, 300)
            await env.wait_for(lambda: env.memory.idle(), step=4)
            await ClockCycles(env.dut.clk, 40)


# TESTS
@cocotb.test()
async def test_timeouts_under_load(dut):
    """Sixteen timeouts on each of four accelerators are acted on within the bound while the port is busy."""
    await uvm_root().run_test(TimeoutsUnderLoad)


@cocotb.test()
async def test_early_result_header(dut):
    """A result header taken before the tile's last beat starts no wait, so nothing times out or loses a CAS."""
    await uvm_root().run_test(EarlyResultHeader)


@cocotb.test()
async def test_timeout_before_last_beat_report(dut):
    """A timeout taken before the tile's last-beat report wins, and the late report changes and counts nothing."""
    await uvm_root().run_test(TimeoutBeforeLastBeatReport)


@cocotb.test()
async def test_check_ahead_of_flush_report(dut):
    """A check queued before a flush is answered ahead of the flush reports, so nothing counts STALE_RESULT."""
    await uvm_root().run_test(CheckAheadOfFlushReport)


@cocotb.test()
async def test_timeout_result_sweep(dut):
    """Result headers in every cycle around the timeout: one outcome, one write or none, credits and tags back."""
    await uvm_root().run_test(TimeoutResultSweep)
