"""Transaction-level reference model of the fabric, written from the interface specification."""

import zlib
from collections import Counter
from dataclasses import dataclass, field

import numpy as np

from .spec import (
    AXI_BYTES, BEAT_BYTES, CONTEXTS_PER_STREAM, COUNTER_NAMES, INGRESS_MASK, NUM_CELLS, NUM_CLASSES, NUM_TAGS,
    TILES_PER_FRAME, ceil_div, signed16,
)

# TILE OUTCOMES
ADMITTED = "ADMITTED"
MALFORMED = "MALFORMED"
WAITING = "WAITING"                   # header taken while no tag was free, admission still to come

OPEN, CLOSING, CLOSED = "open", "closing", "closed"
CLOSE_COMPLETE, CLOSE_DEADLINE = 0, 1


# HEADER CHECKS
def header_drop(streams, header):
    """Counter of the first failing header check, or None when the header passes."""
    stream = streams[header.stream]
    if not stream.enable:
        return "DROP_DISABLED"
    if header.level > stream.last_level:
        return "DROP_LEVEL"
    level = stream.levels[header.level]
    if header.tile_x >= level.tiles_x or header.tile_y >= level.tiles_y:
        return "DROP_TILE"
    halos = (header.halo_left, header.halo_right, header.halo_top, header.halo_bottom)
    if max(halos) > stream.max_halo:
        return "DROP_HALO"
    if ((header.tile_x == 0 and header.halo_left) or (header.tile_x == level.tiles_x - 1 and header.halo_right)
            or (header.tile_y == 0 and header.halo_top) or (header.tile_y == level.tiles_y - 1 and header.halo_bottom)):
        return "DROP_HALO"
    if header.length == 0 or header.length > stream.max_payload:
        return "DROP_LENGTH"
    return None


# CLASS ACCOUNTING
class ClassLedger:
    """Cells and tags held per class, with reservations, limits and the shared remainder."""

    def __init__(self, classes):
        self.classes = classes
        self.cells = [0] * NUM_CLASSES
        self.tags = [0] * NUM_CLASSES

    @staticmethod
    def _rule(used, amount, reserves, limits, total, tile_class):
        if used[tile_class] + amount <= reserves[tile_class]:
            return None
        if used[tile_class] + amount > limits[tile_class]:
            return "DROP_CLASS_LIMIT"
        shared = total - sum(reserves)
        shared_used = sum(max(0, used[c] - reserves[c]) for c in range(NUM_CLASSES))
        shared_used += max(0, used[tile_class] + amount - reserves[tile_class])
        shared_used -= max(0, used[tile_class] - reserves[tile_class])
        return None if shared_used <= shared else "DROP_NO_ROOM"

    def check(self, tile_class, cells):
        reserves = [c.reserve for c in self.classes]
        limits = [c.limit for c in self.classes]
        verdict = self._rule(self.cells, cells, reserves, limits, NUM_CELLS, tile_class)
        if verdict:
            return verdict
        reserves = [c.tag_reserve for c in self.classes]
        limits = [c.tag_limit for c in self.classes]
        return self._rule(self.tags, 1, reserves, limits, NUM_TAGS, tile_class)

    def take(self, tile_class, cells):
        self.cells[tile_class] += cells
        self.tags[tile_class] += 1

    def release_cells(self, tile_class, cells):
        self.cells[tile_class] -= cells
        assert self.cells[tile_class] >= 0

    def release_tag(self, tile_class):
        self.tags[tile_class] -= 1
        assert self.tags[tile_class] >= 0


# FRAMES
@dataclass
class FrameState:
    stream: int
    frame: int
    expected: int
    opened_after: int                 # cycle at or before which the frame was opened
    status: str = OPEN
    written: set = field(default_factory=set)
    missing_reported: set = field(default_factory=set)
    reason: int = CLOSE_COMPLETE
    record_index: int = -1
    closed_at: int = -1               # cycle of the event that closed it in the model


class StreamFrames:
    """Frame window, contexts and ring of one stream."""

    def __init__(self, stream):
        self.stream = stream
        self.held = []                # frames holding a context, oldest first
        self.frames = {}              # frame number to FrameState while held
        self.next_frame = None        # frame after the last one opened, None before the first
        self.fresh = True             # first tile after reset or enable
        self.ring_write = 0
        self.ring_read = 0
        self.records_due = []         # FrameState in record order

    def enable(self):
        self.fresh = True

    def window(self, frame):
        """Outcome of a tile of this frame: (drop counter or None, frames to open, restart)."""
        if self.held:
            oldest = self.held[0]
            offset = signed16(frame - oldest)
            if offset < 0:
                return "DROP_FRAME_OLD", [], False
            if offset > 3:
                return "DROP_FRAME_AHEAD", [], False
            if frame in self.frames:
                return (None if self.frames[frame].status == OPEN else "DROP_FRAME_CLOSED"), [], False
            newest = self.held[-1]
            count = signed16(frame - newest)
            return None, [(newest + step) & 0xFFFF for step in range(1, count + 1)], False
        if self.fresh or self.next_frame is None:
            return None, [frame], False
        offset = signed16(frame - self.next_frame)
        if offset < 0:
            return "DROP_FRAME_OLD", [], False
        if offset <= 3:
            return None, [(self.next_frame + step) & 0xFFFF for step in range(offset + 1)], False
        return None, [frame], True

    def open(self, frames, expected, cycle):
        for frame in frames:
            assert len(self.held) < CONTEXTS_PER_STREAM
            self.held.append(frame)
            self.frames[frame] = FrameState(self.stream, frame, expected, cycle)
            self.next_frame = (frame + 1) & 0xFFFF
        self.fresh = False

    def release(self, ring_read):
        """Software moved RING_READ: contexts whose record index it passed return, in frame order.

        Tiles of the frame still queued or coming in do not hold the context. They are dropped by their
        own frame number, also once a later frame has taken the context."""
        self.ring_read = ring_read & 0xFFFF
        released = []
        while self.held:
            state = self.frames[self.held[0]]
            if state.status != CLOSED or signed16(self.ring_read - state.record_index) <= 0:
                break
            self.held.pop(0)
            del self.frames[state.frame]
            released.append(state.frame)
        return released


# RESULTS AND SURFACES
def result_seed(header, payload):
    fields = (header.pack() & INGRESS_MASK).to_bytes(11, "little")
    return zlib.crc32(bytes(payload), zlib.crc32(fields))


def result_image(header, payload, core_width, core_height, bytes_per_pixel):
    """Result tile an accelerator returns: rows by (pixels * bytes per pixel), a function of the tile."""
    rows = header.halo_top + core_height + header.halo_bottom
    columns = (header.halo_left + core_width + header.halo_right) * bytes_per_pixel
    generator = np.random.default_rng(result_seed(header, payload))
    return generator.integers(0, 256, size=(rows, columns), dtype=np.uint8)


def result_packet(image, tag, generation, header_noise=0):
    """Result header beat and rows, each row starting on a new 16-byte beat."""
    row_beats = ceil_div(image.shape[1], BEAT_BYTES)
    head = (tag | generation << 10 | (header_noise & ((1 << 112) - 1)) << 16).to_bytes(BEAT_BYTES, "little")
    body = np.full((image.shape[0], row_beats * BEAT_BYTES), 0x5A, dtype=np.uint8)
    body[:, :image.shape[1]] = image
    return head + body.tobytes()


def core_writes(level, stream_cfg, header, image, frame):
    """Surface bytes of a written tile: a list of (address, bytes), one per core row."""
    origin_x, origin_y, width, height = level.core(header.tile_x, header.tile_y)
    bpp = stream_cfg.bytes_per_pixel
    base = level.surface + (frame % 4) * level.buffer_pitch
    writes = []
    for row in range(height):
        address = base + (origin_y + row) * level.stride + origin_x * bpp
        start = header.halo_left * bpp
        writes.append((address, image[header.halo_top + row, start:start + width * bpp].tobytes()))
    return writes


# COMPLETION RECORDS
RECORD_NOW_MASK = 0xFFFF_FFFF << 96


def encode_record(stream, frame, reason, written, expected, bitmap, now):
    word = (frame & 0xFFFF) | stream << 16 | (frame % 4) << 22 | reason << 24
    word |= written << 32 | (expected - written) << 48 | expected << 64 | (now & 0xFFFF_FFFF) << 96
    return word.to_bytes(AXI_BYTES, "little") + bitmap.to_bytes(TILES_PER_FRAME // 8, "little")


def decode_record(data):
    assert len(data) >= 5 * AXI_BYTES
    word = int.from_bytes(data[:AXI_BYTES], "little")
    return {
        "frame": word & 0xFFFF,
        "stream": word >> 16 & 0x1F,
        "buffer": word >> 22 & 0x3,
        "reason": word >> 24 & 0x1,
        "written": word >> 32 & 0x7FF,
        "missing": word >> 48 & 0x7FF,
        "expected": word >> 64 & 0x7FF,
        "now": word >> 96 & 0xFFFF_FFFF,
        "word": word,
        "bitmap": int.from_bytes(data[AXI_BYTES:5 * AXI_BYTES], "little"),
    }


def missing_bitmap(expected, written):
    bitmap = 0
    for index in range(expected):
        if index not in written:
            bitmap |= 1 << index
    return bitmap


# COUNTERS
class Counters(Counter):
    """Expected counter values by name."""

    def vector(self):
        return [self[name] & 0xFFFF_FFFF for name in COUNTER_NAMES]

