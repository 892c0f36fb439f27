"""Event-driven predictor of the fabric: it follows the traffic a testbench observes and keeps the expected state."""

import logging
from dataclasses import dataclass, field

from .spec import (
    INGRESS_MASK, NUM_ACCS, NUM_STREAMS, NUM_TAGS, AccConfig, ClassConfig, Header, StreamConfig, payload_beats,
    signed32, tile_cells, unpack_acc_header,
)
from .ytd_model import (
    ADMITTED, WAITING, CLOSE_COMPLETE, CLOSE_DEADLINE, CLOSED, CLOSING, MALFORMED, OPEN, ClassLedger, Counters,
    StreamFrames, core_writes, decode_record, encode_record, header_drop, missing_bitmap,
    RECORD_NOW_MASK, result_image,
)

# Cycles between the time base and the testbench's own cycle count
NOW_TOLERANCE = 4

# Tiles of two ports whose last beats are this far apart reach the ready list in that order
READY_ORDER_CYCLES = 64

# Cycles after a flush shows at the ports in which a tile that ended on its ingress port can still have been decided
FLUSH_DECISION_CYCLES = 8


@dataclass
class Tile:
    uid: int
    port: int
    header: Header
    payload: bytes
    header_cycle: int
    outcome: str = None
    cells: int = 0
    index: int = 0
    end_cycle: int = None
    payload_beats_sent: int = None
    acc: int = None
    tag: int = None
    generation: int = None
    dispatch_cycle: int = None
    result: str = None
    final: str = None
    image: object = None
    writes: list = field(default_factory=list)
    timed_out: bool = False
    tag_ended: bool = False
    lost: bool = False
    head_dropped: bool = False
    frame_state: object = None         # the frame it was admitted to


class FabricModel:
    """Expected state, checks and counters for one test."""

    def __init__(self, streams=None, classes=None, accs=None, log=None, clock=None):
        self.streams = streams or [StreamConfig(enable=False) for _ in range(NUM_STREAMS)]
        self.classes = classes or [ClassConfig() for _ in range(4)]
        self.accs = accs or [AccConfig() for _ in range(NUM_ACCS)]
        self.log = log or logging.getLogger("model")
        self.frames = [StreamFrames(stream) for stream in range(NUM_STREAMS)]
        self.ledger = ClassLedger(self.classes)
        self.counters = Counters()
        self.tiles = []
        self.open_tiles = [[] for _ in range(4)]      # per port, header seen and tlast not yet
        self.tags = {}                                # tag to the tile holding it
        self.errors = []
        self.records = []                             # (stream, decoded record) in arrival order
        self.record_data = {}                         # (stream, ring index) to the record's bytes
        self.failed_records = set()                   # (stream, ring index) of records whose B was an error
        self.flush_events = []                        # (accelerator, cause cycle) of every counted flush
        self.choices = []                             # (what, counter increments of each legal outcome)
        self.clock = clock or (lambda: 0)             # testbench cycle, for admissions that wait for a tag
        self.waiting = []                             # tiles whose port waits for a free tag, oldest first
        self.flush_requests = []                      # (accelerator, cycle) of every rise of acc_reset_req or acc_reset
        self.loaded = [(acc.jobs, acc.cells) for acc in self.accs]   # ACC_JOBS and ACC_CELLS at the last flush end

    # REPORTING
    def error(self, text):
        self.errors.append(text)
        if len(self.errors) <= 40:
            self.log.error(text)
        elif len(self.errors) == 41:
            self.log.error("further check failures are counted, not printed")

    # CONFIGURATION
    def set_stream(self, index, config):
        was_enabled = self.streams[index].enable
        self.streams[index] = config
        if config.enable and not was_enabled:
            self.frames[index].enable()

    def frame_of(self, tile):
        """The frame a tile was admitted to. Its number can open again in the same context later, after a
        restart of the window or an enable, and that frame is a different one."""
        if tile.frame_state is not None:
            return tile.frame_state
        return self.frames[tile.header.stream].frames.get(tile.header.frame)

    # INGRESS
    def ingress_header(self, port, word, payload, cycle, last=False):
        """A header beat was taken on a port. Admission is decided here, as the fabric decides it."""
        header = Header.unpack(word)
        tile = Tile(len(self.tiles), port, header, payload, cycle)
        self.tiles.append(tile)
        self.open_tiles[port].append(tile)
        drop = header_drop(self.streams, header)
        if drop:
            tile.outcome = drop
            return tile

        # A header beat with tlast asks for no admission (Malformed payload)
        if last:
            tile.outcome = "DROP_MALFORMED"
            return tile

        stream = self.streams[header.stream]
        tile.cells = tile_cells(header.length)
        tile.index = stream.tile_index(header.level, header.tile_x, header.tile_y)

        # The port waits while no tag is free
        if self.tags_held() >= NUM_TAGS:
            tile.outcome = WAITING
            self.waiting.append(tile)
            return tile
        self.admit(tile, cycle)
        return tile

    def tags_held(self):
        return sum(self.ledger.tags)

    def admit(self, tile, cycle):
        header = tile.header
        stream = self.streams[header.stream]
        frames = self.frames[header.stream]
        window_drop, to_open, restart = frames.window(header.frame)
        class_drop = self.ledger.check(header.tile_class, tile.cells)
        tile.outcome = class_drop or window_drop or ADMITTED
        if tile.outcome != ADMITTED:
            return
        frames.open(to_open, stream.expected_tiles(), cycle)
        tile.frame_state = frames.frames[header.frame]
        if restart:
            self.counters["FRAMES_SKIPPED"] += 1
        self.ledger.take(header.tile_class, tile.cells)
        self.counters[f"ADMIT_TILES{header.tile_class}"] += 1
        self.counters[f"ADMIT_CELLS{header.tile_class}"] += tile.cells

    def release_tag(self, tile_class):
        """A tag went back to the pool, so a waiting port is checked against the counts as they are now.

        The model ends a tag no later than the fabric does, so a tile admitted here is never admitted
        later than the fabric admits it. Which of several waiting ports goes first is free, and the model
        takes them in header order."""
        self.ledger.release_tag(tile_class)
        while self.waiting and self.tags_held() < NUM_TAGS:
            self.admit(self.waiting.pop(0), self.clock())

    def ingress_end(self, port, beats, cycle):
        """The tlast beat of a port's tile was taken, after the given number of beats."""
        if not self.open_tiles[port]:
            self.error(f"port {port}: tlast with no header")
            return None
        tile = self.open_tiles[port].pop(0)
        tile.end_cycle = cycle
        tile.payload_beats_sent = beats - 1
        if tile.outcome == WAITING:
            self.error(f"port {port}: tile {tile.uid} (stream {tile.header.stream} frame {tile.header.frame:#x}) "
                       f"taken to tlast at {cycle} while no tag was free")
            self.waiting.remove(tile)
            return tile
        if tile.outcome != ADMITTED:
            self.counters[tile.outcome] += 1
            return tile
        if tile.payload_beats_sent != payload_beats(tile.header.length):
            tile.outcome = MALFORMED
            tile.final = "missing"
            self.counters["DROP_MALFORMED"] += 1
            self.counters["MISSING"] += 1
            self.ledger.release_cells(tile.header.tile_class, tile.cells)
            self.release_tag(tile.header.tile_class)
            return tile

        # A tile that ends after its frame closed is dropped as a head
        state = self.frame_of(tile)
        if state is None or state.status == CLOSED:
            self.head_drop(tile)
        return tile

    # DISPATCH
    def dispatch(self, acc, data, keep, cycle):
        """A packet left on an accelerator port, its header beat in the given cycle."""
        word = int.from_bytes(data[:16], "little")
        fields = unpack_acc_header(word)
        candidates = [tile for tile in self.tiles
                      if tile.outcome == ADMITTED and tile.acc is None and (tile.final is None or tile.head_dropped)
                      and (tile.header.pack() & INGRESS_MASK) == (word & INGRESS_MASK)]
        if not candidates:
            self.error(f"acc {acc}: dispatched a tile that no admitted tile matches: {fields}")
            return None
        candidates.sort(key=lambda tile: tile.head_dropped)
        tile = candidates[0]
        if tile.head_dropped:
            self.undo_head_drop(tile)
        header = tile.header
        stream = self.streams[header.stream]
        tile.acc = acc
        tile.tag = fields["tag"]
        tile.generation = fields["generation"]
        tile.dispatch_cycle = cycle
        where = f"acc {acc} tile {tile.uid} (stream {header.stream} frame {header.frame:#x} " \
                f"level {header.level} x {header.tile_x} y {header.tile_y})"

        if tile.end_cycle is None or tile.end_cycle >= cycle:
            self.error(f"{where}: dispatched before its payload was all taken")
        beats = payload_beats(header.length)
        if len(data) != 16 * (1 + beats):
            self.error(f"{where}: {len(data) // 16 - 1} payload beats, expected {beats}")
        elif data[16:16 + header.length] != tile.payload[:header.length]:
            self.error(f"{where}: payload differs from the ingress payload")
        expected_keep = [1] * (16 * (1 + beats))
        if header.length % 16:
            for lane in range(header.length % 16, 16):
                expected_keep[-16 + lane] = 0
        if keep and list(keep) != expected_keep[:len(keep)]:
            self.error(f"{where}: tkeep pattern wrong")

        _, _, width, height = stream.levels[header.level].core(header.tile_x, header.tile_y)
        if (fields["core_width"], fields["core_height"]) != (width, height):
            self.error(f"{where}: core {fields['core_width']}x{fields['core_height']}, expected {width}x{height}")
        if tile.tag in self.tags:
            self.error(f"{where}: tag {tile.tag} is still held by tile {self.tags[tile.tag].uid}")
        self.tags[tile.tag] = tile
        if not self.accs[acc].accepts(header.model, tile.cells):
            self.error(f"{where}: accelerator not eligible (model {header.model}, {tile.cells} cells)")

        self.counters[f"DISPATCH_TILES{header.tile_class}"] += 1
        self.counters[f"DISPATCH_CELLS{header.tile_class}"] += tile.cells
        self.counters[f"ACC_TILES{acc}"] += 1
        self.ledger.release_cells(header.tile_class, tile.cells)
        return tile

    def check_order(self):
        """Tiles of one stream reach one accelerator in their ready list order.

        A decision is not seen at the ports, and each accelerator queues its own decisions,
        so tiles sent to different accelerators are not compared.
        """
        for stream in range(NUM_STREAMS):
            tiles = [tile for tile in self.tiles if tile.header.stream == stream and tile.dispatch_cycle is not None]
            for later in tiles:
                for earlier in tiles:
                    if earlier.uid >= later.uid:
                        break
                    if earlier.acc != later.acc or earlier.dispatch_cycle < later.dispatch_cycle:
                        continue
                    if earlier.port == later.port or earlier.end_cycle + READY_ORDER_CYCLES <= later.end_cycle:
                        self.error(f"stream {stream} acc {later.acc}: tile {later.uid} (x {later.header.tile_x} "
                                   f"y {later.header.tile_y} frame {later.header.frame:#x}) left at "
                                   f"{later.dispatch_cycle}, before tile {earlier.uid} ahead of it in the ready "
                                   f"list at {earlier.dispatch_cycle}")

    # RESULTS
    def result_image(self, tile):
        stream = self.streams[tile.header.stream]
        _, _, width, height = stream.levels[tile.header.level].core(tile.header.tile_x, tile.header.tile_y)
        return result_image(tile.header, tile.payload[:tile.header.length], width, height, stream.bytes_per_pixel)

    def result(self, acc, tag, generation, error=False, length_error=False):
        """An accelerator starts a result for a tag. Returns the tile and what the fabric must do with it."""
        tile = self.tags.get(tag)
        if tile is None or tile.acc != acc or tile.generation != generation or tile.result is not None:
            self.counters["STALE_RESULT"] += 1
            return tile, "stale"
        if tile.timed_out:
            # The tag was held for this result, which now frees it
            tile.result = "stale"
            self.counters["STALE_RESULT"] += 1
            self._end_tag(tile)
            return tile, "stale"
        header = tile.header
        state = self.frame_of(tile)
        if state is None or state.status != OPEN:
            tile.result = "late"
            tile.final = "missing"
            self.counters["LATE_RESULT"] += 1
            self.counters["MISSING"] += 1
            self._end_tag(tile)
            return tile, "late"

        stream = self.streams[header.stream]
        tile.image = self.result_image(tile)
        tile.writes = core_writes(stream.levels[header.level], stream, header, tile.image, header.frame)
        if length_error:
            tile.result = "length"
            tile.final = "missing"
            self.counters["RESULT_LENGTH"] += 1
            self.counters["MISSING"] += 1
        elif error:
            tile.result = "error"
            tile.final = "missing"
            self.counters["RESULT_ERROR"] += 1
            self.counters["MISSING"] += 1
        else:
            tile.result = "ok"
            tile.final = "written"
            self.counters["WRITTEN"] += 1
            state.written.add(tile.index)
            if len(state.written) == state.expected:
                state.status = CLOSING
        self._end_tag(tile)
        return tile, tile.result

    def write_error(self, uid):
        """A burst of the tile had a response other than OKAY, so a tile that was to be written is missing."""
        tile = self.tiles[uid]
        if tile.final != "written":
            return
        tile.final = "missing"
        self.counters["WRITTEN"] -= 1
        self.counters["MISSING"] += 1
        state = self.frame_of(tile)
        if state is not None and state.status != CLOSED:
            state.written.discard(tile.index)
            state.status = OPEN

    def tile_missing(self, tile):
        """A dispatched tile that its accelerator held when it was flushed."""
        if tile is not None and tile.final is None:
            tile.final = "missing"
            self.counters["MISSING"] += 1
            self._end_tag(tile)
        elif tile is not None and tile.timed_out:
            self._end_tag(tile)

    # CREDIT LIMITS
    def credit_limits(self, acc):
        """Job and cell limits of the credit counters and their clamp, as loaded at the end of the last flush."""
        return self.loaded[acc]

    def load_credits(self, acc):
        """The accelerator is in a flush, so the counters will load ACC_JOBS and ACC_CELLS as they are now."""
        self.loaded[acc] = (self.accs[acc].jobs, self.accs[acc].cells)

    # HEAD DROPS
    def flush_requested(self, acc, cycle):
        self.flush_requests.append((acc, cycle))

    def maybe_decided(self, tile, cycle):
        """A flush before the given cycle could have taken the tile as a decision it never presented."""
        return any(self.accs[acc].accepts(tile.header.model, tile.cells)
                   and tile.end_cycle <= start + FLUSH_DECISION_CYCLES and start <= cycle
                   for acc, start in self.flush_requests)

    def drop_closed_heads(self, state, cycle):
        """The frame has closed, so its tiles still queued are dropped as heads.

        A tile that a flush may have taken as a decision is left to the flush accounting, because a
        lost decision is charged to its accelerator and a head drop is not."""
        dropped = []
        for tile in self.tiles:
            if tile.outcome != ADMITTED or tile.acc is not None or tile.final is not None or tile.end_cycle is None:
                continue
            if self.frame_of(tile) is not state:
                continue
            if self.maybe_decided(tile, cycle):
                continue
            self.head_drop(tile)
            dropped.append(tile)
        return dropped

    def late_time(self, tile):
        """Deadline of the tile's frame less the smallest estimate of its model over the enabled accelerators."""
        header = tile.header
        state = self.frame_of(tile)
        opened = tile.header_cycle if state is None else state.opened_after
        deadline = opened + self.streams[header.stream].budget
        estimates = [acc.estimates[header.model] for acc in self.accs if acc.enable]
        return deadline - min(estimates) if estimates else deadline

    def late_at_admission(self, tile):
        return tile.outcome == ADMITTED and signed32(self.late_time(tile) - tile.header_cycle) < 0

    def late_drop(self, tile):
        """A late head of a stream with LATE_DROP set is dropped."""
        self.head_drop(tile)
        self.counters["LATE_DROP"] += 1

    def head_drop(self, tile):
        tile.head_dropped = True
        tile.final = "missing"
        self.counters["MISSING"] += 1
        self.ledger.release_cells(tile.header.tile_class, tile.cells)
        self._end_tag(tile)

    def undo_head_drop(self, tile):
        """A head decided in the cycles before its frame closed is sent after all, and its result comes late."""
        tile.head_dropped = False
        tile.final = None
        tile.tag_ended = False
        self.counters["MISSING"] -= 1
        self.ledger.cells[tile.header.tile_class] += tile.cells
        self.ledger.tags[tile.header.tile_class] += 1

    # FAULTS
    def tile_timeout(self, tile):
        """A wait of the tile on its accelerator reached TIMEOUT and the fabric has acted on it."""
        if tile is None or tile.timed_out or tile.final not in (None, "written") or \
                tile.result not in (None, "ok"):
            return
        tile.timed_out = True
        self.counters["TIMEOUT"] += 1
        if tile.result == "ok":
            # A result in progress is abandoned like a flush of this tile alone
            self._unwrite(tile)
            tile.result = "timeout"
            self._end_tag(tile)
        tile.final = "missing"
        self.counters["MISSING"] += 1

    def result_cut(self, tile, rows, surface):
        """A flush met a result the model had already judged. Rows from the given one are never written."""
        if tile is None or tile.result not in ("ok", "error", "length"):
            return
        if tile.result == "ok":
            self._unwrite(tile)
        else:
            self.counters["RESULT_ERROR" if tile.result == "error" else "RESULT_LENGTH"] -= 1
            self.counters["MISSING"] -= 1
        self.counters["MISSING"] += 1
        tile.result = "cut"
        tile.final = "missing"
        self.forbid_rows(tile, rows, surface)

    def _unwrite(self, tile):
        self.counters["WRITTEN"] -= 1
        state = self.frame_of(tile)
        if state is not None and state.status != CLOSED:
            state.written.discard(tile.index)
            state.status = OPEN

    def forbid_rows(self, tile, rows, surface):
        """Core rows of a result from the given row on must not be written."""
        if tile is None:
            return
        first = max(0, rows - tile.header.halo_top)
        for address, data in tile.writes[first:]:
            for offset in range(len(data)):
                entry = surface.expected.get(address + offset)
                if entry is not None and entry[2] == tile.uid:
                    del surface.expected[address + offset]

    def allow(self, what, outcomes):
        """An event whose counters the specification leaves open between the given increments."""
        self.choices.append((what, outcomes))

    def lost_tiles(self):
        """Admitted tiles never seen at an accelerator port, after every other tile has ended."""
        return [tile for tile in self.tiles if tile.outcome == ADMITTED and tile.acc is None
                and tile.final is None and tile.end_cycle is not None]

    def declare_lost(self):
        """Tiles decided for a flushed accelerator and never presented end missing there."""
        tiles = self.lost_tiles()
        for tile in tiles:
            tile.lost = True
            tile.final = "missing"
            self.counters[f"DISPATCH_TILES{tile.header.tile_class}"] += 1
            self.counters[f"DISPATCH_CELLS{tile.header.tile_class}"] += tile.cells
            self.counters["MISSING"] += 1
            self.ledger.release_cells(tile.header.tile_class, tile.cells)
            self.release_tag(tile.header.tile_class)
        return tiles

    def flushed_queue(self, acc, among=None):
        """Tiles that were never seen leaving went to a flushed accelerator's queue or its cut packet. With among
        given, only those tiles are taken, so that a tile decided after the flush can be left alone."""
        tiles = [tile for tile in (self.tiles if among is None else among)
                 if tile.outcome == ADMITTED and tile.acc is None and tile.final is None and tile.end_cycle is not None]
        for tile in tiles:
            tile.acc = acc
            tile.dispatch_cycle = None
            tile.final = "missing"
            self.counters[f"DISPATCH_TILES{tile.header.tile_class}"] += 1
            self.counters[f"DISPATCH_CELLS{tile.header.tile_class}"] += tile.cells
            self.counters[f"ACC_TILES{acc}"] += 1
            self.counters["MISSING"] += 1
            self.ledger.release_cells(tile.header.tile_class, tile.cells)
            self.release_tag(tile.header.tile_class)
        return tiles

    def _end_tag(self, tile):
        if tile.tag_ended:
            return
        tile.tag_ended = True
        if self.tags.get(tile.tag) is tile:
            del self.tags[tile.tag]
        self.release_tag(tile.header.tile_class)

    # RECORDS
    def record(self, stream, slot, data, cycle, last_write_cycle):
        """A record burst's B returned. Its frame must be the stream's oldest without a record."""
        frames = self.frames[stream]
        pending = [frames.frames[frame] for frame in frames.held if frames.frames[frame].status != CLOSED]
        fields = decode_record(data)
        self.records.append((stream, fields))
        if not pending:
            self.error(f"stream {stream}: record for frame {fields['frame']:#x} with no frame held")
            return None
        state = pending[0]
        size = 1 << self.streams[stream].ring_log2
        if slot != frames.ring_write % size:
            self.error(f"stream {stream}: record in slot {slot}, expected {frames.ring_write % size}")
        reason = CLOSE_COMPLETE if len(state.written) == state.expected else CLOSE_DEADLINE
        expected = encode_record(stream, state.frame, reason, len(state.written), state.expected,
                                 missing_bitmap(state.expected, state.written), 0)
        expected_word = int.from_bytes(expected[:32], "little")
        if (fields["word"] & ~RECORD_NOW_MASK) != expected_word:
            got = {key: value for key, value in fields.items() if key not in ("word", "bitmap")}
            self.error(f"stream {stream}: record {got}, expected frame {state.frame:#x} reason {reason} "
                       f"written {len(state.written)} of {state.expected}")
        if fields["bitmap"] != int.from_bytes(expected[32:160], "little"):
            self.error(f"stream {stream} frame {state.frame:#x}: missing bitmap differs")

        now = fields["now"]
        if signed32(now - cycle) > NOW_TOLERANCE:
            self.error(f"stream {stream} frame {state.frame:#x}: close time {now} after the record ({cycle})")
        if reason == CLOSE_COMPLETE and last_write_cycle is not None \
                and signed32(now - last_write_cycle) < -NOW_TOLERANCE:
            self.error(f"stream {stream} frame {state.frame:#x}: close time {now} before its last write "
                       f"response ({last_write_cycle})")
        if reason == CLOSE_DEADLINE:
            config = self.streams[stream]
            earliest = state.opened_after + config.budget + config.grace
            if signed32(now - earliest) < -NOW_TOLERANCE:
                self.error(f"stream {stream} frame {state.frame:#x}: deadline close at {now}, "
                           f"before {earliest}")

        state.status = CLOSED
        state.reason = reason
        state.record_index = frames.ring_write
        self.drop_closed_heads(state, cycle)
        self.record_data[(stream, frames.ring_write)] = data
        frames.ring_write = (frames.ring_write + 1) & 0xFFFF
        self.counters["RECORDS"] += 1
        return state

    def next_record_frame(self, stream):
        frames = self.frames[stream]
        for frame in frames.held:
            if frames.frames[frame].status != CLOSED:
                return frame
        return None

    def release(self, stream, ring_read):
        return self.frames[stream].release(ring_read)

    # END OF TEST
    def unresolved(self):
        """Admitted tiles with no outcome yet, and frames without a record."""
        tiles = [tile for tile in self.tiles if tile.outcome == ADMITTED and tile.final is None]
        frames = [(frames.stream, frame) for frames in self.frames for frame in frames.held
                  if frames.frames[frame].status != CLOSED]
        return tiles, frames
