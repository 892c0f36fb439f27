"""Top-level pyuvm environment and the base test that brings the fabric up and checks it at the end."""

import logging
import random
from dataclasses import dataclass

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, First, RisingEdge
from cocotb.utils import get_sim_time, get_time_from_sim_steps
from pyuvm import uvm_env, uvm_test

from model.fabric import FabricModel
from model.spec import (
    ACC_STATUS, BLOCK_ID, COUNTER_NAMES, NUM_ACCS, NUM_PORTS, NUM_STREAMS, REG_ID, REG_IRQ_ENABLE,
    REG_STATUS, STREAM_STATUS, TIMING_COUNTERS, AccConfig, ClassConfig, StreamConfig, reg_acc, reg_stream,
)
from model.surface import SurfaceChecker

from .accelerator import AcceleratorAgent
from .ingress import IngressAgent, IngressMonitor
from .invariants import InvariantChecker
from .memory import MemoryAgent
from .registers import RegisterAgent
from .software import RingSoftware

CLOCK_NS = 10


@dataclass
class Settings:
    seed: str = "ytd"
    watchdog: int = 100_000              # cycles from reset to the end of the final checks
    ingress_pause: float = 0.0
    acc_pause: float = 0.0
    result_pause: float = 0.0
    memory_pause: float = 0.0
    memory_latency: tuple = (1, 1)
    result_latency: tuple = (4, 40)
    credit_delay: tuple = (1, 6)
    reset_cut: float = 0.0               # chance that an accelerator resets itself inside a result


class YtdEnv(uvm_env):

    # The clock starts low, so the first rising edge is the only one with rst_n low and every flop
    # comes out of a single reset cycle from its random start value
    power_up = False

    def build_phase(self):
        self.regs = RegisterAgent("regs", self)
        self.ingress = [IngressAgent(f"ingress{port}", self) for port in range(NUM_PORTS)]
        self.ingress_monitor = IngressMonitor("ingress_monitor", self)
        self.accs = [AcceleratorAgent(f"acc{index}", self) for index in range(NUM_ACCS)]
        self.memory = MemoryAgent("memory", self)
        self.software = RingSoftware("software", self)
        self.invariants = InvariantChecker("invariants", self)
        self.reset_time = 0

    def cycle(self, steps=None):
        """Cycles since reset, now or at a simulator time in steps."""
        time = get_sim_time("ns") if steps is None else get_time_from_sim_steps(steps, "ns")
        return int(time - self.reset_time) // CLOCK_NS

    # BRING-UP
    async def bring_up(self, settings, classes, accs, streams):
        dut = cocotb.top
        self.dut = dut
        self.settings = settings
        self.rng = random.Random(settings.seed)
        self.log = logging.getLogger("cocotb.ytd")
        self.model = FabricModel([StreamConfig(enable=False) for _ in range(NUM_STREAMS)], classes, accs,
                                 logging.getLogger("cocotb.ytd.model"), self.cycle)
        self.surface = SurfaceChecker(self.model, self.log)
        Clock(dut.clk, CLOCK_NS, unit="ns").start(start_high=not self.power_up)
        logging.getLogger(f"cocotb.{dut._name}").setLevel(logging.WARNING)

        dut.rst_n.value = 0
        for index in range(NUM_ACCS):
            for name in ("credit_valid", "credit_jobs", "credit_cells", "error", "reset"):
                getattr(dut, f"acc{index}_{name}").value = 0
        for name in ("psel", "penable", "pwrite", "paddr", "pwdata", "pstrb", "pprot"):
            getattr(dut, name).value = 0

        self.regs.start(dut)
        for port, agent in enumerate(self.ingress):
            agent.start(dut, port, random.Random(f"{settings.seed}:in{port}"), settings.ingress_pause)
        for index, agent in enumerate(self.accs):
            agent.start(dut, index, self, random.Random(f"{settings.seed}:acc{index}"), settings)
        self.memory.start(dut, self, random.Random(f"{settings.seed}:memory"), settings)
        if not self.power_up:
            await ClockCycles(dut.clk, 2)

        self.ingress_monitor.start(dut, self)
        self.software.start(dut, self)
        self.invariants.start(dut, self)
        await self.reset_fabric(classes, accs, streams, cycles=1 if self.power_up else 10)

    async def reset_fabric(self, classes, accs, streams, first_cycle=None, cycles=10, after_reset=None):
        """Resets the fabric for some cycles, mid-traffic or not, then programs it and waits for the accelerators.

        A first_cycle coroutine is started in the first cycle after the reset, and an after_reset coroutine
        runs once the first register access is done, before anything is programmed."""
        dut = self.dut
        async with self.regs.lock:
            dut.rst_n.value = 0
            for agent in self.ingress + self.accs:
                agent.forget()
            self.memory.forget()
            self.ingress_monitor.beats = [0] * NUM_PORTS
            self.software.forget()
            # A synchronous reset shows at the outputs from its second cycle
            await ClockCycles(dut.clk, min(cycles, 2))
            if cycles >= 2:
                self.check_reset_outputs()
            if cycles > 2:
                await ClockCycles(dut.clk, cycles - 2)
                self.check_reset_outputs()
            errors = self.model.errors
            self.model = FabricModel([StreamConfig(enable=False) for _ in range(NUM_STREAMS)], classes, accs,
                                     logging.getLogger("cocotb.ytd.model"), self.cycle)
            self.model.errors = errors
            self.surface = SurfaceChecker(self.model, self.log)
            dut.rst_n.value = 1
            self.reset_time = get_sim_time("ns")
            if first_cycle is not None:
                await first_cycle()

        # First register access after reset
        block_id = await self.regs.read(REG_ID)
        if block_id != BLOCK_ID:
            self.model.error(f"ID {block_id:#x} in the first access after reset")
        if after_reset is not None:
            await after_reset()

        for index, config in enumerate(classes):
            await self.regs.write_all(config.register_writes(index))
        for index, config in enumerate(accs):
            await self.regs.write_all(config.register_writes(index))
        for index, config in enumerate(streams):
            if config is not None:
                await self.program_stream(index, config)
        await self.regs.write(REG_IRQ_ENABLE, sum(1 << index for index, config in enumerate(streams)
                                                  if config is not None))
        await self.wait_accelerators([index for index, config in enumerate(accs) if config.enable])

    def check_reset_outputs(self):
        dut = self.dut
        low = ["m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "irq", "pready"]
        low += [f"in{port}_tready" for port in range(NUM_PORTS)]
        low += [f"acc{index}_tvalid" for index in range(NUM_ACCS)] + [f"res{index}_tready" for index in range(NUM_ACCS)]
        for name in low:
            if getattr(dut, name).value != 0:
                self.model.error(f"{name} is not low in reset")
        for index in range(NUM_ACCS):
            if getattr(dut, f"acc{index}_reset_req").value != 1:
                self.model.error(f"acc{index}_reset_req is not high in reset")

    async def program_stream(self, index, config, error=False):
        writes = config.register_writes(index)
        await self.regs.write_all(writes[:-1])
        await self.regs.write(*writes[-1], error=error)
        if not error:
            self.model.set_stream(index, config)
            self.surface.add_stream(index, config)

    async def wait_accelerators(self, indexes, limit=2000, loaded=True):
        """Waits for the end of each accelerator's flush and, with loaded set, for its credits loaded.

        Tiles queued for an accelerator can take its credits at the first turn after the flush, before a poll
        sees them loaded, so callers with tiles waiting clear loaded. The invariant checker still judges the
        credits of every read."""
        for _ in range(limit // 16):
            pending = []
            for index in indexes:
                status = await self.regs.read(reg_acc(index, ACC_STATUS))
                credits = (status & 0x1F, status >> 16 & 0x7FFF)
                if status >> 8 & 1 or loaded and credits != self.model.credit_limits(index):
                    pending.append((index, status))
            if not pending:
                return
            await ClockCycles(self.dut.clk, 16)
        self.model.error(f"accelerators still flushing or without credits: {pending}")

    # TRAFFIC
    async def send(self, port, header, payload=None, beats=None):
        await self.ingress[port].send(header, payload, beats)

    async def wait_ingress_idle(self):
        while not all(agent.idle() for agent in self.ingress):
            await ClockCycles(self.dut.clk, 16)

    async def wait_quiet(self, step=64):
        """Waits until every admitted tile has an outcome, every frame has its record and nothing moves."""
        await self.wait_ingress_idle()
        while True:
            tiles, frames = self.model.unresolved()
            busy = [agent.index for agent in self.accs if not agent.idle()]
            if not tiles and not frames and not busy and self.memory.idle() and self.software.idle():
                return
            await ClockCycles(self.dut.clk, step)

    async def wait_for(self, condition, step=8):
        while not condition():
            await ClockCycles(self.dut.clk, step)

    # FINAL CHECKS
    async def final_checks(self):
        model = self.model
        await ClockCycles(self.dut.clk, 32)
        status = await self.regs.read(REG_STATUS)
        if not status & 1:
            model.error(f"STATUS.AXI_IDLE clear at the end, STATUS {status:#x}")
        for index, config in enumerate(model.accs):
            if not config.enable:
                continue
            status = await self.regs.read(reg_acc(index, ACC_STATUS))
            if (status & 0x1F, status >> 16 & 0x7FFF, status >> 8 & 1) != (*model.credit_limits(index), 0):
                model.error(f"acc {index}: ACC_STATUS {status:#x} at the end, expected every credit back")
        for index, config in enumerate(model.streams):
            if config.enable:
                status = await self.regs.read(reg_stream(index, STREAM_STATUS))
                held = sum(1 << (frame % 4) for frame in model.frames[index].held)
                if status >> 16 & 0xF != held or status >> 20 & 0x7FF != config.expected_tiles():
                    frames = model.frames[index]
                    model.error(f"stream {index}: STREAM_STATUS {status:#x}, expected contexts {held:#x} held "
                                f"and {config.expected_tiles()} tiles expected (frames {[hex(f) for f in frames.held]}, "
                                f"records {frames.ring_write}, RING_READ {frames.ring_read})")
        model.check_order()
        self.invariants.final_check()
        values = await self.regs.counters()
        expected = model.counters.vector()
        wrong = [f"{name} {value} (expected {want})" for name, value, want in zip(COUNTER_NAMES, values, expected)
                 if name not in TIMING_COUNTERS and value != want]
        if wrong:
            model.error("counters: " + ", ".join(wrong))
        problems = self.surface.unwritten()
        if problems:
            model.error(f"{len(problems)} bytes of written tiles not written exactly once, first "
                        f"{[(hex(address), uid, writes) for address, uid, writes in problems[:4]]}")
        self.log.info("counters: %s", {name: value for name, value in zip(COUNTER_NAMES, values) if value})
        self.log.info("%d bursts, at most %d outstanding, shapes %s", self.surface.bursts,
                      self.surface.max_outstanding, dict(self.surface.cover))


class TopTest(uvm_test):
    """Brings the fabric up, runs the scenario and the final checks under a cycle watchdog."""

    settings = Settings()

    def build_phase(self):
        self.env = YtdEnv("env", self)

    def configuration(self):
        """Classes, accelerators and streams (None for an unused stream) of the test."""
        streams = [None] * NUM_STREAMS
        return [ClassConfig() for _ in range(4)], [AccConfig() for _ in range(NUM_ACCS)], streams

    async def scenario(self):
        raise NotImplementedError

    async def body(self):
        await self.env.bring_up(self.settings, *self.configuration())
        await self.scenario()
        await self.env.wait_quiet()
        await self.env.final_checks()

    async def run_phase(self):
        self.raise_objection()
        self.failure = None
        task = cocotb.start_soon(self.body())
        await RisingEdge(cocotb.top.clk)
        expired = ClockCycles(cocotb.top.clk, self.settings.watchdog)
        await First(task.complete, expired)
        if not task.done():
            task.cancel()
            tiles, frames = self.env.model.unresolved()
            waiting = [(tile.uid, tile.header.stream, hex(tile.header.frame), tile.header.tile_x, tile.header.tile_y,
                        "dispatched" if tile.acc is not None else "queued") for tile in tiles[:8]]
            self.env.log.error("at the watchdog: %d tiles without outcome %s, frames without record %s",
                               len(tiles), waiting, [(stream, hex(frame)) for stream, frame in frames])
            self.failure = AssertionError(f"watchdog: the test did not end within {self.settings.watchdog} cycles")
            reading = cocotb.start_soon(self.env.regs.counters())
            await First(reading.complete, ClockCycles(cocotb.top.clk, 2000))
            if reading.done() and reading.exception() is None:
                self.env.log.error("counters at the watchdog: %s",
                                   {name: value for name, value in zip(COUNTER_NAMES, reading.result()) if value})
        elif task.exception() is not None:
            self.failure = task.exception()
        self.drop_objection()

    def check_phase(self):
        errors = self.env.model.errors
        if self.failure is not None:
            if errors:
                self.env.log.error("%d checks failed before the end, first: %s", len(errors), errors[0])
            raise self.failure
        assert not errors, f"{len(errors)} checks failed, first: {errors[:5]}"
