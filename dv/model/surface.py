"""Expected surface bytes and the write rules of the AXI master."""

from collections import Counter
from dataclasses import dataclass, field

from .spec import AXI_BYTES, AXI_MAX_BEATS, AXI_OUTSTANDING, RECORD_BEATS, RECORD_BYTES

AWSIZE_32_BYTES = 5
AWBURST_INCR = 1
AWCACHE_BUFFERABLE = 0b0011


@dataclass
class Burst:
    address: int
    length: int
    aw_cycle: int
    kind: str = "surface"          # surface or record
    stream: int = None
    buffer: int = None
    slot: int = None
    data: bytearray = field(default_factory=bytearray)
    strobes: list = field(default_factory=list)
    beats: int = 0
    tiles: set = field(default_factory=set)


class SurfaceChecker:
    """Every byte a written tile's core must get, once, and no other byte."""

    def __init__(self, model, log):
        self.model = model
        self.log = log
        self.expected = {}                 # address to [value, writes, tile uid, row]
        self.regions = []                  # (low, high, stream, buffer) of every surface buffer
        self.rings = []                    # (low, high, stream)
        self.outstanding = []              # bursts with AW taken and B not yet
        self.pending_w = []                # bursts whose W beats are not all taken
        self.early_w = []                  # W beats taken before their AW
        self.last_write = {}               # (stream, buffer) to cycle of its last tile B
        self.sealed = set()                # (stream, buffer) whose frame has its record
        self.bursts = 0
        self.max_outstanding = 0
        self.cover = Counter()             # burst shapes seen

    def add_stream(self, stream, config):
        self.regions = [region for region in self.regions if region[2] != stream]
        self.rings = [ring for ring in self.rings if ring[2] != stream]
        for level in config.levels[:config.last_level + 1]:
            size = (level.frame_height - 1) * level.stride + level.frame_width * config.bytes_per_pixel
            for buffer in range(4):
                low = level.surface + buffer * level.buffer_pitch
                self.regions.append((low, low + size, stream, buffer))
        base = config.ring_base
        self.rings.append((base, base + (RECORD_BYTES << config.ring_log2), stream))

    def expect_tile(self, tile):
        for row, (address, data) in enumerate(tile.writes):
            for offset, value in enumerate(data):
                entry = self.expected.get(address + offset)
                if entry is not None and entry[1] == 0 and self.model.tiles[entry[2]].final == "written":
                    self.model.error(f"tile {tile.uid} expects {address + offset:#x}, which tile {entry[2]} "
                                     f"was to write and did not")
                self.expected[address + offset] = [value, 0, tile.uid, row]

    # AXI EVENTS
    def aw(self, address, length, size, burst, cache, lock, prot, qos, awid, cycle):
        error = self.model.error
        if awid != 0 or size != AWSIZE_32_BYTES or burst != AWBURST_INCR or cache != AWCACHE_BUFFERABLE \
                or lock or prot or qos:
            error(f"AW {address:#x}: fixed fields id {awid} size {size} burst {burst} cache {cache:#x} "
                  f"lock {lock} prot {prot} qos {qos}")
        if address % AXI_BYTES:
            error(f"AW {address:#x}: not 32-byte aligned")
        if length + 1 > AXI_MAX_BEATS:
            error(f"AW {address:#x}: awlen {length}")
        if (address & 0xFFF) + (length + 1) * AXI_BYTES > 0x1000:
            error(f"AW {address:#x}: burst of {length + 1} beats crosses 4 KB")
        item = Burst(address, length, cycle)
        for low, high, stream in self.rings:
            if low <= address < high:
                item.kind = "record"
                item.stream = stream
                item.slot = (address - low) // RECORD_BYTES
                if (address - low) % RECORD_BYTES or length + 1 != RECORD_BEATS:
                    error(f"AW {address:#x}: record burst of {length + 1} beats at a slot offset")
                frame = self.model.next_record_frame(stream)
                if frame is not None:
                    for other in self.outstanding:
                        if other.kind == "surface" and (other.stream, other.buffer) == (stream, frame % 4):
                            error(f"record of stream {stream} frame {frame:#x} issued before the B of "
                                  f"write {other.address:#x} of its frame")
        if item.kind == "surface":
            for low, high, stream, buffer in self.regions:
                if low <= address + AXI_BYTES and address < high:
                    item.stream, item.buffer = stream, buffer
                    break
            if item.stream is None:
                error(f"AW {address:#x}: outside every surface and ring")
            elif (item.stream, item.buffer) in self.sealed:
                error(f"AW {address:#x}: write to stream {item.stream} buffer {item.buffer} after its record")
        self.outstanding.append(item)
        self.pending_w.append(item)
        while self.early_w and self.pending_w:
            self.w(*self.early_w.pop(0))
        self.bursts += 1
        self.max_outstanding = max(self.max_outstanding, len(self.outstanding))
        if len(self.outstanding) > AXI_OUTSTANDING:
            error(f"AW {address:#x}: {len(self.outstanding)} bursts outstanding")

    def w(self, data, strobe, last, cycle):
        if not self.pending_w:
            # AXI lets W lead its AW, so the beat waits for the address
            self.early_w.append((data, strobe, last, cycle))
            return
        item = self.pending_w[0]
        beat = item.beats
        item.beats += 1
        if bool(last) != (item.beats == item.length + 1):
            self.model.error(f"burst {item.address:#x}: wlast {last} on beat {beat} of {item.length + 1}")
        if item.kind == "record":
            if strobe != (1 << AXI_BYTES) - 1:
                self.model.error(f"record burst {item.address:#x}: strobe {strobe:#x} on beat {beat}")
            item.data += data
        else:
            self._surface_beat(item, item.address + beat * AXI_BYTES, data, strobe)
        if item.kind == "surface":
            if beat == 0 and strobe and (strobe & -strobe).bit_length() % 2 == 0:
                self.cover["odd first byte"] += 1
            if last and strobe != (1 << AXI_BYTES) - 1 and strobe >> (AXI_BYTES - 1) == 0:
                self.cover["partial last beat"] += 1
        if item.beats == item.length + 1:
            self.pending_w.pop(0)
            if item.kind == "surface":
                end = item.address + item.beats * AXI_BYTES
                self.cover["16 beats"] += item.beats == AXI_MAX_BEATS
                self.cover["one beat"] += item.beats == 1
                self.cover["ends at 4 KB"] += end % 0x1000 == 0 and bool(strobe >> (AXI_BYTES - 1))

    def _surface_beat(self, item, address, data, strobe):
        for lane in range(AXI_BYTES):
            if not strobe >> lane & 1:
                continue
            entry = self.expected.get(address + lane)
            if entry is None:
                self.model.error(f"byte {address + lane:#x} written, no tile core holds it")
                continue
            if entry[1]:
                self.model.error(f"byte {address + lane:#x} of tile {entry[2]} written twice")
            entry[1] += 1
            if data[lane] != entry[0]:
                self.model.error(f"byte {address + lane:#x} of tile {entry[2]}: {data[lane]:#04x}, "
                                 f"expected {entry[0]:#04x}")
            item.tiles.add((entry[2], entry[3]))
        if len(item.tiles) > 1:
            self.model.error(f"burst {item.address:#x} covers more than one row: {sorted(item.tiles)}")

    def b(self, response, cycle):
        if not self.outstanding:
            self.model.error("B with no burst outstanding")
            return None
        item = self.outstanding.pop(0)
        if item in self.pending_w:
            self.model.error(f"B for burst {item.address:#x} before its last W beat")
        if response != 0:
            self.model.counters["WRITE_ERROR"] += 1
            if item.kind == "surface":
                for uid in sorted({uid for uid, row in item.tiles}):
                    self.model.write_error(uid)
        if item.kind == "surface" and item.stream is not None:
            self.last_write[(item.stream, item.buffer)] = cycle
            return item
        if item.kind == "record":
            frame = self.model.next_record_frame(item.stream)
            last_write = None if frame is None else self.last_write.get((item.stream, frame % 4))
            state = self.model.record(item.stream, item.slot, bytes(item.data), cycle, last_write)
            if state is not None and response != 0:
                self.model.failed_records.add((item.stream, state.record_index))
            if state is not None:
                key = (item.stream, state.frame % 4)
                for other in self.outstanding:
                    if other.kind == "surface" and (other.stream, other.buffer) == key:
                        self.model.error(f"write {other.address:#x} of stream {item.stream} frame "
                                         f"{state.frame:#x} issued after its record")
                self.sealed.add(key)
        return item

    def release(self, stream, buffer):
        self.sealed.discard((stream, buffer))

    # END OF TEST
    def unwritten(self):
        """Bytes of written tiles that were not written exactly once."""
        problems = []
        for address, (value, writes, uid, row) in self.expected.items():
            tile = self.model.tiles[uid]
            if tile.result in ("ok", "error") and writes != 1:
                problems.append((address, uid, writes))
        return problems
