import random

import cocotb
from pyuvm import uvm_root

from env.environment import Settings, TopTest
from env.traffic import FrameTraffic
from model.spec import NUM_STREAMS, NUM_TAGS, AccConfig, LevelConfig, StreamConfig
from model.ytd_model import ADMITTED

TAG_STREAMS = (2, 9, 17, 30)
FRAME_WINDOW = 4


def small_tile_stream(index):
    """64 tiles of 8 x 12 pixels a frame, with payloads of one cell."""
    level = LevelConfig.from_frame(64, 96, 8, 12, surface=0x2_0000_0000 * (index + 1) + 0x7C1, buffer_pitch=0x20000,
                                   stride=0x200)
    return StreamConfig(bytes_per_pixel=2, max_payload=64, max_halo=0, ring_base=0xF0_0000_0000 + index * 0x10000,
                        ring_log2=3, levels=[level])


class TagReuse(TopTest):
    """Every tag held at once, twice, with the results kept back, then new tiles once they end."""

    settings = Settings(seed="tag-reuse", watchdog=300_000, result_latency=(2, 12), credit_delay=(1, 2))

    def configuration(self):
        classes, _, _ = super().configuration()
        accs = [AccConfig(jobs=16, cells=256) for _ in range(8)]
        streams = [None] * NUM_STREAMS
        self.streams = {}
        for index in TAG_STREAMS:
            streams[index] = self.streams[index] = small_tile_stream(index)
        return classes, accs, streams

    async def frames(self, first, count, seed):
        env = self.env
        first_frames = {index: (first + index) & 0xFFFF for index in self.streams}
        traffic = FrameTraffic(env, random.Random(seed), self.streams, first_frames, count, [0], list(range(4)))
        await traffic.run()
        await env.wait_ingress_idle()

    async def scenario(self):
        env = self.env
        self.holding = False
        for agent in env.accs:
            agent.hold = lambda job: self.holding

        # Two rounds that each hold all 1,024 tags, the second from tags that ended
        frame = 0xFFFC
        for round_index in range(2):
            self.holding = True
            await self.frames(frame, FRAME_WINDOW, f"tag-reuse-{round_index}")
            held = [tile for tile in env.model.tiles if tile.outcome == ADMITTED and tile.final is None]
            if len(held) != NUM_TAGS:
                env.model.error(f"round {round_index}: {len(held)} tiles hold tags, expected all {NUM_TAGS}")
            self.holding = False
            await env.wait_quiet()
            frame += FRAME_WINDOW

        # New tiles take the tags that ended last
        await self.frames(frame, 1, "tag-reuse-last")
        await env.wait_quiet()
        admitted = [tile for tile in env.model.tiles if tile.outcome == ADMITTED]
        unwritten = [tile.uid for tile in admitted if tile.final != "written"]
        if unwritten:
            env.model.error(f"{len(unwritten)} admitted tiles not written, first {unwritten[:4]}")
        env.log.info(f"{len(admitted)} tiles admitted and written")


@cocotb.test()
async def test_tag_reuse(dut):
    """Every tag held at once, twice, with the results kept back, then new tiles once they end."""
    await uvm_root().run_test(TagReuse)
