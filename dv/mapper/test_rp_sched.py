#!/usr/bin/env python3
import os
import random
import re
import sys
import tempfile
import traceback

sys.path.insert(0, os.path.dirname(os.path.abspath(__file__)))

import gen_cases
import rp_arraysim
import rp_map
import rp_net
import rp_sched
import rp_template

RESULTS = []
REFNET_NET = os.path.join(gen_cases.CASES, "refnet.net")
EGRESS_LIMIT = 69
UTILIZATION_MIN = 0.75


class Skip(Exception):
    pass


def case(function):
    RESULTS.append(function)
    return function


# MODEL PIECES

@case
def conv_taps_skip_padding():
    counts = [len(rp_sched.conv_taps(oy, ox)) for oy in range(4) for ox in range(4)]
    assert counts[0] == 4 and counts.count(6) == 6 and counts.count(9) == 9, counts
    for oy in range(4):
        for ox in range(4):
            for ky, kx, link, word, byte in rp_sched.conv_taps(oy, ox):
                cell = rp_map.link_cells(link, word)[byte]
                assert divmod(cell, 8) == (2 * oy - 1 + ky, 2 * ox - 1 + kx)


@case
def every_register_has_one_writer():
    for tile in range(rp_map.TILES):
        for output in rp_sched.OUTPUTS:
            dest = rp_sched.target(tile, output)
            if dest is not None:
                assert rp_sched.writer(*dest) == (tile, output), (tile, output)
    for link in range(rp_map.LINKS):
        assert rp_sched.writer(*rp_map.edge_register(link)) == ("link", link)


@case
def rings_are_cycles_of_neighbours():
    for ring in rp_sched.RINGS:
        assert len(set(ring)) == 8
        for i, tile in enumerate(ring):
            rp_sched.side(rp_map.tile_id(*tile), rp_map.tile_id(*ring[(i + 1) % 8]))


@case
def rounds_pause_over_reserved_step():
    network = rp_net.read(REFNET_NET)
    scheduler = rp_sched.Scheduler(network, 32)
    assert scheduler.round_times(10) == [10, 11, 12, 13, 14]
    assert scheduler.round_times(29) == [29, 30, 32, 33, 34]


@case
def relaxation_leads_full_model():
    network = rp_net.read(REFNET_NET)
    core = rp_sched.Scheduler(network, 64)
    core.build(core_only=True)
    full = rp_sched.Scheduler(network, 64)
    full.build()
    head = [variable.name for variable in core.model.Proto().variables]
    names = [variable.name for variable in full.model.Proto().variables][:len(head)]
    assert names == head, "a relaxation's values would not hint the full model"
    split = rp_sched.Scheduler(network, 64)
    split.build(split=True)

    # Buffer busy flags carry the id() of their choice in the name, which changes per build.
    def stable(model):
        return [re.sub(r"\.\d{6,}@", "@", variable.name) for variable in model.Proto().variables]

    assert stable(split.model) == stable(full.model), "a split solution would not hint the full model"
    kinds = core.head_choices()
    assert len(kinds["tap"]) == sum(len(rp_sched.conv_taps(oy, ox)) for oy in range(4) for ox in range(4))
    assert len(kinds["ring"]) == 2 * rp_sched.ROUNDS and not kinds["delay"]


@case
def tail_bound_counts_reserved_step():
    network = rp_net.read(REFNET_NET)
    scheduler = rp_sched.Scheduler(network, 32)
    # Ring A ending at 56: sends 58 to 61, routes 62, 64, 65, 66 (63 is reserved), add 67,
    # requant 68, departure 70. One step later the path meets the reserved step at the end.
    assert scheduler.earliest_egress(0, 52) == 70
    assert scheduler.earliest_egress(0, 53) == 71
    # Ring B ending at 62 holds the link from (0,2) to (0,3) until 61, so the partials of
    # (0,0) cross at 62, 64, 65 and 66.
    assert scheduler.earliest_egress(1, 58) == 71
    assert scheduler.earliest_egress(1, 57) == 70


# RING TEMPLATE

@case
def template_cells_match_links():
    for oy in range(4):
        for ox in range(4):
            cells = rp_template.conv_cells(oy, ox)
            assert len(cells) == len(rp_sched.conv_taps(oy, ox))
            for ky, kx, word, pair, byte in cells:
                cell = rp_map.link_cells(0, word, pair)[byte]
                assert divmod(cell, 8) == (2 * oy - 1 + ky, 2 * ox - 1 + kx)


@case
def template_tail_offsets():
    network = rp_net.read(REFNET_NET)
    scheduler = rp_template.TemplateScheduler(network, 32, ring_start=(26, 26))
    assert [scheduler.round_start(0, q) for q in range(rp_sched.ROUNDS)] == [26, 30, 35, 39]
    assert scheduler.ring_last_mac(0) == 43 and scheduler.tap_last(5) == 21
    scheduler.plan_tail()
    assert scheduler.egress_time == 56, scheduler.egress_time
    # Sends of (r,0) from 45, four hops to the C register of (r,3), partner ops 50 to 53,
    # requants at 52 and 54, so the latent word is visible at 56.
    assert scheduler.tail_requants[rp_map.tile_id(0, 3)] == [52, 54]
    late = rp_template.TemplateScheduler(network, 32, ring_start=(44, 44))
    try:
        late.plan_tail()
    except rp_template.TemplateError:
        return
    raise AssertionError("a tail past the egress bound was accepted")


@case
def template_needs_pair_select():
    # With every link at its reset pair no N link carries pairs 0 to 3, so the II 32 template
    # has no input for the even rows.
    network = rp_net.read(REFNET_NET)
    candidates = {link: [] if pair is None else [rp_map.reset_pair(link)]
                  for link, pair in enumerate(gen_cases.TEMPLATE_PAIRS)}
    scheduler = rp_template.TemplateScheduler(network, 32, candidates=candidates)
    try:
        scheduler.solve(seconds=60.0, workers=1, seed=1, work=50.0)
    except rp_template.TemplateError:
        return
    assert scheduler.status == "INFEASIBLE", scheduler.status


@case
def template_repeats_committed_image():
    entry = next(case for case in gen_cases.CASE_LIST if case[0] == "refnet")
    _, cfg_text, program = gen_cases.case_texts(*entry)
    with open(os.path.join(gen_cases.CASES, "refnet.cfg")) as handle:
        assert handle.read() == cfg_text, "refnet.cfg differs from a fresh template solve"
    print(f"  {program.summary()}, CP-SAT {program.solve_status}, stages "
          + ", ".join(f"{stage} {seconds:.1f} s" for stage, seconds in program.stage_seconds.items()))


# COMMITTED CASES
# The committed images come from rp_sched and rp_template through gen_cases.py. CI runs them
# on the array simulator against the reference; re-solving with the full scheduler is left to
# the solve cases below.

def load_case(name):
    path = os.path.join(gen_cases.CASES, f"{name}.cfg")
    return rp_arraysim.load_config(path)


def run_case(name, ii, frames=12, seed=11):
    network = rp_net.read(REFNET_NET)
    config = load_case(name)
    assert config.ii == ii, config.ii
    rng = random.Random(seed)
    cells = [rp_net.random_cells(rng) for _ in range(frames)]
    latents = rp_arraysim.ArraySim(config, seed).run(cells)
    for number, (frame, got) in enumerate(zip(cells, latents)):
        assert got == rp_net.latent_bytes(network, frame), f"{name} frame {number} differs"
    return config


def reserved_step_idle(config):
    for tile in range(rp_map.TILES):
        assert config.sched[tile][config.ii - 1] == 0, f"tile {tile} has a word in the reserved step"


@case
def refnet_ii32_case_on_simulator():
    config = run_case("refnet", 32)
    reserved_step_idle(config)
    assert config.egress_time <= EGRESS_LIMIT, config.egress_time


@case
def refnet_ii32_reads_only_vertical_links():
    config = load_case("refnet")
    unread = {(rp_map.tile_id(r, 0), "W") for r in range(rp_map.ROWS)}
    unread |= {(rp_map.tile_id(r, rp_map.COLS - 1), "E") for r in range(rp_map.ROWS)}
    for tile in range(rp_map.TILES):
        for step in range(config.ii):
            fields = rp_map.unpack_fields(config.sched[tile][step])
            registers = {rp_map.REG_OF_SOURCE[fields[kind]] for kind in rp_map.ROUTE_KINDS
                         if fields[kind] in rp_map.REG_OF_SOURCE}
            if fields["mac_en"]:
                registers |= set(rp_map.mac_lane_registers(fields)) - {None}
            for register in registers:
                assert (tile, register) not in unread, (tile, register, step)


@case
def refnet_ii64_case_on_simulator():
    reserved_step_idle(run_case("refnet_ii64", 64))


# SOLVES
# A full solve takes minutes, so these run only with RP_SCHED_SOLVE=1 (outside CI).

def require_solve():
    if os.environ.get("RP_SCHED_SOLVE") != "1":
        raise Skip("a full solve takes minutes; set RP_SCHED_SOLVE=1 to run it")


def simulate_image(path, network, frames=16, seeds=(3, 7)):
    config = rp_arraysim.load_config(path)
    for seed in seeds:
        rng = random.Random(seed)
        cells = [rp_net.random_cells(rng) for _ in range(frames)]
        latents = rp_arraysim.ArraySim(config, seed).run(cells)
        assert len(latents) == frames, f"{len(latents)} of {frames} frames came out"
        for number, (frame, got) in enumerate(zip(cells, latents)):
            assert got == rp_net.latent_bytes(network, frame), f"seed {seed} frame {number} differs"
    return config


def check_program(program, network):
    errors = rp_map.check(program)
    assert not errors, errors[:5]
    text = rp_map.format_config(program, network, "dv/tests/cases/refnet.net")
    path = os.path.join(tempfile.mkdtemp(prefix="rp_sched_"), f"refnet_ii{program.ii}.cfg")
    with open(path, "w") as handle:
        handle.write(text)
    simulate_image(path, network)
    return text


@case
def solved_image_on_simulator():
    path = os.environ.get("RP_SCHED_IMAGE")
    if not path:
        raise Skip("set RP_SCHED_IMAGE to a configuration image written by rp_sched")
    config = simulate_image(path, rp_net.read(REFNET_NET))
    reserved_step_idle(config)
    if config.ii == 32:
        assert config.egress_time <= EGRESS_LIMIT, config.egress_time


@case
def refnet_ii32_solve():
    require_solve()
    network = rp_net.read(REFNET_NET)
    entry = next(case for case in gen_cases.CASE_LIST if case[0] == "refnet")
    program = rp_map.map_network(network, 32, None, **entry[7])
    check_program(program, network)
    assert program.egress_time <= EGRESS_LIMIT, program.egress_time
    assert program.utilization() >= UTILIZATION_MIN, program.utilization()
    print(f"  {program.summary()}")


@case
def refnet_ii64_solve():
    require_solve()
    network = rp_net.read(REFNET_NET)
    check_program(rp_map.map_network(network, 64), network)


def selected(name, patterns):
    include = [p for p in patterns if not p.startswith("-")]
    exclude = [p[1:] for p in patterns if p.startswith("-")]
    if any(name.startswith(p) for p in exclude):
        return False
    return not include or any(name.startswith(p) for p in include)


def main():
    passed = failed = skipped = 0
    for function in RESULTS:
        if not selected(function.__name__, sys.argv[1:]):
            continue
        try:
            function()
        except Skip as reason:
            skipped += 1
            print(f"skip {function.__name__}: {reason}")
        except Exception:
            failed += 1
            print(f"FAIL {function.__name__}")
            traceback.print_exc(limit=2)
        else:
            passed += 1
            print(f"pass {function.__name__}")
    print(f"{passed} passed, {failed} failed, {skipped} skipped")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
