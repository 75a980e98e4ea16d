# Test import paths: the models under dv/ and the helpers in dv/tests
import sys
from pathlib import Path

for folder in (Path(__file__).parent, Path(__file__).parent / "tests"):
    if str(folder) not in sys.path:
        sys.path.insert(0, str(folder))


def _build_group(item):
    """Tests that share a simulator build run on one worker, one after the other."""
    name = item.path.stem
    param = item.callspec.params if hasattr(item, "callspec") else {}
    if name in ("test_scan_basic", "test_scan_errors", "test_scan_capture", "test_scan_tap"):
        return f"tb_n{param['num_nodes']}"
    if name == "test_scan_efficiency":
        return "tb_n16"
    if name == "test_bira_unit" and item.name.startswith("test_bira_agreement_group0"):
        return "test_bira_unit_test_bira_group0"
    if name in ("test_bira_unit", "test_mem_top"):
        return f"{name}_{item.name}"
    return name


def pytest_collection_modifyitems(config, items):
    import pytest

    for item in items:
        item.add_marker(pytest.mark.xdist_group(_build_group(item)))


def pytest_configure(config):
    config.addinivalue_line("markers", "regression: long runs outside CI, run by make regression")
