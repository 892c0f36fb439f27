"""Ingress tile drivers on the four ports and the monitor that reports each accepted tile to the model."""

from collections import deque

import cocotb
from cocotb.triggers import RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource
from pyuvm import uvm_component

from model.spec import BEAT_BYTES, NUM_PORTS, payload_beats


def pause_pattern(rng, probability):
    """Random pauses for a stream endpoint: True holds the handshake off for a cycle."""
    while True:
        yield rng.random() < probability


class IngressAgent(uvm_component):
    """One ingress port: an AXI4-Stream source and the payloads it has queued, in order."""

    def start(self, dut, port, rng, pause):
        self.port = port
        self.rng = rng
        self.source = AxiStreamSource(AxiStreamBus.from_prefix(dut, f"in{port}"), dut.clk, dut.rst_n,
                                      reset_active_level=False)
        self.source.log.setLevel("WARNING")
        if pause:
            self.source.set_pause_generator(pause_pattern(rng, pause))
        self.queued = deque()

    def build_packet(self, header, payload=None, beats=None):
        """Header beat and payload. beats gives the payload beat count, or None for the right one."""
        length = header.length
        if beats is None:
            beats = payload_beats(length)
        if payload is None:
            payload = self.rng.randbytes(max(beats, payload_beats(length)) * BEAT_BYTES)
        payload = payload[:beats * BEAT_BYTES].ljust(beats * BEAT_BYTES, b"\0")
        return header.pack().to_bytes(BEAT_BYTES, "little"), payload

    async def send(self, header, payload=None, beats=None):
        head, payload = self.build_packet(header, payload, beats)
        self.queued.append(payload)
        frame = AxiStreamFrame(head + payload)
        frame.tkeep = [self.rng.getrandbits(1) for _ in range(len(frame.tdata))]
        await self.source.send(frame)

    def forget(self):
        self.source.clear()
        self.queued.clear()

    def idle(self):
        return self.source.idle() and not self.queued


class IngressMonitor(uvm_component):
    """Watches all four ports and reports header beats and tile ends to the model."""

    def start(self, dut, env):
        self.dut = dut
        self.env = env
        self.beats = [0] * NUM_PORTS
        self.accepted = [0] * NUM_PORTS
        self.task = cocotb.start_soon(self.run())

    async def run(self):
        dut = self.dut
        valid = [getattr(dut, f"in{port}_tvalid") for port in range(NUM_PORTS)]
        ready = [getattr(dut, f"in{port}_tready") for port in range(NUM_PORTS)]
        data = [getattr(dut, f"in{port}_tdata") for port in range(NUM_PORTS)]
        last = [getattr(dut, f"in{port}_tlast") for port in range(NUM_PORTS)]
        agents = self.env.ingress
        while True:
            await RisingEdge(dut.clk)
            if dut.rst_n.value != 1:
                self.beats = [0] * NUM_PORTS
                continue
            model = self.env.model
            for port in range(NUM_PORTS):
                if not (valid[port].value == 1 and ready[port].value == 1):
                    continue
                cycle = self.env.cycle()
                self.accepted[port] += 1
                if self.beats[port] == 0:
                    payload = agents[port].queued.popleft() if agents[port].queued else b""
                    model.ingress_header(port, int(data[port].value), payload, cycle,
                                         last=last[port].value == 1)
                self.beats[port] += 1
                if last[port].value == 1:
                    model.ingress_end(port, self.beats[port], cycle)
                    self.beats[port] = 0
