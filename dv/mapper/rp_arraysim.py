#!/usr/bin/env python3
import argparse
import random
import sys

import rp_net
import rp_secded

ROWS = 4
COLS = 4
TILES = ROWS * COLS
LANES = 8
FRAME_WORDS = 4
ACC_MASK = (1 << 24) - 1
SCHED_DATA_W = 57
WGT_DATA_W = 48
GAIN_DATA_W = 144

SCHED_FIELDS = {
    "route_n": (54, 3), "route_e": (51, 3), "route_s": (48, 3), "route_w": (45, 3),
    "route_c": (42, 3), "mac_en": (41, 1), "mac_bank": (40, 1), "mac_clear": (39, 1),
    "mac_mode": (37, 2), "mac_sel": (33, 4), "red_op": (30, 3), "red_bank": (29, 1),
    "red_lane": (27, 2), "rq_en": (26, 1), "rq_bank": (25, 1), "rq_src": (21, 4),
    "rq_mult": (9, 12), "rq_shift": (4, 5), "rq_relu": (3, 1), "fwd_op": (0, 3),
}
N, E, S, W = range(4)
QUAD = [(0, 1), (0, 2), (0, 3), (0, 4), (1, 2), (1, 3), (1, 4), (2, 3), (2, 4), (3, 4)]


class ConfigError(Exception):
    pass


class Config:
    def __init__(self):
        self.ii = 32
        self.egress_periods = 0
        self.egress_step = 0
        self.gain = [0] * 4
        self.sched = [[0] * 64 for _ in range(TILES)]
        self.wgt = [[0] * 64 for _ in range(TILES)]


def signed(value, bits):
    value &= (1 << bits) - 1
    return value - (1 << bits) if value >> (bits - 1) else value


def load_config(path):
    config = Config()
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields or fields[0].startswith("#"):
                continue
            try:
                if fields[0] == "reg":
                    setattr(config, {"ii": "ii", "egress_periods": "egress_periods",
                                     "egress_step": "egress_step"}[fields[1]], int(fields[2]))
                elif fields[0] == "gain":
                    config.gain[int(fields[1])] = check_word(int(fields[2], 16), GAIN_DATA_W)
                elif fields[0] in ("sched", "wgt"):
                    width = SCHED_DATA_W if fields[0] == "sched" else WGT_DATA_W
                    table = config.sched if fields[0] == "sched" else config.wgt
                    table[int(fields[1])][int(fields[2])] = check_word(int(fields[3], 16), width)
                else:
                    raise ConfigError(f"unknown key {fields[0]}")
            except (KeyError, IndexError, ValueError) as error:
                raise ConfigError(f"{path}:{number}: {error}") from error
    return config


def check_word(codeword, width):
    data, status = rp_secded.decode(codeword, width)
    if status != "ok":
        raise ConfigError(f"codeword {codeword:x} is not clean ({status})")
    return data


def decode(data):
    return {name: (data >> lsb) & ((1 << size) - 1) for name, (lsb, size) in SCHED_FIELDS.items()}


class Tile:
    def __init__(self):
        self.inputs = [0] * 4
        self.cin = 0
        self.cout = 0
        self.banks = [[0] * LANES, [0] * LANES]
        self.captures = [0, 0]
        self.partner = 0
        self.rq_result = 0
        self.mac_pending = None
        self.rq_pending = None


class ArraySim:
    def __init__(self, config):
        self.config = config
        self.tiles = [Tile() for _ in range(TILES)]
        self.words = [[[decode(config.sched[t][s]) for s in range(64)] for t in range(TILES)]]
        self.idle = decode(0)

    def activations(self, cells):
        result = []
        for k in range(FRAME_WORDS):
            for j in range(16):
                entry = (self.config.gain[k] >> (9 * j)) & 0x1FF
                gain, masked = entry & 0xFF, entry >> 8
                cell = cells[16 * k + j]
                result.append(0 if masked else min(255, (cell * gain + 128) >> 8))
        return result

    def run(self, frames):
        """Latent bytes of every frame, one frame started every II steps."""
        ii = self.config.ii
        periods = len(frames) + self.config.egress_periods + 1
        acts = [self.activations(cells) for cells in frames]
        captured = {}
        for step_count in range(periods * ii):
            period, step = divmod(step_count, ii)
            if step < FRAME_WORDS and period < len(frames):
                a = acts[period]
                for link in range(ROWS + COLS):
                    word = a[16 * step + 2 * link] | (a[16 * step + 2 * link + 1] << 8)
                    tile, register = (link * COLS, W) if link < ROWS else (link - ROWS, N)
                    self.tiles[tile].inputs[register] = word
            outputs = self.step(step)
            frame = period - self.config.egress_periods
            for capture in (0, 1):
                if step == self.config.egress_step + capture and 0 <= frame < len(frames):
                    for row in range(ROWS):
                        captured.setdefault(frame, {})[(row, capture)] = outputs[row]
        latents = []
        for frame in range(len(frames)):
            words = captured.get(frame, {})
            result = []
            for row in range(ROWS):
                for capture in (0, 1):
                    value = words.get((row, capture))
                    result.extend([None, None] if value is None else [value & 0xFF, value >> 8])
            latents.append(result)
        return latents

    def step(self, step):
        ii = self.config.ii
        words = [self.idle if step == ii - 1 else self.words[0][t][step] for t in range(TILES)]
        weights = [0 if step == ii - 1 else self.config.wgt[t][step] for t in range(TILES)]
        drives = []
        egress = [None] * ROWS
        updates = []

        # crossbar and compute, all from the register state at the start of the step
        for tile_index, (tile, word) in enumerate(zip(self.tiles, words)):
            row, col = divmod(tile_index, COLS)
            sources = tile.inputs + [tile.cout]

            def source(code):
                return sources[code - 1] if 1 <= code <= 5 else None

            for name, d_row, d_col, register in (("route_n", -1, 0, S), ("route_e", 0, 1, W),
                                                 ("route_s", 1, 0, N), ("route_w", 0, -1, E)):
                value = source(word[name])
                if value is None:
                    continue
                other_row, other_col = row + d_row, col + d_col
                if 0 <= other_row < ROWS and 0 <= other_col < COLS:
                    drives.append((other_row * COLS + other_col, register, value))
                elif name == "route_e" and col == COLS - 1:
                    egress[row] = value
            cin_value = source(word["route_c"])
            updates.append(self.compute(tile, word, weights[tile_index], cin_value))

        # end of the step
        for apply in updates:
            apply()
        for tile_index, register, value in drives:
            self.tiles[tile_index].inputs[register] = value
        return egress

    def compute(self, tile, word, weight_word, cin_value):
        operands = []
        for value in tile.inputs + [tile.cin]:
            operands.extend([value & 0xFF, value >> 8])
        mac = None
        if word["mac_en"]:
            mode, sel = word["mac_mode"], word["mac_sel"]
            if mode == 0:
                lane_ops = [operands[sel] if sel <= 9 else 0] * LANES
            elif mode == 1:
                if sel <= 9:
                    a, b = QUAD[sel]
                    four = [operands[2 * a], operands[2 * a + 1], operands[2 * b], operands[2 * b + 1]]
                else:
                    four = [0] * 4
                lane_ops = four + four
            elif mode == 2:
                lane_ops = operands[:LANES]
            else:
                lane_ops = [0] * LANES
            products = [lane_ops[i] * signed(weight_word >> (6 * i), 6) for i in range(LANES)]
            mac = (word["mac_bank"], word["mac_clear"], products)

        captures = list(tile.captures)
        partner = tile.partner
        red_op = word["red_op"]
        bank = tile.banks[word["red_bank"]]
        if red_op == 1:
            captures = [bank[word["red_lane"]], bank[4 + word["red_lane"]]]
        elif red_op == 2:
            captures = [(tile.captures[g] + bank[4 * g + word["red_lane"]]) & ACC_MASK for g in (0, 1)]
        elif red_op == 3:
            partner = tile.cin
        elif red_op in (4, 5):
            g = red_op - 4
            addend = signed(((tile.cin & 0xFF) << 16) | tile.partner, 24)
            captures[g] = (captures[g] + addend) & ACC_MASK

        rq = None
        if word["rq_en"]:
            src = word["rq_src"]
            if src < 8:
                x = tile.banks[word["rq_bank"]][src]
            elif src in (8, 9):
                x = tile.captures[src - 8]
            else:
                x = 0
            rq = rp_net.requantize(signed(x, 24), word["rq_mult"], word["rq_shift"], word["rq_relu"]) & 0xFF

        cout = tile.cout
        fwd = word["fwd_op"]
        if fwd == 1:
            cout = (cout & 0xFF00) | tile.rq_result
        elif fwd == 2:
            cout = (cout & 0x00FF) | (tile.rq_result << 8)
        elif fwd in (4, 6):
            cout = tile.captures[(fwd - 4) // 2] & 0xFFFF
        elif fwd in (5, 7):
            high = (tile.captures[(fwd - 4) // 2] >> 16) & 0xFF
            cout = high | (0xFF00 if high & 0x80 else 0)

        def apply():
            if tile.mac_pending is not None:
                bank_index, clear, products = tile.mac_pending
                target = tile.banks[bank_index]
                for lane in range(LANES):
                    base = 0 if clear else target[lane]
                    target[lane] = (base + products[lane]) & ACC_MASK
            tile.mac_pending = mac
            if tile.rq_pending is not None:
                tile.rq_result = tile.rq_pending
            tile.rq_pending = rq
            tile.captures = captures
            tile.partner = partner
            tile.cout = cout
            if cin_value is not None:
                tile.cin = cin_value

        return apply


def main(argv=None):
    parser = argparse.ArgumentParser(description="Run frames through a configuration image.")
    parser.add_argument("cfg")
    parser.add_argument("--net", help="network description to compare against")
    parser.add_argument("--frames", type=int, default=8)
    parser.add_argument("--seed", type=int, default=1)
    args = parser.parse_args(argv)
    rng = random.Random(args.seed)
    frames = [rp_net.random_cells(rng) for _ in range(args.frames)]
    latents = ArraySim(load_config(args.cfg)).run(frames)
    network = rp_net.read(args.net) if args.net else None
    mismatches = 0
    for number, (cells, got) in enumerate(zip(frames, latents)):
        line = " ".join("--" if v is None else f"{v:02x}" for v in got)
        if network is not None:
            expected = rp_net.latent_bytes(network, cells)
            if expected != got:
                mismatches += 1
                line += "  expected " + " ".join(f"{v:02x}" for v in expected)
        print(f"frame {number}: {line}")
    if network is not None:
        print(f"{len(frames) - mismatches} frames match, {mismatches} differ")
    return 1 if mismatches else 0


if __name__ == "__main__":
    sys.exit(main())
