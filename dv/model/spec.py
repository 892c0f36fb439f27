"""Sizes, field layouts, registers and counters of the fabric as the interface specification gives them."""

from dataclasses import dataclass, field

# SIZES
NUM_PORTS = 4
NUM_ACCS = 8
NUM_STREAMS = 32
NUM_LEVELS = 4
NUM_CLASSES = 4
NUM_MODELS = 16
NUM_TAGS = 1024
NUM_CELLS = 16384
TILES_PER_FRAME = 1024
CELL_BYTES = 64
BEAT_BYTES = 16
AXI_BYTES = 32
AXI_MAX_BEATS = 16
AXI_OUTSTANDING = 64
RECORD_BYTES = 256
RECORD_BEATS = 5
CONTEXTS_PER_STREAM = 4
BLOCK_ID = 0x5954_4446

# GLOBAL REGISTERS
REG_ID = 0x0000
REG_CTRL = 0x0004
REG_STATUS = 0x0008
REG_TIMEOUT = 0x000C
REG_IRQ_STATUS = 0x0010
REG_IRQ_ENABLE = 0x0014
REG_NOW = 0x0018


def reg_class(index, offset):
    return 0x0040 + 16 * index + offset


def reg_acc(index, offset):
    return 0x0100 + 32 * index + offset


def reg_estimate(acc, model):
    return 0x0400 + 4 * (16 * acc + model)


def reg_counter(index):
    return 0x0800 + 4 * index


def reg_stream(index, offset):
    return 0x1000 + 64 * index + offset


def reg_level(stream, level, offset):
    return 0x2000 + 256 * stream + 64 * level + offset


CLASS_WEIGHT, CLASS_RESERVE, CLASS_LIMIT, CLASS_TAGS = 0x0, 0x4, 0x8, 0xC
ACC_CTRL, ACC_AFFINITY, ACC_JOBS, ACC_CELLS, ACC_STATUS = 0x00, 0x04, 0x08, 0x0C, 0x10
STREAM_CTRL, BUDGET, GRACE, STREAM_LIMITS = 0x00, 0x04, 0x08, 0x0C
RING_BASE_LO, RING_BASE_HI, RING_SIZE, RING_WRITE, RING_READ, STREAM_STATUS = 0x10, 0x14, 0x18, 0x1C, 0x20, 0x24
LEVEL_GRID, LEVEL_TILE, LEVEL_FRAME, SURFACE_LO, SURFACE_HI = 0x00, 0x04, 0x08, 0x0C, 0x10
BUFFER_PITCH, STRIDE, LEVEL_BASE = 0x14, 0x18, 0x1C

# COUNTERS
COUNTER_NAMES = (
    ["DROP_DISABLED", "DROP_LEVEL", "DROP_TILE", "DROP_HALO", "DROP_LENGTH", "DROP_CLASS_LIMIT",
     "DROP_NO_ROOM", "DROP_FRAME_OLD", "DROP_FRAME_AHEAD", "DROP_FRAME_CLOSED", "DROP_MALFORMED"]
    + [f"ADMIT_TILES{c}" for c in range(NUM_CLASSES)]
    + [f"ADMIT_CELLS{c}" for c in range(NUM_CLASSES)]
    + [f"DISPATCH_TILES{c}" for c in range(NUM_CLASSES)]
    + [f"DISPATCH_CELLS{c}" for c in range(NUM_CLASSES)]
    + [f"ACC_TILES{a}" for a in range(NUM_ACCS)]
    + ["LATE_DISPATCH", "LATE_DROP", "TIMEOUT", "FLUSH", "MISSING", "WRITTEN", "LATE_RESULT",
       "STALE_RESULT", "FLUSH_RESULT", "RESULT_ERROR", "RESULT_LENGTH", "WRITE_ERROR",
       "CREDIT_ERROR", "FLUSH_CREDIT", "RECORDS", "RING_STALL", "FRAMES_SKIPPED", "CAS_LOST"]
)
COUNTER_INDEX = {name: index for index, name in enumerate(COUNTER_NAMES)}
NUM_COUNTERS = len(COUNTER_NAMES)

# Counters whose value depends on cycle timing inside the fabric and not only on the traffic
TIMING_COUNTERS = ("RING_STALL", "CAS_LOST")


def ceil_div(value, divisor):
    return -(-value // divisor)


def signed16(value):
    value &= 0xFFFF
    return value - 0x10000 if value & 0x8000 else value


def signed32(value):
    value &= 0xFFFF_FFFF
    return value - 0x1_0000_0000 if value & 0x8000_0000 else value


def tile_cells(length):
    return ceil_div(length, CELL_BYTES)


def payload_beats(length):
    return ceil_div(length, BEAT_BYTES)


# HEADERS
INGRESS_FIELDS = (
    ("frame", 0, 16), ("stream", 16, 5), ("level", 21, 2), ("tile_x", 23, 5), ("tile_y", 28, 5),
    ("model", 33, 4), ("tile_class", 37, 2), ("spare", 39, 1), ("length", 40, 16),
    ("halo_left", 56, 8), ("halo_right", 64, 8), ("halo_top", 72, 8), ("halo_bottom", 80, 8),
    ("reserved", 88, 40),
)
ACC_EXTRA_FIELDS = (("tag", 88, 10), ("generation", 98, 6), ("core_width", 104, 12), ("core_height", 116, 12))
INGRESS_MASK = (1 << 88) - 1


@dataclass
class Header:
    frame: int = 0
    stream: int = 0
    level: int = 0
    tile_x: int = 0
    tile_y: int = 0
    model: int = 0
    tile_class: int = 0
    spare: int = 0
    length: int = 16
    halo_left: int = 0
    halo_right: int = 0
    halo_top: int = 0
    halo_bottom: int = 0
    reserved: int = 0

    def pack(self):
        word = 0
        for name, low, width in INGRESS_FIELDS:
            word |= (getattr(self, name) & ((1 << width) - 1)) << low
        return word

    @classmethod
    def unpack(cls, word):
        return cls(**{name: (word >> low) & ((1 << width) - 1) for name, low, width in INGRESS_FIELDS})


def unpack_acc_header(word):
    fields = {name: (word >> low) & ((1 << width) - 1) for name, low, width in INGRESS_FIELDS[:-1]}
    fields.update({name: (word >> low) & ((1 << width) - 1) for name, low, width in ACC_EXTRA_FIELDS})
    return fields


# CONFIGURATION
@dataclass
class LevelConfig:
    tiles_x: int = 1
    tiles_y: int = 1
    tile_width: int = 16
    tile_height: int = 16
    frame_width: int = 16
    frame_height: int = 16
    surface: int = 0
    buffer_pitch: int = 0
    stride: int = 16

    @classmethod
    def from_frame(cls, frame_width, frame_height, tile_width, tile_height, **kwargs):
        return cls(tiles_x=ceil_div(frame_width, tile_width), tiles_y=ceil_div(frame_height, tile_height),
                   tile_width=tile_width, tile_height=tile_height, frame_width=frame_width,
                   frame_height=frame_height, **kwargs)

    def core(self, tile_x, tile_y):
        """Origin and size of a tile's core, clipped at the frame's edges."""
        origin_x = tile_x * self.tile_width
        origin_y = tile_y * self.tile_height
        width = self.frame_width - origin_x if tile_x == self.tiles_x - 1 else self.tile_width
        height = self.frame_height - origin_y if tile_y == self.tiles_y - 1 else self.tile_height
        return origin_x, origin_y, width, height


@dataclass
class StreamConfig:
    enable: bool = True
    late_drop: bool = False
    last_level: int = 0
    bytes_per_pixel: int = 1
    budget: int = 1_000_000
    grace: int = 0
    max_payload: int = 4096
    max_halo: int = 8
    ring_base: int = 0
    ring_log2: int = 4
    levels: list = field(default_factory=lambda: [LevelConfig()])

    def level_base(self, level):
        return sum(self.levels[lower].tiles_x * self.levels[lower].tiles_y for lower in range(level))

    def expected_tiles(self):
        return self.level_base(self.last_level + 1)

    def tile_index(self, level, tile_x, tile_y):
        return self.level_base(level) + tile_y * self.levels[level].tiles_x + tile_x

    def tiles(self):
        """Every (level, tile_x, tile_y) of one frame, in tile index order."""
        return [(level, tile_x, tile_y)
                for level in range(self.last_level + 1)
                for tile_y in range(self.levels[level].tiles_y)
                for tile_x in range(self.levels[level].tiles_x)]

    def ctrl_word(self):
        return (int(self.enable) | int(self.late_drop) << 1 | self.last_level << 4
                | self.bytes_per_pixel << 8)

    def register_writes(self, stream):
        """Register writes that program the stream while it is disabled, ending with STREAM_CTRL."""
        writes = [
            (reg_stream(stream, BUDGET), self.budget),
            (reg_stream(stream, GRACE), self.grace),
            (reg_stream(stream, STREAM_LIMITS), self.max_payload | self.max_halo << 16),
            (reg_stream(stream, RING_BASE_LO), self.ring_base & 0xFFFF_FF00),
            (reg_stream(stream, RING_BASE_HI), (self.ring_base >> 32) & 0xFF),
            (reg_stream(stream, RING_SIZE), self.ring_log2),
        ]
        for index, level in enumerate(self.levels):
            writes += [
                (reg_level(stream, index, LEVEL_GRID), level.tiles_x | level.tiles_y << 8),
                (reg_level(stream, index, LEVEL_TILE), level.tile_width | level.tile_height << 16),
                (reg_level(stream, index, LEVEL_FRAME), level.frame_width | level.frame_height << 16),
                (reg_level(stream, index, SURFACE_LO), level.surface & 0xFFFF_FFFF),
                (reg_level(stream, index, SURFACE_HI), (level.surface >> 32) & 0xFF),
                (reg_level(stream, index, BUFFER_PITCH), level.buffer_pitch),
                (reg_level(stream, index, STRIDE), level.stride),
            ]
        writes.append((reg_stream(stream, STREAM_CTRL), self.ctrl_word()))
        return writes


@dataclass
class ClassConfig:
    weight: int = 1
    reserve: int = 0
    limit: int = NUM_CELLS
    tag_reserve: int = 0
    tag_limit: int = NUM_TAGS

    def register_writes(self, index):
        return [
            (reg_class(index, CLASS_WEIGHT), self.weight),
            (reg_class(index, CLASS_RESERVE), self.reserve),
            (reg_class(index, CLASS_LIMIT), self.limit),
            (reg_class(index, CLASS_TAGS), self.tag_reserve | self.tag_limit << 16),
        ]


@dataclass
class AccConfig:
    enable: bool = True
    affinity: int = 0xFFFF
    jobs: int = 4
    cells: int = 256
    estimates: list = field(default_factory=lambda: [0] * NUM_MODELS)

    def register_writes(self, index):
        writes = [(reg_estimate(index, model), value) for model, value in enumerate(self.estimates)]
        writes += [
            (reg_acc(index, ACC_AFFINITY), self.affinity),
            (reg_acc(index, ACC_JOBS), self.jobs),
            (reg_acc(index, ACC_CELLS), self.cells),
            (reg_acc(index, ACC_CTRL), int(self.enable)),
        ]
        return writes

    def accepts(self, model, cells):
        """Static eligibility of a tile for this accelerator."""
        return bool(self.affinity >> model & 1) and cells <= self.cells
