# Test import paths: the models under dv/ and the helpers in dv/tests
import os
import sys
from pathlib import Path

for folder in (Path(__file__).parent, Path(__file__).parent / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))

# Rough seconds of each test group on one worker, build included, from a measured CI run. They only
# order the groups, longest first, so that no long group starts last; a group missing here counts as
# short. Groups that share a build with a longer group start after it, so that they find the build
# done instead of waiting for it on the build lock.
GROUP_SECONDS = {
    "tb_n16": 460,
    "test_coverage_loss": 480,
    "test_mem_top_test_mem_default_list": 320,
    "tb_n2": 300,
    "tb_n2_edges": 360,
    "tb_n2_stress0": 250,
    "tb_n2_stress1": 225,
    "tb_n2_stress2": 340,
    "tb_n2_review": 275,
    "tb_n2_axi_updates": 60,
    "tb_n16_stress1": 280,
    "tb_n16_stress2": 100,
    "tb_n16_stress3": 245,
    "tb_n16_compare1": 40,
    "tb_n16_compare2": 40,
    "tb_n16_compare3": 40,
    "tb_n16_compare4": 40,
    "tb_n16_axi": 90,
    "tb_n16_axi_efficiency": 170,
    "tb_n32": 150,
    "tb_n2_lbist": 60,
    "tb_n16_lbist": 60,
    "tb_wrap_lbist": 30,
    # the two reduced-build LBIST groups were timed side by side outside CI, with their builds
    "tb_reload_n2": 45,
    "tb_norow_n2": 45,
    "test_lbist_coverage": 90,
    "test_tap_stress": 380,
    "test_tap_stress_test_tap_stress_seed[s1]": 120,
    "test_tap_stress_test_tap_stress_seed[s2]": 100,
    "test_tap_stress_test_tap_stress_seed[s3]": 165,
    "test_mem_top_test_mem_small_list[test_march_c]": 300,
    "tb_n16_checks": 280,
    "test_mem_top_test_mem_reload_only": 200,
    "test_mem_top_test_mem_norow": 185,
    "test_bira_unit_test_bira_maps[g1-default]": 155,
    "test_bira_unit_test_bira_maps[g0-norow]": 140,
    "test_bira_unit_test_bira_maps[g0-default]": 135,
    "test_mem_model": 130,
    "tb_nocmp_n16": 230,
    "test_bira_unit_test_bira_maps[g3-norow]": 115,
    "test_wrap_top": 200,
    "test_tap_top": 110,
    "test_tap_unit": 55,
    "test_node_unit": 45,
    "test_scan_model": 25,
    "test_mem_otp_model": 20,
}
MEM_SMALL_LIST_SECONDS = 120
BIRA_SECONDS = 15

# With four or more workers the 16-node checks run beside the efficiency seeds on the shared build,
# waiting for it on the build lock, and the coverage-loss top test builds its own copy. With fewer
# workers that wait or the second build would cost a large part of the machine, so all of them stay
# in the efficiency group.
SPLIT_WORKERS = 4


def _build_group(item):
    """Tests that share a simulator build run on one worker, one after the other."""
    name = item.path.stem
    param = item.callspec.params if hasattr(item, "callspec") else {}
    split = int(os.environ.get("PYTEST_XDIST_WORKER_COUNT", "1")) >= SPLIT_WORKERS
    if name in ("test_scan_basic", "test_scan_errors", "test_scan_capture", "test_scan_tap"):
        nodes = param["num_nodes"]
        return "tb_n16_checks" if nodes == 16 and split else f"tb_n{nodes}"
    if name in ("test_scan_capture_edges", "test_scan_updates"):
        # 2-node build; with many workers they run beside the other 2-node tests on the shared build
        return "tb_n2_edges" if split else "tb_n2"
    if name in ("test_review_corners", "test_design_review"):
        return "tb_n2_review" if split else "tb_n2"
    if name == "test_axi_updates":
        return "tb_n2_axi_updates" if split else "tb_n2"
    if name == "test_scan_stress":
        # the 2-node seeds run in three groups and each 16-node seed in its own, so that no stress
        # group is the longest
        nodes = param.get("num_nodes", 2)
        if not split:
            return f"tb_n{nodes}"
        seed = param.get("seed", 0)
        return f"tb_n2_stress{seed % 3}" if nodes == 2 else f"tb_n16_stress{seed}"
    if name == "test_scan_compare_stress":
        # each seed on its own worker beside the other 16-node groups, on the shared build
        return f"tb_n16_compare{param.get('seed', 1)}" if split else "tb_n16"
    if name == "test_lbist_control":
        return "tb_n2_lbist" if split else "tb_n2"
    if name == "test_lbist_run":
        # the runs share the 16-node and the wrapper builds of the scan and wrapper tests
        if item.originalname == "test_lbist_run_top":
            return "tb_n16_lbist" if split else "tb_n16"
        if item.originalname == "test_lbist_run_nocmp":
            return "tb_nocmp_n16"
        if item.originalname == "test_lbist_run_reduced":
            return f"tb_{item.callspec.params['build']}_n2"
        if item.originalname == "test_lbist_run_wrapped":
            return "tb_wrap_lbist" if split else "test_wrap_top"
    if name == "test_scan_nocmp":
        return "tb_nocmp_n16"
    if name == "test_axi_packets":
        # beside the other 16-node groups on the shared build, the efficiency seeds on a worker of their
        # own; the 32-node sets have a build of their own
        nodes = param.get("num_nodes", 16)
        if nodes != 16:
            return f"tb_n{nodes}"
        return "tb_n16_axi_efficiency" if item.originalname == "test_axi_packets_efficiency" else "tb_n16_axi"
    if name == "test_scan_efficiency":
        return "tb_nocmp_n16" if item.originalname == "test_scan_efficiency_nocmp" else "tb_n16"
    if item.originalname == "test_coverage_loss_top" and not split:
        # on few workers it uses the efficiency build instead of compiling its own copy of it
        return "tb_n16"
    if name == "test_bira_unit" and item.name.startswith("test_bira_agreement_group0"):
        return "test_bira_unit_test_bira_group0"
    if name == "test_tap_stress" and split:
        return f"{name}_{item.name}"
    if name in ("test_bira_unit", "test_mem_top", "test_mem_stress", "test_axi_access", "test_reset_crossings"):
        return f"{name}_{item.name}"
    return name


def _group_seconds(group):
    if group in GROUP_SECONDS:
        return GROUP_SECONDS[group]
    if group.startswith(("test_mem_top", "test_mem_stress")):
        return MEM_SMALL_LIST_SECONDS
    if group.startswith("test_bira_unit"):
        return BIRA_SECONDS
    return 5


def pytest_collection_modifyitems(config, items):
    import pytest

    groups = {}
    for item in items:
        group = _build_group(item)
        groups[item.nodeid] = group
        item.add_marker(pytest.mark.xdist_group(group))

    # longest group first; the sort is stable, so each group keeps its own order
    items.sort(key=lambda item: -_group_seconds(groups[item.nodeid]))


def pytest_configure(config):
    config.addinivalue_line("markers", "regression: long runs outside CI, run by make regression")
