# Seeded random scan streams at the top: configuration changes, faults, tester recovery and TAP writes
import os
import random

import cocotb
import pytest
from cocotb_tools.runner import get_results

import fr_runner
from fr_jtag import SEG_HOST, FrJtag, field
from fr_pads import SCAN_MEM_LIST, ScanBench, to_int
from fr_scan_stimulus import x_free_masks
from fr_scan_stress import (
    HOST_FORCE_UNCONFIGURED, HOST_PENDING, HOST_UNCONFIGURED, Stress, discard_item, make_plan)
from model.fr_scan_model import (
    DROP_HDR_CRC, DROP_UNCONFIGURED, FLAG_CAPTURE, FLAG_DISCARD, FLUSH, MASK, PATTERN, ST_UNCONFIGURED, STATUS,
    NodeConfig, compare, header, normal, packet)

# seeds per ring size, and the pattern sets each seed runs
SEEDS = {2: (1, 2, 3, 4, 5, 6), 16: (1, 2, 3)}
EPISODES = {2: 40, 16: 10}

# Least per seed at the set counts above, scaled for other counts: corrupted compare PATTERNs that reach
# an unknown response bit, and resync skips of an alias by its length. More than half of the corrupted
# compare PATTERNs must reach one.
FLOORS = {2: (4, 60), 16: (1, 10)}

# (nodes, seed) pairs that fail on the current design, with the reason
KNOWN_FAILURES = {}


@cocotb.test()
async def test_stress(dut):
    seed = int(os.environ.get("FR_STRESS_SEED", "1"))
    episodes = int(os.environ.get("FR_STRESS_EPISODES", "4"))
    stress = Stress(dut, seed, episodes)
    await stress.run()
    nodes = stress.bench.num_nodes
    corrupted, reached, skips = stress.figures()
    least_reached, least_skips = (floor * episodes // EPISODES[nodes] for floor in FLOORS[nodes])
    assert reached >= least_reached and 2 * reached > corrupted, \
        f"stimulus: {reached} of {corrupted} corrupted compare PATTERNs reach an unknown response bit, " \
        f"at least {least_reached} and more than half expected"
    assert skips >= least_skips, \
        f"stimulus: {skips} resync skips of an alias by its length, at least {least_skips} expected"


@cocotb.test()
async def test_hunt_hides_lost_header(dut):
    """A lone STATUS header with flags set (a format error) starts a hunt, and the header of the compare
    PATTERN right behind it arrives with a bad CRC-8. The hunt counts that word as a header CRC drop and
    the head goes unconfigured and into resync, so the PATTERNs behind it are dropped and counted, none
    commits against chains that the lost one never loaded, and the returned trailers read UNCONFIGURED.
    The tester recovers CONFIG first, and a good core ends with no sticky fail."""
    bench = ScanBench(dut, seed=5)
    await bench.start()
    rng = random.Random(5)
    model = bench.model
    configs = [compare(4, 1, 16, warmup=1)] + [compare(6, 0, 17)] * (bench.num_nodes - 1)
    plan = make_plan(model, rng, configs, 5, True, fail_chance=0.0)
    for item in [plan.config, plan.mask] + plan.patterns[:2]:
        bench.submit(item.words)
    counters = list(model.counters)
    lost = list(plan.patterns[2].words)
    lost[0] ^= 1 << 20
    bench.submit([header(STATUS, 1, 3)] + lost)
    for item in plan.patterns[3:] + [plan.flush]:
        bench.submit(item.words)
    probe = bench.submit(packet(STATUS, 0, [0] * bench.num_nodes))[0]
    problems = []
    if model.counters[DROP_HDR_CRC] != counters[DROP_HDR_CRC] + 1 or not probe.status & ST_UNCONFIGURED:
        problems.append(f"model: the lost header in the hunt leaves counters {model.counters} and trailer status "
                        f"{probe.status:02x}")
    # pattern 2 is missing: CONFIG, pattern 0 with discard-unload, MASK, then 1 onwards
    for item in [plan.config, discard_item(plan, 0, 2), plan.mask] + plan.patterns[1:] + [plan.flush]:
        bench.submit(item.words)
    returned = bench.submit(packet(STATUS, 0, [0] * bench.num_nodes))[0]
    await bench.quiet()
    bench.check_cores()
    bench.check_timing()
    fails = [n for n in range(bench.num_nodes) if returned.words[1 + n] >> 31]
    dut._log.info(f"drop counters {model.counters}, model fails {fails}, sts_scan_fail {to_int(dut.sts_scan_fail)}")
    if int(dut.sts_scan_fail.value) != 0 or fails:
        problems.append(f"a good core ends with a sticky fail (nodes {fails}) after a header lost inside a hunt")
    assert not problems, "\n  ".join(problems)


@cocotb.test()
async def test_hunt_drops_alias(dut):
    """Payload words that read as MASK, PATTERN and FLUSH headers with a good CRC-8 meet a hunt: after a
    lost header (the head is unconfigured, so each alias is counted and dropped as one word), after a
    format error with the next payload word an alias (the head is still configured and drops it for its
    length), and after a format error behind a payload word with a bad CRC-8. The tester's recovery
    CONFIG behind each one must be taken, and the stream returns as the model gives it."""
    bench = ScanBench(dut, seed=8)
    await bench.start()
    rng = random.Random(8)
    model = bench.model
    configs = [normal(8, 20, 1), normal(8, 20, 0)] + [NodeConfig()] * (bench.num_nodes - 2)
    problems = []
    aliases = [header(MASK, 0, 40), header(PATTERN, FLAG_CAPTURE, 0xFFF0), header(FLUSH, 0, 3)]
    # header CRC and unconfigured drops of each case, worked from the specification
    want = [[1, 1], [1, 0], [1, 1]]
    for case, (start, place) in enumerate([("header_crc", 3), ("format", 1), ("format", 4)]):
        plan = make_plan(model, rng, configs, 2, False, fail_chance=0.0)
        for item in [plan.config, plan.mask, plan.patterns[0]]:
            bench.submit(item.words)
        lost = list(plan.patterns[1].words)
        lost[0] = lost[0] ^ 1 << 17 if start == "header_crc" else header(PATTERN, 8, len(lost) - 2)
        lost[place] = aliases[case]
        counters = list(model.counters)
        bench.submit(lost)
        dropped = [model.counters[cause] - counters[cause] for cause in (DROP_HDR_CRC, DROP_UNCONFIGURED)]
        if dropped != want[case]:
            problems.append(f"model, case {case}: header CRC and unconfigured drops {dropped}, expected {want[case]}")
        returned = bench.submit(plan.config.words)
        if len(returned) != 1:
            problems.append(f"model, case {case}: the recovery CONFIG behind an alias is not returned")
        dut._log.info(f"case {case}: alias {aliases[case]:08x} at word {place} after {start}: header CRC and "
                      f"unconfigured drops {dropped}")
        for item in [plan.mask] + plan.patterns + [plan.flush]:
            bench.submit(item.words)
    bench.submit(packet(STATUS, 0, [0] * bench.num_nodes))
    await bench.quiet()
    bench.check_cores()
    bench.check_timing()
    assert not problems, "\n  ".join(problems)


@cocotb.test()
async def test_force_unconfigured_at_trailer(dut):
    """A FORCE_UNCONFIGURED shifted in while a MASK waits on the pads, cut after its first words or just
    before its trailer. The update is applied at the boundary behind the MASK, so the STATUS after it
    reports the head unconfigured and the host segment reads UNCONFIGURED."""
    bench = ScanBench(dut, seed=6)
    await bench.start()
    jtag = FrJtag(dut)
    await jtag.trst()
    await jtag.open(1 << SEG_HOST)
    model = bench.model
    configs = [normal(5, 16, 1), normal(9, 16, 2)] + [NodeConfig()] * (bench.num_nodes - 2)
    problems = []
    for keep in (2, 5):
        bench.submit(model.config_packet(configs))
        await bench.quiet()
        words = model.mask_packet(x_free_masks(model))
        bench.submit(words[:keep], model=False)
        await bench.wait_sent()
        await jtag.segnet({SEG_HOST: HOST_FORCE_UNCONFIGURED})
        await jtag.idle(24)
        seen = (await jtag.segnet())[SEG_HOST]
        if field(seen, HOST_PENDING, 1) != 1:
            problems.append(f"MASK cut after word {keep} of {len(words)}: PENDING reads 0 while the MASK waits")
        bench.submit(words[keep:], model=False)
        bench.expected += model.feed(words)
        model.configured = False
        bench.submit(packet(STATUS, 0, [0] * bench.num_nodes))
        try:
            await bench.quiet()
        except AssertionError as error:
            problems.append(f"MASK cut after word {keep} of {len(words)}: {error}")
            bench.expected = bench.expected[:len(bench.out)]
        await jtag.idle(16)
        seen = (await jtag.segnet())[SEG_HOST]
        if field(seen, HOST_UNCONFIGURED, 1) != 1:
            problems.append(f"MASK cut after word {keep} of {len(words)}: host UNCONFIGURED reads 0 after the "
                            f"update")
    assert not problems, "\n  ".join(problems)


@cocotb.test()
async def test_discard_one_frame(dut):
    """With one frame per pattern (N = 1) the response of a pattern's only shift lands in the pattern after
    next. A discard-unload PATTERN between them discards every pending response, so the pattern after it
    returns zeros in its slots."""
    bench = ScanBench(dut, seed=7)
    await bench.start()
    rng = random.Random(7)
    model = bench.model
    configs = [normal(7, 1, outputs_code=2), normal(5, 1, outputs_code=0)] + [NodeConfig()] * (bench.num_nodes - 2)
    bench.submit(model.config_packet(configs))
    bench.submit(model.mask_packet(x_free_masks(model)))
    for flags in (FLAG_CAPTURE, FLAG_CAPTURE, FLAG_CAPTURE | FLAG_DISCARD, FLAG_CAPTURE, FLAG_CAPTURE):
        bench.submit(model.random_pattern(rng, flags))
    bench.submit(model.flush_packet())
    await bench.quiet()
    bench.check_cores()
    bench.check_timing()


def run_case(num_nodes, case, label, extra_env=None):
    """Run one cocotb test of this module on the shared tb_n<nodes> build. A label of its own keeps runs
    side by side apart, and only a test that ran and failed raises AssertionError."""
    mem_list = sum(entry << (32 * index) for index, entry in enumerate(SCAN_MEM_LIST))
    build_dir = fr_runner.build(f"tb_n{num_nodes}", "fr_tb", build="default", extra_sources=["dv/tb/fr_tb.sv"],
                                parameters={"NUM_NODES": num_nodes, "CHAIN_LEN": 16, "NUM_MEMS": len(SCAN_MEM_LIST),
                                            "MEM_LIST": f"512'h{mem_list:0128x}"})
    results = build_dir / f"results_{label}.xml"
    results.unlink(missing_ok=True)
    env = {"FR_NUM_NODES": str(num_nodes), "FR_CHAIN_LEN": "16", "FR_DUMP": str(build_dir / f"{label}_dump.json")}
    try:
        fr_runner.run(build_dir, "fr_tb", "test_scan_stress", testcase=case, label=label,
                      extra_env={**env, **(extra_env or {})})
    except SystemExit:
        if not results.exists():
            raise
    total, failed = get_results(results)
    assert total == 1, f"{label}: {total} cocotb tests ran"
    assert failed == 0, f"{label} failed (see the log)"


def params():
    for num_nodes, seeds in SEEDS.items():
        for seed in seeds:
            reason = KNOWN_FAILURES.get((num_nodes, seed))
            marks = [pytest.mark.xfail(strict=True, raises=AssertionError, reason=reason)] if reason else []
            yield pytest.param(num_nodes, seed, marks=marks, id=f"n{num_nodes}-s{seed}")


@pytest.mark.parametrize("num_nodes,seed", list(params()))
def test_scan_stress(num_nodes, seed):
    run_case(num_nodes, "test_stress", f"test_scan_stress_n{num_nodes}_s{seed}",
             {"FR_STRESS_SEED": str(seed), "FR_STRESS_EPISODES": str(EPISODES[num_nodes])})


def test_scan_stress_hunt():
    run_case(2, "test_hunt_hides_lost_header", "test_scan_stress_hunt")


def test_scan_stress_alias():
    run_case(2, "test_hunt_drops_alias", "test_scan_stress_alias")


def test_scan_stress_force_unconfigured():
    run_case(2, "test_force_unconfigured_at_trailer", "test_scan_stress_force_unconfigured")


def test_scan_stress_discard_one_frame():
    run_case(2, "test_discard_one_frame", "test_scan_stress_discard_one_frame")
