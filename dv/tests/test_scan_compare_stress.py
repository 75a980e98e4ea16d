# Seeded compare-mode scan streams on 16 nodes whose own PATTERNs are corrupted and recovered
import os

import cocotb
import pytest
from cocotb_tools.runner import get_results

import fr_runner
from fr_compare_stress import CompareStress
from fr_pads import SCAN_MEM_LIST

NUM_NODES = 16
SEEDS = (1, 2, 3, 4)
SETS = 10

# Least per seed at the set count above, scaled for other counts. More than half of the corrupted
# PATTERNs must also care for an unknown response bit.
FLOORS = {
    "corrupted": 30,
    "each kind": 4,
    "reached": 25,
    "known fail": 25,
    "recoveries": 50,
    "recoveries with CONFIG": 6,
    "lost ahead of discard": 40,
    "lost ahead of CONFIG": 8,
    "defect sets": 3,
}

# seeds that fail on the current design, with the reason
KNOWN_FAILURES = {}


@cocotb.test()
async def test_compare_stress(dut):
    seed = int(os.environ.get("FR_STRESS_SEED", "1"))
    sets = int(os.environ.get("FR_STRESS_SETS", str(SETS)))
    stress = CompareStress(dut, seed, sets)
    await stress.run()
    figures = stress.figures()
    least = {name: floor * sets // SETS for name, floor in FLOORS.items()}
    short = [f"{name} {figures[name]} (floor {least[name]})" for name in least
             if name != "each kind" and figures[name] < least[name]]
    short += [f"corrupted PATTERNs, {kind}: {count} (floor {least['each kind']})"
              for kind, count in figures["kinds"].items() if count < least["each kind"]]
    if 2 * figures["reached"] <= figures["corrupted"]:
        short.append(f"{figures['reached']} of {figures['corrupted']} corrupted PATTERNs care for an unknown "
                     f"response bit, more than half expected")
    if figures["fails seen"] != figures["fails expected"] or figures["fails expected"] != figures["defect sets"]:
        short.append(f"{figures['defect sets']} sets with a defect, fails expected {figures['fails expected']}, "
                     f"seen {figures['fails seen']}")
    assert not short, "stimulus below its floors:\n  " + "\n  ".join(short)


def run_case(seed, label, extra_env):
    """One seed on the shared 16-node build; only a test that ran and failed raises AssertionError."""
    mem_list = sum(entry << (32 * index) for index, entry in enumerate(SCAN_MEM_LIST))
    build_dir = fr_runner.build(f"tb_n{NUM_NODES}", "fr_tb", build="default", extra_sources=["dv/tb/fr_tb.sv"],
                                parameters={"NUM_NODES": NUM_NODES, "CHAIN_LEN": 16, "NUM_MEMS": len(SCAN_MEM_LIST),
                                            "MEM_LIST": f"512'h{mem_list:0128x}"})
    results = build_dir / f"results_{label}.xml"
    results.unlink(missing_ok=True)
    env = {"FR_NUM_NODES": str(NUM_NODES), "FR_CHAIN_LEN": "16", "FR_DUMP": str(build_dir / f"{label}_dump.json")}
    try:
        fr_runner.run(build_dir, "fr_tb", "test_scan_compare_stress", seed=seed, testcase="test_compare_stress",
                      label=label, extra_env={**env, **extra_env})
    except SystemExit:
        if not results.exists():
            raise
    total, failed = get_results(results)
    assert total == 1, f"{label}: {total} cocotb tests ran"
    assert failed == 0, f"{label} failed (see the log)"


def params():
    for seed in SEEDS:
        reason = KNOWN_FAILURES.get(seed)
        marks = [pytest.mark.xfail(strict=True, raises=AssertionError, reason=reason)] if reason else []
        yield pytest.param(seed, marks=marks, id=f"s{seed}")


@pytest.mark.parametrize("seed", list(params()))
def test_scan_compare_stress(seed):
    run_case(seed, f"test_scan_compare_stress_s{seed}", {"FR_STRESS_SEED": str(seed), "FR_STRESS_SETS": str(SETS)})
