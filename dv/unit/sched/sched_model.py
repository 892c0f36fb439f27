from collections import deque
from dataclasses import dataclass, field, replace

from ytd_fields import NUM_ACCS, NUM_CLASSES, NUM_STREAMS

NUM_MODELS = 16
NUM_CONTEXTS = 128
TIME_MASK = (1 << 32) - 1
TIME_MIN = -(1 << 31)
TIME_MAX = (1 << 31) - 1
SATURATION_MARGIN = 128

# Decisions made 16 or more cycles after a change see it, so a commit may rest on any state of
# the 16 cycles before it as well as its own.
DECISION_WINDOW = 16

# A flush starts up to four cycles after its cause, and a commit in those cycles may land.
FLUSH_START_SLACK = 4

# Snapshots kept for the decisions that ended without a commit since the last one
HISTORY_LIMIT = 256

# Hidden decisions that add quanta without a commit, searched between two commits
HIDDEN_ROUND_LIMIT = 64
STATE_LIMIT = 64
FRONTIER_LIMIT = 16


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
    context: int
    deadline: int
    late_time: int
    head_cell: int
    admit_time: int = 0

    def head_fields(self):
        return {
            "valid": 1,
            "tag": self.tag,
            "head_cell": self.head_cell,
            "cells": self.cells,
            "model": self.model,
            "tile_class": self.tile_class,
            "frame_context": self.context,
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


@dataclass
class Snapshot:
    cycle: int
    now: int
    heads: tuple
    queued_classes: frozenset
    config: Config
    closed: frozenset
    drop_room: bool

    def droppable(self, tile):
        if tile.context in self.closed:
            return True
        return bool(self.config.late_drop[tile.stream]) and is_late(self.now, tile.late_time)

    def eligible(self, tile, acc):
        return ((self.config.affinity[acc] >> tile.model) & 1 and self.config.acc_cells[acc] >= tile.cells
                and not self.droppable(tile))

    def eligible_classes(self, acc):
        return self.view(acc)[0]

    def view(self, acc):
        """Eligible classes and each class's least-slack head on one accelerator."""
        cache = self.__dict__.setdefault("_views", {})
        if acc not in cache:
            best = {}
            for tile in self.heads:
                if tile is None or not self.eligible(tile, acc):
                    continue
                key = (slack(tile.deadline, self.now, self.config.estimate[acc][tile.model]), tile.stream)
                if tile.tile_class not in best or key < best[tile.tile_class][0]:
                    best[tile.tile_class] = (key, tile)
            cache[acc] = (frozenset(best), {index: entry[1] for index, entry in best.items()})
        return cache[acc]

    def least_slack(self, tile_class, acc):
        return self.view(acc)[1].get(tile_class)

    def head_classes(self):
        return frozenset(tile.tile_class for tile in self.heads if tile is not None)


@dataclass
class AccState:
    job_credits: int
    cell_credits: int
    queue_room: bool
    flushing: bool
    slot_free: bool
    flush_rise: int = -(1 << 30)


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


class ModelError(AssertionError):
    pass


class OrderError(ModelError):
    """A legal head and accelerator, but not the class or the stream that the deficits and slacks give."""


def add_quanta(values, weights, classes):
    return tuple(min(value + weights[index], weights[index] + SATURATION_MARGIN) if index in classes else value
                 for index, value in enumerate(values))


def pick_class(values, last, classes):
    for step in range(1, NUM_CLASSES + 1):
        index = (last + step) % NUM_CLASSES
        if index in classes and values[index] > 0:
            return index
    return None


def clear_empty(values, queued):
    return tuple(0 if value > 0 and index not in queued else value for index, value in enumerate(values))


def trim_by_cost(costs, limit=STATE_LIMIT):
    """Keep the states that assume the fewest hidden quantum additions, then the nearest the plain reading."""
    ranked = sorted(costs, key=lambda state: (costs[state], sum(abs(value) for value in state.values), state.values,
                                              state.last))
    return set(ranked[:limit])


def trim(states, limit=STATE_LIMIT):
    """Keep the states nearest the plain reading, so the set stays small."""
    if len(states) <= limit:
        return states
    return set(sorted(states, key=lambda state: (sum(abs(value) for value in state.values), state.values,
                                                 state.last))[:limit])


@dataclass
class LegalSet:
    """Commits against the set of outcomes the specification allows at each decision."""

    history: deque = field(default_factory=lambda: deque(maxlen=HISTORY_LIMIT))
    states: set = field(default_factory=lambda: {Deficits((0,) * NUM_CLASSES, last) for last in range(NUM_CLASSES)})
    taken: set = field(default_factory=set)
    droppable_since: dict = field(default_factory=dict)
    last_commit_cycle: int = 0

    def record(self, snapshot):
        self.history.append(snapshot)

        # A class with no head in view may have its positive deficit cleared from here on
        shown = snapshot.head_classes()
        cleared = {Deficits(clear_empty(state.values, shown), state.last) for state in self.states}
        if not cleared <= self.states:
            self.states = trim(self.states | cleared)
        for tile in snapshot.heads:
            if tile is None:
                continue
            if snapshot.droppable(tile):
                self.droppable_since.setdefault(tile.uid, snapshot.cycle)
            else:
                self.droppable_since.pop(tile.uid, None)

    def window(self):
        return list(self.history)[-(DECISION_WINDOW + 1):]

    def hidden_window(self):
        """Snapshots that a decision ending after the last commit may rest on."""
        first = self.last_commit_cycle - DECISION_WINDOW
        return [snapshot for snapshot in self.history if snapshot.cycle >= first] or self.window()

    # HIDDEN DECISIONS
    def hidden_views(self):
        """Eligible class sets of every enabled accelerator in the window, with the weights in force."""
        views = set()
        for snapshot in self.hidden_window():
            for acc in range(NUM_ACCS):
                if snapshot.config.enable[acc]:
                    views.add((snapshot.eligible_classes(acc), snapshot.config.weight))
        return views

    def expand(self):
        """States reachable by decisions that changed the deficits and committed nothing, each with
        the number of such additions it assumes.

        A decision adds the quanta without a commit only where no eligible class holds a positive
        deficit, for instance a turn held for a large tile.
        """
        queued_sets = set()
        for snapshot in self.hidden_window():
            queued_sets.add(snapshot.queued_classes)
            queued_sets.add(snapshot.head_classes())
        views = self.hidden_views()
        frontier = set()
        for state in self.states:
            frontier.add(state)
            for queued in queued_sets:
                frontier.add(Deficits(clear_empty(state.values, queued), state.last))
        # At most one addition per decision and one decision per cycle
        rounds = min(HIDDEN_ROUND_LIMIT, self.history[-1].cycle - self.last_commit_cycle + DECISION_WINDOW)
        reached = dict.fromkeys(frontier, 0)
        for additions in range(1, rounds + 1):
            following = set()
            for state in frontier:
                weights = {weight for classes, weight in views
                           if all(state.values[index] <= 0 for index in classes)}
                for weight in weights:
                    for queued in queued_sets:
                        successor = Deficits(add_quanta(state.values, weight, queued), state.last)
                        if successor not in reached:
                            following.add(successor)
            if not following:
                break
            frontier = trim(following, FRONTIER_LIMIT)
            for state in frontier:
                reached.setdefault(state, additions)
        return reached

    # DISPATCH DECISION
    def decision_views(self, acc):
        views = {}
        for snapshot in self.window():
            classes, winners = snapshot.view(acc)
            for queued in (snapshot.queued_classes, snapshot.head_classes()):
                key = (classes, tuple(sorted((index, tile.uid) for index, tile in winners.items())),
                       snapshot.config.weight, queued)
                views.setdefault(key, (classes, winners, snapshot.config.weight, queued, snapshot.cycle))
        return list(views.values())

    # COMMIT CHECKS
    def check(self, commit, heads_now, acc_states, drop_room, now):
        tile = heads_now[commit.stream]
        if tile is None or tile.tag != commit.tag:
            raise ModelError(f"cycle {commit.cycle}: commit of stream {commit.stream} tag {commit.tag} "
                             f"but the head is {'empty' if tile is None else f'tag {tile.tag}'}")
        if tile.uid in self.taken:
            raise ModelError(f"cycle {commit.cycle}: tag {commit.tag} of stream {commit.stream} committed twice")
        for name in ("head_cell", "cells", "tile_class"):
            if getattr(commit, name) != getattr(tile, name):
                raise ModelError(f"cycle {commit.cycle}: commit {name} {getattr(commit, name)} "
                                 f"differs from the head's {getattr(tile, name)}")
        if commit.drop:
            self.check_drop(commit, tile, drop_room)
        else:
            self.check_dispatch(commit, tile, acc_states[commit.acc], now)
        self.taken.add(tile.uid)
        self.droppable_since.pop(tile.uid, None)
        self.last_commit_cycle = commit.cycle

    def hide(self, stream):
        """A taken head is gone for every later decision, and those already in flight take the runner-up of its class."""
        tile = self.history[-1].heads[stream]
        for index, snapshot in enumerate(self.history):
            if snapshot.heads[stream] is tile:
                heads = list(snapshot.heads)
                heads[stream] = None
                self.history[index] = replace(snapshot, heads=tuple(heads))

    def check_drop(self, commit, tile, drop_room):
        if not drop_room:
            raise ModelError(f"cycle {commit.cycle}: drop of stream {commit.stream} while drop_room is low")
        if not any(snapshot.droppable(tile) for snapshot in self.window()):
            raise ModelError(f"cycle {commit.cycle}: drop of stream {commit.stream} tag {commit.tag}, "
                             f"which is neither late under LATE_DROP nor of a closed frame in the window")

    def check_dispatch(self, commit, tile, acc_state, now):
        acc = commit.acc
        where = f"cycle {commit.cycle}: dispatch of stream {commit.stream} tag {commit.tag} to accelerator {acc}"
        if acc_state.flushing:
            # Credits read zero from the flush start, and a commit just after it ends missing
            if commit.cycle - acc_state.flush_rise > FLUSH_START_SLACK:
                raise ModelError(f"{where} during its flush")
        elif acc_state.job_credits < 1:
            raise ModelError(f"{where} without a job credit")
        elif not acc_state.slot_free:
            raise ModelError(f"{where} without a free job slot")
        elif not acc_state.queue_room:
            raise ModelError(f"{where} without queue room")
        elif acc_state.cell_credits < tile.cells:
            raise ModelError(f"{where} needs {tile.cells} cells, credits hold {acc_state.cell_credits}")
        window = self.window()
        if not any(snapshot.config.enable[acc] for snapshot in window):
            raise ModelError(f"{where}, which is disabled")
        lateness = {is_late(snapshot.now, tile.late_time) for snapshot in window}
        if commit.late not in lateness:
            raise ModelError(f"{where} with late={int(commit.late)}, late time {tile.late_time}, now {now}")
        since = self.droppable_since.get(tile.uid)
        if since is not None and commit.cycle - since >= DECISION_WINDOW:
            raise ModelError(f"{where}, a head to be dropped since cycle {since}")

        # Decisions since the last commit may have added quanta and committed nothing, so the
        # states they reach are matched as well as the plain ones.
        views = self.decision_views(acc)
        successors, reasons = self.match(self.expand(), views, commit, tile)
        if not successors:
            latest = window[-1]
            eligible = any(snapshot.eligible(tile, acc) for snapshot in window)
            detail = "; ".join(reasons) or (
                f"no class with an eligible head and a positive deficit after one quantum addition"
                if eligible else f"not eligible there (affinity {latest.config.affinity[acc]:#x}, model {tile.model}, "
                f"ACC_CELLS {latest.config.acc_cells[acc]}, cells {tile.cells}, "
                f"closed {tile.context in latest.closed}, late {is_late(latest.now, tile.late_time)}, "
                f"LATE_DROP {latest.config.late_drop[tile.stream]})")
            # Charge the class that was served, so the checks after this one still mean something
            self.states = trim({Deficits(tuple(value - tile.cells if index == commit.tile_class else value
                                               for index, value in enumerate(state.values)), commit.tile_class)
                                for state in self.states})
            error = OrderError if eligible else ModelError
            shown = [snapshot.cycle for snapshot in window if snapshot.heads[commit.stream] is tile]
            if shown and shown[0] > window[0].cycle:
                detail += f"; the committed head was loaded at cycle {shown[0]}"
            raise error(f"{where} (class {commit.tile_class}, deadline {tile.deadline}) is outside the legal set: "
                        f"{detail}")
        self.states = trim_by_cost(successors)

    def match(self, states, views, commit, tile):
        successors = {}
        reasons = []
        for state, cost in states.items():
            for classes, winners, weight, queued, cycle in views:
                if not classes:
                    continue
                values = state.values
                chosen = pick_class(values, state.last, classes)
                if chosen is None:
                    values = add_quanta(values, weight, queued)
                    chosen = pick_class(values, state.last, classes)
                    if chosen is None:
                        continue
                winner = winners[chosen]
                if chosen == commit.tile_class and winner.uid == tile.uid:
                    values = list(values)
                    values[chosen] -= tile.cells
                    successor = Deficits(tuple(values), chosen)
                    successors[successor] = min(cost, successors.get(successor, cost))
                elif len(reasons) < 4:
                    reasons.append(f"deficits {state.values} last {state.last} at cycle {cycle}: "
                                   f"class {chosen}, stream {winner.stream} deadline {winner.deadline}")
        return successors, reasons
