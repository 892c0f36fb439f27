"""A register flush that meets a half-received result, for the flush cover points."""

import cocotb
from cocotb.triggers import ClockCycles
from pyuvm import uvm_root

from env.accelerator import FLUSH_START_CYCLES
from model.spec import ACC_CTRL, reg_acc
from test_faults import ReviewR6FlushMidResult


class RegisterFlushMidResult(ReviewR6FlushMidResult):
    """The register cause of the R6 case: ACC_CTRL.FLUSH written while accelerator 0 stalls in a result."""

    settings = ReviewR6FlushMidResult.settings

    async def scenario(self):
        env = self.env
        model = env.model
        self.watch_bursts()
        for agent in env.accs:
            agent.hold = lambda job: True

        agent = env.accs[0]
        tile = await self.send_tile(0, 0, 0, 0)
        await env.wait_for(lambda: any(job.tile is tile for job in agent.jobs), step=4)
        job, item = await self.result_of(0, tile, rows_before_stall=3, stall=400)
        verdict_tile, _ = model.result(0, job.tag, job.generation)
        env.surface.expect_tile(verdict_tile)
        agent.sending = job
        agent.finish_before_reset = True
        agent.driver.send(item)
        await env.wait_for(lambda: agent.driver.stall_left > 0, step=1)
        await ClockCycles(env.dut.clk, 60)
        rows_written = len({row for burst in self.issued for uid, row in burst.tiles if uid == tile.uid})
        if not rows_written:
            model.error("acc 0: no row written before the flush")

        # The flush starts when the write completes, and the rest of the result is discarded
        await env.regs.write(reg_acc(0, ACC_CTRL), 0b11)
        cause_cycle = env.cycle()
        env.log.info("acc 0: register flush at cycle %d with %d rows written", cause_cycle, rows_written)
        agent.start_flush(cause_cycle)
        await ClockCycles(env.dut.clk, FLUSH_START_CYCLES + 4)
        agent.driver.stall_left = 0
        await item.done.wait()
        agent.sending = None
        await env.wait_for(lambda: not agent.flushing, step=4)
        self.check_no_burst_after(tile, cause_cycle + FLUSH_START_CYCLES + 1, "the register flush")
        if tile.final != "missing":
            model.error(f"acc 0: tile {tile.uid} ends {tile.final}")

        # The port works again after the flush
        for each in env.accs:
            each.hold = None
        await self.send_tile(0, 1, 0, 0)
        await env.wait_for(lambda: all(each.idle() for each in env.accs), step=16)
        await self.wait_record(0)
        written = {(each.header.tile_x, each.header.tile_y) for each in model.tiles if each.final == "written"}
        if written != {(1, 0)}:
            model.error(f"tiles written {sorted(written)}, expected only (1,0)")


@cocotb.test()
async def test_cover_register_flush_mid_result(dut):
    """ACC_CTRL.FLUSH meets a half-received result: no burst after the flush start, the tile ends missing."""
    await uvm_root().run_test(RegisterFlushMidResult)
