"""Driver software for the completion rings: answers the interrupt, checks the records and frees their slots."""

import cocotb
from cocotb.triggers import ClockCycles, RisingEdge
from pyuvm import uvm_component

from model.spec import (
    NUM_STREAMS, RECORD_BYTES, REG_IRQ_ENABLE, REG_IRQ_STATUS, RING_READ, RING_WRITE, reg_stream, signed16,
)
from model.ytd_model import CLOSED


# A context returns within 160 cycles after RING_READ passes its record and the older ones return
CONTEXT_RETURN_CYCLES = 160


class RingSoftware(uvm_component):

    def start(self, dut, env):
        self.dut = dut
        self.env = env
        self.consume = [True] * NUM_STREAMS       # move RING_READ as soon as a record is seen
        self.ring_write = [0] * NUM_STREAMS
        self.checked = [0] * NUM_STREAMS
        self.freeing = 0
        self.busy = False
        self.epoch = 0                            # advances at every fabric reset
        self.task = cocotb.start_soon(self.run())

    def forget(self):
        self.epoch += 1
        self.ring_write = [0] * NUM_STREAMS
        self.checked = [0] * NUM_STREAMS

    async def run(self):
        regs = self.env.regs

        # irq holds its random start value until the first clock edge, which can be the only one in reset
        await ClockCycles(self.dut.clk, 2)
        while True:
            if self.dut.irq.value != 1:
                await RisingEdge(self.dut.irq)
            self.busy = True
            epoch = self.epoch
            status = await regs.read(REG_IRQ_STATUS)
            enable = await regs.read(REG_IRQ_ENABLE)
            if not status & enable:
                self.env.model.error(f"irq high with IRQ_STATUS {status:#x} and IRQ_ENABLE {enable:#x}")
                await ClockCycles(self.dut.clk, 16)
                self.busy = False
                continue
            await regs.write(REG_IRQ_STATUS, status, when=lambda: epoch == self.epoch)
            for stream in range(NUM_STREAMS):
                if status >> stream & 1 and epoch == self.epoch:
                    await self.service(stream)
            self.busy = False

    async def service(self, stream):
        """Checks every new record of a stream in memory and, unless held, frees its slots."""
        model = self.env.model
        frames = model.frames[stream]
        epoch = self.epoch
        write = await self.env.regs.read(reg_stream(stream, RING_WRITE)) & 0xFFFF
        if epoch != self.epoch:
            return
        if (frames.ring_write - write) & 0xFFFF > 1:
            model.error(f"stream {stream}: RING_WRITE {write}, {frames.ring_write} records seen")
        config = model.streams[stream]
        size = 1 << config.ring_log2
        while self.checked[stream] != write:
            index = self.checked[stream]
            stored = self.env.memory.read(config.ring_base + (index % size) * RECORD_BYTES, 160)
            burst = model.record_data.get((stream, index))
            if burst is None:
                model.error(f"stream {stream}: RING_WRITE passed record {index} before its write response")
            elif (stream, index) not in model.failed_records and stored != burst:
                model.error(f"stream {stream}: record {index} in memory differs from its burst")
            self.checked[stream] = (index + 1) & 0xFFFF
        self.ring_write[stream] = write
        if self.consume[stream]:
            await self.free(stream, write)

    async def free(self, stream, ring_read):
        """Moves RING_READ and waits out the time the fabric may take to return the contexts."""
        self.freeing += 1
        epoch = self.epoch
        model = self.env.model
        surface = self.env.surface
        frames = model.frames[stream]
        passed = sum(1 for frame in frames.held if frames.frames[frame].status == CLOSED
                     and signed16(ring_read - frames.frames[frame].record_index) > 0)
        # A fabric reset while the write waits for the bus makes it stale, so it is left out
        await self.env.regs.write(reg_stream(stream, RING_READ), ring_read, when=lambda: epoch == self.epoch)
        # Contexts return one after the other, each within its own allowance
        await ClockCycles(self.dut.clk, 2 + CONTEXT_RETURN_CYCLES * max(passed, 1))
        for frame in model.release(stream, ring_read):
            surface.release(stream, frame % 4)
        self.freeing -= 1

    def idle(self):
        """Nothing to answer and every record that is to be freed is freed."""
        frames = self.env.model.frames
        unread = [stream for stream in range(NUM_STREAMS)
                  if self.consume[stream] and frames[stream].ring_read != frames[stream].ring_write]
        return self.dut.irq.value == 0 and not self.busy and not self.freeing and not unread
