NUM_PORTS = 4
NUM_ACCS = 8
NUM_STREAMS = 32
NUM_LEVELS = 4
NUM_CLASSES = 4
NUM_TAGS = 1024
NUM_CELLS = 16384
TILE_CELLS_MAX = 1024
WORD_BYTES = 16
AXI_BYTES = 32
OUTSTANDING_MAX = 64
BURST_BEATS_MAX = 16
RECORD_BEATS = 5

ADMIT_OK = 0
ADMIT_CLASS_LIMIT = 1
ADMIT_NO_ROOM = 2

END_WRITTEN = 0
END_MISSING = 1

DESC = [
    ("stream", 5),
    ("frame", 16),
    ("level", 2),
    ("tile_x", 5),
    ("tile_y", 5),
    ("model", 4),
    ("tile_class", 2),
    ("payload_len", 16),
    ("cells", 11),
    ("halo_left", 8),
    ("halo_right", 8),
    ("halo_top", 8),
    ("halo_bottom", 8),
    ("core_width", 12),
    ("core_height", 12),
    ("tile_index", 10),
]

HEAD = [
    ("valid", 1),
    ("tag", 10),
    ("head_cell", 14),
    ("cells", 11),
    ("model", 4),
    ("tile_class", 2),
    ("frame_seq", 32),
    ("deadline", 32),
    ("late_time", 32),
    ("admit_time", 32),
]

CLASS_CFG = [
    ("weight", 16),
    ("reserve", 15),
    ("limit", 15),
    ("tag_reserve", 11),
    ("tag_limit", 11),
]

STREAM_CFG = [
    ("enable", 1),
    ("late_drop", 1),
    ("last_level", 2),
    ("bytes_per_pixel", 3),
    ("budget", 32),
    ("grace", 32),
    ("max_payload", 16),
    ("max_halo", 8),
    ("ring_base", 40),
    ("ring_log2", 4),
    ("ring_read", 16),
    ("expected_tiles", 11),
]

LEVEL_CFG = [
    ("tiles_x", 6),
    ("tiles_y", 6),
    ("tile_width", 12),
    ("tile_height", 12),
    ("frame_width", 13),
    ("frame_height", 13),
    ("surface_base", 40),
    ("buffer_pitch", 32),
    ("stride", 24),
    ("tile_base", 11),
]

GLOBAL_CFG = [
    ("drain", 1),
    ("timeout", 32),
]


def width(layout):
    return sum(bits for _, bits in layout)


def pack(layout, **values):
    word = 0
    for name, bits in layout:
        value = values.get(name, 0)
        if value < 0 or value >= 1 << bits:
            raise ValueError(f"{name}={value} does not fit {bits} bits")
        word = (word << bits) | value
    return word


def unpack(layout, word):
    fields = {}
    for name, bits in reversed(layout):
        fields[name] = word & ((1 << bits) - 1)
        word >>= bits
    return fields


def pack_array(layout, items):
    """Element 0 of a packed array sits in the low bits."""
    step = width(layout)
    word = 0
    for index, item in enumerate(items):
        word |= pack(layout, **item) << (index * step)
    return word


def unpack_array(layout, word, count):
    step = width(layout)
    mask = (1 << step) - 1
    return [unpack(layout, (word >> (index * step)) & mask) for index in range(count)]


def field(word, index, bits):
    return (word >> (index * bits)) & ((1 << bits) - 1)


def ceil_div(numerator, denominator):
    return -(-numerator // denominator)
