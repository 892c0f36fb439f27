"""AXI memory model with random latency and backpressure, and the monitor that checks every write."""

from collections import deque

import cocotb
from cocotb.triggers import Event, RisingEdge
from cocotbext.axi import AxiRamWrite, AxiWriteBus
from pyuvm import uvm_component

from .ingress import pause_pattern


class DelayedResponses:
    """Stands in for the memory model's B channel and holds each response back for a random time, in order."""

    def __init__(self, channel, env, rng, latency):
        self.channel = channel
        self.env = env
        self.rng = rng
        self.latency = latency
        self.queue = deque()
        self.event = Event()
        self._transaction_obj = channel._transaction_obj
        self.task = cocotb.start_soon(self.run())

    async def send(self, response):
        self.queue.append((self.env.cycle() + self.rng.randint(*self.latency), response))
        self.event.set()

    def clear(self):
        self.queue.clear()
        self.channel.clear()

    async def run(self):
        while True:
            if not self.queue:
                self.event.clear()
                await self.event.wait()
            entry = self.queue[0]
            due, response = entry
            while self.env.cycle() < due or self.channel.full():
                await RisingEdge(self.env.dut.clk)

            # The response is handed over only if no reset cleared the queue while it waited. A send blocked on
            # a full channel would resume at the reset's clear and offer the old B after the reset.
            if not self.queue or self.queue[0] is not entry:
                continue
            self.queue.popleft()
            self.channel.send_nowait(response)

    def idle(self):
        return not self.queue and self.channel.empty()


class MemoryAgent(uvm_component):
    """AXI RAM behind the write master and a monitor that feeds the surface checker."""

    def start(self, dut, env, rng, settings):
        self.dut = dut
        self.env = env
        bus = AxiWriteBus.from_prefix(dut, "m_axi")
        self.ram = AxiRamWrite(bus, dut.clk, dut.rst_n, reset_active_level=False, size=1 << 40)
        self.ram.log.setLevel("WARNING")
        for channel in (self.ram.aw_channel, self.ram.w_channel, self.ram.b_channel):
            channel.log.setLevel("WARNING")
        self.responses = DelayedResponses(self.ram.b_channel, env, rng, settings.memory_latency)
        self.ram.b_channel = self.responses
        if settings.memory_pause:
            self.ram.aw_channel.set_pause_generator(pause_pattern(rng, settings.memory_pause))
            self.ram.w_channel.set_pause_generator(pause_pattern(rng, settings.memory_pause))
        self.fail = []                     # address ranges whose writes the memory answers with SLVERR
        self.ram._write = self.write_or_fail
        self.task = cocotb.start_soon(self.monitor())

    async def write_or_fail(self, address, data):
        for low, high in self.fail:
            if low <= address < high:
                raise ValueError(f"write error on {address:#x} asked by the test")
        self.ram.write(address, data)

    async def monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(dut.clk)
            checker = self.env.surface
            cycle = self.env.cycle()
            if dut.m_axi_awvalid.value == 1 and dut.m_axi_awready.value == 1:
                checker.aw(int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value), int(dut.m_axi_awsize.value),
                           int(dut.m_axi_awburst.value), int(dut.m_axi_awcache.value),
                           int(dut.m_axi_awlock.value), int(dut.m_axi_awprot.value),
                           int(dut.m_axi_awqos.value), int(dut.m_axi_awid.value), cycle)
            if dut.m_axi_wvalid.value == 1 and dut.m_axi_wready.value == 1:
                checker.w(int(dut.m_axi_wdata.value).to_bytes(32, "little"), int(dut.m_axi_wstrb.value),
                          int(dut.m_axi_wlast.value), cycle)
            if dut.m_axi_bvalid.value == 1 and dut.m_axi_bready.value == 1:
                checker.b(int(dut.m_axi_bresp.value), cycle)

    def forget(self):
        self.responses.clear()

    def read(self, address, length):
        return bytes(self.ram.read(address, length))

    def idle(self):
        return self.responses.idle() and not self.env.surface.outstanding
