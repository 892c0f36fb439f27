"""Directed corner cases and review cases of the fabric at the top level."""

import dataclasses
import random

import cocotb
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge
from pyuvm import uvm_root

from env.accelerator import FLUSH_START_CYCLES, Packet, packet_beats
from env.environment import Settings, TopTest
from env.registers import hand_access
from env.software import CONTEXT_RETURN_CYCLES
from model.spec import (
    ACC_AFFINITY, ACC_CTRL, ACC_STATUS, COUNTER_INDEX, INGRESS_MASK, LEVEL_BASE, LEVEL_GRID, NUM_ACCS,
    NUM_CELLS, NUM_STREAMS, NUM_TAGS, REG_CTRL, REG_NOW, REG_STATUS, RING_READ, STREAM_CTRL, STREAM_STATUS,
    AccConfig, ClassConfig, LevelConfig, StreamConfig, reg_acc, reg_counter, reg_level, reg_stream, tile_cells,
)
from model.ytd_model import ADMITTED, OPEN, WAITING
from test_faults import DirectedFaultTest, FlushStartTest
from test_top import plain_stream, streams_of, tile_header, tiles_of


def records_of(env, stream):
    return [fields for number, fields in env.model.records if number == stream]


def one_tile(env, stream, frame, tile_x, tile_y):
    tiles = tiles_of(env, stream=stream, frame=frame, tile_x=tile_x, tile_y=tile_y)
    return tiles[0] if tiles else None


async def read_counter(env, name):
    return await env.regs.read(reg_counter(COUNTER_INDEX[name]))


def check_readback(env, tile, what):
    for address, data in tile.writes:
        if env.memory.read(address, len(data)) != data:
            env.model.error(f"{what}: memory at {address:#x} differs from the tile's row")
            return


# (i) RESULT FOR A FRAME CLOSED BY ITS DEADLINE
class LateResultForClosedFrame(TopTest):
    """Two results of frame 0 held past its deadline close: one while its context is held, one after frame 4
    has taken the same context and surface buffer."""

    settings = Settings(seed="late-result", watchdog=80_000, memory_latency=(4, 30))
    stream = 20

    def configuration(self):
        classes, accs, _ = super().configuration()
        return classes, accs, streams_of(s20=plain_stream(self.stream, budget=3000, grace=100))

    def hold(self, job):
        key = (job.header.frame, job.header.tile_x, job.header.tile_y)
        return key in ((0, 0, 0), (0, 1, 0), (4, 2, 1)) and key not in self.released

    async def send_frame(self, frame):
        for level, tile_x, tile_y in self.env.model.streams[self.stream].tiles():
            await self.env.send((tile_x + tile_y) % 4, tile_header(self.stream, frame, tile_x, tile_y,
                                                                   length=100 + 40 * tile_x))

    async def release(self, key):
        env = self.env
        self.released.add(key)
        tile = one_tile(env, self.stream, *key)
        await env.wait_for(lambda: tile.result is not None and all(agent.source.idle() for agent in env.accs))
        await ClockCycles(env.dut.clk, 50)
        return tile

    async def scenario(self):
        env = self.env
        model = env.model
        self.released = set()
        for agent in env.accs:
            agent.hold = self.hold
        env.software.consume[self.stream] = False
        await self.send_frame(0)
        await env.wait_for(lambda: records_of(env, self.stream), step=32)

        # Frame 0 is closed and still holds its context
        first = await self.release((0, 0, 0))
        if first.result != "late":
            model.error(f"result of frame 0 tile (0,0) after its deadline close: {first.result}, expected late")

        # Frames 1 to 4, so that frame 4 takes context 0 and surface buffer 0
        env.software.consume[self.stream] = True
        await env.software.free(self.stream, 1)
        for frame in range(1, 5):
            await self.send_frame(frame)
        await env.wait_for(lambda: len(records_of(env, self.stream)) == 4 and 4 in model.frames[self.stream].frames
                           and all(tile.final == "written" for tile in tiles_of(env, stream=self.stream, frame=4)
                                   if (tile.header.tile_x, tile.header.tile_y) != (2, 1)), step=32)
        second = await self.release((0, 1, 0))
        if second.result != "late":
            model.error(f"result of frame 0 tile (1,0) with frame 4 in its context: {second.result}, expected late")
        await self.release((4, 2, 1))
        await env.wait_quiet()

        records = [(fields["frame"], fields["reason"], fields["written"]) for fields in records_of(env, self.stream)]
        if records != [(0, 1, 4), (1, 0, 6), (2, 0, 6), (3, 0, 6), (4, 0, 6)]:
            model.error(f"records {records}, expected frame 0 closed at its deadline with 4 tiles written")
        check_readback(env, one_tile(env, self.stream, 4, 1, 0), "frame 4 tile (1,0) after the late result")


# (ii) FLUSH WITH A TILE HALF SENT AND AN OLDER RESULT
class FlushHalfSentWithOlderResult(TopTest):
    """Accelerator 2 is flushed with a tile half sent, right after the last beat of an older job's result,
    whose bursts are still waiting for their B."""

    settings = Settings(seed="flush-older", watchdog=80_000, memory_latency=(120, 200), credit_delay=(1, 3))

    def configuration(self):
        classes, accs, _ = super().configuration()
        accs = [AccConfig(jobs=4, cells=256, affinity=0b0001) for _ in range(NUM_ACCS)]
        accs[2].affinity = 0b1001
        return classes, accs, streams_of(s14=plain_stream(14, frame_width=64, frame_height=24, budget=12000))

    async def result_taken(self, index):
        dut = self.env.dut
        valid, ready, last = (getattr(dut, f"res{index}_{name}") for name in ("tvalid", "tready", "tlast"))
        while True:
            await RisingEdge(dut.clk)
            if valid.value == 1 and ready.value == 1 and last.value == 1:
                return

    async def scenario(self):
        env = self.env
        model = env.model
        target = env.accs[2]
        self.holding = True
        self.older = None
        target.hold = lambda job: self.holding and job is not self.older
        for level, tile_x, tile_y in model.streams[14].tiles():
            await env.send((tile_x + tile_y) % 4, tile_header(14, 0, tile_x, tile_y, length=1500 + 16 * tile_x,
                                                              model=3 if tile_x % 2 else 0))

        # A packet half sent to accelerator 2 while it holds two jobs and owes no credit
        await env.wait_for(lambda: target.sink.active and len(target.jobs) >= 2 and target.cells_held == 0
                           and target.credits_due == [0, 0], step=1)
        target.sink.pause = True
        await ClockCycles(env.dut.clk, 4)
        if not target.sink.active:
            model.error("accelerator 2 finished its packet before the flush")

        # The older job's result ends, its job credit goes back, then the flush
        self.older = target.jobs[0]
        older = self.older.tile
        await self.result_taken(2)
        await ClockCycles(env.dut.clk, 3)
        await env.wait_for(lambda: target.credits_due == [0, 0] and target.credit_valid.value == 0, step=1)
        flush_cycle = env.cycle()
        entry = env.invariants.tiles.get(older.uid)
        if entry is None or entry.written_cycle is not None:
            model.error("the older result was written before the flush, so the case was not reached")
        held = [job.tile for job in target.jobs]
        if not held:
            model.error("accelerator 2 held no job besides the older one at the flush")
        env.log.info("flush of acc 2 at %d holding %d tiles, older tile %d", flush_cycle, len(held), older.uid)
        model.counters["FLUSH"] += 1
        await env.regs.write(reg_acc(2, ACC_CTRL), 0b11)
        await env.wait_for(lambda: target.reset.value == 1, step=1)
        target.sink.pause = False
        self.holding = False
        await env.wait_accelerators([2])

        if held and await target.send_result(held[0].tag, held[0].generation, 2) != "stale":
            model.error("result after the flush not predicted stale")
        await env.wait_for(lambda: all(agent.idle() for agent in env.accs) and env.memory.idle()
                           and all(tile.acc is None for tile in model.unresolved()[0]), step=64)
        await ClockCycles(env.dut.clk, 500)
        flushed = model.flushed_queue(2)
        if not flushed:
            model.error("no tile was cut or queued at the flush")
        await env.wait_for(lambda: len(records_of(env, 14)) == 1, step=64)

        # The older result ends written by its own B responses
        if older.final != "written" or entry is None or entry.written_cycle is None \
                or entry.written_cycle <= flush_cycle:
            model.error(f"older tile {older.uid}: {older.final}, written at "
                        f"{entry.written_cycle if entry else None}, flush at {flush_cycle}")
        else:
            check_readback(env, older, "older tile written across the flush")
        env.log.info("%d tiles held, %d cut or queued, older tile written at %d", len(held), len(flushed),
                     entry.written_cycle if entry else -1)


# (iii) TAG POOL AND BUFFER FULL TOGETHER
class TagPoolAndBufferFull(TopTest):
    """Class 0 fills the shared tags and cells with the same tile, class 1 fills its reservation, so every tag
    and every cell is held. A further class 1 tile waits on its port until a tag is free."""

    settings = Settings(seed="pool-full", watchdog=200_000, memory_latency=(4, 30))
    tag_reserve = 24
    cell_reserve = 384
    tile_bytes = 1024                                   # 16 cells
    blocked_model = 9
    reserved_model = 1

    def configuration(self):
        classes = [ClassConfig(), ClassConfig(reserve=self.cell_reserve, tag_reserve=self.tag_reserve),
                   ClassConfig(), ClassConfig()]
        accs = [AccConfig(enable=False, affinity=1 << self.reserved_model, jobs=4, cells=256) for _ in range(4)]
        accs += [AccConfig(enable=False, affinity=1 << self.blocked_model, jobs=8, cells=512) for _ in range(4)]
        streams = [None] * NUM_STREAMS
        self.per_port = (NUM_TAGS - self.tag_reserve) // 4
        for port in range(4):
            level = LevelConfig.from_frame(400, 120, 16, 12, surface=0x2_0000_0000 * (port + 1) + 0x41,
                                           buffer_pitch=0x40000, stride=0x400)
            streams[port] = plain_stream(port, levels=[level])
        level = LevelConfig.from_frame(96, 48, 16, 12, surface=0x7_0000_0000 + 0x23, buffer_pitch=0x20000, stride=0x200)
        streams[4] = plain_stream(4, levels=[level])
        streams[5] = plain_stream(5)
        return classes, accs, streams

    async def enable(self, indexes):
        env = self.env
        for index in indexes:
            env.model.accs[index].enable = True
            await env.regs.write(reg_acc(index, ACC_CTRL), 1)
        await env.wait_accelerators(indexes)

    async def scenario(self):
        env = self.env
        model = env.model
        grid = model.streams[4].levels[0]

        # Class 0 takes every shared tag and cell with its last tile
        for number in range(self.per_port):
            for port in range(4):
                await env.send(port, tile_header(port, 0, number % 25, number // 25, length=self.tile_bytes,
                                                 model=self.blocked_model))
        await env.wait_ingress_idle()
        blocked = [tile for tile in model.tiles if tile.outcome == ADMITTED]
        if len(blocked) != 4 * self.per_port or sum(model.ledger.cells) != NUM_CELLS - self.cell_reserve \
                or sum(model.ledger.tags) != NUM_TAGS - self.tag_reserve:
            model.error(f"{len(blocked)} class 0 tiles admitted, {sum(model.ledger.cells)} cells and "
                        f"{sum(model.ledger.tags)} tags held, expected every shared cell and tag")

        # Classes without a reservation are dropped, class 1 fills its reservation
        await env.send(0, tile_header(0, 0, 0, 0, length=self.tile_bytes, model=self.blocked_model))
        await env.send(1, tile_header(5, 0, 0, 0, length=64, tile_class=2, model=2))
        for number in range(grid.tiles_x * grid.tiles_y):
            await env.send(number % 4, tile_header(4, 0, number % grid.tiles_x, number // grid.tiles_x,
                                                   length=self.tile_bytes, tile_class=1, model=self.reserved_model))
        await env.wait_ingress_idle()
        outcomes = [tile.outcome for tile in model.tiles[4 * self.per_port:]]
        if outcomes[:2] != ["DROP_NO_ROOM"] * 2 or outcomes[2:] != [ADMITTED] * self.tag_reserve:
            model.error(f"outcomes with the shared part full: {outcomes}")
        if sum(model.ledger.cells) != NUM_CELLS or sum(model.ledger.tags) != NUM_TAGS:
            model.error(f"{sum(model.ledger.cells)} cells and {sum(model.ledger.tags)} tags held, expected all")

        # With no tag free, a class 1 tile waits on port 0
        count = len(model.tiles)
        await env.send(0, tile_header(4, 1, 0, 0, length=self.tile_bytes, tile_class=1, model=self.reserved_model))
        await ClockCycles(env.dut.clk, 400)
        waiting = model.tiles[count] if len(model.tiles) > count else None
        if waiting is not None and waiting.end_cycle is not None:
            model.error(f"tile taken whole on port 0 while no tag was free: {waiting.outcome}")
        elif waiting is not None:
            env.log.info("header beat taken while no tag was free, the payload waits")
            if waiting.outcome != WAITING or model.waiting != [waiting]:
                model.error(f"model verdict on a header taken with every tag held: {waiting.outcome}")
        if model.tags_held() != NUM_TAGS:
            model.error(f"{model.tags_held()} tags held while the port waits, expected all {NUM_TAGS}")
        await self.enable(range(4))
        await env.wait_for(lambda: len(model.tiles) > count and model.tiles[count].end_cycle is not None, step=16)
        waiting = model.tiles[count]
        if waiting.outcome != ADMITTED or model.waiting:
            model.error(f"tile that waited for a tag: {waiting.outcome}")
        first_write = min((entry.written_cycle for entry in env.invariants.tiles.values()
                           if entry.written_cycle is not None), default=None)
        if first_write is None or waiting.end_cycle <= first_write:
            model.error(f"tile that waited for a tag taken to tlast at {waiting.end_cycle}, before any tile ended "
                        f"(first written at {first_write})")

        # The rest of frame 1 goes in once the tags of frame 0 are back, so none of it waits
        reserved = tiles_of(env, stream=4, frame=0)
        await env.wait_for(lambda: all(env.invariants.tiles[tile.uid].written_cycle is not None
                                       for tile in reserved), step=16)
        await ClockCycles(env.dut.clk, 32)
        frame_one = [(tile_x, tile_y) for level, tile_x, tile_y in model.streams[4].tiles()][1:]
        for number, (tile_x, tile_y) in enumerate(frame_one):
            await env.send(number % 4, tile_header(4, 1, tile_x, tile_y, length=self.tile_bytes, tile_class=1,
                                                   model=self.reserved_model))
        await env.wait_ingress_idle()
        await self.enable(range(4, NUM_ACCS))


# (iv) EDGE TILES AT ODD OFFSETS ACROSS 4 KB
class EdgeTilesOddOffsets(TopTest):
    """Three bytes per pixel, an odd surface base, stride and buffer pitch, so the rows of the edge tiles start at
    odd offsets and ten of their 32 rows in each frame cross a 4 KB boundary."""

    settings = Settings(seed="edge-tiles", watchdog=60_000, result_pause=0.2, memory_pause=0.2,
                        memory_latency=(4, 60), credit_delay=(150, 250))
    stream = 21

    def configuration(self):
        classes, _, _ = super().configuration()
        # Cells come back late and cover two tiles, so the cell credits run out before the job credits
        accs = [AccConfig(jobs=4, cells=6) for _ in range(NUM_ACCS)]
        level = LevelConfig.from_frame(700, 10, 256, 4, surface=0x3_0000_0F01, buffer_pitch=0xC001, stride=4117)
        config = StreamConfig(bytes_per_pixel=3, max_payload=2048, max_halo=4, ring_base=0xF0_0001_0000,
                              ring_log2=3, levels=[level])
        return classes, accs, streams_of(s21=config)

    async def scenario(self):
        env = self.env
        model = env.model
        level = model.streams[self.stream].levels[0]
        for frame in range(2):
            for _, tile_x, tile_y in model.streams[self.stream].tiles():
                halos = {}
                if (tile_x, tile_y) == (1, 1):
                    halos = {"halo_left": 2, "halo_right": 3, "halo_top": 1, "halo_bottom": 4}
                await env.send((tile_x + frame) % 4, tile_header(self.stream, frame, tile_x, tile_y,
                                                                 length=64 + 48 * tile_y, **halos))
        await env.wait_quiet()

        edges = [tile for tile in model.tiles if (tile.header.tile_x, tile.header.tile_y) != (1, 1)]
        crossing = 0
        odd = 0
        for tile in edges:
            if tile.final != "written":
                model.error(f"edge tile ({tile.header.tile_x},{tile.header.tile_y}) of frame {tile.header.frame} "
                            f"ended {tile.final}")
                continue
            for address, data in tile.writes:
                crossing += address // 0x1000 != (address + len(data) - 1) // 0x1000
                odd += address % 2
            check_readback(env, tile, f"edge tile ({tile.header.tile_x},{tile.header.tile_y})")
        env.log.info("%d edge tiles, %d rows at odd addresses, %d rows across 4 KB, grid %dx%d", len(edges), odd,
                     crossing, level.tiles_x, level.tiles_y)
        if len(edges) != 16 or crossing < 16 or odd < 16:
            model.error(f"{len(edges)} edge tiles with {crossing} rows across 4 KB and {odd} at odd addresses")
        missed = [shape for shape in ("odd first byte", "partial last beat", "ends at 4 KB")
                  if not env.surface.cover[shape]]
        if missed:
            model.error(f"burst shapes never seen: {missed}")


# (v) FRAME NUMBER WRAP WITH FOUR FRAMES IN FLIGHT
class FrameWrapFourInFlight(TopTest):
    """Frames 0xfffe to 0x0001 in flight together, finished newest first, and their records in frame order."""

    settings = Settings(seed="frame-wrap", watchdog=60_000, memory_latency=(4, 30))
    stream = 22
    frames = (0xFFFE, 0xFFFF, 0x0000, 0x0001)

    def configuration(self):
        classes, accs, _ = super().configuration()
        return classes, accs, streams_of(s22=plain_stream(self.stream, frame_width=32, frame_height=12))

    async def scenario(self):
        env = self.env
        model = env.model
        self.released = set()
        for agent in env.accs:
            agent.hold = lambda job: job.header.tile_x == 1 and job.header.frame not in self.released

        count = len(model.tiles)
        await env.send(0, tile_header(self.stream, self.frames[0], 0, 0, length=90))
        await env.wait_for(lambda: len(model.tiles) > count and model.tiles[count].end_cycle is not None)
        for number, frame in enumerate(self.frames):
            if number:
                await env.send(number % 4, tile_header(self.stream, frame, 0, 0, length=90 + number))
            await env.send((number + 1) % 4, tile_header(self.stream, frame, 1, 0, length=70 + number))
        await env.wait_ingress_idle()
        await env.wait_for(lambda: sum(1 for tile in model.tiles if tile.acc is not None) == 8, step=16)

        status = await env.regs.read(reg_stream(self.stream, STREAM_STATUS))
        if status & 0xFFFF != 0xFFFE or status >> 16 & 0xF != 0xF:
            model.error(f"STREAM_STATUS {status:#x} with frames 0xfffe to 0x0001 in flight")
        await env.send(2, tile_header(self.stream, 0x0002, 0, 0, length=40))
        await env.send(3, tile_header(self.stream, 0xFFFD, 0, 0, length=40))
        await env.wait_ingress_idle()
        outcomes = [tile.outcome for tile in model.tiles[-2:]]
        if outcomes != ["DROP_FRAME_AHEAD", "DROP_FRAME_OLD"]:
            model.error(f"outcomes past and before the window: {outcomes}")

        # Newest first, and no record until the oldest frame is done
        for frame in reversed(self.frames[1:]):
            self.released.add(frame)
            tile = one_tile(env, self.stream, frame, 1, 0)
            await env.wait_for(lambda: env.invariants.tiles[tile.uid].written_cycle is not None, step=16)
        await ClockCycles(env.dut.clk, 300)
        if records_of(env, self.stream):
            model.error(f"records {[hex(fields['frame']) for fields in records_of(env, self.stream)]} before frame "
                        f"0xfffe is done")
        self.released.add(self.frames[0])
        await env.wait_for(lambda: len(records_of(env, self.stream)) == 4, step=16)

        # Frame 2 takes context 2 again once 0xfffe is released
        await env.wait_for(lambda: 0xFFFE not in model.frames[self.stream].frames, step=16)
        self.released.add(0x0002)
        for tile_x in range(2):
            await env.send(tile_x, tile_header(self.stream, 0x0002, tile_x, 0, length=50))
        await env.wait_quiet()
        order = [fields["frame"] for fields in records_of(env, self.stream)]
        if order != [0xFFFE, 0xFFFF, 0x0000, 0x0001, 0x0002]:
            model.error(f"records in order {[hex(frame) for frame in order]}")


# R3: EARLY JOB CREDIT RETURN
class ReviewR3EarlyCreditReturn(TopTest):
    """Accelerator 0 takes 16 jobs and gives each job credit back on receipt, with every result held."""

    settings = Settings(seed="r3", watchdog=60_000, memory_latency=(4, 30))
    stream = 23

    def configuration(self):
        classes, _, _ = super().configuration()
        accs = [AccConfig(jobs=16, cells=256, affinity=0b0010)]
        accs += [AccConfig(enable=False) for _ in range(NUM_ACCS - 1)]
        return classes, accs, streams_of(s23=plain_stream(self.stream, frame_width=128, frame_height=36))

    async def return_on_receipt(self, agent, give):
        returned = 0
        while True:
            await RisingEdge(self.env.dut.clk)
            received = sum(1 for tile in self.env.model.tiles if tile.acc == 0 and tile.dispatch_cycle is not None)
            while returned < received:
                give(1, 0)
                returned += 1

    async def scenario(self):
        env = self.env
        model = env.model
        agent = env.accs[0]
        give = agent.give_credit
        # Job credits go back on receipt, so the result path returns only cells
        agent.give_credit = lambda jobs, cells: give(0, cells)
        self.holding = True
        agent.hold = lambda job: self.holding
        returner = cocotb.start_soon(self.return_on_receipt(agent, give))

        for _, tile_x, tile_y in model.streams[self.stream].tiles():
            await env.send(tile_x % 4, tile_header(self.stream, 0, tile_x, tile_y, length=64, model=1))
        await env.wait_ingress_idle()
        await env.wait_for(lambda: sum(1 for tile in model.tiles if tile.acc == 0) >= 16, step=16)
        await ClockCycles(env.dut.clk, 1500)

        dispatched = sum(1 for tile in model.tiles if tile.acc == 0)
        status = await env.regs.read(reg_acc(0, ACC_STATUS))
        env.log.info("%d tiles dispatched with every result held, ACC_STATUS %#x", dispatched, status)
        if dispatched != 16:
            model.error(f"{dispatched} tiles dispatched to an accelerator holding 16 jobs")
        if status & 0x1F == 0:
            model.error(f"ACC_STATUS {status:#x}: no job credit came back, so the held limit was not shown")
        self.holding = False
        await env.wait_for(lambda: all(tile.final is not None for tile in model.tiles), step=32)
        returner.cancel()


# R4: FULL RING
class ReviewR4FullRing(TopTest):
    """Stream 24's ring of two slots stays full, and stream 25 on the same port keeps flowing."""

    settings = Settings(seed="r4-ring", watchdog=80_000, memory_latency=(4, 30))
    full = 24
    other = 25

    def configuration(self):
        classes, accs, _ = super().configuration()
        streams = streams_of(s24=plain_stream(self.full, frame_width=32, frame_height=12, ring_log2=1),
                             s25=plain_stream(self.other, frame_width=32, frame_height=12))
        return classes, accs, streams

    async def frame(self, stream, frame, port=0):
        for tile_x in range(2):
            await self.env.send(port, tile_header(stream, frame, tile_x, 0, length=120 + tile_x))

    async def scenario(self):
        env = self.env
        model = env.model
        env.software.consume[self.full] = False
        for frame in range(4):
            await self.frame(self.full, frame)
        await env.wait_for(lambda: len(records_of(env, self.full)) == 2
                           and all(tile.final == "written" for tile in model.tiles), step=32)

        # Frame 4 of the full stream is past its window, and the other stream shares port 0 with it
        for frame in range(3):
            await self.frame(self.full, 4)
            await self.frame(self.other, frame)
        await env.wait_for(lambda: len(records_of(env, self.other)) == 3, step=32)
        ahead = [tile for tile in tiles_of(env, stream=self.full, frame=4)]
        if [tile.outcome for tile in ahead] != ["DROP_FRAME_AHEAD"] * 6:
            model.error(f"frame 4 of the full stream: {[tile.outcome for tile in ahead]}")
        if len(records_of(env, self.full)) != 2:
            model.error(f"{len(records_of(env, self.full))} records of the full stream, its ring holds 2")
        stall = await read_counter(env, "RING_STALL")
        env.log.info("RING_STALL %d with the ring full", stall)
        if stall == 0:
            model.error("RING_STALL zero while a record waited on a full ring")

        # Room in the ring lets the waiting records out, then frame 4 is admitted
        env.software.consume[self.full] = True
        await env.software.free(self.full, 2)
        await env.wait_for(lambda: len(records_of(env, self.full)) == 4, step=32)
        await env.wait_for(lambda: not model.frames[self.full].held, step=32)
        await self.frame(self.full, 4, port=1)


# S4: HEAD DROPPED AT FRAME CLOSE
class ReviewS4HeadDropAtClose(TopTest):
    """Class 2 tiles whose model no enabled accelerator runs are queued when their frame closes at its deadline."""

    settings = Settings(seed="s4-close", watchdog=60_000, memory_latency=(4, 30))
    stream = 26
    blocked_model = 5
    cells = 8                                          # 512-byte tiles

    def configuration(self):
        classes = [ClassConfig(), ClassConfig(), ClassConfig(limit=4 * self.cells, tag_limit=4), ClassConfig()]
        accs = [AccConfig(affinity=0b0001) for _ in range(NUM_ACCS - 1)]
        accs.append(AccConfig(enable=False, affinity=1 << self.blocked_model))
        return classes, accs, streams_of(s26=plain_stream(self.stream, frame_width=64, frame_height=12, budget=3000,
                                                          grace=100))

    async def frame(self, frame):
        for tile_x in range(4):
            await self.env.send(tile_x, tile_header(self.stream, frame, tile_x, 0, length=64 * self.cells,
                                                    tile_class=2, model=self.blocked_model))

    async def scenario(self):
        env = self.env
        model = env.model
        await self.frame(0)
        await env.wait_ingress_idle()
        await env.send(0, tile_header(self.stream, 1, 0, 0, length=64, tile_class=2, model=self.blocked_model))
        await env.wait_ingress_idle()
        queued = tiles_of(env, stream=self.stream, frame=0)
        if [tile.outcome for tile in model.tiles] != [ADMITTED] * 4 + ["DROP_CLASS_LIMIT"]:
            model.error(f"outcomes with class 2 at its limit: {[tile.outcome for tile in model.tiles]}")

        # The deadline close drops every queued head of the frame
        await env.wait_for(lambda: records_of(env, self.stream), step=32)
        record = records_of(env, self.stream)[0]
        if (record["reason"], record["written"], record["missing"]) != (1, 0, 4):
            model.error(f"record {record}, expected a deadline close with 4 tiles missing")
        for _ in range(100):
            if await read_counter(env, "MISSING") == 4:
                break
            await ClockCycles(env.dut.clk, 16)
        else:
            model.error("MISSING did not reach 4 after the frame closed with 4 heads queued")
        if [tile.final for tile in queued] != ["missing"] * 4 or not all(tile.head_dropped for tile in queued):
            model.error(f"model outcome of the queued heads: {[(tile.final, tile.head_dropped) for tile in queued]}")
        if model.ledger.cells[2] or model.ledger.tags[2] or model.counters["MISSING"] != 4:
            model.error(f"class 2 holds {model.ledger.cells[2]} cells and {model.ledger.tags[2]} tags after the "
                        f"drops, MISSING {model.counters['MISSING']} in the model")
        await ClockCycles(env.dut.clk, 32)

        # Cells and tags are back, so a full frame of the class is admitted again
        await self.frame(1)
        await env.wait_ingress_idle()
        again = tiles_of(env, stream=self.stream, frame=1)[1:]
        if [tile.outcome for tile in again] != [ADMITTED] * 4:
            model.error(f"class 2 after the drops: {[tile.outcome for tile in again]}")
        if any(tile.dispatch_cycle is not None for tile in queued):
            model.error("a head of the closed frame was dispatched")
        model.accs[NUM_ACCS - 1].enable = True
        await env.regs.write(reg_acc(NUM_ACCS - 1, ACC_CTRL), 1)
        await env.wait_accelerators([NUM_ACCS - 1])


# V2 A TILE REFUSED BY THE CELL OR TAG RULE
class ReviewV2RefusedTileOpensNoFrame(TopTest):
    """Tiles ahead of the next frame refused by the cell and by the tag rule open no frame, and neither does a
    refused first tile after the enable. The frames open with the next admitted tile and its deadline."""

    settings = Settings(seed="v2", watchdog=40_000, memory_latency=(4, 30))
    held_stream = 0
    fresh_stream = 1

    def configuration(self):
        classes, accs, _ = super().configuration()
        classes[2] = ClassConfig(limit=4)
        classes[3] = ClassConfig(tag_limit=0)
        streams = streams_of(s0=plain_stream(self.held_stream, frame_width=32, frame_height=12, budget=1500,
                                             grace=50),
                             s1=plain_stream(self.fresh_stream, frame_width=32, frame_height=12, budget=1500,
                                             grace=50))
        return classes, accs, streams

    async def contexts_held(self, stream):
        return await self.env.regs.read(reg_stream(stream, STREAM_STATUS)) >> 16 & 0xF

    async def scenario(self):
        env = self.env
        model = env.model

        # Stream 0 holds frame 5, then tiles of frame 7 are refused by the cell and by the tag rule
        await env.send(0, tile_header(self.held_stream, 5, 0, 0))
        await env.send(1, tile_header(self.held_stream, 7, 0, 0, length=1000, tile_class=2))
        await env.send(2, tile_header(self.held_stream, 7, 1, 0, tile_class=3))

        # The first tiles after the enable of stream 1 are refused too
        await env.send(3, tile_header(self.fresh_stream, 9, 0, 0, length=1000, tile_class=2))
        await env.send(3, tile_header(self.fresh_stream, 9, 1, 0, tile_class=3))
        await env.wait_ingress_idle()
        await ClockCycles(env.dut.clk, 100)
        refused = [tile.outcome for tile in model.tiles if tile.header.frame in (7, 9)]
        if refused != ["DROP_CLASS_LIMIT"] * 4:
            model.error(f"refused tiles ended {refused}, expected four class limit drops")
        held = await self.contexts_held(self.held_stream)
        if held != 1 << (5 % 4):
            model.error(f"stream {self.held_stream}: contexts {held:#x} held after the refused tiles, expected "
                        f"frame 5's alone")
        held = await self.contexts_held(self.fresh_stream)
        if held:
            model.error(f"stream {self.fresh_stream}: contexts {held:#x} held after refused first tiles")

        # Frame 6 opens with its own tile, well after the refusals, and frame 3 is the first frame of stream 1
        await ClockCycles(env.dut.clk, 500)
        await env.send(0, tile_header(self.held_stream, 6, 0, 0))
        await env.send(1, tile_header(self.fresh_stream, 3, 0, 0))
        await env.wait_ingress_idle()
        await ClockCycles(env.dut.clk, 20)
        for stream, expected in ((self.held_stream, 1 << 1 | 1 << 2), (self.fresh_stream, 1 << 3)):
            held = await self.contexts_held(stream)
            if held != expected:
                model.error(f"stream {stream}: contexts {held:#x} held, expected {expected:#x}")


# V7 A LOCKED LEVEL_GRID WRITE
class ReviewV7LockedGridWrite(TopTest):
    """Whole and byte writes of LEVEL_GRID to an enabled stream get PSLVERR and change neither the grid, the
    expected tile count nor the level bases, so the records of the next frame follow the grid programmed."""

    settings = Settings(seed="v7", watchdog=40_000, memory_latency=(4, 30))
    stream = 3

    def configuration(self):
        classes, accs, _ = super().configuration()
        base = 0x2_0000_0000 * (self.stream + 1)
        levels = [LevelConfig.from_frame(256, 108, 16, 12, surface=base, buffer_pitch=0x20000, stride=0x400),
                  LevelConfig.from_frame(128, 60, 16, 12, surface=base + 0x100000, buffer_pitch=0x10000,
                                         stride=0x400)]
        return classes, accs, streams_of(s3=plain_stream(self.stream, last_level=1, levels=levels, budget=2000,
                                                         grace=50))

    async def scenario(self):
        env = self.env
        model = env.model
        regs = env.regs
        grid = reg_level(self.stream, 0, LEVEL_GRID)
        await regs.write(grid, 32 | 18 << 8, error=True)
        await regs.write(grid, 32, strobe=0b0001, error=True)
        await regs.write(grid, 18 << 8, strobe=0b0010, error=True)
        await ClockCycles(env.dut.clk, 8)

        value = await regs.read(grid)
        if value & 0xFFFF != 16 | 9 << 8:
            model.error(f"LEVEL_GRID {value:#x} after refused writes, expected 16 x 9")
        base = await regs.read(reg_level(self.stream, 1, LEVEL_BASE)) & 0x7FF
        if base != 144:
            model.error(f"level 1 LEVEL_BASE {base} after refused grid writes, expected 144")
        expected = await regs.read(reg_stream(self.stream, STREAM_STATUS)) >> 20 & 0x7FF
        if expected != 184:
            model.error(f"STREAM_STATUS expected tiles {expected} after refused grid writes, expected 184")

        # Tiles of both levels, and the frame closes on its deadline with its bitmap checked
        for port, (level, tile_x, tile_y) in enumerate(((1, 0, 0), (1, 7, 4), (0, 15, 8), (0, 0, 0))):
            await env.send(port, tile_header(self.stream, 0, tile_x, tile_y, level=level, length=150))
        await env.wait_for(lambda: any(stream == self.stream for stream, _ in model.records), step=32)
        fields = next(fields for stream, fields in model.records if stream == self.stream)
        if (fields["expected"], fields["written"]) != (184, 4):
            model.error(f"record of frame 0: {fields['written']} of {fields['expected']} tiles written, "
                        f"expected 4 of 184")


# V8 DRAIN SET WHILE A BURST IS READY, THEN STATUS
class ReviewV8DrainThenStatus(TopTest):
    """CTRL.DRAIN is set under traffic in many alignments with the issue stage, STATUS is read at once, and
    DRAIN is cleared again. A read that shows AXI_IDLE must find no AW presented, no burst outstanding and no
    W beat owed in its setup cycle, and no AW starts from two cycles after the DRAIN write completes."""

    settings = Settings(seed="v8", watchdog=150_000, memory_latency=(4, 40))
    stream = 15
    rounds = 120

    def configuration(self):
        classes, accs, _ = super().configuration()
        return classes, accs, streams_of(s15=plain_stream(self.stream, bytes_per_pixel=4, frame_width=128,
                                                          frame_height=48))

    async def watch(self):
        """Per cycle: new AW, AW presented, bursts outstanding, W beats owed, and APB events."""
        dut = self.env.dut
        outstanding = 0
        owed = 0
        previous_waiting = False
        cycle = 0
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            cycle += 1
            aw_valid = bool(dut.m_axi_awvalid.value)
            aw_start = aw_valid and not previous_waiting
            self.cycles.append((aw_valid, aw_start, outstanding, owed))
            if aw_valid and dut.m_axi_awready.value:
                outstanding += 1
                owed += 1
            previous_waiting = aw_valid and not dut.m_axi_awready.value
            if dut.m_axi_wvalid.value and dut.m_axi_wready.value and dut.m_axi_wlast.value:
                owed -= 1
            if dut.m_axi_bvalid.value and dut.m_axi_bready.value:
                outstanding -= 1
            if dut.psel.value and dut.pready.value and dut.penable.value:
                address = int(dut.paddr.value)
                if dut.pwrite.value and address == REG_CTRL:
                    self.ctrl_done.append((len(self.cycles) - 1, int(dut.pwdata.value) & 1))
            if dut.psel.value and not dut.penable.value and not dut.pwrite.value \
                    and int(dut.paddr.value) == REG_STATUS:
                self.status_setup.append(len(self.cycles) - 1)

    async def scenario(self):
        env = self.env
        model = env.model
        self.cycles = []
        self.ctrl_done = []
        self.status_setup = []
        watcher = cocotb.start_soon(self.watch())
        for frame in range(3):
            for _, tile_x, tile_y in model.streams[self.stream].tiles():
                await env.send((tile_x + tile_y) % 4, tile_header(self.stream, frame, tile_x, tile_y, length=600))
        await env.wait_for(lambda: env.surface.bursts > 8, step=1)

        start_after_apply = {}  # cycles from the DRAIN write's completion to an AW started in the read's setup
        idle_seen = 0
        for round_index in range(self.rounds):
            await env.regs.write(REG_CTRL, 1)
            done, _ = self.ctrl_done[-1]

            # Some rounds read STATUS once, others until AXI_IDLE
            for poll in range(env.rng.choice((1, 1, 80))):
                status = await env.regs.read(REG_STATUS)
                setup = self.status_setup[-1]
                aw_valid, aw_start, outstanding, owed = self.cycles[setup]
                if aw_start and poll == 0:
                    start_after_apply[setup - done] = start_after_apply.get(setup - done, 0) + 1
                if status & 1:
                    idle_seen += 1
                    if aw_valid or outstanding or owed:
                        model.error(f"round {round_index}: AXI_IDLE read with setup {setup - done} cycles after "
                                    f"the DRAIN write, with AW presented {aw_valid}, {outstanding} bursts "
                                    f"outstanding and {owed} W bursts owed")
                    break
            await ClockCycles(env.dut.clk, env.rng.randint(0, 30))
            await env.regs.write(REG_CTRL, 0)
            await ClockCycles(env.dut.clk, 3)
            cleared, _ = self.ctrl_done[-1]
            late = [cycle for cycle in range(done + 2, cleared + 2) if self.cycles[cycle][1]]
            if late:
                model.error(f"round {round_index}: AW started {late[0] - done} cycles after the DRAIN write "
                            f"completed")
            if env.surface.bursts > 0 and all(tile.final for tile in model.tiles) and round_index > 10:
                break
            await ClockCycles(env.dut.clk, env.rng.randint(0, 12))
        watcher.kill()
        env.log.info("AXI_IDLE read %d times under DRAIN, AW started in the read's setup by cycles after "
                     "the DRAIN write: %s", idle_seen, start_after_apply)
        if not start_after_apply:
            model.error("no AW started in the setup cycle of a STATUS read after DRAIN")
        if not idle_seen:
            model.error("no STATUS read under DRAIN showed AXI_IDLE")


# V9 A STALE RESULT WHILE ITS FRAME IS OPEN
class ReviewV9StaleResultOpenFrame(DirectedFaultTest):
    """A tile times out and ends missing, and its result header is taken while its frame is still open. The
    stale result must give back the frame's write in flight, so the frame closes on its deadline and gets its
    record."""

    settings = Settings(seed="v9", watchdog=40_000, memory_latency=(4, 20), result_latency=(4, 20))
    timeout_cycles = 200
    budget = 3000
    grace = 100

    async def scenario(self):
        env = self.env
        model = env.model
        agent = env.accs[0]
        agent.hold = lambda job: True
        await self.set_timeout(self.timeout_cycles)
        sent = env.cycle()
        tile = await self.send_tile(0, 0, 0, 0, length=100)
        await env.wait_for(lambda: any(job.tile is tile for job in agent.jobs), step=1)
        names = ["WRITTEN", "STALE_RESULT", "TIMEOUT", "MISSING"]
        before = await env.counter_values(names)
        job, item, delta = await self.present_after_timeout(0, tile, 60, before)
        if item.presented - sent >= self.budget:
            model.error(f"result presented {item.presented - sent} cycles after the tile, past the frame's budget")
        if delta != {"STALE_RESULT": 1, "TIMEOUT": 1, "MISSING": 1}:
            model.error(f"timed-out tile's result moved the counters by {delta}")
        model.tile_timeout(tile)
        model.counters["STALE_RESULT"] += 1
        model.forbid_rows(tile, 0, env.surface)
        agent.hold = None

        await self.wait_record(0)
        fields = next(fields for stream, fields in model.records if stream == 20)
        expected = model.streams[20].expected_tiles()
        if (fields["reason"], fields["written"], fields["missing"]) != (1, 0, expected):
            model.error(f"record of frame 0: reason {fields['reason']}, {fields['written']} written and "
                        f"{fields['missing']} missing, expected a deadline close with all {expected} missing")


# TESTS
@cocotb.test()
async def test_late_result_closed_frame(dut):
    """A result for a frame closed by its deadline, once with the context held and once after frame 4 reused it."""
    await uvm_root().run_test(LateResultForClosedFrame)


@cocotb.test()
async def test_flush_half_sent_older_result(dut):
    """A flush with a tile half sent, just after an older job's result whose bursts still wait for their B."""
    await uvm_root().run_test(FlushHalfSentWithOlderResult)


@cocotb.test()
async def test_tag_pool_and_buffer_full(dut):
    """Every tag and cell held with class 1 at its reservation, drops of the others, and a port waiting for a tag."""
    await uvm_root().run_test(TagPoolAndBufferFull)


@cocotb.test()
async def test_edge_tiles_odd_offsets(dut):
    """Edge tiles without halo at odd addresses, rows across 4 KB, through the fabric into memory."""
    await uvm_root().run_test(EdgeTilesOddOffsets)


@cocotb.test()
async def test_frame_wrap_four_in_flight(dut):
    """Frames 0xfffe to 0x0001 in flight, finished newest first, records in frame order, then frame 2."""
    await uvm_root().run_test(FrameWrapFourInFlight)


@cocotb.test()
async def test_r3_early_credit_return(dut):
    """R3: an accelerator holding 16 jobs gives job credits back before any result, and gets no 17th tile."""
    await uvm_root().run_test(ReviewR3EarlyCreditReturn)


@cocotb.test()
async def test_r4_full_ring(dut):
    """R4: a full ring drops its stream's tiles past the window, and the other stream on its port keeps flowing."""
    await uvm_root().run_test(ReviewR4FullRing)


@cocotb.test()
async def test_s4_head_drop_at_close(dut):
    """S4: queued heads of a frame closed at its deadline are dropped, counted missing, and give cells and tags back."""
    await uvm_root().run_test(ReviewS4HeadDropAtClose)


# FLUSHES AND STALE RESULTS AT THE EDGES OF A RESULT PACKET
class ResultEdgeMeetings(DirectedFaultTest):
    """A flush and a stale result each meet a result packet at its header beat and at its tlast.

    acc_error of accelerator 0 is raised in the cycle of a result's header beat, and that of accelerator 1
    in the cycle of a result's tlast. Accelerator 3 presents a result with the tag and generation of a tile
    of accelerator 2 one cycle before, with and one cycle after the header beat of that tile's own result,
    and has its header taken one cycle before, in and one cycle after the cycle of that result's tlast."""

    settings = Settings(seed="result-edges", watchdog=80_000, memory_latency=(4, 30), result_latency=(4, 20))
    names = ["FLUSH", "FLUSH_RESULT", "STALE_RESULT", "MISSING", "WRITTEN", "LATE_RESULT"]

    async def watch_results(self):
        dut = self.env.dut
        self.headers = {index: [] for index in range(NUM_ACCS)}
        self.lasts = {index: [] for index in range(NUM_ACCS)}
        first = [True] * NUM_ACCS
        while True:
            await RisingEdge(dut.clk)
            cycle = self.env.cycle()
            for index in range(NUM_ACCS):
                if getattr(dut, f"res{index}_tvalid").value == 1 and getattr(dut, f"res{index}_tready").value == 1:
                    if first[index]:
                        self.headers[index].append(cycle)
                    first[index] = getattr(dut, f"res{index}_tlast").value == 1
                    if first[index]:
                        self.lasts[index].append(cycle)

    def expected(self, before):
        return {name: self.env.model.counters[name] - before[name] for name in self.names
                if self.env.model.counters[name] != before[name]}

    async def held_tile(self, index, tile_x, tile_y=0, frame=0):
        agent = self.env.accs[index]
        tile = await self.send_tile(frame, tile_x, tile_y, index)
        await self.env.wait_for(lambda: any(job.tile is tile for job in agent.jobs), step=2)
        return tile

    async def settle_port(self, index):
        env = self.env
        agent = env.accs[index]
        await env.wait_for(lambda: not agent.flushing and agent.driver.idle(), step=4)
        await env.wait_for(lambda: env.memory.idle(), step=4)
        await ClockCycles(env.dut.clk, 60)

    async def flush_at(self, index, tile, edge):
        """acc_error in the cycle of the header beat or of the tlast of the tile's result."""
        env = self.env
        model = env.model
        agent = env.accs[index]
        job, item = await self.result_of(index, tile)
        stall = 20
        if edge == "tlast":
            item.stall_beat = len(item.beats) - 1
            item.stall_cycles = stall
        before = await env.counter_values(self.names)
        expected_before = {name: model.counters[name] for name in self.names}
        model.result(index, job.tag, job.generation)
        env.surface.expect_tile(tile)
        cause = {}

        # The accounting reports a header or tlast in the first cycles of a flush, which is the case under test
        agent.in_start_window = lambda cycle: False
        agent.frozen = True
        agent.finish_before_reset = True

        def raise_error(cycle):
            agent.error_input.value = 1
            cause["cycle"] = cycle
        if edge == "header":
            # The header can wait a cycle or more for its pick, so the error rises in the cycle in which
            # res_tready is high, read at the falling edge once the pick has settled
            async def at_header_take():
                ready = getattr(env.dut, f"res{index}_tready")
                while True:
                    await FallingEdge(env.dut.clk)
                    if ready.value == 1:
                        raise_error(env.cycle() + 1)
                        return
            item.on_present = lambda first: cocotb.start_soon(at_header_take())
        else:
            async def at_tlast(first):
                while env.cycle() < first + stall - 1:
                    await RisingEdge(env.dut.clk)
                raise_error(first + stall)
            item.on_stall = lambda first: cocotb.start_soon(at_tlast(first))
        agent.driver.send(item)
        await item.done.wait()
        await env.wait_for(lambda: agent.reset_seen, step=1)
        await ClockCycles(env.dut.clk, 10)
        agent.error_input.value = 0
        agent.finish_before_reset = False
        agent.thaw()
        await self.settle_port(index)
        del agent.in_start_window

        seen = (await self.counters_delta(before))
        seen.pop("CAS_LOST", None)
        handshake = (self.headers if edge == "header" else self.lasts)[index][-1]
        if handshake != cause.get("cycle"):
            model.error(f"acc {index}: acc_error in cycle {cause.get('cycle')}, the result's {edge} taken in "
                        f"{handshake}, the case was not reached")
        # Either side of the flush start a result cut at its header is counted once and its tile is missing,
        # and one cut at its tlast is counted so too, or is not affected and ends written
        if edge == "header" or seen.get("WRITTEN") != 1:
            rows = 3 if edge == "header" else len(tile.writes)
            model.result_cut(tile, tile.header.halo_top + rows, env.surface)
            model.counters["FLUSH_RESULT"] = expected_before["FLUSH_RESULT"] + 1
        expected = self.expected(expected_before)
        env.log.info("acc %d: acc_error at the %s of a result in cycle %s, counters moved by %s, expected %s",
                     index, edge, cause.get("cycle"), seen, expected)
        if seen != expected:
            model.error(f"acc {index}: acc_error at the result's {edge} moved the counters by {seen}, "
                        f"expected {expected}")

    async def stale_at(self, tile, edge, offset):
        """A result of accelerator 3 with the tag of a tile of accelerator 2, offset cycles from an edge of
        that tile's own result."""
        env = self.env
        model = env.model
        owner, other = env.accs[2], env.accs[3]
        job, item = await self.result_of(2, tile)
        before = await env.counter_values(self.names)
        expected_before = {name: model.counters[name] for name in self.names}
        model.result(2, job.tag, job.generation)
        env.surface.expect_tile(tile)
        model.result(3, job.tag, job.generation)
        stale = Packet(packet_beats((job.tag | job.generation << 10).to_bytes(16, "little") + bytes(32)))
        if edge == "header":
            # Both ports are idle, so each presents its packet the same number of cycles after it is handed over
            first, second = (stale, other.driver), (item, owner.driver)
            if offset > 0:
                first, second = second, first
            first[1].send(first[0])
            if offset:
                await ClockCycles(env.dut.clk, abs(offset))
            second[1].send(second[0])
        else:
            async def present_stale(presented):
                # An idle driver presents a packet in the second cycle after it is handed over
                target = presented + len(item.beats) - 1 + offset
                while env.cycle() < target - 2:
                    await RisingEdge(env.dut.clk)
                other.driver.send(stale)
            item.on_present = lambda presented: cocotb.start_soon(present_stale(presented))
            owner.driver.send(item)
        await item.done.wait()
        await stale.done.wait()
        self.returned(owner, job)
        await self.settle_port(2)
        seen = await self.counters_delta(before)
        seen.pop("CAS_LOST", None)
        expected = self.expected(expected_before)
        edge_cycle = (self.headers if edge == "header" else self.lasts)[2][-1]
        stale_header = self.headers[3][-1]
        env.log.info("stale header taken %d cycles from the %s of the result and presented %d cycles from its "
                     "header (planned %d), counters moved by %s", stale_header - edge_cycle, edge,
                     stale.presented - item.presented, offset, seen)
        if seen != expected:
            model.error(f"stale result {offset} cycles from the {edge} of a result moved the counters by {seen}, "
                        f"expected {expected}")

        # Headers presented together on two ports can be taken in either order, so at the header the meeting
        # is the cycle in which both are presented
        if edge == "header":
            return stale.presented - item.presented
        return stale_header - edge_cycle

    async def scenario(self):
        env = self.env
        self.watch_bursts()
        cocotb.start_soon(self.watch_results())
        for agent in env.accs:
            agent.hold = lambda job: True

        await self.flush_at(0, await self.held_tile(0, 0), "header")
        await self.flush_at(1, await self.held_tile(1, 1), "tlast")

        # The drivers and the port's backpressure move the meeting by a few cycles, so the planned offset is
        # corrected from what was seen until the stale header falls where it should
        distances = []
        number = 2
        for edge in ("header", "tlast"):
            for want in (-1, 0, 1):
                planned = want
                for _ in range(4):
                    tile = await self.held_tile(2, number % 4, number // 4 % 2, number // 8)
                    number += 1
                    seen = await self.stale_at(tile, edge, planned)
                    distances.append((edge, planned, seen))
                    if seen == want:
                        break
                    planned += want - seen
        env.log.info("stale result headers against the result edges (edge, planned, seen): %s", distances)
        for edge in ("header", "tlast"):
            for want in (-1, 0, 1):
                if not any(seen == want for kind, _, seen in distances if kind == edge):
                    env.model.error(f"no stale header {want} cycles from a result's {edge}, the case was not "
                                    f"reached")

        for agent in env.accs:
            agent.hold = None


# TAG RELEASES OF ONE CLASS IN ONE CYCLE
class TwoTagReleasesOneClass(DirectedFaultTest):
    """Class 1 may hold two tags. Its two tiles, held by accelerators 4 and 5, end missing together when
    acc_error rises on both in the same cycle, and both of their tags must come back: two more tiles of
    class 1 are admitted and a third is dropped at the tag limit."""

    settings = Settings(seed="two-releases", watchdog=60_000, memory_latency=(4, 30), result_latency=(4, 20))

    def configuration(self):
        classes, accs, streams = super().configuration()
        classes[1] = ClassConfig(tag_limit=2)
        return classes, accs, streams

    async def class_tile(self, tile_x, acc):
        env = self.env
        count = len(env.model.tiles)
        await env.send(0, tile_header(20, 0, tile_x, 0, length=300, model=acc, tile_class=1))
        await env.wait_for(lambda: len(env.model.tiles) > count and env.model.tiles[count].outcome is not None,
                           step=2)
        return env.model.tiles[count]

    async def scenario(self):
        env = self.env
        model = env.model
        for agent in env.accs:
            agent.hold = lambda job: True
        first = [await self.class_tile(column, acc) for column, acc in ((0, 4), (1, 5))]
        await env.wait_for(lambda: all(tile.acc is not None for tile in first), step=4)
        for acc in (4, 5):
            await env.accs[acc].quiesce()
        await RisingEdge(env.dut.clk)
        for acc in (4, 5):
            env.accs[acc].error_input.value = 1
        await ClockCycles(env.dut.clk, FLUSH_START_CYCLES + 4)
        for acc in (4, 5):
            env.accs[acc].thaw()
            await env.wait_for(lambda: env.accs[acc].reset_seen, step=1)
        await ClockCycles(env.dut.clk, 10)
        for acc in (4, 5):
            env.accs[acc].error_input.value = 0
        await env.wait_for(lambda: not env.accs[4].flushing and not env.accs[5].flushing, step=4)
        if any(tile.final != "missing" for tile in first):
            model.error(f"flushed tiles ended {[tile.final for tile in first]}")

        # Tags are released within 16 cycles after their tiles end
        await ClockCycles(env.dut.clk, 40)
        again = [await self.class_tile(column, acc) for column, acc in ((2, 4), (3, 5), (0, 6))]
        outcomes = [tile.outcome for tile in again]
        if outcomes != [ADMITTED, ADMITTED, "DROP_CLASS_LIMIT"]:
            model.error(f"class 1 tiles after both tags came back: {outcomes}")
        for agent in env.accs:
            agent.hold = None


# A LATER ACCELERATOR WITH THE SMALLER ESTIMATE
class LaterAcceleratorSmallerEstimate(DirectedFaultTest):
    """Stream 22 drops late heads. Model 7 runs on accelerator 7 alone, whose estimate is 100 cycles,
    while every other accelerator has 5,000, longer than the budget. The late time takes the smallest
    estimate over the enabled accelerators, so the tile is not late and is written. A tile of model 8,
    which no accelerator runs and every accelerator estimates at 5,000, is late at once and is dropped."""

    settings = Settings(seed="smaller-estimate", watchdog=60_000, memory_latency=(4, 30), result_latency=(4, 20))
    stream = 22

    def configuration(self):
        classes, accs, streams = super().configuration()
        for index, config in enumerate(accs):
            config.estimates = [0] * 16
            config.estimates[7] = 100 if index == 7 else 5000
            config.estimates[8] = 5000
        streams[self.stream] = plain_stream(self.stream, late_drop=True, budget=3000, grace=100)
        return classes, accs, streams

    async def scenario(self):
        env = self.env
        model = env.model
        names = ["LATE_DISPATCH", "LATE_DROP", "MISSING", "WRITTEN"]
        before = await env.counter_values(names)
        expected_before = {name: model.counters[name] for name in names}
        tiles = []
        for tile_x, tile_model in ((0, 7), (1, 8)):
            count = len(model.tiles)
            await env.send(0, tile_header(self.stream, 0, tile_x, 0, length=200, model=tile_model))
            await env.wait_for(lambda: len(model.tiles) > count and model.tiles[count].outcome is not None, step=2)
            tiles.append(model.tiles[count])
        for tile in tiles:
            if model.late_at_admission(tile):
                model.late_drop(tile)
        await env.wait_for(lambda: tiles[0].final is not None, step=8)
        await env.wait_for(lambda: env.memory.idle(), step=4)
        await ClockCycles(env.dut.clk, 100)
        seen = await self.counters_delta(before)
        expected = {name: model.counters[name] - expected_before[name] for name in names
                    if model.counters[name] != expected_before[name]}
        env.log.info("late times %s, counters moved by %s, expected %s",
                     [model.late_time(tile) for tile in tiles], seen, expected)
        if seen != expected:
            model.error(f"counters moved by {seen}, expected {expected}")
        if tiles[0].final != "written":
            model.error(f"the model 7 tile ended {tiles[0].final}, expected written")


# READ-ONLY AND UNUSED OFFSETS
class ReadOnlyAndUnusedWrites(TopTest):
    """All ones are written to every read-only register and every unused offset of the global block, the
    accelerator blocks, the counters, every stream block and the level blocks of four streams. Unused
    offsets answer PSLVERR to reads and writes, and no mapped register changes."""

    settings = Settings(seed="read-only", watchdog=400_000)
    level_streams = (0, 1, 30, 31)

    def configuration(self):
        classes, accs, _ = super().configuration()
        return classes, accs, streams_of(s1=plain_stream(1), s30=plain_stream(30))

    async def access(self, address, write, value=0):
        """One APB access with the bus lock held. Returns the read data and PSLVERR."""
        env = self.env
        dut = env.dut
        async with env.regs.lock:
            # The environment's APB master ends its access one edge after it returns the data
            while dut.psel.value == 1:
                await RisingEdge(dut.clk)
            _, data, error = await hand_access(env, address, write, value)
        return data, error

    def blocks(self):
        """Mapped offsets, read-only offsets and unused offsets of each block, by base address."""
        blocks = [(0x0000, range(0x00, 0x1C, 4), (0x00, 0x08, 0x18), range(0x1C, 0x40, 4))]
        blocks += [(reg_acc(index, 0), range(0x00, 0x14, 4), (0x10,), range(0x14, 0x20, 4))
                   for index in range(NUM_ACCS)]
        blocks += [(reg_counter(0), range(0, 4 * len(COUNTER_INDEX), 4), tuple(range(0, 4 * len(COUNTER_INDEX), 4)),
                    range(4 * len(COUNTER_INDEX), 0x100, 4))]
        blocks += [(reg_stream(index, 0), range(0x00, 0x28, 4), (0x1C, 0x24), range(0x28, 0x40, 4))
                   for index in range(NUM_STREAMS)]
        blocks += [(0x2000 + 256 * stream + 64 * level, range(0x00, 0x20, 4), (0x1C,), range(0x20, 0x40, 4))
                   for stream in self.level_streams for level in range(4)]
        return blocks

    async def scenario(self):
        env = self.env
        model = env.model
        checked = 0
        for base, mapped, read_only, unused in self.blocks():
            before = {offset: (await self.access(base + offset, False))[0] for offset in mapped}
            for offset in read_only:
                await self.access(base + offset, True, 0xFFFF_FFFF)
            for offset in unused:
                _, write_error = await self.access(base + offset, True, 0xFFFF_FFFF)
                data, read_error = await self.access(base + offset, False)
                if not write_error or not read_error:
                    model.error(f"unused offset {base + offset:#x}: PSLVERR {write_error} on the write and "
                                f"{read_error} on the read")
                checked += 1
            after = {offset: (await self.access(base + offset, False))[0] for offset in mapped}
            for offset in mapped:
                if base + offset == REG_NOW:
                    if after[offset] == before[offset]:
                        model.error("NOW stopped after a write of all ones")
                elif after[offset] != before[offset]:
                    model.error(f"register {base + offset:#x} read {before[offset]:#x}, then {after[offset]:#x} "
                                f"after writes to read-only and unused offsets")
        env.log.info("%d unused offsets and the read-only registers of %d blocks written", checked,
                     len(self.blocks()))


# HEADS OF A CLOSED FRAME
# Cycles after its event by which a counter read includes it
COUNTER_CYCLES = 24

# A write of RING_READ takes effect within two cycles after its access, and a read samples in its second cycle
REGISTER_CYCLES = 4

# Testbench bound on the head drops after a close, which the specification leaves open
HEAD_DROP_CYCLES = 2000

# A head may still be dispatched by a decision whose turn is up to 16 cycles after its frame's close. The ten
# cycles of the decision, the start of the packet with nothing queued ahead of it and the record's NOW
# tolerance come on top.
CLOSE_DISPATCH_CYCLES = 16
DECISION_CYCLES = 10
COMMIT_TO_HEADER_CYCLES = 8
NOW_TOLERANCE = 4
HEADER_AFTER_CLOSE = CLOSE_DISPATCH_CYCLES + DECISION_CYCLES + COMMIT_TO_HEADER_CYCLES + NOW_TOLERANCE


async def wait_until(env, condition, cycles, step=8):
    """Waits for a condition at most the given number of cycles. Returns whether it held."""
    end = env.cycle() + cycles
    while not condition():
        if env.cycle() >= end:
            return False
        await ClockCycles(env.dut.clk, step)
    return True


def record_of(env, stream, frame):
    return next((fields for number, fields in env.model.records if number == stream and fields["frame"] == frame),
                None)


def record_of_index(env, stream, frame):
    records = [fields["frame"] for number, fields in env.model.records if number == stream]
    return records.index(frame)


class ClosedFrameHeads(TopTest):
    """Frame 0 of stream 3 holds tiles of model 5, which no enabled accelerator runs, as heads when it closes at
    its deadline. Software moves RING_READ past its record at once. Frame 1's tiles of model 1 follow them on the
    same ready list, and frame 2 repeats frame 0 once class 0 should hold nothing."""

    settings = Settings(seed="closed-heads", watchdog=50_000, memory_latency=(4, 30))
    stream = 3
    blocked_model = 5
    served_model = 1
    served_tiles = 10
    served_length = 256

    def blocked_tiles(self, rng):
        """(tile_x, tile_y, length) of the heads left when the frame closes."""
        return [(tile_x, 0, 1280) for tile_x in range(30)]

    def configuration(self):
        self.blocked = self.blocked_tiles(random.Random(self.settings.seed))
        self.blocked_cells = sum(tile_cells(length) for _, _, length in self.blocked)

        # Class 0 can hold exactly the frame's heads, so a cell or tag not given back refuses a tile of frame 2
        classes = [ClassConfig(limit=self.blocked_cells, tag_limit=len(self.blocked))]
        classes += [ClassConfig() for _ in range(3)]
        accs = [AccConfig(affinity=1 << self.served_model, jobs=16, cells=4096)]
        accs += [AccConfig(enable=False) for _ in range(NUM_ACCS - 1)]
        stream = plain_stream(self.stream, frame_width=64, frame_height=64, tile_width=2, tile_height=2,
                              bytes_per_pixel=1, max_payload=4096, budget=4000, grace=100)
        return classes, accs, streams_of(s3=stream)

    async def send_blocked(self, frame):
        for number, (tile_x, tile_y, length) in enumerate(self.blocked):
            await self.env.send(number % 4, tile_header(self.stream, frame, tile_x, tile_y, length=length,
                                                        model=self.blocked_model))
        await self.env.wait_ingress_idle()

    async def counters(self, names):
        await ClockCycles(self.env.dut.clk, COUNTER_CYCLES)
        return {name: await read_counter(self.env, name) for name in names}

    async def close_and_free(self, frame, missing_before):
        """Waits for the frame's record, moves RING_READ past it at once, and follows the heads and the context."""
        env = self.env
        model = env.model
        heads = len(self.blocked)
        await env.wait_for(lambda: record_of(env, self.stream, frame) is not None, step=4)
        record = record_of(env, self.stream, frame)
        expected = model.streams[self.stream].expected_tiles()
        if (record["reason"], record["written"], record["missing"], record["expected"]) != (1, 0, expected, expected):
            model.error(f"frame {frame}: record {record['reason']}, {record['written']} written, {record['missing']} "
                        f"missing of {record['expected']}, expected a deadline close with every tile missing")
        index = record_of_index(env, self.stream, frame)
        await env.regs.write(reg_stream(self.stream, RING_READ), index + 1)
        ring_read = env.cycle() + REGISTER_CYCLES

        # The context is back at the latest once every head is dropped
        context = 1 << (16 + frame % 4)
        dropped_by = None
        returned = False
        while not returned:
            start = env.cycle()
            status = await env.regs.read(reg_stream(self.stream, STREAM_STATUS))
            if not status & context:
                returned = True
                break
            dropped = await read_counter(env, "MISSING") - missing_before
            if dropped >= heads and dropped_by is None:
                dropped_by = env.cycle()
            if dropped_by is not None and start > max(dropped_by, ring_read) + CONTEXT_RETURN_CYCLES + REGISTER_CYCLES:
                model.error(f"frame {frame}: context still held {start - max(dropped_by, ring_read)} cycles after "
                            f"RING_READ passed its record and every head was dropped")
                break
            if start > ring_read + HEAD_DROP_CYCLES:
                model.error(f"frame {frame}: {dropped} of {heads} heads dropped and the context held "
                            f"{start - ring_read} cycles after RING_READ passed the record")
                break
            await ClockCycles(env.dut.clk, 8)
        if returned:
            returned_at = env.cycle()
            dropped = (await self.counters(["MISSING"]))["MISSING"] - missing_before
            env.log.info("frame %d: context returned %d cycles after RING_READ passed the record, %d of %d heads "
                         "dropped", frame, returned_at - ring_read, dropped, heads)

        # Every head ends missing once, whatever the context did
        end = env.cycle() + HEAD_DROP_CYCLES
        while dropped < heads and env.cycle() < end:
            await ClockCycles(env.dut.clk, 64)
            dropped = await read_counter(env, "MISSING") - missing_before
        if dropped != heads:
            model.error(f"frame {frame}: MISSING moved by {dropped} for {heads} heads, {HEAD_DROP_CYCLES} cycles "
                        f"after the context check")
        for released in model.release(self.stream, index + 1):
            env.surface.release(self.stream, released % 4)
        return dropped

    async def scenario(self):
        env = self.env
        model = env.model
        heads = len(self.blocked)
        env.software.consume[self.stream] = False

        # Frame 0 fills class 0 to its limits
        await self.send_blocked(0)
        values = await self.counters(["ADMIT_TILES0", "ADMIT_CELLS0", "DROP_CLASS_LIMIT", "DROP_NO_ROOM"])
        if values != {"ADMIT_TILES0": heads, "ADMIT_CELLS0": self.blocked_cells, "DROP_CLASS_LIMIT": 0,
                      "DROP_NO_ROOM": 0}:
            model.error(f"frame 0 admission: {values}, expected {heads} tiles and {self.blocked_cells} cells")

        # Deadline close with every head queued
        dropped = await self.close_and_free(0, 0)
        env.log.info("frame 0: %d of %d heads dropped", dropped, heads)
        if dropped != heads:
            raise AssertionError(f"frame 0: {dropped} of {heads} heads of the closed frame dropped, "
                                 f"{len(model.errors)} checks failed, first: {model.errors[0]}")

        # Frame 1 goes to accelerator 0 through the same ready list
        sent = env.cycle()
        for tile_x in range(self.served_tiles):
            await env.send(tile_x % 4, tile_header(self.stream, 1, tile_x, 1, length=self.served_length,
                                                   model=self.served_model))

        # The tiles reach the model as they are admitted, so the list is read again on every check
        def all_written():
            served = tiles_of(env, stream=self.stream, frame=1)
            return len(served) == self.served_tiles and all(
                env.invariants.tiles.get(tile.uid) is not None
                and env.invariants.tiles[tile.uid].written_cycle is not None for tile in served)

        done = await wait_until(env, all_written, 3000)
        if not done:
            served = tiles_of(env, stream=self.stream, frame=1)
            dispatched = sum(1 for tile in served if tile.dispatch_cycle is not None)
            raise AssertionError(f"frame 1: {dispatched} of {self.served_tiles} tiles dispatched "
                                 f"{env.cycle() - sent} cycles after they were sent behind the dropped heads")
        env.log.info("frame 1: %d tiles written by %d cycles after they were sent", self.served_tiles,
                     env.cycle() - sent)

        # Class 0 takes a whole frame again and not one cell more
        await ClockCycles(env.dut.clk, 32)
        before = await self.counters(["ADMIT_TILES0", "DROP_CLASS_LIMIT"])
        await self.send_blocked(2)
        await env.send(0, tile_header(self.stream, 2, 0, 2, length=64, model=self.blocked_model))
        await env.wait_ingress_idle()
        after = await self.counters(["ADMIT_TILES0", "DROP_CLASS_LIMIT"])
        delta = {name: after[name] - before[name] for name in after}
        if delta != {"ADMIT_TILES0": heads, "DROP_CLASS_LIMIT": 1}:
            model.error(f"frame 2 on an idle class 0: {delta}, expected {heads} admitted and the extra tile dropped "
                        f"at the class limit")

        # Frame 1 records its ten tiles, frame 2 closes like frame 0
        await env.wait_for(lambda: record_of(env, self.stream, 1) is not None, step=16)
        record = record_of(env, self.stream, 1)
        if (record["written"], record["missing"]) != (self.served_tiles, record["expected"] - self.served_tiles):
            model.error(f"frame 1: {record['written']} written and {record['missing']} missing, expected "
                        f"{self.served_tiles} written")
        await env.software.free(self.stream, 2)
        dropped = await self.close_and_free(2, heads)
        env.log.info("frame 2: %d of %d heads dropped", dropped, heads)
        env.software.consume[self.stream] = True


class ClosedFrameOneCellHeads(ClosedFrameHeads):
    """33 heads of one cell each, on two rows of the grid."""

    settings = Settings(seed="closed-heads-small", watchdog=50_000, memory_latency=(4, 30))
    served_length = 64              # frame 1 must fit the class limit of 33 cells

    def blocked_tiles(self, rng):
        return [(tile_x, 0, 64) for tile_x in range(32)] + [(0, 1, 64)]


class ClosedFrameLargeHeads(ClosedFrameHeads):
    """30 heads of 31 to 60 cells."""

    settings = Settings(seed="closed-heads-large", watchdog=50_000, memory_latency=(4, 30))

    def blocked_tiles(self, rng):
        return [(tile_x, 0, rng.randint(30 * 64 + 1, 60 * 64)) for tile_x in range(30)]


class ClosedFrameHeadsOneJob(TopTest):
    """Two streams send a whole frame of 16 to 32 cell tiles at once to one accelerator that takes one job at a
    time and answers 200 to 300 cycles after each tile, so most heads are still queued when their frames close.
    Each stream then sends a few tiles of frame 1, which must be served."""

    settings = Settings(seed="closed-heads-one-job", watchdog=150_000, memory_latency=(4, 30),
                        result_latency=(200, 300))
    stream_count = 2
    budget = 3000
    grace = 200
    lengths = (1024, 2048)                           # two streams drop small heads before the context returns
    later_tiles = 4                                  # frame 1 tiles over all streams, one job at a time

    def configuration(self):
        classes, _, _ = super().configuration()
        accs = [AccConfig(jobs=1, cells=4096)] + [AccConfig(enable=False) for _ in range(NUM_ACCS - 1)]
        rng = random.Random(self.settings.seed)
        self.streams = sorted(rng.sample(range(NUM_STREAMS), self.stream_count))
        streams = [None] * NUM_STREAMS
        for stream in self.streams:
            streams[stream] = plain_stream(stream, frame_width=128, frame_height=48, budget=self.budget,
                                           grace=self.grace)
        return classes, accs, streams

    def hold(self, job):
        """Results are held from just before their frame's close until its record, so that none is taken in the
        cycles where the close can go either way. The job credit still goes back when the result is due, so
        the accelerator keeps taking one tile at a time across the close."""
        frames = self.env.model.frames[job.header.stream]
        state = frames.frames.get(job.header.frame)
        if state is None or state.status != OPEN:
            return False
        close = state.opened_after + self.budget + self.grace
        return self.env.cycle() >= close - 16

    def note_deadlines(self, frame):
        """Every accelerator has a zero estimate, so a head's late time is its deadline."""
        for stream in self.streams:
            state = self.env.model.frames[stream].frames.get(frame)
            if state is not None:
                self.deadlines[(stream, frame)] = state.opened_after + self.budget

    async def scenario(self):
        env = self.env
        model = env.model
        rng = env.rng
        env.accs[0].hold = self.hold
        env.accs[0].early_job_credit = True

        # Whole frame 0 of every stream at once
        headers = []
        for stream in self.streams:
            for _, tile_x, tile_y in model.streams[stream].tiles():
                headers.append(tile_header(stream, 0, tile_x, tile_y, length=rng.randint(*self.lengths)))
        rng.shuffle(headers)
        for header in headers:
            await env.send(rng.randrange(4), header)
        await env.wait_ingress_idle()
        self.deadlines = {}
        self.note_deadlines(0)

        # Frame 1 of each stream after its frame 0 record
        await env.wait_for(lambda: all(record_of(env, stream, 0) for stream in self.streams), step=16)
        closes = {stream: record_of(env, stream, 0)["now"] for stream in self.streams}
        per_stream = max(1, self.later_tiles // self.stream_count)
        for number in range(per_stream):
            for stream in self.streams:
                await env.send(rng.randrange(4), tile_header(stream, 1, number, 0, length=rng.randint(*self.lengths)))
        await env.wait_ingress_idle()
        self.note_deadlines(1)
        finished = await wait_until(env, lambda: all(record_of(env, stream, 1) for stream in self.streams),
                                    self.budget + self.grace + 1000, step=16)

        # No head of a closed frame leaves past the allowance
        stale = []
        for tile in model.tiles:
            header = tile.header
            if header.frame == 0 and header.stream in closes and tile.dispatch_cycle is not None:
                after = tile.dispatch_cycle - closes[header.stream]
                if after > HEADER_AFTER_CLOSE:
                    stale.append((after, header.stream, header.tile_x, header.tile_y, tile.result))
        stale.sort()
        late = sum(1 for entry in stale if entry[4] == "late")
        early = sum(1 for tile in model.tiles if tile.header.frame == 0 and tile.dispatch_cycle is not None) - len(stale)
        env.log.info("frame 0: %d tiles presented by %d cycles after the close, %d later", early, HEADER_AFTER_CLOSE,
                     len(stale))
        if stale:
            model.error(f"{len(stale)} tiles of closed frames presented {stale[0][0]} to {stale[-1][0]} cycles after "
                        f"the close (at most {HEADER_AFTER_CLOSE}), {late} of their results refused as LATE_RESULT, "
                        f"first (cycles, stream, x, y, result) {stale[:3]}")

        # Frame 1 is served
        served = []
        for stream in self.streams:
            record = record_of(env, stream, 1)
            served.append((stream, None if record is None else record["written"]))
        if not finished or any(written != per_stream for _, written in served):
            model.error(f"frame 1 records {self.budget + self.grace + 1000} cycles after its {per_stream} tiles per "
                        f"stream were sent: (stream, written) {served}")
        if model.errors:
            raise AssertionError(f"{len(model.errors)} checks failed, first: {model.errors[0]}")
        await env.wait_quiet()
        await self.settle_late_dispatch()

    async def settle_late_dispatch(self):
        """LATE_DISPATCH counts the heads found late in their decision. A header well past the late time was
        surely late, and one before it surely not, so the count must lie between the two."""
        env = self.env
        model = env.model
        surely = possibly = 0
        for tile in model.tiles:
            if tile.dispatch_cycle is None:
                continue
            late_time = self.deadlines[(tile.header.stream, tile.header.frame)]
            surely += tile.dispatch_cycle > late_time + DECISION_CYCLES + COMMIT_TO_HEADER_CYCLES + NOW_TOLERANCE
            possibly += tile.dispatch_cycle > late_time - NOW_TOLERANCE
        await ClockCycles(env.dut.clk, COUNTER_CYCLES)
        count = await read_counter(env, "LATE_DISPATCH")
        env.log.info("LATE_DISPATCH %d, %d to %d tiles presented past their late time", count, surely, possibly)
        if not surely <= count <= possibly:
            model.error(f"LATE_DISPATCH {count}, expected {surely} to {possibly}")
        model.counters["LATE_DISPATCH"] = count


class ClosedFrameHeadsOneJobFour(ClosedFrameHeadsOneJob):
    """Four streams of tiles of 16 to 256 bytes."""

    settings = Settings(seed="closed-heads-one-job-4", watchdog=150_000, memory_latency=(4, 30),
                        result_latency=(200, 300))
    stream_count = 4
    lengths = (16, 256)
    later_tiles = 8


class ClosedFrameHeadsOneJobSix(ClosedFrameHeadsOneJob):
    """Six streams of tiles of 16 to 256 bytes."""

    settings = Settings(seed="closed-heads-one-job-6", watchdog=150_000, memory_latency=(4, 30),
                        result_latency=(200, 300))
    stream_count = 6
    lengths = (16, 256)
    later_tiles = 8


# CONTEXT RETURN WITH HEADS OF THE FRAME QUEUED
# A write of RING_READ takes effect within two cycles after its access completes
WRITE_EFFECT_CYCLES = 2

# Frame 4's tile follows the RING_READ write by this many cycles, past the context's return
FRAME_AHEAD_CYCLES = 173


class QueuedHeadsContext(TopTest):
    """Base of the context return cases: frame 0 of stream 3 leaves 24 to 40 heads of 8 to 30 cells queued when
    it closes at its deadline, and software moves RING_READ past its record at once."""

    stream = 3
    blocked_model = 5
    served_model = 1
    head_model = blocked_model
    served_enabled = True
    budget = 4000
    grace = 100
    frame_three_delay = 1000        # frame 3 closes well after the heads of frame 0 are dropped

    def configuration(self):
        rng = random.Random(self.settings.seed)
        self.heads = []
        for index in range(rng.randint(24, 40)):
            cells = rng.randint(8, 30)
            self.heads.append((index % 32, index // 32, 64 * cells - rng.randrange(64)))
        self.head_cells = sum(tile_cells(length) for _, _, length in self.heads)

        # Class 0 holds the heads and nothing else, so a cell or tag not freed refuses a later tile
        classes = [ClassConfig(limit=self.head_cells, tag_limit=len(self.heads))]
        classes += [ClassConfig() for _ in range(3)]
        accs = [AccConfig(enable=self.served_enabled, affinity=1 << self.served_model, jobs=16, cells=4096)]
        accs += [AccConfig(enable=False) for _ in range(NUM_ACCS - 1)]
        stream = plain_stream(self.stream, frame_width=64, frame_height=64, tile_width=2, tile_height=2,
                              bytes_per_pixel=1, max_payload=4096, budget=self.budget, grace=self.grace)
        return classes, accs, streams_of(s3=stream)

    async def counters(self, names):
        await ClockCycles(self.env.dut.clk, COUNTER_CYCLES)
        return {name: await read_counter(self.env, name) for name in names}

    async def send_heads(self, frame, model):
        for number, (tile_x, tile_y, length) in enumerate(self.heads):
            await self.env.send(number % 4, tile_header(self.stream, frame, tile_x, tile_y, length=length,
                                                        model=model))
        await self.env.wait_ingress_idle()

    async def open_frames(self):
        """Frame 0's heads, then a tile of frame 3 that opens frames 1 to 3."""
        env = self.env
        heads = len(self.heads)
        env.software.consume[self.stream] = False
        await self.send_heads(0, self.head_model)
        values = await self.counters(["ADMIT_TILES0", "ADMIT_CELLS0"])
        if values != {"ADMIT_TILES0": heads, "ADMIT_CELLS0": self.head_cells}:
            env.model.error(f"frame 0 admission: {values}, expected {heads} tiles and {self.head_cells} cells")
        await ClockCycles(env.dut.clk, self.frame_three_delay)
        await env.send(0, tile_header(self.stream, 3, 0, 31, length=64, tile_class=1, model=self.served_model))
        await env.wait_ingress_idle()

    async def watch_context(self, frame, effect):
        """Polls STREAM_STATUS until frame's context is back. Returns the start of the last read that showed it
        held and of the first that did not, or None for a context never seen back."""
        env = self.env
        context = 1 << (16 + frame % 4)
        held_until = None
        while env.cycle() < effect + HEAD_DROP_CYCLES:
            start = env.cycle()
            status = await env.regs.read(reg_stream(self.stream, STREAM_STATUS))

            # A later frame can take the context again, so the oldest held frame tells the return too
            if not status & context or status & 0xFFFF != frame:
                return held_until, start
            held_until = start
            await ClockCycles(env.dut.clk, 4)
        return held_until, None

    async def pass_record(self, frame):
        """Waits for the frame's deadline record and moves RING_READ past it. Returns the cycle by which the
        write has taken effect and the task that follows the context."""
        env = self.env
        model = env.model
        await env.wait_for(lambda: record_of(env, self.stream, frame) is not None, step=4)
        record = record_of(env, self.stream, frame)
        expected = model.streams[self.stream].expected_tiles()
        if (record["reason"], record["written"], record["missing"]) != (1, 0, expected):
            model.error(f"frame {frame}: record reason {record['reason']}, {record['written']} written and "
                        f"{record['missing']} missing, expected a deadline close with all {expected} missing")
        self.record_index = record_of_index(env, self.stream, frame)
        await env.regs.write(reg_stream(self.stream, RING_READ), self.record_index + 1)
        self.written_at = env.cycle()
        effect = self.written_at + WRITE_EFFECT_CYCLES
        return effect, cocotb.start_soon(self.watch_context(frame, effect))

    def release_in_model(self):
        env = self.env
        for frame in env.model.release(self.stream, self.record_index + 1):
            env.surface.release(self.stream, frame % 4)

    async def check_return(self, frame, effect, watcher):
        env = self.env
        held_until, back = await watcher
        if back is None:
            env.model.error(f"frame {frame}: context still held {HEAD_DROP_CYCLES} cycles after RING_READ passed "
                            f"its record (written at {self.written_at})")
        elif held_until is not None and held_until > effect + CONTEXT_RETURN_CYCLES:
            env.model.error(f"frame {frame}: STREAM_STATUS read at {held_until} shows the context held "
                            f"{held_until - effect} cycles after RING_READ passed its record at {effect}, back by "
                            f"{back - effect}, allowed {CONTEXT_RETURN_CYCLES}")
        else:
            env.log.info("frame %d: context back %s cycles after RING_READ passed its record", frame,
                         None if back is None else back - effect)

    async def heads_dropped(self, frame=0, missing_before=0):
        """Waits until MISSING has counted every head, then checks that it counts each once."""
        env = self.env
        heads = len(self.heads)
        since = env.cycle()
        end = since + HEAD_DROP_CYCLES
        dropped = await read_counter(env, "MISSING") - missing_before
        while dropped < heads and env.cycle() < end:
            await ClockCycles(env.dut.clk, 32)
            dropped = await read_counter(env, "MISSING") - missing_before
        await ClockCycles(env.dut.clk, 64)
        dropped = (await self.counters(["MISSING"]))["MISSING"] - missing_before
        if dropped != heads:
            env.model.error(f"MISSING moved by {dropped} for {heads} heads of frame {frame}, {env.cycle() - since} "
                            f"cycles after its record")
        return dropped

    def stop(self, text):
        """The fabric dropped a tile that the model admitted, so no end of the test can be waited for."""
        errors = self.env.model.errors
        self.env.model.error(text)
        raise AssertionError(f"{len(errors)} checks failed, first: {errors[0]}")


class ContextReturnWithQueuedHeads(QueuedHeadsContext):
    """Frame 0's heads of model 5 are still queued when RING_READ passes its record. Its context returns within
    160 cycles, a frame 4 tile 173 cycles later is admitted, a late frame 0 tile is too old, and every head is
    dropped once with its cells and tag freed."""

    settings = Settings(seed="context-return", watchdog=30_000, memory_latency=(4, 30))

    async def scenario(self):
        env = self.env
        model = env.model
        heads = len(self.heads)
        await self.open_frames()
        effect, watcher = await self.pass_record(0)

        # Frame 4 in context 0 and a late tile of frame 0, both of class 1
        await ClockCycles(env.dut.clk, max(1, self.written_at + FRAME_AHEAD_CYCLES - env.cycle()))
        self.release_in_model()
        await env.send(1, tile_header(self.stream, 4, 1, 31, length=64, tile_class=1, model=self.served_model))
        await env.send(2, tile_header(self.stream, 0, 2, 31, length=64, tile_class=1, model=self.served_model))
        queued = heads - await read_counter(env, "MISSING")
        await env.wait_ingress_idle()
        ahead, late = tiles_of(env, stream=self.stream, frame=4)[0], tiles_of(env, stream=self.stream, frame=0)[-1]
        env.log.info("frame 4 tile taken at %d, %d cycles after RING_READ passed the record, %d of %d heads queued",
                     ahead.header_cycle, ahead.header_cycle - effect, queued, heads)
        await self.check_return(0, effect, watcher)
        names = ["ADMIT_TILES1", "DROP_FRAME_OLD", "DROP_FRAME_AHEAD", "DROP_FRAME_CLOSED"]
        values = await self.counters(names)
        if values["DROP_FRAME_OLD"] != 1 or values["DROP_FRAME_CLOSED"]:
            model.error(f"frame 0 tile taken at {late.header_cycle}, after its context returned: {values}, "
                        f"expected DROP_FRAME_OLD")
        if values["ADMIT_TILES1"] != 2 or values["DROP_FRAME_AHEAD"]:
            self.stop(f"frame 4 tile taken at {ahead.header_cycle}, {ahead.header_cycle - effect} cycles after "
                      f"RING_READ passed frame 0's record with {queued} of {heads} heads queued: {values}, "
                      f"expected it admitted")

        # Every head dropped once, and class 0 takes a whole set of heads again and not one cell more
        await self.heads_dropped()
        before = await self.counters(["ADMIT_TILES0", "DROP_CLASS_LIMIT"])
        await self.send_heads(4, self.blocked_model)
        await env.send(0, tile_header(self.stream, 4, 0, 30, length=64, model=self.blocked_model))
        await env.wait_ingress_idle()
        after = await self.counters(["ADMIT_TILES0", "DROP_CLASS_LIMIT"])
        delta = {name: after[name] - before[name] for name in after}
        if delta != {"ADMIT_TILES0": heads, "DROP_CLASS_LIMIT": 1}:
            model.error(f"class 0 after the heads of frame 0 were dropped: {delta}, expected {heads} tiles admitted "
                        f"and one more refused at the class limit")
        env.software.consume[self.stream] = True
        await env.software.free(self.stream, model.frames[self.stream].ring_write)

        # The model drops heads at the record, the fabric some cycles later, so frame 4's are waited for here
        await env.wait_for(lambda: record_of(env, self.stream, 4) is not None, step=32)
        await self.heads_dropped(4, heads)


class ContextReopenedWithQueuedHeads(QueuedHeadsContext):
    """Frame 0's heads of model 1 wait while accelerator 0 is disabled. Frame 4 takes context 0 again, then
    accelerator 0 is enabled: the heads of frame 0 are dropped and never sent, and frame 4's record counts only
    its own tiles."""

    settings = Settings(seed="context-reopened", watchdog=30_000, memory_latency=(4, 30))
    head_model = QueuedHeadsContext.served_model
    served_enabled = False
    frame_four = [(tile_x, 30) for tile_x in range(4)]

    async def scenario(self):
        env = self.env
        model = env.model
        heads = len(self.heads)
        await self.open_frames()
        effect, watcher = await self.pass_record(0)

        # Frame 4 takes context 0 while heads of frame 0 may still be queued
        await ClockCycles(env.dut.clk, max(1, self.written_at + FRAME_AHEAD_CYCLES - env.cycle()))
        self.release_in_model()
        for port, (tile_x, tile_y) in enumerate(self.frame_four):
            await env.send(port, tile_header(self.stream, 4, tile_x, tile_y, length=100, tile_class=1,
                                             model=self.served_model))
        queued = heads - await read_counter(env, "MISSING")
        await env.wait_ingress_idle()
        first = tiles_of(env, stream=self.stream, frame=4)[0]
        await self.check_return(0, effect, watcher)
        values = await self.counters(["ADMIT_TILES1", "DROP_FRAME_AHEAD"])
        if values != {"ADMIT_TILES1": 1 + len(self.frame_four), "DROP_FRAME_AHEAD": 0}:
            self.stop(f"frame 4 tiles taken from {first.header_cycle}, {first.header_cycle - effect} cycles after "
                      f"RING_READ passed frame 0's record with {queued} of {heads} heads queued: {values}, "
                      f"expected all admitted")
        model.accs[0].enable = True
        await env.regs.write(reg_acc(0, ACC_CTRL), 1)
        enabled = env.cycle()
        await env.wait_accelerators([0])
        queued_at_enable = heads - await read_counter(env, "MISSING")
        env.log.info("frame 4 opened %d cycles after RING_READ passed the record, accelerator 0 enabled at %d "
                     "with %d and %d of %d heads queued", first.header_cycle - effect, enabled, queued,
                     queued_at_enable, heads)

        # The heads are dropped, frame 4's own tiles are written
        await self.heads_dropped()
        sent = [tile for tile in tiles_of(env, stream=self.stream, frame=0) if tile.dispatch_cycle is not None]
        if sent:
            model.error(f"{len(sent)} heads of frame 0 sent after frame 4 took their context, first to acc "
                        f"{sent[0].acc} at {sent[0].dispatch_cycle}")
        await env.wait_for(lambda: record_of(env, self.stream, 4) is not None, step=32)
        record = record_of(env, self.stream, 4)
        level = model.streams[self.stream].levels[0]
        own = {tile_y * level.tiles_x + tile_x for tile_x, tile_y in self.frame_four}
        counted = [tile_y * level.tiles_x + tile_x for tile_x, tile_y, _ in self.heads
                   if not record["bitmap"] >> (tile_y * level.tiles_x + tile_x) & 1]
        written = [index for index in own if not record["bitmap"] >> index & 1]
        if record["written"] != len(own) or counted or len(written) != len(own):
            model.error(f"frame 4 record: {record['written']} written, tiles of frame 0's heads {counted[:8]} and "
                        f"{len(written)} of its own {len(own)} tiles not missing")
        env.software.consume[self.stream] = True
        await env.software.free(self.stream, model.frames[self.stream].ring_write)


# A FRAME NUMBER OPENED AGAIN
# Cycles allowed for the tile of the frame opened again to be written once its head is free to go
REOPENED_WRITE_CYCLES = 3000

# STALE_RESULT and LATE_RESULT show a result within this many cycles of its header beat
RESULT_COUNTER_CYCLES = 40

# Software waits for the contexts however long the head drops take, because the bound on the return is the
# context return tests' to check
CONTEXT_WAIT_CYCLES = 10_000


class FrameNumberAgain(TopTest):
    """Base of the cases in which frame F of stream 3 closes at its deadline, software moves RING_READ past its
    record at once, and F opens again in the same context while tiles of the old F are still in the fabric."""

    stream = 3
    frame = 63941
    served_model = 1
    blocked_model = 5
    budget = 4000
    grace = 100
    head_length = 2432
    head_count = 35
    new_tile = (31, 31)

    def configuration(self):
        self.findings = []                  # outcome checks that failed
        accs = [AccConfig(affinity=1 << self.served_model, jobs=16, cells=4096)]
        accs += [AccConfig(enable=False) for _ in range(NUM_ACCS - 1)]
        self.config = plain_stream(self.stream, frame_width=64, frame_height=64, tile_width=2, tile_height=2,
                                   bytes_per_pixel=1, max_payload=4096, budget=self.budget, grace=self.grace)
        return [ClassConfig() for _ in range(4)], accs, streams_of(s3=self.config)

    async def counters(self, names):
        await ClockCycles(self.env.dut.clk, COUNTER_CYCLES)
        return {name: await read_counter(self.env, name) for name in names}

    async def send_tiles(self, frame, places, model, length):
        """Tiles of one frame spread over the four ports. Returns them once every one is admitted."""
        env = self.env
        count = len(env.model.tiles)
        for number, (tile_x, tile_y) in enumerate(places):
            await env.send(number % 4, tile_header(self.stream, frame, tile_x, tile_y, length=length, model=model))
        await env.wait_ingress_idle()
        tiles = env.model.tiles[count:]
        refused = [(tile.header.tile_x, tile.header.tile_y, tile.outcome) for tile in tiles
                   if tile.outcome != ADMITTED]
        if refused or len(tiles) != len(places):
            self.stop(f"frame {frame:#x}: {len(tiles)} of {len(places)} tiles seen, refused {refused[:4]}")
        return tiles

    def head_places(self):
        return [(index % 32, index // 32) for index in range(self.head_count)]

    async def queue_closed_heads(self):
        """Sends the heads of the blocked model to self.frame, then closes and returns the frame with every
        tile missing. Returns the heads, still queued."""
        env = self.env
        old = await self.send_tiles(self.frame, self.head_places(), self.blocked_model, self.head_length)
        env.log.info("frame %#x: %d heads admitted by %d", self.frame, self.head_count, env.cycle())
        record = await self.close_and_return(self.frame)
        if (record["written"], record["missing"]) != (0, record["expected"]):
            env.model.error(f"frame {self.frame:#x}: {record['written']} written, {record['missing']} missing, "
                            f"expected every tile missing")
        return old

    async def close_and_return(self, frame):
        """Waits for the frame's deadline record, moves RING_READ past it and polls STREAM_STATUS until no
        context is held. Returns the record."""
        env = self.env
        model = env.model
        count = len(records_of(env, self.stream))
        await env.wait_for(lambda: len(records_of(env, self.stream)) > count, step=4)
        record = records_of(env, self.stream)[count]
        if record["frame"] != frame or record["reason"] != 1:
            model.error(f"record {count}: frame {record['frame']:#x} reason {record['reason']}, expected the "
                        f"deadline close of frame {frame:#x}")
        ring_read = model.frames[self.stream].ring_write
        await env.regs.write(reg_stream(self.stream, RING_READ), ring_read)
        written_at = env.cycle()
        while True:
            status = await env.regs.read(reg_stream(self.stream, STREAM_STATUS))
            if not status >> 16 & 0xF:
                break
            if env.cycle() > written_at + CONTEXT_WAIT_CYCLES:
                self.stop(f"frame {frame:#x}: STREAM_STATUS {status:#x} {CONTEXT_WAIT_CYCLES} cycles after "
                          f"RING_READ passed its record")
            await ClockCycles(env.dut.clk, 4)
        for released in model.release(self.stream, ring_read):
            env.surface.release(self.stream, released % 4)
        env.log.info("frame %#x: no context held %d cycles after RING_READ passed its record", frame,
                     env.cycle() - written_at)
        return record

    async def enable_again(self):
        """Clears ENABLE, writes the stream's registers again and sets ENABLE."""
        env = self.env
        disabled = dataclasses.replace(self.config, enable=False)
        await env.regs.write(reg_stream(self.stream, STREAM_CTRL), disabled.ctrl_word())
        env.model.set_stream(self.stream, disabled)
        await env.program_stream(self.stream, self.config)

        # The environment's record order check follows the last record of the stream and is not told of the
        # enable, after which any frame number may come next
        env.invariants.last_record[self.stream] = None

    def core_rows(self, tile):
        level = self.config.levels[0]
        origin_x, origin_y, width, height = level.core(tile.header.tile_x, tile.header.tile_y)
        base = level.surface + (tile.header.frame % 4) * level.buffer_pitch
        bytes_per_pixel = self.config.bytes_per_pixel
        return [(base + (origin_y + row) * level.stride + origin_x * bytes_per_pixel, width * bytes_per_pixel)
                for row in range(height)]

    def snapshot(self, tiles):
        return {(tile.uid, address): self.env.memory.read(address, length)
                for tile in tiles for address, length in self.core_rows(tile)}

    def check_untouched(self, snapshot, what):
        changed = sorted({uid for (uid, address), data in snapshot.items()
                          if self.env.memory.read(address, len(data)) != data})
        if changed:
            tiles = [(self.env.model.tiles[uid].header.tile_x, self.env.model.tiles[uid].header.tile_y)
                     for uid in changed]
            self.finding(f"{what}: surface rows of {len(changed)} tiles written, first {tiles[:4]}")

    def written_at(self, tile):
        entry = self.env.invariants.tiles.get(tile.uid)
        return None if entry is None else entry.written_cycle

    async def check_new_frame(self, new, old_indexes, records, may_miss=False):
        """The tile of the frame opened again is written, and the frame's record, the one after the given count
        of records, counts it alone. With may_miss the tile can instead end missing at its frame's deadline,
        when the old heads in front of it are dropped only after that."""
        env = self.env
        model = env.model
        if may_miss:
            await env.wait_for(lambda: len(records_of(env, self.stream)) > records, step=32)
            written = self.written_at(new) is not None
            if written:
                check_readback(env, new, f"frame {self.frame:#x} opened again, tile {self.new_tile}")
            elif new.dispatch_cycle is not None:
                self.finding(f"frame {self.frame:#x} opened again: its tile {self.new_tile} sent at "
                             f"{new.dispatch_cycle} and not written by its frame's record")
        elif not await wait_until(env, lambda: self.written_at(new) is not None, REOPENED_WRITE_CYCLES):
            written = False
            self.finding(f"frame {self.frame:#x} opened again: its tile {self.new_tile} not written "
                         f"{REOPENED_WRITE_CYCLES} cycles after its head was free to go, dispatched at "
                         f"{new.dispatch_cycle}")
        else:
            written = True
            check_readback(env, new, f"frame {self.frame:#x} opened again, tile {self.new_tile}")
        await env.wait_for(lambda: len(records_of(env, self.stream)) > records, step=32)
        record = records_of(env, self.stream)[records]
        counted = [index for index in old_indexes if not record["bitmap"] >> index & 1]
        new_missing = bool(record["bitmap"] >> new.index & 1)
        if (record["frame"] != self.frame or record["written"] != int(written) or new_missing == written
                or (not written and record["reason"] != 1) or counted):
            self.finding(f"record of frame {record['frame']:#x} opened again: {record['written']} written, tile "
                         f"{new.index} {'missing' if record['bitmap'] >> new.index & 1 else 'written'}, tiles of the "
                         f"old frame counted written {counted[:8]}")

    def finding(self, text):
        self.env.model.error(text)
        self.findings.append(text)

    async def finish(self):
        """Frees the last record. A failed outcome check ends the test here, so that its own message is the one
        reported and not that of a monitor that saw the same fault first."""
        env = self.env
        if self.findings:
            raise AssertionError("; ".join(self.findings))
        env.software.consume[self.stream] = True
        await env.software.free(self.stream, env.model.frames[self.stream].ring_write)

    def stop(self, text):
        errors = self.env.model.errors
        self.env.model.error(text)
        raise AssertionError(f"{len(errors)} checks failed, first: {errors[0]}")


class HeadsOfFrameEnabledAgain(FrameNumberAgain):
    """35 heads of frame F of model 5, which no accelerator has loaded, are still queued when F's context
    returns. The stream is enabled again, its first tile opens F anew, and accelerator 0 then loads model 5. The
    old heads are dropped and counted missing once, never sent, and the new tile is written."""

    settings = Settings(seed="heads-enabled-again", watchdog=30_000, memory_latency=(4, 30))

    async def scenario(self):
        env = self.env
        model = env.model
        heads = self.head_count
        env.software.consume[self.stream] = False

        # Old F closes, its context returns and the stream is enabled again
        old = await self.queue_closed_heads()
        missing = await read_counter(env, "MISSING")
        await self.enable_again()
        enabled = env.cycle()

        # F opens again, then accelerator 0 loads model 5 too
        records = len(records_of(env, self.stream))
        new = (await self.send_tiles(self.frame, [self.new_tile], self.served_model, 256))[0]
        snapshot = self.snapshot(old)
        affinity = 1 << self.served_model | 1 << self.blocked_model
        model.accs[0].affinity = affinity
        await env.regs.write(reg_acc(0, ACC_AFFINITY), affinity)
        env.log.info("enabled again at %d with %d of %d heads queued, frame %#x opened again at %d, "
                     "ACC_AFFINITY %#x at %d", enabled, heads - missing, heads, self.frame, new.header_cycle,
                     affinity, env.cycle())

        # No old head is sent, every one counts missing once, and the new tile is written
        await self.check_new_frame(new, [tile.index for tile in old], records)
        sent = [tile for tile in old if tile.dispatch_cycle is not None]
        if sent:
            self.finding(f"{len(sent)} heads of the old frame {self.frame:#x} sent to accelerator {sent[0].acc}, "
                         f"first tile ({sent[0].header.tile_x},{sent[0].header.tile_y}) at {sent[0].dispatch_cycle}, "
                         f"after the stream was enabled again at {enabled}")
        self.check_untouched(snapshot, f"heads of the old frame {self.frame:#x}")
        values = await self.counters(["MISSING", "WRITTEN", "LATE_RESULT"])
        if values != {"MISSING": heads, "WRITTEN": 1, "LATE_RESULT": 0}:
            self.finding(f"counters {values}, expected each of the {heads} old heads missing once and the new "
                         f"tile written")
        await self.finish()


class HeadsOfFrameAfterRestarts(FrameNumberAgain):
    """Heads of frame 2 of model 5 are still queued when frame 2's context returns. Tiles of frames 21848 and
    43694 then restart the window, each after the frame before has closed and returned, and a tile of frame 2
    restarts it once more and opens frame 2 anew. Accelerator 0 then loads model 5. The old heads are dropped
    and counted missing once, never sent, and the new tile is written."""

    settings = Settings(seed="heads-after-restarts", watchdog=80_000, memory_latency=(4, 30))
    frame = 2
    budget = 600
    grace = 50
    head_length = 64
    head_count = 100
    restart_tile = (0, 31)
    other_streams = (0, 1, 2)
    other_heads = 40
    other_length = 4096
    other_budget = 11_000
    other_lead = 300                # cycles by which the other frames close ahead of frame 2
    drop_polls = 40                 # the specification gives drops no bound, so the counters are polled
    drop_poll_cycles = 1000

    def configuration(self):
        classes, accs, streams = super().configuration()
        for stream in self.other_streams:
            streams[stream] = plain_stream(stream, frame_width=64, frame_height=64, tile_width=2, tile_height=2,
                                           bytes_per_pixel=1, max_payload=4096, budget=self.other_budget,
                                           grace=self.grace)
        return classes, accs, streams

    async def scenario(self):
        env = self.env
        model = env.model
        heads = self.head_count
        env.software.consume[self.stream] = False

        # Frames of three other streams close just before frame 2, so that the cells of their large heads are
        # being freed while frame 2's heads are dropped. Without them frame 2's heads are all dropped long
        # before the third restart.
        for index in range(self.other_heads):
            for stream in self.other_streams:
                await env.send(index % 4, tile_header(stream, 0, index % 32, index // 32, length=self.other_length,
                                                      model=self.blocked_model))
        await env.wait_ingress_idle()
        opened = min(tile.header_cycle for tile in model.tiles)
        start = opened + self.other_budget + self.other_lead - self.budget
        if env.cycle() >= start:
            self.stop(f"heads of the other streams admitted by {env.cycle()}, after frame {self.frame:#x} was to "
                      f"open at {start}")
        await ClockCycles(env.dut.clk, start - env.cycle())
        old = await self.queue_closed_heads()

        # Two restarts to frames a signed distance above 3 from the next, each closed and returned
        restarts = [(self.frame + step) & 0xFFFF for step in (21846, 43692)]
        for frame in restarts:
            env.log.info("restart to frame %#x at %d", frame, env.cycle())
            await self.send_tiles(frame, [self.restart_tile], self.blocked_model, self.head_length)
            await self.close_and_return(frame)

        # The third restart opens frame 2 again, then accelerator 0 loads model 5 too
        missing = await read_counter(env, "MISSING")
        records = len(records_of(env, self.stream))
        restarted = env.cycle()
        new = (await self.send_tiles(self.frame, [self.new_tile], self.served_model, 256))[0]
        snapshot = self.snapshot(old)
        affinity = 1 << self.served_model | 1 << self.blocked_model
        model.accs[0].affinity = affinity
        await env.regs.write(reg_acc(0, ACC_AFFINITY), affinity)
        env.log.info("frame %#x opened again at %d with MISSING at %d, ACC_AFFINITY %#x at %d", self.frame,
                     new.header_cycle, missing, affinity, env.cycle())

        # No tile of model 5 is sent and every one counts missing once. The new tile is written, or missing at
        # its frame's deadline when the old heads in front of it are still being dropped then.
        await self.check_new_frame(new, sorted({tile.index for tile in old}), records, may_miss=True)
        new_written = self.written_at(new) is not None
        sent = [tile for tile in model.tiles if tile.header.model == self.blocked_model
                and tile.dispatch_cycle is not None]
        if sent:
            self.finding(f"{len(sent)} tiles of model {self.blocked_model} sent to accelerator {sent[0].acc}, first "
                         f"frame {sent[0].header.frame:#x} tile ({sent[0].header.tile_x},{sent[0].header.tile_y}) "
                         f"at {sent[0].dispatch_cycle}, after frame {self.frame:#x} opened again at {restarted}")
        self.check_untouched(snapshot, f"heads of the old frame {self.frame:#x}")
        blocked = heads + len(restarts) + self.other_heads * len(self.other_streams)
        expected = {"MISSING": blocked + (0 if new_written else 1), "WRITTEN": int(new_written), "LATE_RESULT": 0,
                    "FRAMES_SKIPPED": len(restarts) + 1}
        for _ in range(self.drop_polls):
            values = await self.counters(["MISSING", "WRITTEN", "LATE_RESULT", "FRAMES_SKIPPED"])
            if values["MISSING"] >= expected["MISSING"]:
                break
            await ClockCycles(env.dut.clk, self.drop_poll_cycles)
        env.log.info("new tile %s, counters %s at %d", "written" if new_written else "missing", values, env.cycle())
        if values != expected:
            self.finding(f"counters {values}, expected {expected}: every tile of model {self.blocked_model} missing "
                         f"once, the new tile written or missing at its deadline, and three restarts")
        await self.finish()


class ResultOfFrameEnabledAgain(FrameNumberAgain):
    """A tile of frame F sent to accelerator 0 before F closes has its result held until the stream has been
    enabled again and F has opened anew. The result is late and its tile missing, and nothing of it is
    written."""

    settings = Settings(seed="result-enabled-again", watchdog=30_000, memory_latency=(4, 30))
    budget = 1500
    held_tile = (8, 1)
    written_tiles = [(9, 1), (10, 1)]

    def hold(self, job):
        key = (job.header.frame, job.header.tile_x, job.header.tile_y)
        return key == (self.frame, *self.held_tile) and not self.released

    async def scenario(self):
        env = self.env
        model = env.model
        self.released = False
        env.accs[0].hold = self.hold
        env.software.consume[self.stream] = False
        old = await self.send_tiles(self.frame, [self.held_tile] + self.written_tiles, self.served_model, 256)
        held = old[0]
        if not await wait_until(env, lambda: held.dispatch_cycle is not None, REOPENED_WRITE_CYCLES):
            self.stop(f"frame {self.frame:#x}: tile {self.held_tile} not sent")

        # Old F closes with the result held, and the stream is enabled again
        record = await self.close_and_return(self.frame)
        if record["written"] != len(self.written_tiles) or not record["bitmap"] >> held.index & 1:
            model.error(f"frame {self.frame:#x}: {record['written']} written and the held tile "
                        f"{'missing' if record['bitmap'] >> held.index & 1 else 'written'}, expected "
                        f"{len(self.written_tiles)} written and the held tile missing")
        await self.enable_again()
        records = len(records_of(env, self.stream))
        new = (await self.send_tiles(self.frame, [self.new_tile], self.served_model, 256))[0]
        if not await wait_until(env, lambda: self.written_at(new) is not None, REOPENED_WRITE_CYCLES):
            self.stop(f"frame {self.frame:#x} opened again: tile {self.new_tile} not written")

        # The held result comes while the new F is open
        names = ["MISSING", "WRITTEN", "LATE_RESULT", "STALE_RESULT"]
        before = await self.counters(names)
        snapshot = self.snapshot([held])
        self.released = True
        await env.wait_for(lambda: held.result is not None and env.accs[0].idle())
        ended = env.cycle()
        await ClockCycles(env.dut.clk, RESULT_COUNTER_CYCLES - COUNTER_CYCLES)
        after = await self.counters(names)
        delta = {name: after[name] - before[name] for name in names}
        env.log.info("held result of tile %s ended by %d, counters moved %s", self.held_tile, ended, delta)
        if delta != {"MISSING": 1, "WRITTEN": 0, "LATE_RESULT": 1, "STALE_RESULT": 0}:
            self.finding(f"result of the old frame {self.frame:#x} tile {self.held_tile} after the frame opened "
                         f"again: counters moved {delta}, expected it late and the tile missing")
        await self.check_new_frame(new, [held.index], records)
        self.check_untouched(snapshot, f"held result of the old frame {self.frame:#x}")
        await self.finish()


# DISPATCH QUEUE OF TWO DECIDED TILES
# ACC_STATUS is read this long after each accelerator's first header beat is presented
QUEUE_SETTLE_CYCLES = 300


class DispatchQueueTwoDecided(TopTest):
    """Accelerator 0 holds acc_tready low under five tiles, so it holds the presented tile and two decided tiles
    and no more. Once acc_tready rises every tile is sent in ready list order and written once."""

    settings = Settings(seed="queue-two", watchdog=20_000, memory_latency=(4, 30))
    acc_count = 1
    tile_count = 5
    stream = 0

    def configuration(self):
        rng = random.Random(self.settings.seed)
        self.jobs = [rng.randint(6, 15) for _ in range(self.acc_count)]
        self.lengths = [rng.randint(1, 256) for _ in range(self.tile_count)]

        # A quantum above the largest tile, so the deficit never holds a decision back
        classes = [ClassConfig(weight=64)] + [ClassConfig() for _ in range(3)]
        accs = [AccConfig(jobs=jobs, cells=4096) for jobs in self.jobs]
        accs += [AccConfig(enable=False) for _ in range(NUM_ACCS - self.acc_count)]
        stream = plain_stream(self.stream, frame_width=64, frame_height=36, budget=3000, grace=100)
        return classes, accs, streams_of(s0=stream)

    async def first_presented(self, index):
        valid = getattr(self.env.dut, f"acc{index}_tvalid")
        while valid.value != 1:
            await RisingEdge(self.env.dut.clk)
        return self.env.cycle()

    async def scenario(self):
        env = self.env
        model = env.model
        indexes = range(self.acc_count)
        for index in indexes:
            env.accs[index].sink.pause = True
        watchers = [cocotb.start_soon(self.first_presented(index)) for index in indexes]
        grid = model.streams[self.stream].levels[0]
        for number, length in enumerate(self.lengths):
            await env.send(0, tile_header(self.stream, 0, number % grid.tiles_x, number // grid.tiles_x,
                                          length=length))

        # Every accelerator holds one tile presented and two decided
        presented = [await watcher for watcher in watchers]
        await ClockCycles(env.dut.clk, max(1, max(presented) + QUEUE_SETTLE_CYCLES - env.cycle()))
        statuses = [await env.regs.read(reg_acc(index, ACC_STATUS)) for index in indexes]
        for index in indexes:
            jobs = statuses[index] & 0x1F
            if jobs != self.jobs[index] - 3:
                model.error(f"acc {index}: ACC_STATUS {statuses[index]:#x} at {env.cycle()}, "
                            f"{env.cycle() - presented[index]} cycles after its first header beat was presented "
                            f"with acc_tready low: {jobs} job credits, expected ACC_JOBS {self.jobs[index]} - 3")
        for index in indexes:
            env.accs[index].sink.pause = False
        await env.wait_quiet()

        # Each accelerator took its tiles in ready list order, and the first three are the ones it held
        tiles = tiles_of(env, stream=self.stream)
        for index in indexes:
            taken = sorted((tile for tile in tiles if tile.acc == index), key=lambda tile: tile.dispatch_cycle)
            order = [tile.uid for tile in taken]
            if order != sorted(order):
                model.error(f"acc {index}: tiles sent in the order {order}, not in ready list order")
            cells = statuses[index] >> 16 & 0x7FFF
            expected = 4096 - sum(tile.cells for tile in taken[:3])
            if cells != expected:
                model.error(f"acc {index}: {cells} cell credits with acc_tready low, expected {expected} after the "
                            f"three tiles {[tile.uid for tile in taken[:3]]}")
        finals = [tile.final for tile in tiles]
        if len(tiles) != self.tile_count or finals != ["written"] * self.tile_count:
            model.error(f"tiles once acc_tready rose: {finals}, expected all {self.tile_count} written")
        for tile in tiles:
            check_readback(env, tile, f"tile {tile.uid}")


class DispatchQueueThreeAccelerators(DispatchQueueTwoDecided):
    """The same on three accelerators with eleven tiles, two of which stay in the ready list."""

    settings = Settings(seed="queue-two-three", watchdog=20_000, memory_latency=(4, 30))
    acc_count = 3
    tile_count = 11


# DISPATCH QUEUE EMPTIED BY A FLUSH
# The counters load one cycle past the flush end, a turn can follow at once and its commit takes the job credit ten
# cycles later. The rest covers the two ACC_STATUS reads that see the end and the decision.
DECISION_AFTER_FLUSH_CYCLES = 20

# ACC_STATUS is read back to back this long from the rise of acc_reset
FLUSH_TRACE_CYCLES = 3000

# A decided tile's beats may wait for the cells of discarded tiles to be read out, which has no bound in the
# specification, so this is only the test's own limit
SEND_AFTER_DECISION_CYCLES = 10_000


class FlushedDispatchQueue(FlushStartTest):
    """Tile A is presented to accelerator 0 and held there with acc_tready low, tiles B and C of 200 cells are
    decided behind it and tile D waits in the ready list when FLUSH is written. A, B and C end missing at the
    flush, so the dispatch queue is empty after it and D is decided within 20 cycles of the flush end, then sent
    and written."""

    settings = Settings(seed="flushed-queue", watchdog=60_000, memory_latency=(4, 30), result_latency=(4, 20))
    stream = 0
    jobs = 16
    cells = 4096
    large_length = 12_800

    def configuration(self):
        # A quantum of 1,024 cells, so no decision waits on the deficit
        classes = [ClassConfig(weight=1024)] + [ClassConfig() for _ in range(3)]
        accs = [AccConfig(jobs=self.jobs, cells=self.cells)] + [AccConfig(enable=False) for _ in range(NUM_ACCS - 1)]

        # Frame 0 closes at its deadline with A, B and C missing, so the budget only has to cover the case
        stream = plain_stream(self.stream, frame_width=32, frame_height=16, tile_width=4, tile_height=4,
                              max_payload=self.large_length, budget=30_000, grace=100)
        return classes, accs, streams_of(s0=stream)

    async def send_tile(self, port, tile_x, length):
        env = self.env
        await env.send(port, tile_header(self.stream, 0, tile_x, 0, length=length))
        await env.wait_for(lambda: one_tile(env, self.stream, 0, tile_x, 0) is not None, step=1)
        return one_tile(env, self.stream, 0, tile_x, 0)

    async def status(self):
        value = await self.env.regs.read(reg_acc(0, ACC_STATUS))
        return value & 0x1F, value >> 8 & 1, value >> 16 & 0x7FFF

    async def fill_queue(self):
        """A presented and held, B and C decided behind it, D in the ready list."""
        env = self.env
        model = env.model
        dut = env.dut
        agent = env.accs[0]
        self.rng = random.Random(self.settings.seed)
        self.reset_rose = []
        self.watch_headers()
        agent.sink.pause = True
        agent.hold = lambda job: True
        agent.reset_delay = (1, 6)
        agent.reset_cycles = (1, 6)

        tile_a = await self.send_tile(0, 0, self.rng.randint(1, 64))
        await env.wait_for(lambda: dut.acc0_tvalid.value == 1, step=1)
        tile_b = await self.send_tile(1, 1, self.large_length)
        tile_c = await self.send_tile(2, 2, self.large_length)
        await env.wait_for(lambda: tile_b.end_cycle is not None and tile_c.end_cycle is not None, step=8)
        held = (self.jobs - 3, self.cells - tile_a.cells - tile_b.cells - tile_c.cells)
        status = None
        for _ in range(50):
            jobs, _, cells = await self.status()
            status = (jobs, cells)
            if status == held:
                break
            await ClockCycles(dut.clk, 8)
        if status != held:
            model.error(f"acc 0: ACC_STATUS jobs and cells {status} at {env.cycle()} with A presented and B and C in "
                        f"the ready list, expected {held} for A, B and C")

        # D stays in the ready list behind a full dispatch queue
        tile_d = await self.send_tile(0, 3, self.rng.randint(1, 64))
        await env.wait_for(lambda: tile_d.end_cycle is not None, step=2)
        await ClockCycles(dut.clk, QUEUE_SETTLE_CYCLES)
        jobs, _, cells = await self.status()
        if (jobs, cells) != held:
            model.error(f"acc 0: ACC_STATUS jobs and cells {(jobs, cells)} at {env.cycle()}, {QUEUE_SETTLE_CYCLES} "
                        f"cycles after D's last beat, expected {held} with D in the ready list")
        self.names = {tile_a.uid: "A", tile_b.uid: "B", tile_c.uid: "C", tile_d.uid: "D"}
        env.log.info("acc 0: A presented, B and C decided, D in the ready list at %d", env.cycle())
        return tile_a, tile_b, tile_c, tile_d

    async def ready_after_reset(self):
        agent = self.env.accs[0]
        await RisingEdge(agent.reset)
        await FallingEdge(agent.reset)
        agent.sink.pause = False

    async def trace_flush(self):
        """Reads ACC_STATUS back to back from the rise of acc_reset. Returns the start cycle, job credits and cell
        credits of the first read with the flushing bit clear and of the first read that shows a decision, each
        None when not seen."""
        env = self.env
        agent = env.accs[0]
        await RisingEdge(agent.reset)
        self.reset_rose.append(env.cycle())
        cleared = None
        end = env.cycle() + FLUSH_TRACE_CYCLES
        while env.cycle() < end:
            start = env.cycle()
            jobs, flushing, cells = await self.status()
            if flushing:
                continue
            cleared = cleared or (start, jobs, cells)
            if jobs < self.jobs:
                return cleared, (start, jobs, cells)
        return cleared, None

    async def flush(self):
        env = self.env
        cocotb.start_soon(self.ready_after_reset())
        tracer = cocotb.start_soon(self.trace_flush())
        await self.register_flush(0)
        env.log.info("acc 0: FLUSH written at %d", env.accs[0].flush_cause)
        return tracer

    def decision_gap(self, name, tile, cleared, decided, bound=True):
        """Cycles from the first read that shows the flush ended to the first that shows the tile decided."""
        env = self.env
        model = env.model
        agent = env.accs[0]
        if cleared is None:
            self.stop(f"acc 0: ACC_STATUS still flushing {FLUSH_TRACE_CYCLES} cycles after acc_reset rose at "
                      f"{self.reset_rose[-1]}")
        start, jobs, cells = cleared
        loaded = [(self.jobs, self.cells), (self.jobs - 1, self.cells - tile.cells)]
        if (jobs, cells) not in loaded:
            model.error(f"acc 0: first ACC_STATUS read with the flushing bit clear, at {start}, shows {jobs} jobs and "
                        f"{cells} cells, expected {loaded[0]} or {name} taken from them")
        if decided is None:
            self.stop(f"acc 0: {name} not decided by {self.reset_rose[-1] + FLUSH_TRACE_CYCLES}, the flush ended "
                      f"at {agent.flush_end} at the ports and ACC_STATUS showed it ended at {start}")
        gap = decided[0] - start
        env.log.info("acc 0: flush ended at %d at the ports, ACC_STATUS clear at %d and %s decided at %d, %d cycles "
                     "later", agent.flush_end, start, name, decided[0], gap)
        if bound and gap > DECISION_AFTER_FLUSH_CYCLES:
            model.error(f"acc 0: {name} decided {gap} cycles after ACC_STATUS showed the flush ended (read at {start}, "
                        f"flush end at the ports {agent.flush_end}), expected at most {DECISION_AFTER_FLUSH_CYCLES} "
                        f"with no decided tile left in the dispatch queue")
        return gap

    def stop(self, text):
        self.env.model.error(text)
        raise AssertionError(text)

    def end_in_flush(self, tiles):
        """Tiles never taken whole by the accelerator end missing at the flush."""
        flushed = self.env.model.flushed_queue(0, tiles)
        return [self.names[tile.uid] for tile in flushed]

    async def check_missing(self, expected):
        missing = (await self.env.counter_values(["MISSING"]))["MISSING"]
        if missing != expected:
            self.env.model.error(f"MISSING {missing} at {self.env.cycle()}, expected {expected}")

    def check_ends(self, tiles, finals):
        model = self.env.model
        wrong = [(self.names[tile.uid], tile.final, final) for tile, final in zip(tiles, finals) if tile.final != final]
        if wrong:
            model.error(f"tiles that ended otherwise (name, end, expected): {wrong}")
        record = record_of(self.env, self.stream, 0)
        if record is None:
            model.error("no record of frame 0")
            return
        shown = {self.names[tile.uid] for tile in tiles if record["bitmap"] >> tile.index & 1}
        expected = {self.names[tile.uid] for tile, final in zip(tiles, finals) if final == "missing"}
        if shown != expected:
            model.error(f"record of frame 0 shows {sorted(shown)} missing, expected {sorted(expected)}")

    def check_headers(self, limits):
        """Headers presented per tile, against the least and most allowed."""
        counts = {}
        for _, word in self.headers[0]:
            key = word & INGRESS_MASK
            for uid, name in self.names.items():
                if self.env.model.tiles[uid].header.pack() & INGRESS_MASK == key:
                    counts[name] = counts.get(name, 0) + 1
        wrong = {name: counts.get(name, 0) for name, (least, most) in limits.items()
                 if not least <= counts.get(name, 0) <= most}
        if wrong:
            self.env.model.error(f"acc 0: headers presented per tile {wrong}, allowed {limits}")

    async def scenario(self):
        env = self.env
        agent = env.accs[0]
        tile_a, tile_b, tile_c, tile_d = await self.fill_queue()
        tracer = await self.flush()
        cleared, decided = await tracer
        self.decision_gap("D", tile_d, cleared, decided)

        # D sent and written, A, B and C missing
        agent.hold = None
        await self.wait_until(lambda: tile_d.acc is not None, SEND_AFTER_DECISION_CYCLES, "the end of D's packet")
        flushed = self.end_in_flush([tile_a, tile_b, tile_c])
        if flushed != ["A", "B", "C"]:
            env.model.error(f"tiles never taken whole by the accelerator {flushed}, expected A, B and C")
        await self.check_missing(3)

        await env.wait_quiet()
        self.check_ends([tile_a, tile_b, tile_c, tile_d], ["missing"] * 3 + ["written"])
        self.check_headers({"A": (1, 1), "B": (0, 0), "C": (0, 0), "D": (1, 1)})
        check_readback(env, tile_d, "D")


class FlushedDispatchQueueTwice(FlushedDispatchQueue):
    """The same first flush, then FLUSH again as soon as ACC_STATUS shows D decided, while B's and C's cells can
    still be read out, with E sent during the second flush. D ends missing whether it was queued, half sent or held,
    no tile is presented twice, and E is decided within 20 cycles of the second flush end, then sent and written."""

    settings = Settings(seed="flushed-queue-twice", watchdog=60_000, memory_latency=(4, 30), result_latency=(4, 20))

    # acc_reset comes late in the second flush, so that E is in the ready list before the flush ends
    second_reset_delay = 40

    async def scenario(self):
        env = self.env
        model = env.model
        agent = env.accs[0]
        tile_a, tile_b, tile_c, tile_d = await self.fill_queue()
        tracer = await self.flush()
        cleared, decided = await tracer
        self.decision_gap("D", tile_d, cleared, decided, bound=False)
        flushed = self.end_in_flush([tile_a, tile_b, tile_c])
        if flushed != ["A", "B", "C"]:
            model.error(f"tiles never taken whole by the accelerator {flushed}, expected A, B and C")

        # Second flush with D's result held, E after the flush start
        first_cause = agent.flush_cause
        agent.reset_delay = (self.second_reset_delay, self.second_reset_delay)
        tracer = await self.flush()
        second_cause = agent.flush_cause
        if second_cause == first_cause:
            model.error(f"acc 0: the second FLUSH write started no flush, the first ended at {agent.flush_end}")
        await ClockCycles(env.dut.clk, max(1, second_cause + FLUSH_START_CYCLES + 3 - env.cycle()))
        tile_e = await self.send_tile(0, 4, self.rng.randint(1, 64))
        self.names[tile_e.uid] = "E"
        await env.wait_for(lambda: tile_e.end_cycle is not None, step=1)
        cleared, decided = await tracer
        if tile_e.end_cycle >= self.reset_rose[-1]:
            model.error(f"E's last beat taken at {tile_e.end_cycle}, after acc_reset rose at {self.reset_rose[-1]}, so "
                        f"the test did not have E waiting through the flush")

        # A, B, C and D hold at most four of the five job places, so one is free at the flush end
        self.decision_gap("E", tile_e, cleared, decided)
        await ClockCycles(env.dut.clk, 16)
        self.end_in_flush([tile_d])
        if tile_d.final != "missing":
            model.error(f"D ended {tile_d.final} at the second flush, expected missing")
        agent.hold = None
        await self.wait_until(lambda: tile_e.acc is not None, SEND_AFTER_DECISION_CYCLES, "the end of E's packet")
        await self.check_missing(4)

        await env.wait_quiet()
        self.check_ends([tile_a, tile_b, tile_c, tile_d, tile_e], ["missing"] * 4 + ["written"])
        self.check_headers({"A": (1, 1), "B": (0, 0), "C": (0, 0), "D": (0, 1), "E": (1, 1)})
        check_readback(env, tile_e, "E")


@cocotb.test()
async def test_result_edge_meetings(dut):
    """A flush and a stale result each meet a result packet at its header beat and at its tlast."""
    await uvm_root().run_test(ResultEdgeMeetings)


@cocotb.test()
async def test_two_tag_releases_one_class(dut):
    """Two tiles of one class end together in a flush, and both tags come back to the class."""
    await uvm_root().run_test(TwoTagReleasesOneClass)


@cocotb.test()
async def test_later_acc_smaller_estimate(dut):
    """The late time takes the smallest estimate over the enabled accelerators, also from the last one."""
    await uvm_root().run_test(LaterAcceleratorSmallerEstimate)


@cocotb.test()
async def test_read_only_and_unused_writes(dut):
    """Writes to read-only registers and unused offsets of each block change nothing, unused ones get PSLVERR."""
    await uvm_root().run_test(ReadOnlyAndUnusedWrites)

@cocotb.test()
async def test_refused_tile_opens_no_frame(dut):
    """V2: tiles refused by the cell or tag rule open no frame, also as the first tiles after an enable."""
    await uvm_root().run_test(ReviewV2RefusedTileOpensNoFrame)


@cocotb.test()
async def test_locked_grid_write(dut):
    """V7: LEVEL_GRID writes to an enabled stream are refused and leave the tile counts and level bases."""
    await uvm_root().run_test(ReviewV7LockedGridWrite)


@cocotb.test()
async def test_drain_then_status(dut):
    """V8: STATUS read right after DRAIN is set never shows AXI_IDLE with an AW presented or a burst owed."""
    await uvm_root().run_test(ReviewV8DrainThenStatus)


@cocotb.test()
async def test_stale_result_open_frame(dut):
    """V9: a timed-out tile's stale result taken while its frame is open, then the frame's deadline record."""
    await uvm_root().run_test(ReviewV9StaleResultOpenFrame)


@cocotb.test()
async def test_closed_frame_heads(dut):
    """Heads of a frame closed at its deadline are dropped although RING_READ passes the record at once."""
    await uvm_root().run_test(ClosedFrameHeads)


@cocotb.test()
async def test_closed_frame_heads_one_cell(dut):
    """The same with 33 heads of one cell."""
    await uvm_root().run_test(ClosedFrameOneCellHeads)


@cocotb.test()
async def test_closed_frame_heads_large(dut):
    """The same with 30 heads of 31 to 60 cells."""
    await uvm_root().run_test(ClosedFrameLargeHeads)


@cocotb.test()
async def test_closed_frame_heads_one_job(dut):
    """Two streams of large tiles on one accelerator of one job: heads of closed frames are dropped, not sent, and
    frame 1 is served."""
    await uvm_root().run_test(ClosedFrameHeadsOneJob)


@cocotb.test()
async def test_closed_frame_heads_one_job_four(dut):
    """The same with four streams of small tiles."""
    await uvm_root().run_test(ClosedFrameHeadsOneJobFour)


@cocotb.test()
async def test_closed_frame_heads_one_job_six(dut):
    """The same with six streams of small tiles."""
    await uvm_root().run_test(ClosedFrameHeadsOneJobSix)


@cocotb.test()
async def test_context_return_with_queued_heads(dut):
    """A frame's context returns within 160 cycles after RING_READ passes its record while its heads are queued."""
    await uvm_root().run_test(ContextReturnWithQueuedHeads)


@cocotb.test()
async def test_context_reopened_with_queued_heads(dut):
    """Heads of frame 0 are dropped and never sent after frame 4 has taken their context."""
    await uvm_root().run_test(ContextReopenedWithQueuedHeads)


@cocotb.test()
async def test_dispatch_queue_two_decided(dut):
    """An accelerator with acc_tready low holds the presented tile and two decided tiles."""
    await uvm_root().run_test(DispatchQueueTwoDecided)


@cocotb.test()
async def test_dispatch_queue_three_accelerators(dut):
    """The same on three accelerators at once."""
    await uvm_root().run_test(DispatchQueueThreeAccelerators)


@cocotb.test()
async def test_heads_of_frame_enabled_again(dut):
    """Heads of a closed frame stay dropped and unsent after the stream is enabled again and the frame number
    opens anew."""
    await uvm_root().run_test(HeadsOfFrameEnabledAgain)


@cocotb.test()
async def test_heads_of_frame_after_restarts(dut):
    """The same with the frame number opened anew by three window restarts."""
    await uvm_root().run_test(HeadsOfFrameAfterRestarts)


@cocotb.test()
async def test_result_of_frame_enabled_again(dut):
    """A result held past its frame's close comes after the frame number opened anew: it is late and not
    written."""
    await uvm_root().run_test(ResultOfFrameEnabledAgain)


@cocotb.test()
async def test_flushed_dispatch_queue(dut):
    """A flush leaves no decided tile in the dispatch queue, so a tile in the ready list is decided soon after it."""
    await uvm_root().run_test(FlushedDispatchQueue)


@cocotb.test()
async def test_flushed_dispatch_queue_twice(dut):
    """The same with a second flush right after that decision, and a further tile decided after it."""
    await uvm_root().run_test(FlushedDispatchQueueTwice)
