"""Frame windows, frame close and completion records as the interface specification states them."""

from dataclasses import dataclass, field

CONTEXTS_PER_STREAM = 4
TILES_PER_FRAME = 1024
RECORD_BYTES = 256
TIME_MASK = (1 << 32) - 1
FRAME_MASK = (1 << 16) - 1
SEQ_MASK = (1 << 32) - 1
RING_MASK = (1 << 16) - 1

# Deadline close and context return, in cycles after the time they become due
CLOSE_MARGIN = 160
RETURN_MARGIN = 160

WINDOW_OK = 0
WINDOW_OLD = 1
WINDOW_AHEAD = 2
WINDOW_CLOSED = 3

CLOSE_COMPLETE = 0
CLOSE_DEADLINE = 1


class ModelError(AssertionError):
    pass


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def time_diff(later, earlier):
    return signed(later - earlier, 32)


@dataclass
class StreamConfig:
    enable: bool = False
    budget: int = 1 << 20
    grace: int = 0
    ring_base: int = 0
    ring_log2: int = 2
    expected: int = 1


@dataclass
class Frame:
    stream: int
    number: int
    seq: int  # sequence number, from the stream's count of opened frames
    deadline: int
    expected: int
    opened: int
    written: set = field(default_factory=set)
    in_flight: int = 0
    closed: bool = False
    close_reason: int = CLOSE_COMPLETE
    close_seen: int = 0  # cycle in which the bench saw the close
    complete_at: int = None  # cycle of the outcome that wrote the last expected tile
    record_index: int = None
    record_taken: int = None
    recordable_since: int = None

    @property
    def context(self):
        return self.stream * CONTEXTS_PER_STREAM + self.number % CONTEXTS_PER_STREAM


@dataclass
class Record:
    address: int
    frame: int
    stream: int
    buffer: int
    reason: int
    written: int
    missing: int
    expected: int
    close_time: int
    bitmap: int
    zero: int


def unpack_record(address, data):
    beat0 = data & ((1 << 256) - 1)
    return Record(
        address=address,
        frame=beat0 & 0xFFFF,
        stream=beat0 >> 16 & 0x1F,
        buffer=beat0 >> 22 & 0x3,
        reason=beat0 >> 24 & 1,
        written=beat0 >> 32 & 0x7FF,
        missing=beat0 >> 48 & 0x7FF,
        expected=beat0 >> 64 & 0x7FF,
        close_time=beat0 >> 96 & TIME_MASK,
        bitmap=data >> 256,
        zero=(beat0 >> 128) | (beat0 >> 21 & 1) | (beat0 >> 25 & 0x7F) << 1 | (beat0 >> 43 & 0x1F) << 8
        | (beat0 >> 59 & 0x1F) << 13 | (beat0 >> 75 & 0x1FFFFF) << 18,
    )


class StreamState:
    def __init__(self, index):
        self.index = index
        self.config = StreamConfig()
        self.started = False
        self.next = 0  # frame after the newest opened
        self.seq_next = 0  # sequence number of the next frame, never set back
        self.held = {}  # frame number to Frame, oldest first
        self.records = 0  # records taken, the next ring index
        self.ring_write = 0
        self.ring_read = 0
        self.ring_read_since = 0  # cycle of the last RING_READ write
        self.last_return = 0  # cycle in which the last context of the stream returned

    def oldest(self):
        return next(iter(self.held.values())) if self.held else None

    def window_seq(self):
        """Sequence number of the oldest held frame, or of the next frame when none is held."""
        return self.oldest().seq if self.held else self.seq_next

    def by_seq(self, seq):
        return next((frame for frame in self.held.values() if frame.seq == seq), None)


class SequencerModel:
    """Checks the sequencer's answers cycle by cycle. Close and context return times that the
    specification leaves within a margin are taken from what the bench observes, after the model
    has checked that the observed time lies within the margin."""

    def __init__(self, num_streams):
        self.streams = [StreamState(index) for index in range(num_streams)]
        self.records = []
        self.errors = []
        self.skipped = 0

    def error(self, text):
        self.errors.append(text)

    # WINDOW
    def window(self, stream_index, number, now, cycle):
        """Answer to a window request in this cycle, and the frames it opens."""
        stream = self.streams[stream_index]
        number &= FRAME_MASK
        opens = []
        if stream.held:
            oldest = stream.oldest().number
            distance = signed(number - oldest, 16)
            if distance < 0:
                return WINDOW_OLD, opens
            if distance > CONTEXTS_PER_STREAM - 1:
                return WINDOW_AHEAD, opens
            if number in stream.held:
                return (WINDOW_CLOSED if stream.held[number].closed else WINDOW_OK), opens
            frame = stream.next
            while True:
                opens.append(frame)
                if frame == number:
                    break
                frame = (frame + 1) & FRAME_MASK
        elif not stream.started:
            opens.append(number)
        else:
            distance = signed(number - stream.next, 16)
            if distance < 0:
                return WINDOW_OLD, opens
            if distance > CONTEXTS_PER_STREAM - 1:
                opens.append(number)
                self.skipped += 1
            else:
                frame = stream.next
                while True:
                    opens.append(frame)
                    if frame == number:
                        break
                    frame = (frame + 1) & FRAME_MASK
        return WINDOW_OK, opens

    def apply_window(self, stream_index, number, now, cycle):
        status, opens = self.window(stream_index, number, now, cycle)
        stream = self.streams[stream_index]
        # The first frame opened lies 0 to 3 frames past the next one, modulo four. Frames skipped
        # by a restart take no number beyond that.
        seq = (stream.seq_next + ((opens[0] - stream.next) % CONTEXTS_PER_STREAM)) & SEQ_MASK if opens else None
        for frame in opens:
            stream.held[frame] = Frame(stream=stream_index, number=frame, seq=seq,
                                       deadline=(now + stream.config.budget) & TIME_MASK,
                                       expected=stream.config.expected, opened=cycle)
            seq = (seq + 1) & SEQ_MASK
        if opens:
            stream.started = True
            stream.next = (opens[-1] + 1) & FRAME_MASK
            stream.seq_next = seq
        return status

    def set_enable(self, stream_index, enable):
        stream = self.streams[stream_index]
        stream.config.enable = enable
        if not enable:
            stream.started = False

    # RESULTS
    def check(self, stream_index, seq):
        """The frame that a result's frame check names by its sequence number, and whether the check
        is accepted: only while that frame is held and open, never for an earlier frame of the same
        number."""
        frame = self.streams[stream_index].by_seq(seq & SEQ_MASK)
        return frame, frame is not None and not frame.closed

    def outcome(self, frame, tile, written, cycle):
        if frame.in_flight == 0:
            raise ModelError("bench sent an outcome with no result in flight")
        frame.in_flight -= 1
        if written and tile < frame.expected:
            frame.written.add(tile)
            if len(frame.written) == frame.expected and frame.complete_at is None:
                frame.complete_at = cycle

    # CLOSE
    def closes(self, closed_contexts, now, cycle):
        """Checks every context that the sequencer shows closing against the close rules."""
        for stream in self.streams:
            for frame in stream.held.values():
                shown = frame.context in closed_contexts
                due = time_diff(now, frame.deadline + stream.config.grace)
                if shown and not frame.closed:
                    frame.closed = True
                    frame.close_seen = cycle
                    if frame.complete_at is not None and due >= 0:
                        frame.close_reason = None  # both reasons hold, either may be recorded
                    elif frame.complete_at is not None:
                        frame.close_reason = CLOSE_COMPLETE
                    elif due >= 0:
                        frame.close_reason = CLOSE_DEADLINE
                    else:
                        self.error(f"stream {stream.index} frame {frame.number} closed with "
                                   f"{len(frame.written)} of {frame.expected} tiles, {-due} cycles "
                                   "before its deadline and grace")
                elif not shown and frame.closed:
                    self.error(f"stream {stream.index} frame {frame.number} reopened while held")
                elif not shown and frame.complete_at is not None and cycle - frame.complete_at > 8:
                    self.error(f"stream {stream.index} frame {frame.number} complete at cycle "
                               f"{frame.complete_at} and still open")
                elif not shown and due > CLOSE_MARGIN + 2:
                    self.error(f"stream {stream.index} frame {frame.number} open {due} cycles past "
                               "its deadline and grace")

    # RECORDS
    def recordable(self, stream, frame):
        if not frame.closed or frame.in_flight or frame.record_index is not None:
            return False
        earlier = [older for older in stream.held.values() if signed(older.number - frame.number, 16) < 0]
        if any(older.record_index is None for older in earlier):
            return False
        return ((stream.records - stream.ring_read) & RING_MASK) < (1 << stream.config.ring_log2)

    def expected_record(self, frame):
        stream = self.streams[frame.stream]
        slot = stream.records & ((1 << stream.config.ring_log2) - 1)
        written = len(frame.written)
        bitmap = 0
        for tile in range(frame.expected):
            if tile not in frame.written:
                bitmap |= 1 << tile
        return Record(address=stream.config.ring_base + slot * RECORD_BYTES, frame=frame.number,
                      stream=frame.stream, buffer=frame.number % CONTEXTS_PER_STREAM,
                      reason=frame.close_reason, written=written, missing=frame.expected - written,
                      expected=frame.expected, close_time=None, bitmap=bitmap, zero=0)

    def take_record(self, record, now, cycle):
        stream = self.streams[record.stream]
        frame = stream.held.get(record.frame)
        if frame is None:
            self.error(f"record for stream {record.stream} frame {record.frame}, which is not held")
        if not self.recordable(stream, frame):
            self.error(f"record for stream {record.stream} frame {record.frame} before it may be written "
                       f"(closed {frame.closed}, in flight {frame.in_flight}, ring "
                       f"{stream.records}/{stream.ring_read})")
        expected = self.expected_record(frame)
        if expected.reason is None:
            expected.reason = record.reason
        for name in ("address", "frame", "stream", "buffer", "reason", "written", "missing", "expected",
                     "bitmap", "zero"):
            if getattr(record, name) != getattr(expected, name):
                self.error(f"stream {record.stream} frame {record.frame} record {name} "
                           f"{getattr(record, name):#x}, expected {getattr(expected, name):#x}")
        close_age = time_diff(now, record.close_time)
        if close_age < cycle - frame.close_seen or close_age > cycle - frame.close_seen + 2:
            self.error(f"stream {record.stream} frame {record.frame} close time {record.close_time:#x} "
                       f"does not match the close seen {cycle - frame.close_seen} cycles ago")
        if record.reason == CLOSE_DEADLINE:
            late = time_diff(record.close_time, frame.deadline + stream.config.grace)
            if late < 0 or late > CLOSE_MARGIN:
                self.error(f"stream {record.stream} frame {record.frame} deadline close {late} cycles "
                           "after its deadline and grace")
        frame.record_index = stream.records
        frame.record_taken = cycle
        stream.records = (stream.records + 1) & RING_MASK
        self.records.append((cycle, record))

    def record_done(self, stream_index):
        stream = self.streams[stream_index]
        stream.ring_write = (stream.ring_write + 1) & RING_MASK

    # CONTEXT RETURN
    def returns(self, busy_contexts, cycle):
        for stream in self.streams:
            for frame in list(stream.held.values()):
                shown = frame.context in busy_contexts
                passed = (frame.record_index is not None
                          and signed(stream.ring_read - frame.record_index, 16) > 0
                          and frame.record_index != stream.ring_write
                          and signed(stream.ring_write - frame.record_index, 16) > 0)
                oldest = frame is stream.oldest()
                if not shown:
                    if not (passed and oldest):
                        self.error(f"stream {stream.index} frame {frame.number} context returned before "
                                   "its record was passed or ahead of an older frame")
                    del stream.held[frame.number]
                    stream.last_return = cycle
                    continue
                since = max(stream.ring_read_since, stream.last_return)
                if passed and oldest and cycle - since > RETURN_MARGIN + 2:
                    self.error(f"stream {stream.index} frame {frame.number} context held {cycle - since} "
                               "cycles after the read index passed it")
