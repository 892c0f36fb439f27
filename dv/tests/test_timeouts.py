"""Top-level tests of tile timeouts: the time to act under a busy tag state port, and early result headers."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from pyuvm import uvm_root

from env.accelerator import TIMEOUT_ACT_CYCLES, Packet, packet_beats
from env.environment import Settings
from model.spec import NUM_ACCS, REG_TIMEOUT, payload_beats, unpack_acc_header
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
        silent = list(range(self.silent_accs))
        for index in silent:
            env.accs[index].plan = lambda job: "silent"
        env.accs[self.flushed].hold = lambda job: True

        # The silent tiles are short, so that they leave their accelerators within a few cycles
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


# TESTS
@cocotb.test()
async def test_timeouts_under_load(dut):
    """Sixteen timeouts on each of four accelerators are acted on within the bound while the port is busy."""
    await uvm_root().run_test(TimeoutsUnderLoad)


@cocotb.test()
async def test_early_result_header(dut):
    """A result header taken before the tile's last beat starts no wait, so nothing times out or loses a CAS."""
    await uvm_root().run_test(EarlyResultHeader)
