#!/usr/bin/env python3
import os
import random
import sys
import tempfile
import traceback

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_cases
import gen_swap_cases
import rp_arraysim
import rp_held
import rp_structured
import rp_map
import rp_net
import rp_secded
from rp_map import Program

RESULTS = []


def case(function):
    RESULTS.append(function)
    return function


# SINGLE-TILE PROGRAM

def single_tile_program(network, ii=32):
    """Latents 0 and 1 from cells 8, 9, 0 and 1 in tile (0,0), out of row 0."""
    layer = network.layers[0]
    program = Program(ii, 0, 8)
    program.egress_rows = (0,)
    weights = [layer.weight(o, c) for o in (0, 1) for c in (8, 9, 0, 1)]
    program.add(0, 0, "mac", {"mac_en": 1, "mac_group": 1, "mac_clear": 1,
                              "mac_mode": rp_map.MODE_QUAD,
                              "mac_sel": rp_map.QUAD_PAIRS.index(("N", "W"))}, weights, useful=8)
    for output, time in ((0, 2), (1, 3)):
        program.add(0, time, "rq", {"rq_en": 1, "rq_src": rp_map.RQ_SRC_CAP0 + output,
                                    "rq_dst": output, "rq_mult": layer.mult[output],
                                    "rq_shift": layer.shift[output], "rq_relu": layer.relu[output]})
    program.add(0, 5, *rp_map.route("e", rp_map.SRC_C, 0))
    program.add(1, 6, *rp_map.route("e", rp_map.SRC_W))
    program.add(2, 7, *rp_map.route("e", rp_map.SRC_W))
    program.add(3, 8, *rp_map.route("e", rp_map.SRC_W))
    program.add(3, 9, *rp_map.route("e", rp_map.SRC_W))
    program.add_value("cells 0, 1", (0, "W"), [-1], [0])
    program.add_value("cells 8, 9", (0, "N"), [-1], [0])
    program.add_value("capture 0", (0, "cap0"), [0], [2])
    program.add_value("capture 1", (0, "cap1"), [0], [3])
    program.add_value("latent pair", (0, "ob0"), [2, 3], [5])
    program.add_value("pair in tile 1", (1, "W"), [5], [6])
    program.add_value("pair in tile 2", (2, "W"), [6], [7])
    program.add_value("pair in tile 3", (3, "W"), [7], [8, 9])
    return program


def write_config(program, network, name):
    folder = tempfile.mkdtemp(prefix="rp_map_")
    path = os.path.join(folder, name)
    with open(path, "w") as handle:
        handle.write(rp_map.format_config(program, network, "test"))
    return path


def simulate(program, network, frames, seed=0):
    path = write_config(program, network, "case.cfg")
    return rp_arraysim.ArraySim(rp_arraysim.load_config(path), seed).run(frames)


def errors_with(errors, *words):
    return [e for e in errors if all(word in e for word in words)]


def value_named(program, name):
    return next(value for value in program.values if value.name == name)


# ENCODING

@case
def secded_round_trip():
    rng = random.Random(3)
    for width in (57, 53, 144):
        assert rp_secded.encode(0, width) == 0
        for _ in range(40):
            data = rng.getrandbits(width)
            codeword = rp_secded.encode(data, width)
            assert codeword >> (width + rp_secded.check_width(width)) == 0
            assert rp_secded.decode(codeword, width) == (data, "ok")
            flip = rng.randrange(width + rp_secded.check_width(width))
            assert rp_secded.decode(codeword ^ (1 << flip), width) == (data, "corrected")
            first, second = rng.sample(range(width + rp_secded.check_width(width)), 2)
            assert rp_secded.decode(codeword ^ (1 << first) ^ (1 << second), width)[1] == "uncorrectable"


@case
def secded_single_bit_words():
    # data bit i sits at P(i); bit 0 is at position 3 (binary 11), so check bits 0, 1 and overall
    assert rp_secded.check_bits(1, 57) == 0b0000011 | (1 << 6)
    # data bit 1 is at position 5 (binary 101)
    assert rp_secded.check_bits(2, 57) == 0b0000101 | (1 << 6)
    assert rp_secded.check_width(53) == 7


@case
def field_layout():
    # Every schedule bit from 3 to 56 belongs to exactly one field, and the simulator
    # decodes the same positions as the mapper packs.
    owner = {}
    for name, (lsb, width) in rp_map.SCHED_FIELDS.items():
        for bit in range(lsb, lsb + width):
            assert bit not in owner, (name, owner.get(bit))
            owner[bit] = name
    assert sorted(owner) == list(range(3, rp_map.SCHED_DATA_W))
    assert rp_map.SCHED_FIELDS["ob_sel"] == (40, 2) and rp_map.SCHED_FIELDS["rq_dst"] == (21, 3)
    assert sorted(bit for lsb, width in rp_map.WGT_FIELDS.values()
                  for bit in range(lsb, lsb + width)) == list(range(48, rp_map.WGT_DATA_W))
    assert rp_arraysim.SCHED_FIELDS == rp_map.SCHED_FIELDS
    assert rp_arraysim.WGT_FIELDS == rp_map.WGT_FIELDS


@case
def assemble_merges_send_into_weight_word():
    program = Program(32, 0, 0)
    program.add(5, 3, "mac", {"mac_en": 1, "mac_group": 0, "mac_clear": 1, "mac_mode": 0,
                              "mac_sel": 0}, [1, -1, 0, 0, 0, 0, 0, -32], useful=8)
    program.add(5, 3, "send", {"cap_send": 1, "cap_group": 1, "cap_high": 1, "cap_dst": 2})
    program.add(6, 4, "send", {"cap_send": 1, "cap_group": 0, "cap_high": 0, "cap_dst": 3})
    sched, wgt = rp_map.assemble(program)
    weights = 1 | (0x3F << 6) | (0x20 << 42)
    assert wgt[5][3] == weights | (1 << 48) | (1 << 49) | (1 << 50) | (2 << 51), hex(wgt[5][3])
    assert wgt[6][4] == (1 << 48) | (3 << 51)
    assert sched[6][4] == 0
    assert sched[5][3] == (1 << 39) | (1 << 37)


@case
def assemble_refuses_field_set_twice():
    program = Program(32, 0, 0)
    program.add(0, 4, *rp_map.route("e", rp_map.SRC_C, 1))
    program.add(0, 4, *rp_map.route("s", rp_map.SRC_C, 2))
    try:
        rp_map.assemble(program)
    except ValueError as error:
        assert "ob_sel" in str(error)
        return
    raise AssertionError("two ob_sel values in one word were assembled")


@case
def link_setting_lines():
    network = rp_net.generate_dense64(2)
    program = single_tile_program(network)
    program.link_pair[2] = 0
    program.link_pair[9] = 6
    text = rp_map.format_config(program, network, "test")
    assert "link 2 0 0\n" in text and "link 9 6 0\n" in text, text
    assert "link 0 " not in text and "link 8 " not in text
    path = write_config(program, network, "pairs.cfg")
    config = rp_arraysim.load_config(path)
    assert config.link_pair == program.link_pair
    assert "link " not in rp_map.format_config(single_tile_program(network), network, "test")


@case
def simulator_refuses_link_delay():
    network = rp_net.generate_dense64(2)
    path = write_config(single_tile_program(network), network, "delay.cfg")
    with open(path, "a") as handle:
        handle.write("link 3 3 1\n")
    try:
        rp_arraysim.load_config(path)
    except rp_arraysim.ConfigError:
        return
    raise AssertionError("a link line with a word delay was accepted")


@case
def links_drive_four_edges():
    registers = [rp_map.edge_register(link) for link in range(rp_map.LINKS)]
    assert len(set(registers)) == rp_map.LINKS
    assert registers[0] == (0, "W") and registers[7] == (3, "N")
    assert registers[8] == (3, "E") and registers[11] == (15, "E")
    assert registers[12] == (12, "S") and registers[15] == (15, "S")
    for link in range(rp_map.LINKS):
        assert rp_arraysim.ArraySim.link_target(link) == (
            registers[link][0], "NESW".index(registers[link][1]))
    assert rp_map.link_cells(9, 2) == (34, 35) and rp_map.link_cells(9, 2, pair=6) == (44, 45)


@case
def net_round_trip():
    for network in (rp_net.generate_dense64(7), rp_net.generate_refnet(8)):
        text = rp_net.format_network(network, ["round trip"])
        assert rp_net.format_network(rp_net.parse(text), ["round trip"]) == text


@case
def net_arithmetic():
    assert rp_net.round_shift(5, 1) == 2 and rp_net.round_shift(7, 1) == 4
    assert rp_net.round_shift(-5, 1) == -2 and rp_net.round_shift(-7, 1) == -4
    assert rp_net.requantize(1000, 1, 2, 1) == 250 and rp_net.requantize(-1000, 1, 2, 0) == -128
    assert rp_net.wrap_acc(1 << 23) == -(1 << 23)
    network = rp_net.generate_dense64(1)
    network.mask[5] = 1
    cells = [1023] * 64
    acts = rp_net.activations(network, cells)
    assert acts[5] == 0
    assert all(a == min(255, (1023 * g + 128) >> 8) for a, g, m in zip(acts, network.gain, network.mask) if not m)


@case
def network_macs():
    assert rp_map.network_macs(rp_net.generate_refnet(1)) == 1152 + 2048
    assert rp_map.network_macs(rp_net.generate_dense64(1)) == 1024


# BOOKING CHECKER

@case
def checker_accepts_single_tile():
    program = single_tile_program(rp_net.generate_dense64(2))
    errors = rp_map.check(program)
    assert not errors, errors


@case
def checker_refuses_link_delay():
    program = single_tile_program(rp_net.generate_dense64(2))
    program.link_delay[5] = 1
    errors = rp_map.check(program)
    assert errors_with(errors, "delay"), errors


@case
def checker_refuses_double_crossbar_output():
    program = single_tile_program(rp_net.generate_dense64(2))
    program.add(0, 5 + program.ii, *rp_map.route("e", rp_map.SRC_N))
    assert errors_with(rp_map.check(program), "booked twice")


@case
def checker_refuses_reserved_step():
    program = single_tile_program(rp_net.generate_dense64(2))
    program.add(5, program.ii - 1, *rp_map.route("s", rp_map.SRC_W))
    assert errors_with(rp_map.check(program), "reserved")


@case
def checker_refuses_capture_cleared_before_read():
    program = single_tile_program(rp_net.generate_dense64(2))
    late = program.ii
    for op in program.ops:
        if op.tile == 0 and op.kind == "rq" and op.time == 3:
            op.time += late
    value_named(program, "capture 1").reads = [3 + late]
    value_named(program, "latent pair").writes = [2, 3 + late]
    errors = rp_map.check(program)
    assert errors_with(errors, "capture 1", "longer than II"), errors


@case
def checker_refuses_capture_overwritten_before_partner_send():
    program = single_tile_program(rp_net.generate_dense64(2))
    program.add(0, 6, "send", {"cap_send": 1, "cap_group": 0, "cap_high": 0, "cap_dst": 1})
    value_named(program, "capture 0").add_read(6)
    program.add_value("partial", (0, "ob1"), [6], [])
    program.add(0, 3, "mac", {"mac_en": 1, "mac_group": 1, "mac_clear": 1,
                              "mac_mode": rp_map.MODE_ZERO, "mac_sel": 0}, [0] * 8)
    program.add_value("second sums", (0, "cap0"), [3], [])
    errors = rp_map.check(program)
    assert errors_with(errors, "capture 0", "overwrites", "cap0"), errors


@case
def checker_refuses_overlapping_capture_lifetimes():
    program = single_tile_program(rp_net.generate_dense64(2))
    program.add(0, 1, "mac", {"mac_en": 1, "mac_group": 1, "mac_clear": 1,
                              "mac_mode": rp_map.MODE_ZERO, "mac_sel": 0}, [0] * 8)
    program.add_value("zero sums", (0, "cap1"), [1], [])
    errors = rp_map.check(program)
    assert errors_with(errors, "overwrites", "cap1"), errors


@case
def checker_refuses_buffer_word_booked_twice():
    program = single_tile_program(rp_net.generate_dense64(2))
    program.add(0, 7, *rp_map.route("s", rp_map.SRC_C, 0))
    value_named(program, "latent pair").add_read(7)
    program.add(0, 4, "rq", {"rq_en": 1, "rq_src": rp_map.RQ_SRC_CAP0, "rq_dst": 1,
                             "rq_mult": 1, "rq_shift": 0, "rq_relu": 1})
    value_named(program, "capture 0").add_read(4)
    program.add_value("another latent", (0, "ob0"), [4], [8])
    errors = rp_map.check(program)
    assert errors_with(errors, "overwrites", "ob0"), errors


@case
def checker_refuses_partner_add_on_group_accumulate():
    program = single_tile_program(rp_net.generate_dense64(2))
    program.add(0, 1, "partner", {"partner_op": rp_map.PARTNER_ADD0})
    value_named(program, "capture 0").writes = [0, 1]
    errors = rp_map.check(program)
    assert errors_with(errors, "partner add", "same cycle", "cap0"), errors


@case
def checker_refuses_send_and_requant_landing_together():
    program = single_tile_program(rp_net.generate_dense64(2))
    program.add(0, 4, "send", {"cap_send": 1, "cap_group": 1, "cap_high": 0, "cap_dst": 0})
    value_named(program, "capture 1").add_read(4)
    errors = rp_map.check(program)
    assert errors_with(errors, "send", "same cycle", "ob0"), errors


@case
def checker_refuses_two_buffer_words_in_one_step():
    program = single_tile_program(rp_net.generate_dense64(2))
    program.add(0, 5, *rp_map.route("s", rp_map.SRC_C, 1))
    errors = rp_map.check(program)
    assert errors_with(errors, "disagree on ob_sel"), errors


@case
def checker_refuses_buffer_route_without_ob_sel():
    program = single_tile_program(rp_net.generate_dense64(2))
    program.add(0, 6, "route_s", {"route_s": rp_map.SRC_C})
    program.add(0, 7, "route_w", {"route_w": rp_map.SRC_N, "ob_sel": 2})
    errors = rp_map.check(program)
    assert errors_with(errors, "without ob_sel"), errors
    assert errors_with(errors, "carries ob_sel"), errors


@case
def checker_refuses_register_overwritten():
    program = single_tile_program(rp_net.generate_dense64(2))
    program.add(0, 6, *rp_map.route("e", rp_map.SRC_S))
    value_named(program, "pair in tile 1").reads = [8]
    errors = rp_map.check(program)
    assert errors_with(errors, "overwrites", "(1, 'W')"), errors


@case
def checker_refuses_unbooked_read():
    program = single_tile_program(rp_net.generate_dense64(2))
    program.add(0, 6, "rq", {"rq_en": 1, "rq_src": 3, "rq_dst": 4,
                             "rq_mult": 1, "rq_shift": 0, "rq_relu": 1})
    errors = rp_map.check(program)
    assert errors_with(errors, "reads (0, 'acc')", "no value booked"), errors


@case
def checker_refuses_accumulate_without_clear():
    program = single_tile_program(rp_net.generate_dense64(2))
    next(op for op in program.ops if op.kind == "mac").fields["mac_clear"] = 0
    errors = rp_map.check(program)
    assert errors_with(errors, "capture 0", "without a clear"), errors


@case
def checker_refuses_read_before_visible():
    program = single_tile_program(rp_net.generate_dense64(2))
    rq = next(op for op in program.ops if op.kind == "rq" and op.time == 2)
    rq.time = 1
    value_named(program, "capture 0").reads = [1]
    value_named(program, "latent pair").writes = [1, 3]
    errors = rp_map.check(program)
    assert errors_with(errors, "capture 0", "before it is visible"), errors


@case
def checker_refuses_missing_egress():
    program = single_tile_program(rp_net.generate_dense64(2))
    program.egress_rows = (0, 1)
    errors = rp_map.check(program)
    assert errors_with(errors, "tile 7", "no egress"), errors


# ARRAY SIMULATOR

def single_tile_expected(network, cells):
    layer = network.layers[0]
    acts = rp_net.activations(network, cells)
    expected = []
    for output in (0, 1):
        acc = sum(acts[c] * layer.weight(output, c) for c in (8, 9, 0, 1))
        expected.append(rp_net.requantize(acc, layer.mult[output], layer.shift[output], 1))
    return expected


@case
def simulator_single_tile_overlapping_frames():
    network = rp_net.generate_dense64(2)
    network.layers[0].mult[:2] = [rp_net.MULT_MAX, rp_net.MULT_MAX]
    network.layers[0].shift[:2] = [12, 12]
    for ii in (32, 16):
        program = single_tile_program(network, ii)
        assert not rp_map.check(program)
        rng = random.Random(11)
        frames = [rp_net.random_cells(rng) for _ in range(12)]
        latents = simulate(program, network, frames, seed=ii)
        for cells, got in zip(frames, latents):
            expected = single_tile_expected(network, cells)
            assert got[0:4] == expected + expected, (ii, got[0:4], expected)
            assert all(v is None for v in got[4:])


def partner_program(weights, lost=False):
    """Tile 0 sends a capture in two halves to tile 1, which adds it to its own sum.

    Tile 0: capture 0 = cells 0, 1, 8, 9 times weights[0:4]. Tile 1: capture 0 = cells
    10, 11 times weights[4:6]. Latent 0 leaves on row 0. With lost set, a second group
    accumulate of tile 1 lands with the partner add, which the checker refuses."""
    program = Program(32, 0, 11)
    program.egress_rows = (0,)
    quad = {"mac_en": 1, "mac_group": 1, "mac_clear": 1, "mac_mode": rp_map.MODE_QUAD}
    program.add(0, 0, "mac", dict(quad, mac_sel=rp_map.QUAD_PAIRS.index(("N", "W"))),
                weights[0:4] + [0] * 4, useful=4)
    program.add(1, 0, "mac", dict(quad, mac_sel=rp_map.QUAD_PAIRS.index(("N", "W"))),
                weights[4:6] + [0] * 6, useful=2)
    program.add(0, 2, "send", {"cap_send": 1, "cap_group": 0, "cap_high": 0, "cap_dst": 1})
    program.add(0, 3, "send", {"cap_send": 1, "cap_group": 0, "cap_high": 1, "cap_dst": 2})
    program.add(0, 3, *rp_map.route("e", rp_map.SRC_C, 1))
    program.add(0, 4, *rp_map.route("e", rp_map.SRC_C, 2))
    program.add(1, 4, *rp_map.route("c", rp_map.SRC_W))
    program.add(1, 5, *rp_map.route("c", rp_map.SRC_W))
    program.add(1, 5, "partner", {"partner_op": rp_map.PARTNER_LOW})
    program.add(1, 6, "partner", {"partner_op": rp_map.PARTNER_ADD0})
    if lost:
        program.add(1, 5, "mac", dict(quad, mac_clear=0, mac_mode=rp_map.MODE_ZERO, mac_sel=0), [0] * 8)
    program.add(1, 7, "rq", {"rq_en": 1, "rq_src": rp_map.RQ_SRC_CAP0, "rq_dst": 0,
                             "rq_mult": 1, "rq_shift": 4, "rq_relu": 0})
    program.add(1, 9, *rp_map.route("e", rp_map.SRC_C, 0))
    program.add(2, 10, *rp_map.route("e", rp_map.SRC_W))
    program.add(3, 11, *rp_map.route("e", rp_map.SRC_W))
    program.add(3, 12, *rp_map.route("e", rp_map.SRC_W))
    program.add_value("cells 0, 1", (0, "W"), [-1], [0])
    program.add_value("cells 8, 9", (0, "N"), [-1], [0])
    program.add_value("cells 10, 11", (1, "N"), [-1], [0])
    program.add_value("partial", (0, "cap0"), [0], [2, 3])
    program.add_value("partial low", (0, "ob1"), [2], [3])
    program.add_value("partial high", (0, "ob2"), [3], [4])
    program.add_value("partial low in W", (1, "W"), [3], [4])
    program.add_value("partial high in W", (1, "W"), [4], [5])
    program.add_value("partial low in C", (1, "C"), [4], [5])
    program.add_value("partial high in C", (1, "C"), [5], [6])
    program.add_value("partner", (1, "partner"), [5], [6])
    program.add_value("sum", (1, "cap0"), [0, 5, 6] if lost else [0, 6], [7])
    program.add_value("zero sums", (1, "cap1"), [0, 5] if lost else [0], [])
    program.add_value("latent", (1, "ob0"), [7], [9])
    program.add_value("latent in tile 2", (2, "W"), [9], [10])
    program.add_value("latent in tile 3", (3, "W"), [10], [11, 12])
    return program


@case
def simulator_partner_add_and_capture_send():
    network = rp_net.generate_dense64(2)
    rng = random.Random(21)
    for trial in range(6):
        weights = [rng.choice((-32, -17, 31)) for _ in range(6)]
        program = partner_program(weights)
        errors = rp_map.check(program)
        assert not errors, errors
        frames = [rp_net.random_cells(rng) for _ in range(4)]
        for cells, got in zip(frames, simulate(program, network, frames, seed=trial)):
            acts = rp_net.activations(network, cells)
            total = sum(a * w for a, w in zip([acts[8], acts[9], acts[0], acts[1], acts[10], acts[11]],
                                              weights))
            latent = rp_net.requantize(total, 1, 4, 0) & 0xFF
            assert got[0] == latent, (got[0:2], latent, total)


@case
def simulator_partner_add_lost_under_group_accumulate():
    network = rp_net.generate_dense64(2)
    weights = [-32, -32, -32, -32, 31, 31]
    program = partner_program(weights, lost=True)
    assert errors_with(rp_map.check(program), "partner add", "same cycle")
    rng = random.Random(22)
    frames = [rp_net.random_cells(rng) for _ in range(3)]
    for cells, got in zip(frames, simulate(program, network, frames)):
        acts = rp_net.activations(network, cells)
        own = 31 * (acts[10] + acts[11])
        assert got[0] == rp_net.requantize(own, 1, 4, 0) & 0xFF, (got[0], own)


@case
def simulator_requant_and_send_share_a_word():
    # A send and a requant byte landing on one word together: the requant byte wins its
    # half and the send fills the other.
    network = rp_net.generate_dense64(2)
    program = partner_program([31, 31, 31, 31, 31, 31])
    program.ops = [op for op in program.ops if not (op.tile == 1 and op.kind == "rq")]
    program.add(1, 7, "rq", {"rq_en": 1, "rq_src": rp_map.RQ_SRC_CAP0, "rq_dst": 1,
                             "rq_mult": 1, "rq_shift": 8, "rq_relu": 1})
    program.add(1, 8, "send", {"cap_send": 1, "cap_group": 0, "cap_high": 0, "cap_dst": 0})
    rng = random.Random(23)
    frames = [rp_net.random_cells(rng) for _ in range(3)]
    for cells, got in zip(frames, simulate(program, network, frames)):
        acts = rp_net.activations(network, cells)
        total = 31 * sum(acts[c] for c in (0, 1, 8, 9, 10, 11))
        assert got[0] == total & 0xFF and got[1] == rp_net.requantize(total, 1, 8, 1), (got[0:2], total)


@case
def simulator_reset_state_unknown():
    # A program that reads a capture it never cleared gives different latents from
    # different reset states.
    network = rp_net.generate_dense64(2)
    layer = network.layers[0]
    layer.mult[:2], layer.shift[:2], layer.relu[:2] = [1, 1], [16, 16], [0, 0]
    program = single_tile_program(network)
    next(op for op in program.ops if op.kind == "mac").fields["mac_clear"] = 0
    frames = [rp_net.random_cells(random.Random(24))]
    assert simulate(program, network, frames, seed=1) != simulate(program, network, frames, seed=2)


# STRUCTURED MAPPINGS

def check_mapping(network, program, frames, seed):
    errors = rp_map.check(program)
    assert not errors, errors[:5]
    rng = random.Random(seed)
    cells = [rp_net.random_cells(rng) for _ in range(frames)]
    latents = simulate(program, network, cells, seed)
    for frame, got in zip(cells, latents):
        expected = rp_net.latent_bytes(network, frame)
        assert got == expected, (got, expected)
    print(f"  {program.summary()}")


def check_dense64(ii, seed):
    network = rp_net.generate_dense64(seed)
    check_mapping(network, rp_map.map_network(network, ii), 10, seed + 100)


@case
def dense64_ii32_seed1():
    check_dense64(32, 1)


@case
def dense64_ii32_seed2():
    check_dense64(32, 2)


@case
def dense64_ii64_seed3():
    check_dense64(64, 3)


@case
def dense64_ii_too_short():
    network = rp_net.generate_dense64(4)
    try:
        rp_map.map_network(network, rp_structured.DENSE_EGRESS + 2)
    except rp_map.MappingError:
        return
    raise AssertionError("dense64 mapped with its egress step above II-3")


def check_local64(ii, seed, egress_time=None):
    network = rp_structured.generate_local64(seed)
    check_mapping(network, rp_map.map_network(network, ii, egress_time), 16, seed + 200)


@case
def local64_ii32():
    check_local64(32, 1)


@case
def local64_ii64():
    check_local64(64, 4)


@case
def local64_ii16():
    check_local64(16, 6)


@case
def local64_egress_too_early():
    network = rp_structured.generate_local64(2)
    try:
        rp_map.map_network(network, 32, rp_structured.EGRESS_STEP - 1)
    except rp_map.MappingError:
        return
    raise AssertionError("local64 mapped with its egress before the latents are ready")


@case
def local64_late_egress():
    check_local64(20, 5, egress_time=20)


@case
def held16_largest_egress():
    network = rp_held.generate_held16(3)
    check_mapping(network, rp_map.map_network(network, 16, rp_held.EGRESS_TIME), 24, 303)


# NETWORK CHANGE
# The local64_late network is mapped at II 32 with its egress one period later, so its frames
# stay two periods in flight as in its committed case, and dense64 keeps all of a frame in one
# period.

def case_network(name):
    return rp_net.read(os.path.join(gen_cases.CASES, f"{name}.net"))


def write_text(text, name):
    path = os.path.join(tempfile.mkdtemp(prefix="rp_map_"), name)
    with open(path, "w") as handle:
        handle.write(text)
    return path


def change_config(prologue, kernel, network, bank):
    text = rp_map.format_bank(prologue, kernel, network, bank, "test")
    return rp_arraysim.load_config(write_text(text, f"bank{bank}.cfg"))


def run_changes(first, changes, frames, seed):
    """Latents and expected latents of every frame across changes (boundary, config, network)."""
    program, network = first
    config = rp_arraysim.load_config(write_config(program, network, "first.cfg"))
    sim = rp_arraysim.ArraySim(config, seed)
    rng = random.Random(seed)
    cells = [rp_net.random_cells(rng) for _ in range(frames)]
    latents = sim.run(cells, [(boundary, config) for boundary, config, _ in changes])
    expected = []
    for frame, frame_cells in enumerate(cells):
        own = network
        for boundary, _, later in changes:
            if frame >= boundary:
                own = later
        expected.append(rp_net.latent_bytes(own, frame_cells))
    assert sim.capture_times == sorted(set(sim.capture_times)), sim.capture_times
    return latents, expected


def check_both_ways(old, old_net, new, new_net, counts, seed):
    forward = rp_map.network_change(old, new)
    back = rp_map.network_change(new, old)
    assert (forward.count, back.count) == counts, (forward.count, back.count)
    changes = [(5, change_config(forward, new, new_net, 1), new_net),
               (11, change_config(back, old, old_net, 0), old_net)]
    latents, expected = run_changes((old, old_net), changes, 17, seed)
    for frame, (got, want) in enumerate(zip(latents, expected)):
        assert got == want, (frame, got, want)
    print(f"  prologue of {forward.count} and {back.count} periods, 17 frames across both changes")


@case
def change_local64_late_dense64_both_ways():
    late_net, dense_net = case_network("local64_late"), case_network("dense64")
    late = rp_map.map_network(late_net, 32, 32)
    dense = rp_map.map_network(dense_net, 32)
    check_both_ways(late, late_net, dense, dense_net, (late.egress_periods, dense.egress_periods), 601)


@case
def change_local64_egress_both_ways():
    late_net, early_net = case_network("local64_late"), case_network("local64")
    late = rp_map.map_network(late_net, 32, 32)
    other = rp_map.map_network(early_net, 32, 40)
    check_both_ways(late, late_net, other, early_net, (1, 1), 602)


@case
def change_local64_ii16_to_held16():
    # The held16 frames stay seven periods, so its later stages run for frames of the old
    # network during the first kernel periods, and nothing of theirs may be captured.
    local_net, held_net = case_network("local64"), case_network("held16")
    local = rp_map.map_network(local_net, 16, 25)
    held = rp_map.map_network(held_net, 16, rp_held.EGRESS_TIME)
    prologue = rp_map.network_change(local, held)
    assert prologue.count == local.egress_periods
    changes = [(5, change_config(prologue, held, held_net, 1), held_net)]
    latents, expected = run_changes((local, local_net), changes, 14, 605)
    for frame, (got, want) in enumerate(zip(latents, expected)):
        assert got == want, (frame, got, want)


def refusal(action, what):
    """Message of the MappingError that action must raise."""
    try:
        action()
    except rp_map.MappingError as error:
        return str(error)
    raise AssertionError(what)


@case
def change_refused_on_crossbar_output():
    # The old egress leaves tile (0,2) eastwards at step 38 - 32 = 6, where the dense ring
    # drives the same output from RING_FIRST to the end of its rotation.
    late = rp_map.map_network(case_network("local64_late"), 32, 38)
    dense = rp_map.map_network(case_network("dense64"), 32)
    assert rp_structured.RING_FIRST <= 6 < rp_structured.RING_FIRST + rp_structured.RING_STEPS - 1
    text = refusal(lambda: rp_map.network_change(late, dense), "a change between colliding kernels was accepted")
    assert "tile 2 " in text and "step 6 " in text and "crossbar output e" in text, text
    print(f"  {text}")


def delayed_program(network, rq_delay, route_delay):
    """The single-tile program with its requants and its routes later."""
    program = single_tile_program(network)
    for op in program.ops:
        op.time += {"rq": rq_delay, "route_e": route_delay}.get(op.kind, 0)
    for value in program.values[2:4]:
        value.reads = [time + rq_delay for time in value.reads]
    value_named(program, "latent pair").writes = [2 + rq_delay, 3 + rq_delay]
    for value in program.values[4:]:
        value.reads = [time + route_delay for time in value.reads]
        if value.storage[1] == "W":
            value.writes = [time + route_delay for time in value.writes]
    program.egress_periods, program.egress_step = divmod(program.egress_time + route_delay, program.ii)
    return program


@case
def change_refused_on_output_buffer():
    # The old pair is in ob0 of tile 0 from step 12 to step 11 of the next period, and the
    # requantizer of the first new frame writes ob0 visible at step 4.
    network = rp_net.generate_dense64(2)
    old = delayed_program(network, 8, 38)
    new = delayed_program(network, 0, 8)
    for program in (old, new):
        assert not rp_map.check(program), rp_map.check(program)
    text = refusal(lambda: rp_map.network_change(old, new), "a change with ob0 booked twice was accepted")
    assert "tile 0 " in text and "step 4 " in text and "output buffer word 0" in text, text
    print(f"  {text}")


@case
def change_refused_when_frames_reorder():
    # Frames of held16 leave 109 cycles after entry and those of local64 25 cycles, so the
    # first new frames would overtake the last old ones.
    held = rp_map.map_network(rp_held.generate_held16(1), 16, rp_held.EGRESS_TIME)
    local = rp_map.map_network(case_network("local64"), 16, 25)
    text = refusal(lambda: rp_map.network_change(held, local), "a change that reorders frames was accepted")
    assert "reorders" in text, text


@case
def change_prologue_one_period_short():
    late_net, dense_net = case_network("local64_late"), case_network("dense64")
    late = rp_map.map_network(late_net, 32, 32)
    dense = rp_map.map_network(dense_net, 32)
    prologue = rp_map.network_change(late, dense)
    assert prologue.count == 1
    short = rp_map.Prologue(prologue.ii, prologue.periods[:-1])
    boundary = 5
    changes = [(boundary, change_config(short, dense, dense_net, 1), dense_net)]
    latents, expected = run_changes((late, late_net), changes, 9, 603)
    wrong = [frame for frame, (got, want) in enumerate(zip(latents, expected)) if got != want]
    assert wrong == [boundary - 1], wrong


def relay_program(network, ii=48):
    """The single-tile latents carried down column 0 and along row 3, leaving in period 2."""
    program = single_tile_program(network, ii)
    program.ops = [op for op in program.ops if op.kind != "route_e"]
    program.values = program.values[:4]
    program.egress_periods, program.egress_step = 2, 11
    program.egress_rows = (3,)
    hops = [(0, 40, "s", rp_map.SRC_C, (4, "N")), (4, 80, "s", rp_map.SRC_N, (8, "N")),
            (8, 100, "s", rp_map.SRC_N, (12, "N")), (12, 102, "e", rp_map.SRC_N, (13, "W")),
            (13, 104, "e", rp_map.SRC_W, (14, "W")), (14, 106, "e", rp_map.SRC_W, (15, "W"))]
    program.add_value("latent pair", (0, "ob0"), [2, 3], [40])
    for index, (tile, time, direction, source, storage) in enumerate(hops):
        program.add(tile, time, *rp_map.route(direction, source, 0 if source == rp_map.SRC_C else None))
        reads = [hops[index + 1][1]] if index + 1 < len(hops) else [107, 108]
        program.add_value(f"pair in {storage}", storage, [time], reads)
    for time in (107, 108):
        program.add(15, time, *rp_map.route("e", rp_map.SRC_W))
    return program


@case
def bank_does_not_fit():
    network, other = rp_net.generate_dense64(2), rp_net.generate_dense64(3)
    relay = relay_program(network)
    errors = rp_map.check(relay)
    assert not errors, errors
    cells = rp_net.random_cells(random.Random(604))
    latents = simulate(relay, network, [cells])
    assert latents[0][12:14] == single_tile_expected(network, cells), latents[0]

    # three periods of 48 entries overflow a bank, two of 64 fill it
    target = relay_program(other)
    prologue = rp_map.network_change(relay, target)
    assert prologue.count == 2
    text = refusal(lambda: rp_map.bank_image(prologue, target), "a bank of 144 entries was accepted")
    assert "144" in text and "128" in text, text
    late = rp_map.map_network(case_network("local64_late"), 64, 64)
    dense = rp_map.map_network(case_network("dense64"), 64)
    sched, _ = rp_map.bank_image(rp_map.network_change(late, dense), dense)
    assert len(sched[0]) == rp_map.BANK_WORDS


# SWAP CASES
# The committed swap cases of gen_swap_cases.py: the IDs chain every change to the kernel it
# leaves, the array simulator runs every change bit-exact, and the II 16 and II 64 cases sit at
# the limits of the prologue and the bank.

def swap_config(name):
    return rp_arraysim.load_config(os.path.join(gen_cases.CASES, f"{name}.cfg"))


@case
def swap_kernel_id():
    assert rp_map.crc8(b"123456789") == 0xF4
    starts = {kernel: swap_config(name) for name, kernel in gen_swap_cases.STARTS}
    changes = {name: swap_config(name) for name, _, _, _ in gen_swap_cases.CHANGES}
    ids = {config.kernel_id for config in list(starts.values()) + list(changes.values())}
    assert 0 not in ids, ids
    assert len(ids) == len(gen_swap_cases.KERNELS), ids
    kernel_of = {kernel: config.kernel_id for kernel, config in starts.items()}
    for name, old, new, _ in gen_swap_cases.CHANGES:
        kernel_of.setdefault(new, changes[name].kernel_id)
    for name, old, new, bank in gen_swap_cases.CHANGES:
        config = changes[name]
        assert config.source_id == kernel_of[old], (name, config.source_id, kernel_of[old])
        assert config.kernel_id == kernel_of[new], (name, config.kernel_id, kernel_of[new])
        assert config.bank == bank, (name, config.bank)
    for config in starts.values():
        assert config.prologue == 0 and config.source_id == 0 and config.bank == 0
    print(f"  kernel IDs {sorted(kernel_of.items())}")


@case
def swap_cases_match_generator():
    files, _, _ = gen_swap_cases.case_texts()
    for name, text in files.items():
        with open(os.path.join(gen_cases.CASES, name)) as handle:
            assert handle.read() == text, f"{name} differs from what gen_swap_cases.py writes"
    print(f"  {len(files)} files")


def swap_run(start, changes, frames, seed):
    """Latents and expected latents across changes (boundary, case name, network name)."""
    first = swap_config(start)
    sim = rp_arraysim.ArraySim(first, seed)
    rng = random.Random(seed)
    cells = [rp_net.random_cells(rng) for _ in range(frames)]
    # The simulator takes the gain table of each frame's configuration, and the block has one
    # table, so every change here carries the table of the start.
    configs = []
    for boundary, name, _ in changes:
        config = swap_config(name)
        config.gain = list(first.gain)
        configs.append((boundary, config))
    latents = sim.run(cells, configs)
    network = case_network(rp_net_name_of(start))
    expected = []
    for frame, frame_cells in enumerate(cells):
        own = network
        for boundary, _, net_name in changes:
            if frame >= boundary:
                own = case_network(net_name)
        # one gain table serves both banks, so every frame takes the start network's front end
        own = rp_net.Network(network.gain, network.mask, own.layers)
        expected.append(rp_net.latent_bytes(own, frame_cells))
    assert sim.capture_times == sorted(set(sim.capture_times)), sim.capture_times
    return latents, expected


def rp_net_name_of(case_name):
    with open(os.path.join(gen_cases.CASES, f"{case_name}.cfg")) as handle:
        return handle.readline().split("/")[-1].strip()[:-len(".net")]


@case
def swap_changes_bit_exact():
    runs = (("swap_refnet_w1_start", [(5, "swap_refnet_w2_bank1", "refnet_w2"),
                                      (11, "swap_refnet_w1_bank0", "refnet")], 17, 701),
            ("swap_signed_start", [(5, "swap_signed_refnet_bank1", "refnet")], 12, 702),
            ("swap_held_w1_start", [(5, "swap_held_w2_bank1", "held16_w2")], 20, 703),
            ("swap_late64_start", [(5, "swap_dense64_bank1", "dense64")], 12, 704))
    for start, changes, frames, seed in runs:
        latents, expected = swap_run(start, changes, frames, seed)
        for frame, (got, want) in enumerate(zip(latents, expected)):
            assert got == want, (start, frame, got, want)
        print(f"  {start}: {frames} frames across {len(changes)} change(s)")


@case
def swap_case_limits():
    held, held_shadow = swap_config("swap_held_w1_start"), swap_config("swap_held_w2_bank1")
    assert held.ii == 16 and held.egress_periods >= 4, (held.ii, held.egress_periods)
    assert held_shadow.prologue >= held.egress_periods
    assert (held_shadow.prologue + 1) * held.ii <= rp_map.BANK_WORDS
    late, dense = swap_config("swap_late64_start"), swap_config("swap_dense64_bank1")
    assert late.ii == 64 and dense.prologue == late.egress_periods == 1
    assert (dense.prologue + 1) * dense.ii == rp_map.BANK_WORDS
    signed, refnet = swap_config("swap_signed_start"), swap_config("swap_signed_refnet_bank1")
    assert signed.latent_signed == 1 and refnet.latent_signed == 0
    assert signed.link_pair != refnet.link_pair and signed.egress_time != refnet.egress_time


# COMMITTED CASES

def check_cases(names):
    for entry in gen_cases.CASE_LIST:
        if entry[0] not in names:
            continue
        net_text, cfg_text, program = gen_cases.case_texts(*entry)
        for path, text in ((f"{entry[1]}.net", net_text), (f"{entry[0]}.cfg", cfg_text)):
            with open(os.path.join(gen_cases.CASES, path)) as handle:
                assert handle.read() == text, f"{path} differs from what gen_cases.py writes"
        print(f"  {entry[0]}: {program.summary()}")


@case
def cases_match_generator():
    check_cases(("local64", "local64_late", "held_ii16", "dense64"))


# REFERENCE NETWORK
# A scheduler solve takes minutes, so these check the committed images, which the scheduler
# checked with the booking checker when it wrote them: the array simulator must reproduce the
# reference latents on overlapping frames, and the image must meet the targets. "make
# schedules" solves again and compares.

REFNET_LATENCY_MAX = 80
REFNET_EGRESS_MAX = 69
REFNET_UTILIZATION_MIN = 0.75
LATENCY_AFTER_EGRESS = 11


def check_committed_refnet(name, ii, frames=16):
    network = rp_net.read(os.path.join(gen_cases.CASES, "refnet.net"))
    config = rp_arraysim.load_config(os.path.join(gen_cases.CASES, f"{name}.cfg"))
    assert config.ii == ii, f"{name}.cfg has II {config.ii}, not {ii}"
    for seed in (1, 2):
        rng = random.Random(seed + 500)
        cells = [rp_net.random_cells(rng) for _ in range(frames)]
        latents = rp_arraysim.ArraySim(config, seed).run(cells)
        for number, (frame, got) in enumerate(zip(cells, latents)):
            expected = rp_net.latent_bytes(network, frame)
            assert got == expected, (name, seed, number, got, expected)
    latency = config.egress_time + LATENCY_AFTER_EGRESS
    utilization = rp_map.network_macs(network) / (rp_map.LANES * rp_map.TILES * ii)
    print(f"  {name}: II {ii}, egress {config.egress_time}, latency {latency} cycles, "
          f"utilization {100 * utilization:.1f} %")
    return latency, utilization


@case
def refnet_ii64():
    latency, _ = check_committed_refnet("refnet_ii64", 64)
    assert latency <= REFNET_LATENCY_MAX, latency


@case
def refnet_ii48():
    latency, _ = check_committed_refnet("refnet_ii48", 48)
    assert latency <= REFNET_LATENCY_MAX, latency


@case
def refnet_ii32_targets():
    latency, utilization = check_committed_refnet("refnet", 32)
    config = rp_arraysim.load_config(os.path.join(gen_cases.CASES, "refnet.cfg"))
    assert config.egress_time <= REFNET_EGRESS_MAX, config.egress_time
    assert latency <= REFNET_LATENCY_MAX, latency
    assert utilization >= REFNET_UTILIZATION_MIN, utilization


def selected(name, patterns):
    """Plain names select cases by prefix; names starting with '-' leave cases out."""
    include = [p for p in patterns if not p.startswith("-")]
    exclude = [p[1:] for p in patterns if p.startswith("-")]
    if any(name.startswith(p) for p in exclude):
        return False
    return not include or any(name.startswith(p) for p in include)


def main():
    passed = failed = 0
    for function in RESULTS:
        if not selected(function.__name__, sys.argv[1:]):
            continue
        try:
            function()
        except Exception:
            failed += 1
            print(f"FAIL {function.__name__}")
            traceback.print_exc(limit=2)
        else:
            passed += 1
            print(f"pass {function.__name__}")
    print(f"{passed} passed, {failed} failed")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
