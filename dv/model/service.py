"""Replay of an arrival trace on accelerators with fixed service times, in admission or least-slack order."""

import heapq
from dataclasses import dataclass

ADMISSION_ORDER = "admission"
SLACK_ORDER = "slack"


@dataclass
class Arrival:
    key: object
    ready: int                     # cycle the tile reaches its ready list
    deadline: int
    model: int
    beats: int = 1                 # beats on the accelerator port, header included


@dataclass
class Server:
    jobs: int
    service: int                   # cycles a job slot stays taken per tile
    estimates: list


def replay(arrivals, servers, order):
    """Cycle the header is presented and accelerator of every arrival, one decision per free job slot.

    A free slot takes the oldest waiting tile in admission order, or the one with the least slack on
    that accelerator in slack order. Slots are taken in the order they free, lower accelerator first.
    A tile is presented once the port has sent the tiles decided before it, and its slot frees a
    service time after that.
    """
    pending = sorted(arrivals, key=lambda arrival: arrival.ready)
    slots = [(0, index) for index, server in enumerate(servers) for _ in range(server.jobs)]
    heapq.heapify(slots)
    waiting = []
    cursor = 0
    outcome = {}
    port_free = [0] * len(servers)
    while cursor < len(pending) or waiting:
        free, index = heapq.heappop(slots)
        if not waiting and pending[cursor].ready > free:
            free = pending[cursor].ready
        while cursor < len(pending) and pending[cursor].ready <= free:
            waiting.append(pending[cursor])
            cursor += 1
        estimates = servers[index].estimates
        if order == ADMISSION_ORDER:
            chosen = waiting[0]
        else:
            chosen = min(waiting, key=lambda arrival: arrival.deadline - estimates[arrival.model])
        waiting.remove(chosen)
        presented = max(free, port_free[index])
        port_free[index] = presented + chosen.beats
        outcome[chosen.key] = (presented, index)
        heapq.heappush(slots, (presented + servers[index].service, index))
    return outcome


def on_time(arrivals, servers, outcome):
    """Arrivals dispatched no later than their deadline minus the estimate of the accelerator taking them."""
    return [arrival for arrival in arrivals
            if outcome[arrival.key][0] <= arrival.deadline - servers[outcome[arrival.key][1]].estimates[arrival.model]]
