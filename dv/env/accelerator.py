"""Behavioral accelerator: takes tiles under its credits, returns credits and a result for each tile."""

from dataclasses import dataclass

import cocotb
from cocotb.triggers import ClockCycles, Event, RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSink, AxiStreamSource
from pyuvm import uvm_component

from model.spec import Header, payload_beats, tile_cells, unpack_acc_header
from model.ytd_model import result_image, result_packet

from .ingress import pause_pattern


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


class AcceleratorAgent(uvm_component):
    """One accelerator port with its reset handshake, credit returns and out-of-order results."""

    def start(self, dut, index, env, rng, settings):
        self.dut = dut
        self.index = index
        self.env = env
        self.rng = rng
        self.settings = settings
        self.config = env.model.accs[index]
        bus = AxiStreamBus.from_prefix(dut, f"acc{index}")
        self.sink = AxiStreamSink(bus, dut.clk, dut.rst_n, reset_active_level=False)
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, f"res{index}"), dut.clk, dut.rst_n,
                                      reset_active_level=False)
        for endpoint in (self.sink, self.source):
            endpoint.log.setLevel("WARNING")
        if settings.acc_pause:
            self.sink.set_pause_generator(pause_pattern(rng, settings.acc_pause))
        if settings.result_pause:
            self.source.set_pause_generator(pause_pattern(rng, settings.result_pause))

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
        self.epoch = 0                         # advances when the fabric is reset
        self.hold = None                       # function of a job: True keeps its result back
        self.error_when = None                 # function of a job: True sets tuser on its result
        self.short_when = None                 # function of a job: True ends its result a row early
        self.tasks = [cocotb.start_soon(coroutine) for coroutine in
                      (self.consume(), self.answer(), self.return_credits(), self.reset_handshake())]

    # TILES
    async def consume(self):
        while True:
            frame = await self.sink.recv(compact=False)
            model = self.env.model
            cycle = self.env.cycle(frame.sim_time_start)
            data = bytes(frame.tdata)
            tile = model.dispatch(self.index, data, frame.tkeep, cycle)
            fields = unpack_acc_header(int.from_bytes(data[:16], "little"))
            header = Header(**{key: fields[key] for key in Header.__dataclass_fields__ if key in fields})
            cells = tile_cells(header.length)
            if self.jobs_held + 1 > self.config.jobs or self.cells_held + cells > self.config.cells:
                model.error(f"acc {self.index}: tile beyond credits, holding {self.jobs_held} jobs and "
                            f"{self.cells_held} cells of {self.config.jobs} and {self.config.cells}")
            self.jobs_held += 1
            self.cells_held += cells
            latency = self.rng.randint(*self.settings.result_latency)
            payload = data[16:16 + header.length]
            self.jobs.append(Job(fields["tag"], fields["generation"], header, payload, fields["core_width"],
                                 fields["core_height"], cells, cycle + latency, tile))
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
            if self.credits_due == [0, 0]:
                self.credit_event.clear()
                await self.credit_event.wait()
            await RisingEdge(self.dut.clk)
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

    # RESULTS
    def ready_jobs(self):
        now = self.env.cycle()
        return [job for job in self.jobs
                if job.ready_cycle <= now and not (self.hold and self.hold(job))]

    async def answer(self):
        while True:
            model = self.env.model
            ready = self.ready_jobs()
            if not ready:
                if not self.jobs:
                    self.job_event.clear()
                    await self.job_event.wait()
                else:
                    await ClockCycles(self.dut.clk, 8)
                continue
            job = self.rng.choice(ready)
            self.jobs.remove(job)
            error = bool(self.error_when and self.error_when(job))
            short = bool(self.short_when and self.short_when(job))
            bytes_per_pixel = model.streams[job.header.stream].bytes_per_pixel
            image = result_image(job.header, job.payload, job.core_width, job.core_height, bytes_per_pixel)
            packet = result_packet(image, job.tag, job.generation, self.rng.getrandbits(112))
            if short:
                packet = packet[:-payload_beats(image.shape[1]) * 16]
            tile, verdict = model.result(self.index, job.tag, job.generation, error, short)
            if verdict in ("ok", "error", "length"):
                self.env.surface.expect_tile(tile)
            frame = AxiStreamFrame(packet)
            frame.tuser = [0] * (len(packet) - 1) + [int(error)]
            epoch = self.epoch
            await self.source.send(frame)
            await self.source.wait()
            if epoch == self.epoch:
                self.jobs_held -= 1
                self.give_credit(1, 0)

    async def send_result(self, tag, generation, beats, error=False):
        """A result packet the model predicts nothing for but its verdict."""
        _, verdict = self.env.model.result(self.index, tag, generation, error)
        packet = (tag | generation << 10).to_bytes(16, "little") + bytes(16 * beats)
        frame = AxiStreamFrame(packet)
        frame.tuser = [0] * (len(packet) - 1) + [int(error)]
        await self.source.send(frame)
        await self.source.wait()
        return verdict

    # RESET HANDSHAKE
    async def reset_handshake(self):
        clock = self.dut.clk
        while True:
            if self.reset_request.value != 1:
                await RisingEdge(self.reset_request)
            while self.dut.rst_n.value != 1:
                await RisingEdge(clock)
            await ClockCycles(clock, self.rng.randint(1, 4))
            self.reset.value = 1
            for job in self.jobs:
                self.env.model.tile_missing(job.tile)
            self.forget()
            await ClockCycles(clock, self.rng.randint(2, 6))
            self.reset.value = 0
            await ClockCycles(clock, 2)

    def forget(self):
        """The fabric was reset: every job, credit and packet in progress is gone."""
        self.epoch += 1
        self.jobs.clear()
        self.jobs_held = 0
        self.cells_held = 0
        self.credits_due = [0, 0]
        self.source.clear()
        self.credit_valid.value = 0

        # Restart the sink so that a packet cut by the reset is dropped
        self.sink._handle_reset(True)
        self.sink._handle_reset(False)

    def idle(self):
        return not self.jobs and self.jobs_held == 0 and self.credits_due == [0, 0] and self.source.idle()
