"""The three invariants of the fabric, checked at the ports as events happen."""

from collections import defaultdict, deque
from dataclasses import dataclass, field

import cocotb
from cocotb.triggers import RisingEdge
from pyuvm import uvm_component

from model.spec import (
    ACC_STATUS, AXI_BYTES, INGRESS_MASK, NUM_ACCS, NUM_STREAMS, RECORD_BEATS, RECORD_BYTES, reg_acc, signed16,
    tile_cells, unpack_acc_header,
)
from model.ytd_model import ADMITTED, MALFORMED, decode_record

# A tile is held from its dispatch until its tag ends
MAX_HELD_TILES = 16

# Decided tiles of one accelerator whose header beat is not presented yet, at most
MAX_DECIDED_UNSENT = 2

# Cycles before an APB access starts in which ACC_STATUS can have been sampled
STATUS_LAG_CYCLES = 2


@dataclass
class TileEntry:
    uid: int
    dispatches: int = 0
    tag: int = None
    bytes_total: int = None
    bytes_done: int = 0
    write_failed: bool = False
    written_cycle: int = None
    reported_missing: bool = False
    recorded: bool = False
    cut: bool = False                                  # packet cut by its accelerator's reset


@dataclass
class AccEntry:
    jobs: int = 0                      # presented and not given back
    cells: int = 0
    flushing: bool = True
    reset_seen: bool = False
    in_packet: bool = False
    presented: bool = False            # header beat of the current packet is on the port
    request_cycle: int = None          # cycle acc_reset_req rose
    floor: list = None                 # smallest jobs and cells in flight while ACC_STATUS is read
    sent_cells: list = field(default_factory=list)   # cells of every header presented since the last reset
    exact: bool = True                 # no credit return beyond what was in flight since the last reset
    history: deque = field(default_factory=lambda: deque(maxlen=STATUS_LAG_CYCLES + 1))
    samples: list = None               # (jobs, cells, headers presented) in each cycle of an ACC_STATUS read
    deficits: list = field(default_factory=list)     # open checks of decided tiles, one list of choices each


@dataclass
class Burst:
    address: int
    beats: int
    record_stream: int = None
    uid: int = None
    strobed: int = 0
    seen: int = 0
    data: bytearray = field(default_factory=bytearray)
    outstanding_before: list = None    # surface bursts without their B when a record's AW was taken


class InvariantChecker(uvm_component):
    """Tile outcomes, accelerator credits and completion record order against the port traffic."""

    def start(self, dut, env):
        self.dut = dut
        self.env = env
        self.checks = defaultdict(int)
        self.peak = [[0, 0] for _ in range(NUM_ACCS)]          # most jobs and cells in flight seen
        self.forget()
        self.task = cocotb.start_soon(self.monitor())

        # Every ACC_STATUS read of the testbench is also checked against the credits in flight
        read = env.regs.read

        async def watched_read(address, error=False):
            acc = self.status_acc(address)
            if acc is None:
                return await read(address, error)
            entry = self.accs[acc]
            entry.floor = [entry.jobs, entry.cells]
            entry.samples = list(entry.history) + [(entry.jobs, entry.cells, len(entry.sent_cells))]
            value = await read(address, error)
            self.check_status(acc, value, entry.floor)
            self.open_deficit(acc, value, entry.samples)
            entry.floor = None
            entry.samples = None
            return value

        env.regs.read = watched_read

    def forget(self):
        """The fabric was reset: nothing admitted, dispatched or written is carried over."""
        self.model = None
        self.tiles = {}
        self.pending = []
        self.cursor = 0
        self.waiting = defaultdict(deque)             # ingress header to admitted tiles not yet dispatched
        self.live_tags = {}
        self.accs = [AccEntry() for _ in range(NUM_ACCS)]
        self.held = [set() for _ in range(NUM_ACCS)]
        self.request_before = 0
        self.reset_before = 0
        self.bursts = deque()                         # AW taken, W beats still owed
        self.early = deque()                          # W beats taken ahead of their AW
        self.outstanding = deque()                    # AW taken, B not yet
        self.last_record = [None] * NUM_STREAMS
        self.sealed = {}                              # (stream, frame) to the record's frame instance

    def error(self, text):
        self.env.model.error(f"invariant: {text}")

    # TILE LEDGER
    def follow_model(self):
        """Takes the admission verdicts of new tiles from the model, which the fabric replaces at reset."""
        model = self.env.model
        if model is not self.model:
            self.model = model
            self.tiles.clear()
            self.pending.clear()
            self.cursor = 0
            self.waiting.clear()
            self.live_tags.clear()
            self.held = [set() for _ in range(NUM_ACCS)]
        while self.cursor < len(model.tiles):
            self.pending.append(model.tiles[self.cursor])
            self.cursor += 1
        still = []
        for tile in self.pending:
            if tile.end_cycle is None:
                still.append(tile)
            elif tile.outcome in (ADMITTED, MALFORMED):
                self.tiles[tile.uid] = TileEntry(tile.uid)
                if tile.outcome == ADMITTED:
                    self.waiting[tile.header.pack() & INGRESS_MASK].append(tile.uid)
        self.pending = still

    def tile_ended(self, uid):
        tile = self.model.tiles[uid]
        entry = self.tiles[uid]
        return entry.written_cycle is not None or tile.final == "missing" or entry.cut

    def accelerator_reset(self, acc):
        """A held tile whose packet the accelerator had not taken whole is cut by its reset and ends missing
        (interface specification, Flush and accelerator reset)."""
        if not hasattr(self, "env"):
            return
        self.follow_model()
        for uid in self.held[acc]:
            if self.model.tiles[uid].acc is None:
                self.tiles[uid].cut = True

    def dispatch(self, acc, word, cycle):
        self.follow_model()
        fields = unpack_acc_header(word)
        key = word & INGRESS_MASK
        queue = self.waiting.get(key)
        self.checks["dispatch"] += 1
        if not queue:
            self.error(f"acc {acc}: header of stream {fields['stream']} frame {fields['frame']:#x} tile "
                       f"({fields['tile_x']},{fields['tile_y']}) presented at {cycle} matches no admitted tile "
                       f"that was not already dispatched")
            return
        uid = queue.popleft()
        entry = self.tiles[uid]
        entry.dispatches += 1
        entry.tag = fields["tag"]
        holder = self.live_tags.get(entry.tag)
        if holder is not None and not self.tile_ended(holder):
            self.error(f"acc {acc}: tile {uid} dispatched at {cycle} with tag {entry.tag}, which tile {holder} "
                       f"still holds")
        self.live_tags[entry.tag] = uid
        self.held[acc] = {other for other in self.held[acc] if not self.tile_ended(other)}
        self.held[acc].add(uid)
        if len(self.held[acc]) > MAX_HELD_TILES:
            self.error(f"acc {acc}: {len(self.held[acc])} tiles held after the dispatch at {cycle}, "
                       f"at most {MAX_HELD_TILES}")

    def tile_bytes(self, uid):
        entry = self.tiles.get(uid)
        if entry is None:
            return None
        if entry.bytes_total is None:
            tile = self.model.tiles[uid]
            if tile.result is not None and tile.writes:
                entry.bytes_total = sum(len(data) for _, data in tile.writes)
        return entry

    def bytes_confirmed(self, uid, count, okay, cycle):
        entry = self.tile_bytes(uid)
        if entry is None:
            return
        if not okay:
            entry.write_failed = True
            return
        entry.bytes_done += count
        tile = self.model.tiles[uid]
        if entry.bytes_total is not None and entry.bytes_done > entry.bytes_total:
            self.error(f"tile {uid}: {entry.bytes_done} bytes written, its core holds {entry.bytes_total}")
        if entry.written_cycle is None and tile.result == "ok" and not entry.write_failed \
                and entry.bytes_done == entry.bytes_total:
            entry.written_cycle = cycle
            self.checks["written"] += 1
            if entry.reported_missing:
                self.error(f"tile {uid} written at {cycle}, after its record reported it missing")

    # ACCELERATOR CREDITS
    def status_acc(self, address):
        for acc in range(NUM_ACCS):
            if address == reg_acc(acc, ACC_STATUS):
                return acc
        return None

    def check_status(self, acc, value, floor):
        limit_jobs, limit_cells = self.env.model.credit_limits(acc)
        jobs, flushing, cells = value & 0x1F, value >> 8 & 1, value >> 16 & 0x7FFF
        self.checks["status"] += 1
        if flushing and (jobs or cells):
            self.error(f"acc {acc}: ACC_STATUS {value:#x} shows credits during a flush")
        if jobs > limit_jobs or cells > limit_cells:
            self.error(f"acc {acc}: ACC_STATUS {value:#x} above the advertised {limit_jobs} jobs and "
                       f"{limit_cells} cells")
        elif not flushing and (jobs + floor[0] > limit_jobs or cells + floor[1] > limit_cells):
            self.error(f"acc {acc}: ACC_STATUS {value:#x} with at least {floor[0]} jobs and {floor[1]} cells "
                       f"in flight, above the advertised {limit_jobs} and {limit_cells}")

    def open_deficit(self, acc, value, samples):
        """What the counters lack against the credits in flight are the tiles decided and not yet presented.

        The next headers presented on the port are those tiles, in decision order, so they must carry exactly
        the missing cells. The read can have sampled the counters in any cycle of its access."""
        entry = self.accs[acc]
        limit_jobs, limit_cells = self.env.model.credit_limits(acc)
        if value >> 8 & 1 or entry.flushing or not entry.exact:
            return
        jobs, cells = value & 0x1F, value >> 16 & 0x7FFF
        choices = [(limit_jobs - jobs - held_jobs, limit_cells - cells - held_cells, sent)
                   for held_jobs, held_cells, sent in samples]
        legal = [choice for choice in choices if 0 <= choice[0] <= MAX_DECIDED_UNSENT and choice[1] >= 0]
        if not legal:
            self.error(f"acc {acc}: ACC_STATUS {value:#x} leaves {[choice[:2] for choice in choices]} jobs and cells "
                       f"to decided tiles not yet presented, which must be 0 to {MAX_DECIDED_UNSENT} tiles")
            return
        entry.deficits.append(legal)
        self.settle_deficits(acc)

    def settle_deficits(self, acc, final=False):
        entry = self.accs[acc]
        sent = entry.sent_cells
        still = []
        for choices in entry.deficits:
            decided = [choice for choice in choices if len(sent) >= choice[2] + choice[0]]
            if any(sum(sent[choice[2]:choice[2] + choice[0]]) == choice[1] for choice in decided):
                self.checks["decided tiles"] += 1
                self.checks["decided tiles seen"] += int(all(choice[0] for choice in decided))
            elif len(decided) == len(choices) or final:
                self.error(f"acc {acc}: decided tiles {[choice[:2] for choice in choices]} (jobs, cells) at an "
                           f"ACC_STATUS read, then headers of {sent[choices[0][2]:]} cells presented")
            else:
                still.append(choices)
        entry.deficits = still

    def credit_return(self, acc, jobs, cells):
        entry = self.accs[acc]
        self.checks["credit return"] += 1
        if entry.flushing:
            return
        if jobs > entry.jobs or cells > entry.cells:
            entry.exact = False
            entry.deficits.clear()
        entry.jobs = max(0, entry.jobs - jobs)
        entry.cells = max(0, entry.cells - cells)
        if entry.floor is not None:
            entry.floor = [min(entry.floor[0], entry.jobs), min(entry.floor[1], entry.cells)]

    def presented(self, acc, word, cycle):
        """First cycle of a header beat on an accelerator port: its credits were taken at the decision."""
        entry = self.accs[acc]
        limit_jobs, limit_cells = self.env.model.credit_limits(acc)
        if entry.flushing and entry.request_cycle is not None and cycle > entry.request_cycle:
            self.error(f"acc {acc}: header presented at {cycle}, during the flush that started by {entry.request_cycle}")
        entry.jobs += 1
        entry.cells += tile_cells(unpack_acc_header(word)["length"])
        entry.sent_cells.append(tile_cells(unpack_acc_header(word)["length"]))
        self.settle_deficits(acc)
        self.checks["credit"] += 1
        self.peak[acc] = [max(self.peak[acc][0], entry.jobs), max(self.peak[acc][1], entry.cells)]
        if entry.jobs > limit_jobs or entry.cells > limit_cells:
            self.error(f"acc {acc}: {entry.jobs} jobs and {entry.cells} cells in flight at {cycle}, "
                       f"advertised {limit_jobs} and {limit_cells}")

    # RECORDS
    def ring_stream(self, address):
        for stream, config in enumerate(self.env.model.streams):
            if config.enable or self.env.model.frames[stream].held:
                size = RECORD_BYTES << config.ring_log2
                if config.ring_base <= address < config.ring_base + size:
                    return stream
        return None

    def frame_of(self, uid):
        if self.model is None:
            self.follow_model()
        header = self.model.tiles[uid].header
        return header.stream, header.frame

    def record_started(self, burst, word):
        """Beat 0 of a record: the frame is known, and every burst of its results must have its B."""
        stream = burst.record_stream
        frame = word & 0xFFFF
        self.checks["record"] += 1
        last = self.last_record[stream]
        # A window restart may open a frame up to 0x7FFF past the one after the last, which is not older
        if last is not None and signed16(frame - last - 1) < 0:
            self.error(f"stream {stream}: record of frame {frame:#x} after the record of frame {last:#x}")
        self.last_record[stream] = frame
        for other in burst.outstanding_before:
            if other.uid is not None and self.frame_of(other.uid) == (stream, frame):
                self.error(f"stream {stream}: record of frame {frame:#x} issued before the B of burst "
                           f"{other.address:#x} of tile {other.uid}")
        self.follow_model()
        for uid, entry in self.tiles.items():
            tile = self.model.tiles[uid]
            if (tile.header.stream, tile.header.frame) != (stream, frame) or entry.recorded:
                continue
            self.tile_bytes(uid)
            if tile.result in ("ok", "error") and not entry.write_failed \
                    and entry.bytes_total is not None and entry.bytes_done < entry.bytes_total:
                self.error(f"stream {stream}: record of frame {frame:#x} issued with {entry.bytes_done} of "
                           f"{entry.bytes_total} bytes of tile {uid} confirmed by a B")
        self.sealed[(stream, frame)] = True

    def record_complete(self, burst):
        fields = decode_record(bytes(burst.data))
        stream, frame = burst.record_stream, fields["frame"]
        config = self.env.model.streams[stream]
        members = defaultdict(list)
        for uid, entry in self.tiles.items():
            tile = self.model.tiles[uid]
            if (tile.header.stream, tile.header.frame) == (stream, frame) and not entry.recorded:
                members[tile.index].append(entry)
        for index in range(config.expected_tiles()):
            missing = bool(fields["bitmap"] >> index & 1)
            entries = members.get(index, [])
            written = [entry for entry in entries if entry.written_cycle is not None]
            if missing and written:
                self.error(f"stream {stream} frame {frame:#x}: tile {written[0].uid} written and reported missing")
            if not missing and not written:
                self.error(f"stream {stream} frame {frame:#x}: tile index {index} counted written, and no tile of "
                           f"it has every byte written with an OKAY response")
        for entries in members.values():
            for entry in entries:
                entry.recorded = True
                entry.reported_missing = entry.written_cycle is None

    # AXI WRITE MASTER
    def aw(self, address, length):
        burst = Burst(address, length + 1)
        burst.record_stream = self.ring_stream(address)
        if burst.record_stream is not None:
            burst.outstanding_before = [other for other in self.outstanding if other.record_stream is None]
        self.bursts.append(burst)
        self.outstanding.append(burst)
        while self.early and self.bursts:
            self.w(*self.early.popleft())

    def w(self, data, strobe, cycle):
        if not self.bursts:
            self.early.append((data, strobe, cycle))
            return
        burst = self.bursts[0]
        if burst.record_stream is not None:
            if burst.seen == 0:
                self.record_started(burst, int.from_bytes(data[:4], "little"))
            burst.data += data
        elif strobe:
            burst.strobed += bin(strobe).count("1")
            if burst.uid is None:
                lane = (strobe & -strobe).bit_length() - 1
                entry = self.env.surface.expected.get(burst.address + burst.seen * AXI_BYTES + lane)
                if entry is not None:
                    burst.uid = entry[2]
                    stream, frame = self.frame_of(burst.uid)
                    if self.sealed.get((stream, frame)) and self.tiles.get(burst.uid) \
                            and self.tiles[burst.uid].recorded:
                        self.error(f"tile {burst.uid} of stream {stream} frame {frame:#x} written at {cycle}, "
                                   f"after its frame's record")
        burst.seen += 1
        if burst.seen == burst.beats:
            self.bursts.popleft()
            if burst.record_stream is not None and burst.beats == RECORD_BEATS:
                self.record_complete(burst)

    def b(self, response, cycle):
        if not self.outstanding:
            return
        burst = self.outstanding.popleft()
        if burst.record_stream is None and burst.uid is not None:
            self.bytes_confirmed(burst.uid, burst.strobed, response == 0, cycle)

    # PORT MONITOR
    async def monitor(self):
        dut = self.dut
        tdata = [getattr(dut, f"acc{acc}_tdata") for acc in range(NUM_ACCS)]
        tlast = [getattr(dut, f"acc{acc}_tlast") for acc in range(NUM_ACCS)]
        jobs = [getattr(dut, f"acc{acc}_credit_jobs") for acc in range(NUM_ACCS)]
        cells = [getattr(dut, f"acc{acc}_credit_cells") for acc in range(NUM_ACCS)]
        while True:
            await RisingEdge(dut.clk)
            if dut.rst_n.value != 1:
                self.forget()
                continue
            cycle = self.env.cycle()
            tvalid = int(dut.acc_tvalid.value)
            tready = int(dut.acc_tready.value)
            reset = int(dut.acc_reset.value)
            request = int(dut.acc_reset_req.value)
            error = int(dut.acc_error.value)
            credit = int(dut.credit_valid.value)
            for acc in range(NUM_ACCS):
                entry = self.accs[acc]
                bit = 1 << acc

                # Flush state as seen at the ports. A reset of the accelerator's own starts a flush that may
                # never raise acc_reset_req, so the model hears of its rise too.
                if (request & ~self.request_before | reset & ~self.reset_before) & bit:
                    self.env.model.flush_requested(acc, cycle)
                if request & bit and (not entry.flushing or entry.request_cycle is None):
                    entry.flushing = True
                    entry.reset_seen = False
                    entry.request_cycle = cycle
                if reset & bit:
                    entry.reset_seen = True
                    entry.jobs = entry.cells = 0
                    entry.in_packet = entry.presented = False
                    if entry.floor is not None:
                        entry.floor = [0, 0]
                    # Decided tiles are lost with the flush, so open checks end and counting starts again
                    entry.deficits.clear()
                    entry.sent_cells = []
                    entry.exact = True
                    entry.history.clear()
                    if entry.samples is not None:
                        entry.samples = []
                elif entry.flushing and entry.reset_seen and not error & bit and not request & bit:
                    entry.flushing = False
                    entry.request_cycle = None

                # The counters take ACC_JOBS and ACC_CELLS at the end of a flush, which needs ENABLE too
                if entry.flushing or reset & bit or not self.env.model.accs[acc].enable:
                    self.env.model.load_credits(acc)

                if credit & bit:
                    self.credit_return(acc, int(jobs[acc].value), int(cells[acc].value))

                if not tvalid & bit or reset & bit:
                    continue
                if not entry.in_packet and not entry.presented:
                    entry.presented = True
                    self.presented(acc, int(tdata[acc].value), cycle)
                if tready & bit:
                    if not entry.in_packet:
                        self.dispatch(acc, int(tdata[acc].value), cycle)
                    entry.in_packet = tlast[acc].value != 1
                    entry.presented = False

            self.request_before = request
            self.reset_before = reset
            for entry in self.accs:
                state = (entry.jobs, entry.cells, len(entry.sent_cells))
                entry.history.append(state)
                if entry.samples is not None:
                    entry.samples.append(state)

            if dut.m_axi_awvalid.value == 1 and dut.m_axi_awready.value == 1:
                self.aw(int(dut.m_axi_awaddr.value), int(dut.m_axi_awlen.value))
            if dut.m_axi_wvalid.value == 1 and dut.m_axi_wready.value == 1:
                self.w(int(dut.m_axi_wdata.value).to_bytes(AXI_BYTES, "little"), int(dut.m_axi_wstrb.value), cycle)
            if dut.m_axi_bvalid.value == 1 and dut.m_axi_bready.value == 1:
                self.b(int(dut.m_axi_bresp.value), cycle)

    # END OF A DRAINED TEST
    def final_check(self):
        self.follow_model()
        for acc in range(NUM_ACCS):
            self.settle_deficits(acc, final=True)
        for uid, entry in self.tiles.items():
            tile = self.model.tiles[uid]
            if entry.dispatches > 1:
                self.error(f"tile {uid} dispatched {entry.dispatches} times")
            written = entry.written_cycle is not None
            missing = entry.reported_missing or tile.final == "missing"
            if written and missing:
                self.error(f"tile {uid} written and reported missing")
            elif not written and not missing:
                self.error(f"tile {uid} (stream {tile.header.stream} frame {tile.header.frame:#x} x "
                           f"{tile.header.tile_x} y {tile.header.tile_y}) neither written nor reported missing, "
                           f"{entry.bytes_done} of {entry.bytes_total} bytes confirmed")
        self.env.log.info("invariant checks: %s, most jobs and cells in flight per accelerator %s",
                          dict(self.checks), self.peak)
