"""APB register access for the testbench."""

import logging

from cocotb.triggers import Lock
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
