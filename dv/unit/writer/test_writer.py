import random
from collections import deque

import cocotb
import numpy as np
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge
from cocotbext.axi import AxiStreamBus, AxiStreamFrame, AxiStreamSource, AxiWriteBus
from cocotbext.axi.axi_slave import AxiSlaveWrite
from cocotbext.axi.sparse_memory import SparseMemory

from writer_model import Level, ResultTile, Surfaces
from ytd_fields import (
    AXI_BYTES,
    BURST_BEATS_MAX,
    DESC,
    END_MISSING,
    END_WRITTEN,
    GLOBAL_CFG,
    LEVEL_CFG,
    NUM_ACCS,
    NUM_LEVELS,
    NUM_STREAMS,
    OUTSTANDING_MAX,
    RECORD_BEATS,
    STREAM_CFG,
    field,
    pack,
    pack_array,
)

REASONS = {END_WRITTEN: "written", END_MISSING: "missing"}
COUNT_STEP_W = 12
SEQ_MASK = (1 << 32) - 1
COUNTERS = {"TIMEOUT": 37, "STALE_RESULT": 42, "FLUSH_RESULT": 43}

# AW cycles after a result timeout in which a burst picked before it may still start
TIMEOUT_AW_MARGIN = 4
RESET_QUIET = ("m_axi_awvalid", "m_axi_wvalid", "m_axi_bready", "result_check_valid",
               "result_end_valid", "frame_check_valid", "frame_done_valid", "frame_record_ready",
               "frame_record_done", "frame_record_error")


UNKNOWN_AS_ZERO = str.maketrans("XZUWLH-xzuwlh", "0000010000010")


class CheckError(AssertionError):
    pass


# MEMORY WITH B LATENCY
class SurfaceRam(AxiSlaveWrite):
    def __init__(self, bench, bus, clock, reset):
        super().__init__(bus, clock, reset, reset_active_level=False)
        self.memory = SparseMemory(2 ** 40)
        self.bench = bench
        self.b_source = self.b_channel
        self.b_channel = self
        self.pending = deque()
        self.sent = 0
        self.last_due = 0
        cocotb.start_soon(self._release())

    def _transaction_obj(self):
        return self.b_source._transaction_obj()

    def clear(self):
        self.pending.clear()
        self.sent = 0
        self.last_due = 0
        self.b_source.clear()

    async def _write(self, address, data):
        self.memory.write(address, data)

    # Responses leave in AW order, each no earlier than its latency after its AW
    async def send(self, response):
        index = self.sent
        self.sent += 1
        aw_cycle = self.bench.aw_cycles[index]
        due = max(aw_cycle + self.bench.b_latency(), self.last_due + 1)
        self.last_due = due
        if self.bench.b_error(index, self.bench.aw_addresses[index]):
            response.bresp = 2
        self.pending.append((due, response))

    async def _release(self):
        while True:
            await RisingEdge(self.bench.dut.clk)
            while self.pending and self.pending[0][0] <= self.bench.cycle:
                await self.b_source.send(self.pending.popleft()[1])


class Burst:
    def __init__(self, address, length, cycle):
        self.address = address
        self.length = length
        self.cycle = cycle
        self.beats = 0
        self.owner = None
        self.row = None
        self.bytes = 0


class Record:
    def __init__(self, address, beats):
        self.address = address
        self.beats = beats
        self.bursts_open = 0
        self.bytes_written = 0
        self.b_error = False
        self.b_seen = False


def random_pause(rng, busy):
    while True:
        yield rng.random() < busy


def held_pause(bench, port):
    while True:
        yield bench.hold[port]


class WriterBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.np_rng = np.random.default_rng(seed)
        # Frame sequence numbers come from a generator of their own, so that the main draws stay
        # as they were
        self.seq_rng = random.Random(seed + 3)
        self.seq_base = {}
        self.cycle = 0
        self.errors = []
        self.written = {}
        self.surfaces = Surfaces(self.np_rng)

        self.stream_cfg = [dict() for _ in range(NUM_STREAMS)]
        self.level_cfg = [[dict() for _ in range(NUM_LEVELS)] for _ in range(NUM_STREAMS)]
        self.levels = {}
        self.drain = 0
        self.drain_cycles = 0
        self.flushing = 0
        self.acc_reset = 0
        self.abandon = 0
        self.abandon_tag_id = 0
        self.timeout = 0
        self.hold = [False] * NUM_ACCS

        self.ready_rate = 0.8
        self.answer_delay = (1, 3)
        self.in_reset = False
        self.clear_tracking()
        self.b_latency = lambda: self.rng.randint(20, 80)
        self.b_error = lambda index, address: False

    def clear_tracking(self):
        # Tracker and sequencer roles
        self.tiles = {}
        self.grant_queue = deque()
        self.tracker_checks = deque()
        self.frame_checks = deque()
        self.closed_frames = set()  # (stream, frame) closed by the sequencer
        self.context_seq = {}  # sequence number of the frame each context holds
        self.seq_frames = {}
        self.dispatched = {}
        self.frame_ok = {}
        self.dones = {}
        self.unwritten_dones = 0
        self.held = {}
        self.released = []

        # Result ports
        self.counts = {name: 0 for name in COUNTERS}
        self.model_counts = {name: 0 for name in COUNTERS}
        self.in_packet = [False] * NUM_ACCS
        self.packet_tile = [None] * NUM_ACCS
        self.check_ok = [None] * NUM_ACCS  # tracker answer for the packet on the port
        self.packet_beats = [0] * NUM_ACCS
        self.wait_run = [0] * NUM_ACCS
        self.tready_last = [None] * NUM_ACCS
        self.header_due = [None] * NUM_ACCS
        self.flushing_seen = 0

        # Records
        self.record_queue = deque()
        self.record_offered = None
        self.records_taken = deque()
        self.record_results = []

        # Bus monitor
        self.expected = {}
        self.byte_count = {}
        self.aw_cycles = []
        self.aw_addresses = []
        self.w_queue = deque()
        self.w_beats = deque()
        self.b_queue = deque()
        self.outstanding = 0
        self.outstanding_peak = 0
        self.bytes_total = 0
        self.awvalid_last = 0
        self.idle_model_last = True

    # DRIVING
    def drive(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    def read(self, name):
        value = getattr(self.dut, name).value
        if value.is_resolvable:
            return int(value)
        # Unknown bits read as zero on a four-state simulator
        return int(str(value).translate(UNKNOWN_AS_ZERO), 2)

    def error(self, text):
        message = f"cycle {self.cycle}: {text}"
        self.dut._log.error(message)
        self.errors.append(message)
        if len(self.errors) > 20:
            raise CheckError("too many errors, first: " + self.errors[0])

    def finish(self):
        if self.errors:
            raise CheckError(f"{len(self.errors)} errors, first: {self.errors[0]}")

    # CONFIGURATION
    def add_stream(self, stream, bytes_per_pixel, levels):
        self.stream_cfg[stream] = dict(enable=1, bytes_per_pixel=bytes_per_pixel,
                                       last_level=len(levels) - 1, max_halo=255,
                                       max_payload=65535)
        base = 0
        for index, level in enumerate(levels):
            level.tile_base = base
            base += level.tiles_x * level.tiles_y
            self.level_cfg[stream][index] = level.cfg()
            self.levels[(stream, index)] = level
            for buffer in range(4):
                key = (stream, index, buffer)
                size = level.buffer_bytes(bytes_per_pixel)
                background = self.surfaces.add(key, level.buffer_base(buffer), size)
                self.ram.memory.write(level.buffer_base(buffer), background.tobytes())

    def push_config(self):
        self.drive("stream_cfg", pack_array(STREAM_CFG, self.stream_cfg))
        flat = [cfg for stream in self.level_cfg for cfg in stream]
        self.drive("level_cfg", pack_array(LEVEL_CFG, flat))

    async def start(self):
        dut = self.dut
        Clock(dut.clk, 2, unit="ns").start()
        self.drive("rst_n", 0)
        for name in ("global_cfg", "stream_cfg", "level_cfg", "flushing", "acc_reset", "grant_valid",
                     "grant_tag_id", "grant_desc", "grant_frame_seq", "grant_deadline",
                     "grant_late_time", "grant_admit_time", "result_check_ready",
                     "result_check_resp_valid", "result_check_resp_ok", "result_end_ready",
                     "result_abandon", "result_abandon_tag_id", "frame_check_ready", "frame_check_resp_valid",
                     "frame_check_resp_ok", "frame_check_resp_context", "frame_done_ready",
                     "frame_record_valid", "frame_record_addr", "frame_record_data"):
            self.drive(name, 0)
        self.ram = SurfaceRam(self, AxiWriteBus.from_prefix(dut, "m_axi"), dut.clk, dut.rst_n)
        self.sources = []
        for acc in range(NUM_ACCS):
            source = AxiStreamSource(AxiStreamBus.from_prefix(dut, f"res{acc}"), dut.clk,
                                     dut.rst_n, reset_active_level=False)
            source.log.setLevel("WARNING")
            self.sources.append(source)
        self.ram.log.setLevel("WARNING")
        for _ in range(8):
            await RisingEdge(dut.clk)

    async def release_reset(self):
        self.push_config()
        await RisingEdge(self.dut.clk)
        self.drive("rst_n", 1)
        cocotb.start_soon(self.loop())

    async def send_grants(self):
        while self.grant_queue:
            await self.step()

    def set_backpressure(self, result=0.0, aw=0.0, w=0.0, b=0.0):
        for source in self.sources:
            source.set_pause_generator(random_pause(self.rng, result) if result else None)
        self.ram.aw_channel.set_pause_generator(random_pause(self.rng, aw) if aw else None)
        self.ram.w_channel.set_pause_generator(random_pause(self.rng, w) if w else None)
        self.ram.b_source.set_pause_generator(random_pause(self.rng, b) if b else None)

    # TRAFFIC
    def make_tile(self, stream, frame, level_index, tile_x, tile_y, halo=None, acc=None, tag=None,
                  gen=None, frame_seq=None):
        """A granted tile. Its frame takes the stream's next sequence numbers unless one is given, and
        the context holds the frame of the tile made last."""
        level = self.levels[(stream, level_index)]
        if halo is None:
            limit = 6
            halo = (0 if tile_x == 0 else self.rng.randint(0, limit),
                    0 if tile_x == level.tiles_x - 1 else self.rng.randint(0, limit),
                    0 if tile_y == 0 else self.rng.randint(0, limit),
                    0 if tile_y == level.tiles_y - 1 else self.rng.randint(0, limit))
        tag = len(self.tiles) % 1024 if tag is None else tag
        gen = self.rng.randrange(64) if gen is None else gen
        if frame_seq is None:
            # The sequence numbers of a stream start at zero, just below the wrap or anywhere
            if stream not in self.seq_base:
                start = self.seq_rng.choice((0, SEQ_MASK, self.seq_rng.getrandbits(32)))
                self.seq_base[stream] = start & ~3
            frame_seq = (self.seq_base[stream] + frame) & SEQ_MASK
        tile = ResultTile(self.np_rng, tag, gen, stream, frame, level_index,
                          level, self.stream_cfg[stream]["bytes_per_pixel"], tile_x, tile_y, halo,
                          frame_seq=frame_seq)
        self.context_seq[tile.context] = frame_seq
        self.seq_frames[(stream, frame_seq)] = frame
        tile.acc = self.rng.randrange(NUM_ACCS) if acc is None else acc
        tile.fault = None
        self.tiles[tag] = tile
        self.grant_queue.append(tile)
        self.dispatched[tag] = tile
        return tile

    def expect_bytes(self, tile):
        for address, row, values in tile.core_bytes():
            for offset, value in enumerate(values.tolist()):
                self.expected[address + offset] = (tile, row, value)
        self.surfaces.place((tile.stream, tile.level_index, tile.frame % 4), tile,
                            required=tile.fault is None and not tile.optional
                            and self.frame_open(tile.stream, tile.frame_seq))

    async def send_result(self, tile, fault=None, tuser=False):
        """Send the result of a granted tile, with an optional fault of the packet."""
        tile.fault = fault or ("tuser" if tuser else None)
        total = tile.row_beats * tile.height
        if fault == "short" and total < 2:
            fault = tile.fault = "long"
        extra = 2 if fault == "long" else 0
        cut = min(total - 1, 1 + tile.row_beats) if fault == "short" else 0
        if self.frame_open(tile.stream, tile.frame_seq):
            self.expect_bytes(tile)
        data = tile.packet(extra_beats=extra, cut_beats=cut)
        user = [0] * len(data)
        if tuser:
            user[-16:] = [1] * 16
        await self.sources[tile.acc].send(AxiStreamFrame(data, tuser=user))

    async def send_stale(self, tile, how):
        """A result the tracker refuses: another generation, another port, or a second copy."""
        stale = ResultTile(self.np_rng, tile.tag, tile.gen, tile.stream, tile.frame,
                           tile.level_index, tile.level, tile.bpp, tile.tile_x, tile.tile_y,
                           (tile.halo_left, tile.halo_right, tile.halo_top, tile.halo_bottom),
                           frame_seq=tile.frame_seq)
        acc = tile.acc
        if how == "generation":
            stale.gen = (tile.gen + 1) % 64
        elif how == "port":
            acc = (tile.acc + 1) % NUM_ACCS
        await self.sources[acc].send(AxiStreamFrame(stale.packet(), tuser=0))

    def add_record(self, address):
        record = Record(address, [self.rng.getrandbits(256) for _ in range(RECORD_BEATS)])
        for beat, word in enumerate(record.beats):
            for offset, value in enumerate(word.to_bytes(AXI_BYTES, "little")):
                self.expected[address + AXI_BYTES * beat + offset] = (record, 0, value)
        self.record_queue.append(record)
        return record

    def frame_open(self, stream, frame_seq):
        """The sequencer's frame check: the context holds the frame of this sequence number, open."""
        frame = self.seq_frames.get((stream, frame_seq))
        return (frame is not None and (stream, frame) not in self.closed_frames
                and self.context_seq.get(stream * 4 + frame_seq % 4) == frame_seq)

    def outcome(self, tile):
        if (not self.frame_open(tile.stream, tile.frame_seq) or tile.fault or tile.b_error
                or tile.timed_out_cycle is not None):
            return END_MISSING
        return END_WRITTEN

    def busy(self):
        return (self.grant_queue or self.tracker_checks or self.frame_checks
                or self.record_queue or self.record_offered or self.records_taken
                or self.w_queue or self.w_beats or self.b_queue or self.ram.pending
                or any(source.active or not source.empty() for source in self.sources))

    # PER-CYCLE LOOP
    # Inputs change on the falling edge, away from the sampling of the bound assertions
    async def loop(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1
            await FallingEdge(self.dut.clk)
            self.apply()
            await ReadOnly()
            self.observe()

    async def step(self):
        await RisingEdge(self.dut.clk)

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until_idle(self, limit, settle=100):
        start = self.cycle
        quiet = 0
        while quiet < settle:
            quiet = 0 if self.busy() else quiet + 1
            if self.cycle - start > limit:
                raise CheckError(f"watchdog: still busy after {limit} cycles "
                                 f"({len(self.w_queue)} bursts owe W, {len(self.b_queue)} owe B, "
                                 f"{len(self.tracker_checks)} tracker checks, "
                                 f"{sum(not s.empty() or s.active for s in self.sources)} ports "
                                 f"sending, records queued {len(self.record_queue)} offered "
                                 f"{self.record_offered is not None} taken {len(self.records_taken)} "
                                 f"answered {len(self.record_results)}, "
                                 f"{len(self.ram.pending)} B held), first error: {self.errors[:1]}")
            await self.step()

    def apply(self):
        rng = self.rng
        self.drive("global_cfg", pack(GLOBAL_CFG, drain=self.drain, timeout=self.timeout))
        self.drive("flushing", self.flushing)
        self.drive("acc_reset", self.acc_reset)
        self.drive("result_abandon", self.abandon)
        self.drive("result_abandon_tag_id", self.abandon_tag_id)
        self.abandon = 0

        tile = self.grant_queue.popleft() if self.grant_queue else None
        self.drive("grant_valid", int(tile is not None))
        if tile is not None:
            self.drive("grant_tag_id", tile.tag_id)
            self.drive("grant_desc", pack(DESC, **tile.desc()))
            self.drive("grant_frame_seq", tile.frame_seq)

        # Tracker answers, in order
        answer = None
        if self.tracker_checks and self.tracker_checks[0][0] <= self.cycle:
            answer = self.tracker_checks.popleft()[1]
        self.drive("result_check_resp_valid", int(answer is not None))
        self.drive("result_check_resp_ok", int(bool(answer)))
        self.drive("result_check_ready", int(rng.random() < self.ready_rate))
        self.drive("result_end_ready", int(rng.random() < self.ready_rate))

        # Sequencer answers, in order
        answer = None
        if self.frame_checks and self.frame_checks[0][0] <= self.cycle:
            answer = self.frame_checks.popleft()[1]
        self.drive("frame_check_resp_valid", int(answer is not None))
        self.drive("frame_check_resp_ok", int(answer is not None and answer >= 0))
        self.drive("frame_check_resp_context", max(answer or 0, 0))
        self.drive("frame_check_ready", int(rng.random() < self.ready_rate))
        self.drive("frame_done_ready", int(rng.random() < self.ready_rate))

        if self.record_offered is None and self.record_queue:
            self.record_offered = self.record_queue.popleft()
        record = self.record_offered
        self.drive("frame_record_valid", int(record is not None))
        if record is not None:
            self.drive("frame_record_addr", record.address)
            self.drive("frame_record_data", sum(word << (256 * beat)
                                                for beat, word in enumerate(record.beats)))

    def observe(self):
        if self.in_reset:
            self.observe_reset()
            return
        self.observe_bus()
        self.observe_ports()
        self.observe_tracker()
        self.observe_sequencer()
        self.observe_events()

    def observe_reset(self):
        for name in RESET_QUIET:
            if self.read(name):
                self.error(f"{name} is {self.read(name):#x} during reset")
        ready = [self.read(f"res{acc}_tready") for acc in range(NUM_ACCS)]
        if any(ready):
            self.error(f"res_tready {ready} during reset")

    def answer_cycle(self, queue):
        earliest = self.cycle + self.rng.randint(*self.answer_delay)
        if queue:
            earliest = max(earliest, queue[-1][0] + 1)
        return earliest

    def observe_tracker(self):
        if self.read("result_check_valid") and self.written["result_check_ready"]:
            tag_id = self.read("result_check_tag_id")
            acc = self.read("result_check_acc")
            tag, gen = tag_id & 1023, tag_id >> 10
            if self.written["flushing"] >> acc & 1:
                self.error(f"result check for tag {tag} from port {acc} while it is flushed")
            tile = self.dispatched.get(tag)
            ok = tile is not None and tile.gen == gen and tile.acc == acc
            self.check_ok[acc] = ok
            if ok:
                del self.dispatched[tag]
                tile.tracker_ok = True
            # The late result of a timed-out tile is refused and releases its tag
            held = self.held.get(tag)
            if held is not None and held.gen == gen and held.acc == acc:
                del self.held[tag]
                self.released.append(held)
            self.tracker_checks.append((self.answer_cycle(self.tracker_checks), ok))

        if self.read("result_end_valid") and self.written["result_end_ready"]:
            tag_id = self.read("result_end_tag_id")
            reason = self.read("result_end_reason")
            tile = self.tiles.get(tag_id & 1023)
            if tile is None or tile.gen != tag_id >> 10 or not tile.tracker_ok:
                self.error(f"end of tag {tag_id & 1023} generation {tag_id >> 10} that the "
                           f"tracker never passed")
                return
            tile.ends.append(reason)
            expected = self.outcome(tile)
            if len(tile.ends) > 1:
                self.error(f"tag {tile.tag}: ended {len(tile.ends)} times")
            if reason != expected:
                self.error(f"tag {tile.tag}: ended {REASONS.get(reason, reason)}, model "
                           f"{REASONS[expected]} (fault {tile.fault}, B error {tile.b_error}, "
                           f"{tile.bytes_written} of {tile.core_size()} bytes)")
            if tile.bursts_open:
                self.error(f"tag {tile.tag}: ended with {tile.bursts_open} bursts awaiting B")
            if expected == END_WRITTEN and tile.bytes_written != tile.core_size():
                self.error(f"tag {tile.tag}: ended written after {tile.bytes_written} "
                           f"of {tile.core_size()} bytes")

    def observe_sequencer(self):
        if self.read("frame_check_valid") and self.written["frame_check_ready"]:
            stream = self.read("frame_check_stream")
            frame_seq = self.read("frame_check_seq")
            context = stream * 4 + frame_seq % 4
            if not self.frame_open(stream, frame_seq):
                answer = -1
            else:
                answer = context
                self.frame_ok[context] = self.frame_ok.get(context, 0) + 1
            self.frame_checks.append((self.answer_cycle(self.frame_checks), answer))

        if self.read("frame_done_valid") and self.written["frame_done_ready"]:
            context = self.read("frame_done_context")
            index = self.read("frame_done_tile_index")
            flag = self.read("frame_done_written")
            self.dones[context] = self.dones.get(context, 0) + 1
            if self.dones[context] > self.frame_ok.get(context, 0):
                self.error(f"context {context}: more outcomes than frame checks passed")
            tiles = [tile for tile in self.tiles.values()
                     if tile.context == context and tile.tile_index == index and tile.tracker_ok]
            if not tiles:
                if flag:
                    self.error(f"written outcome for context {context} tile {index} "
                               f"with no result taken")
                else:
                    self.unwritten_dones += 1
                return
            tile = tiles[-1]
            expected = int(self.outcome(tile) == END_WRITTEN)
            if flag and not expected:
                self.error(f"tag {tile.tag}: outcome written, model missing "
                           f"(fault {tile.fault}, B error {tile.b_error})")
            elif flag and flag in tile.dones:
                self.error(f"tag {tile.tag}: outcome written twice")
            elif not flag and expected:
                # A refused duplicate may release its frame check with an outcome of not written
                self.unwritten_dones += 1
            tile.dones.append(flag)

        if self.record_offered is not None and self.read("frame_record_ready"):
            self.records_taken.append(self.record_offered)
            self.record_offered = None

        done = self.read("frame_record_done")
        failed = self.read("frame_record_error")
        if done or failed:
            if not self.records_taken:
                self.error("record outcome with no record taken")
            else:
                record = self.records_taken.popleft()
                if not record.b_seen:
                    self.error(f"record at {record.address:#x}: outcome before the B of its burst")
                self.record_results.append((record, done, failed))
                if failed != int(record.b_error):
                    self.error(f"record at {record.address:#x}: done {done} error {failed}, "
                               f"B error {record.b_error}")

    def rows_owed(self, port):
        """An accepted result whose rows are still arriving."""
        tile = self.packet_tile[port]
        return (tile is not None and tile.tracker_ok and tile.acc == port
                and self.frame_open(tile.stream, tile.frame_seq)
                and self.packet_beats[port] < tile.row_beats * tile.height)

    def observe_ports(self):
        flushing = self.written["flushing"]
        started = flushing & ~self.flushing_seen
        self.flushing_seen = flushing
        for port in range(NUM_ACCS):
            valid = self.read(f"res{port}_tvalid")
            ready = self.read(f"res{port}_tready")

            # Reports one cycle after the port
            reported = self.read("result_port_ready") >> port & 1
            if self.tready_last[port] is not None and reported != self.tready_last[port]:
                self.error(f"port {port}: port_ready does not follow res_tready")
            self.tready_last[port] = ready
            due = self.header_due[port]
            self.header_due[port] = None
            if due is not None:
                reported = field(self.read("result_header_tag_id"), port, 16)
                if not self.read("result_header_valid") >> port & 1 or reported != due:
                    self.error(f"port {port}: header {due:#06x} taken but not reported")

            # A flush counts the packet in progress when it starts, unless the tracker refused
            # it, which counts it in STALE_RESULT alone
            if started >> port & 1 and self.in_packet[port] and self.check_ok[port] is not False:
                self.model_counts["FLUSH_RESULT"] += 1

            # Waits of an accepted result in progress
            tile = self.packet_tile[port]
            if self.in_packet[port] and self.rows_owed(port):
                if valid:
                    self.wait_run[port] = 0
                elif ready:
                    self.wait_run[port] += 1
                    if (self.timeout and self.wait_run[port] == self.timeout
                            and tile.timed_out_cycle is None):
                        tile.timed_out_cycle = self.cycle
                        self.model_counts["TIMEOUT"] += 1
                        self.dut._log.info(f"tag {tile.tag}: result timed out at cycle "
                                           f"{self.cycle}, {tile.bytes_written} bytes written")

            # A packet in progress ends where acc_reset rises. A row beat taken in that cycle is
            # its last, and no header is taken in reset.
            if self.written["acc_reset"] >> port & 1:
                if valid and ready:
                    if not self.in_packet[port]:
                        self.error(f"port {port}: header taken while acc_reset is high")
                    self.packet_beats[port] += 1
                self.in_packet[port] = False
                continue

            if not (valid and ready):
                continue
            last = self.read(f"res{port}_tlast")
            if self.in_packet[port]:
                self.in_packet[port] = not last
                self.packet_beats[port] += 1
                continue

            # Header beat
            tag_id = self.read(f"res{port}_tdata") & 0xFFFF
            self.header_due[port] = tag_id
            tile = self.tiles.get(tag_id & 1023)
            if flushing >> port & 1:
                self.model_counts["FLUSH_RESULT"] += 1
                tile = None
            elif tile is not None and tile.gen != tag_id >> 10:
                tile = None
            self.in_packet[port] = not last
            self.packet_tile[port] = tile
            self.check_ok[port] = None
            self.packet_beats[port] = 0
            self.wait_run[port] = 0

    def observe_events(self):
        events = self.read("events")
        for name, index in COUNTERS.items():
            self.counts[name] += field(events, index, COUNT_STEP_W)

    def check_counts(self, *names):
        for name in names:
            if self.counts[name] != self.model_counts[name]:
                self.error(f"{name} counted {self.counts[name]}, model {self.model_counts[name]}")

    def observe_bus(self):
        dut = self.dut
        awvalid = self.read("m_axi_awvalid")
        self.drain_cycles = self.drain_cycles + 1 if self.drain else 0
        if awvalid and self.drain_cycles > 1 and not self.awvalid_last:
            self.error("AW started while the drain was set")
        self.awvalid_last = awvalid
        if awvalid and self.read("m_axi_awready"):
            self.check_aw()
        if self.read("m_axi_wvalid") and self.read("m_axi_wready"):
            self.w_beats.append((self.read("m_axi_wdata"), self.read("m_axi_wstrb"),
                                 self.read("m_axi_wlast")))
        # W may lead its AW, so beats wait here for their burst
        while self.w_beats and self.w_queue:
            self.check_w(*self.w_beats.popleft())
        if self.read("m_axi_bvalid") and self.read("m_axi_bready"):
            self.check_b()

        idle_model = self.outstanding == 0 and not self.w_queue and not self.w_beats
        if self.read("axi_idle") and not (idle_model or self.idle_model_last):
            self.error(f"axi_idle with {self.outstanding} bursts outstanding")
        self.idle_model_last = idle_model

    def check_aw(self):
        address = self.read("m_axi_awaddr")
        length = self.read("m_axi_awlen")
        fixed = {name: self.read(f"m_axi_{name}") for name in
                 ("awid", "awsize", "awburst", "awlock", "awcache", "awprot", "awqos")}
        if fixed != dict(awid=0, awsize=5, awburst=1, awlock=0, awcache=3, awprot=0, awqos=0):
            self.error(f"AW fields {fixed}")
        if address % AXI_BYTES:
            self.error(f"AW address {address:#x} not 32-byte aligned")
        if length >= BURST_BEATS_MAX:
            self.error(f"AW length {length + 1} beats")
        if address % 4096 + (length + 1) * AXI_BYTES > 4096:
            self.error(f"burst at {address:#x} of {length + 1} beats crosses 4 KB")
        self.aw_cycles.append(self.cycle)
        self.aw_addresses.append(address)
        self.w_queue.append(Burst(address, length, self.cycle))
        self.outstanding += 1
        self.outstanding_peak = max(self.outstanding_peak, self.outstanding)
        if self.outstanding > OUTSTANDING_MAX:
            self.error(f"{self.outstanding} bursts outstanding")

    def check_w(self, data, strobe, last):
        burst = self.w_queue[0]
        data = data.to_bytes(AXI_BYTES, "little")
        beat_address = burst.address + AXI_BYTES * burst.beats
        if burst.beats == 0 and not strobe:
            self.error(f"burst at {burst.address:#x} starts with an empty beat")
        for lane in range(AXI_BYTES):
            if not strobe >> lane & 1:
                continue
            address = beat_address + lane
            entry = self.expected.get(address)
            if entry is None:
                self.error(f"byte written at {address:#x} outside every core and record")
                return
            owner, row, value = entry
            if burst.owner is None:
                burst.owner, burst.row = owner, row
            elif (burst.owner, burst.row) != (owner, row):
                self.error(f"burst at {burst.address:#x} spans two rows or tiles")
            if data[lane] != value:
                self.error(f"byte at {address:#x} is {data[lane]:#04x}, model {value:#04x}")
            count = self.byte_count.get(address, 0) + 1
            self.byte_count[address] = count
            if count > 1:
                self.error(f"byte at {address:#x} written {count} times")
            if (isinstance(owner, ResultTile) and owner.timed_out_cycle is not None
                    and burst.cycle > owner.timed_out_cycle + TIMEOUT_AW_MARGIN):
                self.error(f"tag {owner.tag}: burst at {burst.address:#x} issued in cycle "
                           f"{burst.cycle}, after its timeout in cycle {owner.timed_out_cycle}")
            if isinstance(owner, ResultTile) and not owner.tracker_ok:
                self.error(f"tag {owner.tag}: bytes written for a result the tracker refused")
            if isinstance(owner, ResultTile) and not self.frame_open(owner.stream, owner.frame_seq):
                self.error(f"tag {owner.tag}: bytes written into a closed frame")
            owner.bytes_written += 1
            if isinstance(owner, ResultTile):
                owner.last_row = max(getattr(owner, "last_row", -1), row)
            burst.bytes += 1
        self.bytes_total += bin(strobe).count("1")
        burst.beats += 1
        if last != (burst.beats == burst.length + 1):
            self.error(f"wlast {last} on beat {burst.beats} of {burst.length + 1}")
        if last or burst.beats > burst.length:
            self.w_queue.popleft()
            if burst.owner is not None:
                burst.owner.bursts_open += 1
                if isinstance(burst.owner, Record):
                    if burst.bytes != AXI_BYTES * RECORD_BEATS or burst.length != RECORD_BEATS - 1:
                        self.error(f"record at {burst.owner.address:#x} not one full 5-beat burst")
            self.b_queue.append(burst)

    def check_b(self):
        if not self.b_queue:
            self.error("B before the last W of its burst")
            return
        burst = self.b_queue.popleft()
        self.outstanding -= 1
        error = self.read("m_axi_bresp") != 0
        owner = burst.owner
        if owner is not None:
            owner.bursts_open -= 1
            owner.b_error |= error
            if isinstance(owner, Record) and owner.bursts_open == 0:
                owner.b_seen = True

    # END OF TEST CHECKS
    def check_final(self, tiles):
        for tile in tiles:
            if not tile.tracker_ok:
                if tile.ends:
                    self.error(f"tag {tile.tag}: refused by the tracker but ended")
                continue
            if tile.fault == "abandon" and len(tile.ends) <= 1:
                pass
            elif len(tile.ends) != 1:
                self.error(f"tag {tile.tag}: {len(tile.ends)} ends, model one "
                           f"{REASONS[self.outcome(tile)]}")
            if self.outcome(tile) == END_WRITTEN and tile.bytes_written != tile.core_size():
                self.error(f"tag {tile.tag}: {tile.bytes_written} of {tile.core_size()} "
                           f"core bytes written")
            if self.outcome(tile) == END_WRITTEN and tile.dones.count(1) != 1:
                self.error(f"tag {tile.tag}: {tile.dones.count(1)} written outcomes to the "
                           f"sequencer, model one")
        for context, count in self.frame_ok.items():
            if self.dones.get(context, 0) != count:
                self.error(f"context {context}: {count} frame checks passed, "
                           f"{self.dones.get(context, 0)} outcomes")
        for record in self.records_taken:
            self.error(f"record at {record.address:#x} taken but never answered")
        for key in self.surfaces.regions:
            wrong, actual, expected = self.surfaces.compare(key, self.ram.memory)
            if len(wrong):
                base = self.surfaces.regions[key][0]
                first = wrong[0]
                self.error(f"surface {key}: {len(wrong)} bytes differ, first at "
                           f"{base + first:#x} is {actual[first]:#04x}, model {expected[first]:#04x}")
        if not self.read("axi_idle"):
            self.error("axi_idle low after every burst completed")
        outcomes = [REASONS.get(tile.ends[0]) if tile.ends else "no end" for tile in tiles]
        self.dut._log.info(f"{len(tiles)} tiles: "
                           f"{ {name: outcomes.count(name) for name in set(outcomes)} }, "
                           f"{self.bytes_total} bytes on W, {len(self.aw_cycles)} bursts, "
                           f"peak {self.outstanding_peak} outstanding, "
                           f"{self.unwritten_dones} not-written outcomes for refused duplicates")


def random_level(rng, bytes_per_pixel, base):
    tile_width = rng.randint(100, 300) if rng.random() < 0.25 else rng.randint(4, 40)
    tile_height = rng.randint(2, 6)
    tiles_x = rng.randint(1, 4)
    tiles_y = rng.randint(1, 3)
    frame_width = tile_width * (tiles_x - 1) + rng.randint(1, tile_width)
    frame_height = tile_height * (tiles_y - 1) + rng.randint(1, tile_height)
    stride = frame_width * bytes_per_pixel + rng.randint(0, 3000)
    buffer_bytes = (frame_height - 1) * stride + frame_width * bytes_per_pixel
    pitch = buffer_bytes + rng.randint(0, 5000)
    return Level(tile_width, tile_height, frame_width, frame_height, base, pitch, stride)


async def make_bench(dut, seed=None):
    bench = WriterBench(dut, cocotb.RANDOM_SEED if seed is None else seed)
    await bench.start()
    return bench


async def random_streams(bench, count):
    """Streams of every bpp with random geometry, surfaces placed at odd offsets near 4 KB lines."""
    rng = bench.rng
    base = (rng.getrandbits(8) << 32) + 0x1000_0000
    for stream in range(count):
        bytes_per_pixel = stream % 4 + 1
        levels = []
        for _ in range(rng.randint(1, 2)):
            level = random_level(rng, bytes_per_pixel, base + 4096 - rng.randint(1, 200))
            base = (level.surface_base + 4 * level.buffer_pitch + 0x10000) & ~0xFFF
            levels.append(level)
        bench.add_stream(stream, bytes_per_pixel, levels)


def all_tiles(bench, stream, frame):
    tiles = []
    for index in range(NUM_LEVELS):
        level = bench.levels.get((stream, index))
        if level is None:
            break
        for tile_y in range(level.tiles_y):
            for tile_x in range(level.tiles_x):
                tiles.append(bench.make_tile(stream, frame, index, tile_x, tile_y))
    return tiles


async def start_traffic(bench, tiles, **faults):
    for tile in tiles:
        await bench.send_result(tile, **faults)


@cocotb.test()
async def test_surfaces_random_geometry(dut):
    """Every bpp, random geometry and halos, every byte of every surface against the model."""
    bench = await make_bench(dut)
    await random_streams(bench, 8)
    await bench.release_reset()
    bench.set_backpressure(result=0.2, aw=0.2, w=0.2, b=0.1)
    tiles = []
    for frame in range(3):
        for stream in range(8):
            tiles += all_tiles(bench, stream, frame)
    bench.rng.shuffle(tiles)
    await bench.run(4)
    await bench.send_grants()
    cocotb.start_soon(start_traffic(bench, tiles))
    await bench.run_until_idle(200000)
    bench.check_final(tiles)
    dut._log.info(f"{len(tiles)} tiles, {bench.bytes_total} bytes, "
                  f"peak {bench.outstanding_peak} bursts outstanding")
    bench.finish()


@cocotb.test()
async def test_edge_tiles_odd_offsets(dut):
    """Edge tiles without halo on rows that start at odd offsets and cross 4 KB lines."""
    bench = await make_bench(dut)
    for stream, bytes_per_pixel in enumerate((1, 3, 2, 4)):
        base = 0x3_0000_0000 + stream * 0x100000 + 4096 - 7
        level = Level(37, 3, 37 * 3 - 5, 7, base, 0x20000, 4096 + 2 * stream + 1)
        bench.add_stream(stream, bytes_per_pixel, [level])
    await bench.release_reset()
    tiles = []
    for stream in range(4):
        level = bench.levels[(stream, 0)]
        for tile_y in range(level.tiles_y):
            for tile_x in range(level.tiles_x):
                edge = tile_x in (0, level.tiles_x - 1) or tile_y in (0, level.tiles_y - 1)
                halo = (0, 0, 0, 0) if edge else None
                tiles.append(bench.make_tile(stream, 1, 0, tile_x, tile_y, halo=halo))
    await bench.send_grants()
    cocotb.start_soon(start_traffic(bench, tiles))
    await bench.run_until_idle(100000)
    bench.check_final(tiles)
    bench.finish()


@cocotb.test()
async def test_result_faults(dut):
    """tuser, short and long results, and B errors make their tiles missing."""
    bench = await make_bench(dut)
    await random_streams(bench, 4)
    await bench.release_reset()
    bench.set_backpressure(result=0.1, aw=0.1, w=0.1)
    error_bursts = set(bench.rng.sample(range(400), 12))
    bench.b_error = lambda index, address: index in error_bursts
    tiles = []
    for stream in range(4):
        tiles += all_tiles(bench, stream, 0)

    async def traffic():
        for tile in tiles:
            choice = bench.rng.random()
            if choice < 0.15:
                await bench.send_result(tile, tuser=True)
            elif choice < 0.25:
                await bench.send_result(tile, fault="short")
            elif choice < 0.35:
                await bench.send_result(tile, fault="long")
            else:
                await bench.send_result(tile)

    await bench.send_grants()
    cocotb.start_soon(traffic())
    await bench.run_until_idle(200000)
    bench.check_final(tiles)
    faults = {}
    for tile in tiles:
        faults[tile.fault or ("B error" if tile.b_error else "none")] = \
            faults.get(tile.fault or ("B error" if tile.b_error else "none"), 0) + 1
    dut._log.info(f"tiles by fault {faults}")
    bench.finish()


@cocotb.test()
async def test_stale_and_late_results(dut):
    """Stale results are refused whole, late results end missing, neither writes a byte."""
    bench = await make_bench(dut)
    await random_streams(bench, 4)
    await bench.release_reset()
    tiles = []
    for stream in range(4):
        tiles += all_tiles(bench, stream, 0)
    late = all_tiles(bench, 0, 1) + all_tiles(bench, 1, 2)
    bench.closed_frames |= {(0, 1), (1, 2)}

    async def traffic():
        for tile in tiles:
            await bench.send_result(tile)
            how = bench.rng.choice(["generation", "port", "second", None])
            if how:
                await bench.send_stale(tile, how)
        for tile in late:
            await bench.send_result(tile)

    await bench.send_grants()
    cocotb.start_soon(traffic())
    await bench.run_until_idle(200000)
    bench.check_final(tiles + late)
    for tile in late:
        if tile.bytes_written:
            bench.error(f"late tag {tile.tag} wrote {tile.bytes_written} bytes")
    bench.finish()


@cocotb.test()
async def test_old_frame_sequence_refused(dut):
    """Results of an earlier frame with the same frame number, whose context holds the later frame now,
    carry the earlier frame's sequence number and are refused by the sequencer's check. They end missing
    and write no byte, and the later frame's results are written."""
    bench = await make_bench(dut)
    await random_streams(bench, 4)
    await bench.release_reset()
    others = all_tiles(bench, 0, 2) + all_tiles(bench, 2, 2)
    old = all_tiles(bench, 1, 2)
    later_seq = (old[0].frame_seq + 4 * bench.rng.randint(1, 1 << 16)) & SEQ_MASK
    later = []
    for index in range(NUM_LEVELS):
        level = bench.levels.get((1, index))
        if level is None:
            break
        later += [bench.make_tile(1, 2, index, tile_x, tile_y, frame_seq=later_seq)
                  for tile_y in range(level.tiles_y) for tile_x in range(level.tiles_x)]
    tiles = old + later + others
    bench.rng.shuffle(tiles)
    await bench.send_grants()
    cocotb.start_soon(start_traffic(bench, tiles))
    await bench.run_until_idle(200000)
    bench.check_final(tiles)
    for tile in old:
        if tile.bytes_written or tile.ends != [END_MISSING]:
            bench.error(f"tag {tile.tag} of sequence number {tile.frame_seq:#x}: {tile.bytes_written} bytes "
                        f"written, ends {tile.ends}, with its context at {later_seq:#x}")
    for tile in later:
        if tile.ends != [END_WRITTEN]:
            bench.error(f"tag {tile.tag} of sequence number {later_seq:#x}: ends {tile.ends}, model written")
    bench.finish()


@cocotb.test()
async def test_records_interleaved(dut):
    """Completion records between tile bursts, with a B error on some of them."""
    bench = await make_bench(dut)
    await random_streams(bench, 4)
    await bench.release_reset()
    bench.set_backpressure(result=0.2, aw=0.3, w=0.2, b=0.2)
    ring = 0x7_0000_0000
    error_bursts = set(bench.rng.sample(range(80), 10))
    bench.b_error = lambda index, address: (index in error_bursts
                                            or (ring <= address < ring + 0x10000
                                                and bench.rng.random() < 0.3))
    tiles = []
    for stream in range(4):
        tiles += all_tiles(bench, stream, 3)
    records = []
    await bench.send_grants()
    cocotb.start_soon(start_traffic(bench, tiles))
    for index in range(24):
        records.append(bench.add_record(ring + 256 * index))
        await bench.run(bench.rng.randint(0, 40))
    await bench.run_until_idle(200000)
    bench.check_final(tiles)
    if len(bench.record_results) != len(records):
        bench.error(f"{len(bench.record_results)} of {len(records)} records answered")
    dut._log.info(f"{len(records)} records, "
                  f"{sum(r.b_error for r in records)} with a B error")
    bench.finish()


@cocotb.test()
async def test_drain_and_idle(dut):
    """No burst starts while the drain is set, and axi_idle rises once the bursts complete."""
    bench = await make_bench(dut)
    await random_streams(bench, 4)
    await bench.release_reset()
    tiles = []
    for stream in range(4):
        tiles += all_tiles(bench, stream, 2)
    await bench.send_grants()
    cocotb.start_soon(start_traffic(bench, tiles))
    await bench.run(200)
    bench.drain = 1
    await bench.run(2)
    waited = 0
    while not bench.read("axi_idle"):
        waited += 1
        if waited > 2000:
            raise CheckError("watchdog: axi_idle not set within 2000 cycles of the drain")
        await bench.step()
    dut._log.info(f"axi_idle {waited} cycles after the drain, {bench.outstanding} outstanding")
    await bench.run(300)
    if bench.outstanding or bench.w_queue:
        bench.error("bursts still open while idle and drained")
    bench.drain = 0
    await bench.run_until_idle(200000)
    bench.check_final(tiles)
    bench.finish()


@cocotb.test()
async def test_flush_abandon(dut):
    """A flush abandons a result in progress, discards the port's beats, and the port recovers."""
    bench = await make_bench(dut)
    await random_streams(bench, 2)
    bench.add_stream(3, 4, [Level(150, 12, 290, 30, 0x5_0000_0000 + 4096 - 12, 0x40000, 2048)])
    await bench.release_reset()
    port = 2
    level = bench.levels[(3, 0)]
    first = [bench.make_tile(3, 0, 0, x, y, acc=port)
             for y in range(level.tiles_y) for x in range(level.tiles_x)]
    victim = max(first, key=lambda tile: tile.row_beats * tile.height)
    during = all_tiles(bench, 1, 0)
    for tile in during:
        tile.acc = port
    after = all_tiles(bench, 0, 1) + [tile for tile in first if tile is not victim]
    await bench.send_grants()

    # Abandon the result while it still has beats to send
    victim.fault = "abandon"
    bench.expect_bytes(victim)
    packet = AxiStreamFrame(victim.packet(), tuser=0)
    await bench.sources[port].send(packet)
    waited = 0
    while not victim.bytes_written:
        waited += 1
        if waited > 5000:
            raise CheckError("watchdog: the result wrote nothing in 5000 cycles")
        await bench.step()
    in_progress = bench.sources[port].current_frame is not None
    dut._log.info(f"abandon at cycle {bench.cycle}, tag {victim.tag} {victim.width}x{victim.height} "
                  f"px, core {victim.core_width}x{victim.core_height}, halo "
                  f"{(victim.halo_left, victim.halo_right, victim.halo_top, victim.halo_bottom)}, "
                  f"bpp {victim.bpp}, first row at {next(victim.core_bytes())[0]:#x}, "
                  f"in progress {in_progress}")
    bench.flushing |= 1 << port
    bench.abandon = 1 << port
    bench.abandon_tag_id = victim.tag_id
    await bench.run(2)

    # Results offered during the flush are discarded whole
    for tile in during:
        tile.fault = "flushed"
        await bench.sources[port].send(AxiStreamFrame(tile.packet(), tuser=0))
    while not bench.sources[port].idle():
        await bench.step()
    await bench.run(20)
    bench.flushing = 0
    await bench.run(4)
    for tile in after:
        await bench.send_result(tile)
    await bench.run_until_idle(100000)
    for tile in during:
        if tile.bytes_written or tile.ends or tile.tracker_ok:
            bench.error(f"tag {tile.tag}: result offered during the flush was not discarded")
    if in_progress and (1 in victim.dones or END_WRITTEN in victim.ends):
        bench.error(f"abandoned tag {victim.tag} reported written")
    if not in_progress:
        dut._log.warning("the result had sent its last beat before the abandon")
    dut._log.info(f"abandoned tag {victim.tag}: {victim.bytes_written} of {victim.core_size()} "
                  f"bytes, ends {victim.ends}, outcomes {victim.dones}")
    bench.check_final([victim] + after)
    bench.check_counts("FLUSH_RESULT")
    bench.finish()


async def wait_in_packet(bench, tile, beats, limit=5000):
    """Waits until a result has sent a number of beats after its header and is still open."""
    port = tile.acc
    waited = 0
    while not (bench.packet_tile[port] is tile and bench.packet_beats[port] >= beats):
        waited += 1
        if waited > limit:
            raise CheckError(f"watchdog: tag {tile.tag} sent no {beats} beats in {limit} cycles")
        await bench.step()
    if not bench.in_packet[port]:
        raise CheckError(f"tag {tile.tag} ended before the test could act on it")


@cocotb.test()
async def test_late_abandon_new_packet(dut):
    """An abandon that names an earlier packet or generation leaves the port's current one alone."""
    bench = await make_bench(dut)
    bench.add_stream(3, 4, [Level(150, 12, 290, 30, 0x5_0000_0000 + 4096 - 12, 0x40000, 2048)])
    await bench.release_reset()
    port = 4
    level = bench.levels[(3, 0)]
    tiles = [bench.make_tile(3, 0, 0, x, y, acc=port)
             for y in range(level.tiles_y) for x in range(level.tiles_x)]
    tiles.sort(key=lambda tile: tile.row_beats * tile.height, reverse=True)
    earlier, current, cut, *rest = tiles
    await bench.send_grants()

    # Abandons of the earlier packet, just after the next header and during its rows
    await bench.send_result(earlier)
    await bench.send_result(current)
    await wait_in_packet(bench, current, 0)
    bench.abandon = 1 << port
    bench.abandon_tag_id = earlier.tag_id
    await wait_in_packet(bench, current, 2 * current.row_beats)
    bench.abandon = 1 << port
    await bench.run(3)

    # Same tag, another generation
    bench.abandon = 1 << port
    bench.abandon_tag_id = ((current.gen + 1) % 64) << 10 | current.tag
    await bench.run(3)
    if not bench.in_packet[port]:
        dut._log.warning(f"tag {current.tag} ended before the last stale abandon")

    # An abandon that names the packet in progress still cuts it
    while bench.in_packet[port] or not bench.sources[port].idle():
        await bench.step()
    cut.fault = "abandon"
    bench.expect_bytes(cut)
    await bench.sources[port].send(AxiStreamFrame(cut.packet(), tuser=0))
    await wait_in_packet(bench, cut, 2 * cut.row_beats)
    bench.abandon = 1 << port
    bench.abandon_tag_id = cut.tag_id
    await bench.run(2)

    await start_traffic(bench, rest)
    await bench.run_until_idle(100000)
    for tile in (earlier, current):
        if END_WRITTEN not in tile.ends or tile.bytes_written != tile.core_size():
            bench.error(f"tag {tile.tag}: cut by an abandon of another packet ({tile.ends}, "
                        f"{tile.bytes_written} of {tile.core_size()} bytes)")
    if END_WRITTEN in cut.ends or 1 in cut.dones:
        bench.error(f"tag {cut.tag}: abandoned while in progress but reported written")
    bench.check_final(tiles)
    bench.finish()


@cocotb.test()
async def test_flush_cut_late_abandon(dut):
    """A flush cuts the result in progress at its start, and the report that comes after the
    flush and after the next header leaves the next result alone."""
    bench = await make_bench(dut)
    bench.add_stream(3, 4, [Level(150, 12, 290, 30, 0x5_0000_0000 + 4096 - 12, 0x40000, 2048)])
    await bench.release_reset()
    port = 6
    level = bench.levels[(3, 0)]
    tiles = [bench.make_tile(3, 0, 0, x, y, acc=port)
             for y in range(level.tiles_y) for x in range(level.tiles_x)]
    tiles.sort(key=lambda tile: tile.row_beats * tile.height, reverse=True)
    victim, following, *rest = tiles
    await bench.send_grants()

    # Beats before the flush are written, the tail sent during the flush is discarded
    victim.fault = "abandon"
    bench.expect_bytes(victim)
    await bench.sources[port].send(AxiStreamFrame(victim.packet(), tuser=0))
    await wait_in_packet(bench, victim, 2 * victim.row_beats)
    bench.flushing |= 1 << port
    beats_before = bench.packet_beats[port]
    while not bench.sources[port].idle():
        await bench.step()
    await bench.run(4)
    if bench.in_packet[port]:
        raise CheckError(f"tag {victim.tag}: tail not taken during the flush")
    bench.flushing = 0
    await bench.run(2)

    # The tracker's report reaches the port after the next header
    await bench.send_result(following)
    await wait_in_packet(bench, following, 0)
    bench.abandon = 1 << port
    bench.abandon_tag_id = victim.tag_id
    await wait_in_packet(bench, following, victim.row_beats)
    bench.abandon = 1 << port
    await start_traffic(bench, rest)
    await bench.run_until_idle(100000)

    # The beat handshaked in the cycle that first shows the flush may still count
    last_row = (beats_before + 2) // victim.row_beats
    written_row = getattr(victim, "last_row", -1) + victim.halo_top
    dut._log.info(f"flushed tag {victim.tag}: {beats_before} beats before the flush, "
                  f"{victim.bytes_written} of {victim.core_size()} bytes, last packet row "
                  f"written {written_row}")
    if written_row > last_row:
        bench.error(f"tag {victim.tag}: packet row {written_row} written, sent after the flush "
                    f"started in row {beats_before // victim.row_beats}")
    if not victim.bytes_written:
        bench.error(f"tag {victim.tag}: no byte of the rows before the flush written")
    if END_WRITTEN in victim.ends or 1 in victim.dones:
        bench.error(f"tag {victim.tag}: flushed result reported written")
    if END_WRITTEN not in following.ends or following.bytes_written != following.core_size():
        bench.error(f"tag {following.tag}: cut by the report of the flushed result "
                    f"({following.ends}, {following.bytes_written} of {following.core_size()})")
    bench.check_final(tiles)
    bench.check_counts("FLUSH_RESULT")
    bench.finish()


@cocotb.test()
async def test_flush_of_stale_result(dut):
    """A stale result still in progress when its port's flush starts counts in STALE_RESULT alone."""
    bench = await make_bench(dut)
    bench.add_stream(3, 4, [Level(150, 12, 290, 30, 0x5_0000_0000 + 4096 - 12, 0x40000, 2048)])
    await bench.release_reset()
    port = 1
    bench.sources[port].set_pause_generator(held_pause(bench, port))
    level = bench.levels[(3, 0)]
    tiles = [bench.make_tile(3, 0, 0, x, y, acc=port)
             for y in range(level.tiles_y) for x in range(level.tiles_x)]
    tiles.sort(key=lambda tile: tile.row_beats * tile.height, reverse=True)
    victim = tiles[0]
    await bench.send_grants()

    # A copy of another generation is refused and discarded. Its beats stop after two rows,
    # once the refusal has been decided, and the flush starts while it is open.
    await bench.send_stale(victim, "generation")
    bench.model_counts["STALE_RESULT"] += 1
    waited = 0
    while not (bench.in_packet[port] and bench.packet_beats[port] >= 2 * victim.row_beats):
        waited += 1
        if waited > 5000:
            raise CheckError("watchdog: the stale result took no two rows in 5000 cycles")
        await bench.step()
    bench.hold[port] = True
    await bench.run(2)
    if bench.check_ok[port] is not False:
        raise CheckError(f"the stale result was answered {bench.check_ok[port]} by the tracker")
    bench.flushing |= 1 << port
    await bench.run(4)
    if not bench.in_packet[port]:
        raise CheckError("the stale result ended before the flush started")
    bench.hold[port] = False
    while not bench.sources[port].idle():
        await bench.step()
    await bench.run(20)
    bench.flushing = 0
    await bench.run(4)

    await start_traffic(bench, tiles)
    await bench.run_until_idle(100000)
    bench.check_final(tiles)
    bench.check_counts(*COUNTERS)
    bench.finish()


async def hold_result(bench, tile, cycles):
    """Sends a result and stops its beats for a number of cycles once two rows are in."""
    port = tile.acc
    await bench.send_result(tile)
    waited = 0
    while not (bench.packet_tile[port] is tile and bench.packet_beats[port] >= 2 * tile.row_beats):
        waited += 1
        if waited > 5000:
            raise CheckError(f"watchdog: tag {tile.tag} took no two rows in 5000 cycles")
        await bench.step()
    bench.hold[port] = True
    await bench.run(cycles)
    bench.hold[port] = False
    while bench.in_packet[port] or not bench.sources[port].idle():
        await bench.step()


@cocotb.test()
async def test_result_timeout(dut):
    """A result stalled for TIMEOUT ready cycles is abandoned, a shorter stall is not."""
    bench = await make_bench(dut)
    bench.add_stream(3, 4, [Level(150, 12, 290, 30, 0x5_0000_0000 + 4096 - 12, 0x40000, 2048)])
    await bench.release_reset()
    bench.timeout = 60
    port = 5
    bench.sources[port].set_pause_generator(held_pause(bench, port))
    level = bench.levels[(3, 0)]
    tiles = [bench.make_tile(3, 0, 0, x, y, acc=port)
             for y in range(level.tiles_y) for x in range(level.tiles_x)]
    short, victim, *rest = tiles
    await bench.send_grants()

    await hold_result(bench, short, bench.timeout - 20)
    victim.optional = True
    await hold_result(bench, victim, bench.timeout + 40)
    await start_traffic(bench, rest)
    await bench.run_until_idle(100000)

    if short.timed_out_cycle is not None or victim.timed_out_cycle is None:
        bench.error(f"stalls did not reach the model's timeouts (short {short.timed_out_cycle}, "
                    f"long {victim.timed_out_cycle})")
    dut._log.info(f"timed-out tag {victim.tag}: {victim.bytes_written} of {victim.core_size()} "
                  f"bytes, ends {victim.ends}, outcomes {victim.dones}")
    bench.check_final(tiles)
    bench.check_counts(*COUNTERS)
    bench.finish()


@cocotb.test()
async def test_timed_out_result_is_stale(dut):
    """The late result of a timed-out tile is refused as stale, and its tag serves again."""
    bench = await make_bench(dut)
    await random_streams(bench, 2)
    await bench.release_reset()
    bench.timeout = 50
    port = 3
    tiles = all_tiles(bench, 0, 0) + all_tiles(bench, 1, 0)
    for tile in tiles:
        tile.acc = port
    late, *others = tiles

    # The tracker timed the tile out before its header came, so it holds its tag
    del bench.dispatched[late.tag]
    bench.held[late.tag] = late
    await bench.send_grants()
    await bench.sources[port].send(AxiStreamFrame(late.packet(), tuser=0))
    bench.model_counts["STALE_RESULT"] += 1
    waited = 0
    while late.tag in bench.held:
        waited += 1
        if waited > 5000:
            raise CheckError(f"watchdog: held tag {late.tag} not checked in 5000 cycles")
        await bench.step()

    # The released tag comes back with the next generation
    again = bench.make_tile(late.stream, late.frame, late.level_index, late.tile_x, late.tile_y,
                            acc=port, tag=late.tag, gen=(late.gen + 1) % 64)
    await bench.send_grants()
    await start_traffic(bench, [again] + others)
    await bench.run_until_idle(100000)
    if late.bytes_written or late.ends or late.tracker_ok:
        bench.error(f"late result of tag {late.tag} was taken")
    if again.ends != [END_WRITTEN]:
        bench.error(f"tag {again.tag} again: ends {again.ends}, model written")
    bench.check_final([late, again] + others)
    bench.check_counts(*COUNTERS)
    bench.finish()


@cocotb.test()
async def test_short_rows_latency_bound(dut):
    """Rows of 128 bytes against 300 cycles of memory latency."""
    bench = await make_bench(dut)
    base = 0x2_0000_0000
    for stream in range(8):
        level = Level(32, 8, 32 * 4, 8 * 4, base + stream * 0x100000, 0x10000, 512)
        bench.add_stream(stream, 4, [level])
    await bench.release_reset()
    bench.b_latency = lambda: 300
    tiles = []
    for stream in range(8):
        tiles += [bench.make_tile(stream, 0, 0, x, y, halo=(0, 0, 0, 0), acc=stream)
                  for y in range(4) for x in range(4)]

    async def port_traffic(acc):
        for tile in tiles:
            if tile.acc == acc:
                await bench.send_result(tile)

    await bench.send_grants()
    for acc in range(NUM_ACCS):
        cocotb.start_soon(port_traffic(acc))
    await bench.run(1000)
    start_bytes, start_cycle = bench.bytes_total, bench.cycle
    await bench.run(2000)
    rate = (bench.bytes_total - start_bytes) / (bench.cycle - start_cycle)
    bound = OUTSTANDING_MAX * 128 / 300
    dut._log.info(f"short rows: {rate:.2f} bytes per cycle, latency bound {bound:.2f}, "
                  f"peak {bench.outstanding_peak} bursts outstanding")
    if rate < 0.8 * bound:
        bench.error(f"{rate:.2f} bytes per cycle, below 80% of the {bound:.2f} latency bound")
    await bench.run_until_idle(100000)
    bench.check_final(tiles)
    bench.finish()


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset with bursts in flight, then a grant and a result in the first cycles after it."""
    bench = await make_bench(dut)
    await random_streams(bench, 4)
    await bench.release_reset()
    tiles = []
    for stream in range(4):
        tiles += all_tiles(bench, stream, 0)
    await bench.send_grants()
    traffic = cocotb.start_soon(start_traffic(bench, tiles))
    while bench.outstanding < 8:
        if bench.cycle > 5000:
            raise CheckError("watchdog: no burst outstanding before the reset")
        await bench.step()
    dut._log.info(f"reset with {bench.outstanding} bursts outstanding, "
                  f"{sum(bool(t.ends) for t in tiles)} of {len(tiles)} tiles ended")

    # Outputs quiet while the reset is held, stream inputs left running
    traffic.cancel()
    for source in bench.sources:
        source.clear()
    bench.drive("rst_n", 0)
    await bench.step()
    bench.in_reset = True
    await bench.run(6)

    # Fresh model, surfaces redrawn, a grant in the first cycle out of reset
    bench.clear_tracking()
    for stream in range(4):
        levels = [bench.levels[(stream, index)] for index in range(NUM_LEVELS)
                  if (stream, index) in bench.levels]
        bench.add_stream(stream, bench.stream_cfg[stream]["bytes_per_pixel"], levels)
    after = []
    for stream in range(4):
        after += all_tiles(bench, stream, 1)
    bench.in_reset = False
    bench.drive("rst_n", 1)
    await bench.send_grants()
    await start_traffic(bench, after)
    await bench.run_until_idle(100000)
    bench.check_final(after)
    bench.finish()


@cocotb.test()
async def test_flush_at_header_pick(dut):
    """A flush that starts in the cycle after a header is first presented, in which the
    admission's registered pick takes it, discards the result whole and the port recovers."""
    bench = await make_bench(dut)
    bench.add_stream(3, 4, [Level(150, 12, 290, 30, 0x5_0000_0000 + 4096 - 12, 0x40000, 2048)])
    await bench.release_reset()
    port = 5
    level = bench.levels[(3, 0)]
    tiles = [bench.make_tile(3, 0, 0, x, y, acc=port)
             for y in range(level.tiles_y) for x in range(level.tiles_x)]
    victims = tiles[:2]
    rest = tiles[2:]
    await bench.send_grants()

    # The header is seen at the rising edge that ends its first cycle, and the flush is driven
    # from the falling edge of the next cycle on
    for victim in victims:
        victim.fault = "flushed"
        flushed_before = bench.model_counts["FLUSH_RESULT"]
        await bench.sources[port].send(AxiStreamFrame(victim.packet(), tuser=0))
        waited = 0
        await bench.step()
        while not bench.read(f"res{port}_tvalid"):
            waited += 1
            if waited > 1000:
                raise CheckError("watchdog: the header was not presented in 1000 cycles")
            await bench.step()
        bench.flushing |= 1 << port
        presented = bench.cycle
        while not bench.sources[port].idle():
            await bench.step()
        await bench.run(20)
        bench.flushing = 0
        await bench.run(4)
        if bench.model_counts["FLUSH_RESULT"] != flushed_before + 1:
            bench.error(f"tag {victim.tag}: the header presented before cycle {presented} was "
                        f"not discarded by the flush")
        dut._log.info(f"tag {victim.tag}: flush from the cycle after its header, {presented}")

    await start_traffic(bench, rest)
    await bench.run_until_idle(100000)
    for victim in victims:
        if victim.bytes_written or victim.ends or victim.tracker_ok:
            bench.error(f"tag {victim.tag}: result flushed at its header was not discarded")
    bench.check_final(rest)
    bench.check_counts(*COUNTERS)
    bench.finish()


def aw_held_while(flag):
    """Pause generator for AW that follows a flag the test sets."""
    while True:
        yield flag["hold"]


@cocotb.test()
async def test_flush_sweep_queued_bursts(dut):
    """A flush and abandon swept over the first cycles of a result, whose bursts wait in the port
    queue behind a held AW, so that the kill meets a push into the empty queue, a pop and a push
    in one cycle, and the end token of the packet before it."""
    bench = await make_bench(dut)
    bench.add_stream(3, 4, [Level(150, 12, 290, 30, 0x5_0000_0000 + 4096 - 12, 0x40000, 2048)])
    await bench.release_reset()
    port = 3
    level = bench.levels[(3, 0)]
    tiles = [bench.make_tile(3, frame, 0, x, y, acc=port) for frame in range(3)
             for y in range(level.tiles_y) for x in range(level.tiles_x)]
    offsets = [4 + 6 * index for index in range(len(tiles) // 2)]
    pairs = [(tiles[2 * index], tiles[2 * index + 1]) for index in range(len(offsets))]
    await bench.send_grants()
    aw = {"hold": False}
    bench.ram.aw_channel.set_pause_generator(aw_held_while(aw))

    # Each round sends a whole result and then the victim behind it, holds AW from the victim's
    # header on so that bursts queue, and starts the flush a swept number of cycles after it
    for offset, (before, victim) in zip(offsets, pairs):
        await bench.send_result(before)
        victim.fault = "abandon"
        bench.expect_bytes(victim)
        await bench.sources[port].send(AxiStreamFrame(victim.packet(), tuser=0))
        waited = 0
        while not (bench.packet_tile[port] is victim and bench.in_packet[port]):
            waited += 1
            if waited > 5000:
                raise CheckError(f"watchdog: tag {victim.tag} was not taken in 5000 cycles")
            await bench.step()
        aw["hold"] = True
        await bench.run(offset)
        bench.flushing |= 1 << port
        bench.abandon = 1 << port
        bench.abandon_tag_id = victim.tag_id
        await bench.run(offset % 3)
        aw["hold"] = False
        while not bench.sources[port].idle():
            await bench.step()
        await bench.run(20)
        bench.flushing = 0
        await bench.run(4)
        dut._log.info(f"tag {victim.tag}: flush {offset} cycles after its header, "
                      f"{victim.bytes_written} of {victim.core_size()} bytes written")

    await bench.run_until_idle(100000)
    for _, victim in pairs:
        if 1 in victim.dones or END_WRITTEN in victim.ends:
            bench.error(f"abandoned tag {victim.tag} reported written")
    bench.check_final([tile for pair in pairs for tile in pair])
    bench.check_counts("FLUSH_RESULT")
    bench.finish()


async def reset_port_source(bench, port):
    """The accelerator's reset drops the packet on its port and every queued one."""
    source = bench.sources[port]
    source.clear()
    source._handle_reset(True)
    source._handle_reset(False)


async def wait_for(bench, condition, text, limit=5000):
    waited = 0
    while not condition():
        waited += 1
        if waited > limit:
            raise CheckError(f"watchdog: {text} not seen in {limit} cycles")
        await bench.step()


@cocotb.test()
async def test_reset_cut_then_header(dut):
    """A packet cut by acc_reset takes no further beat, and the next packet's header is taken as a
    header: a stale packet waiting for its decision, with its frame open and closed, a stale
    packet being discarded, and a packet discarded during a flush."""
    bench = await make_bench(dut)
    bench.add_stream(3, 4, [Level(150, 12, 290, 30, 0x5_0000_0000 + 4096 - 12, 0x40000, 2048)])
    await bench.release_reset()
    port = 1
    bench.sources[port].set_pause_generator(held_pause(bench, port))
    level = bench.levels[(3, 0)]
    tiles = [bench.make_tile(3, frame, 0, x, y, acc=port) for frame in (0, 2)
             for y in range(level.tiles_y) for x in range(level.tiles_x)]
    closed = bench.make_tile(3, 1, 0, 0, 0, acc=port)
    bench.closed_frames.add((3, 1))
    variants = ["token", "check", "discard", "flush"]
    cut = {"token": tiles[0], "check": closed, "discard": tiles[1], "flush": tiles[2]}
    following = tiles[3:3 + len(variants)]
    rest = tiles[3 + len(variants):]
    await bench.send_grants()

    for variant, after in zip(variants, following):
        victim = cut[variant]
        if variant == "flush":
            # Discarded whole as a header taken during the flush
            victim.fault = "flushed"
            bench.flushing |= 1 << port
            await bench.run(4)
            await bench.sources[port].send(AxiStreamFrame(victim.packet(), tuser=0))
            await wait_for(bench, lambda: bench.in_packet[port], "the flushed header")
            await bench.run(2)
            bench.hold[port] = True
        else:
            # The tracker refuses the packet. While the decision is owed the port waits in its
            # check, otherwise it discards the rows.
            owed = variant in ("token", "check")
            bench.answer_delay = (150, 150) if owed else (1, 3)
            bench.hold[port] = False
            await bench.send_stale(victim, "generation")
            bench.model_counts["STALE_RESULT"] += 1
            await wait_for(bench, lambda: bench.check_ok[port] is False, "the stale check")
            bench.answer_delay = (1, 3)
            if owed:
                bench.flushing |= 1 << port
                await bench.run(3)
            else:
                await wait_for(bench, lambda: bench.packet_beats[port] >= 2 * victim.row_beats,
                               "two discarded rows")
                bench.hold[port] = True
                await bench.run(2)
                bench.flushing |= 1 << port
                await bench.run(3)
        if not bench.in_packet[port]:
            raise CheckError(f"{variant}: the packet ended before the reset")

        # One cycle of acc_reset, which drops the rest of the packet, then the flush ends
        bench.acc_reset = 1 << port
        await bench.step()
        await reset_port_source(bench, port)
        bench.hold[port] = False
        await bench.run(2)
        bench.acc_reset = 0
        await bench.run(3)
        bench.flushing = 0
        await bench.run(4)

        # The next result's header comes while a refused decision may still be owed
        owed_now = bool(bench.tracker_checks)
        await bench.send_result(after)
        await wait_for(bench, lambda: bench.packet_tile[port] is after, f"tag {after.tag}'s header")
        await wait_for(bench, lambda: not bench.in_packet[port] and bench.sources[port].idle(),
                       f"tag {after.tag}'s tlast", limit=20000)
        dut._log.info(f"{variant}: tag {victim.tag} cut by acc_reset, next header tag {after.tag}, "
                      f"decision owed at that header {owed_now}")
        if variant in ("token", "check") and not owed_now:
            raise CheckError(f"{variant}: the stale decision came before the next header")

    await start_traffic(bench, rest)
    await bench.run_until_idle(100000)
    for after in following:
        if after.ends != [END_WRITTEN] or after.bytes_written != after.core_size():
            bench.error(f"tag {after.tag} after the reset: ends {after.ends}, "
                        f"{after.bytes_written} of {after.core_size()} bytes")
    bench.check_final(following + rest)
    bench.check_counts(*COUNTERS)
    bench.finish()
