# Bus efficiency with 16 cores of random width 1 to 16 and 256-shift patterns
import json
import os
import random

import cocotb
import pytest

from fr_pads import ScanBench, build_path, run_cocotb
from fr_scan_stimulus import x_free_masks
from model.fr_scan_model import FLAG_CAPTURE, normal

NUM_NODES = 16
SEEDS = tuple(range(1, 21))
# the no-compare build runs a few seeds on both sides of the shift-rate bound
NOCMP_SEEDS = (1, 3, 6, 8, 11)
SHIFTS = 256
WARMUP = 6
# three patterns put two pattern-to-pattern gaps in the measured span; more only repeat them
PATTERNS = 3
REQUIRED = 0.97
# a core shifts at most once per 4 cycles, so a frame of F bits fills at most F / 128 of the bus
SHIFT_RATE_BITS = 128


def seed_configs(rng):
    configs = []
    for _ in range(NUM_NODES):
        width = rng.randint(1, 16)
        outputs_code = rng.randint(0, min(3, width.bit_length() - 1))
        configs.append(normal(width, SHIFTS, warmup=WARMUP, outputs_code=outputs_code))
    return configs


def frame_bits(seed):
    return sum(cfg.width for cfg in seed_configs(random.Random(seed)))


def below_bound(seed):
    return frame_bits(seed) / SHIFT_RATE_BITS < REQUIRED


@cocotb.test()
async def test_bus_efficiency(dut):
    bench = ScanBench(dut, has_compare=os.environ.get("FR_BUILD_NAME") != "nocmp")
    await bench.start()
    model = bench.model
    results = os.environ["FR_EFF_RESULTS"]
    open(results, "w").close()
    for seed in [int(seed) for seed in os.environ["FR_EFF_SEEDS"].split(",")]:
        rng = random.Random(seed)
        configs = seed_configs(rng)
        record = {"seed": seed}
        try:
            first_config = len(bench.accepted) + len(bench.queue)
            bench.submit(model.config_packet(configs))
            bench.submit(model.mask_packet(x_free_masks(model)))
            first_pattern = len(bench.accepted) + len(bench.queue)
            for _ in range(PATTERNS):
                bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
            last_pattern = len(bench.accepted) + len(bench.queue) - 1
            bench.submit(model.flush_packet())
            last_flush = len(bench.accepted) + len(bench.queue) - 1
            await bench.quiet(timeout=40000)
            bench.check_cores()
            bench.check_timing()
            geometry = model.geometry
            pattern_bits = PATTERNS * geometry.payload_bits()
            stream_bits = pattern_bits + 32 * bench.num_nodes + 64 * len(geometry.enabled)
            record.update({
                "frame": geometry.frame,
                "efficiency": bench.efficiency(pattern_bits, first_pattern, last_pattern),
                "stream": bench.efficiency(stream_bits, first_config, last_flush),
                "packing": pattern_bits / (32 * (last_pattern - first_pattern + 1)),
            })
        except AssertionError as error:
            record["error"] = str(error).splitlines()[0]
            # the next seed starts from a clean bench and model
            await bench.reset()
        dut._log.info(json.dumps(record))
        with open(results, "a") as handle:
            handle.write(json.dumps(record) + "\n")


class BelowRequired(AssertionError):
    pass


_measured = {}


def measured(seed, build):
    """One simulation measures every seed of a build; later items read its figures."""
    if (build, seed) not in _measured:
        name = "tb_n16" if build == "default" else f"tb_{build}_n16"
        results = build_path(name) / "efficiency.jsonl"
        os.environ["FR_EFF_SEEDS"] = ",".join(str(s) for s in (SEEDS if build == "default" else NOCMP_SEEDS))
        os.environ["FR_EFF_RESULTS"] = str(results)
        try:
            run_cocotb("test_scan_efficiency", name, num_nodes=NUM_NODES, build=build)
        finally:
            if results.exists():
                records = [json.loads(line) for line in results.read_text().splitlines()]
                for record in records:
                    _measured[(build, record["seed"])] = record
                summary(build, records, build_path(name) / "efficiency.txt")
    if (build, seed) not in _measured:
        raise AssertionError(f"seed {seed} was not measured in the {build} build")
    return _measured[(build, seed)]


def summary(build, records, path):
    lines = []
    for record in records:
        if "error" in record:
            lines.append(f"seed {record['seed']}: {record['error']}")
            continue
        lines.append(f"seed {record['seed']}: F = {record['frame']}, {100 * record['efficiency']:.2f} percent, "
                     f"packing {100 * record['packing']:.2f} percent")
    reached = sum(1 for record in records if record.get("efficiency", 0) >= REQUIRED)
    lines.append(f"{build} build: {reached} of {len(records)} seeds reach {100 * REQUIRED:.0f} percent")
    path.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))


def check(seed, build):
    record = measured(seed, build)
    frame = frame_bits(seed)
    assert "error" not in record, f"seed {seed} (F = {frame}): {record['error']}"
    line = (f"bus efficiency, {build} build, seed {seed}: F = {record['frame']}, "
            f"{100 * record['efficiency']:.2f} percent (bound {100 * min(1, frame / SHIFT_RATE_BITS):.2f}, "
            f"required {100 * REQUIRED:.0f}); information: packing {100 * record['packing']:.2f} percent, "
            f"whole stream {100 * record['stream']:.2f} percent")
    print(line)
    if record["efficiency"] < REQUIRED:
        raise BelowRequired(line)


# seeds above the shift-rate bound that miss the figure, listed as known issues
# seeds that miss 97 percent for a reason other than the F / 128 bound
KNOWN_MISSES = {}


def seed_params(seeds):
    params = []
    for seed in seeds:
        frame = frame_bits(seed)
        if seed in KNOWN_MISSES:
            params.append(pytest.param(seed, marks=pytest.mark.xfail(strict=True, raises=BelowRequired,
                                                                      reason=KNOWN_MISSES[seed])))
        elif below_bound(seed):
            reason = (f"known issue: F = {frame} bits, below 97 percent of the 128-bit shift rate, so the "
                      f"efficiency is bounded at F / 128 = {100 * frame / SHIFT_RATE_BITS:.1f} percent")
            params.append(pytest.param(seed, marks=pytest.mark.xfail(strict=True, raises=BelowRequired, reason=reason)))
        else:
            params.append(seed)
    return params


@pytest.mark.parametrize("seed", seed_params(SEEDS))
def test_scan_efficiency(seed):
    check(seed, "default")


@pytest.mark.parametrize("seed", seed_params(NOCMP_SEEDS))
def test_scan_efficiency_nocmp(seed):
    check(seed, "nocmp")
