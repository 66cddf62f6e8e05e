#!/usr/bin/env python3
import argparse
import os
import sys
import time
from collections import defaultdict

from ortools.sat.python import cp_model

import rp_map
import rp_net
import rp_sched
from rp_map import COLS, ROWS, SRC_C, tile_id, tile_pos
from rp_sched import REGISTERS, ROUNDS, Flow, OneHot

# receiver tile, sender tile, latents of capture 0 and 1
# Receivers sit in both blocks, so four partial words cross the block boundary each way per row.
BOTH_WAYS = ([((r, 3), (r, 0), (4 * r, 4 * r + 1)) for r in range(ROWS)]
             + [((r, 1), (r, 2), (4 * r + 2, 4 * r + 3)) for r in range(ROWS)])
PARTIAL_WORD = 3
LATENT_WORD = 3


def cell_source(y, x):
    """Input word, activation pair and byte that carry cell (y, x)."""
    return y // 2, x // 2 + 4 * (y % 2), x % 2


def conv_cells(oy, ox):
    """Non-padding taps of one output pixel: (ky, kx, word, pair, byte)."""
    taps = []
    for ky in range(3):
        for kx in range(3):
            y, x = 2 * oy - 1 + ky, 2 * ox - 1 + kx
            if 0 <= y < 8 and 0 <= x < 8:
                taps.append((ky, kx) + cell_source(y, x))
    return taps


def default_candidates():
    """Pairs each link may carry: the pairs its own column or row of tiles reads."""
    candidates = {}
    for c in range(COLS):
        own = [c, 4 + c] + ([c - 1, 3 + c] if c else [])
        candidates[4 + c] = own
        candidates[12 + c] = own
    for r in range(ROWS):
        candidates[r] = [0, 4, 1, 5]
        candidates[8 + r] = [3, 7, 2, 6]
    return candidates


class TemplateError(rp_map.MappingError):
    pass


class TemplateScheduler(rp_sched.Scheduler):
    """Rings and the partner tail at fixed steps; CP-SAT places the input words and taps."""

    def __init__(self, network, ii, ring_start=(15, 15), delays=(0, 0),
                 candidates=None, margin=0, egress_limit=rp_sched.EGRESS_LIMIT):
        super().__init__(network, ii, egress_limit=egress_limit, margin=margin)
        self.pairs = BOTH_WAYS
        self.ring_start = tuple(ring_start)
        self.delay_range = delays
        self.candidates = candidates or default_candidates()
        self.conv_tiles = list(range(rp_map.TILES))
        self.stage_seconds = {}

    # TEMPLATE

    def round_window(self, block, q, low, high):
        return [self.round_start(block, q)]

    def tail_too_late(self, block, start):
        return False

    def round_start(self, block, q):
        start = self.ring_start[block]
        for _ in range(q):
            start = self.round_times(start)[-1]
        return start

    def ring_last_mac(self, block):
        return self.round_times(self.round_start(block, ROUNDS - 1))[-1]

    def tap_last(self, tile):
        """Latest tap: the first requant, a second one and the requant latency fit before round 0."""
        block = self.ring_block(tile)
        start = self.round_start(block, 0)
        latest = start - rp_map.RQ_LAT - 1 - rp_map.MAC_LAT
        while not self.op_time_ok(latest):
            latest -= 1
        return latest

    def ring_block(self, tile):
        return 0 if tile_pos(tile)[1] < COLS // 2 else 1

    def next_step(self, t):
        return self.first_step(t + 1)

    def plan_tail(self):
        """Partner exchange and egress at fixed offsets from the ring ends, as ops and values."""
        ops, values = [], []
        ready = [self.ring_last_mac(block) + rp_map.MAC_LAT for block in (0, 1)]
        rows = {}
        for r in range(ROWS):
            plan = {}

            # partials of (r,0) east to the C register of (r,3)
            sender, mid1, mid2, receiver = (tile_id(r, c) for c in range(COLS))
            adds = []
            for i, t_send in enumerate(self.steps_from(ready[0], 4)):
                group, half = divmod(i, 2)
                leave = self.next_step(t_send)
                hop1 = self.next_step(leave)
                hop2 = self.next_step(hop1)
                hop3 = self.next_step(hop2)
                use = self.next_step(hop3)
                ops.append((sender, t_send, "send", {"cap_send": 1, "cap_group": group,
                                                     "cap_high": half, "cap_dst": PARTIAL_WORD}))
                ops.append((sender, leave) + rp_map.route("e", SRC_C, PARTIAL_WORD))
                ops.append((mid1, hop1) + rp_map.route("e", rp_map.SRC_W))
                ops.append((mid2, hop2) + rp_map.route("e", rp_map.SRC_W))
                ops.append((receiver, hop3) + rp_map.route("c", rp_map.SRC_W))
                values.append((f"partial {i} of tile {sender}", (sender, f"ob{PARTIAL_WORD}"), [t_send], [leave]))
                values.append((f"partial {i} of tile {sender} in {mid1}W", (mid1, "W"), [leave], [hop1]))
                values.append((f"partial {i} of tile {sender} in {mid2}W", (mid2, "W"), [hop1], [hop2]))
                values.append((f"partial {i} of tile {sender} in {receiver}W", (receiver, "W"), [hop2], [hop3]))
                values.append((f"partial {i} of tile {sender} in {receiver}C", (receiver, "C"), [hop3], [use]))
                adds.append(use)
                plan.setdefault("sends_far", []).append((group, t_send))
            plan["partner_far"] = adds
            plan["through_mid2"] = hop2
            plan["through_receiver"] = hop3

            # partials of (r,2) west to the C register of (r,1)
            adds = []
            for i, t_send in enumerate(self.steps_from(ready[1], 4)):
                group, half = divmod(i, 2)
                leave = self.next_step(t_send)
                hop1 = self.next_step(leave)
                use = self.next_step(hop1)
                ops.append((mid2, t_send, "send", {"cap_send": 1, "cap_group": group,
                                                   "cap_high": half, "cap_dst": PARTIAL_WORD}))
                ops.append((mid2, leave) + rp_map.route("w", SRC_C, PARTIAL_WORD))
                ops.append((mid1, hop1) + rp_map.route("c", rp_map.SRC_E))
                values.append((f"partial {i} of tile {mid2}", (mid2, f"ob{PARTIAL_WORD}"), [t_send], [leave]))
                values.append((f"partial {i} of tile {mid2} in {mid1}E", (mid1, "E"), [leave], [hop1]))
                values.append((f"partial {i} of tile {mid2} in {mid1}C", (mid1, "C"), [hop1], [use]))
                adds.append(use)
                plan.setdefault("sends_near", []).append((group, t_send))
            plan["partner_near"] = adds
            rows[r] = plan

        # partner ops, latent requants and the latent words
        dense = self.dense
        latent_ready = {}
        for receiver_place, sender_place, latents in self.pairs:
            receiver = tile_id(*receiver_place)
            r = receiver_place[0]
            adds = rows[r]["partner_far" if receiver_place[1] == COLS - 1 else "partner_near"]
            requants = []
            for group in (0, 1):
                low, add = adds[2 * group], adds[2 * group + 1]
                ops.append((receiver, low, "partner", {"partner_op": rp_map.PARTNER_LOW}))
                ops.append((receiver, add, "partner", {"partner_op": rp_map.PARTNER_ADD0 + group}))
                values.append((f"partner low {group} of tile {receiver}", (receiver, "partner"), [low], [add]))
                requant = self.next_step(add)
                latent = latents[group]
                ops.append((receiver, requant, "rq",
                            {"rq_en": 1, "rq_src": rp_map.RQ_SRC_CAP0 + group,
                             "rq_dst": 2 * LATENT_WORD + group, "rq_mult": dense.mult[latent],
                             "rq_shift": dense.shift[latent], "rq_relu": dense.relu[latent]}))
                requants.append(requant)
            latent_ready[receiver] = (requants, self.first_step(max(requants) + rp_map.RQ_LAT))
        self.tail_rows = rows
        self.tail_requants = {tile: requants for tile, (requants, _) in latent_ready.items()}

        # latent words of (r,1) pass (r,2) and wait in the W register of (r,3)
        egress = 0
        moves = {}
        for r in range(ROWS):
            near, mid2, east = tile_id(r, 1), tile_id(r, 2), tile_id(r, 3)
            plan = rows[r]
            out1 = self.tail_out_times(ops, near, "route_e")
            out2 = self.tail_out_times(ops, mid2, "route_e")
            leave = max(latent_ready[near][1], plan["through_mid2"])
            while True:
                leave = self.first_step(leave)
                hop = self.next_step(leave)
                if leave not in out1 and hop not in out2 and hop >= plan["through_receiver"]:
                    break
                leave += 1
            moves[r] = (leave, hop)
            egress = max(egress, latent_ready[east][1], hop)
        while not (self.op_time_ok(egress) and egress % self.ii <= self.ii - 3):
            egress += 1
        if egress > self.egress_limit:
            raise TemplateError(f"the tail of rings at {self.ring_start} reaches the egress at "
                                f"{egress}, after {self.egress_limit}")
        for r in range(ROWS):
            near, mid2, east = tile_id(r, 1), tile_id(r, 2), tile_id(r, 3)
            leave, hop = moves[r]
            ops.append((near, leave) + rp_map.route("e", SRC_C, LATENT_WORD))
            ops.append((mid2, hop) + rp_map.route("e", rp_map.SRC_W))
            ops.append((east, egress) + rp_map.route("e", SRC_C, LATENT_WORD))
            ops.append((east, egress + 1) + rp_map.route("e", rp_map.SRC_W))
            values.append((f"latents of tile {near}", (near, f"ob{LATENT_WORD}"),
                           self.tail_requants[near], [leave]))
            values.append((f"latents of tile {near} in {mid2}W", (mid2, "W"), [leave], [hop]))
            values.append((f"latents of tile {near} in {east}W", (east, "W"), [hop], [egress + 1]))
            values.append((f"latents of tile {east}", (east, f"ob{LATENT_WORD}"),
                           self.tail_requants[east], [egress]))
        self.egress_time = egress
        self.tail_ops = ops
        self.tail_values = values

    @staticmethod
    def tail_out_times(ops, tile, kind):
        return {op[1] for op in ops if op[0] == tile and op[2] == kind}

    def book_tail(self):
        for tile, t, kind, fields in self.tail_ops:
            if kind.startswith("route_"):
                self.book(("out", tile, kind[-1]), t, 1)
                if fields[kind] == SRC_C:
                    self.book(("obsel", tile), t, 1)
            elif kind in ("rq", "partner", "send"):
                self.book((kind, tile), t, 1)
        for _, (tile, storage), writes, reads in self.tail_values:
            if storage in REGISTERS:
                first, resource = min(writes) + 1, ("reg", tile, storage)
            elif storage.startswith("ob"):
                first = min(writes) + (rp_map.RQ_LAT if len(writes) > 1 else 1)
                resource = ("ob", tile, int(storage[2:]))
            else:
                continue
            for t in range(first, max(reads) + 1):
                self.book(resource, t, 1)

    # INPUT WORDS

    def build_inputs(self):
        model = self.model
        low, high = self.delay_range
        self.delay = {}
        self.pair = {}
        for link in range(rp_map.LINKS):
            # A link that the template does not read keeps its reset pair and the least delay.
            if not self.candidates[link]:
                self.delay[link] = OneHot(model, f"delay{link}", [low])
                self.pair[link] = {rp_map.reset_pair(link): 1}
                continue
            self.delay[link] = OneHot(model, f"delay{link}", range(low, high + 1))
            self.pair[link] = {q: model.NewBoolVar(f"pair{link}={q}") for q in self.candidates[link]}
            model.AddExactlyOne(self.pair[link].values())
        need = defaultdict(set)
        for tile in self.conv_tiles:
            for _, _, word, pair, _ in conv_cells(*tile_pos(tile)):
                need[word, pair].add(tile)
        self.input_flows = {}
        for link in range(rp_map.LINKS):
            edge = rp_map.edge_register(link)
            delay = self.delay[link]
            for word in range(rp_map.FRAME_WORDS):
                arrivals = {word + d: b for d, b in delay.bits.items()
                            if rp_map.presented(self.ii, word, d)}
                consumers = set()
                for pair in self.candidates[link]:
                    consumers |= need[word, pair]

                # unread words still land in their register
                if not consumers:
                    for t, b in arrivals.items():
                        self.book(("reg",) + edge, t, b)
                    continue

                last = max(self.tap_last(tile) for tile in consumers)
                flow = Flow(f"in{link}.{word}", self.region(consumers | {edge[0]}), word + low, last)
                self.add_flow(flow, edge, lambda t, arrivals=arrivals: arrivals.get(t, 0))
                self.input_flows[link, word] = flow

    def build_conv(self):
        model = self.model
        ii = self.ii
        self.taps = {}
        self.conv_rq = {}
        for tile in self.conv_tiles:
            first = model.NewIntVar(0, 4 * ii, f"first_tap{tile}")
            last = model.NewIntVar(0, 4 * ii, f"last_tap{tile}")
            for ky, kx, word, pair, byte in conv_cells(*tile_pos(tile)):
                bits = {}
                for link in range(rp_map.LINKS):
                    flow = self.input_flows.get((link, word))
                    if pair not in self.candidates[link] or flow is None or tile not in flow.tiles:
                        continue
                    for t in self.window(word + self.delay_range[0], self.tap_last(tile)):
                        held = self.present(flow, tile, t)
                        if not held:
                            continue
                        b = model.NewBoolVar(f"tap{tile}.{ky}{kx}.{link}@{t}")
                        model.AddImplication(b, self.pair[link][pair])
                        model.AddBoolOr(held).OnlyEnforceIf(b)
                        self.book(("mac", tile), t, b)
                        bits[link, t] = b
                if not bits:
                    raise TemplateError(f"no link can bring cell {ky}{kx} to tile {tile}")
                model.AddExactlyOne(bits.values())
                expr = sum(t * b for (_, t), b in bits.items())
                model.Add(first <= expr)
                model.Add(last >= expr)
                self.taps[tile, (ky, kx)] = bits
            for lane in range(rp_map.LANES):
                choice = OneHot(model, f"crq{tile}.{lane}", self.window(4, self.tap_last(tile) + 20))
                model.Add(choice.expr >= last + rp_map.MAC_LAT)
                model.Add(choice.expr <= first + rp_map.MAC_LAT + ii - 1)
                for t, b in choice.bits.items():
                    self.book(("rq", tile), t, b)
                self.conv_rq[tile, lane] = choice

    # MODEL

    def build(self):
        self.plan_tail()
        self.build_inputs()
        self.build_conv()
        self.build_rings()
        self.book_tail()
        model = self.model
        for key, terms in self.buckets.items():
            fixed = sum(term for term in terms if isinstance(term, int))
            free = [term for term in terms if not isinstance(term, int)]
            if fixed > 1:
                raise TemplateError(f"the template books {key} twice")
            if free and (len(free) > 1 or fixed):
                model.Add(sum(free) <= 1 - fixed)

    def solve(self, seconds=120.0, workers=3, seed=1, log=False, work=None):
        begin = time.monotonic()
        self.build()
        self.stage_seconds["build"] = time.monotonic() - begin
        solver = cp_model.CpSolver()
        parameters = solver.parameters
        parameters.max_time_in_seconds = seconds
        if work is not None:
            parameters.max_deterministic_time = work
        parameters.num_workers = workers
        parameters.random_seed = seed
        parameters.log_search_progress = log
        begin = time.monotonic()
        status = solver.Solve(self.model)
        self.solve_seconds = time.monotonic() - begin
        self.stage_seconds["inputs"] = self.solve_seconds
        self.status = solver.StatusName(status)
        if status not in (cp_model.OPTIMAL, cp_model.FEASIBLE):
            return None
        self.use_solution(solver.ResponseProto().solution)
        return self.solver

    # PROGRAM

    def to_program(self):
        solver = self.solver
        ii = self.ii
        program = rp_map.Program(ii, self.egress_time // ii, self.egress_time % ii)
        program.link_delay = [self.delay[link].value(solver) for link in range(rp_map.LINKS)]
        program.link_pair = [[q for q, b in self.pair[link].items() if solver.Value(b)][0]
                             for link in range(rp_map.LINKS)]
        program.useful_macs = rp_map.network_macs(self.network)
        self.program = program
        self.flow_reads = defaultdict(list)
        self.emit_conv()
        self.emit_rings()
        self.emit_tail()
        for flow in self.flows:
            self.emit_flow(flow)
        return program

    def chosen_taps(self, tile):
        solver = self.solver
        chosen = []
        for ky, kx, word, pair, byte in conv_cells(*tile_pos(tile)):
            link, t = [key for key, b in self.taps[tile, (ky, kx)].items() if solver.Value(b)][0]
            chosen.append((t, ky, kx, link, word, byte))
        return sorted(chosen)

    def emit_tail(self):
        program = self.program
        for tile, t, kind, fields in self.tail_ops:
            program.add(tile, t, kind, fields)
        for name, storage, writes, reads in self.tail_values:
            program.add_value(name, storage, writes, reads)
        for r in range(ROWS):
            plan = self.tail_rows[r]
            for stile, key in ((tile_id(r, 0), "sends_far"), (tile_id(r, 2), "sends_near")):
                for group in (0, 1):
                    program.add_value(f"partial sum {group} of tile {stile}", (stile, f"cap{group}"),
                                      self.ring_macs[stile],
                                      [t for g, t in plan[key] if g == group])
            for rtile, key in ((tile_id(r, 3), "partner_far"), (tile_id(r, 1), "partner_near")):
                adds = plan[key]
                for group in (0, 1):
                    program.add_value(f"latent sum {group} of tile {rtile}", (rtile, f"cap{group}"),
                                      self.ring_macs[rtile] + [adds[2 * group + 1]],
                                      [self.tail_requants[rtile][group]])


def map_refnet(network, ii=32, seconds=120.0, workers=3, seed=1, log=False, work=None, **options):
    scheduler = TemplateScheduler(network, ii, **options)
    if scheduler.solve(seconds, workers, seed, log, work) is None:
        raise rp_map.MappingError(f"no input schedule for rings at {scheduler.ring_start}: "
                                  f"CP-SAT {scheduler.status} after {scheduler.solve_seconds:.1f} s")
    program = scheduler.to_program()
    program.solve_seconds = scheduler.solve_seconds
    program.solve_status = scheduler.status
    program.stage_seconds = dict(scheduler.stage_seconds)
    return program


def main(argv=None):
    parser = argparse.ArgumentParser(description="Map the reference network from the ring template.")
    parser.add_argument("net")
    parser.add_argument("-o", "--output")
    parser.add_argument("--ii", type=int, default=32)
    parser.add_argument("--ring", type=int, nargs=2, default=(15, 15), metavar=("BLOCK0", "BLOCK1"))
    parser.add_argument("--delays", type=int, nargs=2, default=(0, 0))
    parser.add_argument("--margin", type=int, default=0)
    parser.add_argument("--pairs", type=int, nargs=rp_map.LINKS,
                        help="fixed pair of every link, -1 for a link that is not read")
    parser.add_argument("--seconds", type=float, default=120.0)
    parser.add_argument("--workers", type=int, default=3)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--log", action="store_true")
    args = parser.parse_args(argv)
    network = rp_net.read(args.net)
    try:
        program = map_refnet(network, args.ii, args.seconds, args.workers, args.seed, args.log,
                             ring_start=args.ring, delays=tuple(args.delays), margin=args.margin,
                             candidates=({link: [q] if q >= 0 else [] for link, q in enumerate(args.pairs)}
                                         if args.pairs else None))
    except rp_map.MappingError as error:
        print(f"rp_template: {error}", file=sys.stderr)
        return 1
    errors = rp_map.check(program)
    text = rp_map.format_config(program, network, args.net)
    if args.output:
        os.makedirs(os.path.dirname(os.path.abspath(args.output)), exist_ok=True)
        with open(args.output, "w") as handle:
            handle.write(text)
    print(program.summary(), file=sys.stderr)
    print(f"pairs {program.link_pair}, delays {program.link_delay}", file=sys.stderr)
    print(f"CP-SAT {program.solve_status}, stages {program.stage_seconds}", file=sys.stderr)
    for error in errors[:20]:
        print(f"rp_template: booking error: {error}", file=sys.stderr)
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
