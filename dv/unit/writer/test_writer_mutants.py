import cocotb
from cocotbext.axi import AxiStreamFrame

from test_writer import CheckError, WriterBench, all_tiles, random_streams, start_traffic
from writer_model import Level
from ytd_fields import END_WRITTEN, OUTSTANDING_MAX


class RegionBench(WriterBench):
    """The writer bench with the AW handshakes into one address region logged."""

    def __init__(self, dut, seed, region):
        super().__init__(dut, seed)
        self.region = region
        self.region_bursts = []

    def check_aw(self):
        address = self.read("m_axi_awaddr")
        if self.region[0] <= address < self.region[1]:
            self.region_bursts.append(self.cycle)
        super().check_aw()


def held_while(flag):
    """Pause generator that follows a flag the test sets."""
    while True:
        yield flag["hold"]


def held_off(busy_cycles, free_cycles):
    """Pause generator: long holds with short openings between them."""
    while True:
        for _ in range(busy_cycles):
            yield True
        for _ in range(free_cycles):
            yield False


@cocotb.test()
async def test_w_held_off(dut):
    """W held off for hundreds of cycles at a time while AW and B run, every byte still in place."""
    bench = WriterBench(dut, cocotb.RANDOM_SEED)
    await bench.start()
    await random_streams(bench, 8)
    await bench.release_reset()
    # The memory takes AW far ahead of W, as AXI allows, so bursts pile up behind the held W
    bench.ram.aw_channel.queue_occupancy_limit = OUTSTANDING_MAX
    bench.ram.w_channel.set_pause_generator(held_off(400, 40))
    tiles = []
    for frame in range(2):
        for stream in range(8):
            tiles += all_tiles(bench, stream, frame)
    bench.rng.shuffle(tiles)
    await bench.send_grants()
    cocotb.start_soon(start_traffic(bench, tiles))
    await bench.run_until_idle(400000)
    bench.check_final(tiles)

    # The holds must have built up a backlog of bursts waiting for W
    if bench.outstanding_peak < OUTSTANDING_MAX // 4:
        bench.error(f"peak of {bench.outstanding_peak} bursts outstanding, the W holds built no backlog")
    dut._log.info(f"{len(tiles)} tiles, {bench.bytes_total} bytes, "
                  f"peak {bench.outstanding_peak} bursts outstanding")
    bench.finish()


@cocotb.test()
async def test_flush_with_bursts_queued(dut):
    """A flush while AW is held and the result's bursts wait in the writer: none of them is issued after it."""
    base = 0x6_0000_0000 + 4096 - 36
    level = Level(150, 40, 150, 40, base, 0x40000, 4096)
    bench = RegionBench(dut, cocotb.RANDOM_SEED, (base & ~0xFFF, base + 4 * 0x40000))
    await bench.start()
    await random_streams(bench, 2)
    bench.add_stream(3, 4, [level])
    await bench.release_reset()
    port = 5
    victim = bench.make_tile(3, 0, 0, 0, 0, halo=(0, 0, 0, 0), acc=port)
    others = all_tiles(bench, 0, 0) + all_tiles(bench, 1, 0)
    for tile in others:
        tile.acc = (port + 1 + tile.tag % 7) % 8
    await bench.send_grants()

    # AW held, so the victim's bursts collect in the writer
    aw = {"hold": True}
    bench.ram.aw_channel.set_pause_generator(held_while(aw))
    victim.fault = "abandon"
    bench.expect_bytes(victim)
    await bench.sources[port].send(AxiStreamFrame(victim.packet(), tuser=0))
    await bench.run(400)
    in_progress = bench.sources[port].current_frame is not None
    if not in_progress:
        raise CheckError("the result was taken whole while AW was held, so no burst waited at the flush")
    before = len(bench.region_bursts)

    # Flush start, then AW released
    bench.flushing |= 1 << port
    bench.abandon = 1 << port
    flush_cycle = bench.cycle
    await bench.run(4)
    aw["hold"] = False
    while not bench.sources[port].idle():
        await bench.step()
    await bench.run(20)
    bench.flushing = 0
    await bench.run(4)
    await start_traffic(bench, others)
    await bench.run_until_idle(100000)

    # One AW may already be presented at the flush start, and it must complete
    after = [cycle for cycle in bench.region_bursts if cycle > flush_cycle]
    dut._log.info(f"flush at cycle {flush_cycle}: {before} bursts of the result before it, "
                  f"{len(after)} after it, {victim.bytes_written} of {victim.core_size()} bytes written")
    if len(after) > 1:
        bench.error(f"{len(after)} bursts of the flushed result issued after the flush start")
    if 1 in victim.dones or END_WRITTEN in victim.ends:
        bench.error(f"flushed tag {victim.tag} reported written")
    bench.check_final([victim] + others)
    bench.finish()
