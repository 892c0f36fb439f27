from collections import deque

from ytd_fields import (
    ADMIT_CLASS_LIMIT,
    ADMIT_NO_ROOM,
    ADMIT_OK,
    NUM_CELLS,
    NUM_CLASSES,
    NUM_STREAMS,
)


class ClassAccounts:
    def __init__(self, reserve, limit):
        self.reserve = list(reserve)
        self.limit = list(limit)
        self.used = [0] * NUM_CLASSES
        self.on_give_back = None

    def shared_cells(self):
        return NUM_CELLS - sum(self.reserve)

    def shared_used(self, used):
        return sum(max(0, held - kept) for held, kept in zip(used, self.reserve))

    def decide(self, tile_class, cells):
        after = self.used[tile_class] + cells
        if after <= self.reserve[tile_class]:
            return ADMIT_OK
        if after > self.limit[tile_class]:
            return ADMIT_CLASS_LIMIT
        trial = list(self.used)
        trial[tile_class] = after
        if self.shared_used(trial) > self.shared_cells():
            return ADMIT_NO_ROOM
        return ADMIT_OK

    def admit(self, tile_class, cells):
        status = self.decide(tile_class, cells)
        if status == ADMIT_OK:
            self.used[tile_class] += cells
        return status

    def give_back(self, tile_class, cells):
        self.used[tile_class] -= cells
        if self.on_give_back is not None:
            self.on_give_back(tile_class, cells)
        if self.used[tile_class] < 0:
            raise AssertionError(f"class {tile_class} gave back more cells than it held")

    def largest_admitted(self, tile_class):
        low, high = 0, NUM_CELLS
        while low < high:
            middle = (low + high + 1) // 2
            if self.decide(tile_class, middle) == ADMIT_OK:
                low = middle
            else:
                high = middle - 1
        return low


class Tile:
    def __init__(self, tag, stream, tile_class, data, model=0, frame=0, frame_seq=None,
                 deadline=0, late_time=0, admit_time=0, written=None):
        self.tag = tag
        self.stream = stream
        self.tile_class = tile_class
        self.data = data
        self.cells = len(data)
        self.model = model
        self.frame = frame
        self.frame_seq = frame if frame_seq is None else frame_seq
        self.deadline = deadline
        self.late_time = late_time
        self.admit_time = admit_time
        self.written = self.cells if written is None else written
        self.cell_ids = []

    @property
    def aborted(self):
        return self.written < self.cells

    @property
    def head_cell(self):
        return self.cell_ids[0] if self.cell_ids else 0

    def words(self):
        for cell in self.data:
            for index in range(4):
                yield (cell >> (128 * index)) & ((1 << 128) - 1)

    def expected_head(self):
        return {
            "valid": 1,
            "tag": self.tag,
            "head_cell": self.head_cell,
            "cells": self.cells,
            "model": self.model,
            "tile_class": self.tile_class,
            "frame_seq": self.frame_seq,
            "deadline": self.deadline,
            "late_time": self.late_time,
            "admit_time": self.admit_time,
        }


class ReadyLists:
    def __init__(self):
        self.lists = [deque() for _ in range(NUM_STREAMS)]

    def push(self, tile):
        self.lists[tile.stream].append(tile)

    def front(self, stream):
        return self.lists[stream][0] if self.lists[stream] else None

    def pop(self, stream):
        return self.lists[stream].popleft()

    def count(self, stream):
        return len(self.lists[stream])

    def total(self):
        return sum(len(entries) for entries in self.lists)
