#!/usr/bin/env python3
import random

import rp_map
import rp_net
from rp_map import Program

# HELD LATENTS AT II 16
# Every storage element of a schedule is rewritten by the next frame one period later, so a
# word kept for six periods needs six registers. The E link of row r brings one activation
# pair in word 3, and that word is handed one register along a chain through the E and W
# registers of the row at step 13 of every period:
#   E of (r,3) -> E of (r,2) -> E of (r,1) -> E of (r,0) -> W of (r,1) -> W of (r,2) -> W of (r,3)
# The word leaves W of (r,3) at the first egress capture, six periods after it came in. Those
# are all the row registers, so the second capture cannot be carried the same way. Tile (r,3)
# computes it from the held word instead, in the period of the egress.
II = 16
EGRESS_PERIODS = rp_map.EGRESS_PERIODS_MAX
EGRESS_STEP = II - 3
EGRESS_TIME = EGRESS_PERIODS * II + EGRESS_STEP
LAST_WORD = rp_map.FRAME_WORDS - 1
CHAIN = (("w", (3, 2, 1)), ("e", (0, 1, 2)))  # output and columns of each half
TAIL_MAC = EGRESS_TIME - EGRESS_STEP + 2  # step 2 of the egress period
TAIL_WORD = 1  # output buffer word of the second capture
PAIR_W_C = rp_map.QUAD_PAIRS.index(("W", "C"))


def row_pair(network, row):
    """Activation pair carried by the E link of row r."""
    for latent in (4 * row, 4 * row + 1):
        cells = [cell for cell in range(rp_net.CELLS) if network.layers[0].weight(latent, cell)]
        if len(cells) != 1:
            return None
    first = [cell for cell in range(rp_net.CELLS) if network.layers[0].weight(4 * row, cell)][0]
    return (first - 16 * LAST_WORD) // 2


def generate_held16(seed):
    """Dense 64 -> 16 on one activation pair of word 3 per row: latents 4r and 4r+1 are the
    pair itself, latents 4r+2 and 4r+3 weighted sums of it."""
    rng = random.Random(seed)
    gain, mask = rp_net.random_front_end(rng)
    open_pairs = [q for q in range(rp_map.PAIRS)
                  if not mask[16 * LAST_WORD + 2 * q] and not mask[16 * LAST_WORD + 2 * q + 1]]
    pairs = rng.sample(open_pairs, 4)
    weights = [0] * (rp_net.CELLS * rp_net.LATENTS)
    for row, pair in enumerate(pairs):
        low = 16 * LAST_WORD + 2 * pair
        weights[(4 * row) * rp_net.CELLS + low] = 1
        weights[(4 * row + 1) * rp_net.CELLS + low + 1] = 1
        # A sum that is never positive would leave its latent at 0 after ReLU
        for latent in (4 * row + 2, 4 * row + 3):
            pick = (0, 0)
            while sum(pick) < 8:
                pick = (rng.randint(-20, 31), rng.randint(-20, 31))
            weights[latent * rp_net.CELLS + low] = pick[0]
            weights[latent * rp_net.CELLS + low + 1] = pick[1]
    unscaled = [latent for row in range(4) for latent in (4 * row, 4 * row + 1)]
    return rp_net.fitted_dense64(gain, mask, weights, rng, unscaled)


def is_held16(network):
    layer = rp_net.dense64_layer(network)
    if layer is None:
        return False
    for row in range(4):
        pair = row_pair(network, row)
        if pair is None or not 0 <= pair < rp_map.PAIRS:
            return False
        low = 16 * LAST_WORD + 2 * pair
        if layer.weight(4 * row, low) != 1 or layer.weight(4 * row + 1, low + 1) != 1:
            return False
        for latent in range(4 * row, 4 * row + 4):
            if any(layer.weight(latent, cell) for cell in range(rp_net.CELLS) if cell not in (low, low + 1)):
                return False
            if latent < 4 * row + 2 and (layer.mult[latent], layer.shift[latent], layer.relu[latent]) != (1, 0, 1):
                return False
    return True


def map_held16(network, ii=II, egress_time=EGRESS_TIME):
    if not is_held16(network):
        raise rp_map.MappingError("not a network of held activation pairs")
    if ii != II or egress_time != EGRESS_TIME:
        raise rp_map.MappingError(f"the held chain is laid out for II {II} and egress time {EGRESS_TIME}")
    layer = network.layers[0]
    program = Program(ii, EGRESS_PERIODS, EGRESS_STEP)
    program.useful_macs = 4 * 4
    tid = rp_map.tile_id

    for row in range(4):
        pair = row_pair(network, row)
        low = 16 * LAST_WORD + 2 * pair
        program.link_pair[8 + row] = pair

        # HOLD CHAIN
        source, held = "E", (tid(row, 3), "E")
        time, written = EGRESS_STEP, LAST_WORD - 1
        for direction, cols in CHAIN:
            for col in cols:
                tile = tid(row, col)
                if held[0] != tile:
                    raise ValueError(f"chain of row {row} breaks at tile {tile}")
                program.add(tile, time, *rp_map.route(direction, rp_map.SOURCE_OF_REG[source]))
                program.add_value(f"held word of row {row} in {source} of tile {tile}", held, [written], [time])
                held = rp_map.neighbour(tile, direction)
                source, written, time = held[1], time, time + ii
        if held != (tid(row, 3), "W") or time != egress_time:
            raise ValueError(f"chain of row {row} ends in {held} at {time}")

        # SECOND CAPTURE
        tile = tid(row, 3)
        outputs = (4 * row + 2, 4 * row + 3)
        weights = [layer.weight(outputs[0], low), layer.weight(outputs[0], low + 1), 0, 0,
                   layer.weight(outputs[1], low), layer.weight(outputs[1], low + 1), 0, 0]
        program.add(tile, TAIL_MAC, "mac",
                    {"mac_en": 1, "mac_group": 1, "mac_clear": 1, "mac_mode": rp_map.MODE_QUAD,
                     "mac_sel": PAIR_W_C}, weights, useful=4)
        first_rq = TAIL_MAC + rp_map.MAC_LAT
        for group, output in enumerate(outputs):
            program.add(tile, first_rq + group, "rq",
                        {"rq_en": 1, "rq_src": rp_map.RQ_SRC_CAP0 + group, "rq_dst": 2 * TAIL_WORD + group,
                         "rq_mult": layer.mult[output], "rq_shift": layer.shift[output],
                         "rq_relu": layer.relu[output]})
            program.add_value(f"capture {group} of tile {tile}", (tile, f"cap{group}"), [TAIL_MAC],
                              [first_rq + group])
        program.add_value(f"held word of row {row} in W of tile {tile}", held, [written], [TAIL_MAC, egress_time])
        program.add_value(f"latents {outputs[0]} {outputs[1]}", (tile, rp_map.ob_element(TAIL_WORD)),
                          [first_rq, first_rq + 1], [egress_time + 1])

        # EGRESS
        program.add(tile, egress_time, *rp_map.route("e", rp_map.SRC_W))
        program.add(tile, egress_time + 1, *rp_map.route("e", rp_map.SRC_C, TAIL_WORD))
    return program
