from collections import Counter
from dataclasses import dataclass, field

from ytd_fields import NUM_ACCS, NUM_CLASSES, NUM_STREAMS

NUM_MODELS = 16
NUM_CONTEXTS = 128
CONTEXTS_PER_STREAM = 4
TIME_MASK = (1 << 32) - 1
SEQ_MASK = (1 << 32) - 1
TIME_MIN = -(1 << 31)
TIME_MAX = (1 << 31) - 1
CEILING_MARGIN = 128
RESET_LAST_CLASS = NUM_CLASSES - 1  # class of the last dispatch after reset, so class 0 comes first

# DECISION CYCLES, FROM THE TURN
VIEW_CYCLE = 1
CHECK_CYCLE = 8
END_CYCLE = 9
COMMIT_CYCLE = 10

# The update at the end of a cycle takes its quanta and ceilings from CLASS_WEIGHT two cycles before
WEIGHT_DELAY = 2

# Register writes reach every decision made this many cycles after the access
DECISION_WINDOW = 16

# A drop on the commit bus in cycle c is decided from the heads of c - 3 and checked against those of c - 2
DROP_DECIDE_CYCLES = 3
DROP_CHECK_CYCLES = 2

HISTORY_CYCLES = max(DECISION_WINDOW, COMMIT_CYCLE) + 2


def signed32(value):
    value &= TIME_MASK
    return value - (1 << 32) if value & (1 << 31) else value


def slack(deadline, now, estimate):
    return max(TIME_MIN, min(TIME_MAX, signed32(deadline - now) - estimate))


def is_late(now, late_time):
    return signed32(now - late_time) > 0


@dataclass(frozen=True)
class Tile:
    uid: int
    stream: int
    tag: int
    cells: int
    model: int
    tile_class: int
    frame_seq: int
    deadline: int
    late_time: int
    head_cell: int
    admit_time: int = 0

    @property
    def context(self):
        return self.stream * CONTEXTS_PER_STREAM + self.frame_seq % CONTEXTS_PER_STREAM

    def head_fields(self):
        return {
            "valid": 1,
            "tag": self.tag,
            "head_cell": self.head_cell,
            "cells": self.cells,
            "model": self.model,
            "tile_class": self.tile_class,
            "frame_seq": self.frame_seq & SEQ_MASK,
            "deadline": self.deadline & TIME_MASK,
            "late_time": self.late_time & TIME_MASK,
            "admit_time": self.admit_time & TIME_MASK,
        }


@dataclass(frozen=True)
class Config:
    enable: tuple = (1,) * NUM_ACCS
    affinity: tuple = ((1 << NUM_MODELS) - 1,) * NUM_ACCS
    acc_cells: tuple = (1024,) * NUM_ACCS
    estimate: tuple = ((0,) * NUM_MODELS,) * NUM_ACCS
    weight: tuple = (16,) * NUM_CLASSES
    late_drop: tuple = (0,) * NUM_STREAMS

    def min_estimate(self, model):
        values = [self.estimate[acc][model] for acc in range(NUM_ACCS) if self.enable[acc]]
        return min(values) if values else (1 << 24) - 1


@dataclass(frozen=True)
class AccState:
    job_credits: int
    cell_credits: int
    queue_room: bool
    flushing: bool
    slot_free: bool


@dataclass
class Snapshot:
    """The scheduler's inputs in one cycle."""

    cycle: int
    now: int
    heads: tuple
    queued: tuple
    config: Config
    closed: frozenset
    drop_room: bool
    accs: tuple
    backlog: frozenset = frozenset()
    window_seq: tuple = (0,) * NUM_STREAMS

    def frame_closed(self, tile):
        """Closed context, or a sequence number outside its stream's window, which a frame leaves once returned."""
        offset = (tile.frame_seq - self.window_seq[tile.stream]) & SEQ_MASK
        return tile.context in self.closed or offset >= CONTEXTS_PER_STREAM

    def droppable(self, tile):
        if self.frame_closed(tile):
            return True
        return bool(self.config.late_drop[tile.stream]) and is_late(self.now, tile.late_time)

    def eligible(self, tile, acc):
        return ((self.config.affinity[acc] >> tile.model) & 1 and self.config.acc_cells[acc] >= tile.cells
                and not self.droppable(tile))

    def can_turn(self, acc):
        state = self.accs[acc]
        return (bool(self.config.enable[acc]) and not state.flushing and state.job_credits >= 1
                and state.slot_free and state.queue_room)

    def holds(self, tile):
        head = self.heads[tile.stream]
        return head is not None and head.tag == tile.tag

    def ranking(self, acc, taken=None):
        """Eligible heads of each class on one accelerator, least slack first, ties to the lower stream."""
        keyed = {}
        for tile in self.heads:
            if tile is None or tile is taken or not self.eligible(tile, acc):
                continue
            key = (slack(tile.deadline, self.now, self.config.estimate[acc][tile.model]), tile.stream)
            keyed.setdefault(tile.tile_class, []).append((key, tile))
        return {index: tuple(tile for _, tile in sorted(entries, key=lambda entry: entry[0])[:2])
                for index, entries in keyed.items()}


@dataclass(frozen=True)
class Deficits:
    values: tuple
    last: int


@dataclass
class Commit:
    cycle: int
    drop: bool
    late: bool
    acc: int
    stream: int
    tag: int
    head_cell: int
    cells: int
    tile_class: int

    def takes(self, tile):
        return self.stream == tile.stream and self.tag == tile.tag


@dataclass
class Decision:
    acc: int
    turn: int
    ranked: dict = field(default_factory=dict)

    @property
    def eligible(self):
        return frozenset(self.ranked)


class ModelError(AssertionError):
    pass


# DEFICIT STEPS
def ceiling(weight):
    return weight + CEILING_MARGIN


def settle(values, weights, backlog):
    """Classes with no quantum and no charge: positive deficits of idle classes cleared, the rest bounded."""
    return tuple(min(value, ceiling(weights[index])) if index in backlog else min(value, 0)
                 for index, value in enumerate(values))


def add_quanta(values, weights, backlog):
    return tuple(min(value + weights[index], ceiling(weights[index])) if index in backlog else min(value, 0)
                 for index, value in enumerate(values))


def pick_class(values, last, classes):
    for step in range(1, NUM_CLASSES + 1):
        index = (last + step) % NUM_CLASSES
        if index in classes and values[index] > 0:
            return index
    return None


def describe(tile):
    return f"stream {tile.stream} tag {tile.tag} (class {tile.tile_class}, {tile.cells} cells)"


class LegalSet:
    """The specification's scheduler, run turn by turn from the inputs and the commit bus."""

    def __init__(self):
        self.history = {}
        self.bus = {}
        self.states = {Deficits((0,) * NUM_CLASSES, RESET_LAST_CLASS)}
        self.next_acc = 0
        self.ready_at = [0] * NUM_ACCS
        self.decisions = {}
        self.last_class = [0] * NUM_STREAMS
        self.checked_dispatches = 0
        self.checked_drops = 0
        self.turns = 0
        self.additions = 0
        self.outcomes = Counter()
        self.trace = None

    def observe(self, snapshot, commit):
        """One cycle: the deficit update of the cycle before, the commit, then this cycle's view and turn."""
        cycle = snapshot.cycle
        snapshot.backlog = self.backlog(snapshot)
        self.history[cycle] = snapshot
        self.bus[cycle] = commit

        if commit is not None:
            self.check_head(commit, snapshot)
        if cycle - 1 in self.history:
            self.update(cycle - 1, commit)
        if commit is not None and commit.drop:
            self.check_drop(commit, snapshot)

        self.read_view(snapshot, commit)
        self.give_turn(snapshot)

        for old in [key for key in self.history if key < cycle - HISTORY_CYCLES]:
            del self.history[old]
            del self.bus[old]

    # BACKLOGGED CLASSES
    def backlog(self, snapshot):
        classes = set()
        for stream, head in enumerate(snapshot.heads):
            if head is not None:
                self.last_class[stream] = head.tile_class
            if snapshot.queued[stream]:
                classes.add(self.last_class[stream])
        return frozenset(classes)

    # TURNS AND VIEWS
    def give_turn(self, snapshot):
        cycle = snapshot.cycle
        for step in range(NUM_ACCS):
            acc = (self.next_acc + step) % NUM_ACCS
            if self.ready_at[acc] <= cycle and snapshot.can_turn(acc):
                self.ready_at[acc] = cycle + COMMIT_CYCLE
                self.next_acc = (acc + 1) % NUM_ACCS
                self.decisions[cycle + END_CYCLE] = Decision(acc, cycle)
                self.turns += 1
                return

    def read_view(self, snapshot, commit):
        decision = self.decisions.get(snapshot.cycle - VIEW_CYCLE + END_CYCLE)
        if decision is None:
            return
        taken = snapshot.heads[commit.stream] if commit is not None else None
        decision.ranked = snapshot.ranking(decision.acc, taken)

    # DEFICIT UPDATE
    def update(self, cycle, commit):
        """The update at the end of a cycle, checked against the commit on the bus in the cycle after."""
        first = min(self.history)
        weights = self.history[max(first, cycle - WEIGHT_DELAY)].config.weight
        backlog = self.history[cycle - 1].backlog if cycle - 1 in self.history else frozenset()
        decision = self.decisions.pop(cycle, None)
        if decision is None:
            self.states = {Deficits(settle(state.values, weights, backlog), state.last) for state in self.states}
            if commit is not None and not commit.drop:
                raise ModelError(f"cycle {commit.cycle}: dispatch of {self.committed(commit)} to accelerator "
                                 f"{commit.acc}, but no turn ended in the cycle before")
            return

        backlog = backlog | decision.eligible
        choices = self.candidates(decision, commit)
        outcomes = {}
        for state in self.states:
            values = state.values
            added = not any(values[index] > 0 for index in decision.eligible)
            if added:
                values = add_quanta(values, weights, backlog)
            else:
                values = settle(values, weights, backlog)
            served = pick_class(values, state.last, decision.eligible)
            tile, kind, reason = choices.get(served,
                                             (None, "no class", "no eligible class with a positive deficit"))
            if tile is not None:
                values = tuple(value - tile.cells if index == served else value
                               for index, value in enumerate(values))
                successor = Deficits(values, served)
            else:
                successor = Deficits(values, state.last)
            outcomes[state] = (successor, tile, reason, added, served, kind)

        self.match(decision, commit, outcomes)

    def candidates(self, decision, commit):
        """The tile each eligible class would dispatch, or the reason it would dispatch nothing."""
        turn = decision.turn
        acc = decision.acc
        checked = self.history[turn + CHECK_CYCLE]
        before_check = self.history[turn + CHECK_CYCLE - 1]
        ending = self.history[turn + END_CYCLE]
        credits = checked.accs[acc].cell_credits
        bus_checked = self.bus[turn + CHECK_CYCLE]
        bus_ending = self.bus[turn + END_CYCLE]

        def passes(tile):
            return (checked.holds(tile) and not before_check.droppable(tile) and not checked.droppable(tile)
                    and not any(bus is not None and bus.takes(tile) for bus in (bus_checked, bus_ending)))

        choices = {}
        for index, ranked in decision.ranked.items():
            passing = [candidate for candidate in ranked if passes(candidate)]
            tile = passing[0] if passing else None
            kind = "winner" if tile is ranked[0] else "runner-up"
            reason = None
            if tile is None:
                kind = "candidates gone"
                reason = f"class {index}: winner and runner-up gone or to be dropped"
            elif tile.cells > credits:
                kind = "held for cell credits"
                reason = f"class {index}: {describe(tile)} needs more than the {credits} cell credits"
            elif not ending.can_turn(acc) or any(self.history[turn + step].accs[acc].flushing
                                                 for step in range(1, END_CYCLE)):
                kind = "turn lost"
                reason = f"class {index}: accelerator {acc} can no longer take a turn"
            elif commit is not None and commit.drop:
                kind = "drop on the bus"
                reason = f"class {index}: a drop on the bus"
            choices[index] = (None if reason else tile, kind, reason)
        return choices

    def match(self, decision, commit, outcomes):
        turn = decision.turn
        late_seen = self.history[turn + CHECK_CYCLE - 1]
        kept = {}
        for state, (successor, tile, _, added, _, kind) in outcomes.items():
            if commit is None or commit.drop:
                fits = tile is None
            else:
                fits = (tile is not None and commit.takes(tile) and commit.acc == decision.acc
                        and commit.late == is_late(late_seen.now, tile.late_time))
            if fits:
                kept[successor] = (added, kind)
        if kept:
            self.states = set(kept)
            added, kind = next(iter(kept.values()))
            self.additions += added
            self.outcomes[kind] += 1
            if commit is not None and not commit.drop:
                self.checked_dispatches += 1
            if self.trace:
                self.trace(f"turn {turn} accelerator {decision.acc}: eligible {sorted(decision.eligible)}, "
                           f"deficits {sorted((state.values, state.last) for state in self.states)}")
            return

        seen = "nothing" if commit is None else (
            f"a drop" if commit.drop else
            f"dispatch of {self.committed(commit)} to accelerator {commit.acc}, late {int(commit.late)}")
        expected = []
        for state, (_, tile, reason, added, served, _) in outcomes.items():
            outcome = (f"dispatch of {describe(tile)}, late {int(is_late(late_seen.now, tile.late_time))}"
                       if tile is not None else f"nothing ({reason})")
            expected.append(f"from deficits {list(state.values)} after class {state.last}"
                            f"{', quanta added' if added else ''}, class {served}: {outcome}")
        winners = {index: [describe(tile) for tile in ranked] for index, ranked in sorted(decision.ranked.items())}
        raise ModelError(f"cycle {turn + COMMIT_CYCLE}: the turn of accelerator {decision.acc} at cycle {turn} "
                         f"committed {seen}. The legal outcome is {'; or '.join(expected)}. "
                         f"Winners and runners-up at cycle {turn + VIEW_CYCLE}: {winners}")

    # COMMIT CHECKS
    def committed(self, commit):
        return f"stream {commit.stream} tag {commit.tag} (class {commit.tile_class}, {commit.cells} cells)"

    def check_head(self, commit, snapshot):
        tile = snapshot.heads[commit.stream]
        if tile is None or tile.tag != commit.tag:
            raise ModelError(f"cycle {commit.cycle}: commit of stream {commit.stream} tag {commit.tag} "
                             f"but the head is {'empty' if tile is None else f'tag {tile.tag}'}")
        for name in ("head_cell", "cells", "tile_class"):
            if getattr(commit, name) != getattr(tile, name):
                raise ModelError(f"cycle {commit.cycle}: commit {name} {getattr(commit, name)} "
                                 f"differs from the head's {getattr(tile, name)}")

    def check_drop(self, commit, snapshot):
        tile = snapshot.heads[commit.stream]
        where = f"cycle {commit.cycle}: drop of {describe(tile)}"
        if not snapshot.drop_room:
            raise ModelError(f"{where} while drop_room is low")
        for before in (DROP_DECIDE_CYCLES, DROP_CHECK_CYCLES):
            seen = self.history.get(commit.cycle - before)
            if seen is None:
                continue
            if seen.heads[commit.stream] is not tile:
                raise ModelError(f"{where}, which was not the head {before} cycles before")
            if not seen.droppable(tile):
                raise ModelError(f"{where}, which was neither late under LATE_DROP nor of a closed frame "
                                 f"{before} cycles before")
        late_seen = self.history.get(commit.cycle - DROP_CHECK_CYCLES)
        if late_seen is not None and commit.late != is_late(late_seen.now, tile.late_time):
            raise ModelError(f"{where} with late {int(commit.late)}, but the head was "
                             f"{'' if is_late(late_seen.now, tile.late_time) else 'not '}late two cycles before")
        self.checked_drops += 1
