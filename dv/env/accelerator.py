"""Behavioral accelerator: takes tiles under its credits, returns credits and a result for each tile."""

import random
from collections import deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiStreamBus, AxiStreamSink
from pyuvm import uvm_component

from model.spec import Header, payload_beats, tile_cells, unpack_acc_header
from model.ytd_model import result_image, result_packet

from .ingress import pause_pattern

# Cycles after a cause in which a flush may start, so events there can fall on either side
FLUSH_START_CYCLES = 4

# Cycles within which the fabric acts on a timeout, without and with commit cycles
TIMEOUT_ACT_CYCLES = 160
TIMEOUT_ACT_REAL_CYCLES = 1348

# A result cut by the accelerator's reset stays off the port until the reset aborts it
CUT_HOLD_CYCLES = 1 << 20


@dataclass
class Job:
    tag: int
    generation: int
    header: Header
    payload: bytes
    core_width: int
    core_height: int
    cells: int
    ready_cycle: int
    tile: object = None
    last_beat: int = 0
    plan: object = None            # None, "silent", ("late", cycles), ("stall" or "gap", rows, cycles)
    credited: bool = False         # job credit already returned


@dataclass
class Packet:
    beats: list                    # (data, last, user) per beat
    stall_beat: int = None         # beat held back for stall_cycles once every beat before it is taken
    stall_cycles: int = 0
    on_present: object = None      # called with the cycle the header beat is first presented
    on_stall: object = None        # called with the first cycle of the stall
    cut_beat: int = None           # beats taken before the accelerator resets itself
    on_cut: object = None          # called when cut_beat beats are taken
    done: Event = field(default_factory=Event)
    presented: int = None
    position: int = 0


class ResultDriver:
    """Drives one result port beat by beat, with random pauses and a planned stall inside a packet."""

    def __init__(self, dut, index, env, rng, pause):
        self.clock = dut.clk
        self.env = env
        self.valid = getattr(dut, f"res{index}_tvalid")
        self.ready = getattr(dut, f"res{index}_tready")
        self.data = getattr(dut, f"res{index}_tdata")
        self.keep = getattr(dut, f"res{index}_tkeep")
        self.last = getattr(dut, f"res{index}_tlast")
        self.user = getattr(dut, f"res{index}_tuser")
        self.pauses = pause_pattern(rng, pause) if pause else None
        self.packets = deque()
        self.current = None
        self.driving = False
        self.stall_left = 0
        self.stalls = 0                    # planned stalls started
        self.held = False                  # no further beat presented while set
        self.event = Event()
        self.idle_drive()
        self.task = cocotb.start_soon(self.run())

    def idle_drive(self):
        self.valid.value = 0
        self.last.value = 0
        self.user.value = 0
        self.keep.value = 0
        self.data.value = 0
        self.driving = False

    def send(self, packet):
        self.packets.append(packet)
        self.event.set()
        return packet

    def present_now(self, packet):
        """Puts a packet's header beat on the idle port in this cycle, ahead of the driver's own step."""
        data, last, user = packet.beats[0]
        self.data.value = data
        self.last.value = last
        self.user.value = user
        self.keep.value = 0xFFFF
        self.valid.value = 1
        self.driving = True
        self.current = packet
        packet.presented = self.env.cycle() + 1
        self.event.set()
        return packet

    def abort(self):
        """The accelerator was reset: the packet on the port and every queued one are dropped."""
        for packet in ([self.current] if self.current else []) + list(self.packets):
            packet.done.set()
        self.current = None
        self.packets.clear()
        self.stall_left = 0
        self.idle_drive()

    def idle(self):
        return self.current is None and not self.packets

    async def run(self):
        while True:
            if self.current is None and not self.packets and not self.driving:
                self.event.clear()
                await self.event.wait()
            await RisingEdge(self.clock)
            packet = self.current
            if self.driving and self.ready.value == 1 and packet is not None:
                packet.position += 1
                if packet.position == len(packet.beats):
                    packet.done.set()
                    self.current = packet = None
            elif self.driving:
                continue

            if packet is None and self.packets:
                packet = self.current = self.packets.popleft()
            if packet is not None and packet.cut_beat is not None and packet.position == packet.cut_beat:
                packet.cut_beat = None
                self.stall_left = CUT_HOLD_CYCLES
                packet.on_cut()
            paused = next(self.pauses) if self.pauses else False
            if packet is not None and packet.position == packet.stall_beat and packet.stall_cycles:
                self.stall_left = packet.stall_cycles
                self.stalls += 1
                packet.stall_cycles = 0
                if packet.on_stall:
                    packet.on_stall(self.env.cycle() + 1)
            if self.stall_left:
                self.stall_left -= 1
                paused = True
            paused = paused or self.held
            if packet is None or paused:
                self.idle_drive()
                continue
            data, last, user = packet.beats[packet.position]
            self.data.value = data
            self.keep.value = 0xFFFF
            self.last.value = last
            self.user.value = user
            self.valid.value = 1
            self.driving = True
            if packet.position == 0 and packet.presented is None:
                packet.presented = self.env.cycle() + 1
                if packet.on_present:
                    packet.on_present(packet.presented)


def answered_in_time(job):
    """The job's result header is planned to come before the timeout."""
    return job.plan is None or job.plan != "silent" and job.plan[0] in ("stall", "gap")


def packet_beats(packet, error=False):
    count = len(packet) // 16
    return [(int.from_bytes(packet[16 * beat:16 * beat + 16], "little"), int(beat == count - 1),
             int(error and beat == count - 1)) for beat in range(count)]


class AcceleratorAgent(uvm_component):
    """One accelerator port with its reset handshake, credit returns, out-of-order results and faults."""

    def start(self, dut, index, env, rng, settings):
        self.dut = dut
        self.index = index
        self.env = env
        self.rng = rng
        self.settings = settings
        self.config = env.model.accs[index]
        bus = AxiStreamBus.from_prefix(dut, f"acc{index}")
        self.sink = AxiStreamSink(bus, dut.clk, dut.rst_n, reset_active_level=False)
        self.sink.log.setLevel("WARNING")
        if settings.acc_pause:
            self.sink.set_pause_generator(pause_pattern(rng, settings.acc_pause))
        self.driver = ResultDriver(dut, index, env, rng, settings.result_pause)
        self.source = self.driver              # the result port under the name the corner tests use

        self.credit_valid = getattr(dut, f"acc{index}_credit_valid")
        self.credit_jobs = getattr(dut, f"acc{index}_credit_jobs")
        self.credit_cells = getattr(dut, f"acc{index}_credit_cells")
        self.reset = getattr(dut, f"acc{index}_reset")
        self.reset_request = getattr(dut, f"acc{index}_reset_req")
        self.error_input = getattr(dut, f"acc{index}_error")

        self.jobs = []
        self.jobs_held = 0
        self.cells_held = 0
        self.credits_due = [0, 0]
        self.credit_event = Event()
        self.job_event = Event()
        self.epoch = 0                         # advances when the fabric or the accelerator is reset
        self.forgotten_at = -1                 # simulator time of the last reset
        self.hold = None                       # function of a job: True keeps its result back
        self.error_when = None                 # function of a job: True sets tuser on its result
        self.short_when = None                 # function of a job: True ends its result a row early
        self.plan = None                       # function of a job: a timeout plan for it, or None
        self.timeout = 0                       # TIMEOUT as programmed, for the timeout plans
        self.frozen = False                    # no new result and no credit return
        self.finish_before_reset = False       # a result on the port goes out to tlast before the reset
        self.early_job_credit = False          # job credit back when the result is due, even if it is held
        self.cut_rate = settings.reset_cut     # chance that the accelerator resets itself inside a result
        self.cut_rng = random.Random(f"{settings.seed}:cut{index}")
        self.cuts = []                         # (tile, result rows taken) of every result cut by a reset
        self.reset_delay = (1, 4)              # cycles from acc_reset_req to acc_reset
        self.reset_cycles = (2, 6)             # cycles acc_reset is held high in answer to acc_reset_req
        self.in_reset = False
        self.sending = None                    # job whose result is on the port
        self.discarded = []                    # tiles whose results went out during a flush

        # Flush state as the specification defines it, kept only by the fault tests
        self.accounting = getattr(env, "fault_accounting", False)
        self.flushing = True
        self.flush_cause = None                # cycle of the cause, None for the fabric's reset
        self.reset_seen = False
        self.flush_end = None
        self.packet_open = False
        self.packet_cut = False
        self.wait_count = 0                    # cycles since reset in which no result beat was held back
        self.wait_history = {}                 # cycle to wait_count

        coroutines = [self.consume(), self.answer(), self.return_credits(), self.reset_handshake()]
        if self.accounting:
            coroutines.append(self.watch())
        self.tasks = [cocotb.start_soon(coroutine) for coroutine in coroutines]

    # TILES
    async def consume(self):
        while True:
            frame = await self.sink.recv(compact=False)
            model = self.env.model
            cycle = self.env.cycle(frame.sim_time_start)
            data = bytes(frame.tdata)
            tile = model.dispatch(self.index, data, frame.tkeep, cycle)
            if frame.sim_time_end <= self.forgotten_at:
                # The last beat came no later than a reset that this agent has already applied, so the
                # accelerator lost the tile with the reset
                model.tile_missing(tile)
                continue
            fields = unpack_acc_header(int.from_bytes(data[:16], "little"))
            header = Header(**{key: fields[key] for key in Header.__dataclass_fields__ if key in fields})
            cells = tile_cells(header.length)
            limit_jobs, limit_cells = model.credit_limits(self.index)
            if self.jobs_held + 1 > limit_jobs or self.cells_held + cells > limit_cells:
                model.error(f"acc {self.index}: tile beyond credits, holding {self.jobs_held} jobs and "
                            f"{self.cells_held} cells of {limit_jobs} and {limit_cells}")
            self.jobs_held += 1
            self.cells_held += cells
            latency = self.rng.randint(*self.settings.result_latency)
            payload = data[16:16 + header.length]
            last_beat = self.env.cycle(frame.sim_time_end)
            job = Job(fields["tag"], fields["generation"], header, payload, fields["core_width"],
                      fields["core_height"], cells, cycle + latency, tile, last_beat)
            if self.plan and tile is not None:
                job.plan = self.plan(job)
                self.apply_plan(job)
            self.jobs.append(job)
            self.job_event.set()
            cocotb.start_soon(self.release_cells(cells, self.epoch))

    async def release_cells(self, cells, epoch):
        await ClockCycles(self.dut.clk, self.rng.randint(*self.settings.credit_delay))
        if epoch == self.epoch:
            self.cells_held -= cells
            self.give_credit(0, cells)

    def give_credit(self, jobs, cells):
        self.credits_due[0] += jobs
        self.credits_due[1] += cells
        self.credit_event.set()

    async def return_credits(self):
        while True:
            if self.credits_due == [0, 0] or self.frozen:
                self.credit_event.clear()
                await self.credit_event.wait()
                continue
            await RisingEdge(self.dut.clk)
            if self.frozen or self.in_reset or self.credits_due == [0, 0]:
                continue
            jobs = min(self.credits_due[0], 16)
            cells = min(self.credits_due[1], (1 << 15) - 1)
            self.credits_due[0] -= jobs
            self.credits_due[1] -= cells
            self.credit_valid.value = 1
            self.credit_jobs.value = jobs
            self.credit_cells.value = cells
            await RisingEdge(self.dut.clk)
            self.credit_valid.value = 0
            self.credit_jobs.value = 0
            self.credit_cells.value = 0

    # TIMEOUT PLANS
    def apply_plan(self, job):
        """Schedules a job's planned fault and the timeout the model predicts for it."""
        plan = job.plan
        if plan == "silent":
            job.ready_cycle = None
            cocotb.start_soon(self.expire(job, job.last_beat))
        elif plan is not None and plan[0] == "late":
            job.ready_cycle = None
            cocotb.start_soon(self.expire(job, job.last_beat, answer_after=plan[1]))

    def counted_since(self, cycle):
        """Cycles since the given one in which the fabric did not hold a presented result beat back."""
        base = self.wait_history.get(cycle)
        return 0 if base is None else self.wait_count - base

    async def expire(self, job, start, epoch=None, answer_after=None):
        """Marks the tile timed out once its wait from start is past TIMEOUT and the time to act on it.

        Cycles in which a result beat waits on res_tready are left out, so that the prediction holds
        whether or not the fabric's own count of an unpresented result's wait leaves them out too.
        """
        epoch = self.epoch if epoch is None else epoch
        due = self.timeout + TIMEOUT_ACT_CYCLES + 1
        while self.counted_since(start) < due and epoch == self.epoch:
            await ClockCycles(self.dut.clk, max(1, min(64, due - self.counted_since(start))))
        if epoch != self.epoch or job.tile is None:
            return
        self.env.model.tile_timeout(job.tile)
        if answer_after is not None:
            job.ready_cycle = self.env.cycle() + answer_after

    # RESULTS
    def ready_jobs(self):
        now = self.env.cycle()
        return [job for job in self.jobs
                if job.ready_cycle is not None and job.ready_cycle <= now and not (self.hold and self.hold(job))]

    def credit_due_jobs(self):
        now = self.env.cycle()
        for job in self.jobs:
            if not job.credited and job.ready_cycle is not None and job.ready_cycle <= now:
                job.credited = True
                self.jobs_held -= 1
                self.give_credit(1, 0)

    async def answer(self):
        while True:
            model = self.env.model
            if self.early_job_credit and not self.in_reset:
                self.credit_due_jobs()
            ready = [] if self.frozen or self.in_reset else self.ready_jobs()
            if not ready:
                if not self.jobs:
                    self.job_event.clear()
                    await self.job_event.wait()
                else:
                    await ClockCycles(self.dut.clk, 8)
                continue
            job = self.rng.choice(ready)
            if self.timeout and answered_in_time(job) and self.env.cycle() - job.last_beat > self.timeout - 40:
                # Held behind a stalled result too long to be sure of either outcome, so it is sent late
                job.plan = ("late", 0)
                self.apply_plan(job)
                continue
            self.jobs.remove(job)
            error = bool(self.error_when and self.error_when(job))
            short = bool(self.short_when and self.short_when(job))
            bytes_per_pixel = model.streams[job.header.stream].bytes_per_pixel
            image = result_image(job.header, job.payload, job.core_width, job.core_height, bytes_per_pixel)
            packet = result_packet(image, job.tag, job.generation, self.rng.getrandbits(112))
            if short:
                packet = packet[:-payload_beats(image.shape[1]) * 16]
            item = Packet(packet_beats(packet, error))
            epoch = self.epoch

            if self.accounting and self.flushing:
                # The fabric discards it and the tile ends missing with the flush
                self.discarded.append(job.tile)
            else:
                tile, verdict = model.result(self.index, job.tag, job.generation, error, short)
                if verdict in ("ok", "error", "length"):
                    self.env.surface.expect_tile(tile)
                item.on_present = lambda cycle, job=job: self.check_wait(job, cycle)
                if self.accounting and verdict in ("ok", "error", "length") and len(item.beats) > 2 \
                        and self.cut_rng.random() < self.cut_rate:
                    item.cut_beat = self.cut_rng.randint(2, len(item.beats) - 1)
                    item.on_cut = lambda job=job, epoch=epoch: cocotb.start_soon(self.cut_by_reset(job, epoch))
                plan = job.plan
                if plan is not None and plan != "silent" and plan[0] in ("stall", "gap") and verdict == "ok":
                    rows, cycles = plan[1], plan[2]
                    item.stall_beat = 1 + rows * payload_beats(image.shape[1])
                    item.stall_cycles = cycles
                    if plan[0] == "stall":
                        item.on_stall = lambda cycle, job=job, rows=rows: self.stalled(job, rows, cycle, epoch)
            self.sending = job
            self.driver.send(item)
            await item.done.wait()
            if self.sending is job:
                self.sending = None
            if epoch == self.epoch and not job.credited:
                self.jobs_held -= 1
                self.give_credit(1, 0)

    def check_wait(self, job, cycle):
        """A result the model expects taken must not come near the timeout."""
        if self.timeout and answered_in_time(job) and cycle - job.last_beat > self.timeout - 16:
            self.env.model.error(f"acc {self.index}: result of tag {job.tag} presented {cycle - job.last_beat} "
                                 f"cycles after its last beat, too close to TIMEOUT {self.timeout} to predict")

    def stalled(self, job, rows, cycle, epoch):
        """The result stops after some rows, so the model forbids the rest and expects the timeout.

        The rest of a timed-out result counts in no discard counter (interface specification,
        Timeouts)."""
        self.env.model.forbid_rows(job.tile, rows, self.env.surface)
        cocotb.start_soon(self.expire(job, cycle, epoch))
        cocotb.start_soon(self.check_stall_expired(job, epoch))

    async def check_stall_expired(self, job, epoch):
        while self.sending is job and self.driver.stall_left:
            await ClockCycles(self.dut.clk, 16)
        await ClockCycles(self.dut.clk, 16)
        if epoch == self.epoch and not job.tile.timed_out:
            self.env.model.error(f"acc {self.index}: result of tag {job.tag} resumed before its wait was surely "
                                 f"past TIMEOUT")

    async def cut_by_reset(self, job, epoch):
        """The accelerator resets itself with a result half taken, so the packet ends without tlast.

        The reset rises one cycle after the last beat taken, so the flush accounting has seen the header."""
        await RisingEdge(self.dut.clk)
        if epoch != self.epoch or self.in_reset or self.flushing or self.sending is not job:
            self.driver.stall_left = 0
            return
        rows = self.rows_taken()
        self.cuts.append((job.tile, rows))
        self.env.log.info("acc %d: reset with %d rows of tag %d taken at %d", self.index, rows, job.tag,
                          self.env.cycle())
        await self.pulse_reset(self.rng.randint(2, 8))

    async def send_result(self, tag, generation, beats, error=False):
        """A result packet the model predicts nothing for but its verdict."""
        _, verdict = self.env.model.result(self.index, tag, generation, error)
        await self.send_raw(tag, generation, beats, error)
        return verdict

    async def send_raw(self, tag, generation, beats, error=False, on_present=None):
        """A result packet the model is not told about."""
        packet = (tag | generation << 10).to_bytes(16, "little") + bytes(16 * beats)
        item = self.driver.send(Packet(packet_beats(packet, error), on_present=on_present))
        await item.done.wait()
        return item

    # FAULTS
    async def quiesce(self):
        """Stops starting results and credit returns, and waits until the port is quiet."""
        self.frozen = True
        while not self.driver.idle() or self.credit_valid.value == 1:
            await RisingEdge(self.dut.clk)
        await ClockCycles(self.dut.clk, 2)

    async def error_cut(self, item, hold=10):
        """Raises the error input under a result in progress, lets the rest of the packet go once the flush
        has started, and lowers the error a number of cycles after the reset was seen."""
        env = self.env
        self.error_input.value = 1
        await env.wait_for(lambda: self.flushing and self.flush_cause is not None, step=1)
        await ClockCycles(self.dut.clk, FLUSH_START_CYCLES + 4)
        self.driver.stall_left = 0
        await item.done.wait()
        await env.wait_for(lambda: self.reset_seen, step=1)
        await ClockCycles(self.dut.clk, hold)
        self.error_input.value = 0

    async def fail(self, kind, hold=(8, 40)):
        """An error or a reset of the accelerator's own, with the port quiet around the cause."""
        clock = self.dut.clk
        await self.quiesce()
        if kind == "error":
            self.error_input.value = 1
            # Results and credit returns go on until the reset, and the fabric ignores them
            await ClockCycles(clock, FLUSH_START_CYCLES + 4)
            self.thaw()
            await self.wait_for(lambda: self.reset_seen, limit=4000)
            await ClockCycles(clock, self.rng.randint(*hold))
            self.error_input.value = 0
        else:
            await self.pulse_reset(self.rng.randint(*hold))
            self.thaw()

    def thaw(self):
        self.frozen = False
        self.credit_event.set()

    async def wait_for(self, condition, limit):
        for _ in range(limit):
            if condition():
                return True
            await RisingEdge(self.dut.clk)
        self.env.model.error(f"acc {self.index}: condition not met within {limit} cycles")
        return False

    def start_flush(self, cycle):
        """A flush cause in this cycle, which may be a write of ACC_CTRL.FLUSH that has just completed."""
        if not self.accounting or self.flushing:
            return
        model = self.env.model
        self.flushing = True
        self.flush_cause = cycle
        self.reset_seen = False
        model.counters["FLUSH"] += 1
        model.flush_events.append((self.index, cycle))
        if self.packet_open and self.sending is not None and self.sending.tile not in self.discarded:
            self.packet_cut = True
            # A result already discarded as stale or late at its header counts there alone
            tile = self.sending.tile
            if tile is not None and tile.result in ("ok", "error", "length"):
                model.result_cut(tile, self.rows_taken(), self.env.surface)
                model.counters["FLUSH_RESULT"] += 1

    def rows_taken(self):
        """Result rows of the job on the port whose first beat the fabric has taken."""
        packet = self.driver.current
        job = self.sending
        if packet is None or job is None:
            return 0
        width = (job.header.halo_left + job.core_width + job.header.halo_right)
        row_beats = payload_beats(width * self.env.model.streams[job.header.stream].bytes_per_pixel)
        return -(-(packet.position - 1) // row_beats)

    def in_start_window(self, cycle):
        return self.flush_cause is not None and cycle <= self.flush_cause + FLUSH_START_CYCLES + 2

    async def watch(self):
        """Follows the flush of this accelerator from its causes and counts what the fabric ignores."""
        clock = self.dut.clk
        error_before = reset_before = 0
        while True:
            await RisingEdge(clock)
            model = self.env.model
            cycle = self.env.cycle()
            if self.dut.rst_n.value != 1:
                self.wait_count = 0
                self.wait_history.clear()
                self.flushing = True
                self.flush_cause = None
                self.reset_seen = False
                self.packet_open = False
                error_before = reset_before = 0
                continue
            held = self.driver.valid.value == 1 and self.driver.ready.value != 1
            self.wait_count += int(not held)
            self.wait_history[cycle] = self.wait_count
            error = int(self.error_input.value)
            reset = int(self.reset.value)
            if (error and not error_before) or (reset and not reset_before and not self.flushing):
                self.start_flush(cycle)
            error_before, reset_before = error, reset
            if self.flushing and reset:
                self.reset_seen = True

            if self.credit_valid.value == 1 and self.flushing:
                if self.in_start_window(cycle):
                    model.error(f"acc {self.index}: credit return at {cycle}, in the start window of the flush "
                                f"caused at {self.flush_cause}")
                model.counters["FLUSH_CREDIT"] += 1

            if self.driver.valid.value == 1 and self.driver.ready.value == 1:
                last = int(self.driver.last.value)
                if not self.packet_open:
                    self.packet_open = True
                    self.packet_cut = False
                    if self.flushing:
                        if self.in_start_window(cycle):
                            model.error(f"acc {self.index}: result header taken at {cycle}, in the start window "
                                        f"of the flush caused at {self.flush_cause}")
                        model.counters["FLUSH_RESULT"] += 1
                        self.packet_cut = True
                elif self.packet_cut and self.in_start_window(cycle) and last:
                    model.error(f"acc {self.index}: tlast of a cut result at {cycle}, in the start window")
                if last:
                    self.packet_open = False

            if self.flushing and self.reset_seen and not reset and not error and model.accs[self.index].enable:
                self.flushing = False
                self.flush_end = cycle

    # RESET HANDSHAKE
    async def reset_handshake(self):
        clock = self.dut.clk
        while True:
            if self.reset_request.value != 1:
                await RisingEdge(self.reset_request)
            while self.dut.rst_n.value != 1:
                await RisingEdge(clock)
            if self.in_reset:
                while self.reset_request.value == 1:
                    await RisingEdge(clock)
                continue
            await ClockCycles(clock, self.rng.randint(*self.reset_delay))
            while self.finish_before_reset and not self.driver.idle():
                await RisingEdge(clock)
            if self.in_reset:
                continue
            await self.pulse_reset(self.rng.randint(*self.reset_cycles))
            await ClockCycles(clock, 2)

    async def pulse_reset(self, cycles=None):
        """Holds acc_reset high for some cycles, or until the caller releases it when cycles is None."""
        clock = self.dut.clk
        self.in_reset = True
        self.reset.value = 1
        self.credit_valid.value = 0
        model = self.env.model
        if self.accounting:
            self.start_flush(self.env.cycle() + 1)
            job = self.sending
            if job is not None and not self.packet_open and job.tile not in self.discarded:
                # The fabric never took its header, so the tile is one the accelerator held
                model.result_cut(job.tile, 0, self.env.surface)
        for job in self.jobs:
            model.tile_missing(job.tile)
        for tile in self.discarded:
            model.tile_missing(tile)
        if self.accounting:
            self.env.invariants.accelerator_reset(self.index)
        self.forget()
        if cycles is None:
            return
        await ClockCycles(clock, cycles)
        self.release_reset()

    def release_reset(self):
        self.reset.value = 0
        self.in_reset = False

    def forget(self):
        """Every job, credit and packet in progress is gone."""
        self.epoch += 1
        self.forgotten_at = get_sim_time()
        self.jobs.clear()
        self.discarded.clear()
        self.jobs_held = 0
        self.cells_held = 0
        self.credits_due = [0, 0]
        self.sending = None
        self.driver.abort()
        self.packet_open = False
        self.credit_valid.value = 0

        # Restart the sink so that a packet cut by the reset is dropped
        self.sink._handle_reset(True)
        self.sink._handle_reset(False)

    def idle(self):
        return not self.jobs and self.jobs_held == 0 and self.credits_due == [0, 0] and self.driver.idle()
