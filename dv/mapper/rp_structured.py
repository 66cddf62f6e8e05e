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


def map_local64(network, ii=32):
    if not is_local64(network):
        raise rp_map.MappingError("not a locally connected 64 -> 16 layer")
    if ii < EGRESS_STEP + 3:
        raise rp_map.MappingError(f"II {ii} below {EGRESS_STEP + 3}")
    layer = network.layers[0]
    program = Program(ii, 0, EGRESS_STEP)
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
            for lane in range(4):
                program.add(tile, REDUCE_FIRST + lane, "red",
                            {"red_op": rp_map.RED_LOAD if lane == 0 else rp_map.RED_ADD,
                             "red_bank": 0, "red_lane": lane})
            for index, output in enumerate(outputs):
                program.add(tile, REQUANT_FIRST + index, "rq",
                            {"rq_en": 1, "rq_src": rp_map.RQ_SRC_CAP0 + index,
                             "rq_mult": layer.mult[output], "rq_shift": layer.shift[output],
                             "rq_relu": layer.relu[output]})
            program.add(tile, FORWARD_FIRST, "fwd", {"fwd_op": rp_map.FWD_RQ_LO})
            program.add(tile, FORWARD_FIRST + 1, "fwd", {"fwd_op": rp_map.FWD_RQ_HI})

            program.add_value(f"bank A {tile}", (tile, "bank0"), mac_times,
                              range(REDUCE_FIRST, REDUCE_FIRST + 4))
            for index in range(2):
                program.add_value(f"capture {index} {tile}", (tile, f"cap{index}"),
                                  range(REDUCE_FIRST, REDUCE_FIRST + 4), [REQUANT_FIRST + index])
                program.add_value(f"latent {outputs[index]}", (tile, "rq"),
                                  [REQUANT_FIRST + index], [FORWARD_FIRST + index])
            program.add_value(f"latent pair {tile}", (tile, "out"),
                              [FORWARD_FIRST, FORWARD_FIRST + 1], [EGRESS_STEP])

    # EGRESS
    for row in range(4):
        program.add(tid(row, 2), EGRESS_STEP, "route_e", {"route_e": rp_map.SRC_C})
        program.add(tid(row, 3), EGRESS_STEP, "route_e", {"route_e": rp_map.SRC_C})
        program.add(tid(row, 3), EGRESS_STEP + 1, "route_e", {"route_e": rp_map.SRC_W})
        program.add_value(f"latents {4 * row + 2} {4 * row + 3} in tile {tid(row, 3)}",
                          (tid(row, 3), "W"), [EGRESS_STEP], [EGRESS_STEP + 1])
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
            for lane in range(4):
                program.add(tile, DENSE_REDUCE + lane, "red",
                            {"red_op": rp_map.RED_LOAD if lane == 0 else rp_map.RED_ADD,
                             "red_bank": 0, "red_lane": lane})
            for index, output in enumerate(outputs):
                program.add(tile, DENSE_REQUANT + index, "rq",
                            {"rq_en": 1, "rq_src": rp_map.RQ_SRC_CAP0 + index,
                             "rq_mult": layer.mult[output], "rq_shift": layer.shift[output],
                             "rq_relu": layer.relu[output]})
            program.add(tile, DENSE_FORWARD, "fwd", {"fwd_op": rp_map.FWD_RQ_LO})
            program.add(tile, DENSE_FORWARD + 1, "fwd", {"fwd_op": rp_map.FWD_RQ_HI})
            program.add_value(f"bank A {tile}", (tile, "bank0"), list(mac_times),
                              range(DENSE_REDUCE, DENSE_REDUCE + 4))
            for index in range(2):
                program.add_value(f"capture {index} {tile}", (tile, f"cap{index}"),
                                  range(DENSE_REDUCE, DENSE_REDUCE + 4), [DENSE_REQUANT + index])
                program.add_value(f"latent {outputs[index]}", (tile, "rq"),
                                  [DENSE_REQUANT + index], [DENSE_FORWARD + index])
            program.add_value(f"latent pair {tile}", (tile, "out"),
                              [DENSE_FORWARD, DENSE_FORWARD + 1], [DENSE_EGRESS])

    # EGRESS
    for row in range(4):
        program.add(tid(row, 2), DENSE_EGRESS, "route_e", {"route_e": rp_map.SRC_C})
        program.add(tid(row, 3), DENSE_EGRESS, "route_e", {"route_e": rp_map.SRC_C})
        program.add(tid(row, 3), DENSE_EGRESS + 1, "route_e", {"route_e": rp_map.SRC_W})
        program.add_value(f"latents {4 * row + 2} {4 * row + 3} in tile {tid(row, 3)}",
                          (tid(row, 3), "W"), [DENSE_EGRESS], [DENSE_EGRESS + 1])
    return program
