import random
from collections import Counter, deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ReadOnly, RisingEdge

from cbqm_model import ClassAccounts, ReadyLists, Tile
from ytd_fields import (
    ADMIT_OK,
    CLASS_CFG,
    HEAD,
    NUM_ACCS,
    NUM_CELLS,
    NUM_CLASSES,
    NUM_PORTS,
    NUM_STREAMS,
    NUM_TAGS,
    TILE_CELLS_MAX,
    DESC,
    field,
    pack,
    pack_array,
    unpack_array,
)

TAG_W = (NUM_TAGS - 1).bit_length()
TAG_COUNT_W = NUM_TAGS.bit_length()
STATUS_NAMES = {0: "ok", 1: "class limit", 2: "no room"}
HEAD_WAIT_LIMIT = 16
# A dequeue this many cycles after the previous one of its stream, and after the entry behind the
# head was enqueued, finds that entry prefetched, so the head is valid again in the next cycle.
PREFETCH_SETTLE = 6
QUEUED_LAG_LIMIT = 4


UNKNOWN_AS_ZERO = str.maketrans("XZUWLH-xzuwlh", "0000010000010")


class CheckError(AssertionError):
    pass


# PORT AGENT
class Port:
    def __init__(self, index):
        self.index = index
        self.tiles = deque()
        self.current = None
        self.cell_index = 0
        self.enq = deque()
        self.aborts = deque()
        self.takes = 0
        self.stall = 0.0
        self.offered = False

    def busy(self):
        return self.current or self.tiles or self.enq or self.aborts


# READER AGENT
class Reader:
    def __init__(self, index, capacity):
        self.index = index
        self.capacity = capacity
        self.tile = None
        self.started = False
        self.issued = 0
        self.words = 0
        self.fifo = 0
        self.room = 0
        self.expected = []
        self.drain_stall = 0.0
        self.start_driven = False
        self.first_word_cycle = None
        self.word_cycles = []

    def idle(self):
        return self.tile is None


class Bench:
    def __init__(self, dut, reserve, limit, seed=1):
        self.dut = dut
        self.rng = random.Random(seed)
        # The high frame bits and the frame sequence numbers come from a generator of their own, so
        # that the main draws, on which some tests' schedules depend, stay as they were
        self.frame_rng = random.Random(seed + 1)
        self.accounts = ClassAccounts(reserve, limit)
        self.recent_releases = deque(maxlen=256)
        self.accounts.on_give_back = (
            lambda tile_class, cells: self.recent_releases.append((self.cycle, tile_class, cells)))
        self.ready = ReadyLists()
        self.ports = [Port(index) for index in range(NUM_PORTS)]
        self.readers = [Reader(index, 12) for index in range(NUM_ACCS)]
        self.cycle = 0
        self.errors = []
        self.live_cells = {}
        self.free_tags = deque(range(NUM_TAGS))
        self.written = {}
        self.strict = False
        self.check_answers = True

        # Admission and release requests
        self.admit_queue = deque()
        self.release_queue = deque()
        self.request = None
        self.response_due = None
        self.responses = []
        self.grant = None

        # Scheduler
        self.schedule = True
        self.drop_rate = 0.0
        self.commit = None
        self.committed_last = None
        self.head_wait = [0] * NUM_STREAMS
        self.queued_lag = [0] * NUM_STREAMS
        self.queued_lag_max = 0
        self.immediate_reloads = 0
        self.committed_tag = None
        self.one_entry_offsets = Counter()
        self.enq_meets = [None] * NUM_STREAMS
        self.last_commit_cycle = [None] * NUM_STREAMS
        self.last_enqueue = [None] * NUM_STREAMS
        self.last_commit_entries = [0] * NUM_STREAMS
        self.meet_offsets = Counter()  # (entries at the dequeue, dequeue minus enqueue cycle)
        self.prefetch_due = [None] * NUM_STREAMS
        self.prefetched_dequeues = 0
        self.promoted_drops = Counter()  # cycles since the stream's previous dequeue
        self.drop_room_misses = 0
        self.done_tiles = []
        self.reclaimed = []

    # DRIVING
    def drive(self, name, value):
        if self.written.get(name) != value:
            getattr(self.dut, name).value = value
            self.written[name] = value

    def error(self, text):
        message = f"cycle {self.cycle}: {text}"
        self.dut._log.error(message)
        self.errors.append(message)
        if len(self.errors) > 20:
            raise CheckError("too many errors, first: " + self.errors[0])

    def read(self, name):
        value = getattr(self.dut, name).value
        if value.is_resolvable:
            return int(value)
        # Unknown bits read as zero on a four-state simulator
        return int(str(value).translate(UNKNOWN_AS_ZERO), 2)

    async def start(self, class_cfg, clock=True):
        if clock:
            Clock(self.dut.clk, 2, unit="ns").start()
        self.drive("rst_n", 0)
        self.drive("class_cfg", pack_array(CLASS_CFG, class_cfg))
        for name in ("global_cfg", "acc_cfg", "stream_cfg", "level_cfg", "min_estimate"):
            self.drive(name, 0)
        self.clear_inputs()
        for _ in range(8):
            await RisingEdge(self.dut.clk)
        self.drive("rst_n", 1)
        await RisingEdge(self.dut.clk)

    def clear_inputs(self):
        for name in ("wr_cell_valid", "wr_cell_first", "wr_cell_class", "wr_cell_data",
                     "enq_valid", "enq_tag", "enq_head_cell", "abort_valid", "abort_class",
                     "abort_head_cell", "abort_written", "abort_unwritten",
                     "reserve_req_valid", "reserve_req_class", "reserve_req_cells",
                     "reserve_release_valid", "reserve_release_class", "reserve_release_cells",
                     "grant_valid", "grant_tag_id", "grant_desc", "grant_frame_seq",
                     "grant_deadline", "grant_late_time", "grant_admit_time",
                     "commit_valid", "commit_drop", "commit_late", "commit_acc", "commit_stream",
                     "commit_tag", "commit_head_cell", "commit_cells", "commit_class",
                     "rd_start_valid", "rd_start_head_cell", "rd_start_cells", "rd_start_class",
                     "rd_room"):
            self.drive(name, 0)

    # TRAFFIC
    def new_tile(self, stream, tile_class, cells, written=None, port=None):
        data = [self.rng.getrandbits(512) for _ in range(cells)]
        model = self.rng.randrange(16)
        frame = self.frame_rng.getrandbits(9) << 7 | self.rng.randrange(128)
        tile = Tile(None, stream, tile_class, data, model=model, frame=frame,
                    frame_seq=self.frame_rng.getrandbits(30) << 2 | frame & 3,
                    deadline=self.rng.getrandbits(32), late_time=self.rng.getrandbits(32),
                    admit_time=self.rng.getrandbits(32), written=written)
        tile.port = self.rng.randrange(NUM_PORTS) if port is None else port
        tile.payload_len = min(65535, 64 * (cells - 1) + self.rng.randint(1, 64))
        self.admit_queue.append(tile)
        return tile

    def reserve(self, tile_class, cells):
        probe = Tile(None, 0, tile_class, [0] * cells)
        probe.port = None
        self.admit_queue.append(probe)
        return probe

    def release(self, tile_class, cells):
        while cells > 0:
            chunk = min(cells, TILE_CELLS_MAX)
            self.release_queue.append((tile_class, chunk))
            cells -= chunk

    def busy(self):
        return (self.admit_queue or self.request or self.response_due or self.grant
                or self.release_queue or any(port.busy() for port in self.ports)
                or self.ready.total() or self.commit
                or not all(reader.idle() for reader in self.readers))

    async def run(self, cycles):
        for _ in range(cycles):
            await self.step()

    async def run_until_idle(self, limit):
        start = self.cycle
        while self.busy():
            if self.cycle - start > limit:
                raise CheckError(f"watchdog: still busy after {limit} cycles, "
                                 f"{self.ready.total()} queued, "
                                 f"{sum(len(p.tiles) + bool(p.current) for p in self.ports)} "
                                 f"tiles unwritten, readers (started, issued, words of cells) "
                                 f"{[(r.started, r.issued, r.words, r.tile.cells) for r in self.readers if r.tile]}, "
                                 f"first error: {self.errors[:1]}")
            await self.step()

    # Inputs change just after the rising edge, as the registered outputs of a port would
    async def step(self):
        await RisingEdge(self.dut.clk)
        self.cycle += 1
        self.apply()
        await ReadOnly()
        self.observe()

    # PER-CYCLE DRIVE
    def apply(self):
        self.apply_admission()
        self.apply_ports()
        self.apply_commit()
        self.apply_readers()

    def apply_admission(self):
        self.request = None
        if self.response_due is None and self.admit_queue:
            self.request = self.admit_queue.popleft()
        # Back-to-back requests: a new one may go out while the previous answer is due
        elif self.response_due is not None and self.admit_queue and self.rng.random() < 0.5:
            self.request = self.admit_queue.popleft()
        if self.request is not None and self.request.tag is None and self.request.port is not None:
            if not self.free_tags:
                self.admit_queue.appendleft(self.request)
                self.request = None
            else:
                self.request.tag = self.free_tags.popleft()
        if self.request is not None:
            self.drive("reserve_req_valid", 1)
            self.drive("reserve_req_class", self.request.tile_class)
            self.drive("reserve_req_cells", self.request.cells)
        else:
            self.drive("reserve_req_valid", 0)

        release = self.release_queue.popleft() if self.release_queue else None
        self.drive("reserve_release_valid", int(release is not None))
        if release is not None:
            self.drive("reserve_release_class", release[0])
            self.drive("reserve_release_cells", release[1])
            self.accounts.give_back(*release)
            self.dut._log.debug(f"cycle {self.cycle}: release class {release[0]} {release[1]} cells")

        tile = self.grant
        self.drive("grant_valid", int(tile is not None))
        if tile is not None:
            self.drive("grant_tag_id", tile.tag)
            self.drive("grant_desc", pack(DESC, stream=tile.stream, frame=tile.frame, model=tile.model,
                                          tile_class=tile.tile_class,
                                          payload_len=tile.payload_len, cells=tile.cells))
            self.drive("grant_frame_seq", tile.frame_seq)
            self.drive("grant_deadline", tile.deadline)
            self.drive("grant_late_time", tile.late_time)
            self.drive("grant_admit_time", tile.admit_time)
            self.ports[tile.port].tiles.append(tile)
            self.grant = None

    def apply_ports(self):
        valid = first = tile_class = data = 0
        enq_valid = enq_tag = enq_head = 0
        abort_valid = abort_class = abort_head = abort_written = abort_unwritten = 0
        for port in self.ports:
            shift = port.index
            while port.current is None and port.tiles:
                tile = port.tiles.popleft()
                if tile.written == 0:
                    port.aborts.append(tile)
                else:
                    port.current = tile
                    port.cell_index = 0
            tile = port.current
            # A cell once offered stays offered until it is taken
            if tile is not None and (port.offered or self.rng.random() >= port.stall):
                port.offered = True
                valid |= 1 << shift
                first |= int(port.cell_index == 0) << shift
                tile_class |= tile.tile_class << (2 * shift)
                data |= tile.data[port.cell_index] << (512 * shift)
            if port.enq:
                tile = port.enq[0]
                enq_valid |= 1 << shift
                enq_tag |= tile.tag << (10 * shift)
                enq_head |= tile.head_cell << (14 * shift)
            if port.aborts:
                tile = port.aborts[0]
                abort_valid |= 1 << shift
                abort_class |= tile.tile_class << (2 * shift)
                abort_head |= tile.head_cell << (14 * shift)
                abort_written |= tile.written << (11 * shift)
                abort_unwritten |= (tile.cells - tile.written) << (11 * shift)
        self.port_valid = valid
        self.drive("wr_cell_valid", valid)
        self.drive("wr_cell_first", first)
        self.drive("wr_cell_class", tile_class)
        if valid:
            self.drive("wr_cell_data", data)
        self.drive("enq_valid", enq_valid)
        self.drive("enq_tag", enq_tag)
        self.drive("enq_head_cell", enq_head)
        self.drive("abort_valid", abort_valid)
        self.drive("abort_class", abort_class)
        self.drive("abort_head_cell", abort_head)
        self.drive("abort_written", abort_written)
        self.drive("abort_unwritten", abort_unwritten)

    def apply_commit(self):
        commit = self.commit
        self.drive("commit_valid", int(commit is not None))
        if commit is None:
            return
        tile, acc, drop = commit
        self.drive("commit_drop", int(drop))
        self.drive("commit_late", int(drop))
        self.drive("commit_acc", acc)
        self.drive("commit_stream", tile.stream)
        self.drive("commit_tag", tile.tag)
        self.drive("commit_head_cell", tile.head_cell)
        self.drive("commit_cells", tile.cells)
        self.drive("commit_class", tile.tile_class)

    def apply_readers(self):
        start_valid = head = cells = tile_class = room = 0
        for reader in self.readers:
            shift = reader.index
            reader.start_driven = reader.tile is not None and not reader.started
            if reader.start_driven:
                start_valid |= 1 << shift
                head |= reader.tile.head_cell << (14 * shift)
                cells |= reader.tile.cells << (11 * shift)
                tile_class |= reader.tile.tile_class << (2 * shift)
            if reader.fifo and self.rng.random() >= reader.drain_stall:
                reader.fifo -= 1
            outstanding = 4 * reader.issued - reader.words
            reader.room = int(reader.capacity - reader.fifo - outstanding >= 4)
            room |= reader.room << shift
        self.drive("rd_start_valid", start_valid)
        self.drive("rd_start_head_cell", head)
        self.drive("rd_start_cells", cells)
        self.drive("rd_start_class", tile_class)
        self.drive("rd_room", room)

    # PER-CYCLE OBSERVE
    def observe(self):
        self.observe_admission()
        self.observe_ports()
        self.observe_heads()
        self.observe_readers()

    def observe_admission(self):
        valid = self.read("reserve_resp_valid")
        due = self.response_due
        if due is not None:
            if not valid:
                self.error("reservation answer missing the cycle after the request")
            else:
                status = self.read("reserve_resp_status")
                self.responses.append((due, status))
                self.dut._log.debug(f"cycle {self.cycle}: class {due.tile_class} {due.cells} cells "
                                    f"answered {STATUS_NAMES.get(status, status)}")
                # Under traffic the model frees read cells later than the buffer does, so only
                # a refusal that the model would admit is an error there
                if (status != due.expected and self.check_answers
                        and (self.strict or status != ADMIT_OK)
                        and not self.refusal_in_margin(due, status)):
                    self.error(f"reservation of {due.cells} cells in class {due.tile_class}: "
                               f"got {STATUS_NAMES.get(status, status)}, model "
                               f"{STATUS_NAMES[due.expected]} (used {self.accounts.used}, "
                               f"reserve {self.accounts.reserve}, limit {self.accounts.limit})")
                if status == ADMIT_OK and due.expected != ADMIT_OK:
                    self.accounts.used[due.tile_class] += due.cells
                if status != ADMIT_OK and due.expected == ADMIT_OK:
                    # The model's own admission taken back: no cells left the buffer
                    self.accounts.used[due.tile_class] -= due.cells
                due.status = status
                if status == ADMIT_OK and due.port is not None:
                    self.grant = due
                elif due.port is not None:
                    self.free_tags.append(due.tag)
        elif valid:
            self.error("reservation answer with no request")
        self.response_due = None
        if self.request is not None:
            self.request.expected = self.accounts.admit(self.request.tile_class,
                                                        self.request.cells)
            self.response_due = self.request

    def observe_ports(self):
        take = self.read("wr_cell_take")
        ids = self.read("wr_cell_id") if take else 0
        enq_ready = self.read("enq_ready")
        abort_ready = self.read("abort_ready")
        for port in self.ports:
            shift = port.index
            if take >> shift & 1:
                tile = port.current
                if tile is None or not self.port_valid >> shift & 1:
                    self.error(f"port {shift}: cell taken with no cell offered")
                    continue
                cell = field(ids, shift, 14)
                if cell in self.live_cells:
                    other = self.live_cells[cell]
                    self.error(f"port {shift}: cell {cell} handed out while it holds "
                               f"tag {other.tag} cell {other.cell_ids.index(cell)}")
                self.live_cells[cell] = tile
                tile.cell_ids.append(cell)
                port.cell_index += 1
                port.takes += 1
                port.offered = False
                if port.cell_index == tile.written:
                    if tile.aborted:
                        port.aborts.append(tile)
                    else:
                        port.enq.append(tile)
                    port.current = None
            if port.enq and enq_ready >> shift & 1:
                tile = port.enq.popleft()
                count = self.ready.count(tile.stream)
                last_commit = self.last_commit_cycle[tile.stream]
                if count == 1:
                    self.enq_meets[tile.stream] = self.cycle
                elif count == 0 and last_commit is not None and self.cycle - last_commit <= 4:
                    self.one_entry_offsets[last_commit - self.cycle] += 1
                if last_commit is not None and 0 < self.cycle - last_commit <= 4:
                    self.meet_offsets[(self.last_commit_entries[tile.stream], last_commit - self.cycle)] += 1
                tile.enqueue_cycle = self.cycle
                self.last_enqueue[tile.stream] = self.cycle
                self.ready.push(tile)
            if port.aborts and abort_ready >> shift & 1:
                tile = port.aborts.popleft()
                self.accounts.give_back(tile.tile_class, tile.cells - tile.written)
                self.reclaim(tile)

    def refusal_in_margin(self, due, status):
        # The specification (Concurrent requests) lets an admission see a class's count before
        # or after a release, within the cells of tiles being read out and the cells given back
        # in the last 16 cycles. A refusal is accepted when those cells, counted as still held,
        # would make the model refuse too.
        if self.strict or status == ADMIT_OK:
            return False
        held = list(self.accounts.used)
        held[due.tile_class] -= due.cells
        for reader in self.readers:
            if reader.tile is not None:
                held[reader.tile.tile_class] += reader.tile.cells
        for cycle, tile_class, cells in self.recent_releases:
            if self.cycle - cycle <= 16:
                held[tile_class] += cells
        trial = ClassAccounts(self.accounts.reserve, self.accounts.limit)
        trial.used = held
        return trial.decide(due.tile_class, due.cells) != ADMIT_OK

    def reclaim(self, tile):
        for cell in tile.cell_ids:
            self.live_cells.pop(cell, None)
        self.reclaimed.append(tile)
        self.accounts.give_back(tile.tile_class, tile.written)
        self.free_tags.append(tile.tag)

    def observe_heads(self):
        heads = unpack_array(HEAD, self.read("head"), NUM_STREAMS)
        queued = self.read("head_queued")
        drop_room = self.read("head_drop_room")

        candidates = []
        for stream in range(NUM_STREAMS):
            head = heads[stream]
            front = self.ready.front(stream)
            count = self.ready.count(stream)
            if self.prefetch_due[stream] == self.cycle:
                self.prefetch_due[stream] = None
                self.prefetched_dequeues += 1
                if not head["valid"]:
                    self.error(f"stream {stream}: head not valid the cycle after a dequeue, "
                               f"though the entry behind it was prefetched")
            if stream == self.committed_last and head["valid"]:
                if self.committed_tag == head["tag"]:
                    self.error(f"stream {stream}: committed tag {head['tag']} still at the head "
                               f"the cycle after its commit")
                self.immediate_reloads += 1
            if head["valid"]:
                if front is None:
                    self.error(f"stream {stream}: head valid on an empty list (tag {head['tag']})")
                else:
                    expected = front.expected_head()
                    wrong = {name: (head[name], value) for name, value in expected.items()
                             if head[name] != value}
                    if wrong:
                        self.error(f"stream {stream}: head differs from tag {front.tag}: "
                                   f"{wrong} (got, model)")
                    else:
                        candidates.append(front)
            if count and not head["valid"]:
                self.head_wait[stream] += 1
                if self.head_wait[stream] == HEAD_WAIT_LIMIT:
                    self.error(f"stream {stream}: {count} entries but no valid head "
                               f"for {HEAD_WAIT_LIMIT} cycles")
            else:
                self.head_wait[stream] = 0
            if (queued >> stream & 1) != int(count > 0):
                self.queued_lag[stream] += 1
                self.queued_lag_max = max(self.queued_lag_max, self.queued_lag[stream])
                if self.queued_lag[stream] == QUEUED_LAG_LIMIT:
                    self.error(f"stream {stream}: queued {queued >> stream & 1} "
                               f"with {count} entries")
            else:
                self.queued_lag[stream] = 0
        # Dequeue at the next edge by the commit driven in this cycle
        committed = None
        if self.commit is not None:
            tile, acc, drop = self.commit
            if drop and not drop_room:
                self.drop_room_misses += 1
            entries = self.ready.count(tile.stream)
            behind = self.ready.lists[tile.stream][1] if entries >= 2 else None
            previous = self.last_commit_cycle[tile.stream]
            enqueued = self.last_enqueue[tile.stream]
            if enqueued is not None and 0 <= self.cycle - enqueued <= 4:
                self.meet_offsets[(entries - 1, self.cycle - enqueued)] += 1
            if (behind is not None and self.cycle - behind.enqueue_cycle >= PREFETCH_SETTLE
                    and (previous is None or self.cycle - previous >= PREFETCH_SETTLE)):
                self.prefetch_due[tile.stream] = self.cycle + 1
            if drop and previous is not None:
                self.promoted_drops[min(self.cycle - previous, 8)] += 1
            self.last_commit_entries[tile.stream] = entries
            front = self.ready.pop(tile.stream)
            if front is not tile:
                self.error("testbench committed a tile that is not the head")
            meet = self.enq_meets[tile.stream]
            if meet is not None and self.cycle - meet <= 4:
                self.one_entry_offsets[self.cycle - meet] += 1
            self.enq_meets[tile.stream] = None
            self.last_commit_cycle[tile.stream] = self.cycle
            if drop:
                self.reclaim(tile)
            else:
                self.readers[acc].tile = tile
                self.readers[acc].started = False
                self.readers[acc].issued = 0
                self.readers[acc].words = 0
                self.readers[acc].expected = list(tile.words())
            committed = tile.stream
            self.committed_tag = tile.tag
            self.commit = None

        self.committed_last = committed
        if committed is not None:
            candidates = [tile for tile in candidates if tile.stream != committed]

        # Next commit
        if not self.schedule or not candidates:
            return
        tile = self.rng.choice(candidates)
        if self.drop_rate and drop_room and self.rng.random() < self.drop_rate:
            self.commit = (tile, self.rng.randrange(NUM_ACCS), True)
            return
        idle = [reader.index for reader in self.readers if reader.idle()]
        if idle:
            self.commit = (tile, self.rng.choice(idle), False)

    def observe_readers(self):
        start_ready = self.read("rd_start_ready")
        issue = self.read("rd_cell_issue")
        word_valid = self.read("rd_word_valid")
        word_last = self.read("rd_word_last")
        words = self.read("rd_word_data") if word_valid else 0
        for reader in self.readers:
            shift = reader.index
            tile = reader.tile
            if reader.start_driven and start_ready >> shift & 1:
                reader.started = True
            if issue >> shift & 1:
                if tile is None or reader.issued >= tile.cells:
                    self.error(f"reader {shift}: cell issued with no cell left to read")
                elif not reader.room:
                    self.error(f"reader {shift}: cell issued while room was low")
                else:
                    self.live_cells.pop(tile.cell_ids[reader.issued], None)
                    reader.issued += 1
            if word_valid >> shift & 1:
                if tile is None or reader.words >= 4 * reader.issued:
                    self.error(f"reader {shift}: word with no cell issued")
                    continue
                if reader.first_word_cycle is None:
                    reader.first_word_cycle = self.cycle
                reader.fifo += 1
                if reader.fifo > reader.capacity:
                    self.error(f"reader {shift}: words overflow the {reader.capacity}-word FIFO")
                data = field(words, shift, 128)
                index = reader.words
                if data != reader.expected[index]:
                    self.error(f"reader {shift}: tag {tile.tag} word {index} "
                               f"(cell {tile.cell_ids[index // 4]}) is {data:032x}, "
                               f"written {reader.expected[index]:032x}")
                last = int(index == 4 * tile.cells - 1)
                if (word_last >> shift & 1) != last:
                    self.error(f"reader {shift}: word_last {word_last >> shift & 1} "
                               f"on word {index} of {4 * tile.cells}")
                reader.words += 1
                if last:
                    reader.word_cycles.append((tile.cells, self.cycle - reader.first_word_cycle + 1))
                    reader.first_word_cycle = None
                    self.accounts.give_back(tile.tile_class, tile.cells)
                    self.free_tags.append(tile.tag)
                    self.done_tiles.append(tile)
                    reader.tile = None

    # CHECKS SHARED BY TESTS
    def finish(self):
        if self.errors:
            raise CheckError(f"{len(self.errors)} errors, first: {self.errors[0]}")

    async def quiesce(self, limit=60000, settle=400):
        await self.run_until_idle(limit)
        await self.run(settle)
        self.dut._log.info(f"longest lag of queued behind the list {self.queued_lag_max} cycles, "
                           f"{self.immediate_reloads} heads valid again the cycle after a commit")

    async def probe_accounts(self, classes=range(NUM_CLASSES)):
        """Fill each class to the model's edge, check both answers there, then give it back."""
        strict, self.strict = self.strict, True
        for tile_class in classes:
            taken = []
            room = self.accounts.largest_admitted(tile_class)
            while room > 0:
                chunk = min(room, TILE_CELLS_MAX)
                taken.append(chunk)
                self.reserve(tile_class, chunk)
                room -= chunk
            edge = self.reserve(tile_class, 1)
            await self.run_until_idle(4 * len(taken) + 20)
            if edge.status == ADMIT_OK:
                self.error(f"class {tile_class}: one cell past the edge admitted "
                           f"({sum(taken)} cells taken)")
            self.dut._log.info(f"class {tile_class}: {sum(taken)} cells admitted up to the edge, "
                               f"then {STATUS_NAMES.get(edge.status)}")
            for chunk in taken:
                self.release(tile_class, chunk)
            await self.run(len(taken) + 4)
        self.strict = strict


def class_config(reserve, limit, weight=1):
    return [dict(weight=weight, reserve=r, limit=l, tag_reserve=0, tag_limit=NUM_TAGS)
            for r, l in zip(reserve, limit)]


async def make_bench(dut, reserve=(0, 0, 0, 0), limit=(NUM_CELLS,) * 4, seed=None):
    seed = cocotb.RANDOM_SEED if seed is None else seed
    bench = Bench(dut, reserve, limit, seed)
    await bench.start(class_config(reserve, limit))
    return bench


def random_traffic(bench, tiles, max_cells, streams=NUM_STREAMS, abort_rate=0.0):
    for _ in range(tiles):
        cells = bench.rng.randint(1, max_cells)
        written = None
        if bench.rng.random() < abort_rate:
            written = bench.rng.randrange(cells)
        bench.new_tile(bench.rng.randrange(streams), bench.rng.randrange(NUM_CLASSES), cells,
                       written=written)


@cocotb.test()
async def test_line_rate_integrity(dut):
    """Four ports at line rate into every stream, readers draining with backpressure."""
    bench = await make_bench(dut)
    for reader in bench.readers:
        reader.drain_stall = 0.3
    random_traffic(bench, 400, 24)
    await bench.quiesce()
    dut._log.info(f"{len(bench.done_tiles)} tiles read back, "
                  f"{sum(tile.cells for tile in bench.done_tiles)} cells")
    if len(bench.done_tiles) != 400:
        bench.error(f"{len(bench.done_tiles)} of 400 tiles read back")
    await bench.probe_accounts()
    bench.finish()


@cocotb.test()
async def test_reservation_edges(dut):
    """Reservation rule at its edges with back-to-back requests and whole releases."""
    reserve = (1000, 3000, 0, 12)
    limit = (2000, 3000, 9000, 16384)
    bench = await make_bench(dut, reserve, limit)
    bench.strict = True

    # Within reservation, then at limit, per class
    await bench.probe_accounts()

    # Shared room exhausted by another class
    bench.reserve(2, 1024)
    hold = [bench.reserve(2, 1024) for _ in range(7)]
    await bench.run_until_idle(100)
    dut._log.info(f"class 2 holds {bench.accounts.used[2]} cells, "
                  f"{sum(probe.status == ADMIT_OK for probe in hold)} of 7 further requests admitted")
    await bench.probe_accounts([0, 3])
    bench.release(2, bench.accounts.used[2])
    await bench.run(12)

    # Random requests and releases, each answer against the model
    outstanding = []
    for _ in range(600):
        if outstanding and bench.rng.random() < 0.4:
            tile_class, cells = outstanding.pop(bench.rng.randrange(len(outstanding)))
            bench.release(tile_class, cells)
            await bench.run(8)
        probe = bench.reserve(bench.rng.randrange(NUM_CLASSES), bench.rng.randint(1, TILE_CELLS_MAX))
        await bench.run_until_idle(50)
        if probe.status == ADMIT_OK:
            outstanding.append((probe.tile_class, probe.cells))
    for tile_class, cells in outstanding:
        bench.release(tile_class, cells)
    await bench.run(len(outstanding) + 4)
    await bench.probe_accounts()
    dut._log.info(f"{sum(status == ADMIT_OK for _, status in bench.responses)} of "
                  f"{len(bench.responses)} requests admitted")
    bench.finish()


@cocotb.test()
async def test_release_then_request(dut):
    """A request one or more cycles after a release sees the cells given back."""
    reserve = (0, 3000, 0, 0)
    limit = (16384, 3000, 16384, 16384)
    bench = await make_bench(dut, reserve, limit)
    bench.strict = True
    outcome = {}
    for delay in range(0, 8):
        bench.reserve(1, 1000)
        bench.reserve(1, 1000)
        bench.reserve(1, 1000)
        await bench.run_until_idle(20)
        await bench.run(4)
        bench.release(1, 1000)
        await bench.run(delay)
        # Same-cycle order of a release and a request is not specified, so delay 0 is only shown
        bench.check_answers = delay > 0
        probe = bench.reserve(1, 1000)
        await bench.run_until_idle(20)
        bench.check_answers = True
        outcome[delay] = STATUS_NAMES.get(probe.status)
        bench.release(1, bench.accounts.used[1])
        await bench.run(8)
    dut._log.info(f"answer by cycles from release to request: {outcome}")
    bench.finish()


@cocotb.test()
async def test_back_to_back_reservations(dut):
    """A request every cycle, walking into the limit and the shared room."""
    reserve = (200, 100, 50, 0)
    limit = (1500, 1200, 16384, 800)
    bench = await make_bench(dut, reserve, limit)
    bench.strict = True
    for _ in range(300):
        bench.reserve(bench.rng.randrange(NUM_CLASSES), bench.rng.randint(1, 200))
    start = bench.cycle
    answered_before = len(bench.responses)
    while bench.admit_queue or bench.response_due:
        await bench.step()
    cycles = bench.cycle - start
    dut._log.info(f"300 requests answered in {cycles} cycles")
    if len(bench.responses) - answered_before != 300:
        bench.error("not every request was answered")
    for tile_class in range(NUM_CLASSES):
        if bench.accounts.used[tile_class]:
            bench.release(tile_class, bench.accounts.used[tile_class])
    await bench.run(8)
    await bench.probe_accounts()
    bench.finish()


@cocotb.test()
async def test_abort_releases_reservation(dut):
    """Malformed tiles free their written cells and release the rest at once."""
    bench = await make_bench(dut)
    for _ in range(60):
        cells = bench.rng.randint(1, 384)
        bench.new_tile(bench.rng.randrange(8), 0, cells, written=bench.rng.randrange(min(cells, 3)))
    random_traffic(bench, 100, 16, streams=8, abort_rate=0.3)
    await bench.quiesce()
    aborted = [tile for tile in bench.reclaimed if tile.aborted]
    dut._log.info(f"{len(aborted)} malformed tiles, "
                  f"{sum(t.cells - t.written for t in aborted)} unwritten cells released")
    await bench.probe_accounts()
    bench.finish()


@cocotb.test()
async def test_one_entry_list(dut):
    """Dequeue of a one-entry list meeting an enqueue in the same and the following cycles."""
    bench = await make_bench(dut)
    for port in bench.ports:
        port.stall = 0.5
    wanted = (0, 1, 2)
    sent = 0
    for batch in range(6):
        for round_index in range(300):
            bench.new_tile(round_index % 2, 0, 1, port=round_index % NUM_PORTS)
        sent += 300
        await bench.quiesce()
        if all(bench.one_entry_offsets[offset] for offset in wanted):
            break
    dut._log.info(f"commit minus last enqueue, one-entry lists: "
                  f"{sorted(bench.one_entry_offsets.items())}")
    met = [offset for offset in range(-4, 5) if bench.one_entry_offsets[offset]]
    if not all(bench.one_entry_offsets[offset] for offset in (0, 1, 2)):
        bench.error("the traffic did not make a dequeue meet an enqueue at offsets 0, 1 and 2")
    if len(bench.done_tiles) != sent:
        bench.error(f"{len(bench.done_tiles)} of {sent} tiles read back")
    dut._log.info(f"offsets covered {met}")
    bench.finish()


@cocotb.test()
async def test_prefetch_edges(dut):
    """Enqueues meeting dequeues of one- and two-entry lists at every offset, and drops of promoted heads."""
    bench = await make_bench(dut)
    bench.drop_rate = 0.3
    for port in bench.ports:
        port.stall = 0.3
    wanted = [(entries, offset) for entries in (1, 2) for offset in range(-2, 3)]
    sent = 0
    for batch in range(10):
        for index in range(300):
            bench.new_tile(bench.rng.randrange(3), 0, 1, port=index % NUM_PORTS)
        sent += 300
        await bench.quiesce()
        if all(bench.meet_offsets[key] for key in wanted) and bench.promoted_drops[2]:
            break
    dut._log.info(f"dequeues meeting an enqueue, (entries, offset): {sorted(bench.meet_offsets.items())}")
    dut._log.info(f"drops by cycles since the stream's previous dequeue: {sorted(bench.promoted_drops.items())}, "
                  f"{bench.prefetched_dequeues} dequeues checked for a prefetched head")
    missing = [key for key in wanted if not bench.meet_offsets[key]]
    if missing:
        bench.error(f"the traffic never made a dequeue meet an enqueue at (entries, offset) {missing}")
    if not bench.promoted_drops[2]:
        bench.error("no head was dropped two cycles after the previous dequeue of its stream")
    if not bench.prefetched_dequeues:
        bench.error("no dequeue found the entry behind the head prefetched")
    if len(bench.done_tiles) + len(bench.reclaimed) != sent:
        bench.error(f"{len(bench.done_tiles)} tiles read back and {len(bench.reclaimed)} reclaimed of {sent}")
    bench.finish()


@cocotb.test()
async def test_late_drops_and_fill(dut):
    """Late drops reclaim their chains, then every cell of the buffer is used at once."""
    bench = await make_bench(dut)
    bench.drop_rate = 0.2
    random_traffic(bench, 200, 20, abort_rate=0.1)
    await bench.quiesce()
    dropped = [tile for tile in bench.reclaimed if not tile.aborted]
    dut._log.info(f"{len(dropped)} tiles dropped at commit, "
                  f"{bench.drop_room_misses} drop commits met drop_room low")
    if bench.drop_room_misses:
        dut._log.warning("drop commits are decided a cycle ahead, so some met drop_room low")

    # Whole buffer held by written tiles with no reader running
    bench.drop_rate = 0.0
    bench.schedule = False
    for index in range(16):
        bench.new_tile(index, index % NUM_CLASSES, TILE_CELLS_MAX, port=index % NUM_PORTS)
    start = bench.cycle
    while bench.ready.total() < 16:
        if bench.cycle - start > 40000:
            raise CheckError(f"watchdog: {sum(p.takes for p in bench.ports)} cells taken, "
                             f"a full buffer was not reached")
        await bench.step()
    dut._log.info(f"{NUM_CELLS} cells written in {bench.cycle - start} cycles")
    bench.schedule = True
    await bench.quiesce()
    await bench.probe_accounts()
    bench.finish()


@cocotb.test()
async def test_bandwidth(dut):
    """Four writers at line rate after the fresh rows are used, readers at line rate."""
    bench = await make_bench(dut)
    for reader in bench.readers:
        reader.capacity = 16
    for _ in range(2400):
        bench.new_tile(bench.rng.randrange(NUM_STREAMS), bench.rng.randrange(NUM_CLASSES),
                       bench.rng.randint(8, 24))
    taken = 0
    while taken < NUM_CELLS + 2048:
        await bench.step()
        taken = sum(port.takes for port in bench.ports)
        if bench.cycle > 60000:
            raise CheckError("watchdog: fresh rows not used up in 60000 cycles")
    start_cycle = bench.cycle
    start_takes = [port.takes for port in bench.ports]
    window = 4000
    for _ in range(window):
        await bench.step()
        if not all(port.tiles or port.current for port in bench.ports):
            raise CheckError("testbench ran out of offered tiles inside the window")
    rates = [64 * (port.takes - before) / window for port, before in zip(bench.ports, start_takes)]
    total = sum(rates)
    dut._log.info(f"ingress bytes per cycle per port {[round(r, 2) for r in rates]} against 16, "
                  f"total {total:.2f} against 64")
    if total < 0.95 * 64:
        bench.error(f"ingress {total:.2f} bytes per cycle, below 95% of 64")
    await bench.quiesce()

    spans = [span for reader in bench.readers for span in reader.word_cycles if span[0] >= 4]
    words = sum(4 * cells for cells, _ in spans)
    cycles = sum(cycles for _, cycles in spans)
    rate = 16 * words / cycles if cycles else 0.0
    dut._log.info(f"reader bytes per cycle from first to last word {rate:.2f} against 16 "
                  f"({len(spans)} tiles of 4 cells or more, FIFO drained every cycle)")
    if rate < 0.95 * 16:
        bench.error(f"readers {rate:.2f} bytes per cycle, below 95% of 16")
    bench.finish()


RESET_QUIET = ("wr_cell_take", "reserve_resp_valid", "rd_cell_issue", "rd_word_valid",
               "head_queued")
# The low-in-reset rule is written for the block's ports, so these unit readies are only shown
RESET_SHOWN = ("enq_ready", "abort_ready", "rd_start_ready", "head_drop_room")


@cocotb.test()
async def test_reset_mid_traffic(dut):
    """Reset in the middle of traffic, then a request in the first cycle after it."""
    bench = await make_bench(dut)
    random_traffic(bench, 300, 24, abort_rate=0.1)
    bench.drop_rate = 0.1
    await bench.run(700)
    dut._log.info(f"reset after {sum(p.takes for p in bench.ports)} cells taken, "
                  f"{len(bench.done_tiles)} tiles read back")

    # Every valid and ready output low while the reset is held, inputs left as they were
    await RisingEdge(dut.clk)
    dut.rst_n.value = 0
    for cycle in range(6):
        await RisingEdge(dut.clk)
        await ReadOnly()
        if cycle == 0:
            continue
        for name in RESET_QUIET:
            if bench.read(name):
                bench.error(f"{name} is {bench.read(name):#x} during reset")
        heads = unpack_array(HEAD, bench.read("head"), NUM_STREAMS)
        if any(head["valid"] for head in heads):
            bench.error("a stream head is valid during reset")
        shown = {name: bench.read(name) for name in RESET_SHOWN if bench.read(name)}
        if shown and cycle == 5:
            dut._log.warning(f"high during reset: {shown}")
    await RisingEdge(dut.clk)
    errors = bench.errors

    # A fresh model, and a request in the first cycle out of reset
    after = Bench(dut, (0,) * NUM_CLASSES, (NUM_CELLS,) * NUM_CLASSES, bench.rng.getrandbits(32))
    after.errors = errors
    after.drive("class_cfg", pack_array(CLASS_CFG, class_config((0,) * 4, (NUM_CELLS,) * 4)))
    after.clear_inputs()
    after.written.update({"rst_n": 0})
    after.drive("rst_n", 1)
    random_traffic(after, 200, 24)
    await after.quiesce()
    if len(after.done_tiles) != 200:
        after.error(f"{len(after.done_tiles)} of 200 tiles read back after the reset")
    first = after.responses[0][0] if after.responses else None
    dut._log.info(f"first request after reset answered {STATUS_NAMES.get(first.status)}")
    await after.probe_accounts()
    after.finish()


# Dequeue order that keeps stream 3 behind the refill round robin: each stream dequeued from
# step 9 on asks for a refill above the last one served, and the doubled dequeues before it
# leave two requests waiting, which cover the two steps that dequeue stream 3.
STARVE_PREFIX = (8, 8, 4, 5, 5, 8, 4, 3, 3)
STARVE_STREAMS = (3, 4, 5, 8) + tuple(range(10, NUM_STREAMS))
STARVE_VICTIM = 3
STARVE_REUSE = 9
STARVE_DEPTH = 6
# Cycles from the dequeue of stream 3's last cached entry to its refill under plain round robin
STARVE_WAIT = 24


@cocotb.test()
async def test_refill_tag_reuse(dut):
    """A stream's last cached tag is dropped, reused and relinked by another stream while its refill waits."""
    bench = await make_bench(dut)
    bench.schedule = False
    for depth in range(STARVE_DEPTH):
        for stream in STARVE_STREAMS:
            bench.new_tile(stream, 0, 1, port=(stream + depth) % NUM_PORTS)
    queued = STARVE_DEPTH * len(STARVE_STREAMS)
    start = bench.cycle
    while bench.ready.total() < queued:
        if bench.cycle - start > 4000:
            raise CheckError("watchdog: the lists were not filled in 4000 cycles")
        await bench.step()
    await bench.run(40)

    schedule = list(STARVE_PREFIX) + list(range(10, NUM_STREAMS))
    reuse_tiles = []
    reused_tag = None
    front_drop = None
    relinked = None
    last_drop = -3
    for index, stream in enumerate(schedule):
        # The schedule runs until a few steps after the second stream 9 tile is enqueued
        if relinked is not None and bench.cycle - relinked > 3:
            break
        heads = unpack_array(HEAD, bench.read("head"), NUM_STREAMS)
        tile = bench.ready.front(stream)
        if not heads[stream]["valid"] or tile is None:
            raise CheckError(f"schedule step {index}: stream {stream} has no valid head")
        victim_step = index - STARVE_PREFIX.index(STARVE_VICTIM)
        idle = [reader.index for reader in bench.readers if reader.idle()]
        # drop_room is read a cycle ahead of the commit, so no other drop follows a drop, and the
        # two steps before stream 3's drops leave the job FIFO to drain. Steps drop where they can
        # and dispatch in between, because eight readers do not last the whole schedule.
        may_drop = index - last_drop >= 2 and victim_step not in (-2, -1)
        if victim_step in (0, 1):
            drop = True
        elif may_drop:
            drop = True
        elif idle:
            drop = False
        else:
            raise CheckError(f"schedule step {index}: no idle reader, and a drop in the step "
                             f"before")
        if drop and not bench.read("head_drop_room"):
            raise CheckError(f"schedule step {index}: no drop room")
        if drop:
            last_drop = index
        bench.commit = (tile, 0 if drop else bench.rng.choice(idle), drop)
        if victim_step == 1:
            # The second drop takes the last cached entry of stream 3. Its tag goes first to a
            # tile of stream 9, with a second tile of stream 9 behind it on the same port.
            reused_tag = tile.tag
            front_drop = bench.cycle + 1
        await bench.step()
        if victim_step == 1:
            spare = [tag for tag in bench.free_tags if tag != reused_tag]
            bench.free_tags = deque([reused_tag] + spare)
            reuse_tiles = [bench.new_tile(STARVE_REUSE, 0, 1, port=0) for _ in range(2)]
        if reuse_tiles and relinked is None:
            relinked = getattr(reuse_tiles[1], "enqueue_cycle", None)

    while relinked is None and bench.cycle - front_drop < 4 * STARVE_WAIT:
        await bench.step()
        relinked = getattr(reuse_tiles[1], "enqueue_cycle", None)
    if reuse_tiles[0].tag != reused_tag:
        bench.error(f"stream {STARVE_REUSE} got tag {reuse_tiles[0].tag}, "
                    f"not the dropped tag {reused_tag}")
    if relinked is None or relinked - front_drop >= STARVE_WAIT:
        bench.error(f"tag {reused_tag} was not relinked within {STARVE_WAIT} cycles of its drop "
                    f"(enqueue behind it at {relinked}, drop at {front_drop})")
    dut._log.info(f"tag {reused_tag} dropped from stream {STARVE_VICTIM} at cycle {front_drop}, "
                  f"given to stream {STARVE_REUSE} and linked to tag {reuse_tiles[1].tag} "
                  f"{relinked - front_drop if relinked else None} cycles later")

    bench.schedule = True
    await bench.quiesce()
    ends = Counter(id(tile) for tile in bench.done_tiles + bench.reclaimed)
    if len(ends) != queued + 2 or any(seen > 1 for seen in ends.values()):
        bench.error(f"{len(ends)} of {queued + 2} tiles read back or dropped, "
                    f"{sum(seen > 1 for seen in ends.values())} of them more than once")
    bench.finish()


# Cycles after the new tile's enqueue is presented at which its stream is committed. The enqueue
# is taken in the first of them or later, so the commits fall before, in and after the fetch and
# append cycles of the tile.
APPEND_DELAYS = range(0, 5)
APPEND_WINDOW = 8


def hazard_sample(bench, lists, stream, tag):
    """Append-stage state of the stream as the design holds it in this cycle."""
    commit = bench.read("commit_valid") and bench.read("commit_stream") == stream
    fetch = lists.fetch_valid.value == 1 and int(lists.fetch_tag.value) == tag
    append = lists.append_valid.value == 1 and int(lists.append_tag.value) == tag
    busy = int(lists.busy.value) >> stream & 1
    landing = lists.land.value == 1 and int(lists.land_stream.value) == stream
    # A refill in flight that has not landed holds its tag at the link RAM's output
    old_tail = field(int(lists.tail.value), stream, TAG_W)
    refill_tail = busy and not landing and int(lists.next_tag.value) == old_tail
    count = field(int(lists.count.value), stream, TAG_COUNT_W)
    return commit, fetch, append, refill_tail, count


@cocotb.test()
async def test_append_stage_hazards(dut):
    """Commits and drops of a stream in the fetch and append cycles of its next entry, on the last entry and behind a refill."""
    bench = await make_bench(dut)
    bench.schedule = False
    lists = dut.u_queue_manager.u_ready_lists
    seen = Counter()
    stream = 0
    for entries in (1, 2, 3, 4):
        for delay in APPEND_DELAYS:
            for drop in (False, True):
                for second_commit in (False, True):
                    stream = (stream + 1) % NUM_STREAMS
                    for index in range(entries):
                        bench.new_tile(stream, 0, 1, port=index % NUM_PORTS)
                    while bench.ready.count(stream) < entries or bench.admit_queue:
                        await bench.step()
                    await bench.run(12)

                    tile = bench.new_tile(stream, 0, 1, port=0)
                    port = bench.ports[0]
                    while tile not in port.enq:
                        await bench.step()
                    commits = [delay, delay + 2] if second_commit else [delay]
                    last_drop = None
                    for step in range(delay + APPEND_WINDOW):
                        head = unpack_array(HEAD, bench.read("head"), NUM_STREAMS)[stream]
                        front = bench.ready.front(stream)
                        if step in commits and front is not None and head["valid"] \
                                and head["tag"] == front.tag:
                            idle = [reader.index for reader in bench.readers if reader.idle()]
                            if drop and bench.read("head_drop_room"):
                                bench.commit = (front, 0, True)
                            elif idle:
                                bench.commit = (front, idle[0], False)
                        await bench.step()
                        commit, fetch, append, refill, count = hazard_sample(bench, lists, stream,
                                                                             tile.tag)
                        if commit:
                            last_drop = bool(bench.read("commit_drop"))
                        kind = "drop" if last_drop else "dispatch"
                        if commit and fetch:
                            seen[("fetch", kind)] += 1
                        if commit and append:
                            seen[("append", kind)] += 1
                            if count == 1:
                                seen[("last entry", kind)] += 1
                        if append and refill and last_drop is not None:
                            seen[("refill on the old tail", kind)] += 1
                            if commit:
                                seen[("refill on the old tail, commit", kind)] += 1

                    bench.schedule = True
                    await bench.run_until_idle(4000)
                    bench.schedule = False

    dut._log.info(f"append-stage cases met: {sorted(seen.items())}")
    for case in ("fetch", "append", "last entry", "refill on the old tail",
                 "refill on the old tail, commit"):
        for kind in ("dispatch", "drop"):
            if not seen[(case, kind)]:
                bench.error(f"no {kind} met the case: {case}")
    bench.finish()


# Cycles from a refill request to its landing, and the cycles checked after a dequeue
REFILL_LAND = 2
REFILL_WATCH = 12


def refill_sample(lists, stream):
    """Refill request and landing of the stream in this cycle."""
    request = lists.request.value == 1 and int(lists.request_stream.value) == stream
    land = lists.land.value == 1 and int(lists.land_stream.value) == stream
    return request, land


@cocotb.test()
async def test_refill_in_flight(dut):
    """A dequeue leaves room in a stream's head file with entries beyond it, alone and with a second dequeue in each cycle up to the refill's landing. The stream asks for one refill at a time, each lands two cycles after its request, and no entry is dispatched twice."""
    bench = await make_bench(dut)
    bench.schedule = False
    lists = dut.u_queue_manager.u_ready_lists
    stream = 4
    second_offsets = (None, 1, 2, 3, 4)  # cycles from the first dequeue
    requests_seen = 0
    sent = 0
    for second in second_offsets:
        for index in range(4):
            bench.new_tile(stream, 0, 1, port=index % NUM_PORTS)
        sent += 4
        while bench.ready.count(stream) < 4 or bench.admit_queue:
            await bench.step()
        await bench.run(12)

        # First dequeue, and the second one a number of cycles after the first request
        in_flight = []  # landing cycles of the refills of the stream
        first_request = None
        first_commit = None
        committed = 0
        for step in range(REFILL_WATCH):
            wanted = committed == 0 or (second is not None and committed == 1
                                        and bench.cycle + 1 == first_commit + second)
            head = unpack_array(HEAD, bench.read("head"), NUM_STREAMS)[stream]
            front = bench.ready.front(stream)
            # A dequeue promotes the entry behind the head, which is the head in the next cycle
            promoted = committed == 1 and bench.cycle + 1 == first_commit + 1
            if wanted and front is not None and (promoted or (head["valid"] and head["tag"] == front.tag)):
                idle = [reader.index for reader in bench.readers if reader.idle()]
                bench.commit = (front, idle[0], False)
                committed += 1
                if first_commit is None:
                    first_commit = bench.cycle + 1
            await bench.step()
            request, land = refill_sample(lists, stream)
            if land:
                if not in_flight or in_flight[0] != bench.cycle:
                    bench.error(f"stream {stream}: refill landed in cycle {bench.cycle}, "
                                f"expected at {in_flight[:1]}")
                else:
                    in_flight.pop(0)
            if request:
                requests_seen += 1
                if first_request is None:
                    first_request = bench.cycle
                if in_flight:
                    bench.error(f"stream {stream}: refill requested in cycle {bench.cycle} with one "
                                f"in flight until cycle {in_flight[0]}")
                in_flight.append(bench.cycle + REFILL_LAND)
        if first_request is None:
            bench.error(f"stream {stream}: no refill requested after the dequeue")
        if second is not None and committed != 2:
            bench.error(f"second dequeue {second} cycles after the first was not made")
        bench.schedule = True
        await bench.run_until_idle(4000)
        bench.schedule = False

    ends = Counter(id(tile) for tile in bench.done_tiles)
    if len(ends) != sent or any(seen > 1 for seen in ends.values()):
        bench.error(f"{len(ends)} of {sent} tiles read back, "
                    f"{sum(seen > 1 for seen in ends.values())} of them more than once")
    dut._log.info(f"{requests_seen} refill requests of stream {stream}")
    bench.finish()


ENQUEUE_MEETS_WANTED = 200


@cocotb.test()
async def test_enqueue_meets_refill_read(dut):
    """Enqueues taken in every cycle while refills of other streams read their descriptors. Each head is checked against the model in every cycle."""
    bench = await make_bench(dut)
    lists = dut.u_queue_manager.u_ready_lists
    meets = 0
    sent = 0
    for batch in range(8):
        for index in range(400):
            bench.new_tile(bench.rng.randrange(NUM_STREAMS), bench.rng.randrange(NUM_CLASSES), 1,
                           port=index % NUM_PORTS)
        sent += 400
        start = bench.cycle
        while bench.busy():
            if bench.cycle - start > 60000:
                raise CheckError("watchdog: traffic did not drain in 60000 cycles")
            await bench.step()
            if lists.enq_valid.value == 1 and lists.refill_wait.value == 1:
                tag = int(lists.enq_tag.value)
                streams = [tile.stream for entries in bench.ready.lists for tile in entries if tile.tag == tag]
                if streams and streams[0] != int(lists.refill_wait_stream.value):
                    meets += 1
        if meets >= ENQUEUE_MEETS_WANTED:
            break
    dut._log.info(f"{meets} enqueues read their descriptor in a refill's read cycle of another stream")
    if meets < ENQUEUE_MEETS_WANTED:
        bench.error(f"{meets} enqueues met a refill read of another stream, the test needs "
                    f"{ENQUEUE_MEETS_WANTED}")
    if len(bench.done_tiles) != sent:
        bench.error(f"{len(bench.done_tiles)} of {sent} tiles read back")

@cocotb.test()
async def test_abort_job_stage(dut):
    """Abort jobs written a cycle late, met by a drop in that cycle and by the walk at their place."""
    bench = await make_bench(dut)
    bench.drop_rate = 0.4
    for reader in bench.readers:
        reader.drain_stall = 0.2
    manager = dut.u_queue_manager
    seen = Counter()
    sent = 0
    for batch in range(8):
        for _ in range(150):
            cells = bench.rng.randint(2, 6)
            written = bench.rng.randint(1, cells - 1) if bench.rng.random() < 0.5 else None
            bench.new_tile(bench.rng.randrange(4), bench.rng.randrange(NUM_CLASSES), cells,
                           written=written)
        sent += 150
        start = bench.cycle
        while bench.busy() or bench.ready.total():
            if bench.cycle - start > 60000:
                raise CheckError(f"watchdog: traffic not drained, first error: {bench.errors[:1]}")
            await bench.step()
            if int(manager.abort_held.value):
                seen["abort job written"] += 1
                if int(manager.drop_push.value):
                    seen["drop pushed in the write cycle"] += 1
                if int(manager.abort_place.value) == int(manager.job_read.value):
                    seen["walk waits for the abort job"] += 1
        if all(seen[case] for case in ("drop pushed in the write cycle",
                                       "walk waits for the abort job")):
            break
    await bench.quiesce()
    dut._log.info(f"abort job cases met: {sorted(seen.items())}")
    for case in ("abort job written", "drop pushed in the write cycle",
                 "walk waits for the abort job"):
        if not seen[case]:
            bench.error(f"the traffic did not meet the case: {case}")
    if len(bench.done_tiles) + len(bench.reclaimed) != sent:
        bench.error(f"{len(bench.done_tiles)} tiles read back and {len(bench.reclaimed)} "
                    f"reclaimed of {sent}")
    bench.finish()
