"""APB register access for the testbench."""

import logging

from cocotb.triggers import FallingEdge, Lock, RisingEdge
from cocotbext.apb import ApbBus, ApbMaster
from pyuvm import uvm_component

from model.spec import NUM_COUNTERS, reg_counter


class RegisterAgent(uvm_component):
    """Serializes every register access of the testbench on one APB master."""

    def start(self, dut):
        logging.getLogger("cocotb.apb_host").setLevel(logging.WARNING)
        self.apb = ApbMaster(ApbBus.from_prefix(dut, None), dut.clk)
        self.apb.log.setLevel(logging.WARNING)
        self.lock = Lock()

    async def read(self, address, error=False):
        async with self.lock:
            data = await self.apb.read(address, error_expected=error)
        return int.from_bytes(data, "little")

    async def write(self, address, value, strobe=-1, error=False, when=None):
        """A write, left out when a when() condition no longer holds once the bus is taken."""
        async with self.lock:
            if when is None or when():
                await self.apb.write(address, value & 0xFFFF_FFFF, strb=strobe, error_expected=error)

    async def write_all(self, writes):
        for address, value in writes:
            await self.write(address, value)

    async def counters(self):
        return [await self.read(reg_counter(index)) for index in range(NUM_COUNTERS)]


async def hand_access(env, address, write=False, value=0):
    """One APB access driven on the pins, its setup phase in the next cycle, with the bus lock already held
    and the bus idle. pready, the data and PSLVERR are sampled in the middle of the cycle, as the environment's
    APB master does, and every pin is released after the access. Returns the cycle of the completing edge
    (None without pready), the read data and PSLVERR."""
    dut = env.dut
    dut.paddr.value = address
    dut.pwrite.value = int(write)
    dut.pwdata.value = value
    dut.pstrb.value = 0xF if write else 0
    dut.pprot.value = 0
    dut.psel.value = 1
    dut.penable.value = 0
    await RisingEdge(dut.clk)
    dut.penable.value = 1
    completed = None
    for _ in range(8):
        await FallingEdge(dut.clk)
        if dut.pready.value == 1:
            completed = env.cycle() + 1
            break
        await RisingEdge(dut.clk)
    else:
        env.model.error(f"APB {'write' if write else 'read'} of {address:#x}: no pready")
    data, error = int(dut.prdata.value), int(dut.pslverr.value)
    await RisingEdge(dut.clk)
    dut.psel.value = 0
    dut.penable.value = 0
    dut.pwrite.value = 0
    dut.pwdata.value = 0
    dut.pstrb.value = 0
    return completed, data, error
