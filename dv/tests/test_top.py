"""Top-level tests of the fabric against the reference model."""

import bisect
import random
from dataclasses import replace
from functools import partial

import cocotb
from cocotb.triggers import ClockCycles
from pyuvm import uvm_root

from env.decisions import DecisionMonitor
from env.environment import Settings, TopTest
from env.traffic import FrameTraffic, random_stream
from model.spec import (
    ACC_CTRL, CLASS_WEIGHT, COUNTER_NAMES, LEVEL_BASE, NUM_ACCS, NUM_COUNTERS, NUM_MODELS, NUM_STREAMS, NUM_TAGS,
    REG_CTRL, REG_ID, REG_IRQ_STATUS, REG_NOW, REG_STATUS, REG_TIMEOUT, RING_READ, STREAM_CTRL, STREAM_STATUS,
    AccConfig, ClassConfig, Header, LevelConfig, StreamConfig, payload_beats, reg_acc, reg_class, reg_counter,
    LEVEL_GRID, reg_level, reg_stream,
)
from model.service import ADMISSION_ORDER, SLACK_ORDER, Arrival, Server, on_time, replay
from model.ytd_model import ADMITTED, MALFORMED


def plain_stream(index, frame_width=48, frame_height=24, tile_width=16, tile_height=12, **kwargs):
    level = LevelConfig.from_frame(frame_width, frame_height, tile_width, tile_height,
                                   surface=0x2_0000_0000 * (index + 1) + 0xFC3, buffer_pitch=0x10000, stride=0x400)
    options = {"bytes_per_pixel": 2, "max_payload": 2048, "max_halo": 4, "ring_base": 0xF0_0000_0000 + index * 0x10000,
               "ring_log2": 3, "levels": [level]}
    options.update(kwargs)
    return StreamConfig(**options)


def streams_of(**configs):
    streams = [None] * NUM_STREAMS
    for name, config in configs.items():
        streams[int(name[1:])] = config
    return streams


def tile_header(stream, frame, tile_x, tile_y, length=200, **kwargs):
    return Header(frame=frame, stream=stream, tile_x=tile_x, tile_y=tile_y, length=length, **kwargs)


def tiles_of(env, **fields):
    return [tile for tile in env.model.tiles
            if all(getattr(tile.header, name) == value for name, value in fields.items())]


# REGISTERS
class RegistersAfterReset(TopTest):

    settings = Settings(seed="registers", watchdog=20_000)

    def configuration(self):
        classes, accs, _ = super().configuration()
        accs = [AccConfig(enable=False) for _ in range(NUM_ACCS)]
        config = StreamConfig(enable=False, last_level=2, levels=[
            LevelConfig.from_frame(64, 64, 16, 16), LevelConfig.from_frame(32, 32, 16, 16),
            LevelConfig.from_frame(16, 16, 16, 16), LevelConfig.from_frame(16, 16, 16, 16)])
        return classes, accs, streams_of(s4=config)

    async def scenario(self):
        env = self.env
        regs = env.regs
        model = env.model

        async def expect(address, value, mask=0xFFFF_FFFF):
            got = await regs.read(address)
            if got & mask != value:
                model.error(f"register {address:#06x}: {got:#x}, expected {value:#x} under mask {mask:#x}")

        await expect(REG_ID, 0x5954_4446)
        await expect(REG_CTRL, 0)
        await expect(REG_STATUS, 1, 1)
        await expect(REG_TIMEOUT, 0)
        await expect(REG_IRQ_STATUS, 0)
        for index in range(4):
            await expect(reg_class(index, 0x0), 1)
            await expect(reg_class(index, 0x8), 16384)
            await expect(reg_class(index, 0xC), 1024 << 16)
        for index in range(NUM_ACCS):
            await expect(reg_acc(index, 0x10), 1 << 8)
        for index in range(NUM_COUNTERS):
            await expect(reg_counter(index), 0)

        first = await regs.read(REG_NOW)
        await ClockCycles(env.dut.clk, 100)
        second = await regs.read(REG_NOW)
        if not 100 <= (second - first) & 0xFFFF_FFFF <= 120:
            model.error(f"NOW moved by {(second - first) & 0xFFFF_FFFF} over about 100 cycles")

        # Read-only, byte strobes and write-one-to-clear
        await regs.write(REG_ID, 0)
        await expect(REG_ID, 0x5954_4446)
        await regs.write(reg_class(1, CLASS_WEIGHT), 0x1234, strobe=0b0010)
        await expect(reg_class(1, CLASS_WEIGHT), 0x1201)
        await regs.write(REG_IRQ_STATUS, 0xFFFF_FFFF)
        await expect(REG_IRQ_STATUS, 0)

        # Unmapped addresses
        for address in (0x001C, 0x0030, 0x0800 + 4 * NUM_COUNTERS + 0x100, 0x0FFC):
            await regs.read(address, error=True)

        # Level bases of a disabled stream
        for level, base in enumerate((0, 16, 20)):
            await expect(reg_level(4, level, LEVEL_BASE), base, 0x7FF)
        await regs.write(reg_stream(4, STREAM_CTRL), 1 | 2 << 4 | 1 << 8)
        env.model.set_stream(4, StreamConfig(**{**vars(env.model.streams[4]), "enable": True}))
        await expect(reg_stream(4, STREAM_STATUS), 21 << 20, 0x7FF << 20 | 0xF << 16)

        # Level registers of an enabled stream refuse writes
        await regs.write(reg_level(4, 0, 0x18), 0x999, error=True)
        await expect(reg_level(4, 0, 0x18), env.model.streams[4].levels[0].stride, 0xFFFFFF)


# RANDOM TRAFFIC
class RandomTraffic(TopTest):

    settings = Settings(seed="random-traffic", watchdog=150_000, ingress_pause=0.2, acc_pause=0.3,
                        result_pause=0.2, memory_pause=0.2, memory_latency=(10, 120), result_latency=(4, 200))
    stream_count = 5
    frame_count = 6

    def configuration(self):
        rng = random.Random("random-traffic-config")
        classes = [ClassConfig(weight=rng.randint(1, 8), reserve=rng.choice((0, 64))) for _ in range(4)]
        self.models = [1, 4, 7, 11]
        accs = []
        for index in range(NUM_ACCS):
            affinity = (1 << self.models[index % 4]) | (1 << rng.choice(self.models))
            accs.append(AccConfig(affinity=affinity, jobs=rng.randint(1, 6), cells=rng.randint(24, 200)))
        streams = [None] * NUM_STREAMS
        self.streams = {}
        for number, index in enumerate(rng.sample(range(NUM_STREAMS), self.stream_count)):
            config = random_stream(rng, index, max_grid=2, wide=True) if number == 0 else random_stream(rng, index)
            streams[index] = self.streams[index] = config
        self.first_frames = {index: rng.choice((0xFFFD, 0x0000, 0x7FFE, rng.getrandbits(16)))
                             for index in self.streams}
        return classes, accs, streams

    async def scenario(self):
        traffic = FrameTraffic(self.env, random.Random("random-traffic"), self.streams, self.first_frames,
                               self.frame_count, self.models, list(range(4)))
        await traffic.run()
        await self.env.wait_quiet()
        records = len(self.env.model.records)
        if records != self.stream_count * self.frame_count:
            self.env.model.error(f"{records} records, expected {self.stream_count * self.frame_count}")
        shapes = ("odd first byte", "partial last beat", "16 beats", "one beat", "ends at 4 KB")
        missed = [shape for shape in shapes if not self.env.surface.cover[shape]]
        if missed:
            self.env.model.error(f"burst shapes never seen: {missed}")


# BAD HEADERS AND MALFORMED PAYLOADS
class HeaderChecksAndMalformed(TopTest):

    settings = Settings(seed="headers", watchdog=60_000, ingress_pause=0.1, acc_pause=0.2, memory_latency=(4, 40))

    def configuration(self):
        classes, accs, _ = super().configuration()
        return classes, accs, streams_of(s3=plain_stream(3))

    async def scenario(self):
        env = self.env
        frame = 5
        bad = [
            (tile_header(9, frame, 0, 0), None),
            (tile_header(3, frame, 0, 0, level=1), None),
            (tile_header(3, frame, 3, 0), None),
            (tile_header(3, frame, 0, 2), None),
            (tile_header(3, frame, 1, 0, halo_left=5), None),
            (tile_header(3, frame, 0, 0, halo_left=1), None),
            (tile_header(3, frame, 2, 1, halo_right=1), None),
            (tile_header(3, frame, 1, 0, halo_top=1), None),
            (tile_header(3, frame, 1, 1, halo_bottom=1), None),
            (tile_header(3, frame, 1, 1, length=0), 0),
            (tile_header(3, frame, 1, 1, length=2049), 129),
            (tile_header(3, frame, 1, 1, level=2, length=16), 5),
        ]
        for number, (header, beats) in enumerate(bad):
            await env.send(1 + number % 3, header, beats=beats)

        # Malformed tiles, each followed by a good copy on the same port
        await env.send(0, tile_header(3, frame, 0, 0, length=100), beats=3)
        await env.send(0, tile_header(3, frame, 1, 0, length=40, halo_left=2), beats=6)
        for tile_y in range(2):
            for tile_x in range(3):
                halos = {"halo_left": 1 if tile_x else 0, "halo_bottom": 2 if tile_y == 0 else 0}
                await env.send(0, tile_header(3, frame, tile_x, tile_y, length=33 + 70 * tile_x, **halos))
        await env.wait_quiet()

        outcomes = [tile.outcome for tile in env.model.tiles]
        expected = ["DROP_DISABLED", "DROP_LEVEL", "DROP_TILE", "DROP_TILE"] + ["DROP_HALO"] * 5 + \
                   ["DROP_LENGTH", "DROP_LENGTH", "DROP_LEVEL"]
        if sorted(outcome for outcome in outcomes if outcome.startswith("DROP")) != sorted(expected):
            env.model.error(f"header outcomes {outcomes}")
        if outcomes.count(MALFORMED) != 2 or outcomes.count(ADMITTED) != 6:
            env.model.error(f"outcomes {outcomes}, expected 2 malformed and 6 admitted")


class HeaderOnlyTile(TopTest):

    settings = Settings(seed="header-only", watchdog=30_000)

    def configuration(self):
        classes, accs, _ = super().configuration()
        return classes, accs, streams_of(s3=plain_stream(3, frame_width=16, frame_height=12))

    async def scenario(self):
        env = self.env
        await env.send(0, tile_header(3, 0, 0, 0, length=300), beats=0)
        await env.send(0, tile_header(3, 0, 0, 0, length=300))
        await env.wait_quiet()
        outcomes = [tile.outcome for tile in env.model.tiles]
        if outcomes != ["DROP_MALFORMED", ADMITTED]:
            env.model.error(f"outcomes {outcomes}")


# CLASSES
class ClassTest(TopTest):
    """Classes with small limits whose model only a disabled accelerator runs, so their tiles stay."""

    def configuration(self):
        classes = [ClassConfig(reserve=16000), ClassConfig(limit=40), ClassConfig(), ClassConfig(reserve=16, tag_limit=2)]
        accs = [AccConfig(affinity=1 << 0, cells=512) for _ in range(NUM_ACCS - 1)]
        accs.append(AccConfig(enable=False, affinity=0b1110_0000, cells=512, jobs=8))
        streams = streams_of(
            s0=plain_stream(0),
            s1=plain_stream(1, frame_width=48, frame_height=12, max_payload=8192),
            s2=plain_stream(2, frame_width=64, frame_height=12, max_payload=8192),
            s6=plain_stream(6, frame_width=48, frame_height=12, max_payload=8192))
        return classes, accs, streams

    async def enable_last_accelerator(self):
        env = self.env
        env.model.accs[7].enable = True
        await env.regs.write(reg_acc(7, ACC_CTRL), 1)
        await env.wait_accelerators([7])

    async def settle(self):
        env = self.env
        await env.wait_ingress_idle()
        await env.wait_for(lambda: all(agent.idle() for agent in env.accs) and env.memory.idle()
                           and not env.model.frames[0].held, step=32)

    async def class_zero_frame(self, frame, port=0):
        for tile_y in range(2):
            for tile_x in range(3):
                await self.env.send(port, tile_header(0, frame, tile_x, tile_y, length=500, model=0))


class ClassLimitAndNoRoom(ClassTest):

    settings = Settings(seed="classes", watchdog=80_000, acc_pause=0.1, memory_latency=(4, 40))

    async def scenario(self):
        env = self.env
        sends = [
            (1, 0, 1024, 1, 5), (1, 1, 1024, 1, 5), (1, 2, 1024, 1, 5),                   # limit 40 cells
            (2, 0, 8192, 2, 6), (2, 1, 8192, 2, 6), (2, 2, 8192, 2, 6), (2, 3, 5120, 2, 6),  # 368 shared cells
            (6, 0, 64, 3, 7), (6, 1, 64, 3, 7), (6, 2, 64, 3, 7),                            # two tags
        ]
        for stream, tile_x, length, tile_class, model in sends:
            await env.send(0, tile_header(stream, 1, tile_x, 0, length=length, tile_class=tile_class, model=model))
        await self.class_zero_frame(1)
        await self.settle()

        dropped = [(tile.header.stream, tile.header.tile_x, tile.outcome) for tile in env.model.tiles
                   if tile.outcome not in (ADMITTED, None)]
        if dropped != [(1, 2, "DROP_CLASS_LIMIT"), (2, 2, "DROP_NO_ROOM"), (6, 2, "DROP_CLASS_LIMIT")]:
            env.model.error(f"model drops {dropped}")

        # Drain the held classes, then send the dropped tiles again
        await self.enable_last_accelerator()
        await env.wait_for(lambda: all(agent.idle() for agent in env.accs) and env.memory.idle()
                           and len([tile for tile in env.model.tiles if tile.final == "written"]) == 13, step=32)
        for stream, tile_x, length, tile_class, model in (sends[2], sends[5], sends[9]):
            await env.send(1, tile_header(stream, 1, tile_x, 0, length=length, tile_class=tile_class, model=model))


class ReviewR4ClassAtLimitKeepsPortFlowing(ClassTest):

    settings = Settings(seed="r4", watchdog=80_000, ingress_pause=0.1, memory_latency=(4, 40))

    async def scenario(self):
        env = self.env
        for tile_x in range(3):
            await env.send(0, tile_header(1, 1, tile_x, 0, length=1024, tile_class=1, model=5))
        for frame in range(1, 4):
            for tile_x in range(3):
                await env.send(0, tile_header(1, 2, tile_x, 0, length=1024, tile_class=1, model=5))
            await self.class_zero_frame(frame)
        await self.settle()

        held = [tile for tile in env.model.tiles if tile.header.stream == 1 and tile.outcome == ADMITTED]
        limited = [tile for tile in env.model.tiles if tile.outcome == "DROP_CLASS_LIMIT"]
        written = [tile for tile in env.model.tiles if tile.header.stream == 0 and tile.final == "written"]
        if len(held) != 2 or len(limited) != 10 or len(written) != 18:
            env.model.error(f"class 1 held {len(held)} (expected 2), dropped {len(limited)} (expected 10), "
                            f"class 0 written {len(written)} of 18 while class 1 was at its limit")
        records = [fields["frame"] for stream, fields in env.model.records if stream == 0]
        if records != [1, 2, 3]:
            env.model.error(f"class 0 records {records} while class 1 was at its limit")

        await self.enable_last_accelerator()
        await env.wait_for(lambda: all(agent.idle() for agent in env.accs) and env.memory.idle(), step=32)
        await env.send(0, tile_header(1, 1, 2, 0, length=1024, tile_class=1, model=5))
        await env.wait_for(lambda: all(agent.idle() for agent in env.accs) and env.memory.idle()
                           and not env.model.frames[1].held, step=32)
        # Two of these fill the class, so each waits for the one before to be written and leave
        for tile_x in range(3):
            await env.send(0, tile_header(1, 2, tile_x, 0, length=1024, tile_class=1, model=5))
            await env.wait_ingress_idle()
            sent = env.model.tiles[-1]
            await env.wait_for(lambda: sent.final is not None and all(agent.idle() for agent in env.accs),
                               step=16)


class ReviewS4TagsHeldByBlockedClass(TopTest):
    """Class 0 tiles of a model only disabled accelerators run take every tag the other classes leave."""

    settings = Settings(seed="s4", watchdog=40_000, ingress_pause=0.1, acc_pause=0.1, memory_latency=(4, 40))
    tag_reserve = 256
    blocked_model = 9
    blocked_length = 512
    served = {1: 17, 2: 18, 3: 19}                # class to stream

    def configuration(self):
        self.tag_limit = NUM_TAGS - 3 * self.tag_reserve
        classes = [ClassConfig(tag_limit=self.tag_limit)]
        classes += [ClassConfig(tag_reserve=self.tag_reserve) for _ in range(3)]
        accs = [AccConfig(affinity=0b1110, jobs=4, cells=256) for _ in range(4)]
        accs += [AccConfig(enable=False, affinity=1 << self.blocked_model, jobs=8, cells=512) for _ in range(4)]
        streams = [None] * NUM_STREAMS

        # Class 0 streams hold 8 x 8 tiles, one stream per port
        for port in range(4):
            level = LevelConfig.from_frame(128, 96, 16, 12, surface=0x2_0000_0000 * (port + 1) + 0x40,
                                           buffer_pitch=0x20000, stride=0x400)
            streams[port] = plain_stream(port, levels=[level])
        for tile_class, stream in self.served.items():
            streams[stream] = plain_stream(stream, frame_width=64, frame_height=24)
        return classes, accs, streams

    def blocked_tile(self, port, frame, number):
        return tile_header(port, frame, number % 8, number // 8, length=self.blocked_length, model=self.blocked_model)

    async def expect_counters(self, expected):
        env = self.env
        values = dict(zip(COUNTER_NAMES, await env.regs.counters()))
        wrong = [f"{name} {values[name]} (expected {want})" for name, want in expected.items() if values[name] != want]
        if wrong:
            env.model.error("counters with class 0 at its tag limit: " + ", ".join(wrong))

    async def scenario(self):
        env = self.env
        model = env.model
        rng = random.Random("s4-lengths")

        # Class 0 fills every tag outside the reservations
        for number in range(64):
            for port in range(4):
                await env.send(port, self.blocked_tile(port, 0, number))
        await env.wait_ingress_idle()
        blocked = [tile for tile in model.tiles if tile.header.tile_class == 0]
        admitted = [tile for tile in blocked if tile.outcome == ADMITTED]
        if len(admitted) != self.tag_limit or len(blocked) != self.tag_limit:
            model.error(f"{len(admitted)} of {len(blocked)} class 0 tiles admitted, expected {self.tag_limit}")

        # Classes 1 to 3 on every port, between class 0 tiles past the limit
        served = []
        for frame in range(2):
            for tile_class, stream in self.served.items():
                for level, tile_x, tile_y in model.streams[stream].tiles():
                    served.append(tile_header(stream, frame, tile_x, tile_y, length=rng.randint(64, 2048),
                                              tile_class=tile_class, model=tile_class))
        over_limit = 0
        for number, header in enumerate(served):
            port = number % 4
            if number % 3 == 0:
                await env.send(port, self.blocked_tile(port, 1, number // 12))
                over_limit += 1
            await env.send(port, header)

        await env.wait_for(lambda: sum(1 for stream, _ in model.records if stream in self.served.values()) == 6,
                           step=32)
        await env.wait_for(lambda: all(agent.idle() for agent in env.accs) and env.memory.idle(), step=32)

        limited = [tile for tile in model.tiles if tile.outcome == "DROP_CLASS_LIMIT"]
        if len(limited) != over_limit or any(tile.header.tile_class != 0 for tile in limited):
            model.error(f"{len(limited)} tiles dropped at the class limit, expected the {over_limit} of class 0")
        written = [tile for tile in model.tiles if tile.header.tile_class and tile.final == "written"]
        if len(written) != len(served):
            model.error(f"{len(written)} of {len(served)} class 1 to 3 tiles written while class 0 held its tags")
        ports = {tile.port for tile in written}
        if ports != set(range(4)):
            model.error(f"class 1 to 3 tiles written from ports {sorted(ports)} only")

        expected = {"ADMIT_TILES0": self.tag_limit, "DISPATCH_TILES0": 0, "DROP_CLASS_LIMIT": over_limit,
                    "DROP_NO_ROOM": 0, "WRITTEN": len(served)}
        for tile_class in self.served:
            expected[f"ADMIT_TILES{tile_class}"] = len(served) // 3
            expected[f"DISPATCH_TILES{tile_class}"] = len(served) // 3
        await self.expect_counters(expected)

        # Serve class 0 so that its frames close
        for index in range(4, NUM_ACCS):
            model.accs[index].enable = True
            await env.regs.write(reg_acc(index, ACC_CTRL), 1)
        await env.wait_accelerators(list(range(4, NUM_ACCS)), loaded=False)


# FRAMES
class FrameWindowAndWrap(TopTest):

    settings = Settings(seed="window", watchdog=60_000, memory_latency=(4, 30))

    def configuration(self):
        classes, accs, _ = super().configuration()
        return classes, accs, streams_of(s5=plain_stream(5, frame_width=32, frame_height=12, budget=6000, grace=500))

    async def tile(self, frame, tile_x, wait=True):
        env = self.env
        env.log.info("frame %#06x tile %d", frame, tile_x)
        count = len(env.model.tiles)
        await env.send(0, tile_header(5, frame, tile_x, 0, length=80 + tile_x))
        if wait:
            await env.wait_for(lambda: len(env.model.tiles) > count and env.model.tiles[count].end_cycle is not None)
        return env.model.tiles[count] if wait else None

    async def records(self, count):
        env = self.env
        env.log.info("waiting for record %d", count)
        await env.wait_for(lambda: sum(1 for stream, _ in env.model.records if stream == 5) >= count, step=32)

    async def scenario(self):
        env = self.env
        env.software.consume[5] = False
        outcomes = []
        for frame, tile_x in ((0xFFFE, 0), (0x0001, 0), (0x0002, 0), (0xFFFD, 0)):
            outcomes.append((await self.tile(frame, tile_x)).outcome)
        await self.tile(0x0001, 1)
        await self.tile(0xFFFE, 1)
        await self.records(1)
        outcomes.append((await self.tile(0xFFFE, 0)).outcome)
        for frame in (0xFFFF, 0x0000):
            for tile_x in range(2):
                await self.tile(frame, tile_x)
        await self.records(4)
        status = await env.regs.read(reg_stream(5, STREAM_STATUS))
        if status & 0xFFFF != 0xFFFE or status >> 16 & 0xF != 0xF:
            env.model.error(f"STREAM_STATUS {status:#x} with frames 0xfffe to 0x0001 held")

        await env.software.free(5, 4)
        ring_read = await env.regs.read(reg_stream(5, RING_READ))
        status = await env.regs.read(reg_stream(5, STREAM_STATUS))
        if ring_read & 0xFFFF != 4 or status >> 16 & 0xF != 0:
            env.model.error(f"RING_READ {ring_read:#x} and STREAM_STATUS {status:#x} after freeing four records")
        outcomes.append((await self.tile(0x0001, 0)).outcome)
        outcomes.append((await self.tile(0x0010, 0)).outcome)
        outcomes.append((await self.tile(0x0005, 0)).outcome)
        await self.tile(0x0010, 1)
        await self.records(5)
        await env.software.free(5, 5)

        # Frames 0x11 and 0x12 open with 0x13 and get no tile, so they close at their deadline
        await self.tile(0x0013, 0)
        await self.tile(0x0013, 1)
        await self.records(8)
        await env.software.free(5, 8)

        expected = [ADMITTED, ADMITTED, "DROP_FRAME_AHEAD", "DROP_FRAME_OLD", "DROP_FRAME_CLOSED",
                    "DROP_FRAME_OLD", ADMITTED, "DROP_FRAME_OLD"]
        if outcomes != expected:
            env.model.error(f"window outcomes {outcomes}, expected {expected}")
        frames = [(fields["frame"], fields["reason"]) for stream, fields in env.model.records if stream == 5]
        want = [(0xFFFE, 0), (0xFFFF, 0), (0, 0), (1, 0), (0x10, 0), (0x11, 1), (0x12, 1), (0x13, 0)]
        if frames != want:
            env.model.error(f"records {frames}, expected {want}")


# DESIGN REVIEW CASES
class ReviewR1SameTileTwoFrames(TopTest):

    settings = Settings(seed="r1", watchdog=60_000, memory_latency=(4, 40))

    def configuration(self):
        classes, accs, _ = super().configuration()
        return classes, accs, streams_of(s7=plain_stream(7, frame_width=64, frame_height=36))

    async def scenario(self):
        env = self.env

        def late_tile(job):
            return (job.header.frame, job.header.tile_x, job.header.tile_y) == (7, 3, 2) and not self.released

        self.released = False
        for agent in env.accs:
            agent.hold = late_tile
        config = env.model.streams[7]
        for frame in (7, 8):
            for level, tile_x, tile_y in config.tiles():
                await env.send((tile_x + tile_y) % 4, tile_header(7, frame, tile_x, tile_y, length=96 + tile_x))

        def newer_written():
            tiles = tiles_of(env, stream=7, frame=8, tile_x=3, tile_y=2)
            if not tiles or tiles[0].final != "written":
                return False
            return all(env.surface.expected[address + offset][1] == 1
                       for address, data in tiles[0].writes for offset in range(len(data)))

        await env.wait_for(newer_written, step=16)
        self.released = True
        await env.wait_quiet()

        for frame in (7, 8):
            tile = tiles_of(env, stream=7, frame=frame, tile_x=3, tile_y=2)[0]
            for address, data in tile.writes:
                if env.memory.read(address, len(data)) != data:
                    env.model.error(f"frame {frame} tile (3,2): buffer {frame % 4} holds other data at {address:#x}")
        order = [fields["frame"] for stream, fields in env.model.records if stream == 7]
        if order != [7, 8]:
            env.model.error(f"records in order {order}")


class ReviewR2OneEntryReadyList(TopTest):

    settings = Settings(seed="r2", watchdog=80_000, result_latency=(1, 6), credit_delay=(1, 2))

    def configuration(self):
        classes, _, _ = super().configuration()
        accs = [AccConfig(jobs=16, cells=64) for _ in range(NUM_ACCS)]
        return classes, accs, streams_of(s10=plain_stream(10, frame_width=64, frame_height=48, tile_width=8,
                                                          tile_height=12))

    async def scenario(self):
        env = self.env
        rng = random.Random("r2-gaps")
        config = env.model.streams[10]
        for frame in range(3):
            for level, tile_x, tile_y in config.tiles():
                # One port with swept gaps for the first frame, two ports for the others
                port = 0 if frame == 0 else rng.randrange(2)
                if frame == 0:
                    await env.wait_for(lambda: env.ingress[0].idle(), step=1)
                    await ClockCycles(env.dut.clk, (tile_x + 8 * tile_y) % 13)
                await env.send(port, tile_header(10, frame, tile_x, tile_y, length=rng.choice((16, 64, 80))))
        await env.wait_quiet()
        dispatched = [tile for tile in env.model.tiles if tile.acc is not None]
        if len(dispatched) != 3 * 32 or len({tile.uid for tile in dispatched}) != 96:
            env.model.error(f"{len(dispatched)} tiles dispatched, expected 96 once each")


class ReviewR9EarlyTlastReleasesReservation(TopTest):

    settings = Settings(seed="r9", watchdog=80_000)

    def configuration(self):
        classes = [ClassConfig(), ClassConfig(limit=400), ClassConfig(), ClassConfig()]
        accs = [AccConfig(cells=512, jobs=2) for _ in range(NUM_ACCS)]
        return classes, accs, streams_of(s11=plain_stream(11, frame_width=16, frame_height=12, max_payload=24576))

    async def scenario(self):
        env = self.env
        for _ in range(11):
            await env.send(_ % 4, tile_header(11, 3, 0, 0, length=24576, tile_class=1), beats=8)
        await env.wait_ingress_idle()
        await env.send(0, tile_header(11, 3, 0, 0, length=24576, tile_class=1))
        await env.wait_quiet()
        good = [tile for tile in env.model.tiles if tile.outcome == ADMITTED]
        if len(good) != 1 or good[0].final != "written":
            env.model.error("the full 384-cell tile after the malformed ones was not admitted and written")


class ReviewR10IngressLineRate(TopTest):

    settings = Settings(seed="r10", watchdog=120_000, result_latency=(2, 12), credit_delay=(1, 2),
                        memory_latency=(4, 20))
    warm_up = 1_000
    window = 20_000
    target = 0.95 * 64

    def configuration(self):
        classes, _, _ = super().configuration()
        accs = [AccConfig(jobs=16, cells=1024) for _ in range(NUM_ACCS)]
        streams = [None] * NUM_STREAMS
        for port in range(4):
            streams[port] = plain_stream(port, frame_width=64, frame_height=32, tile_width=8, tile_height=8,
                                         bytes_per_pixel=1, max_payload=24576)
        return classes, accs, streams

    async def scenario(self):
        env = self.env
        rng = random.Random("r10-lengths")
        for port in range(4):
            config = env.model.streams[port]
            for level, tile_x, tile_y in config.tiles():
                await env.send(port, tile_header(port, 0, tile_x, tile_y, length=rng.randint(4096, 24576)))
        monitor = env.ingress_monitor
        await ClockCycles(env.dut.clk, self.warm_up)
        start = sum(monitor.accepted)
        busy = all(not agent.source.idle() for agent in env.ingress)
        await ClockCycles(env.dut.clk, self.window)
        still_busy = all(not agent.source.idle() for agent in env.ingress)
        rate = (sum(monitor.accepted) - start) * 16 / self.window
        env.log.info("ingress %.2f bytes per cycle over %d cycles, target %.1f", rate, self.window, self.target)
        if not (busy and still_busy):
            env.model.error("a port ran out of tiles inside the measurement window")
        if rate < self.target:
            env.model.error(f"ingress {rate:.2f} bytes per cycle, below the target of {self.target:.1f}")


class ReviewR14StreamOverTileLimit(TopTest):

    settings = Settings(seed="r14", watchdog=30_000)

    def configuration(self):
        classes, accs, _ = super().configuration()
        return classes, accs, [None] * NUM_STREAMS

    async def scenario(self):
        env = self.env
        levels = [LevelConfig.from_frame(512, 512, 16, 16, surface=0x3_0000_0000, buffer_pitch=0x100000, stride=512),
                  LevelConfig.from_frame(32, 32, 16, 16, surface=0x3_1000_0000, buffer_pitch=0x10000, stride=64)]
        config = StreamConfig(last_level=0, levels=levels, ring_base=0xF0_0000_0000)
        await env.program_stream(12, config)
        status = await env.regs.read(reg_stream(12, STREAM_STATUS))
        if status >> 20 & 0x7FF != 1024:
            env.model.error(f"STREAM_STATUS {status:#x} with 1,024 tiles enabled")

        await env.regs.write(reg_stream(12, STREAM_CTRL), 0)
        env.model.set_stream(12, StreamConfig(**{**vars(config), "enable": False}))
        await env.program_stream(12, StreamConfig(**{**vars(config), "last_level": 1}), error=True)
        control = await env.regs.read(reg_stream(12, STREAM_CTRL))
        if control & 1:
            env.model.error(f"STREAM_CTRL {control:#x} after a refused enable")
        await env.send(0, tile_header(12, 0, 0, 0, length=64))
        await env.wait_ingress_idle()
        await ClockCycles(env.dut.clk, 50)


class ReviewRG1GridThenEnable(TopTest):

    settings = Settings(seed="rg1", watchdog=30_000)

    def configuration(self):
        classes, accs, _ = super().configuration()
        return classes, accs, [None] * NUM_STREAMS

    async def program_grid_last(self, index, config, level, error):
        """Programs the stream with one level's LEVEL_GRID as the access just before STREAM_CTRL."""
        writes = config.register_writes(index)
        grid = (reg_level(index, level, LEVEL_GRID), config.levels[level].tiles_x | config.levels[level].tiles_y << 8)
        await self.env.regs.write_all([write for write in writes[:-1] if write != grid] + [grid])
        await self.env.regs.write(*writes[-1], error=error)

    async def scenario(self):
        env = self.env
        small = LevelConfig.from_frame(32, 32, 16, 16, surface=0x3_1000_0000, buffer_pitch=0x10000, stride=64)
        full = LevelConfig.from_frame(512, 512, 16, 16, surface=0x3_0000_0000, buffer_pitch=0x100000, stride=512)
        under = LevelConfig.from_frame(496, 512, 16, 16, surface=0x3_0000_0000, buffer_pitch=0x100000, stride=512)

        # Grid that passes the limit, then ENABLE in the next access
        over = StreamConfig(last_level=1, levels=[full, small], ring_base=0xF0_0000_0000)
        await self.program_grid_last(12, over, 1, error=True)
        control = await env.regs.read(reg_stream(12, STREAM_CTRL))
        if control & 1:
            env.model.error(f"STREAM_CTRL {control:#x} after ENABLE with 1,028 tiles")

        # Grid that brings the stream back under the limit, then ENABLE
        fits = StreamConfig(last_level=1, levels=[under, small], ring_base=0xF0_0000_0000)
        await self.program_grid_last(12, fits, 0, error=False)
        env.model.set_stream(12, fits)
        env.surface.add_stream(12, fits)
        status = await env.regs.read(reg_stream(12, STREAM_STATUS))
        if status >> 20 & 0x7FF != 996:
            env.model.error(f"STREAM_STATUS {status:#x} with 996 tiles enabled")
        await ClockCycles(env.dut.clk, 50)


# RESULTS
class ResultErrorsStaleLateAndCredits(TopTest):

    settings = Settings(seed="results", watchdog=60_000, memory_latency=(4, 30))

    def configuration(self):
        classes, accs, _ = super().configuration()
        return classes, accs, streams_of(s13=plain_stream(13, frame_width=48, frame_height=12, budget=4000, grace=200))

    async def scenario(self):
        env = self.env
        model = env.model

        def is_tile(job, frame, tile_x):
            return (job.header.frame, job.header.tile_x) == (frame, tile_x)

        self.hold_late = self.hold_stale = True
        for agent in env.accs:
            agent.error_when = lambda job: is_tile(job, 0, 1)
            agent.short_when = lambda job: is_tile(job, 0, 2)
            agent.hold = lambda job: (self.hold_late and is_tile(job, 1, 0)) or (self.hold_stale and is_tile(job, 2, 1))
        for frame in range(3):
            for tile_x in range(3):
                await env.send(tile_x, tile_header(13, frame, tile_x, 0, length=150, halo_left=1 if tile_x else 0))
        await env.wait_for(lambda: len([tile for tile in model.tiles if tile.acc is not None]) == 9, step=16)

        # Stale results: another accelerator, a wrong generation, a tag never dispatched
        held = tiles_of(env, frame=2, tile_x=1)[0]
        other = (held.acc + 1) % NUM_ACCS
        verdicts = [await env.accs[other].send_result(held.tag, held.generation, 3),
                    await env.accs[held.acc].send_result(held.tag, (held.generation + 1) % 64, 2)]
        unused = next(tag for tag in range(1024) if tag not in model.tags)
        verdicts.append(await env.accs[0].send_result(unused, 0, 1))
        if verdicts != ["stale"] * 3:
            model.error(f"stale verdicts {verdicts}")
        self.hold_stale = False

        # Frames 0 and 1 close at their deadline, then frame 1's held result comes late
        await env.wait_for(lambda: sum(1 for stream, _ in model.records if stream == 13) >= 2, step=64)
        self.hold_late = False
        await env.wait_quiet()

        # A second result for a written tile
        done = tiles_of(env, frame=2, tile_x=0)[0]
        if await env.accs[done.acc].send_result(done.tag, done.generation, 1) != "stale":
            model.error("second result not predicted stale")

        # Credit returns above the advertised values are clamped and counted once each
        await ClockCycles(env.dut.clk, 16)
        for jobs, cells in ((1, 0), (0, 7), (2, 3)):
            env.accs[5].give_credit(jobs, cells)
            model.counters["CREDIT_ERROR"] += 1
            await ClockCycles(env.dut.clk, 4)

        records = [(fields["frame"], fields["reason"], fields["written"]) for stream, fields in model.records]
        if records != [(0, 1, 1), (1, 1, 2), (2, 0, 3)]:
            model.error(f"records {records}, expected frames 0 and 1 closed at the deadline")


# RESET
class ResetUnderTraffic(TopTest):

    settings = Settings(seed="reset", watchdog=80_000, acc_pause=0.2, result_pause=0.2, memory_pause=0.2,
                        memory_latency=(10, 60))

    def configuration(self):
        classes, accs, _ = super().configuration()
        self.layout = (classes, accs, streams_of(s8=plain_stream(8), s9=plain_stream(9, bytes_per_pixel=3)))
        return self.layout

    async def frames(self, first, count):
        env = self.env
        for frame in range(first, first + count):
            for stream in (8, 9):
                for level, tile_x, tile_y in env.model.streams[stream].tiles():
                    await env.send(env.rng.randrange(4), tile_header(stream, frame, tile_x, tile_y,
                                                                      length=env.rng.randint(1, 2048)))

    async def scenario(self):
        env = self.env
        await self.frames(0, 3)
        await env.wait_for(lambda: env.surface.bursts > 20 and any(not agent.idle() for agent in env.accs), step=4)
        env.log.info("reset at cycle %d with %d bursts seen", env.cycle(), env.surface.bursts)
        await env.reset_fabric(*self.layout)
        await self.frames(0, 3)


# FLUSH
class FlushWhileTileHalfSent(TopTest):

    settings = Settings(seed="flush", watchdog=80_000, memory_latency=(4, 30), credit_delay=(1, 3))
    cause = "register"

    def configuration(self):
        classes, accs, _ = super().configuration()
        accs = [AccConfig(jobs=4, cells=256, affinity=0b0001) for _ in range(NUM_ACCS)]
        accs[2].affinity = 0b1001
        return classes, accs, streams_of(s14=plain_stream(14, frame_width=64, frame_height=24, budget=12000))

    async def scenario(self):
        env = self.env
        model = env.model
        target = env.accs[2]
        self.holding = True
        target.hold = lambda job: self.holding
        for level, tile_x, tile_y in model.streams[14].tiles():
            await env.send((tile_x + tile_y) % 4, tile_header(14, 0, tile_x, tile_y, length=1500 + 16 * tile_x,
                                                              model=3 if tile_x % 2 else 0))

        # Stop accelerator 2 in the middle of a packet, holding a tile, with no credit return pending
        await env.wait_for(lambda: target.sink.active and target.jobs and target.cells_held == 0
                           and target.credits_due == [0, 0], step=1)
        target.sink.pause = True
        await ClockCycles(env.dut.clk, 4)
        if not target.sink.active:
            model.error("accelerator 2 finished its packet before the flush")
        held = [job.tile for job in target.jobs]
        env.log.info("flush of acc 2 holding %d tiles", len(held))
        model.counters["FLUSH"] += 1
        if self.cause == "error":
            target.error_input.value = 1
        else:
            await env.regs.write(reg_acc(2, ACC_CTRL), 0b11)
        await env.wait_for(lambda: target.reset.value == 1, step=1)
        target.sink.pause = False
        self.holding = False
        if self.cause == "error":
            await ClockCycles(env.dut.clk, 40)
            target.error_input.value = 0
        await env.wait_accelerators([2])

        # A result for a tile the flush ended is stale
        if held and await target.send_result(held[0].tag, held[0].generation, 2) != "stale":
            model.error("result after the flush not predicted stale")

        # Tiles that never showed up anywhere were queued for accelerator 2 or cut
        await env.wait_for(lambda: all(agent.idle() for agent in env.accs) and env.memory.idle()
                           and all(tile.acc is None for tile in model.unresolved()[0]), step=64)
        await ClockCycles(env.dut.clk, 500)
        flushed = model.flushed_queue(2)
        if not flushed:
            model.error("no tile was cut or queued at the flush")
        env.log.info("%d tiles held and %d cut or queued at the flush", len(held), len(flushed))
        await env.wait_for(lambda: len([r for s, r in model.records if s == 14]) == 1, step=64)


# DRAIN
class DrainAndIdle(TopTest):

    settings = Settings(seed="drain", watchdog=60_000, memory_latency=(150, 250))

    def configuration(self):
        classes, accs, _ = super().configuration()
        return classes, accs, streams_of(s15=plain_stream(15, bytes_per_pixel=4))

    async def scenario(self):
        env = self.env
        model = env.model
        for level, tile_x, tile_y in model.streams[15].tiles():
            await env.send(tile_x % 4, tile_header(15, 0, tile_x, tile_y, length=400))
        await env.wait_for(lambda: len(env.surface.outstanding) >= 4, step=1)
        await env.regs.write(REG_CTRL, 1)
        await ClockCycles(env.dut.clk, 2)
        issued = env.surface.bursts

        status = await env.regs.read(REG_STATUS)
        if env.surface.outstanding and status & 1:
            model.error(f"STATUS.AXI_IDLE set with {len(env.surface.outstanding)} bursts outstanding")
        await env.wait_for(lambda: env.memory.idle(), step=16)
        await ClockCycles(env.dut.clk, 300)
        status = await env.regs.read(REG_STATUS)
        if not status & 1:
            model.error(f"STATUS.AXI_IDLE clear under DRAIN with nothing outstanding, STATUS {status:#x}")
        if env.surface.bursts > issued + 1:
            model.error(f"{env.surface.bursts - issued} bursts issued under DRAIN")
        waiting = [tile for tile in model.tiles if tile.result == "ok"]
        env.log.info("%d bursts under DRAIN, %d results accepted", env.surface.bursts - issued, len(waiting))
        await env.regs.write(REG_CTRL, 0)


# WRITE ERRORS
class WriteErrors(TopTest):

    settings = Settings(seed="write-errors", watchdog=40_000, memory_latency=(4, 30))

    def configuration(self):
        classes, accs, _ = super().configuration()
        return classes, accs, streams_of(s16=plain_stream(16, budget=5000, grace=100))

    async def scenario(self):
        env = self.env
        config = env.model.streams[16]
        level = config.levels[0]

        # Row 2 of tile (1,0) in frame 0, and the slot of the second record
        origin_x, origin_y, width, _ = level.core(1, 0)
        row = level.surface + (origin_y + 2) * level.stride + origin_x * config.bytes_per_pixel
        env.memory.fail = [(row, row + width * config.bytes_per_pixel),
                           (config.ring_base + 256, config.ring_base + 512)]
        for frame in range(2):
            for level_index, tile_x, tile_y in config.tiles():
                await env.send(tile_y * 2 + tile_x % 2, tile_header(16, frame, tile_x, tile_y, length=120))
        await env.wait_quiet()

        records = [(fields["frame"], fields["reason"], fields["written"]) for _, fields in env.model.records]
        if records != [(0, 1, 5), (1, 0, 6)]:
            env.model.error(f"records {records}, expected frame 0 closed at its deadline without tile (1,0)")



class ErrorFlushWhileTileHalfSent(FlushWhileTileHalfSent):

    settings = Settings(seed="error-flush", watchdog=80_000, memory_latency=(4, 30), credit_delay=(1, 3))
    cause = "error"


# SCHEDULING TARGETS
class TargetTest(TopTest):
    """Accelerators with a fixed service time, so their job credits set the rate the fabric can dispatch."""

    jobs = 4
    acc_cells = 128
    mean_cells = 8.5                   # lengths uniform over 1 to 1,024 bytes
    turnaround = 32                    # result, credit return and decision cycles on top of the service time

    def capacity(self, latencies):
        """Tiles per cycle the accelerators take."""
        return sum(self.jobs / (latency + self.turnaround) for latency in latencies)

    def target_stream(self, index, budget=1_000_000, grace=0):
        return plain_stream(index, frame_width=32, frame_height=8, tile_width=4, tile_height=2, bytes_per_pixel=1,
                            max_payload=1024, max_halo=0, budget=budget, grace=grace)

    async def wait_released(self, stream, frame):
        frames = self.env.model.frames[stream]
        await self.env.wait_for(lambda: frame not in frames.frames and frames.next_frame is not None, step=16)

    async def offer(self, stream, interval, frames, header_fields, until=None):
        """Whole frames of one stream at one tile per interval, never more than four frames open."""
        env = self.env
        rng = self.rng
        config = env.model.streams[stream]
        next_send = float(env.cycle())
        frame = 0
        while (frames is None or frame < frames) and (until is None or env.cycle() < until):
            if frame >= 4:
                await self.wait_released(stream, frame - 4)
                next_send = max(next_send, float(env.cycle()))
            for number, (level, tile_x, tile_y) in enumerate(config.tiles()):
                count = len(env.model.tiles)
                header = tile_header(stream, frame, tile_x, tile_y, length=rng.randint(1, 1024), **header_fields())
                await env.send(rng.randrange(4), header)
                if frame == 0 and number == 0:
                    # The first tile opens the window alone, so the rest wait for it
                    await env.wait_for(lambda: any(tile.header == header for tile in env.model.tiles[count:]), step=1)
                next_send += interval
                wait = int(next_send) - env.cycle()
                if wait > 0:
                    await ClockCycles(env.dut.clk, wait)
            frame += 1
        return frame


class SharingWeights(TargetTest):
    """Classes 1 to 3 weighted 4:2:1, each offered 150% of its share of what the accelerators take."""

    settings = Settings(seed="sharing", watchdog=300_000, result_latency=(640, 640))
    # The smallest quantum covers the largest tile, so one quantum addition lets every class dispatch
    weights = {1: 64, 2: 32, 3: 16}                   # class to quantum in cells
    streams = {1: 1, 2: 2, 3: 3}                      # class to stream
    overload = 1.5
    window = 8192
    warm_up = 8192                                    # cells dispatched before the first window
    offer_cycles = 100_000
    tolerance = 3.0                                   # percentage points
    backlog = 2 * NUM_ACCS                            # tiles decided but not yet presented, at most

    def configuration(self):
        classes = [ClassConfig()] + [ClassConfig(weight=self.weights[index]) for index in (1, 2, 3)]
        accs = [AccConfig(jobs=self.jobs, cells=self.acc_cells) for _ in range(NUM_ACCS)]
        streams = streams_of(**{f"s{stream}": self.target_stream(stream) for stream in self.streams.values()})
        return classes, accs, streams

    async def scenario(self):
        env = self.env
        self.rng = random.Random("sharing-traffic")
        capacity = self.capacity([self.settings.result_latency[0]] * NUM_ACCS) * self.mean_cells
        total = sum(self.weights.values())
        start = env.cycle()
        self.offer_end = start + self.offer_cycles
        senders = []
        for tile_class, stream in self.streams.items():
            rate = self.overload * capacity * self.weights[tile_class] / total
            env.log.info("class %d offered %.3f cells per cycle, %.1f cycles per tile", tile_class, rate,
                         self.mean_cells / rate)
            fields = partial(dict, tile_class=tile_class, model=tile_class)
            senders.append(cocotb.start_soon(self.offer(stream, self.mean_cells / rate, None, fields,
                                                        until=self.offer_end)))
        for sender in senders:
            await sender
        await env.wait_quiet()
        self.measure(start, capacity)

    def measure(self, start, capacity):
        env = self.env
        model = env.model
        tiles = [tile for tile in model.tiles if tile.outcome == ADMITTED and tile.header.tile_class in self.weights]
        dispatched = sorted((tile for tile in tiles if tile.dispatch_cycle is not None),
                            key=lambda tile: (tile.dispatch_cycle, tile.acc))
        if len(dispatched) != len(tiles):
            model.error(f"{len(tiles) - len(dispatched)} of {len(tiles)} tiles never dispatched")

        # Measured range from the end of the warm-up to the end of the offered load
        cells = 0
        first = len(dispatched)
        for position, tile in enumerate(dispatched):
            if cells >= self.warm_up:
                first = position
                break
            cells += tile.cells
        last = bisect.bisect_left([tile.dispatch_cycle for tile in dispatched], self.offer_end)
        measured = dispatched[first:last]
        measured_cells = sum(tile.cells for tile in measured)
        if measured_cells < 3 * self.window:
            model.error(f"{measured_cells} cells measured, fewer than three windows")
            return
        span = measured[-1].dispatch_cycle - measured[0].dispatch_cycle
        env.log.info("measured %d cells in %d tiles over cycles %d to %d, %.3f cells per cycle "
                     "(%.3f expected of the accelerators)", measured_cells, len(measured), measured[0].dispatch_cycle,
                     measured[-1].dispatch_cycle, measured_cells / max(span, 1), capacity)

        # Every class must have tiles waiting at every dispatch, beyond those already decided
        for tile_class in self.weights:
            own = [tile for tile in tiles if tile.header.tile_class == tile_class]
            never = float("inf")
            waiting = [(tile.end_cycle + 64, never if tile.dispatch_cycle is None else tile.dispatch_cycle)
                       for tile in own if tile.dispatch_cycle is None or tile.end_cycle + 64 < tile.dispatch_cycle]
            ready = sorted(pair[0] for pair in waiting)
            gone = sorted(pair[1] for pair in waiting)
            fewest = min(bisect.bisect_right(ready, tile.dispatch_cycle)
                         - bisect.bisect_right(gone, tile.dispatch_cycle) for tile in measured)
            env.log.info("class %d: at least %d tiles waiting at every measured dispatch", tile_class, fewest)
            if fewest <= self.backlog:
                model.error(f"class {tile_class} had {fewest} tiles waiting at a measured dispatch, so it was "
                            f"not backlogged throughout")

        # Sliding windows, one starting at every measured tile and ending once it holds 8,192 cells
        worst = {tile_class: (0.0, None) for tile_class in self.weights}
        low = {tile_class: 100.0 for tile_class in self.weights}
        high = {tile_class: 0.0 for tile_class in self.weights}
        per_class = {tile_class: 0 for tile_class in self.weights}
        total = 0
        end = 0
        windows = 0
        for begin in range(len(measured)):
            while end < len(measured) and total < self.window:
                per_class[measured[end].header.tile_class] += measured[end].cells
                total += measured[end].cells
                end += 1
            if total < self.window:
                break
            windows += 1
            for tile_class, weight in self.weights.items():
                share = 100.0 * per_class[tile_class] / total
                low[tile_class] = min(low[tile_class], share)
                high[tile_class] = max(high[tile_class], share)
                error = share - 100.0 * weight / sum(self.weights.values())
                if abs(error) > abs(worst[tile_class][0]):
                    worst[tile_class] = (error, measured[begin].dispatch_cycle)
            per_class[measured[begin].header.tile_class] -= measured[begin].cells
            total -= measured[begin].cells

        env.log.info("%d sliding windows of %d cells, %.1f disjoint", windows, self.window,
                     measured_cells / self.window)
        for tile_class, weight in self.weights.items():
            target = 100.0 * weight / sum(self.weights.values())
            own = sum(tile.cells for tile in measured if tile.header.tile_class == tile_class)
            share = 100.0 * own / measured_cells
            error, cycle = worst[tile_class]
            env.log.info("class %d: weight %.1f%%, share %.2f%% overall, %.2f%% to %.2f%% per window, "
                         "worst %+.2f points (window from cycle %s)", tile_class, target, share, low[tile_class],
                         high[tile_class], error, cycle)
            if abs(error) > self.tolerance:
                model.error(f"class {tile_class}: window from cycle {cycle} is {error:+.2f} points off its weight "
                            f"of {target:.1f}%, beyond {self.tolerance} points")


class Deadlines(TargetTest):
    """Frames of four streams arrive in bursts at 85% of what the accelerators take. The frames of the two loose
    streams come first and the frames of the two tight streams right behind them, on the same models, so tiles
    queue and the dispatch order decides which deadlines are met."""

    settings = Settings(seed="deadlines", watchdog=240_000, result_latency=(600, 600))
    traffic_seed = "deadline-traffic"
    slow_latency = 900                                # accelerators 4 to 7
    load = 0.85
    groups = 12                                       # bursts, one frame of every stream each
    budgets = {24: 6000, 25: 6000, 26: 2400, 27: 2400}
    models = (1, 2)
    target = 0.99

    def jobs_time(self, acc):
        return self.latencies()[acc] + self.turnaround

    def latencies(self):
        fast = self.settings.result_latency[0]
        return [fast if index < NUM_ACCS // 2 else self.slow_latency for index in range(NUM_ACCS)]

    def configuration(self):
        # A quantum below the largest tile (16 cells) costs one decision per missing cell after each dispatch,
        # which would hold a burst back by hundreds of cycles, so the quantum covers it
        classes = [ClassConfig(weight=16)] + [ClassConfig() for _ in range(3)]
        accs = []
        for latency in self.latencies():
            estimates = [0] * NUM_MODELS
            for model in self.models:
                estimates[model] = latency
            accs.append(AccConfig(jobs=self.jobs, cells=self.acc_cells, estimates=estimates))
        tiles = self.target_stream(0).expected_tiles()
        self.period = len(self.budgets) * tiles / (self.load * self.capacity(self.latencies()))
        streams = streams_of(**{f"s{stream}": self.target_stream(stream, budget=budget, grace=20_000)
                                for stream, budget in self.budgets.items()})
        return classes, accs, streams

    async def body(self):
        # The decisions are followed from the end of the reset, because the turns start there
        self.decisions = DecisionMonitor(self.env)
        self.decisions.start()
        await super().body()

    async def record_opens(self):
        frames = self.env.model.frames
        while True:
            for stream in self.budgets:
                for frame, state in frames[stream].frames.items():
                    self.opens.setdefault((stream, frame), state.opened_after)
            await ClockCycles(self.env.dut.clk, 32)

    async def burst(self, stream, frame):
        """One whole frame queued on the four ports at once."""
        env = self.env
        for number, (level, tile_x, tile_y) in enumerate(env.model.streams[stream].tiles()):
            count = len(env.model.tiles)
            header = tile_header(stream, frame, tile_x, tile_y, length=self.rng.randint(1, 1024),
                                 model=self.rng.choice(self.models))
            await env.send(self.rng.randrange(4), header)
            if frame == 0 and number == 0:
                # The first tile opens the window alone, so the rest wait for it
                await env.wait_for(lambda: any(tile.header == header for tile in env.model.tiles[count:]), step=1)

    async def scenario(self):
        env = self.env
        self.rng = random.Random(self.traffic_seed)
        for index in range(NUM_ACCS // 2, NUM_ACCS):
            env.accs[index].settings = replace(self.settings, result_latency=(self.slow_latency, self.slow_latency))
        env.log.info("a burst of %d frames every %.0f cycles, budgets %s", len(self.budgets), self.period,
                     self.budgets)
        self.opens = {}
        recorder = cocotb.start_soon(self.record_opens())
        start = env.cycle()
        for group in range(self.groups):
            due = start + int(group * self.period)
            if env.cycle() < due:
                await ClockCycles(env.dut.clk, due - env.cycle())
            elif group:
                env.log.warning("burst %d starts %d cycles behind its time", group, env.cycle() - due)
            for stream in self.budgets:
                if group >= 4:
                    await self.wait_released(stream, group - 4)
                await self.burst(stream, group)
        await env.wait_quiet()
        recorder.cancel()
        await self.measure()

    def replayed_on_time(self, admitted, deadlines, order):
        """On-time tiles when the accelerators take the same arrivals in the given order (see model.service)."""
        model = self.env.model
        servers = [Server(config.jobs, self.jobs_time(index), config.estimates)
                   for index, config in enumerate(model.accs)]
        arrivals = [Arrival(tile.uid, tile.end_cycle, deadlines[tile.uid], tile.header.model,
                            1 + payload_beats(tile.header.length)) for tile in admitted]
        return len(on_time(arrivals, servers, replay(arrivals, servers, order)))

    async def measure(self):
        env = self.env
        model = env.model
        fastest = {model_number: min(config.estimates[model_number] for config in model.accs if config.enable)
                   for model_number in self.models}
        tiles = [tile for tile in model.tiles if tile.header.stream in self.budgets]
        admitted = [tile for tile in tiles if tile.outcome == ADMITTED]
        sent = self.groups * len(self.budgets) * self.target_stream(0).expected_tiles()
        if len(admitted) != len(tiles) or len(tiles) != sent:
            model.error(f"{len(admitted)} of {len(tiles)} tiles admitted, {sent} sent")

        on_time_count = 0
        late_bound = 0
        misses = []
        closest = {stream: None for stream in self.budgets}
        deadlines = {}
        for tile in admitted:
            header = tile.header
            deadline = deadlines[tile.uid] = self.opens[(header.stream, header.frame)] + self.budgets[header.stream]
            if tile.dispatch_cycle is None:
                misses.append((tile, None, deadline))
                continue
            latest = deadline - model.accs[tile.acc].estimates[header.model]
            spare = latest - tile.dispatch_cycle
            if closest[header.stream] is None or spare < closest[header.stream]:
                closest[header.stream] = spare
            if tile.dispatch_cycle <= latest:
                on_time_count += 1
            else:
                misses.append((tile, latest, deadline))
            if tile.dispatch_cycle > deadline - fastest[header.model]:
                late_bound += 1
        self.decisions.stop()
        judged = self.decisions.legal
        env.log.info("%d decisions followed, %d dispatches and %d drops checked against the legal set",
                     len(judged.verdicts), judged.checked_dispatches, judged.checked_drops)
        outside = self.decisions.errors + [verdict.fault for verdict in judged.faults]
        for error in outside[:10]:
            model.error(f"scheduler decision outside the legal set: {error}")
        if len(outside) > 10:
            model.error(f"{len(outside)} scheduler decisions outside the legal set in all")
        faulty_misses = 0
        for tile, latest, deadline in misses:
            header = tile.header
            if latest is None:
                env.log.warning("miss: stream %d frame %d tile (%d,%d) never dispatched, deadline %d, not judged "
                                "because its tag was never seen", header.stream, header.frame, header.tile_x,
                                header.tile_y, deadline)
                continue
            env.log.warning("miss: stream %d frame %d tile (%d,%d) model %d on acc %d presented at %d, "
                            "latest start %d, %d cycles late", header.stream, header.frame, header.tile_x,
                            header.tile_y, header.model, tile.acc, tile.dispatch_cycle, latest,
                            tile.dispatch_cycle - latest)
            reasons, faults, head_at, committed = self.decisions.judge(header.stream, tile.tag, tile.end_cycle,
                                                                       latest)
            text = ", ".join(f"{reason} {count}" for reason, count in sorted(reasons.items(), key=lambda item: -item[1]))
            where = (f"head from {head_at}" if head_at is not None else "never its stream's head in time")
            where += f", committed at {committed}" if committed is not None else ""
            if faults:
                faulty_misses += 1
                env.log.warning("  design fault: %d of the decisions from its ready time %d to its latest start "
                                "left the legal set, first at turn %d (%s)", len(faults), tile.end_cycle,
                                faults[0].turn, where)
            else:
                env.log.warning("  allowed by the specification, decisions from its ready time %d to its latest "
                                "start: %s (%s)", tile.end_cycle, text or "none, no accelerator could take a turn", where)
        env.log.info("%d misses allowed by the specification, %d at a design fault", len(misses) - faulty_misses,
                     faulty_misses)

        # The same arrivals replayed in the model, in admission order and in least-slack order
        total = max(len(admitted), 1)
        fraction = on_time_count / total
        admission = self.replayed_on_time(admitted, deadlines, ADMISSION_ORDER) / total
        least_slack = self.replayed_on_time(admitted, deadlines, SLACK_ORDER) / total
        env.log.info("%d of %d tiles dispatched by their latest start, %.2f%% (target %.0f%%), %d misses",
                     on_time_count, len(admitted), 100 * fraction, 100 * self.target, len(misses))
        env.log.info("replay of the same arrivals: admission order %.2f%% on time, least slack %.2f%%",
                     100 * admission, 100 * least_slack)
        for stream in self.budgets:
            own = [tile for tile in admitted if tile.header.stream == stream]
            missed = sum(1 for tile, _, _ in misses if tile.header.stream == stream)
            env.log.info("stream %d: budget %d, %d of %d tiles missed, least spare %s cycles", stream,
                         self.budgets[stream], missed, len(own), closest[stream])

        # Job slots in use over the run, with the same turnaround as the offered rate
        presented = [tile.dispatch_cycle for tile in admitted if tile.dispatch_cycle is not None]
        span = max(presented) - min(presented)
        busy = sum(self.jobs_time(tile.acc) for tile in admitted if tile.acc is not None)
        env.log.info("accelerator job slots %.1f%% busy over cycles %d to %d",
                     100 * busy / (NUM_ACCS * self.jobs * span), min(presented), max(presented))
        if fraction < self.target:
            model.error(f"{100 * fraction:.2f}% of tiles dispatched by their latest start, below "
                        f"{100 * self.target:.0f}%")
        if admission >= self.target:
            model.error(f"admission order would also reach {100 * admission:.2f}%, so the workload does not test "
                        f"the order")
        if least_slack < self.target:
            model.error(f"least-slack order reaches only {100 * least_slack:.2f}% in the replay, so the budgets "
                        f"are not feasible")

        # A tile late at its decision is presented after its late time, so that count bounds LATE_DISPATCH
        late = dict(zip(COUNTER_NAMES, await env.regs.counters()))["LATE_DISPATCH"]
        env.log.info("LATE_DISPATCH %d, %d tiles presented after their late time", late, late_bound)
        if late > late_bound:
            model.error(f"LATE_DISPATCH {late} with only {late_bound} tiles presented after their late time")
        model.counters["LATE_DISPATCH"] = min(late, late_bound)


# ONE FRAME END TO END
class OneFrameEndToEnd(TopTest):
    """Two tiles of one frame from admission to the record read back, short enough for the netlist."""

    settings = Settings(seed="one-frame", watchdog=20_000)

    def configuration(self):
        classes, accs, _ = super().configuration()
        return classes, accs, streams_of(s2=plain_stream(2, frame_width=32, frame_height=12))

    async def scenario(self):
        env = self.env
        model = env.model
        await env.send(0, tile_header(2, 0, 0, 0, length=256))
        await env.send(1, tile_header(2, 0, 1, 0, length=96))
        await env.wait_quiet()

        finals = [(tile.outcome, tile.final, tile.acc is not None) for tile in model.tiles]
        if finals != [(ADMITTED, "written", True)] * 2:
            model.error(f"tiles (outcome, final, dispatched): {finals}")
        if env.software.checked[2] != 1 or model.frames[2].ring_read != 1:
            model.error(f"stream 2: {env.software.checked[2]} records checked, RING_READ "
                        f"{model.frames[2].ring_read}, expected one record read and freed")


# TESTS
@cocotb.test()
async def test_registers_after_reset(dut):
    """Reset values, read-only and W1C behaviour, byte strobes, unmapped addresses and LEVEL_BASE."""
    await uvm_root().run_test(RegistersAfterReset)


@cocotb.test()
async def test_random_traffic(dut):
    """Four ports, eight accelerators, several streams and levels, random geometry and backpressure everywhere."""
    await uvm_root().run_test(RandomTraffic)


@cocotb.test()
async def test_header_checks_and_malformed(dut):
    """Each header drop reason, dropped payloads discarded to tlast, and early and late tlast."""
    await uvm_root().run_test(HeaderChecksAndMalformed)


@cocotb.test()
async def test_header_only_tlast(dut):
    """A header beat with tlast whose header passes is dropped as malformed without admission."""
    await uvm_root().run_test(HeaderOnlyTile)


@cocotb.test()
async def test_class_limits_and_room(dut):
    """Cell limit, shared room and tag limit drops with exact counts, then the dropped tiles admitted later."""
    await uvm_root().run_test(ClassLimitAndNoRoom)


@cocotb.test()
async def test_s1_window_restart(dut):
    """Window drops (old, ahead, closed), four frames in flight across the wrap, restart and deadline close."""
    await uvm_root().run_test(FrameWindowAndWrap)


@cocotb.test()
async def test_result_errors_and_credits(dut):
    """Result with tuser, short result, stale and late results, deadline closes and clamped credit returns."""
    await uvm_root().run_test(ResultErrorsStaleLateAndCredits)


@cocotb.test()
async def test_flush_mid_tile(dut):
    """A register flush of accelerator 2 while a tile is half sent: its held, queued and cut tiles end missing."""
    await uvm_root().run_test(FlushWhileTileHalfSent)


@cocotb.test()
async def test_error_flush_mid_tile(dut):
    """acc_error raised while accelerator 2 is half way through a tile: the same outcome as a register flush."""
    await uvm_root().run_test(ErrorFlushWhileTileHalfSent)


@cocotb.test()
async def test_reset_under_traffic(dut):
    """A fabric reset in the middle of traffic, outputs low during it, an access right after it, then clean frames."""
    await uvm_root().run_test(ResetUnderTraffic)


@cocotb.test()
async def test_s3_drain_idle(dut):
    """With CTRL.DRAIN set no burst starts, and STATUS.AXI_IDLE comes only when none is outstanding."""
    await uvm_root().run_test(DrainAndIdle)


@cocotb.test()
async def test_write_errors(dut):
    """SLVERR on one burst of a tile ends it missing, and SLVERR on a record still advances the ring."""
    await uvm_root().run_test(WriteErrors)


@cocotb.test()
async def test_r1_surface_buffers(dut):
    """R1: frames 7 and 8 both write tile (3,2); frame 7's result lands last, and each stays in its own buffer."""
    await uvm_root().run_test(ReviewR1SameTileTwoFrames)


@cocotb.test()
async def test_r2_enqueue_meets_dequeue(dut):
    """R2: one stream whose ready list holds at most one tile, so enqueues meet dequeues; none lost or doubled."""
    await uvm_root().run_test(ReviewR2OneEntryReadyList)


@cocotb.test()
async def test_r4_class_limit_no_stall(dut):
    """R4: with class 1 at its limit on port 0, the class 0 tiles behind it on that port are admitted and written."""
    await uvm_root().run_test(ReviewR4ClassAtLimitKeepsPortFlowing)


@cocotb.test()
async def test_r9_malformed_releases(dut):
    """R9: eleven 384-cell tiles ending after two cells leave no reservation, so a 384-cell tile of the class fits."""
    await uvm_root().run_test(ReviewR9EarlyTlastReleasesReservation)


@cocotb.test()
async def test_r10_throughput(dut):
    """R10: back-to-back tiles of 4 to 24 KiB on all four ports; prints ingress bytes per cycle against 95%."""
    await uvm_root().run_test(ReviewR10IngressLineRate)


@cocotb.test()
async def test_r14_tile_limit(dut):
    """R14: ENABLE is refused with PSLVERR when the levels up to LAST_LEVEL hold more than 1,024 tiles."""
    await uvm_root().run_test(ReviewR14StreamOverTileLimit)


@cocotb.test()
async def test_rg1_grid_then_enable(dut):
    """RG1: a LEVEL_GRID write in the access before ENABLE is seen by the 1,024-tile check, both ways."""
    await uvm_root().run_test(ReviewRG1GridThenEnable)


@cocotb.test()
async def test_s4_tag_reservation(dut):
    """S4: class 0 holds every unreserved tag with its tiles queued, and classes 1 to 3 still flow on all four ports."""
    await uvm_root().run_test(ReviewS4TagsHeldByBlockedClass)


@cocotb.test()
async def test_sharing_weights(dut):
    """Classes weighted 4:2:1 at 150% load, each class's cell share per 8,192-cell window printed against 3 points."""
    await uvm_root().run_test(SharingWeights)


@cocotb.test()
async def test_deadlines(dut):
    """Bursts of loose and tight frames at 85% load: on-time fraction against 99%, admission order replayed below it."""
    await uvm_root().run_test(Deadlines)


class DeadlinesSecondSeed(Deadlines):
    settings = replace(Deadlines.settings, seed="deadlines-2")
    traffic_seed = "deadline-traffic-2"


class DeadlinesThirdSeed(Deadlines):
    settings = replace(Deadlines.settings, seed="deadlines-3")
    traffic_seed = "deadline-traffic-3"


@cocotb.test()
async def test_deadlines_seed2(dut):
    """The deadline target on a second fixed seed of the traffic and the models."""
    await uvm_root().run_test(DeadlinesSecondSeed)


@cocotb.test()
async def test_deadlines_seed3(dut):
    """The deadline target on a third fixed seed of the traffic and the models."""
    await uvm_root().run_test(DeadlinesThirdSeed)

@cocotb.test()
async def test_one_frame_end_to_end(dut):
    """Two tiles of one frame admitted, dispatched, written and their completion record read and freed."""
    await uvm_root().run_test(OneFrameEndToEnd)
