"""The fabric's scheduler decisions, judged from its head file and commit bus by the scheduler bench's legal set."""

import sys
from dataclasses import dataclass
from pathlib import Path

import cocotb
from cocotb.triggers import ReadOnly, RisingEdge

# The standard library has a module named sched, so the bench's folder goes on the path
sys.path.insert(0, str(Path(__file__).resolve().parent.parent / "unit" / "sched"))

from sched_model import (  # noqa: E402
    COMMIT_CYCLE,
    NUM_CONTEXTS,
    VIEW_CYCLE,
    AccState,
    Commit,
    Config,
    Deficits,
    LegalSet,
    ModelError,
    Snapshot,
    Tile,
)
from ytd_fields import HEAD, NUM_ACCS, NUM_STREAMS, field as bits_of, unpack_array

JOB_COUNT_W = 5
CELL_COUNT_W = 15


@dataclass
class Verdict:
    """One decision of the fabric: what the specification allowed and what was committed."""

    turn: int
    acc: int
    view: Snapshot                                  # heads and state read by the decision
    ranked: dict
    outcomes: list                                  # (served class, (stream, tag) or None, kind) per deficit state
    committed: tuple = None
    fault: str = ""

    @property
    def commit(self):
        return self.turn + COMMIT_CYCLE


class RecordingLegalSet(LegalSet):
    """The legal set, keeping every decision and carrying on from the fabric's choice after a fault."""

    def __init__(self):
        super().__init__()
        self.verdicts = []
        self.faults = []

    def match(self, decision, commit, outcomes):
        legal = [(served, None if tile is None else (tile.stream, tile.tag), kind)
                 for _, tile, _, _, served, kind in outcomes.values()]
        committed = None if commit is None or commit.drop else (commit.stream, commit.tag)
        verdict = Verdict(decision.turn, decision.acc, self.history[decision.turn + VIEW_CYCLE], decision.ranked,
                          legal, committed)
        self.verdicts.append(verdict)
        try:
            super().match(decision, commit, outcomes)
        except ModelError as error:
            verdict.fault = str(error)
            self.faults.append(verdict)
            self.follow(commit, outcomes)

    def follow(self, commit, outcomes):
        """Deficits as the fabric's commit leaves them, so that later decisions are judged on their own."""
        states = set()
        for state, (successor, tile, _, _, served, _) in outcomes.items():
            values = successor.values
            if tile is not None:
                values = tuple(value + tile.cells if index == served else value for index, value in enumerate(values))
            last = state.last
            if commit is not None and not commit.drop:
                values = tuple(value - commit.cells if index == commit.tile_class else value
                               for index, value in enumerate(values))
                last = commit.tile_class
            states.add(Deficits(values, last))
        self.states = states


class DecisionMonitor:
    """Samples the scheduler's inputs and commits inside the fabric every cycle from the end of a reset."""

    def __init__(self, env):
        self.env = env
        self.legal = RecordingLegalSet()
        self.errors = []
        self.cycles = 0
        self.heads = (None,) * NUM_STREAMS
        self.head_word = None
        self.task = None

    def start(self):
        self.task = cocotb.start_soon(self.run())

    def stop(self):
        if self.task is not None:
            self.task.cancel()

    def config(self):
        model = self.env.model
        return Config(
            enable=tuple(int(acc.enable) for acc in model.accs),
            affinity=tuple(acc.affinity for acc in model.accs),
            acc_cells=tuple(acc.cells for acc in model.accs),
            estimate=tuple(tuple(acc.estimates) for acc in model.accs),
            weight=tuple(config.weight for config in model.classes),
            late_drop=tuple(int(stream.late_drop) for stream in model.streams),
        )

    def read_heads(self, word):
        if word == self.head_word:
            return self.heads
        heads = []
        for stream, fields in enumerate(unpack_array(HEAD, word, NUM_STREAMS)):
            if not fields["valid"]:
                heads.append(None)
                continue
            heads.append(Tile(uid=(stream, fields["tag"], fields["admit_time"]), stream=stream, tag=fields["tag"],
                              cells=fields["cells"], model=fields["model"], tile_class=fields["tile_class"],
                              frame_seq=fields["frame_seq"], deadline=fields["deadline"],
                              late_time=fields["late_time"], head_cell=fields["head_cell"],
                              admit_time=fields["admit_time"]))
        self.head_word = word
        self.heads = tuple(heads)
        return self.heads

    async def run(self):
        dut = cocotb.top
        top = dut.u_top
        head_file, commit_bus, acc_status = top.head_file, top.commit, top.acc_status
        closed_handle, now_handle = top.status.frame_closed, top.cfg.now
        window_handle = top.status.window_seq
        while True:
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.rst_n.value == 1:
                break
        config = None
        while True:
            cycle = self.env.cycle()
            if config is None or self.cycles % 256 == 0:
                config = self.config()
            closed_word = int(closed_handle.value)
            closed = frozenset(context for context in range(NUM_CONTEXTS) if closed_word >> context & 1)
            window_word = int(window_handle.value)
            window_seq = tuple(bits_of(window_word, stream, 32) for stream in range(NUM_STREAMS))
            job_credits, cell_credits = int(acc_status.job_credits.value), int(acc_status.cell_credits.value)
            queue_room, flushing = int(acc_status.queue_room.value), int(acc_status.flushing.value)
            slot_free = int(acc_status.slot_free.value)
            accs = tuple(AccState(job_credits=bits_of(job_credits, acc, JOB_COUNT_W),
                                  cell_credits=bits_of(cell_credits, acc, CELL_COUNT_W),
                                  queue_room=bool(queue_room >> acc & 1), flushing=bool(flushing >> acc & 1),
                                  slot_free=bool(slot_free >> acc & 1)) for acc in range(NUM_ACCS))
            queued = int(head_file.queued.value)
            snapshot = Snapshot(cycle=cycle, now=int(now_handle.value), heads=self.read_heads(int(head_file.head.value)),
                                queued=tuple(bool(queued >> stream & 1) for stream in range(NUM_STREAMS)),
                                config=config, closed=closed, window_seq=window_seq,
                                drop_room=bool(head_file.drop_room.value), accs=accs)
            commit = None
            if commit_bus.valid.value == 1:
                commit = Commit(cycle=cycle, drop=bool(commit_bus.drop.value), late=bool(commit_bus.late.value),
                                acc=int(commit_bus.acc.value), stream=int(commit_bus.stream.value),
                                tag=int(commit_bus.tag.value), head_cell=int(commit_bus.head_cell.value),
                                cells=int(commit_bus.cells.value), tile_class=int(commit_bus.tile_class.value))
            try:
                self.legal.observe(snapshot, commit)
            except ModelError as error:
                self.errors.append(str(error))
            self.cycles += 1
            await RisingEdge(dut.clk)
            await ReadOnly()

    # JUDGING A MISS
    def judge(self, stream, tag, ready, latest):
        """Why each decision that could have presented the tile by its latest start did not take it.

        Returns the reasons with their counts, the decisions among them that broke the specification,
        the first view in which the tile was its stream's head and the cycle of the commit that took it,
        each None where no such decision came before the latest start."""
        key = (stream, tag)
        reasons = {}
        faults = []
        head_at = committed_at = None
        for verdict in self.legal.verdicts:
            if verdict.view.cycle < ready or verdict.commit > latest:
                continue
            if verdict.fault:
                faults.append(verdict)
            reason = self.reason(verdict, key)
            if reason != "behind a tile of its stream" and head_at is None:
                head_at = verdict.view.cycle
            if reason == "committed":
                committed_at = verdict.commit
            reasons[reason] = reasons.get(reason, 0) + 1
        return reasons, faults, head_at, committed_at

    def reason(self, verdict, key):
        stream, tag = key
        head = verdict.view.heads[stream]
        if head is None or head.tag != tag:
            return "behind a tile of its stream"
        if not verdict.view.eligible(head, verdict.acc):
            return "not eligible"
        place = {(tile.stream, tile.tag): (index, rank) for index, ranked in verdict.ranked.items()
                 for rank, tile in enumerate(ranked)}
        if key not in place:
            return "two heads of its class with less slack"
        tile_class, rank = place[key]
        if any(outcome == key for _, outcome, _ in verdict.outcomes):
            return "committed" if verdict.committed == key else "another legal outcome taken"
        if all(served != tile_class for served, _, _ in verdict.outcomes):
            return "another class served"
        if any(outcome is not None for served, outcome, _ in verdict.outcomes if served == tile_class):
            return "winner of its class had less slack" if rank else "winner gone at its checks, runner-up taken"
        return "decision of its class ended without a dispatch"
