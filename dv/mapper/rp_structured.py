#!/usr/bin/env python3
"""Structured mappings of one-layer networks onto the 4x4 array.

local64: each input word travels east along its row and south along its column, so
tile (r, c) sees the row activations of row r and the column activations of column c,
and the two tiles at the east end of each row compute four latents from them.

dense64: each frame is first parked in the row and column chains (tile (r, c) holds row
word 3-c in W and column word 3-r in N after step 3). Two streams then rotate in
opposite directions around a Hamiltonian cycle of the array for 16 steps, so every tile
sees every link word once and computes two whole dot products in quad mode.
"""
import random

import rp_map
import rp_net
from rp_map import Program

ROW_LINK_CELLS = [[cell for word in range(4) for cell in rp_map.link_cells(row, word)]
                  for row in range(4)]
COL_LINK_CELLS = [[cell for word in range(4) for cell in rp_map.link_cells(4 + col, word)]
                  for col in range(4)]

# LATENT PLACEMENT
# Tile (r, 3) computes latents 4r and 4r+1, tile (r, 2) latents 4r+2 and 4r+3.
COMPUTE_COLS = (3, 2)
LAST_MAC = 6
REDUCE_FIRST = LAST_MAC + 2
REQUANT_FIRST = REDUCE_FIRST + 4
FORWARD_FIRST = REQUANT_FIRST + rp_map.DELAY["rq"]
EGRESS_STEP = FORWARD_FIRST + 2


def add_pair_tail(program, layer, tile, outputs, mac_times, reduce_first, egress_step):
    """Reduce both lane groups, requantize the two outputs and pack them into one word."""
    requant_first = reduce_first + 4
    forward_first = requant_first + rp_map.DELAY["rq"]
    for lane in range(4):
        program.add(tile, reduce_first + lane, "red",
                    {"red_op": rp_map.RED_LOAD if lane == 0 else rp_map.RED_ADD,
                     "red_bank": 0, "red_lane": lane})
    for index, output in enumerate(outputs):
        program.add(tile, requant_first + index, "rq",
                    {"rq_en": 1, "rq_src": rp_map.RQ_SRC_CAP0 + index,
                     "rq_mult": layer.mult[output], "rq_shift": layer.shift[output],
                     "rq_relu": layer.relu[output]})
    program.add(tile, forward_first, "fwd", {"fwd_op": rp_map.FWD_RQ_LO})
    program.add(tile, forward_first + 1, "fwd", {"fwd_op": rp_map.FWD_RQ_HI})
    program.add_value(f"bank A {tile}", (tile, "bank0"), list(mac_times),
                      range(reduce_first, reduce_first + 4))
    for index in range(2):
        program.add_value(f"capture {index} {tile}", (tile, f"cap{index}"),
                          range(reduce_first, reduce_first + 4), [requant_first + index])
        program.add_value(f"latent {outputs[index]}", (tile, "rq"),
                          [requant_first + index], [forward_first + index])
    program.add_value(f"latent pair {tile}", (tile, "out"),
                      [forward_first, forward_first + 1], [egress_step])


def add_row_egress(program, egress_step):
    """Tile (r, 3) sends its own pair, then the pair of tile (r, 2) one step later."""
    tid = rp_map.tile_id
    for row in range(4):
        program.add(tid(row, 2), egress_step, "route_e", {"route_e": rp_map.SRC_C})
        program.add(tid(row, 3), egress_step, "route_e", {"route_e": rp_map.SRC_C})
        program.add(tid(row, 3), egress_step + 1, "route_e", {"route_e": rp_map.SRC_W})
        program.add_value(f"latents {4 * row + 2} {4 * row + 3} in tile {tid(row, 3)}",
                          (tid(row, 3), "W"), [egress_step], [egress_step + 1])


def latent_tile(latent):
    row, slot = divmod(latent, 4)
    return row, COMPUTE_COLS[slot // 2], slot % 2


def receptive_field(latent):
    row, col, _ = latent_tile(latent)
    return set(ROW_LINK_CELLS[row]) | set(COL_LINK_CELLS[col])


def generate_local64(seed):
    """Dense 64 -> 16 whose weights are zero outside each latent's receptive field."""
    rng = random.Random(seed)
    gain, mask = rp_net.random_front_end(rng)
    weights = []
    for latent in range(rp_net.LATENTS):
        field = receptive_field(latent)
        weights.extend(rng.randint(-20, 31) if cell in field else 0 for cell in range(rp_net.CELLS))
    layer = rp_net.Layer("dense", (rp_net.CELLS, rp_net.LATENTS), weights,
                         [1] * rp_net.LATENTS, [0] * rp_net.LATENTS, [1] * rp_net.LATENTS)
    network = rp_net.Network(gain, mask, [layer])
    rp_net.fit_scales(network, 0, rng)
    network.validate()
    return network


def is_local64(network):
    if len(network.layers) != 1 or network.layers[0].kind != "dense":
        return False
    layer = network.layers[0]
    if layer.dims != (rp_net.CELLS, rp_net.LATENTS):
        return False
    return all(layer.weight(latent, cell) == 0
               for latent in range(rp_net.LATENTS)
               for cell in range(rp_net.CELLS) if cell not in receptive_field(latent))


def map_local64(network, ii=32, egress_time=EGRESS_STEP):
    if not is_local64(network):
        raise rp_map.MappingError("not a locally connected 64 -> 16 layer")
    if egress_time < EGRESS_STEP:
        raise rp_map.MappingError(f"egress at {egress_time}, before the latents are ready")
    if egress_time % ii > ii - 3:
        raise rp_map.MappingError(f"egress step {egress_time % ii} above II-3")
    layer = network.layers[0]
    program = Program(ii, egress_time // ii, egress_time % ii)
    tid = rp_map.tile_id

    # ROW AND COLUMN STREAMS
    for row in range(4):
        for col in range(3):
            for word in range(4):
                program.add(tid(row, col), word + col, "route_e", {"route_e": rp_map.SRC_W})
    for col in COMPUTE_COLS:
        for row in range(3):
            for word in range(4):
                program.add(tid(row, col), word + row, "route_s", {"route_s": rp_map.SRC_N})

    # DOT PRODUCTS
    pair = rp_map.QUAD_PAIRS.index(("N", "W"))
    for row in range(4):
        for col in COMPUTE_COLS:
            tile = tid(row, col)
            slot = COMPUTE_COLS.index(col)
            outputs = (4 * row + 2 * slot, 4 * row + 2 * slot + 1)
            first = min(row, col)
            mac_times = list(range(first, LAST_MAC + 1))
            for time in mac_times:
                col_word = time - row
                row_word = time - col
                cells = []
                cells += (list(rp_map.link_cells(4 + col, col_word)) if 0 <= col_word < 4
                          else [None, None])
                cells += (list(rp_map.link_cells(row, row_word)) if 0 <= row_word < 4
                          else [None, None])
                weights = [0 if cell is None else layer.weight(out, cell)
                           for out in outputs for cell in cells]
                useful = sum(1 for cell in cells if cell is not None) * 2
                program.add(tile, time, "mac",
                            {"mac_en": 1, "mac_bank": 0, "mac_clear": int(time == first),
                             "mac_mode": rp_map.MODE_QUAD, "mac_sel": pair},
                            weights, useful=useful)
            add_pair_tail(program, layer, tile, outputs, mac_times, REDUCE_FIRST, egress_time)

    add_row_egress(program, egress_time)
    return program


# DENSE 64 -> 16 ON TWO COUNTER-ROTATING RINGS
CYCLE = [(0, 0), (0, 1), (0, 2), (0, 3), (1, 3), (1, 2), (1, 1), (2, 1),
         (2, 2), (2, 3), (3, 3), (3, 2), (3, 1), (3, 0), (2, 0), (1, 0)]
RING_FIRST = 4
RING_STEPS = 16
DENSE_LAST_MAC = RING_FIRST + RING_STEPS - 1
DENSE_REDUCE = DENSE_LAST_MAC + 2
DENSE_REQUANT = DENSE_REDUCE + 4
DENSE_FORWARD = DENSE_REQUANT + rp_map.DELAY["rq"]
DENSE_EGRESS = DENSE_FORWARD + 2


def side_towards(tile, other):
    """Crossbar output of tile that reaches other, and the register it lands in."""
    for direction in "nesw":
        neighbour, register = rp_map.neighbour(rp_map.tile_id(*tile), direction)
        if neighbour == rp_map.tile_id(*other):
            return direction, register
    raise ValueError(f"{tile} and {other} are not neighbours")


def register_from(tile, other):
    """Input register of tile loaded by its neighbour other."""
    return side_towards(other, tile)[1]


def map_dense64_ring(network, ii=32):
    layer = network.layers[0]
    if len(network.layers) != 1 or layer.dims != (rp_net.CELLS, rp_net.LATENTS):
        raise rp_map.MappingError("not a 64 -> 16 dense layer")
    if ii < DENSE_EGRESS + 3:
        raise rp_map.MappingError(f"II {ii} below {DENSE_EGRESS + 3}")
    program = Program(ii, 0, DENSE_EGRESS)
    tid = rp_map.tile_id
    size = len(CYCLE)

    # PARKING
    for row in range(4):
        for col in range(3):
            for time in range(col, 3):
                program.add(tid(row, col), time, "route_e", {"route_e": rp_map.SRC_W})
    for col in range(4):
        for row in range(3):
            for time in range(row, 3):
                program.add(tid(row, col), time, "route_s", {"route_s": rp_map.SRC_N})
    parked_w = {(r, c): rp_map.link_cells(r, 3 - c) for r in range(4) for c in range(4)}
    parked_n = {(r, c): rp_map.link_cells(4 + c, 3 - r) for r in range(4) for c in range(4)}

    # RINGS
    reductions = {}
    # Stream 1 runs forward along CYCLE and stream 2 backward; at every step each tile
    # holds one word of each, in the registers facing its two ring neighbours.
    holding = {}
    for index, tile in enumerate(CYCLE):
        succ = CYCLE[(index + 1) % size]
        pred = CYCLE[(index - 1) % size]
        for offset in range(RING_STEPS):
            time = RING_FIRST + offset
            first = CYCLE[(index - offset) % size]
            second = CYCLE[(index + offset) % size]
            reg1 = "W" if offset == 0 else register_from(tile, pred)
            reg2 = "N" if offset == 0 else register_from(tile, succ)
            holding[(tile, time)] = ((reg1, parked_w[first]), (reg2, parked_n[second]))
            if offset < RING_STEPS - 1:
                out1, _ = side_towards(tile, succ)
                out2, _ = side_towards(tile, pred)
                program.add(tid(*tile), time, f"route_{out1}",
                            {f"route_{out1}": rp_map.SOURCE_OF_REG[reg1]})
                program.add(tid(*tile), time, f"route_{out2}",
                            {f"route_{out2}": rp_map.SOURCE_OF_REG[reg2]})

    # DOT PRODUCTS
    for row in range(4):
        for col in COMPUTE_COLS:
            tile = tid(row, col)
            slot = COMPUTE_COLS.index(col)
            outputs = (4 * row + 2 * slot, 4 * row + 2 * slot + 1)
            mac_times = range(RING_FIRST, DENSE_LAST_MAC + 1)
            for time in mac_times:
                (reg1, cells1), (reg2, cells2) = holding[((row, col), time)]
                order = sorted([(reg1, cells1), (reg2, cells2)],
                               key=lambda item: rp_map.OPERAND_REGS.index(item[0]))
                pair = rp_map.QUAD_PAIRS.index((order[0][0], order[1][0]))
                cells = list(order[0][1]) + list(order[1][1])
                weights = [layer.weight(out, cell) for out in outputs for cell in cells]
                program.add(tile, time, "mac",
                            {"mac_en": 1, "mac_bank": 0, "mac_clear": int(time == RING_FIRST),
                             "mac_mode": rp_map.MODE_QUAD, "mac_sel": pair},
                            weights, useful=8)
            add_pair_tail(program, layer, tile, outputs, mac_times, DENSE_REDUCE, DENSE_EGRESS)

    add_row_egress(program, DENSE_EGRESS)
    return program


# REFERENCE NETWORK
# Conv 1x8x8 -> 8x4x4 with pixel (oy, ox) in tile (oy, ox) and the 8 filters on the
# lanes, then dense 128 -> 16 in two blocks of columns. Each block owns the conv
# outputs of its two columns and rotates them around its own ring, so every tile of the
# block sees the 32 words of its half. Tile (r, 0) and (r, 1) send their partials along
# row r to (r, 3) and (r, 2), which finish the latents and drive the egress.
BLOCK_RINGS = ([(0, 0), (0, 1), (1, 1), (2, 1), (3, 1), (3, 0), (2, 0), (1, 0)],
               [(0, 2), (0, 3), (1, 3), (2, 3), (3, 3), (3, 2), (2, 2), (1, 2)])
CONV_CHANNELS = 8
STREAM_LAG = 2
DENSE_STEPS = 18
PARTNER_OF = {0: 3, 1: 2}


def is_refnet(network):
    if len(network.layers) != 2:
        return False
    conv, dense = network.layers
    return (conv.kind == "conv3x3s2" and conv.dims == (1, 8, 8, CONV_CHANNELS)
            and dense.kind == "dense" and dense.dims == (128, rp_net.LATENTS))


class Booking:
    """Modulo-II reservation of field groups and storage, in front of a Program."""

    def __init__(self, program):
        self.program = program
        self.ii = program.ii
        self.slots = {}
        self.owners = {}

    def usable(self, time):
        return time >= 0 and time % self.ii != self.ii - 1

    def after(self, time, count=1):
        while count:
            time += 1
            if self.usable(time):
                count -= 1
        return time

    def before(self, time, count=1):
        while count:
            time -= 1
            if self.usable(time):
                count -= 1
        return time

    def slot_free(self, tile, kind, time):
        return self.usable(time) and (tile, kind, time % self.ii) not in self.slots

    def add(self, tile, time, kind, fields, weights=None, useful=0):
        if not self.slot_free(tile, kind, time):
            raise rp_map.MappingError(f"{kind} of tile {tile} at {time} is taken")
        self.slots[(tile, kind, time % self.ii)] = fields
        return self.program.add(tile, time, kind, fields, weights, useful)

    def free(self, tile, element, time, name):
        return self.owners.get((tile, element, time % self.ii), name) == name

    def own(self, tile, element, first, last, name):
        for time in range(first, last + 1):
            if not self.free(tile, element, time, name):
                owner = self.owners[(tile, element, time % self.ii)]
                raise rp_map.MappingError(f"{name} meets {owner} in {element} of tile {tile} at {time}")
            self.owners[(tile, element, time % self.ii)] = name

    def value(self, name, storage, writes, reads):
        delay = rp_map.DELAY[storage[1]]
        last = max([max(writes)] + [time - delay for time in reads])
        self.own(storage[0], storage[1], min(writes), last, name)
        return self.program.add_value(name, storage, writes, reads)


class Word:
    """One routed word and the register segments it occupies."""

    def __init__(self, name):
        self.name = name
        self.segments = {}

    def write(self, tile, element, time):
        self.segments.setdefault((tile, element), {})[time] = []

    def read(self, tile, element, time):
        writes = [w for w in self.segments[(tile, element)] if w < time]
        self.segments[(tile, element)][max(writes)].append(time)

    def commit(self, booking):
        for (tile, element), segments in self.segments.items():
            for write, reads in segments.items():
                if reads:
                    booking.value(self.name, (tile, element), [write], reads)


def route_word(booking, word, present, tile, taps, rng, horizon=30):
    """Bring word to tile and book one MAC per tap while it is held there.

    present holds the (tile, element, time) states in which word is readable. Paths are
    searched one time layer at a time, keeping the cheapest way into every state."""
    start = min(time for _, _, time in present)
    cost = {state: 0 for state in present}
    parent = {state: None for state in present}
    layers = {}
    for state in present:
        layers.setdefault(state[2], []).append(state)
    best = None
    for time in range(start, start + horizon):
        if best is not None and time >= best[0][-1]:
            break
        layer = layers.get(time, [])
        rng.shuffle(layer)
        for state in layer:
            place, element, _ = state
            if place == tile:
                found = tap_times(booking, word.name, place, element, time, len(taps))
                if found:
                    key = (found[-1], cost[state] + found[-1] - time)
                    if best is None or key < best[2]:
                        best = (found, state, key)
            moves = []
            if booking.free(place, element, time, word.name):
                moves.append(((place, element, time + 1), ("hold",), 0.5 if element == "C" else 1))
            if booking.usable(time) and element != "C":
                for direction in "nesw":
                    other, register = rp_map.neighbour(place, direction)
                    if (other is not None and booking.slot_free(place, f"route_{direction}", time)
                            and booking.free(other, register, time, word.name)):
                        moves.append(((other, register, time + 1), ("route", direction), 2))
                if (booking.slot_free(place, "route_c", time)
                        and booking.free(place, "C", time, word.name)):
                    moves.append(((place, "C", time + 1), ("route", "c"), 1.5))
            for nxt, action, price in moves:
                total = cost[state] + price
                if nxt in present:
                    continue
                if nxt not in cost or total < cost[nxt]:
                    if nxt not in cost:
                        layers.setdefault(time + 1, []).append(nxt)
                    cost[nxt] = total
                    parent[nxt] = (state, action)
    if best is None:
        raise rp_map.MappingError(f"{word.name} cannot reach tile {tile}")
    times, state, _ = best

    # commit the path, then the taps
    path = []
    while parent[state] is not None:
        previous, action = parent[state]
        path.append((previous, action, state))
        state = previous
    for (place, element, time), action, (other, register, _) in reversed(path):
        if action[0] == "hold":
            booking.own(place, element, time, time, word.name)
            present.add((place, element, time + 1))
            continue
        kind = f"route_{action[1]}"
        booking.add(place, time, kind, {kind: rp_map.SOURCE_OF_REG[element]})
        word.read(place, element, time)
        word.write(other, register, time)
        booking.own(other, register, time, time, word.name)
        present.add((other, register, time + 1))
    _, element, arrival = best[1]
    for time in range(arrival, times[-1]):
        booking.own(tile, element, time, time, word.name)
        present.add((tile, element, time + 1))
    for time in times:
        word.read(tile, element, time)
    return times, element


def tap_times(booking, name, tile, element, time, count, limit=12):
    times = []
    for step in range(time, time + limit):
        if booking.usable(step) and booking.slot_free(tile, "mac", step):
            times.append(step)
            if len(times) == count:
                return times
        if not booking.free(tile, element, step, name):
            return None
    return None


def conv_consumers(link, word):
    """Tiles that use an input word, with (byte, ky, kx) of each tap."""
    consumers = []
    if link < 4:
        pair, rows = link, [(word, 1)]
    else:
        pair, rows = link - 4, [(word, 2), (word + 1, 0)]
    for oy, ky in rows:
        if oy > 3:
            continue
        consumers.append(((oy, pair), [(0, ky, 1), (1, ky, 2)]))
        if pair < 3:
            consumers.append(((oy, pair + 1), [(1, ky, 0)]))
    return consumers


def map_conv(booking, conv, rng):
    """Route the frame words to the conv tiles and book their taps; last tap per tile."""
    words = {}

    # PARKING
    # Every frame word first shifts along its row or column chain, so that after step 3
    # word k of a link rests 3-k tiles in from the edge and can wait there.
    for link in range(8):
        for k in range(rp_map.FRAME_WORDS):
            name = f"input word {k} link {link}"
            word = Word(name)
            for hop in range(4 - k):
                if link < 4:
                    tile, register, out = rp_map.tile_id(link, hop), "W", "e"
                else:
                    tile, register, out = rp_map.tile_id(hop, link - 4), "N", "s"
                write = k + hop - 1
                word.write(tile, register, write)
                booking.own(tile, register, write, write, name)
                if hop < 3 - k:
                    word.read(tile, register, write + 1)
                    if k == 0:
                        for time in range(hop, 3):
                            booking.add(tile, time, f"route_{out}", {f"route_{out}": rp_map.SOURCE_OF_REG[register]})
            words[(link, k)] = (word, {(tile, register, rp_map.FRAME_WORDS - 1)})
    taps = {tile: [] for tile in range(rp_map.TILES)}
    order = list(words)
    rng.shuffle(order)
    for link, k in order:
        word, present = words[(link, k)]
        for (row, col), tap_list in conv_consumers(link, k):
            tile = rp_map.tile_id(row, col)
            times, element = route_word(booking, word, present, tile, tap_list, rng)
            for time, (byte, ky, kx) in zip(times, tap_list):
                booking.slots[(tile, "mac", time % booking.ii)] = "tap"
                taps[tile].append((time, element, byte, ky, kx))
        word.commit(booking)
    last = {}
    for tile, tile_taps in taps.items():
        tile_taps.sort()
        for number, (time, element, byte, ky, kx) in enumerate(tile_taps):
            weights = [conv.weights[(oc * 3 + ky) * 3 + kx] for oc in range(CONV_CHANNELS)]
            booking.program.add(tile, time, "mac",
                        {"mac_en": 1, "mac_bank": 0, "mac_clear": int(number == 0),
                         "mac_mode": rp_map.MODE_BCAST,
                         "mac_sel": 2 * rp_map.OPERAND_REGS.index(element) + byte},
                        weights, useful=rp_map.LANES)
        last[tile] = tile_taps[-1][0]
    return taps, last


def ring_registers(ring, index):
    tile = ring[index]
    pred = ring[(index - 1) % len(ring)]
    succ = ring[(index + 1) % len(ring)]
    return register_from(tile, pred), register_from(tile, succ)


def dense_outputs(row, col):
    return (4 * row, 4 * row + 1) if col in (0, 3) else (4 * row + 2, 4 * row + 3)


def dense_input(row, col, channel):
    return (channel * 4 + row) * 4 + col


def map_refnet(network, ii=32, attempts=40):
    if not is_refnet(network):
        raise rp_map.MappingError("not the reference conv 1x8x8 -> 8x4x4, dense 128 -> 16 network")
    best = None
    failures = {}
    for seed in range(attempts):
        try:
            program = build_refnet(network, ii, random.Random(seed))
        except rp_map.MappingError as error:
            failures[str(error)] = failures.get(str(error), 0) + 1
            continue
        if best is None or program.latency() < best.latency():
            best = program
    if best is None:
        common = max(failures, key=failures.get)
        raise rp_map.MappingError(f"no mapping at II {ii} in {attempts} attempts ({common})")
    return best


def build_refnet(network, ii, rng):
    conv, dense = network.layers
    program = Program(ii)
    booking = Booking(program)
    tid = rp_map.tile_id
    size = len(BLOCK_RINGS[0])

    # CONVOLUTION
    _, last_tap = map_conv(booking, conv, rng)
    # Bank visible 2 steps after the last tap, then requant 2, pack 2 and one hop.
    theta = {0: booking.after(max(last_tap.values()), 7)}
    for step in range(1, DENSE_STEPS + 1):
        theta[step] = booking.after(theta[step - 1])
    for step in range(-1, -6, -1):
        theta[step] = booking.before(theta[step + 1])

    # CONV REQUANT AND PACKING
    # Words go out on the rings at these steps: w0 and w2 forward, w1 and w3 backward.
    send = [theta[-1], theta[STREAM_LAG - 1], theta[size - 1], theta[size + STREAM_LAG - 1]]
    for tile in range(rp_map.TILES):
        rq_times = []
        for index, time in enumerate(send):
            forward = (booking.before(time, 2), booking.before(time, 1))
            for half, fwd_time in enumerate(forward):
                channel = 2 * index + half
                rq_time = fwd_time - rp_map.DELAY["rq"]
                booking.add(tile, rq_time, "rq",
                            {"rq_en": 1, "rq_bank": 0, "rq_src": channel,
                             "rq_mult": conv.mult[channel * 16 + tile],
                             "rq_shift": conv.shift[channel * 16 + tile],
                             "rq_relu": conv.relu[channel * 16 + tile]})
                booking.add(tile, fwd_time, "fwd", {"fwd_op": (rp_map.FWD_RQ_LO, rp_map.FWD_RQ_HI)[half]})
                booking.value(f"channel {channel} of tile {tile}", (tile, "rq"), [rq_time], [fwd_time])
                rq_times.append(rq_time)
            booking.value(f"conv word {index} of tile {tile}", (tile, "out"), list(forward), [time])
        taps = sorted(op.time for op in program.ops if op.tile == tile and op.kind == "mac")
        if rq_times[0] < taps[-1] + rp_map.DELAY["bank0"]:
            raise rp_map.MappingError(f"tile {tile} requantizes before its last tap")
        booking.value(f"conv bank of tile {tile}", (tile, "bank0"), taps, rq_times)

    # RINGS
    reductions = {}
    # Stream 1 carries w0 then w2 forward, stream 2 carries w1 then w3 backward, STREAM_LAG
    # steps behind so that the packer can hand out one word at a time.
    for ring in BLOCK_RINGS:
        for index, (row, col) in enumerate(ring):
            tile = tid(row, col)
            succ, pred = ring[(index + 1) % size], ring[(index - 1) % size]
            reg1, reg2 = ring_registers(ring, index)
            out1, _ = side_towards((row, col), succ)
            out2, _ = side_towards((row, col), pred)
            held = {}
            for step in range(-1, 2 * size - 1):
                source = rp_map.SRC_C if step in (-1, size - 1) else rp_map.SOURCE_OF_REG[reg1]
                booking.add(tile, theta[step], f"route_{out1}", {f"route_{out1}": source})
            for step in range(STREAM_LAG - 1, 2 * size + STREAM_LAG - 1):
                lagged = step - STREAM_LAG
                source = (rp_map.SRC_C if lagged in (-1, size - 1)
                          else rp_map.SOURCE_OF_REG[reg2])
                booking.add(tile, theta[step], f"route_{out2}", {f"route_{out2}": source})
            for step in range(2 * size):
                phase, offset = divmod(step, size)
                origin = ring[(index - 1 - offset) % size]
                held[(reg1, step)] = (origin, 2 * phase)
                origin = ring[(index + 1 + offset) % size]
                held[(reg2, step + STREAM_LAG)] = (origin, 2 * phase + 1)
            outputs = dense_outputs(row, col)
            mac_times = []
            for step in range(DENSE_STEPS):
                parts = {}
                for register in (reg1, reg2):
                    if (register, step) in held:
                        parts[register] = held[(register, step)]
                order = sorted((reg1, reg2), key=rp_map.OPERAND_REGS.index)
                weights = []
                useful = 0
                for out in outputs:
                    for register in order:
                        if register not in parts:
                            weights += [0, 0]
                            continue
                        (o_row, o_col), word = parts[register]
                        for half in range(2):
                            index_in = dense_input(o_row, o_col, 2 * word + half)
                            weights.append(dense.weight(out, index_in))
                            useful += 1
                booking.add(tile, theta[step], "mac",
                            {"mac_en": 1, "mac_bank": 1, "mac_clear": int(step == 0),
                             "mac_mode": rp_map.MODE_QUAD,
                             "mac_sel": rp_map.QUAD_PAIRS.index(tuple(order))},
                            weights, useful=useful)
                mac_times.append(theta[step])
                for register in parts:
                    reads = [theta[step]]
                    booking.value(f"ring word at {register} of tile {tile}", (tile, register),
                                  [theta[step - 1]], reads)
            reduce_times = [booking.after(mac_times[-1], 2)]
            for lane in range(1, 4):
                reduce_times.append(booking.after(reduce_times[-1]))
            for lane, time in enumerate(reduce_times):
                booking.add(tile, time, "red", {"red_op": rp_map.RED_LOAD if lane == 0 else rp_map.RED_ADD,
                                               "red_bank": 1, "red_lane": lane})
            booking.value(f"dense bank of tile {tile}", (tile, "bank1"), mac_times, reduce_times)
            reductions[tile] = reduce_times
    captured = booking.after(reduce_times[-1])

    # PARTNER SUMS
    # The nearer pair goes first, so its receiver (r, 2) is also free of passing words
    # when the far pair's words cross it.
    egress_ready = []
    latent_words = {}
    for row in range(4):
        start = captured
        for sender in (1, 0):
            receiver = PARTNER_OF[sender]
            path = [tid(row, col) for col in range(sender, receiver + 1)]
            adds, sends = transfer_partials(booking, path, start)
            start = booking.after(start, 3)
            rq_times, forwards = requant_latents(booking, dense, path[-1], dense_outputs(row, receiver), adds)
            latent_words[path[-1]] = forwards
            egress_ready.append(booking.after(forwards[-1]))
            for group in range(2):
                booking.value(f"capture {group} of tile {path[0]}", (path[0], f"cap{group}"),
                              reductions[path[0]], sends[2 * group:2 * group + 2])
                booking.value(f"capture {group} of tile {path[-1]}", (path[-1], f"cap{group}"),
                              reductions[path[-1]] + [adds[group]], [rq_times[group]])

    # EGRESS
    egress = max(egress_ready)
    while egress % ii > ii - 3 or not booking.usable(egress + 1):
        egress += 1
    program.egress_periods, program.egress_step = divmod(egress, ii)
    for row in range(4):
        east, west = tid(row, 3), tid(row, 2)
        booking.add(west, egress, "route_e", {"route_e": rp_map.SRC_C})
        booking.add(east, egress, "route_e", {"route_e": rp_map.SRC_C})
        booking.add(east, egress + 1, "route_e", {"route_e": rp_map.SRC_W})
        for tile in (east, west):
            booking.value(f"latents of tile {tile}", (tile, "out"), latent_words[tile], [egress])
        booking.value(f"latents of tile {west} in tile {east}", (east, "W"), [egress], [egress + 1])
    return program


def transfer_partials(booking, path, start):
    """Send both captures of path[0] along the row into the compute input of path[-1].

    Returns the times of the two partner adds."""
    sender, receiver = path[0], path[-1]
    adds = []
    fwd_times = []
    fwd_time = start
    for number, (group, half) in enumerate(((0, "lo"), (0, "hi"), (1, "lo"), (1, "hi"))):
        name = f"partial {group} {half} from tile {sender}"
        booking.add(sender, fwd_time, "fwd", {"fwd_op": rp_map.FWD_CAP[(group, half)]})
        fwd_times.append(fwd_time)
        time = booking.after(fwd_time)
        writes = [fwd_time]
        storage = (sender, "out")
        for hop, tile in enumerate(path[1:]):
            source = rp_map.SRC_C if hop == 0 else rp_map.SRC_W
            booking.add(path[hop], time, "route_e", {"route_e": source})
            booking.value(name, storage, writes, [time])
            storage, writes = (tile, "W"), [time]
            time = booking.after(time)
        booking.add(receiver, time, "route_c", {"route_c": rp_map.SRC_W})
        booking.value(name, storage, writes, [time])
        storage, writes = (receiver, "C"), [time]
        time = booking.after(time)
        red_op = rp_map.RED_PLO if half == "lo" else rp_map.RED_PADD0 + group
        booking.add(receiver, time, "red", {"red_op": red_op})
        booking.value(name, storage, writes, [time])
        if half == "lo":
            low_time = time
        else:
            booking.value(f"partner {group} of tile {receiver}", (receiver, "partner"), [low_time], [time])
            adds.append(time)
        fwd_time = booking.after(fwd_time)
    return adds, fwd_times


def requant_latents(booking, dense, tile, outputs, adds):
    """Requantize the two latents of a receiver once its partner adds are in."""
    times = []
    rq_time = booking.after(adds[0])
    for group, output in enumerate(outputs):
        if group == 1:
            rq_time = max(booking.after(rq_time), booking.after(adds[1]))
        booking.add(tile, rq_time, "rq",
                    {"rq_en": 1, "rq_src": rp_map.RQ_SRC_CAP0 + group,
                     "rq_mult": dense.mult[output], "rq_shift": dense.shift[output],
                     "rq_relu": dense.relu[output]})
        times.append(rq_time)
    forwards = []
    for group, rq_time in enumerate(times):
        fwd_time = rq_time + rp_map.DELAY["rq"]
        if group == 1:
            fwd_time = max(fwd_time, booking.after(forwards[0]))
        booking.add(tile, fwd_time, "fwd", {"fwd_op": (rp_map.FWD_RQ_LO, rp_map.FWD_RQ_HI)[group]})
        booking.value(f"latent {outputs[group]}", (tile, "rq"), [rq_time], [fwd_time])
        forwards.append(fwd_time)
    return times, forwards
