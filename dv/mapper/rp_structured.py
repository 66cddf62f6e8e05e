#!/usr/bin/env python3
import random

import rp_map
import rp_net
from rp_map import Program

ROW_LINK_CELLS = [[cell for word in range(4) for cell in rp_map.link_cells(row, word)]
                  for row in range(4)]
COL_LINK_CELLS = [[cell for word in range(4) for cell in rp_map.link_cells(4 + col, word)]
                  for col in range(4)]
LATENT_WORD = 0

# LATENT PLACEMENT
# Tile (r, 3) computes latents 4r and 4r+1, tile (r, 2) latents 4r+2 and 4r+3. Each
# lane group accumulates one latent into its capture register, the requantizer writes
# both into output buffer word 0, and tile (r, 3) sends its own word and then the one
# of tile (r, 2).
COMPUTE_COLS = (3, 2)
LAST_MAC = 6


def tail_ready(last_mac):
    """First step at which the latent word of a pair tail can be read."""
    return last_mac + rp_map.MAC_LAT + 1 + rp_map.RQ_LAT


EGRESS_STEP = tail_ready(LAST_MAC)


def add_pair_tail(program, layer, tile, outputs, mac_times):
    """Requantize both captures into the two bytes of the latent word."""
    first_rq = mac_times[-1] + rp_map.MAC_LAT
    for group, output in enumerate(outputs):
        program.add(tile, first_rq + group, "rq",
                    {"rq_en": 1, "rq_src": rp_map.RQ_SRC_CAP0 + group,
                     "rq_dst": 2 * LATENT_WORD + group,
                     "rq_mult": layer.mult[output], "rq_shift": layer.shift[output],
                     "rq_relu": layer.relu[output]})
        program.add_value(f"capture {group} of tile {tile}", (tile, f"cap{group}"),
                          list(mac_times), [first_rq + group])
    return program.add_value(f"latents {outputs[0]} {outputs[1]}",
                             (tile, rp_map.ob_element(LATENT_WORD)),
                             [first_rq, first_rq + 1], [])


def add_row_egress(program, egress_time, latent_values):
    """Tile (r, 3) sends its own pair, then the pair of tile (r, 2) one step later."""
    tid = rp_map.tile_id
    for row in range(4):
        for col in COMPUTE_COLS:
            kind, fields = rp_map.route("e", rp_map.SRC_C, LATENT_WORD)
            program.add(tid(row, col), egress_time, kind, fields)
            latent_values[tid(row, col)].add_read(egress_time)
        program.add(tid(row, 3), egress_time + 1, *rp_map.route("e", rp_map.SRC_W))


def add_group_mac(program, tile, time, pair, weights, clear, useful):
    program.add(tile, time, "mac",
                {"mac_en": 1, "mac_group": 1, "mac_clear": int(clear),
                 "mac_mode": rp_map.MODE_QUAD, "mac_sel": rp_map.QUAD_PAIRS.index(pair)},
                weights, useful=useful)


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
    return rp_net.fitted_dense64(gain, mask, weights, rng)


def is_local64(network):
    layer = rp_net.dense64_layer(network)
    if layer is None:
        return False
    return all(layer.weight(latent, cell) == 0
               for latent in range(rp_net.LATENTS)
               for cell in range(rp_net.CELLS) if cell not in receptive_field(latent))


def is_refnet(network):
    """Conv 1x8x8 -> 8x4x4 followed by dense 128 -> 16, mapped by the scheduler."""
    if len(network.layers) != 2:
        return False
    conv, dense = network.layers
    return (conv.kind == "conv3x3s2" and conv.dims == (1, 8, 8, 8)
            and dense.kind == "dense" and dense.dims == (128, rp_net.LATENTS))


# LOCAL 64 -> 16
# Each input word travels east along its row and south along its column, so tile (r, c)
# sees the row activations of row r and the column activations of column c.

def map_local64(network, ii=32, egress_time=EGRESS_STEP):
    if not is_local64(network):
        raise rp_map.MappingError("not a locally connected 64 -> 16 layer")
    if egress_time < EGRESS_STEP:
        raise rp_map.MappingError(f"egress at {egress_time}, before the latents are ready at {EGRESS_STEP}")
    if egress_time % ii > ii - 3:
        raise rp_map.MappingError(f"egress step {egress_time % ii} above II-3")
    layer = network.layers[0]
    program = Program(ii, egress_time // ii, egress_time % ii)
    program.useful_macs = rp_net.LATENTS * len(receptive_field(0))
    tid = rp_map.tile_id

    # ROW AND COLUMN STREAMS
    for row in range(4):
        for col in range(3):
            for word in range(4):
                program.add(tid(row, col), word + col, *rp_map.route("e", rp_map.SRC_W))
    for col in COMPUTE_COLS:
        for row in range(3):
            for word in range(4):
                program.add(tid(row, col), word + row, *rp_map.route("s", rp_map.SRC_N))

    # DOT PRODUCTS
    latent_values = {}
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
                add_group_mac(program, tile, time, ("N", "W"), weights, time == first, useful)
            latent_values[tile] = add_pair_tail(program, layer, tile, outputs, mac_times)
    add_row_egress(program, egress_time, latent_values)
    book_register_reads(program)
    return program


def book_register_reads(program):
    """Book each word read from an input or compute input register as one value.

    A read takes the latest write of the same frame visible by then; the checker then
    finds any write of another frame that lands in between."""
    writes = {}
    for op in program.ops:
        for write in rp_map.op_writes(op):
            writes.setdefault(write.storage, []).append(write)
    for write in rp_map.edge_writes(program):
        writes.setdefault(write.storage, []).append(write)
    groups = {}
    for op in program.ops:
        for storage in rp_map.op_reads(op):
            if storage[1] not in ("N", "E", "S", "W", "C"):
                continue
            seen = [write for write in writes.get(storage, []) if write.visible <= op.time]
            if not seen:
                raise rp_map.MappingError(f"{op} reads {storage} before any write")
            latest = max(seen, key=lambda write: write.visible)
            groups.setdefault((storage, latest.time), set()).add(op.time)
    for (storage, time), reads in sorted(groups.items()):
        program.add_value(f"word written at {time} into {storage[1]} of tile {storage[0]}",
                          storage, [time], sorted(reads))


# DENSE 64 -> 16 ON TWO COUNTER-ROTATING RINGS
# The frame is first parked in the row and column chains: after step 2, tile (r, c)
# holds row word 3-c in W and column word 3-r in N. Two streams then rotate in opposite
# directions around a Hamiltonian cycle for 16 steps, so every tile sees every link word.
CYCLE = [(0, 0), (0, 1), (0, 2), (0, 3), (1, 3), (1, 2), (1, 1), (2, 1),
         (2, 2), (2, 3), (3, 3), (3, 2), (3, 1), (3, 0), (2, 0), (1, 0)]
RING_FIRST = 3
RING_STEPS = 16
DENSE_LAST_MAC = RING_FIRST + RING_STEPS - 1
DENSE_EGRESS = tail_ready(DENSE_LAST_MAC)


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
                program.add(tid(row, col), time, *rp_map.route("e", rp_map.SRC_W))
    for col in range(4):
        for row in range(3):
            for time in range(row, 3):
                program.add(tid(row, col), time, *rp_map.route("s", rp_map.SRC_N))
    parked_w = {(r, c): rp_map.link_cells(r, 3 - c) for r in range(4) for c in range(4)}
    parked_n = {(r, c): rp_map.link_cells(4 + c, 3 - r) for r in range(4) for c in range(4)}

    # RINGS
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
                program.add(tid(*tile), time, *rp_map.route(out1, rp_map.SOURCE_OF_REG[reg1]))
                program.add(tid(*tile), time, *rp_map.route(out2, rp_map.SOURCE_OF_REG[reg2]))

    # DOT PRODUCTS
    latent_values = {}
    for row in range(4):
        for col in COMPUTE_COLS:
            tile = tid(row, col)
            slot = COMPUTE_COLS.index(col)
            outputs = (4 * row + 2 * slot, 4 * row + 2 * slot + 1)
            mac_times = list(range(RING_FIRST, DENSE_LAST_MAC + 1))
            for time in mac_times:
                (reg1, cells1), (reg2, cells2) = holding[((row, col), time)]
                order = sorted([(reg1, cells1), (reg2, cells2)],
                               key=lambda item: rp_map.OPERAND_REGS.index(item[0]))
                cells = list(order[0][1]) + list(order[1][1])
                weights = [layer.weight(out, cell) for out in outputs for cell in cells]
                add_group_mac(program, tile, time, (order[0][0], order[1][0]), weights,
                              time == RING_FIRST, 8)
            latent_values[tile] = add_pair_tail(program, layer, tile, outputs, mac_times)

    add_row_egress(program, DENSE_EGRESS, latent_values)
    book_register_reads(program)
    return program
