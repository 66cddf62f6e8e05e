#!/usr/bin/env python3
import os
import random
import sys
import tempfile
import traceback

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import rp_arraysim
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
    program = Program(ii, 0, 13)
    weights = [layer.weight(o, c) for o in (0, 1) for c in (8, 9, 0, 1)]
    program.add(0, 0, "mac", {"mac_en": 1, "mac_bank": 0, "mac_clear": 1,
                              "mac_mode": rp_map.MODE_QUAD,
                              "mac_sel": rp_map.QUAD_PAIRS.index(("N", "W"))}, weights, useful=8)
    for lane, time in enumerate(range(2, 6)):
        program.add(0, time, "red", {"red_op": rp_map.RED_LOAD if lane == 0 else rp_map.RED_ADD,
                                     "red_bank": 0, "red_lane": lane})
    for output, time, source in ((0, 6, rp_map.RQ_SRC_CAP0), (1, 7, rp_map.RQ_SRC_CAP1)):
        program.add(0, time, "rq", {"rq_en": 1, "rq_src": source, "rq_mult": layer.mult[output],
                                    "rq_shift": layer.shift[output], "rq_relu": layer.relu[output]})
    program.add(0, 8, "fwd", {"fwd_op": rp_map.FWD_RQ_LO})
    program.add(0, 9, "fwd", {"fwd_op": rp_map.FWD_RQ_HI})
    program.add(0, 10, "route_e", {"route_e": rp_map.SRC_C})
    program.add(1, 11, "route_e", {"route_e": rp_map.SRC_W})
    program.add(2, 12, "route_e", {"route_e": rp_map.SRC_W})
    program.add(3, 13, "route_e", {"route_e": rp_map.SRC_W})
    program.add(3, 14, "route_e", {"route_e": rp_map.SRC_W})
    program.add_value("cells 0, 1", (0, "W"), [-1], [0])
    program.add_value("cells 8, 9", (0, "N"), [-1], [0])
    program.add_value("bank A", (0, "bank0"), [0], [2, 3, 4, 5])
    program.add_value("capture 0", (0, "cap0"), [2, 3, 4, 5], [6])
    program.add_value("capture 1", (0, "cap1"), [2, 3, 4, 5], [7])
    program.add_value("latent 0", (0, "rq"), [6], [8])
    program.add_value("latent 1", (0, "rq"), [7], [9])
    program.add_value("latent pair", (0, "out"), [8, 9], [10])
    program.add_value("pair in tile 1", (1, "W"), [10], [11])
    program.add_value("pair in tile 2", (2, "W"), [11], [12])
    program.add_value("pair in tile 3", (3, "W"), [12], [13, 14])
    return program


def write_config(program, network, name):
    folder = tempfile.mkdtemp(prefix="rp_map_")
    path = os.path.join(folder, name)
    with open(path, "w") as handle:
        handle.write(rp_map.format_config(program, network, "test"))
    return path


def simulate(program, network, frames):
    path = write_config(program, network, "case.cfg")
    return rp_arraysim.ArraySim(rp_arraysim.load_config(path)).run(frames)


# TESTS

@case
def secded_round_trip():
    rng = random.Random(3)
    for width in (57, 48, 144):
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
def checker_accepts_single_tile():
    program = single_tile_program(rp_net.generate_dense64(2))
    errors = rp_map.check(program)
    assert not errors, errors


@case
def simulator_single_tile_overlapping_frames():
    network = rp_net.generate_dense64(2)
    network.layers[0].mult[:2] = [rp_net.MULT_MAX, rp_net.MULT_MAX]
    network.layers[0].shift[:2] = [12, 12]
    program = single_tile_program(network)
    rng = random.Random(11)
    frames = [rp_net.random_cells(rng) for _ in range(12)]
    latents = simulate(program, network, frames)
    layer = network.layers[0]
    for cells, got in zip(frames, latents):
        acts = rp_net.activations(network, cells)
        expected = []
        for output in (0, 1):
            acc = sum(acts[c] * layer.weight(output, c) for c in (8, 9, 0, 1))
            expected.append(rp_net.requantize(acc, layer.mult[output], layer.shift[output], 1))
        assert got[0:4] == expected + expected, (got[0:4], expected)
        assert all(v is None for v in got[4:])


@case
def checker_refuses_double_crossbar_output():
    program = single_tile_program(rp_net.generate_dense64(2))
    program.add(0, 10 + program.ii, "route_e", {"route_e": rp_map.SRC_N})
    assert any("booked twice" in e for e in rp_map.check(program))


@case
def checker_refuses_reserved_step():
    program = single_tile_program(rp_net.generate_dense64(2))
    program.add(5, program.ii - 1, "route_s", {"route_s": rp_map.SRC_W})
    assert any("reserved" in e for e in rp_map.check(program))


@case
def checker_refuses_bank_cleared_before_read():
    program = single_tile_program(rp_net.generate_dense64(2))
    late = program.ii
    for op in program.ops:
        if op.tile == 0 and op.time >= 2:
            op.time += late
    for value in program.values:
        if value.storage[0] == 0 and value.storage[1] not in ("W", "N"):
            value.writes = [t + late if t >= 2 else t for t in value.writes]
            value.reads = [t + late for t in value.reads]
    errors = rp_map.check(program)
    assert any("bank A" in e and "longer than II" in e for e in errors), errors


@case
def checker_refuses_capture_overwritten_before_partner_send():
    program = single_tile_program(rp_net.generate_dense64(2))
    program.add(0, 11, "fwd", {"fwd_op": rp_map.FWD_CAP[(0, "lo")]})
    for value in program.values:
        if value.name == "capture 0":
            value.add_read(11)
    program.add(0, 9, "red", {"red_op": rp_map.RED_LOAD, "red_bank": 1, "red_lane": 0})
    errors = rp_map.check(program)
    assert any("capture 0" in e and "overwrites" in e for e in errors), errors


@case
def checker_refuses_register_overwritten():
    program = single_tile_program(rp_net.generate_dense64(2))
    program.add(0, 11, "route_e", {"route_e": rp_map.SRC_S})
    held = next(value for value in program.values if value.name == "pair in tile 1")
    held.reads = [13]
    errors = rp_map.check(program)
    assert any("overwrites" in e for e in errors), errors


def check_dense64(ii, seed):
    network = rp_net.generate_dense64(seed)
    program = rp_map.map_network(network, ii)
    errors = rp_map.check(program)
    assert not errors, errors[:5]
    rng = random.Random(seed + 100)
    frames = [rp_net.random_cells(rng) for _ in range(10)]
    latents = simulate(program, network, frames)
    for cells, got in zip(frames, latents):
        assert got == rp_net.latent_bytes(network, cells), (got, rp_net.latent_bytes(network, cells))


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
def local64_ii32():
    check_local64(32, 1)


@case
def local64_ii64():
    check_local64(64, 4)


@case
def local64_ii_too_short():
    network = rp_structured.generate_local64(2)
    try:
        rp_map.map_network(network, 16)
    except rp_map.MappingError:
        return
    raise AssertionError("II 16 mapped although the egress needs step 18")


@case
def local64_late_egress():
    check_local64(20, 5, egress_time=20)


def check_local64(ii, seed, egress_time=rp_structured.EGRESS_STEP):
    network = rp_structured.generate_local64(seed)
    program = rp_structured.map_local64(network, ii, egress_time)
    errors = rp_map.check(program)
    assert not errors, errors[:5]
    rng = random.Random(seed + 200)
    frames = [rp_net.random_cells(rng) for _ in range(16)]
    latents = simulate(program, network, frames)
    for cells, got in zip(frames, latents):
        assert got == rp_net.latent_bytes(network, cells), (got, rp_net.latent_bytes(network, cells))


REFNET_LATENCY_MAX = 80
REFNET_UTILIZATION_MIN = 0.75


def check_refnet(ii, seed, frames=16):
    network = rp_net.generate_refnet(seed)
    program = rp_map.map_network(network, ii)
    errors = rp_map.check(program)
    assert not errors, errors[:5]
    rng = random.Random(seed + 300)
    cells = [rp_net.random_cells(rng) for _ in range(frames)]
    latents = simulate(program, network, cells)
    for frame, got in zip(cells, latents):
        assert got == rp_net.latent_bytes(network, frame), (got, rp_net.latent_bytes(network, frame))
    print(f"  refnet II {ii}: latency {program.latency()} cycles, "
          f"MAC utilization {100 * program.utilization():.1f} %")
    return program


@case
def refnet_ii64():
    check_refnet(64, 1)


@case
def refnet_ii64_seed2():
    check_refnet(64, 2)


@case
def refnet_ii32_targets():
    program = check_refnet(32, 1)
    assert program.latency() <= REFNET_LATENCY_MAX, program.latency()
    assert program.utilization() >= REFNET_UTILIZATION_MIN, program.utilization()


@case
def refnet_lifetime_refused():
    network = rp_net.generate_refnet(1)
    program = rp_map.map_network(network, 64)
    bank = next(value for value in program.values if value.name.startswith("dense bank"))
    bank.reads = [time + program.ii for time in bank.reads]
    errors = rp_map.check(program)
    assert any("dense bank" in e for e in errors), errors[:5]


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
