# Seeded random TAP and segment network traffic at the top, every TDO bit checked against the register model
import os

import cocotb
import pytest
from cocotb_tools.runner import get_results

import fr_runner
from fr_pads import SCAN_MEM_LIST
from fr_tap_stress import TapStress

SEEDS = (1, 2, 3)
REGRESSION_SEEDS = (4, 5, 6)
OPERATIONS = 45

# seeds that fail on the current design, with the reason
KNOWN_FAILURES = {}


@cocotb.test()
async def test_tap_stress(dut):
    seed = int(os.environ.get("FR_TAP_SEED", "1"))
    operations = int(os.environ.get("FR_TAP_OPERATIONS", str(OPERATIONS)))
    await TapStress(dut, seed, operations).run()


def run_case(case, label, extra_env=None):
    """Run one cocotb test of this module on the shared 2-node build; only a test that ran and failed
    raises AssertionError."""
    mem_list = sum(entry << (32 * index) for index, entry in enumerate(SCAN_MEM_LIST))
    build_dir = fr_runner.build("tb_n2", "fr_tb", build="default", extra_sources=["dv/tb/fr_tb.sv"],
                                parameters={"NUM_NODES": 2, "CHAIN_LEN": 16, "NUM_MEMS": len(SCAN_MEM_LIST),
                                            "MEM_LIST": f"512'h{mem_list:0128x}"})
    results = build_dir / f"results_{label}.xml"
    results.unlink(missing_ok=True)
    # Trusting inertial writes lets cocotb drive clk from the simulator instead of a Python coroutine,
    # which halves the run time; the stress drives every input on a TCK edge or away from clk edges.
    env = {"FR_NUM_NODES": "2", "FR_CHAIN_LEN": "16", "FR_DUMP": str(build_dir / f"{label}_dump.json"),
           "COCOTB_TRUST_INERTIAL_WRITES": "1"}
    try:
        fr_runner.run(build_dir, "fr_tb", "test_tap_stress", testcase=case, label=label,
                      extra_env={**env, **(extra_env or {})})
    except SystemExit:
        if not results.exists():
            raise
    total, failed = get_results(results)
    assert total == 1, f"{label}: {total} cocotb tests ran"
    assert failed == 0, f"{label} failed (see the log)"


def params():
    for seed in SEEDS + REGRESSION_SEEDS:
        reason = KNOWN_FAILURES.get(seed)
        marks = [pytest.mark.xfail(strict=True, raises=AssertionError, reason=reason)] if reason else []
        if seed in REGRESSION_SEEDS:
            marks.append(pytest.mark.regression)
        yield pytest.param(seed, marks=marks, id=f"s{seed}")


@pytest.mark.parametrize("seed", list(params()))
def test_tap_stress_seed(seed):
    run_case("test_tap_stress", f"test_tap_stress_s{seed}", {"FR_TAP_SEED": str(seed)})
