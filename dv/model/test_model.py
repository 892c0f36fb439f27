"""Unit tests of the reference model, run with pytest and no RTL."""

import numpy as np
import pytest

from model.fabric import FabricModel
from model.service import ADMISSION_ORDER, SLACK_ORDER, Arrival, Server, on_time, replay
from model.spec import (
    NUM_ACCS, NUM_STREAMS, NUM_TAGS, AccConfig, ClassConfig, Header, LevelConfig, StreamConfig, payload_beats,
    tile_cells,
)
from model.surface import SurfaceChecker
from model.ytd_model import (
    ADMITTED, CLOSED, WAITING, ClassLedger, StreamFrames, core_writes, decode_record, encode_record, header_drop,
    missing_bitmap, result_image, result_packet,
)


def three_by_two():
    level = LevelConfig.from_frame(40, 20, 16, 12, surface=0x1000_0003, buffer_pitch=0x10000, stride=1000)
    return StreamConfig(levels=[level], bytes_per_pixel=3, max_payload=1024, max_halo=4)


def streams_with(config, index=2):
    streams = [StreamConfig(enable=False) for _ in range(NUM_STREAMS)]
    streams[index] = config
    return streams


# GEOMETRY
def test_core_clipping():
    level = three_by_two().levels[0]
    assert (level.tiles_x, level.tiles_y) == (3, 2)
    assert level.core(0, 0) == (0, 0, 16, 12)
    assert level.core(2, 0) == (32, 0, 8, 12)
    assert level.core(2, 1) == (32, 12, 8, 8)


def test_tile_index_and_level_base():
    config = StreamConfig(last_level=2, levels=[
        LevelConfig.from_frame(64, 64, 16, 16), LevelConfig.from_frame(32, 32, 16, 16),
        LevelConfig.from_frame(16, 16, 16, 16)])
    assert [config.level_base(level) for level in range(3)] == [0, 16, 20]
    assert config.expected_tiles() == 21
    assert config.tile_index(1, 1, 1) == 19
    assert config.tile_index(2, 0, 0) == 20
    assert len(config.tiles()) == 21


def test_sizes():
    assert [tile_cells(n) for n in (1, 64, 65, 24576)] == [1, 1, 2, 384]
    assert [payload_beats(n) for n in (1, 16, 17)] == [1, 1, 2]


# HEADER CHECKS
@pytest.mark.parametrize("change, counter", [
    ({"stream": 5}, "DROP_DISABLED"),
    ({"level": 1}, "DROP_LEVEL"),
    ({"tile_x": 3}, "DROP_TILE"),
    ({"tile_y": 2}, "DROP_TILE"),
    ({"tile_x": 1, "halo_left": 5}, "DROP_HALO"),
    ({"tile_x": 0, "halo_left": 1}, "DROP_HALO"),
    ({"tile_x": 2, "halo_right": 1}, "DROP_HALO"),
    ({"tile_y": 0, "halo_top": 1}, "DROP_HALO"),
    ({"tile_y": 1, "halo_bottom": 1}, "DROP_HALO"),
    ({"length": 0}, "DROP_LENGTH"),
    ({"length": 1025}, "DROP_LENGTH"),
    ({"tile_x": 1, "tile_y": 0, "halo_left": 4, "halo_right": 4, "halo_bottom": 4}, None),
    ({"level": 1, "tile_x": 9, "length": 0}, "DROP_LEVEL"),
])
def test_header_checks(change, counter):
    streams = streams_with(three_by_two())
    header = Header(**{"stream": 2, "length": 100, **change})
    assert header_drop(streams, header) == counter


def test_header_pack_round_trip():
    header = Header(frame=0xBEEF, stream=31, level=3, tile_x=17, tile_y=30, model=9, tile_class=2, length=4000,
                    halo_left=1, halo_right=2, halo_top=3, halo_bottom=4, reserved=0xAB_CDEF_0123)
    assert Header.unpack(header.pack()) == header
    assert header.pack() >> 40 & 0xFFFF == 4000


# CLASSES
def test_class_reserve_limit_and_shared_room():
    classes = [ClassConfig(reserve=100, limit=200), ClassConfig(reserve=16000, limit=16384),
               ClassConfig(), ClassConfig()]
    ledger = ClassLedger(classes)
    assert ledger.check(0, 100) is None
    assert ledger.check(0, 201) == "DROP_CLASS_LIMIT"
    ledger.take(0, 150)
    # shared part is 284 cells, class 0 uses 50 of it
    assert ledger.check(2, 234) is None
    assert ledger.check(2, 235) == "DROP_NO_ROOM"
    assert ledger.check(1, 16000) is None
    ledger.release_cells(0, 150)
    assert ledger.check(2, 284) is None


def test_class_tags():
    classes = [ClassConfig(tag_reserve=0, tag_limit=2)] + [ClassConfig() for _ in range(3)]
    ledger = ClassLedger(classes)
    ledger.take(0, 1)
    ledger.take(0, 1)
    assert ledger.check(0, 1) == "DROP_CLASS_LIMIT"
    ledger.release_tag(0)
    assert ledger.check(0, 1) is None


# FRAME WINDOW
def test_window_wraps_with_four_frames():
    frames = StreamFrames(0)
    assert frames.window(0xFFFE) == (None, [0xFFFE], False)
    frames.open([0xFFFE], 2, 0)
    assert frames.window(0x0001) == (None, [0xFFFF, 0x0000, 0x0001], False)
    frames.open([0xFFFF, 0x0000, 0x0001], 2, 0)
    assert frames.window(0x0002)[0] == "DROP_FRAME_AHEAD"
    assert frames.window(0xFFFD)[0] == "DROP_FRAME_OLD"
    assert frames.window(0x0000) == (None, [], False)
    frames.frames[0xFFFE].status = CLOSED
    frames.frames[0xFFFE].record_index = 0
    assert frames.window(0xFFFE)[0] == "DROP_FRAME_CLOSED"
    assert frames.release(0) == []
    assert frames.release(1) == [0xFFFE]
    assert frames.held == [0xFFFF, 0x0000, 0x0001]


def test_window_restart_and_old():
    frames = StreamFrames(0)
    frames.open([5], 1, 0)
    frames.frames[5].status = CLOSED
    frames.frames[5].record_index = 0
    frames.release(1)
    assert frames.window(4)[0] == "DROP_FRAME_OLD"
    assert frames.window(8) == (None, [6, 7, 8], False)
    assert frames.window(10) == (None, [10], True)
    frames.enable()
    assert frames.window(3) == (None, [3], False)


# RESULTS AND RECORDS
def test_result_geometry_and_placement():
    config = three_by_two()
    level = config.levels[0]
    header = Header(stream=2, frame=7, tile_x=2, tile_y=1, length=50, halo_left=2, halo_top=3)
    image = result_image(header, bytes(range(50)), 8, 8, 3)
    assert image.shape == (3 + 8, (2 + 8) * 3)
    packet = result_packet(image, tag=5, generation=3)
    assert len(packet) == 16 * (1 + 11 * 2)
    assert int.from_bytes(packet[:2], "little") == 5 | 3 << 10
    writes = core_writes(level, config, header, image, 7)
    assert len(writes) == 8
    assert writes[0][0] == 0x1000_0003 + 3 * 0x10000 + 12 * 1000 + 32 * 3
    assert writes[0][1] == image[3, 6:30].tobytes()
    again = result_image(header, bytes(range(50)), 8, 8, 3)
    assert np.array_equal(image, again)
    assert not np.array_equal(image, result_image(header, bytes(range(1, 51)), 8, 8, 3))


def test_record_round_trip():
    bitmap = missing_bitmap(6, {0, 2, 5})
    assert bitmap == 0b011010
    data = encode_record(3, 0x1235, 1, 3, 6, bitmap, 0xDEAD_BEEF)
    fields = decode_record(data)
    assert (fields["frame"], fields["stream"], fields["buffer"], fields["reason"]) == (0x1235, 3, 1, 1)
    assert (fields["written"], fields["missing"], fields["expected"], fields["now"]) == (3, 3, 6, 0xDEAD_BEEF)
    assert fields["bitmap"] == bitmap
    assert len(data) == 160


# PREDICTOR
def small_fabric():
    config = three_by_two()
    config.ring_base = 0x8000_0000
    config.ring_log2 = 2
    model = FabricModel(streams_with(config, 2), accs=[AccConfig(affinity=1 << 3, cells=16)] * 8)
    checker = SurfaceChecker(model, model.log)
    checker.add_stream(2, config)
    return model, checker, config


def send(model, port, header, beats, cycle):
    payload = bytes((header.pack() + i) & 0xFF for i in range(16 * payload_beats(max(header.length, 1))))
    tile = model.ingress_header(port, header.pack(), payload, cycle)
    model.ingress_end(port, beats, cycle + beats)
    return tile


def dispatch_packet(tile, tag):
    word = (tile.header.pack() & ((1 << 88) - 1)) | tag << 88
    stream = three_by_two()
    _, _, width, height = stream.levels[0].core(tile.header.tile_x, tile.header.tile_y)
    word |= width << 104 | height << 116
    beats = payload_beats(tile.header.length)
    return word.to_bytes(16, "little") + tile.payload[:16 * beats]


def test_predictor_flow_and_record():
    model, checker, config = small_fabric()
    tiles = []
    for index, (level, x, y) in enumerate(config.tiles()):
        header = Header(stream=2, frame=9, tile_x=x, tile_y=y, model=3, length=40 + index)
        tiles.append(send(model, index % 2, header, 1 + payload_beats(header.length), 10 * index))
    bad = send(model, 0, Header(stream=2, frame=9, length=100, model=3), 3, 100)
    assert bad.outcome == "MALFORMED"
    assert model.counters["DROP_MALFORMED"] == 1 and model.counters["ADMIT_TILES0"] == 7

    for tag, tile in enumerate(tiles):
        assert model.dispatch(tag % 8, dispatch_packet(tile, tag), None, 1000 + tag) is tile
    assert not model.errors
    for tile in tiles:
        tile, verdict = model.result(tile.acc, tile.tag, 0)
        assert verdict == "ok"
        checker.expect_tile(tile)
    assert model.frames[2].frames[9].status == "closing"

    # a record burst with the right fields passes, a wrong count fails
    record = encode_record(2, 9, 0, 6, 6, 0, 5000)
    checker.aw(0x8000_0000, 4, 5, 1, 3, 0, 0, 0, 0, 5000)
    for beat in range(5):
        checker.w(record[32 * beat:32 * beat + 32], (1 << 32) - 1, beat == 4, 5001 + beat)
    checker.b(0, 5010)
    assert not model.errors
    assert model.release(2, 1) == [9]
    assert checker.unwritten()          # no surface byte was written in this test


def test_predictor_catches_wrong_dispatch():
    model, _, config = small_fabric()
    first = send(model, 0, Header(stream=2, frame=1, model=3, length=64), 5, 0)
    second = send(model, 0, Header(stream=2, frame=1, tile_x=1, model=3, length=64), 5, 10)
    model.dispatch(0, dispatch_packet(second, 1), None, 100)
    model.dispatch(0, dispatch_packet(first, 1), None, 101)
    assert any("still held" in text for text in model.errors)
    model.errors.clear()
    model.check_order()
    assert any("before tile 0 ahead of it" in text for text in model.errors)


def test_surface_checker_rules():
    model, checker, config = small_fabric()
    tile = send(model, 0, Header(stream=2, frame=0, model=3, length=64), 5, 0)
    model.dispatch(0, dispatch_packet(tile, 4), None, 50)
    tile, _ = model.result(0, 4, 0)
    checker.expect_tile(tile)
    address, data = tile.writes[0]
    aligned = address & ~31
    checker.aw(aligned, 1, 5, 1, 3, 0, 0, 0, 0, 60)
    first = bytearray(32)
    strobe = 0
    for offset in range(min(32 - (address - aligned), len(data))):
        first[address - aligned + offset] = data[offset]
        strobe |= 1 << (address - aligned + offset)
    checker.w(bytes(first), strobe, 0, 61)
    assert not model.errors
    checker.w(bytes(32), 1 << 31, 1, 62)
    assert any("no tile core" in text for text in model.errors)
    model.errors.clear()
    checker.aw(aligned + 1, 16, 5, 1, 3, 0, 0, 0, 0, 70)
    assert len(model.errors) == 2


def test_class_rule_counts_before_window():
    model, _, config = small_fabric()
    model.classes[0].limit = 1
    model.ledger = type(model.ledger)(model.classes)
    send(model, 0, Header(stream=2, frame=1, model=3, length=64), 5, 0)
    ahead = send(model, 0, Header(stream=2, frame=9, model=3, length=64), 5, 10)
    assert ahead.outcome == "DROP_CLASS_LIMIT"


# FAULTS
def test_timeout_holds_tag_until_result():
    model, _, config = small_fabric()
    tile = send(model, 0, Header(stream=2, frame=0, model=3, length=64), 5, 0)
    model.dispatch(0, dispatch_packet(tile, 7), None, 50)
    model.tile_timeout(tile)
    assert (tile.final, model.counters["TIMEOUT"], model.counters["MISSING"]) == ("missing", 1, 1)
    assert model.tags[7] is tile
    model.tile_missing(tile)
    assert model.counters["MISSING"] == 1 and 7 not in model.tags
    assert model.result(0, 7, 0)[1] == "stale"


def test_late_result_after_timeout_is_stale():
    model, _, config = small_fabric()
    tile = send(model, 0, Header(stream=2, frame=0, model=3, length=64), 5, 0)
    model.dispatch(0, dispatch_packet(tile, 7), None, 50)
    model.tile_timeout(tile)
    assert model.result(0, 7, 0)[1] == "stale"
    assert 7 not in model.tags and model.counters["STALE_RESULT"] == 1
    assert model.result(0, 7, 0)[1] == "stale" and model.counters["STALE_RESULT"] == 2


def test_cut_result_forbids_rows_and_unwrites():
    model, checker, config = small_fabric()
    tile = send(model, 0, Header(stream=2, frame=0, model=3, length=64), 5, 0)
    model.dispatch(0, dispatch_packet(tile, 4), None, 50)
    tile, verdict = model.result(0, 4, 0)
    checker.expect_tile(tile)
    assert verdict == "ok" and model.counters["WRITTEN"] == 1
    model.result_cut(tile, 1, checker)
    assert (model.counters["WRITTEN"], model.counters["MISSING"], tile.final) == (0, 1, "missing")
    assert tile.writes[0][0] in checker.expected
    assert tile.writes[1][0] not in checker.expected
    model.tile_timeout(tile)
    assert model.counters["TIMEOUT"] == 0


def test_timeout_in_progress_counts_once():
    model, checker, config = small_fabric()
    tile = send(model, 0, Header(stream=2, frame=0, model=3, length=64), 5, 0)
    model.dispatch(0, dispatch_packet(tile, 4), None, 50)
    model.result(0, 4, 0)
    model.tile_timeout(tile)
    model.tile_timeout(tile)
    assert (model.counters["WRITTEN"], model.counters["MISSING"], model.counters["TIMEOUT"]) == (0, 1, 1)


# WAITS AND DROPS
def test_port_waits_for_a_tag():
    model, _, _ = small_fabric()
    model.ledger.tags[1] = NUM_TAGS
    header = Header(stream=2, frame=4, model=3, length=64)
    tile = model.ingress_header(0, header.pack(), bytes(64), 10)
    assert tile.outcome == WAITING and model.waiting == [tile]
    model.release_tag(1)
    assert tile.outcome == ADMITTED and not model.waiting
    assert model.counters["ADMIT_TILES0"] == 1 and model.tags_held() == NUM_TAGS
    model.ingress_end(0, 5, 40)
    assert not model.errors

    early = model.ingress_header(1, Header(stream=2, frame=4, tile_x=1, model=3, length=64).pack(), bytes(64), 50)
    assert early.outcome == WAITING
    model.ingress_end(1, 5, 60)
    assert any("while no tag was free" in text for text in model.errors)


def closed_by_deadline(model, written, cycle):
    """Record of frame 9 of stream 2 closed at its deadline with the given tiles written."""
    state = model.frames[2].frames[9]
    bitmap = missing_bitmap(state.expected, {tile.index for tile in written})
    data = encode_record(2, 9, 1, len(written), state.expected, bitmap, cycle)
    return model.record(2, 0, data, cycle, None)


def test_closed_frame_drops_queued_heads():
    model, checker, config = small_fabric()
    config.budget = 100
    sent = send(model, 0, Header(stream=2, frame=9, model=3, length=64), 5, 0)
    queued = send(model, 1, Header(stream=2, frame=9, tile_x=1, model=3, length=200), 14, 0)
    model.dispatch(0, dispatch_packet(sent, 3), None, 20)
    tile, verdict = model.result(0, 3, 0)
    assert verdict == "ok"
    closed_by_deadline(model, [sent], 200)
    assert not model.errors
    assert queued.final == "missing" and queued.head_dropped and model.counters["MISSING"] == 1
    assert model.ledger.cells == [0] * 4 and model.tags_held() == 0

    # A head decided just before the close is sent after all, and its result is late
    assert model.dispatch(1, dispatch_packet(queued, 7), None, 210) is queued
    assert queued.final is None and model.counters["MISSING"] == 0
    assert model.result(1, 7, 0)[1] == "late"
    assert model.counters["MISSING"] == 1 and model.counters["LATE_RESULT"] == 1 and model.tags_held() == 0


def test_close_leaves_a_flushed_decision_to_the_flush():
    model, _, config = small_fabric()
    config.budget = 100
    queued = send(model, 1, Header(stream=2, frame=9, model=3, length=64), 5, 0)
    model.flush_requested(4, 30)
    closed_by_deadline(model, [], 200)
    assert queued.final is None
    assert model.declare_lost() == [queued] and model.counters["DISPATCH_TILES0"] == 1


def test_credit_limits_kept_until_flush():
    model = FabricModel(accs=[AccConfig(jobs=8, cells=256) for _ in range(NUM_ACCS)])
    model.accs[0].jobs = 3
    model.accs[0].cells = 5000
    assert model.credit_limits(0) == (8, 256)
    model.load_credits(0)
    assert model.credit_limits(0) == (3, 5000)
    assert model.credit_limits(1) == (8, 256)


def test_replay_orders():
    servers = [Server(jobs=1, service=100, estimates=[0] * 16)]
    arrivals = [Arrival("loose", 0, 1000, 0, 4), Arrival("tight", 0, 50, 0, 4)]
    admission = replay(arrivals, servers, ADMISSION_ORDER)
    slack = replay(arrivals, servers, SLACK_ORDER)
    assert admission == {"loose": (0, 0), "tight": (100, 0)}
    assert slack == {"tight": (0, 0), "loose": (100, 0)}
    assert [arrival.key for arrival in on_time(arrivals, servers, admission)] == ["loose"]
    assert len(on_time(arrivals, servers, slack)) == 2

    # A second slot on the same port waits for the first tile's beats
    servers = [Server(jobs=2, service=100, estimates=[0] * 16)]
    assert replay(arrivals, servers, SLACK_ORDER) == {"tight": (0, 0), "loose": (4, 0)}


def test_late_time_takes_smallest_enabled_estimate():
    config = three_by_two()
    config.budget = 3000
    accs = [AccConfig(estimates=[5000] * 16) for _ in range(8)]
    accs[7] = AccConfig(estimates=[100] * 16)
    accs[2] = AccConfig(enable=False, estimates=[1] * 16)
    model = FabricModel(streams_with(config, 2), accs=accs)
    tile = send(model, 0, Header(stream=2, frame=1, model=7, length=64), 5, 40)
    assert tile.outcome == ADMITTED
    assert model.late_time(tile) == 40 + 3000 - 100 and not model.late_at_admission(tile)

    # With every enabled estimate above the budget the tile is late once admitted, and a drop ends it
    accs[7].enable = False
    assert model.late_time(tile) == 40 + 3000 - 5000 and model.late_at_admission(tile)
    model.late_drop(tile)
    assert tile.final == "missing" and model.counters["LATE_DROP"] == 1 and model.counters["MISSING"] == 1
    assert model.tags_held() == 0


def test_late_result_cut_counts_once():
    model, _, config = small_fabric()
    config.budget = 100
    sent = send(model, 0, Header(stream=2, frame=9, model=3, length=64), 5, 0)
    model.dispatch(0, dispatch_packet(sent, 3), None, 20)
    closed_by_deadline(model, [], 200)
    assert model.result(0, 3, 0)[1] == "late"

    # A flush then cuts the discarded packet, which the late count already holds
    model.result_cut(sent, 2, SurfaceChecker(model, model.log))
    assert model.counters["LATE_RESULT"] == 1 and model.counters["MISSING"] == 1
    assert model.counters["FLUSH_RESULT"] == 0 and sent.result == "late"


def test_context_returns_with_a_tile_arriving():
    model, _, config = small_fabric()
    config.budget = 100
    header = Header(stream=2, frame=9, tile_x=1, model=3, length=200)
    arriving = model.ingress_header(0, header.pack(), bytes(16 * payload_beats(200)), 0)
    model.frames[2].open([10, 11, 12], config.expected_tiles(), 0)
    closed_by_deadline(model, [], 200)
    assert model.release(2, 1) == [9]

    # Frame 13 takes context 1 and the late tlast of frame 9 is dropped by its own frame
    reopened = send(model, 1, Header(stream=2, frame=13, model=3, length=64), 5, 300)
    assert reopened.outcome == ADMITTED and model.frames[2].held == [10, 11, 12, 13]
    model.ingress_end(0, 1 + payload_beats(200), 310)
    assert arriving.head_dropped and arriving.final == "missing"
    assert model.frames[2].frames[13].written == set() and model.counters["MISSING"] == 1


def test_result_after_frame_number_reopens():
    model, _, config = small_fabric()
    config.budget = 100
    held = send(model, 0, Header(stream=2, frame=9, model=3, length=64), 5, 0)
    model.dispatch(0, dispatch_packet(held, 3), None, 20)
    closed_by_deadline(model, [], 200)
    assert model.release(2, 1) == [9]

    # The stream is enabled again and frame 9 opens anew, so the held result belongs to the closed frame
    model.frames[2].enable()
    again = send(model, 1, Header(stream=2, frame=9, tile_x=2, tile_y=1, model=3, length=64), 5, 300)
    assert again.outcome == ADMITTED and model.frames[2].held == [9]
    assert model.result(0, 3, 0)[1] == "late"
    assert model.counters["LATE_RESULT"] == 1 and model.counters["MISSING"] == 1
    assert model.frames[2].frames[9].written == set() and model.frame_of(again) is not model.frame_of(held)
