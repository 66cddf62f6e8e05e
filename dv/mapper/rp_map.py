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
LINKS = 2 * (ROWS + COLS)
PAIRS = 8
LINK_DELAY_MAX = 0  # the front end builds no word delay
START_LAT = 5
ALARM_LAT = 2
LEAVE_LAT = 1  # flag read to the frame leaving the core
II_MIN = 16
II_MAX = 64
EGRESS_PERIODS_MAX = 6
FRAME_WORDS = 4
SCHED_DATA_W = 57
WGT_VALUES_W = 48
WGT_DATA_W = 53
GAIN_DATA_W = 144
OB_WORDS = 4
RQ_LAT = 2
MAC_LAT = 2
BANK_WORDS = 128
PROLOGUE_MAX = 7

# FIELD LAYOUT
SCHED_FIELDS = {
    "route_n": (54, 3), "route_e": (51, 3), "route_s": (48, 3), "route_w": (45, 3),
    "route_c": (42, 3), "ob_sel": (40, 2), "mac_en": (39, 1), "mac_group": (38, 1),
    "mac_clear": (37, 1), "mac_mode": (35, 2), "mac_sel": (31, 4), "partner_op": (29, 2),
    "rq_en": (28, 1), "rq_src": (24, 4), "rq_dst": (21, 3), "rq_mult": (9, 12),
    "rq_shift": (4, 5), "rq_relu": (3, 1),
}
WGT_FIELDS = {"cap_send": (48, 1), "cap_group": (49, 1), "cap_high": (50, 1), "cap_dst": (51, 2)}

SRC_NONE, SRC_N, SRC_E, SRC_S, SRC_W, SRC_C = range(6)
SOURCE_OF_REG = {"N": SRC_N, "E": SRC_E, "S": SRC_S, "W": SRC_W}
REG_OF_SOURCE = {code: name for name, code in SOURCE_OF_REG.items()}
MODE_BCAST, MODE_QUAD, MODE_OCTET, MODE_ZERO = range(4)
PARTNER_NONE, PARTNER_LOW, PARTNER_ADD0, PARTNER_ADD1 = range(4)
RQ_SRC_CAP0, RQ_SRC_CAP1 = 8, 9
OPERAND_REGS = ("N", "E", "S", "W", "C")
QUAD_PAIRS = [(a, b) for i, a in enumerate(OPERAND_REGS) for b in OPERAND_REGS[i + 1:]]

# Crossbar output, neighbour offset and the input register it drives there
DIRECTIONS = {"n": (-1, 0, "S"), "e": (0, 1, "W"), "s": (1, 0, "N"), "w": (0, -1, "E")}
ROUTE_KINDS = ("route_n", "route_e", "route_s", "route_w", "route_c")
OP_FIELDS = {kind: (kind, "ob_sel") for kind in ROUTE_KINDS}
OP_FIELDS.update({
    "mac": ("mac_en", "mac_group", "mac_clear", "mac_mode", "mac_sel"),
    "partner": ("partner_op",),
    "rq": ("rq_en", "rq_src", "rq_dst", "rq_mult", "rq_shift", "rq_relu"),
    "send": ("cap_send", "cap_group", "cap_high", "cap_dst"),
})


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
    """Input register that link drives: W of column 0, N of row 0, E of column 3, S of row 3."""
    side, index = divmod(link, ROWS)
    if side == 0:
        return tile_id(index, 0), "W"
    if side == 1:
        return tile_id(0, index), "N"
    if side == 2:
        return tile_id(index, COLS - 1), "E"
    return tile_id(ROWS - 1, index), "S"


def reset_pair(link):
    return link % PAIRS


def link_cells(link, word, pair=None):
    """Cells of the low and high byte of input word `word` on a link with its pair setting."""
    if pair is None:
        pair = reset_pair(link)
    return 16 * word + 2 * pair, 16 * word + 2 * pair + 1


def presented(ii, word, delay):
    """A link presents word k at step k + delay only up to step II - 2."""
    return word + delay <= ii - 2


def ob_element(word):
    return f"ob{word}"


def route(direction, source, ob_sel=None):
    """Fields of a route op; source 5 takes the output buffer word ob_sel."""
    kind = f"route_{direction}"
    fields = {kind: source}
    if source == SRC_C:
        fields["ob_sel"] = ob_sel
    return kind, fields


def pack(fields, layout):
    data = 0
    for name, value in fields.items():
        lsb, width = layout[name]
        if value is None or not 0 <= value < (1 << width):
            raise ValueError(f"{name} = {value} does not fit")
        data |= value << lsb
    return data


def pack_fields(fields):
    return pack(fields, SCHED_FIELDS)


def unpack_fields(data):
    return {name: (data >> lsb) & ((1 << width) - 1) for name, (lsb, width) in SCHED_FIELDS.items()}


def pack_weights(weights):
    data = 0
    for lane, weight in enumerate(weights):
        if not rp_net.WEIGHT_MIN <= weight <= rp_net.WEIGHT_MAX:
            raise ValueError(f"weight {weight} out of range")
        data |= (weight & 0x3F) << (6 * lane)
    return data


def network_macs(network):
    """MACs of a network, padding taps of a convolution included."""
    total = 0
    for layer in network.layers:
        if layer.kind == "dense":
            total += layer.dims[0] * layer.dims[1]
        else:
            in_ch, _, _, out_ch = layer.dims
            total += layer.outputs * in_ch * 9
    return total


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
        self.link_delay = [0] * LINKS
        self.link_pair = [reset_pair(link) for link in range(LINKS)]
        self.useful_macs = None
        self.egress_rows = tuple(range(ROWS))
        self.entry_writes = []  # writes landing from before step 0, prologue periods only
        self.horizon = None  # writes visible from here on land after the program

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
        header = START_LAT + self.egress_time + 1 + ALARM_LAT + LEAVE_LAT + 1
        return header + 4 - (FRAME_WORDS - 1)

    def executed_products(self):
        return sum(op.useful for op in self.ops if op.kind == "mac")

    def utilization(self):
        macs = self.useful_macs if self.useful_macs is not None else self.executed_products()
        return macs / (LANES * TILES * self.ii)

    def summary(self):
        return (f"II {self.ii}, EGRESS_PERIODS {self.egress_periods}, "
                f"EGRESS_STEP {self.egress_step}, latency {self.latency()} cycles, "
                f"MAC utilization {100 * self.utilization():.1f} % "
                f"({self.executed_products()} non-padding products executed, "
                f"{100 * self.executed_products() / (LANES * TILES * self.ii):.1f} %)")


# BOOKING CHECKER

class Write:
    def __init__(self, storage, time, visible, label, clears=False):
        self.storage = storage
        self.time = time
        self.visible = visible
        self.label = label
        self.clears = clears


def op_writes(op):
    """Writes an op makes, with the time each becomes visible."""
    kind, fields, tile = op.kind, op.fields, op.tile
    label = f"{kind} of tile {tile} at {op.time}"
    if kind in ROUTE_KINDS:
        if fields.get(kind, SRC_NONE) not in range(SRC_N, SRC_C + 1):
            return []
        if kind == "route_c":
            return [Write((tile, "C"), op.time, op.time + 1, label)]
        other, register = neighbour(tile, kind[-1])
        return [] if other is None else [Write((other, register), op.time, op.time + 1, label)]
    if kind == "mac":
        if not fields.get("mac_en"):
            return []
        visible = op.time + MAC_LAT
        clears = bool(fields.get("mac_clear"))
        if fields.get("mac_group"):
            return [Write((tile, f"cap{g}"), op.time, visible, f"group {label}", clears) for g in (0, 1)]
        return [Write((tile, "acc"), op.time, visible, label, clears)]
    if kind == "partner":
        code = fields.get("partner_op", PARTNER_NONE)
        if code == PARTNER_LOW:
            return [Write((tile, "partner"), op.time, op.time + 1, f"partner low of tile {tile} at {op.time}")]
        if code in (PARTNER_ADD0, PARTNER_ADD1):
            return [Write((tile, f"cap{code - PARTNER_ADD0}"), op.time, op.time + 1,
                          f"partner add of tile {tile} at {op.time}")]
        return []
    if kind == "rq":
        if not fields.get("rq_en"):
            return []
        return [Write((tile, ob_element(fields["rq_dst"] >> 1)), op.time, op.time + RQ_LAT, label)]
    if kind == "send":
        if not fields.get("cap_send"):
            return []
        return [Write((tile, ob_element(fields["cap_dst"])), op.time, op.time + 1, label)]
    raise ValueError(f"unknown op kind {kind}")


def mac_lane_registers(fields):
    """Operand register read by each lane of a MAC, None for a constant 0."""
    mode, sel = fields.get("mac_mode", MODE_BCAST), fields.get("mac_sel", 0)
    if mode == MODE_BCAST:
        return [OPERAND_REGS[sel // 2] if sel <= 9 else None] * LANES
    if mode == MODE_QUAD:
        if sel > 9:
            return [None] * LANES
        a, b = QUAD_PAIRS[sel]
        return [a, a, b, b] * 2
    if mode == MODE_OCTET:
        return [OPERAND_REGS[lane // 2] for lane in range(LANES)]
    return [None] * LANES


def op_reads(op):
    """Storage elements an op reads in its execution cycle."""
    kind, fields, tile = op.kind, op.fields, op.tile
    if kind in ROUTE_KINDS:
        source = fields.get(kind, SRC_NONE)
        if source in REG_OF_SOURCE:
            return [(tile, REG_OF_SOURCE[source])]
        if source == SRC_C and fields.get("ob_sel") is not None:
            return [(tile, ob_element(fields["ob_sel"]))]
        return []
    if kind == "mac":
        if not fields.get("mac_en"):
            return []
        # A register whose lanes all have weight 0 does not change the result.
        weights = op.weights or [0] * LANES
        registers = {register for register, weight in zip(mac_lane_registers(fields), weights)
                     if register is not None and weight}
        return [(tile, register) for register in sorted(registers)]
    if kind == "partner":
        code = fields.get("partner_op", PARTNER_NONE)
        if code == PARTNER_LOW:
            return [(tile, "C")]
        if code in (PARTNER_ADD0, PARTNER_ADD1):
            return [(tile, "C"), (tile, "partner")]
        return []
    if kind == "rq":
        if not fields.get("rq_en"):
            return []
        source = fields["rq_src"]
        if source < LANES:
            return [(tile, "acc")]
        if source in (RQ_SRC_CAP0, RQ_SRC_CAP1):
            return [(tile, f"cap{source - RQ_SRC_CAP0}")]
        return []
    if kind == "send":
        return [(tile, f"cap{fields['cap_group']}")] if fields.get("cap_send") else []
    return []


def edge_writes(program):
    writes = []
    for link in range(LINKS):
        storage = edge_register(link)
        delay = program.link_delay[link]
        for word in range(FRAME_WORDS):
            if not presented(program.ii, word, delay):
                continue
            time = word - 1 + delay
            writes.append(Write(storage, time, time + 1, f"input word {word} of link {link}"))
    return writes


def check_ops(program, errors):
    ii = program.ii
    slots = {}
    ob_selects = {}
    for op in program.ops:
        if op.kind not in OP_FIELDS:
            errors.append(f"{op} has an unknown kind")
            continue
        stray = set(op.fields) - set(OP_FIELDS[op.kind])
        if stray:
            errors.append(f"{op} carries fields {sorted(stray)} of another kind")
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
        if op.kind in ROUTE_KINDS:
            uses_buffer = op.fields.get(op.kind) == SRC_C
            if uses_buffer and op.fields.get("ob_sel") is None:
                errors.append(f"{op} selects the output buffer without ob_sel")
            elif not uses_buffer and "ob_sel" in op.fields:
                errors.append(f"{op} carries ob_sel without selecting the output buffer")
            elif uses_buffer:
                other = ob_selects.setdefault((op.tile, step), op)
                if other.fields["ob_sel"] != op.fields["ob_sel"]:
                    errors.append(f"{op} and {other} disagree on ob_sel")
        if op.kind == "mac" and op.fields.get("mac_en"):
            if op.weights is None or len(op.weights) != LANES:
                errors.append(f"{op} needs {LANES} weights")


def check_egress(program, errors):
    routes = {(op.tile, op.time) for op in program.ops
              if op.kind == "route_e" and op.fields.get("route_e", SRC_NONE) in range(SRC_N, SRC_C + 1)}
    for row in program.egress_rows:
        tile = tile_id(row, COLS - 1)
        for capture in (0, 1):
            time = program.egress_time + capture
            if (tile, time) not in routes:
                errors.append(f"tile {tile} drives no egress word at {time}")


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
    if len(program.link_delay) != LINKS or any(not 0 <= d <= LINK_DELAY_MAX for d in program.link_delay):
        errors.append(f"link delays {program.link_delay} are not {LINKS} zeros, the links have no word delay")
        return errors
    if len(program.link_pair) != LINKS or any(not 0 <= q < PAIRS for q in program.link_pair):
        errors.append(f"link pairs {program.link_pair} are not {LINKS} pairs of 0 to {PAIRS - 1}")
        return errors
    check_ops(program, errors)
    check_egress(program, errors)

    # writes seen by every storage element
    writes = defaultdict(list)
    for op in program.ops:
        for write in op_writes(op):
            writes[write.storage].append(write)
    for write in edge_writes(program):
        writes[write.storage].append(write)
    for write in program.entry_writes:
        writes[write.storage].append(write)

    # Two writes landing in one cycle: a partner add is lost under a group accumulate,
    # and a requant byte displaces half of a capture send.
    for storage, items in writes.items():
        landing = {}
        for write in items:
            if program.horizon is not None and write.visible >= program.horizon:
                continue
            other = landing.setdefault(write.visible % ii, write)
            if other is not write:
                errors.append(f"{write.label} lands in the same cycle as {other.label} in {storage}")

    # value lifetimes
    intervals = defaultdict(list)
    claimed = defaultdict(set)
    declared_reads = defaultdict(set)
    for value in program.values:
        if not value.writes:
            errors.append(f"value {value.name} has no write")
            continue
        made = {}
        for write in writes.get(value.storage, []):
            made.setdefault(write.time, write)
        own = []
        for time in value.writes:
            if time not in made:
                errors.append(f"value {value.name} claims a write at {time} that no op makes")
                continue
            own.append(made[time])
            claimed[value.storage].add(time)
        if not own:
            continue
        visible = max(write.visible for write in own)
        first = min(own, key=lambda write: write.visible)
        if value.storage[1] in ("acc", "cap0", "cap1") and not first.clears:
            errors.append(f"value {value.name} starts without a clear")
        for time in value.reads:
            declared_reads[value.storage].add(time)
            if time < visible:
                errors.append(f"value {value.name} read at {time} before it is visible at {visible}")
        end = max([visible] + value.reads)
        if end - first.visible + 1 > ii:
            errors.append(f"value {value.name} lives {end - first.visible + 1} steps, longer than II")
        intervals[value.storage].append((first.visible, end, value.name))
    for storage, items in writes.items():
        for write in items:
            if program.horizon is not None and write.visible >= program.horizon:
                continue
            if write.time not in claimed[storage]:
                intervals[storage].append((write.visible, write.visible, write.label))
    for storage, spans in intervals.items():
        owner = {}
        for start, end, name in spans:
            for time in range(start, min(end, start + ii - 1) + 1):
                step = time % ii
                if step in owner and owner[step] != name:
                    errors.append(f"{name} overwrites {owner[step]} in {storage} at step {step}")
                    break
                owner[step] = name

    # every read an op makes belongs to a booked value
    for op in program.ops:
        for storage in op_reads(op):
            if op.time not in declared_reads[storage]:
                errors.append(f"{op} reads {storage} with no value booked there")
    return errors


# SCHEDULE WORDS

def assemble(program):
    """Schedule and weight data words, [tile][step], from the ops of a program."""
    ii = program.ii
    fields = [[{} for _ in range(ii)] for _ in range(TILES)]
    controls = [[{} for _ in range(ii)] for _ in range(TILES)]
    weights = [[None] * ii for _ in range(TILES)]
    for op in program.ops:
        step = op.time % ii
        word = (controls if op.kind == "send" else fields)[op.tile][step]
        for name, value in op.fields.items():
            if name in word and word[name] != value:
                raise ValueError(f"field {name} of tile {op.tile} step {step} set twice")
            word[name] = value
        if op.weights is not None:
            if weights[op.tile][step] is not None:
                raise ValueError(f"weights of tile {op.tile} step {step} set twice")
            weights[op.tile][step] = op.weights
    sched = [[pack_fields(word) for word in row] for row in fields]
    wgt = []
    for tile in range(TILES):
        row = []
        for step in range(ii):
            data = pack(controls[tile][step], WGT_FIELDS)
            if weights[tile][step] is not None:
                data |= pack_weights(weights[tile][step])
            row.append(data)
        wgt.append(row)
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


def setting_lines(program, network, source, every_link=False):
    lines = [f"# generated by dv/mapper/rp_map.py from {source}",
             f"reg ii {program.ii}",
             f"reg egress_periods {program.egress_periods}",
             f"reg egress_step {program.egress_step}"]
    for link, (pair, delay) in enumerate(zip(program.link_pair, program.link_delay)):
        if every_link or pair != reset_pair(link) or delay:
            lines.append(f"link {link} {pair} {delay}")
    for k, data in enumerate(gain_words(network)):
        lines.append(f"gain {k} {rp_secded.encode(data, GAIN_DATA_W):039x}")
    return lines


def memory_lines(sched, wgt, base=0):
    lines = []
    for tile in range(TILES):
        for entry, data in enumerate(sched[tile]):
            if data:
                lines.append(f"sched {tile} {base + entry} {rp_secded.encode(data, SCHED_DATA_W):016x}")
    for tile in range(TILES):
        for entry, data in enumerate(wgt[tile]):
            if data:
                lines.append(f"wgt {tile} {base + entry} {rp_secded.encode(data, WGT_DATA_W):016x}")
    return lines


def format_config(program, network, source):
    lines = setting_lines(program, network, source) + memory_lines(*assemble(program))
    return "\n".join(lines) + "\n"


# MAPPING

class MappingError(Exception):
    pass


def map_refnet(network, ii, **options):
    if options.get("method") == "template":
        import rp_template
        options = {key: value for key, value in options.items() if key != "method"}
        return rp_template.map_refnet(network, ii, **options)
    try:
        import rp_sched
    except ImportError as error:
        raise MappingError(f"the reference network needs the scheduler rp_sched ({error})") from error
    if not hasattr(rp_sched, "map_refnet"):
        raise MappingError("the scheduler rp_sched has no map_refnet")
    return rp_sched.map_refnet(network, ii, **options)


def map_network(network, ii, egress_time=None, **options):
    """Map a network onto the array, then check every booking."""
    import rp_held
    import rp_structured
    if rp_structured.is_refnet(network):
        program = map_refnet(network, ii, **options)
    elif rp_held.is_held16(network):
        program = rp_held.map_held16(network, ii, egress_time)
    elif rp_structured.is_local64(network):
        if egress_time is None:
            program = rp_structured.map_local64(network, ii)
        else:
            program = rp_structured.map_local64(network, ii, egress_time)
    else:
        program = rp_structured.map_dense64_ring(network, ii)
    if program.useful_macs is None:
        program.useful_macs = network_macs(network)
    errors = check(program)
    if errors:
        raise MappingError("; ".join(errors[:3]))
    return program


# NETWORK CHANGE
# In period q after the boundary, stage j serves the frame accepted in period q - j. Frames from
# before the boundary are old and the others new, so period q runs the old stages above q and the
# new stages up to q. Periods 0 to count-1 are the prologue and period count is the first of the
# new kernel. From period count on the new stages above q run too, for frames from before the
# boundary that have already left, and are not checked.

STORAGE_NAMES = {"N": "input register N", "E": "input register E", "S": "input register S",
                 "W": "input register W", "C": "compute input register", "acc": "lane accumulators",
                 "cap0": "capture 0", "cap1": "capture 1", "partner": "partner register"}
STORAGE_NAMES.update({ob_element(word): f"output buffer word {word}" for word in range(OB_WORDS)})
FIELD_NAMES = {"route_n": "crossbar output n", "route_e": "crossbar output e",
               "route_s": "crossbar output s", "route_w": "crossbar output w",
               "route_c": "crossbar output c", "mac": "lanes", "partner": "partner adder",
               "rq": "requantizer", "send": "capture send"}


class Prologue:
    """Periods run between the boundary and the new kernel, one Program each."""

    def __init__(self, ii, periods, source_id=0):
        self.ii = ii
        self.periods = periods
        self.source_id = source_id  # kernel ID of the kernel the prologue leaves, 0 for none

    @property
    def count(self):
        return len(self.periods)


def stages_in_flight(program):
    """Periods after its own that a frame of the program still needs."""
    ii = program.ii
    last = max([op.time for op in program.ops] + [time for value in program.values for time in value.reads]
               + [program.egress_time + 1])
    return last // ii


class FrameWrites:
    """Writes of one kernel by storage and time, and which of them a value claims."""

    def __init__(self, program):
        self.program = program
        self.made = {}
        self.from_op = []
        for op in program.ops:
            for write in op_writes(op):
                self.made.setdefault((write.storage, write.time), write)
                self.from_op.append(write)
        for write in edge_writes(program):
            self.made.setdefault((write.storage, write.time), write)
        self.claimed = {(value.storage, time) for value in program.values for time in value.writes}


def change_period(old, new, index):
    """Program of period index after the boundary, with the kernel (old or new) of every value and op."""
    ii = old.ii
    period = Program(ii)
    period.egress_rows = ()
    period.horizon = ii
    owner = {}
    occupied = defaultdict(lambda: defaultdict(set))

    # A write made in an earlier period enters the checker as an entry write, at a time below
    # every op and edge time: 2 II before its visible step if a value claims it, 3 II if none.
    marker = -2 * ii

    def occupy(storage, first, last, kernel):
        for step in range(max(first, 0), min(last, ii - 1) + 1):
            occupied[storage][step].add(kernel)

    for kernel, program, stages in (("old", old, range(index + 1, stages_in_flight(old) + 2)),
                                    ("new", new, range(index + 1))):
        frame = FrameWrites(program)
        for stage in stages:
            offset = stage * ii

            # ops of this stage
            for op in program.ops:
                if op.time // ii == stage:
                    local = period.add(op.tile, op.time - offset, op.kind, op.fields, op.weights, op.useful)
                    owner[id(local)] = kernel
                    for write in op_writes(local):
                        if write.visible < ii and (write.storage, op.time) not in frame.claimed:
                            occupy(write.storage, write.visible, write.visible, kernel)

            # unclaimed writes landing from the period before
            for write in frame.from_op:
                visible = write.visible - offset
                if write.time - offset < 0 <= visible < ii and (write.storage, write.time) not in frame.claimed:
                    period.entry_writes.append(Write(write.storage, marker - ii + visible, visible,
                                                     f"{kernel} {write.label}"))
                    occupy(write.storage, visible, visible, kernel)

            # values, cut to the period
            for value in program.values:
                own = [frame.made[(value.storage, time)] for time in value.writes
                       if (value.storage, time) in frame.made]
                if not own:
                    continue
                first = min(write.visible for write in own) - offset
                last = max([write.visible for write in own] + value.reads) - offset
                if last < 0 or first > ii - 1:
                    continue
                writes, entries = [], set()
                for write in own:
                    time, visible = write.time - offset, write.visible - offset
                    if visible >= ii:
                        continue
                    if time >= 0 or stage == 0:
                        writes.append(time)
                    elif visible >= 0:
                        entries.add(visible)
                if first < 0:
                    entries.add(0)
                for visible in sorted(entries):
                    period.entry_writes.append(Write(value.storage, marker + visible, visible,
                                                     f"{kernel} {value.name}", clears=True))
                    writes.append(marker + visible)
                reads = [time - offset for time in value.reads if 0 <= time - offset < ii]
                if last > ii - 1:
                    reads.append(ii - 1)
                period.add_value(f"{kernel} stage {stage}: {value.name}", value.storage, writes, reads)
                occupy(value.storage, first, last, kernel)
    return period, owner, occupied


def change_collision(period, owner, occupied):
    """First tile, step and resource wanted by both kernels, or None."""
    found = []
    slots, selects = {}, {}
    for op in period.ops:
        step = op.time % period.ii
        other = slots.setdefault((op.tile, step, op.kind), op)
        if owner[id(other)] != owner[id(op)]:
            found.append((step, op.tile, FIELD_NAMES[op.kind]))
        if op.kind in ROUTE_KINDS and op.fields.get(op.kind) == SRC_C:
            other = selects.setdefault((op.tile, step), op)
            if owner[id(other)] != owner[id(op)] and other.fields["ob_sel"] != op.fields["ob_sel"]:
                found.append((step, op.tile, "output buffer select"))
    for (tile, element), steps in occupied.items():
        for step, kernels in steps.items():
            if len(kernels) > 1:
                found.append((step, tile, STORAGE_NAMES.get(element, element)))
    return min(found) if found else None


def network_change(old, new):
    """Prologue of a change from the kernel old to the kernel new, both at one II."""
    ii = old.ii
    if new.ii != ii:
        raise MappingError(f"II {old.ii} and {new.ii} differ, a change keeps II")
    for name, program in (("old", old), ("new", new)):
        errors = check(program)
        if errors:
            raise MappingError(f"the {name} kernel: " + "; ".join(errors[:3]))
    count = stages_in_flight(old)
    if count > PROLOGUE_MAX:
        raise MappingError(f"old frames stay {count} periods in flight, a prologue has at most {PROLOGUE_MAX}")

    # The last old frame must leave before the first new one, each at its own egress time.
    if old.egress_time + 1 >= ii + new.egress_time:
        raise MappingError(f"egress at {old.egress_time} of the old kernel and {new.egress_time} of the new "
                           f"one reorders the frames around the boundary")

    periods = []
    for index in range(count + 1):
        period, owner, occupied = change_period(old, new, index)
        where = f"prologue period {index + 1}" if index < count else "the first period of the new kernel"
        collision = change_collision(period, owner, occupied)
        if collision is not None:
            step, tile, resource = collision
            raise MappingError(f"no hitless change: tile {tile} step {step} of {where} needs the {resource} "
                               f"for the old and the new kernel")
        errors = check(period)
        if errors:
            raise MappingError(f"{where}: " + "; ".join(errors[:3]))
        if index < count:
            periods.append(period)
    return Prologue(ii, periods, kernel_id(old))


def bank_image(prologue, kernel):
    """Schedule and weight data words of one bank, [tile][entry]: the prologue, then the kernel."""
    ii = kernel.ii
    if prologue.ii != ii:
        raise MappingError(f"prologue at II {prologue.ii} for a kernel at II {ii}")
    entries = (prologue.count + 1) * ii
    if entries > BANK_WORDS:
        raise MappingError(f"{prologue.count} prologue periods and the kernel need {entries} entries "
                           f"at II {ii}, a bank holds {BANK_WORDS}")
    sched = [[0] * BANK_WORDS for _ in range(TILES)]
    wgt = [[0] * BANK_WORDS for _ in range(TILES)]
    for index, program in enumerate(prologue.periods + [kernel]):
        period_sched, period_wgt = assemble(program)
        for tile in range(TILES):
            sched[tile][index * ii:(index + 1) * ii] = period_sched[tile]
            wgt[tile][index * ii:(index + 1) * ii] = period_wgt[tile]
    return sched, wgt


# KERNEL ID
# CRC-8 with polynomial 0x07, initial value 0 and no final XOR (CRC-8/SMBUS), MSB first, over
# every codeword of the kernel image: tile 0 to 15, and in each tile the schedule words of steps
# 0 to II-1 and then the weight words, each as eight bytes with the least significant first.

def crc8(data, crc=0):
    for byte in data:
        crc ^= byte
        for _ in range(8):
            crc = ((crc << 1) ^ 0x07) & 0xFF if crc & 0x80 else (crc << 1) & 0xFF
    return crc


def kernel_id(program):
    sched, wgt = assemble(program)
    data = bytearray()
    for tile in range(TILES):
        for words, width in ((sched[tile], SCHED_DATA_W), (wgt[tile], WGT_DATA_W)):
            for word in words:
                data += rp_secded.encode(word, width).to_bytes(8, "little")
    return crc8(data)


def format_bank(prologue, kernel, network, bank, source):
    """Configuration image of a bank: every banked setting of the new network, its IDs and words.

    A shadow copy may hold the settings of another network, so every link is written."""
    lines = setting_lines(kernel, network, source, every_link=True)
    signed = 0 if network.layers[-1].relu[0] else 1
    lines += [f"reg bank {bank}", f"reg prologue {prologue.count}", f"reg latent_signed {signed}",
              f"reg kernel_id {kernel_id(kernel)}", f"reg source_id {prologue.source_id}"]
    lines += memory_lines(*bank_image(prologue, kernel), base=bank * BANK_WORDS)
    return "\n".join(lines) + "\n"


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
    print(program.summary(), file=sys.stderr)
    return 0


if __name__ == "__main__":
    # Run through the imported module, so that its MappingError is the one the
    # structured mappings raise.
    import rp_map
    sys.exit(rp_map.main())
