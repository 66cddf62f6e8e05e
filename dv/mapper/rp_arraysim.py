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
LINKS = 16
FRAME_WORDS = 4
MEM_WORDS = 256
BANK_WORDS = 128
ACC_MASK = (1 << 24) - 1
SCHED_DATA_W = 57
WGT_DATA_W = 53
GAIN_DATA_W = 144

SCHED_FIELDS = {
    "route_n": (54, 3), "route_e": (51, 3), "route_s": (48, 3), "route_w": (45, 3),
    "route_c": (42, 3), "ob_sel": (40, 2), "mac_en": (39, 1), "mac_group": (38, 1),
    "mac_clear": (37, 1), "mac_mode": (35, 2), "mac_sel": (31, 4), "partner_op": (29, 2),
    "rq_en": (28, 1), "rq_src": (24, 4), "rq_dst": (21, 3), "rq_mult": (9, 12),
    "rq_shift": (4, 5), "rq_relu": (3, 1),
}
WGT_FIELDS = {"cap_send": (48, 1), "cap_group": (49, 1), "cap_high": (50, 1), "cap_dst": (51, 2)}
N, E, S, W = range(4)
QUAD = [(0, 1), (0, 2), (0, 3), (0, 4), (1, 2), (1, 3), (1, 4), (2, 3), (2, 4), (3, 4)]
ROUTES = (("route_n", -1, 0, S), ("route_e", 0, 1, W), ("route_s", 1, 0, N), ("route_w", 0, -1, E))


class ConfigError(Exception):
    pass


class Config:
    def __init__(self):
        self.ii = 32
        self.egress_periods = 0
        self.egress_step = 0
        self.bank = 0
        self.prologue = 0
        self.latent_signed = 0
        self.kernel_id = 0
        self.source_id = 0
        self.link_pair = [link % 8 for link in range(LINKS)]
        self.link_delay = [0] * LINKS
        self.gain = [0] * FRAME_WORDS
        self.sched = [[0] * MEM_WORDS for _ in range(TILES)]
        self.wgt = [[0] * MEM_WORDS for _ in range(TILES)]

    @property
    def egress_time(self):
        return self.egress_periods * self.ii + self.egress_step

    def kernel_base(self, periods_run=None):
        """First entry of a period, periods_run periods after the change into this bank."""
        prologue = self.prologue if periods_run is None else min(periods_run, self.prologue)
        return BANK_WORDS * self.bank + prologue * self.ii


def segment_of(segments, period):
    """Index of the last (start, config) that has started by period."""
    return max(number for number, (start, _) in enumerate(segments) if start <= period)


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
                if fields[0] == "link":
                    link, pair, delay = (int(field) for field in fields[1:4])
                    if not 0 <= pair < 8:
                        raise ValueError(f"link {link} pair {pair} out of range")
                    if delay:
                        raise ValueError(f"link {link} delay {delay}, the links have no word delay")
                    config.link_pair[link] = pair
                    config.link_delay[link] = delay
                elif fields[0] == "reg":
                    name = {"ii": "ii", "egress_periods": "egress_periods",
                            "egress_step": "egress_step", "bank": "bank",
                            "prologue": "prologue", "latent_signed": "latent_signed",
                            "kernel_id": "kernel_id", "source_id": "source_id"}[fields[1]]
                    setattr(config, name, int(fields[2]))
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


def decode(data, layout):
    return {name: (data >> lsb) & ((1 << size) - 1) for name, (lsb, size) in layout.items()}


class Tile:
    """Architectural state of one tile; the reset value of every register is unknown."""

    def __init__(self, rng):
        self.inputs = [rng.getrandbits(16) for _ in range(4)]
        self.cin = rng.getrandbits(16)
        self.acc = [rng.getrandbits(24) for _ in range(LANES)]
        self.captures = [rng.getrandbits(24) for _ in range(2)]
        self.partner = rng.getrandbits(16)
        self.buffer = [rng.getrandbits(16) for _ in range(4)]
        self.mac_pending = None
        self.rq_pending = None


class ArraySim:
    def __init__(self, config, seed=0):
        self.config = config
        self.tiles = [Tile(random.Random(seed * TILES + t)) for t in range(TILES)]
        self.idle = decode(0, SCHED_FIELDS)
        self.idle_control = decode(0, WGT_FIELDS)
        self.wgt = [[0] * MEM_WORDS for _ in range(TILES)]
        self.words = [[self.idle] * MEM_WORDS for _ in range(TILES)]
        self.controls = [[self.idle_control] * MEM_WORDS for _ in range(TILES)]
        self.load(config, range(MEM_WORDS))

    def load(self, config, entries):
        for t in range(TILES):
            for entry in entries:
                sched, wgt = config.sched[t][entry], config.wgt[t][entry]
                self.wgt[t][entry] = wgt
                self.words[t][entry] = decode(sched, SCHED_FIELDS) if sched else self.idle
                self.controls[t][entry] = decode(wgt, WGT_FIELDS) if wgt else self.idle_control

    @staticmethod
    def activations(config, cells):
        result = []
        for k in range(FRAME_WORDS):
            for j in range(16):
                entry = (config.gain[k] >> (9 * j)) & 0x1FF
                gain, masked = entry & 0xFF, entry >> 8
                cell = cells[16 * k + j]
                result.append(0 if masked else min(255, (cell * gain + 128) >> 8))
        return result

    @staticmethod
    def link_target(link):
        """Tile and register of an input link, from the link table of the specification."""
        if link < 4:
            return link * COLS, W
        if link < 8:
            return link - 4, N
        if link < 12:
            return (link - 8) * COLS + COLS - 1, E
        return (ROWS - 1) * COLS + link - 12, S

    def run(self, frames, changes=()):
        """Latent bytes of every frame, one frame accepted every II cycles.

        A change (boundary, config) loads the bank of config and runs it from period boundary
        on, its prologue first. Frames from the boundary on take the settings of config."""
        ii = self.config.ii
        segments = [(0, self.config)] + sorted(changes, key=lambda change: change[0])
        for (_, before), (boundary, after) in zip(segments, segments[1:]):
            if after.ii != ii:
                raise ConfigError(f"change at period {boundary} from II {ii} to II {after.ii}")
            if after.bank == before.bank:
                raise ConfigError(f"change at period {boundary} into the running bank {after.bank}")
        setting = [segments[segment_of(segments, period)][1] for period in range(len(frames))]
        self.capture_times = []

        # edge register loads, by the cycle at whose end they happen
        loads = {}
        for period, cells in enumerate(frames):
            config = setting[period]
            acts = self.activations(config, cells)
            for link in range(LINKS):
                pair, delay = config.link_pair[link], config.link_delay[link]
                tile, register = self.link_target(link)
                for k in range(FRAME_WORDS):
                    # A word due past step II-2 is never presented and the register holds.
                    if k + delay > ii - 2:
                        continue
                    word = acts[16 * k + 2 * pair] | (acts[16 * k + 2 * pair + 1] << 8)
                    time = period * ii + k - 1 + delay
                    loads.setdefault(time, []).append((tile, register, word))

        # egress captures, each frame at the egress time of its own network
        captures = {}
        for frame in range(len(frames)):
            time = frame * ii + setting[frame].egress_time
            self.capture_times.append(time)
            for capture in (0, 1):
                if time + capture in captures:
                    raise ConfigError(f"frames {captures[time + capture][0]} and {frame} leave in one cycle")
                captures[time + capture] = (frame, capture)

        captured = {}
        base = self.config.kernel_base()
        for time in range(-1, max(captures, default=-1) + 1):
            period, step = divmod(time, ii)
            if time >= 0 and step == 0:
                base = self.period_base(segments, period)
            outputs = self.step(step, base) if time >= 0 else [None] * ROWS
            for tile, register, word in loads.get(time, []):
                self.tiles[tile].inputs[register] = word
            if time in captures:
                frame, capture = captures[time]
                for row in range(ROWS):
                    captured[(frame, row, capture)] = outputs[row]

        latents = []
        for frame in range(len(frames)):
            result = []
            for row in range(ROWS):
                for capture in (0, 1):
                    value = captured.get((frame, row, capture))
                    result.extend([None, None] if value is None else [value & 0xFF, value >> 8])
            latents.append(result)
        return latents

    def period_base(self, segments, period):
        """Entry of step 0 in a period; the bank of a change is written just before its boundary."""
        number = segment_of(segments, period)
        start, config = segments[number]
        if number == 0:
            return config.kernel_base()
        if period == start:
            bank = range(BANK_WORDS * config.bank, BANK_WORDS * (config.bank + 1))
            self.load(config, bank)
        return config.kernel_base(period - start)

    def step(self, step, base=0):
        reserved = step == self.config.ii - 1
        drives = []
        egress = [None] * ROWS
        updates = []

        # Every read below sees the state at the start of the cycle.
        for index, tile in enumerate(self.tiles):
            row, col = divmod(index, COLS)
            word = self.idle if reserved else self.words[index][base + step]
            control = self.idle_control if reserved else self.controls[index][base + step]
            weights = 0 if reserved else self.wgt[index][base + step]
            buffer_word = tile.buffer[word["ob_sel"]]

            def source(code):
                if 1 <= code <= 4:
                    return tile.inputs[code - 1]
                return buffer_word if code == 5 else None

            for name, d_row, d_col, register in ROUTES:
                value = source(word[name])
                if value is None:
                    continue
                other_row, other_col = row + d_row, col + d_col
                if 0 <= other_row < ROWS and 0 <= other_col < COLS:
                    drives.append((other_row * COLS + other_col, register, value))
                elif name == "route_e":
                    egress[row] = value
            updates.append(self.compute(tile, word, control, weights, source(word["route_c"])))

        for apply in updates:
            apply()
        for index, register, value in drives:
            self.tiles[index].inputs[register] = value
        return egress

    def compute(self, tile, word, control, weights, cin_value):
        operands = []
        for value in tile.inputs + [tile.cin]:
            operands.extend([value & 0xFF, value >> 8])

        # products of this cycle, accumulated in the next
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
            products = [lane_ops[i] * signed(weights >> (6 * i), 6) for i in range(LANES)]
            mac = (word["mac_group"], word["mac_clear"], products)

        partner = tile.partner
        partner_add = None
        if word["partner_op"] == 1:
            partner = tile.cin
        elif word["partner_op"] in (2, 3):
            partner_add = (word["partner_op"] - 2, signed(((tile.cin & 0xFF) << 16) | tile.partner, 24))

        rq = None
        if word["rq_en"]:
            src = word["rq_src"]
            if src < LANES:
                x = tile.acc[src]
            elif src in (8, 9):
                x = tile.captures[src - 8]
            else:
                x = 0
            y = rp_net.requantize(signed(x, 24), word["rq_mult"], word["rq_shift"], word["rq_relu"])
            rq = (word["rq_dst"], y & 0xFF)

        send = None
        if control["cap_send"]:
            value = tile.captures[control["cap_group"]]
            if control["cap_high"]:
                high = (value >> 16) & 0xFF
                value = high | (0xFF00 if high & 0x80 else 0)
            send = (control["cap_dst"], value & 0xFFFF)

        def apply():
            captures = list(tile.captures)
            if partner_add is not None:
                group, addend = partner_add
                captures[group] = (captures[group] + addend) & ACC_MASK
            if tile.mac_pending is not None:
                group_mode, clear, products = tile.mac_pending
                if group_mode:
                    # The group accumulate overrides a partner add to the same capture.
                    for g in (0, 1):
                        base = 0 if clear else tile.captures[g]
                        captures[g] = (base + sum(products[4 * g:4 * g + 4])) & ACC_MASK
                else:
                    for lane in range(LANES):
                        base = 0 if clear else tile.acc[lane]
                        tile.acc[lane] = (base + products[lane]) & ACC_MASK
            tile.captures = captures
            tile.mac_pending = mac

            if send is not None:
                tile.buffer[send[0]] = send[1]
            if tile.rq_pending is not None:
                dst, byte = tile.rq_pending
                index, high = dst >> 1, dst & 1
                if high:
                    tile.buffer[index] = (tile.buffer[index] & 0x00FF) | (byte << 8)
                else:
                    tile.buffer[index] = (tile.buffer[index] & 0xFF00) | byte
            tile.rq_pending = rq

            tile.partner = partner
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
    latents = ArraySim(load_config(args.cfg), args.seed).run(frames)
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
