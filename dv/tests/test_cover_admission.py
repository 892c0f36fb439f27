"""Admission outcomes on every ingress port, for the per-port cover points."""

import cocotb
from pyuvm import uvm_root

from model.spec import NUM_PORTS
from test_top import ClassLimitAndNoRoom, FrameWindowAndWrap, HeaderChecksAndMalformed


class PortShift:
    """Runs a top-level scenario with every tile moved SHIFT ingress ports up."""

    shift = 0

    async def scenario(self):
        send = self.env.send

        async def shifted_send(port, *args, **kwargs):
            await send((port + self.shift) % NUM_PORTS, *args, **kwargs)

        self.env.send = shifted_send
        await super().scenario()


def shifted(base, shift):
    return type(f"{base.__name__}Shift{shift}", (PortShift, base), {"shift": shift})


async def run_shifted(base, shift):
    await uvm_root().run_test(shifted(base, shift))


@cocotb.test()
async def test_cover_header_drops_shift1(dut):
    """Header drops and malformed tiles, each on the port one above the one of test_header_checks_and_malformed."""
    await run_shifted(HeaderChecksAndMalformed, 1)


@cocotb.test()
async def test_cover_header_drops_shift2(dut):
    """The same two ports up."""
    await run_shifted(HeaderChecksAndMalformed, 2)


@cocotb.test()
async def test_cover_header_drops_shift3(dut):
    """The same three ports up."""
    await run_shifted(HeaderChecksAndMalformed, 3)


@cocotb.test()
async def test_cover_class_drops_shift1(dut):
    """Cell limit, shared room and tag limit drops on the port one above the one of test_class_limits_and_room."""
    await run_shifted(ClassLimitAndNoRoom, 1)


@cocotb.test()
async def test_cover_class_drops_shift2(dut):
    """The same two ports up."""
    await run_shifted(ClassLimitAndNoRoom, 2)


@cocotb.test()
async def test_cover_class_drops_shift3(dut):
    """The same three ports up."""
    await run_shifted(ClassLimitAndNoRoom, 3)


@cocotb.test()
async def test_cover_window_drops_shift1(dut):
    """Old, ahead and closed frames on the port one above the one of test_s1_window_restart."""
    await run_shifted(FrameWindowAndWrap, 1)


@cocotb.test()
async def test_cover_window_drops_shift2(dut):
    """The same two ports up."""
    await run_shifted(FrameWindowAndWrap, 2)


@cocotb.test()
async def test_cover_window_drops_shift3(dut):
    """The same three ports up."""
    await run_shifted(FrameWindowAndWrap, 3)
