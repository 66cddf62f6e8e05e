#!/usr/bin/env python3
import argparse
import json
import os
import sys
import time
from collections import defaultdict

from ortools.sat.python import cp_model

import rp_map
import rp_net
from rp_map import COLS, ROWS, SRC_C, tile_id, tile_pos

REGISTERS = ("N", "E", "S", "W", "C")
OUTPUTS = ("n", "e", "s", "w", "c")
SOURCE_CODE = {"N": rp_map.SRC_N, "E": rp_map.SRC_E, "S": rp_map.SRC_S, "W": rp_map.SRC_W}
EGRESS_LIMIT = 69  # latency limit of 80 cycles, less the 11 from the egress to the last uplink word
EDGE_LINK = {rp_map.edge_register(link): link for link in range(rp_map.LINKS)}

# Ring of each dense block, in the direction of its long stream
RINGS = (
    [(0, 0), (0, 1), (1, 1), (2, 1), (3, 1), (3, 0), (2, 0), (1, 0)],
    [(0, 2), (0, 3), (1, 3), (2, 3), (3, 3), (3, 2), (2, 2), (1, 2)],
)
LONG_HOPS = 4
SHORT_HOPS = 3
ROUNDS = 4

# receiver tile, sender tile, latents of capture 0 and 1
PAIRINGS = {
    "across": [((r, 3), (r, 0), (4 * r, 4 * r + 1)) for r in range(ROWS)]
    + [((r, 2), (r, 1), (4 * r + 2, 4 * r + 3)) for r in range(ROWS)],
    "crossed": [((r, 3), (r, 1), (4 * r, 4 * r + 1)) for r in range(ROWS)]
    + [((r, 2), (r, 0), (4 * r + 2, 4 * r + 3)) for r in range(ROWS)],
}


def is_refnet(network):
    layers = network.layers
    return (len(layers) == 2 and layers[0].kind == "conv3x3s2" and layers[0].dims == (1, 8, 8, 8)
            and layers[1].kind == "dense" and layers[1].dims == (128, 16))


def writer(tile, register):
    """Crossbar output that loads a register: (tile, output) or ("link", l)."""
    row, col = tile_pos(tile)
    if register == "C":
        return tile, "c"
    if (tile, register) in EDGE_LINK:
        return "link", EDGE_LINK[tile, register]
    if register == "N":
        return tile_id(row - 1, col), "s"
    if register == "S":
        return tile_id(row + 1, col), "n"
    if register == "W":
        return tile_id(row, col - 1), "e"
    return tile_id(row, col + 1), "w"


def target(tile, output):
    if output == "c":
        return tile, "C"
    other, register = rp_map.neighbour(tile, output)
    return None if other is None else (other, register)


def side(tile, other):
    for output in "nesw":
        dest = target(tile, output)
        if dest is not None and dest[0] == other:
            return output, dest[1]
    raise ValueError(f"tiles {tile} and {other} are not neighbours")


def conv_taps(oy, ox):
    """Non-padding taps of one output pixel: (ky, kx, link, word, byte)."""
    taps = []
    for ky in range(3):
        y = 2 * oy - 1 + ky
        for kx in range(3):
            x = 2 * ox - 1 + kx
            if not (0 <= y < 8 and 0 <= x < 8):
                continue
            link = x // 2 if y % 2 == 0 else ROWS + x // 2
            taps.append((ky, kx, link, y // 2, x % 2))
    return taps


class OneHot:
    """A time chosen from a window, one boolean per candidate."""

    def __init__(self, model, name, times):
        self.bits = {t: model.NewBoolVar(f"{name}@{t}") for t in times}
        model.AddExactlyOne(self.bits.values())
        self.expr = sum(t * b for t, b in self.bits.items())

    def upto(self, t):
        return sum(b for s, b in self.bits.items() if s <= t)

    def value(self, solver):
        chosen = [t for t, b in self.bits.items() if solver.Value(b)]
        return chosen[0] if chosen else None


class Solution:
    def __init__(self, values):
        self.values = values

    def Value(self, term):
        if isinstance(term, int):
            return term
        return self.values[term.Index()]


class Flow:
    """One 16-bit word moving through input and compute registers, time expanded."""

    def __init__(self, name, tiles, first, last):
        self.name = name
        self.tiles = set(tiles)
        self.first = first
        self.last = last
        self.hold = {}    # (tile, register, t): occupies the register at t
        self.route = {}   # (tile, output, t): drives the output at t
        self.origin = None


class Scheduler:
    def __init__(self, network, ii, egress_limit=EGRESS_LIMIT, orientation=(0, 0),
                 pairing="across", margin=0, input_last=None, link_delay_max=0, blocks=(0, 1),
                 ring_start_max=None, ring_end_max=None):
        if not is_refnet(network):
            raise rp_map.MappingError("not the reference network (conv 3x3 stride 2, dense 128 -> 16)")
        self.network = network
        self.conv, self.dense = network.layers
        self.ii = ii
        self.egress_limit = egress_limit
        self.rings = [ring[::-1] if flip else ring for ring, flip in zip(RINGS, orientation)]
        self.pairs = PAIRINGS[pairing]
        self.margin = margin
        self.link_delay_max = link_delay_max
        self.blocks = blocks
        self.ring_start_max = ring_start_max
        self.ring_end_max = ring_end_max
        self.conv_tiles = sorted(tile_id(*place) for block in blocks for place in RINGS[block])
        self.input_last = input_last if input_last is not None else min(ii - 2, 30) + link_delay_max
        self.model = cp_model.CpModel()
        self.buckets = defaultdict(list)
        self.booking = "main"
        self.flows = []

    # MODULO BOOKING

    def book(self, resource, t, term):
        if self.booking != "tail":
            self.buckets[resource + (t % self.ii,)].append(term)
        if self.booking != "main":
            self.buckets[("tail",) + resource + (t % self.ii,)].append(term)

    def op_time_ok(self, t):
        return t >= 0 and t % self.ii != self.ii - 1

    def window(self, first, last):
        return [t for t in range(first, last + 1) if self.op_time_ok(t)]

    # FLOWS

    def region(self, tiles):
        rows = [tile_pos(t)[0] for t in tiles]
        cols = [tile_pos(t)[1] for t in tiles]
        m = self.margin
        return [tile_id(r, c) for r in range(max(0, min(rows) - m), min(ROWS, max(rows) + m + 1))
                for c in range(max(0, min(cols) - m), min(COLS, max(cols) + m + 1))]

    def add_flow(self, flow, edge=None, arrival=None, origin=None):
        """edge: the edge register the word enters, arrival(t) its 0/1 arrival term at t.
        origin: (tile, departure OneHot) for a word that leaves an output buffer."""
        model = self.model
        flow.origin = origin
        origin_tile = origin[0] if origin else None
        held = set()
        for tile in flow.tiles:
            if tile == origin_tile:
                continue
            for register in REGISTERS:
                w = writer(tile, register)
                if w is None or (w[0] == "link" and (tile, register) != edge):
                    continue
                if w[0] != "link" and w[0] not in flow.tiles:
                    continue
                held.add((tile, register))
                for t in range(flow.first, flow.last + 1):
                    flow.hold[tile, register, t] = model.NewBoolVar(f"{flow.name}.{tile}{register}@{t}")
        for tile in flow.tiles:
            for output in OUTPUTS:
                if target(tile, output) not in held:
                    continue
                for t in self.window(flow.first, flow.last - 1):
                    flow.route[tile, output, t] = model.NewBoolVar(f"{flow.name}.{tile}{output}@{t}")

        # continuity and sources
        for (tile, register, t), hold in flow.hold.items():
            previous = flow.hold.get((tile, register, t - 1), 0)
            w = writer(tile, register)
            if w[0] == "link":
                came = arrival(t)
                model.Add(hold >= came)
                model.Add(hold <= previous + came)
                continue
            write = flow.route.get((w[0], w[1], t - 1), 0)
            model.Add(hold <= previous + write)
            if not isinstance(write, int):
                model.AddImplication(write, hold)
        for (tile, output, t), route in flow.route.items():
            if tile == origin_tile:
                model.Add(route <= origin[1].bits.get(t, 0))
                continue
            sources = self.present(flow, tile, t, SOURCE_CODE)
            if sources:
                model.AddBoolOr(sources).OnlyEnforceIf(route)
            else:
                model.Add(route == 0)
        if origin:
            for t, b in origin[1].bits.items():
                model.Add(sum(flow.route.get((origin_tile, output, t), 0) for output in OUTPUTS) >= b)

        for (tile, register, t), hold in flow.hold.items():
            self.book(("reg", tile, register), t, hold)
        for (tile, output, t), route in flow.route.items():
            self.book(("out", tile, output), t, route)
        self.flows.append(flow)

    def present(self, flow, tile, t, registers=REGISTERS):
        return [flow.hold[tile, register, t] for register in registers
                if (tile, register, t) in flow.hold]

    # MODEL

    def build(self, core_only=False, tail_only=False, split=False):
        """core_only leaves out the partner exchange and the egress, tail_only the input words
        and the convolution, and split books the partner exchange against the rings only, not
        against the input words and convolution: relaxations whose infeasibility rules out
        every egress time."""
        model = self.model
        if tail_only:
            self.delay = {link: None for link in range(rp_map.LINKS)}
            self.taps = {}
            self.conv_rq = {}
        else:
            self.build_inputs()
            self.build_conv()
        self.booking = "both" if split else "main"
        self.build_rings()
        if not core_only:
            if len(self.blocks) < 2:
                raise ValueError("the partner exchange needs both blocks")
            self.booking = "tail" if split else "main"
            self.build_partners()
        self.booking = "main"
        for key, terms in self.buckets.items():
            if len(terms) > 1:
                model.Add(sum(terms) <= 1)
        if not core_only:
            model.Minimize(self.egress.expr)

    def build_inputs(self):
        model = self.model
        self.delay = {}
        for link in range(rp_map.LINKS):
            if self.link_delay_max:
                self.delay[link] = OneHot(model, f"delay{link}", range(self.link_delay_max + 1))
            else:
                self.delay[link] = None
        self.consumers = defaultdict(set)
        for tile in self.conv_tiles:
            for _, _, link, word, _ in conv_taps(*tile_pos(tile)):
                self.consumers[link, word].add(tile)
        self.input_flows = {}
        for (link, word), consumers in sorted(self.consumers.items()):
            edge = rp_map.edge_register(link)
            tiles = self.region(consumers | {edge[0]})
            delay = self.delay[link]
            if delay is None:
                arrival = (lambda t, word=word: int(t == word))
            else:
                arrival = (lambda t, word=word, delay=delay: delay.bits.get(t - word, 0))
            flow = Flow(f"in{link}.{word}", tiles, word, self.input_last)
            self.add_flow(flow, edge, arrival)
            self.input_flows[link, word] = flow
        # Edge writes of words nobody reads still land in their register.
        for link in range(rp_map.LINKS):
            tile, register = rp_map.edge_register(link)
            for word in range(rp_map.FRAME_WORDS):
                if (link, word) in self.input_flows:
                    continue
                delay = self.delay[link]
                if delay is None:
                    self.book(("reg", tile, register), word, 1)
                else:
                    for d, b in delay.bits.items():
                        self.book(("reg", tile, register), word + d, b)

    def build_conv(self):
        model = self.model
        ii = self.ii
        self.taps = {}
        self.conv_rq = {}
        self.conv_first = {}
        self.conv_last = {}
        for tile in self.conv_tiles:
            oy, ox = tile_pos(tile)
            first = model.NewIntVar(0, 4 * ii, f"first_tap{tile}")
            last = model.NewIntVar(0, 4 * ii, f"last_tap{tile}")
            for tap in conv_taps(oy, ox):
                flow = self.input_flows[tap[2], tap[3]]
                times = [t for t in self.window(tap[3], flow.last) if self.present(flow, tile, t)]
                choice = OneHot(model, f"tap{tile}.{tap[:2]}", times)
                for t, b in choice.bits.items():
                    model.AddBoolOr(self.present(flow, tile, t)).OnlyEnforceIf(b)
                    self.book(("mac", tile), t, b)
                model.Add(first <= choice.expr)
                model.Add(last >= choice.expr)
                self.taps[tile, tap] = choice
            self.conv_first[tile] = first
            self.conv_last[tile] = last
            for lane in range(rp_map.LANES):
                choice = OneHot(model, f"crq{tile}.{lane}", self.window(4, self.input_last + 12))
                model.Add(choice.expr >= last + rp_map.MAC_LAT)
                model.Add(choice.expr <= first + rp_map.MAC_LAT + ii - 1)
                for t, b in choice.bits.items():
                    self.book(("rq", tile), t, b)
                self.conv_rq[tile, lane] = choice

    def steps_from(self, start, count):
        """The first `count` op times from start on; a round pauses over the reserved step."""
        times = []
        t = start
        while len(times) < count:
            if self.op_time_ok(t):
                times.append(t)
            t += 1
        return times

    def round_times(self, start):
        return self.steps_from(start, LONG_HOPS + 1)

    def first_step(self, t):
        return self.steps_from(t, 1)[0]

    def earliest_egress(self, block, start):
        """Earliest egress when the last round of block starts at start, counting only op
        steps: four sends, the hops and the route into C, then the partner add, requant and
        departure for a sender; add 0, low 1 and add 1 for a receiver. Partials that cross a
        link of this ring wait for its last round to leave that link."""
        ring = [tile_id(*place) for place in self.rings[block]]
        times = self.round_times(start)
        ready = times[-1] + rp_map.MAC_LAT
        busy = {}
        for i, tile in enumerate(ring):
            after, before = ring[(i + 1) % len(ring)], ring[(i - 1) % len(ring)]
            busy[tile, side(tile, after)[0]] = times[LONG_HOPS - 1]
            busy[tile, side(tile, before)[0]] = times[SHORT_HOPS - 1]
        adds = []
        for receiver, sender, _ in self.pairs:
            hops = receiver[1] - sender[1]
            path = [(tile_id(sender[0], sender[1] + j), "e") for j in range(hops)]
            if tile_id(*sender) in ring:
                last_send = self.steps_from(ready, 4)[-1]
                routes = self.steps_from(last_send + 1, hops + 1)
                adds.append(self.first_step(routes[-1] + 1))
            if tile_id(*receiver) in ring:
                adds.append(self.steps_from(ready, 3)[-1])
            for j, hop in enumerate(path):
                if hop in busy:
                    last_cross = self.steps_from(busy[hop] + 1, 4)[-1]
                    routes = self.steps_from(last_cross + 1, hops - j)
                    adds.append(self.first_step(routes[-1] + 1))
        if not adds:
            return 0
        requant = self.first_step(max(adds) + 1)
        return self.first_step(requant + rp_map.RQ_LAT)

    def round_window(self, block, q, low, high):
        return self.window(low + 4 * q, high + 4 * q)

    def tail_too_late(self, block, start):
        return self.earliest_egress(block, start) > self.egress_limit

    def build_rings(self):
        model = self.model
        ii = self.ii
        self.rounds = {}
        self.round_end = {}
        self.ring_index = {}
        low = 8
        high = self.input_last + 40
        for block, ring in enumerate(self.rings):
            if block not in self.blocks:
                continue
            previous = None
            for q in range(ROUNDS):
                choice = OneHot(model, f"ring{block}.{q}", self.round_window(block, q, low, high))
                end = sum(self.round_times(t)[-1] * b for t, b in choice.bits.items())
                if previous is not None:
                    model.Add(choice.expr >= previous)
                previous = end
                self.rounds[block, q] = choice
                self.round_end[block, q] = end
            # Both blocks hold senders and receivers. A receiver needs two partner adds and a
            # requant after the last accumulate, a sender four sends, all inside the capture
            # lifetime, so the ring of a block spans at most II - 3 steps.
            model.Add(previous - self.rounds[block, 0].expr <= ii - 3)
            # Last rounds whose tail cannot reach the egress in time are left out.
            for t, b in self.rounds[block, ROUNDS - 1].bits.items():
                if self.tail_too_late(block, t):
                    model.Add(b == 0)
            # A receiver does add 0, low 1 and add 1 after its ring, reading C, and round 0 of
            # the next frame takes C one step after it starts, so its ring spans at most II - 4.
            receivers = {tile_id(*receiver) for receiver, _, _ in self.pairs}
            if receivers & {tile_id(*place) for place in ring}:
                model.Add(previous + 4 <= self.rounds[block, 0].expr + ii)
            if self.ring_start_max is not None:
                model.Add(self.rounds[block, 0].expr <= self.ring_start_max[block])
            if self.ring_end_max is not None:
                model.Add(previous <= self.ring_end_max[block])
            for i, (row, col) in enumerate(ring):
                tile = tile_id(row, col)
                self.ring_index[tile] = (block, i)
                before = tile_id(*ring[(i - 1) % len(ring)])
                after = tile_id(*ring[(i + 1) % len(ring)])
                long_out, _ = side(tile, after)
                short_out, _ = side(tile, before)
                _, long_reg = side(before, tile)
                _, short_reg = side(after, tile)
                for q in range(ROUNDS):
                    for start, b in self.rounds[block, q].bits.items():
                        times = self.round_times(start)
                        for t in range(times[0] + 1, times[LONG_HOPS] + 1):
                            self.book(("reg", tile, long_reg), t, b)
                            self.book(("reg", tile, "C"), t, b)
                        for t in range(times[0] + 1, times[SHORT_HOPS] + 1):
                            self.book(("reg", tile, short_reg), t, b)
                        for j in range(LONG_HOPS):
                            self.book(("out", tile, long_out), times[j], b)
                            self.book(("mac", tile), times[j + 1], b)
                        for j in range(SHORT_HOPS):
                            self.book(("out", tile, short_out), times[j], b)
                        self.book(("out", tile, "c"), start, b)
                        self.book(("obsel", tile), start, b)
                    # conv word q waits in the output buffer until its round
                    if not self.conv_rq:
                        continue
                    ready = self.rounds[block, q]
                    for lane in (2 * q, 2 * q + 1):
                        requant = self.conv_rq[tile, lane]
                        model.Add(requant.expr + rp_map.RQ_LAT <= ready.expr)
                    for t in range(0, high + 4 * ROUNDS):
                        visible_a = self.conv_rq[tile, 2 * q].upto(t - rp_map.RQ_LAT)
                        visible_b = self.conv_rq[tile, 2 * q + 1].upto(t - rp_map.RQ_LAT)
                        gone = ready.upto(t - 1)
                        if isinstance(visible_a, int) and isinstance(visible_b, int):
                            continue
                        busy = model.NewBoolVar(f"ob{tile}.{q}@{t}")
                        model.Add(busy >= visible_a - gone)
                        model.Add(busy >= visible_b - gone)
                        self.book(("ob", tile, q), t, busy)

    def buffer_busy(self, tile, word, choice, starts, departure, first, last):
        """Book output buffer word `word` of `tile` from the earliest start to the departure,
        when `choice` selects that word. starts: terms that reach 1 once the value is visible."""
        model = self.model
        for t in range(first, last + 1):
            gone = departure.upto(t - 1)
            busy = model.NewBoolVar(f"ob{tile}.{word}.{id(choice)}@{t}")
            for visible in starts:
                model.Add(busy >= visible(t) - gone + choice - 1)
            self.book(("ob", tile, word), t, busy)

    def build_partners(self):
        model = self.model
        ii = self.ii
        last = self.egress_limit + 1
        earliest = 8 + LONG_HOPS * ROUNDS + rp_map.MAC_LAT
        self.partials = {}
        self.partner_times = {}
        self.latent_rq = {}
        self.latent_word = {}
        self.egress = OneHot(model, "egress", [t for t in range(earliest, self.egress_limit + 1)
                                               if t % ii <= ii - 3])
        for receiver, sender, latents in self.pairs:
            rtile, stile = tile_id(*receiver), tile_id(*sender)
            rblock, sblock = self.ring_index[rtile][0], self.ring_index[stile][0]
            s_ready = self.round_end[sblock, ROUNDS - 1] + rp_map.MAC_LAT
            r_ready = self.round_end[rblock, ROUNDS - 1] + rp_map.MAC_LAT
            s_first = self.rounds[sblock, 0].expr + 1 + rp_map.MAC_LAT
            r_first = self.rounds[rblock, 0].expr + 1 + rp_map.MAC_LAT
            tiles = self.region([rtile, stile])

            # Implied bounds that help the search: four sends, the hops and the compute input
            # register, a partner add, the requant and its latency on the way to the egress.
            hops = abs(receiver[0] - sender[0]) + abs(receiver[1] - sender[1])
            model.Add(s_ready + 4 + hops + 1 + 1 + rp_map.RQ_LAT <= self.egress.expr)
            model.Add(r_ready + 3 + rp_map.RQ_LAT <= self.egress.expr)

            # capture sends and the partial words on their way to the receiver's C
            for g in (0, 1):
                for half in (0, 1):
                    key = (rtile, g, half)
                    name = f"part{rtile}.{g}{half}"
                    send = OneHot(model, f"{name}.send", self.window(earliest, last - 3))
                    leave = OneHot(model, f"{name}.leave", self.window(earliest + 1, last - 2))
                    words = [model.NewBoolVar(f"{name}.word{j}") for j in range(rp_map.OB_WORDS)]
                    model.AddExactlyOne(words)
                    model.Add(leave.expr >= send.expr + 1)
                    model.Add(send.expr >= s_ready)
                    model.Add(send.expr <= s_first + ii - 1)
                    for t, b in send.bits.items():
                        self.book(("send", stile), t, b)
                    for t, b in leave.bits.items():
                        self.book(("obsel", stile), t, b)
                    for j, chosen in enumerate(words):
                        self.buffer_busy(stile, j, chosen, [lambda t, send=send: send.upto(t - 1)],
                                         leave, earliest, last)
                    flow = Flow(name, tiles, earliest, last)
                    self.add_flow(flow, origin=(stile, leave, words))
                    self.partials[key] = (send, leave, words, flow)

            # partner low and add on the receiver, capture 0 first
            times = {}
            for g in (0, 1):
                for half, op in ((0, "low"), (1, "add")):
                    choice = OneHot(model, f"partner{rtile}.{g}{op}", self.window(earliest, last))
                    flow = self.partials[rtile, g, half][3]
                    for t, b in choice.bits.items():
                        held = self.present(flow, rtile, t, ("C",))
                        if held:
                            model.AddBoolOr(held).OnlyEnforceIf(b)
                        else:
                            model.Add(b == 0)
                        self.book(("partner", rtile), t, b)
                    times[g, half] = choice
            order = [times[0, 0], times[0, 1], times[1, 0], times[1, 1]]
            for before, after in zip(order, order[1:]):
                model.Add(after.expr >= before.expr + 1)
            model.Add(times[0, 1].expr >= r_ready)
            self.partner_times[rtile] = times

            # latent requant into one output buffer word
            words = [model.NewBoolVar(f"latent{rtile}.word{j}") for j in range(rp_map.OB_WORDS)]
            model.AddExactlyOne(words)
            requants = []
            for g in (0, 1):
                choice = OneHot(model, f"lrq{rtile}.{g}", self.window(earliest, last))
                model.Add(choice.expr >= times[g, 1].expr + 1)
                model.Add(choice.expr <= r_first + ii - 1)
                for t, b in choice.bits.items():
                    self.book(("rq", rtile), t, b)
                requants.append(choice)
            if receiver[1] == COLS - 1:
                leave = self.egress
                for t, b in leave.bits.items():
                    self.book(("out", rtile, "e"), t, b)
                    self.book(("out", rtile, "e"), t + 1, b)
            else:
                leave = OneHot(model, f"latent{rtile}.leave", self.window(earliest, last))
                east = tile_id(receiver[0], COLS - 1)
                model.Add(leave.expr <= self.egress.expr)
                for t, b in leave.bits.items():
                    self.book(("out", rtile, "e"), t, b)
                for t in range(earliest, last + 2):
                    busy = model.NewBoolVar(f"pass{east}@{t}")
                    model.Add(busy >= leave.upto(t - 1) - self.egress.upto(t - 2))
                    self.book(("reg", east, "W"), t, busy)
            for t, b in leave.bits.items():
                self.book(("obsel", rtile), t, b)
            for choice in requants:
                model.Add(leave.expr >= choice.expr + rp_map.RQ_LAT)
            for j, chosen in enumerate(words):
                starts = [lambda t, c=c: c.upto(t - rp_map.RQ_LAT) for c in requants]
                self.buffer_busy(rtile, j, chosen, starts, leave, earliest, last + 1)
            self.latent_rq[rtile] = requants
            self.latent_word[rtile] = (words, leave)

    # SOLVE

    def head_choices(self):
        """One-hot choices of the relaxation, by kind: link delays, ring rounds, taps, conv requants."""
        return {
            "delay": [choice for choice in self.delay.values() if choice is not None],
            "ring": list(self.rounds.values()),
            "tap": list(self.taps.values()),
            "crq": list(self.conv_rq.values()),
        }

    def apply_head(self, values, hint=True, fix=(), nogoods=()):
        """Use the values of an earlier solve whose model starts like this one (same II and
        options): hint every variable they cover, fix the head choices of the kinds in fix, and
        forbid each no-good (a list of variable indices that must not all be true)."""
        model = self.model
        count = min(len(values), len(model.Proto().variables))
        if hint:
            for index in range(count):
                model.AddHint(model.get_int_var_from_proto_index(index), values[index])
        choices = self.head_choices()
        for kind in fix:
            for choice in choices[kind]:
                for bit in choice.bits.values():
                    model.Add(bit == values[bit.Index()])
        for nogood in nogoods:
            model.AddBoolOr([model.get_bool_var_from_proto_index(index).Not() for index in nogood])

    def head_nogood(self, kinds=("delay", "ring")):
        """Indices of the chosen bits of the head choices of the given kinds."""
        choices = self.head_choices()
        return [bit.Index() for kind in kinds for choice in choices[kind]
                for bit in choice.bits.values() if self.solver.Value(bit)]

    def solve(self, work=200.0, workers=8, seed=1, log=False, core_only=False, seconds=None,
              head=None, tail_only=False, split=False):
        """Solve with a deterministic work limit, so a run with the same number of workers
        repeats whatever the machine load. seconds adds a wall-clock limit, which does not.
        head: keyword arguments of apply_head."""
        self.build(core_only, tail_only, split)
        if head:
            self.apply_head(**head)
        solver = cp_model.CpSolver()
        parameters = solver.parameters
        parameters.max_deterministic_time = work
        if seconds is not None:
            parameters.max_time_in_seconds = seconds
        parameters.num_workers = workers
        parameters.interleave_search = True
        parameters.random_seed = seed
        parameters.log_search_progress = log
        begin = time.monotonic()
        status = solver.Solve(self.model)
        self.solve_seconds = time.monotonic() - begin
        self.status = solver.StatusName(status)
        self.bound = None if core_only else solver.BestObjectiveBound()
        if status not in (cp_model.OPTIMAL, cp_model.FEASIBLE):
            return None
        self.use_solution(solver.ResponseProto().solution)
        return self.solver

    def use_solution(self, values):
        """Read the model's variables from a list of values, indexed like the model."""
        self.solution = list(values)
        self.solver = Solution(self.solution)

    # PROGRAM

    def to_program(self):
        solver = self.solver
        ii = self.ii
        egress = self.egress.value(solver)
        program = rp_map.Program(ii, egress // ii, egress % ii)
        if self.link_delay_max:
            program.link_delay = [self.delay[link].value(solver) for link in range(rp_map.LINKS)]
        program.useful_macs = rp_map.network_macs(self.network)
        self.program = program
        self.flow_reads = defaultdict(list)   # flow name -> (tile, register, t) of every read
        self.emit_conv()
        self.emit_rings()
        self.emit_partners()
        for flow in self.flows:
            self.emit_flow(flow)
        return program

    def pick(self, flow, tile, t, registers):
        """Register of tile that holds the flow's word at t, and book the read."""
        solver = self.solver
        for register in registers:
            hold = flow.hold.get((tile, register, t))
            if hold is not None and solver.Value(hold):
                self.flow_reads[flow.name].append((tile, register, t))
                return register
        raise rp_map.MappingError(f"{flow.name} is not in tile {tile} at {t}")

    def emit_flow(self, flow):
        """Route ops and register values of one word, leaving out writes that nobody reads."""
        solver = self.solver
        holds = {key for key, b in flow.hold.items() if solver.Value(b)}
        routes = {key for key, b in flow.route.items() if solver.Value(b)}
        while True:
            sources = self.route_sources(flow, holds, routes)
            runs = self.flow_runs(holds, routes)
            reads = self.flow_reads[flow.name] + [
                (tile, register, t) for (tile, _, t), register in sources.items() if register]
            used = defaultdict(list)
            for tile, register, t in reads:
                used[self.run_of(runs, tile, register, t)].append(t)
            dead = [run for run, (route, _) in runs.items() if route is not None and run not in used]
            if not dead:
                break
            for run in dead:
                routes.discard(runs[run][0])
                holds -= self.run_span(run, holds, routes)

        program = self.program
        for (tile, output, t), register in sorted(sources.items()):
            if register is None:
                word = [j for j, b in enumerate(flow.origin[2]) if solver.Value(b)][0]
                program.add(tile, t, *rp_map.route(output, SRC_C, word))
            else:
                program.add(tile, t, *rp_map.route(output, SOURCE_CODE[register]))
        for run, (_, write_time) in sorted(runs.items()):
            tile, register, _ = run
            program.add_value(f"{flow.name} in {tile}{register}", (tile, register), [write_time],
                              sorted(set(used[run])))

    def route_sources(self, flow, holds, routes):
        """Input register each route reads, None for the output buffer of the origin."""
        sources = {}
        for tile, output, t in routes:
            if flow.origin and tile == flow.origin[0]:
                sources[tile, output, t] = None
                continue
            held = [register for register in SOURCE_CODE if (tile, register, t) in holds]
            if not held:
                raise rp_map.MappingError(f"{flow.name} routed from tile {tile} at {t} without a source")
            sources[tile, output, t] = held[0]
        return sources

    def flow_runs(self, holds, routes):
        """Stretches of one register from each write: start -> (route or None, write time)."""
        runs = {}
        for tile, register, t in sorted(holds):
            w = writer(tile, register)
            if w[0] == "link":
                if (tile, register, t - 1) not in holds:
                    runs[tile, register, t] = (None, t - 1)
            elif (w[0], w[1], t - 1) in routes:
                runs[tile, register, t] = ((w[0], w[1], t - 1), t - 1)
        return runs

    def run_span(self, run, holds, routes):
        tile, register, t = run
        w = writer(tile, register)
        span = set()
        while (tile, register, t) in holds and (t == run[2] or (w[0], w[1], t - 1) not in routes):
            span.add((tile, register, t))
            t += 1
        return span

    def run_of(self, runs, tile, register, t):
        starts = [start for (rt, rr, start) in runs if rt == tile and rr == register and start <= t]
        if not starts:
            raise rp_map.MappingError(f"read of {tile}{register} at {t} before any write")
        return tile, register, max(starts)

    def chosen_taps(self, tile):
        """Convolution taps of a tile as (t, ky, kx, link, word, byte), earliest first."""
        return sorted((self.taps[tile, tap].value(self.solver),) + tap for tap in conv_taps(*tile_pos(tile)))

    def emit_conv(self):
        solver = self.solver
        program = self.program
        conv = self.conv
        for tile in self.conv_tiles:
            oy, ox = tile_pos(tile)
            pixel = oy * 4 + ox
            taps = self.chosen_taps(tile)
            for number, (t, ky, kx, link, word, byte) in enumerate(taps):
                register = self.pick(self.input_flows[link, word], tile, t, REGISTERS)
                weights = [conv.weights[(f * 3 + ky) * 3 + kx] for f in range(rp_map.LANES)]
                program.add(tile, t, "mac",
                            {"mac_en": 1, "mac_group": 0, "mac_clear": int(number == 0),
                             "mac_mode": rp_map.MODE_BCAST,
                             "mac_sel": 2 * REGISTERS.index(register) + byte},
                            weights, useful=rp_map.LANES)
            rq_times = []
            for lane in range(rp_map.LANES):
                t = self.conv_rq[tile, lane].value(solver)
                output = lane * 16 + pixel
                program.add(tile, t, "rq", {"rq_en": 1, "rq_src": lane, "rq_dst": lane,
                                            "rq_mult": conv.mult[output], "rq_shift": conv.shift[output],
                                            "rq_relu": conv.relu[output]})
                rq_times.append(t)
            program.add_value(f"conv sums of tile {tile}", (tile, "acc"), [t for t, *_ in taps], rq_times)

    def conv_bytes(self, tile, q):
        """Dense input indices of the low and high byte of output buffer word q of a tile."""
        oy, ox = tile_pos(tile)
        return [(2 * q + half) * 16 + oy * 4 + ox for half in (0, 1)]

    def emit_rings(self):
        solver = self.solver
        program = self.program
        self.latents_of = {}
        for receiver, sender, latents in self.pairs:
            self.latents_of[tile_id(*receiver)] = latents
            self.latents_of[tile_id(*sender)] = latents
        self.ring_macs = defaultdict(list)
        for block, ring in enumerate(self.rings):
            starts = [self.rounds[block, q].value(solver) for q in range(ROUNDS)]
            size = len(ring)
            for i, (row, col) in enumerate(ring):
                tile = tile_id(row, col)
                before = tile_id(*ring[(i - 1) % size])
                after = tile_id(*ring[(i + 1) % size])
                long_out, _ = side(tile, after)
                short_out, _ = side(tile, before)
                _, long_reg = side(before, tile)
                _, short_reg = side(after, tile)
                latents = self.latents_of[tile]
                for q, start in enumerate(starts):
                    times = self.round_times(start)
                    for output in (long_out, short_out, "c"):
                        program.add(tile, start, *rp_map.route(output, SRC_C, q))
                    for j in range(1, LONG_HOPS):
                        program.add(tile, times[j], *rp_map.route(long_out, SOURCE_CODE[long_reg]))
                    for j in range(1, SHORT_HOPS):
                        program.add(tile, times[j], *rp_map.route(short_out, SOURCE_CODE[short_reg]))
                    program.add_value(f"ring word {q} of tile {tile} in its C", (tile, "C"), [start],
                                      [times[LONG_HOPS]])
                    for j in range(1, LONG_HOPS + 1):
                        program.add_value(f"ring {block} round {q} hop {j} in {tile}{long_reg}",
                                          (tile, long_reg), [times[j - 1]], [times[j]])
                    for j in range(1, SHORT_HOPS + 1):
                        program.add_value(f"ring {block} round {q} back {j} in {tile}{short_reg}",
                                          (tile, short_reg), [times[j - 1]], [times[j]])
                    for j in range(1, LONG_HOPS + 1):
                        first = tile_id(*ring[(i - j) % size])
                        if j < LONG_HOPS:
                            second, second_reg = tile_id(*ring[(i + j) % size]), short_reg
                        else:
                            second, second_reg = tile, "C"
                        contents = {long_reg: first, second_reg: second}
                        pair = tuple(sorted(contents, key=REGISTERS.index))
                        indices = self.conv_bytes(contents[pair[0]], q) + self.conv_bytes(contents[pair[1]], q)
                        weights = [self.dense.weight(latent, index) for latent in latents for index in indices]
                        t = times[j]
                        program.add(tile, t, "mac",
                                    {"mac_en": 1, "mac_group": 1,
                                     "mac_clear": int(q == 0 and j == 1),
                                     "mac_mode": rp_map.MODE_QUAD,
                                     "mac_sel": rp_map.QUAD_PAIRS.index(pair)},
                                    weights, useful=rp_map.LANES)
                        self.ring_macs[tile].append(t)
                    lanes = (2 * q, 2 * q + 1)
                    program.add_value(f"conv word {q} of tile {tile}", (tile, rp_map.ob_element(q)),
                                      [self.conv_rq[tile, lane].value(solver) for lane in lanes], [start])

    def emit_partners(self):
        solver = self.solver
        program = self.program
        dense = self.dense
        egress = self.egress.value(solver)
        for receiver, sender, latents in self.pairs:
            rtile, stile = tile_id(*receiver), tile_id(*sender)
            sends = []
            for g in (0, 1):
                for half in (0, 1):
                    send, leave, words, flow = self.partials[rtile, g, half]
                    word = [j for j, b in enumerate(words) if solver.Value(b)][0]
                    t_send, t_leave = send.value(solver), leave.value(solver)
                    program.add(stile, t_send, "send", {"cap_send": 1, "cap_group": g,
                                                        "cap_high": half, "cap_dst": word})
                    program.add_value(f"partial {g}.{half} of tile {stile}",
                                      (stile, rp_map.ob_element(word)), [t_send], [t_leave])
                    sends.append((g, t_send))
            for g in (0, 1):
                program.add_value(f"partial sum {g} of tile {stile}", (stile, f"cap{g}"),
                                  self.ring_macs[stile], [t for h, t in sends if h == g])
            times = self.partner_times[rtile]
            requants = [c.value(solver) for c in self.latent_rq[rtile]]
            words, leave = self.latent_word[rtile]
            word = [j for j, b in enumerate(words) if solver.Value(b)][0]
            for g in (0, 1):
                low, add = times[g, 0].value(solver), times[g, 1].value(solver)
                program.add(rtile, low, "partner", {"partner_op": rp_map.PARTNER_LOW})
                program.add(rtile, add, "partner", {"partner_op": rp_map.PARTNER_ADD0 + g})
                for half, t in ((0, low), (1, add)):
                    self.pick(self.partials[rtile, g, half][3], rtile, t, ("C",))
                program.add_value(f"partner low {g} of tile {rtile}", (rtile, "partner"), [low], [add])
                program.add_value(f"latent sum {g} of tile {rtile}", (rtile, f"cap{g}"),
                                  self.ring_macs[rtile] + [add], [requants[g]])
                latent = latents[g]
                program.add(rtile, requants[g], "rq",
                            {"rq_en": 1, "rq_src": rp_map.RQ_SRC_CAP0 + g, "rq_dst": 2 * word + g,
                             "rq_mult": dense.mult[latent], "rq_shift": dense.shift[latent],
                             "rq_relu": dense.relu[latent]})
            t_leave = leave.value(solver)
            program.add(rtile, t_leave, *rp_map.route("e", SRC_C, word))
            program.add_value(f"latents {latents} in tile {rtile}", (rtile, rp_map.ob_element(word)),
                              requants, [t_leave])
            if receiver[1] == COLS - 1:
                program.add(rtile, egress + 1, *rp_map.route("e", rp_map.SRC_W))
            else:
                east = tile_id(receiver[0], COLS - 1)
                program.add_value(f"latents {latents} passing tile {east}", (east, "W"), [t_leave],
                                  [egress + 1])


# ENTRY POINTS

def map_refnet(network, ii, work=200.0, workers=8, seed=1, seconds=None, head=None, log=False,
               save=None, **options):
    scheduler = Scheduler(network, ii, **options)
    found = scheduler.solve(work, workers, seed, seconds=seconds, head=head, log=log)
    if found is None:
        raise rp_map.MappingError(f"no schedule at II {ii}: CP-SAT {scheduler.status} after "
                                  f"{scheduler.solve_seconds:.1f} s, egress bound {scheduler.bound}")
    if save:
        write_values(save, scheduler.solution)
    program = scheduler.to_program()
    program.solve_seconds = scheduler.solve_seconds
    program.solve_status = scheduler.status
    return program


def read_values(path):
    with open(path) as handle:
        return json.load(handle)


def write_values(path, values):
    os.makedirs(os.path.dirname(os.path.abspath(path)), exist_ok=True)
    with open(path, "w") as handle:
        json.dump(list(values), handle)


def head_summary(scheduler):
    solver = scheduler.solver
    starts = {block: [scheduler.rounds[block, q].value(solver) for q in range(ROUNDS)]
              for block in scheduler.blocks}
    delays = [0 if choice is None else choice.value(solver) for choice in scheduler.delay.values()]
    return f"ring starts {starts}, link delays {delays}"


def decompose(network, ii, attempts, work, workers, seed, seconds, tail_seconds, fixes, options,
              hint=None, log=False, save=None):
    """Solve the relaxation, then the partner exchange and egress with the relaxation's choices
    fixed, for each set of kinds in fixes. A head whose tails all fail is forbidden to the next
    relaxation by a no-good on its ring rounds and link delays. That no-good is a search
    heuristic, not a proof, unless the tail with only rings and delays fixed is INFEASIBLE."""
    nogoods = []
    for attempt in range(attempts):
        core = Scheduler(network, ii, **options)
        values = hint if hint and attempt == 0 else []
        head = {"values": values, "nogoods": nogoods}
        core.solve(work, workers, seed + attempt, core_only=True, seconds=seconds, head=head, log=log)
        print(f"attempt {attempt}: relaxation seed {seed + attempt} CP-SAT {core.status} in "
              f"{core.solve_seconds:.1f} s", file=sys.stderr, flush=True)
        if core.status not in ("OPTIMAL", "FEASIBLE"):
            return None
        print(f"attempt {attempt}: {head_summary(core)}", file=sys.stderr, flush=True)
        if save:
            write_values(f"{save}.core{attempt}.json", core.solution)
        for fix in fixes:
            tail = Scheduler(network, ii, **options)
            found = tail.solve(work, workers, seed, seconds=tail_seconds, log=log,
                               head={"values": core.solution, "fix": fix})
            print(f"attempt {attempt}: tail with {','.join(fix)} fixed CP-SAT {tail.status} in "
                  f"{tail.solve_seconds:.1f} s, egress bound {tail.bound}", file=sys.stderr, flush=True)
            if found is not None:
                if save:
                    write_values(f"{save}.sol.json", tail.solution)
                program = tail.to_program()
                program.solve_seconds = core.solve_seconds + tail.solve_seconds
                program.solve_status = f"{core.status} head, {tail.status} tail"
                return program
        nogoods.append(core.head_nogood())
    return None


def main(argv=None):
    parser = argparse.ArgumentParser(description="Schedule the reference network on the tile array.")
    parser.add_argument("net", help="network description (.net)")
    parser.add_argument("-o", "--output", help="configuration image to write (.cfg)")
    parser.add_argument("--ii", type=int, default=32)
    parser.add_argument("--work", type=float, default=200.0,
                        help="CP-SAT deterministic time limit (repeatable, unlike seconds)")
    parser.add_argument("--seconds", type=float, help="wall-clock limit on top (not repeatable)")
    parser.add_argument("--workers", type=int, default=8,
                        help="CP-SAT workers; the result depends on this number")
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--egress-limit", type=int, default=EGRESS_LIMIT,
                        help="latest egress time (EGRESS_PERIODS * II + EGRESS_STEP)")
    parser.add_argument("--link-delay-max", type=int, default=0,
                        help="let every edge link start up to this many steps late")
    parser.add_argument("--pairing", choices=sorted(PAIRINGS), default="across")
    parser.add_argument("--flip", default="00", help="reverse ring 0 and ring 1 (two digits)")
    parser.add_argument("--source", help="net file name written in the header line")
    parser.add_argument("--core", action="store_true",
                        help="solve the relaxation without partner exchange and egress, and only "
                             "report whether it is feasible")
    parser.add_argument("--ring-end-max", type=int, nargs=2, metavar=("RING0", "RING1"),
                        help="latest last accumulate of each ring")
    parser.add_argument("--tail-only", action="store_true",
                        help="solve the relaxation without input words and convolution, and "
                             "only report its egress time")
    parser.add_argument("--split", action="store_true",
                        help="solve the relaxation that books the partner exchange against the "
                             "rings only, and only report its egress time")
    parser.add_argument("--hint", help="values of an earlier solve (.json) to start from; a "
                        "relaxation's values cover the first variables of the full model")
    parser.add_argument("--fix", default="",
                        help="head choices of the hint to fix (comma list of delay, ring, tap, crq)")
    parser.add_argument("--save", help="write the solution values (.json) for --hint")
    parser.add_argument("--decompose", type=int, metavar="ATTEMPTS",
                        help="alternate relaxation and tail solves up to this many times")
    parser.add_argument("--tail-fix", action="append",
                        help="kinds fixed in a tail solve of --decompose, tried in order "
                             "(default delay,ring,tap,crq then delay,ring)")
    parser.add_argument("--tail-seconds", type=float, default=300.0)
    parser.add_argument("--log", action="store_true", help="print the CP-SAT search log")
    args = parser.parse_args(argv)

    network = rp_net.read(args.net)
    options = {"egress_limit": args.egress_limit, "link_delay_max": args.link_delay_max,
               "pairing": args.pairing, "orientation": tuple(int(c) for c in args.flip),
               "ring_end_max": args.ring_end_max}
    head = None
    if args.hint:
        fix = [kind for kind in args.fix.split(",") if kind]
        head = {"values": read_values(args.hint), "fix": fix}
    if args.core:
        scheduler = Scheduler(network, args.ii, **options)
        scheduler.solve(args.work, args.workers, args.seed, core_only=True, seconds=args.seconds,
                        head=head, log=args.log)
        print(f"relaxation at II {args.ii}: CP-SAT {scheduler.status} in "
              f"{scheduler.solve_seconds:.1f} s", file=sys.stderr)
        if scheduler.status not in ("OPTIMAL", "FEASIBLE"):
            return 1
        print(head_summary(scheduler), file=sys.stderr)
        if args.save:
            write_values(args.save, scheduler.solution)
        return 0
    if args.tail_only or args.split:
        scheduler = Scheduler(network, args.ii, **options)
        scheduler.solve(args.work, args.workers, args.seed, seconds=args.seconds,
                        tail_only=args.tail_only, split=args.split, head=head, log=args.log)
        kind = "tail only" if args.tail_only else "split"
        print(f"relaxation ({kind}) at II {args.ii}: CP-SAT {scheduler.status} in "
              f"{scheduler.solve_seconds:.1f} s, egress bound {scheduler.bound}", file=sys.stderr)
        if scheduler.status not in ("OPTIMAL", "FEASIBLE"):
            return 1
        print(f"egress {scheduler.egress.value(scheduler.solver)}, {head_summary(scheduler)}",
              file=sys.stderr)
        if args.save:
            write_values(args.save, scheduler.solution)
        return 0
    if args.decompose:
        fixes = [fix.split(",") for fix in args.tail_fix or ["delay,ring,tap,crq", "delay,ring"]]
        program = decompose(network, args.ii, args.decompose, args.work, args.workers, args.seed,
                            args.seconds, args.tail_seconds, fixes, options,
                            hint=head["values"] if head else None, log=args.log, save=args.save)
        if program is None:
            print(f"rp_sched: no schedule at II {args.ii} from {args.decompose} decomposition "
                  f"attempts", file=sys.stderr)
            return 1
    else:
        try:
            program = map_refnet(network, args.ii, args.work, args.workers, args.seed,
                                 args.seconds, head=head, log=args.log, save=args.save, **options)
        except rp_map.MappingError as error:
            print(f"rp_sched: {error}", file=sys.stderr)
            return 1
    errors = rp_map.check(program)
    text = rp_map.format_config(program, network, args.source or args.net)
    command = " ".join(["dv/mapper/rp_sched.py"] + [arg for arg in (argv or sys.argv[1:])])
    text = f"# generated by {command}\n" + text.split("\n", 1)[1]
    if args.output:
        os.makedirs(os.path.dirname(os.path.abspath(args.output)), exist_ok=True)
        with open(args.output, "w") as handle:
            handle.write(text)
    else:
        sys.stdout.write(text)
    print(f"II {program.ii}, egress time {program.egress_time} "
          f"(EGRESS_PERIODS {program.egress_periods}, EGRESS_STEP {program.egress_step}), "
          f"latency {program.latency()} cycles", file=sys.stderr)
    print(f"utilization {100 * program.utilization():.1f} % of the MAC slots by network MACs, "
          f"{100 * program.executed_products() / (rp_map.LANES * rp_map.TILES * program.ii):.1f} % "
          f"by executed non-padding products", file=sys.stderr)
    print(f"link delays {program.link_delay}", file=sys.stderr)
    print(f"CP-SAT {program.solve_status} in {program.solve_seconds:.1f} s", file=sys.stderr)
    for error in errors:
        print(f"rp_sched: booking error: {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
