import numpy as np

from ytd_fields import WORD_BYTES, ceil_div


class Level:
    def __init__(self, tile_width, tile_height, frame_width, frame_height, surface_base,
                 buffer_pitch, stride, tile_base=0):
        self.tile_width = tile_width
        self.tile_height = tile_height
        self.frame_width = frame_width
        self.frame_height = frame_height
        self.tiles_x = ceil_div(frame_width, tile_width)
        self.tiles_y = ceil_div(frame_height, tile_height)
        self.surface_base = surface_base
        self.buffer_pitch = buffer_pitch
        self.stride = stride
        self.tile_base = tile_base

    def cfg(self):
        return dict(tiles_x=self.tiles_x, tiles_y=self.tiles_y, tile_width=self.tile_width,
                    tile_height=self.tile_height, frame_width=self.frame_width,
                    frame_height=self.frame_height, surface_base=self.surface_base,
                    buffer_pitch=self.buffer_pitch, stride=self.stride, tile_base=self.tile_base)

    def buffer_base(self, frame):
        return self.surface_base + (frame % 4) * self.buffer_pitch

    def buffer_bytes(self, bytes_per_pixel):
        return (self.frame_height - 1) * self.stride + self.frame_width * bytes_per_pixel


class ResultTile:
    """One result as the accelerator returns it, with the core bytes it must leave in memory."""

    def __init__(self, rng, tag, gen, stream, frame, level_index, level, bytes_per_pixel,
                 tile_x, tile_y, halo=(0, 0, 0, 0), frame_seq=None):
        self.tag = tag
        self.gen = gen
        self.stream = stream
        self.frame = frame
        self.frame_seq = frame if frame_seq is None else frame_seq
        self.level_index = level_index
        self.level = level
        self.bpp = bytes_per_pixel
        self.tile_x = tile_x
        self.tile_y = tile_y
        self.halo_left, self.halo_right, self.halo_top, self.halo_bottom = halo
        self.core_width = min(level.tile_width, level.frame_width - tile_x * level.tile_width)
        self.core_height = min(level.tile_height, level.frame_height - tile_y * level.tile_height)
        self.width = self.halo_left + self.core_width + self.halo_right
        self.height = self.halo_top + self.core_height + self.halo_bottom
        self.row_bytes = self.width * bytes_per_pixel
        self.row_beats = ceil_div(self.row_bytes, WORD_BYTES)
        self.tile_index = level.tile_base + tile_y * level.tiles_x + tile_x
        self.rows = rng.integers(0, 256, size=(self.height, self.row_bytes), dtype=np.uint8)

        # Outcome bookkeeping
        self.acc = None
        self.bytes_written = 0
        self.bursts_open = 0
        self.b_error = False
        self.ends = []
        self.dones = []
        self.tracker_ok = None
        self.optional = False
        self.timed_out_cycle = None

    @property
    def tag_id(self):
        return (self.gen << 10) | self.tag

    @property
    def context(self):
        return self.stream * 4 + self.frame % 4

    def desc(self):
        return dict(stream=self.stream, frame=self.frame, level=self.level_index,
                    tile_x=self.tile_x, tile_y=self.tile_y, model=0, tile_class=0,
                    payload_len=64, cells=1, halo_left=self.halo_left,
                    halo_right=self.halo_right, halo_top=self.halo_top,
                    halo_bottom=self.halo_bottom, core_width=self.core_width,
                    core_height=self.core_height, tile_index=self.tile_index)

    def packet(self, extra_beats=0, cut_beats=0):
        """Header beat, then each row padded to whole beats."""
        header = self.tag_id.to_bytes(WORD_BYTES, "little")
        padded = np.zeros((self.height, self.row_beats * WORD_BYTES), dtype=np.uint8)
        padded[:, :self.row_bytes] = self.rows
        body = padded.tobytes()
        if cut_beats:
            body = body[:len(body) - cut_beats * WORD_BYTES]
        body += bytes(extra_beats * WORD_BYTES)
        return header + body

    def core_bytes(self):
        """Address and value of every core byte."""
        base = self.level.buffer_base(self.frame)
        origin_x = self.tile_x * self.level.tile_width
        origin_y = self.tile_y * self.level.tile_height
        first = self.halo_left * self.bpp
        length = self.core_width * self.bpp
        for y in range(self.core_height):
            address = base + (origin_y + y) * self.level.stride + origin_x * self.bpp
            yield address, y, self.rows[self.halo_top + y, first:first + length]

    def core_size(self):
        return self.core_width * self.core_height * self.bpp


class Surfaces:
    """Expected contents of every surface buffer in use, with a background pattern."""

    def __init__(self, rng):
        self.rng = rng
        self.regions = {}

    def add(self, key, base, size):
        background = self.rng.integers(0, 256, size=size, dtype=np.uint8)
        self.regions[key] = [base, background.copy(), background, np.zeros(size, dtype=bool)]
        return background

    def place(self, key, tile, required):
        base, expected, _, optional = self.regions[key]
        for address, _, values in tile.core_bytes():
            offset = address - base
            expected[offset:offset + len(values)] = values
            if not required:
                optional[offset:offset + len(values)] = True

    def compare(self, key, memory):
        base, expected, background, optional = self.regions[key]
        actual = np.frombuffer(memory.read(base, len(expected)), dtype=np.uint8)
        wrong = actual != expected
        wrong &= ~(optional & (actual == background))
        return np.flatnonzero(wrong), actual, expected
