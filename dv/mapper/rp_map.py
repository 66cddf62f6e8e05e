#!/usr/bin/env python3
import argparse
import os
import sys
from collections import defaultdict

import rp_net
import rp_secded

ROWS = 4
COLS = 4
TILES = ROWS * COLS
LANES = 8
START_LAT = 5
ALARM_LAT = 2
II_MIN = 16
II_MAX = 64
EGRESS_PERIODS_MAX = 6
FRAME_WORDS = 4
SCHED_DATA_W = 57
WGT_DATA_W = 48
GAIN_DATA_W = 144

# FIELD LAYOUT
SCHED_FIELDS = {
    "route_n": (54, 3), "route_e": (51, 3), "route_s": (48, 3), "route_w": (45, 3),
    "route_c": (42, 3), "mac_en": (41, 1), "mac_bank": (40, 1), "mac_clear": (39, 1),
    "mac_mode": (37, 2), "mac_sel": (33, 4), "red_op": (30, 3), "red_bank": (29, 1),
    "red_lane": (27, 2), "rq_en": (26, 1), "rq_bank": (25, 1), "rq_src": (21, 4),
    "rq_mult": (9, 12), "rq_shift": (4, 5), "rq_relu": (3, 1), "fwd_op": (0, 3),
}

SRC_NONE, SRC_N, SRC_E, SRC_S, SRC_W, SRC_C = range(6)
SOURCE_OF_REG = {"N": SRC_N, "E": SRC_E, "S": SRC_S, "W": SRC_W, "out": SRC_C}
MODE_BCAST, MODE_QUAD, MODE_OCTET, MODE_ZERO = range(4)
RED_NONE, RED_LOAD, RED_ADD, RED_PLO, RED_PADD0, RED_PADD1 = range(6)
FWD_NONE, FWD_RQ_LO, FWD_RQ_HI = 0, 1, 2
FWD_CAP = {(0, "lo"): 4, (0, "hi"): 5, (1, "lo"): 6, (1, "hi"): 7}
RQ_SRC_CAP0, RQ_SRC_CAP1 = 8, 9
OPERAND_REGS = ("N", "E", "S", "W", "C")
QUAD_PAIRS = [(a, b) for i, a in enumerate(OPERAND_REGS) for b in OPERAND_REGS[i + 1:]]

# Crossbar output, neighbour offset and the input register it drives there
DIRECTIONS = {"n": (-1, 0, "S"), "e": (0, 1, "W"), "s": (1, 0, "N"), "w": (0, -1, "E")}
ROUTE_KINDS = ("route_n", "route_e", "route_s", "route_w", "route_c")


def tile_id(row, col):
    return row * COLS + col


def tile_pos(tile):
    return divmod(tile, COLS)


def neighbour(tile, direction):
    row, col = tile_pos(tile)
    d_row, d_col, register = DIRECTIONS[direction]
    row, col = row + d_row, col + d_col
    if 0 <= row < ROWS and 0 <= col < COLS:
        return tile_id(row, col), register
    return None, None


def edge_register(link):
    if link < ROWS:
        return tile_id(link, 0), "W"
    return tile_id(0, link - ROWS), "N"


def link_cells(link, word):
    return 16 * word + 2 * link, 16 * word + 2 * link + 1


def pack_fields(fields):
    data = 0
    for name, value in fields.items():
        lsb, width = SCHED_FIELDS[name]
        if not 0 <= value < (1 << width):
            raise ValueError(f"{name} = {value} does not fit")
        data |= value << lsb
    return data


def unpack_fields(data):
    return {name: (data >> lsb) & ((1 << width) - 1) for name, (lsb, width) in SCHED_FIELDS.items()}


def pack_weights(weights):
    data = 0
    for lane, weight in enumerate(weights):
        if not rp_net.WEIGHT_MIN <= weight <= rp_net.WEIGHT_MAX:
            raise ValueError(f"weight {weight} out of range")
        data |= (weight & 0x3F) << (6 * lane)
    return data


# PROGRAM

class Op:
    """One field group of one tile, at an absolute time of the frame."""

    def __init__(self, tile, time, kind, fields, weights=None, useful=0):
        self.tile = tile
        self.time = time
        self.kind = kind
        self.fields = dict(fields)
        self.weights = weights
        self.useful = useful

    def __repr__(self):
        return f"Op({self.tile}, t={self.time}, {self.kind}, {self.fields})"


class Value:
    """A value held in one storage element from its writes to its last read."""

    def __init__(self, name, storage, writes, reads=()):
        self.name = name
        self.storage = storage
        self.writes = sorted(writes)
        self.reads = sorted(reads)

    def add_read(self, time):
        self.reads.append(time)
        self.reads.sort()


class Program:
    def __init__(self, ii, egress_periods=0, egress_step=0):
        self.ii = ii
        self.egress_periods = egress_periods
        self.egress_step = egress_step
        self.ops = []
        self.values = []

    def add(self, tile, time, kind, fields, weights=None, useful=0):
        op = Op(tile, time, kind, fields, weights, useful)
        self.ops.append(op)
        return op

    def add_value(self, name, storage, writes, reads=()):
        value = Value(name, storage, writes, reads)
        self.values.append(value)
        return value

    @property
    def egress_time(self):
        return self.egress_periods * self.ii + self.egress_step

    def latency(self):
        header = START_LAT + self.egress_time + 1 + ALARM_LAT + 1
        return header + 4 - (FRAME_WORDS - 1)

    def useful_lanes(self):
        return sum(op.useful for op in self.ops if op.kind == "mac")

    def utilization(self):
        return self.useful_lanes() / (LANES * TILES * self.ii)


# BOOKING CHECKER

# Delay from a write to the first read that sees it
DELAY = {"N": 1, "E": 1, "S": 1, "W": 1, "C": 1, "out": 1, "bank0": 2, "bank1": 2,
         "cap0": 1, "cap1": 1, "partner": 1, "rq": 2}


def op_writes(op):
    """Storage elements an op writes, as (tile, element)."""
    kind, fields, tile = op.kind, op.fields, op.tile
    if kind in ROUTE_KINDS:
        source = fields[kind]
        if source not in (SRC_N, SRC_E, SRC_S, SRC_W, SRC_C):
            return []
        if kind == "route_c":
            return [(tile, "C")]
        other, register = neighbour(tile, kind[-1])
        return [] if other is None else [(other, register)]
    if kind == "mac":
        return [(tile, f"bank{fields['mac_bank']}")] if fields.get("mac_en") else []
    if kind == "red":
        red_op = fields["red_op"]
        if red_op in (RED_LOAD, RED_ADD):
            return [(tile, "cap0"), (tile, "cap1")]
        if red_op == RED_PLO:
            return [(tile, "partner")]
        if red_op in (RED_PADD0, RED_PADD1):
            return [(tile, f"cap{red_op - RED_PADD0}")]
        return []
    if kind == "rq":
        return [(tile, "rq")] if fields.get("rq_en") else []
    if kind == "fwd":
        return [(tile, "out")] if fields["fwd_op"] not in (FWD_NONE, 3) else []
    raise ValueError(f"unknown op kind {kind}")


def edge_writes(ii):
    writes = []
    for link in range(ROWS + COLS):
        storage = edge_register(link)
        for word in range(FRAME_WORDS):
            writes.append((storage, word - 1))
    return writes


def check(program):
    """Return a list of booking errors; an empty list accepts the program."""
    ii = program.ii
    errors = []
    if not II_MIN <= ii <= II_MAX:
        errors.append(f"II {ii} out of range")
    if not 0 <= program.egress_periods <= EGRESS_PERIODS_MAX:
        errors.append(f"EGRESS_PERIODS {program.egress_periods} out of range")
    if not 0 <= program.egress_step <= ii - 3:
        errors.append(f"EGRESS_STEP {program.egress_step} above II-3")

    # field groups, one owner per tile and step
    slots = {}
    for op in program.ops:
        if op.time < 0:
            errors.append(f"{op} before step 0 of its frame")
            continue
        step = op.time % ii
        if step == ii - 1:
            errors.append(f"{op} on the reserved step")
        key = (op.tile, step, op.kind)
        if key in slots:
            errors.append(f"{op} booked twice with {slots[key]}")
        else:
            slots[key] = op

    # writes seen by every storage element
    writes = defaultdict(set)
    for op in program.ops:
        for storage in op_writes(op):
            writes[storage].add(op.time)
    for storage, time in edge_writes(ii):
        writes[storage].add(time)

    # value lifetimes
    intervals = defaultdict(list)
    claimed = defaultdict(set)
    for value in program.values:
        element = value.storage[1]
        delay = DELAY[element]
        if not value.writes:
            errors.append(f"value {value.name} has no write")
            continue
        for time in value.writes:
            if time not in writes[value.storage]:
                errors.append(f"value {value.name} claims a write at {time} that no op makes")
            claimed[value.storage].add(time)
        last_write = value.writes[-1]
        for time in value.reads:
            if time < last_write + delay:
                errors.append(f"value {value.name} read at {time} before it is visible")
        start = value.writes[0]
        end = max([last_write] + [time - delay for time in value.reads])
        if end - start + 1 > ii:
            errors.append(f"value {value.name} lives {end - start + 1} steps, longer than II")
        intervals[value.storage].append((start, end, value.name))
    for storage, times in writes.items():
        for time in times - claimed[storage]:
            intervals[storage].append((time, time, f"write at {time} to {storage}"))
    for storage, spans in intervals.items():
        owner = {}
        for start, end, name in spans:
            for time in range(start, min(end, start + ii - 1) + 1):
                step = time % ii
                if step in owner and owner[step] != name:
                    errors.append(f"{name} overwrites {owner[step]} in {storage} at step {step}")
                    break
                owner[step] = name
    return errors


# SCHEDULE WORDS

def assemble(program):
    """Schedule and weight data words, [tile][step], from the ops of a program."""
    ii = program.ii
    fields = [[{} for _ in range(ii)] for _ in range(TILES)]
    weights = [[None] * ii for _ in range(TILES)]
    for op in program.ops:
        step = op.time % ii
        word = fields[op.tile][step]
        for name, value in op.fields.items():
            if name in word and word[name] != value:
                raise ValueError(f"field {name} of tile {op.tile} step {step} set twice")
            word[name] = value
        if op.weights is not None:
            if weights[op.tile][step] is not None:
                raise ValueError(f"weights of tile {op.tile} step {step} set twice")
            weights[op.tile][step] = op.weights
    sched = [[pack_fields(word) for word in row] for row in fields]
    wgt = [[pack_weights(w) if w is not None else 0 for w in row] for row in weights]
    return sched, wgt


def gain_words(network):
    words = []
    for k in range(FRAME_WORDS):
        data = 0
        for j in range(16):
            cell = 16 * k + j
            data |= (network.gain[cell] | (network.mask[cell] << 8)) << (9 * j)
        words.append(data)
    return words


def format_config(program, network, source):
    sched, wgt = assemble(program)
    lines = [f"# generated by dv/mapper/rp_map.py from {source}",
             f"reg ii {program.ii}",
             f"reg egress_periods {program.egress_periods}",
             f"reg egress_step {program.egress_step}"]
    for k, data in enumerate(gain_words(network)):
        lines.append(f"gain {k} {rp_secded.encode(data, GAIN_DATA_W):039x}")
    for tile in range(TILES):
        for step, data in enumerate(sched[tile]):
            if data:
                lines.append(f"sched {tile} {step} {rp_secded.encode(data, SCHED_DATA_W):016x}")
    for tile in range(TILES):
        for step, data in enumerate(wgt[tile]):
            if data:
                lines.append(f"wgt {tile} {step} {rp_secded.encode(data, WGT_DATA_W):016x}")
    return "\n".join(lines) + "\n"


# DENSE 64 -> 16 MAPPING

class MappingError(Exception):
    pass


def map_network(network, ii, egress_time=None):
    """Map a network with the structured pattern that fits it, then check it."""
    import rp_structured
    if rp_structured.is_refnet(network):
        program = rp_structured.map_refnet(network, ii)
    elif rp_structured.is_local64(network):
        if egress_time is None:
            program = rp_structured.map_local64(network, ii)
        else:
            program = rp_structured.map_local64(network, ii, egress_time)
    else:
        program = rp_structured.map_dense64_ring(network, ii)
    errors = check(program)
    if errors:
        raise MappingError("; ".join(errors[:3]))
    return program


# CLI

def main(argv=None):
    parser = argparse.ArgumentParser(description="Map a network description onto the tile array.")
    parser.add_argument("net", help="network description (.net)")
    parser.add_argument("-o", "--output", help="configuration image to write (.cfg)")
    parser.add_argument("--ii", type=int, default=32)
    parser.add_argument("--source", help="net file name written in the header line")
    args = parser.parse_args(argv)

    network = rp_net.read(args.net)
    try:
        program = map_network(network, args.ii)
    except MappingError as error:
        print(f"rp_map: {error}", file=sys.stderr)
        return 1
    text = format_config(program, network, args.source or args.net)
    if args.output:
        os.makedirs(os.path.dirname(os.path.abspath(args.output)), exist_ok=True)
        with open(args.output, "w") as handle:
            handle.write(text)
    else:
        sys.stdout.write(text)
    print(f"II {program.ii}, EGRESS_PERIODS {program.egress_periods}, "
          f"EGRESS_STEP {program.egress_step}, latency {program.latency()} cycles, "
          f"MAC utilization {100 * program.utilization():.1f} %", file=sys.stderr)
    return 0


if __name__ == "__main__":
    # Run through the imported module, so that its MappingError is the one the
    # structured mappings raise.
    import rp_map
    sys.exit(rp_map.main())
