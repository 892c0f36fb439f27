"""Random stream geometry and frame traffic that keeps within each stream's frame window."""

from model.spec import Header, LevelConfig, StreamConfig

SURFACE_SPACING = 1 << 32


def random_stream(rng, index, max_grid=4, max_levels=3, wide=False):
    """A stream whose rows start at odd byte offsets and cross 4 KB boundaries, wide enough for long bursts."""
    bytes_per_pixel = 4 if wide else rng.randint(1, 4)
    last_level = rng.randrange(max_levels)
    levels = []
    base = index * SURFACE_SPACING + 0x1000 - rng.randint(1, 40) * 2 + 1
    for level in range(4):
        tile_width = rng.randint(130, 200) if wide else rng.randint(6, 24)
        tile_height = rng.randint(2, 4) if wide else rng.randint(3, 10)
        frame_width = rng.randint(tile_width, tile_width * max_grid)
        frame_height = rng.randint(tile_height, tile_height * max_grid)
        stride = frame_width * bytes_per_pixel + rng.randint(0, 300) * 2 + 1
        pitch = (frame_height * stride + 0xFFF) & ~0xFFF
        levels.append(LevelConfig.from_frame(frame_width, frame_height, tile_width, tile_height,
                                             surface=base, buffer_pitch=pitch, stride=stride))
        base += 4 * pitch + 0x10000
    return StreamConfig(last_level=last_level, bytes_per_pixel=bytes_per_pixel, max_payload=1536, max_halo=3,
                        ring_base=0xF0_0000_0000 + index * 0x10_0000, ring_log2=2, levels=levels)


def random_halos(rng, level, tile_x, tile_y, max_halo):
    return {
        "halo_left": 0 if tile_x == 0 else rng.randint(0, max_halo),
        "halo_right": 0 if tile_x == level.tiles_x - 1 else rng.randint(0, max_halo),
        "halo_top": 0 if tile_y == 0 else rng.randint(0, max_halo),
        "halo_bottom": 0 if tile_y == level.tiles_y - 1 else rng.randint(0, max_halo),
    }


def frame_headers(rng, stream, config, frame, models, classes):
    headers = []
    for level, tile_x, tile_y in config.tiles():
        halos = random_halos(rng, config.levels[level], tile_x, tile_y, config.max_halo)
        headers.append(Header(frame=frame & 0xFFFF, stream=stream, level=level, tile_x=tile_x, tile_y=tile_y,
                              model=rng.choice(models), tile_class=rng.choice(classes),
                              length=rng.randint(1, config.max_payload), reserved=rng.getrandbits(40),
                              **halos))
    return headers


class FrameTraffic:
    """Sends whole frames of several streams on random ports, never more than four frames ahead."""

    def __init__(self, env, rng, streams, first_frames, frame_count, models, classes):
        self.env = env
        self.rng = rng
        self.streams = streams
        self.first_frames = first_frames
        self.frame_count = frame_count
        self.models = models
        self.classes = classes

    def released(self, stream, frame):
        frames = self.env.model.frames[stream]
        return frame not in frames.frames and frames.next_frame is not None

    async def run(self):
        env = self.env
        for round_index in range(self.frame_count):
            for stream, config in self.streams.items():
                frame = (self.first_frames[stream] + round_index) & 0xFFFF
                if round_index >= 4:
                    older = (frame - 4) & 0xFFFF
                    await env.wait_for(lambda: self.released(stream, older), step=32)
                headers = frame_headers(self.rng, stream, config, frame, self.models, self.classes)
                self.rng.shuffle(headers)
                if round_index == 0:
                    # The first tile opens the window alone, so it goes first and is waited for
                    first = headers.pop(0)
                    count = len(env.model.tiles)
                    await env.send(self.rng.randrange(4), first)
                    await env.wait_for(lambda: any(tile.header == first for tile in env.model.tiles[count:]))
                for header in headers:
                    await env.send(self.rng.randrange(4), header)

