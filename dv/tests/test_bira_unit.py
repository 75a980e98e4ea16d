"""fr_bira alone: random repair maps and directed cases against the model and the exhaustive allocator."""
import fcntl
import hashlib
import os
import sys
import time
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import RisingEdge, Timer, with_timeout

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import fr_bira_cases as cases  # noqa: E402
import fr_bira_maps as bm  # noqa: E402
import fr_mem_model as mm  # noqa: E402
import fr_runner  # noqa: E402

TB_SOURCES = ["dv/tb/fr_bira_tb_player.sv", "dv/tb/fr_bira_tb.sv"]
TOPLEVEL = "fr_bira_tb"
AGREEMENT_TARGET = 0.99
DONE_LIMIT = 64
RECORD_DEPTH = 1 << 20
SEED = int(os.environ.get("FR_BIRA_SEED", "11"))
MEMS = mm.parse_mem_list(mm.DEFAULT_MEM_LIST)


# cocotb side: clock, reset and the wait for the testbench to finish

@cocotb.test()
async def play_maps(dut):
    dut.go.value = 0
    await Timer(20, unit="ns")
    dut.go.value = 1
    limit = int(os.environ.get("FR_BIRA_CYCLES", "10000000"))
    await with_timeout(RisingEdge(dut.finished), limit * 1876, "ps")


# pytest side: build, run once per group and build, check

class AgreementBelowTarget(AssertionError):
    """The agreement figure misses the requirement; every other check still fails hard."""


def build_dir(build):
    return fr_runner.BUILD / f"bira_unit_{build}"


def map_set(name, group, row_repair):
    if name == "maps":
        return bm.generate_maps(group, row_repair)
    return cases.directed_maps(group, row_repair)


def simulate(group, build, maps, name):
    """The RTL's results for one group's maps.

    One simulation plays a map set on the engines of all four groups at once, so the first test of a
    build to get here runs it for every group and the others read their saved results.
    """
    directory = build_dir(build)
    directory.mkdir(parents=True, exist_ok=True)
    row_repair = build != "norow"
    with open(directory / "lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        executable = build_simulator(build)
        stamp = (directory / "build.stamp").read_text()

        def digest(group_maps):
            map_text, record_text, _ = bm.stimulus(group_maps)
            return hashlib.sha256((map_text + record_text + stamp).encode()).hexdigest()

        digest_file = directory / f"{name}_g{group}_digest.txt"
        result_file = directory / f"{name}_g{group}_results.txt"
        if not (digest_file.exists() and digest_file.read_text() == digest(maps) and result_file.exists()):
            plusargs = []
            digests = {}
            for other in range(4):
                group_maps = maps if other == group else map_set(name, other, row_repair)
                map_text, record_text, total = bm.stimulus(group_maps)
                assert total <= RECORD_DEPTH, f"{total} records do not fit the testbench memory"
                files = {kind: directory / f"{name}_g{other}_{kind}" for kind in ("maps.hex", "records.hex",
                                                                                  "results.txt", "digest.txt")}
                files["maps.hex"].write_text(map_text)
                files["records.hex"].write_text(record_text)
                files["digest.txt"].unlink(missing_ok=True)
                files["results.txt"].unlink(missing_ok=True)
                digests[files["digest.txt"]] = digest(group_maps)
                plusargs += [f"+count{other}={len(group_maps)}", f"+maps{other}={files['maps.hex']}",
                             f"+records{other}={files['records.hex']}", f"+results{other}={files['results.txt']}"]
            run(executable.parent, name, plusargs)
            for path, text in digests.items():
                path.write_text(text)

    results = bm.read_results(result_file)
    assert results.get("stray") == 0, f"br_done came {results.get('stray')} times outside a step's wait"
    # the testbench names a map by its position in the file
    seen = {maps[index].number: result for index, result in results.items()
            if index != "stray" and index < len(maps)}
    missing = [m.number for m in maps if m.number not in seen]
    assert not missing, f"no result for maps {missing[:10]} (testbench stopped early)"
    late = [(number, result.cycles - 1) for number, result in seen.items() if result.cycles - 1 > DONE_LIMIT]
    assert not late, f"br_done later than {DONE_LIMIT} cycles after the step end: {late[:10]}"
    return seen


def build_simulator(build):
    """The testbench makes its own clocks, so it builds with timing; an unchanged build is kept.

    cocotb only touches go and finished, which the testbench marks public. Every other signal stays
    private: with all of them public, Verilator re-evaluates the engines' logic at every time step,
    which made the run about fifteen times slower.
    """
    from cocotb_tools.runner import get_runner

    directory = build_dir(build)
    files, includes, defines = fr_runner.read_filelist(fr_runner.BUILDS[build])
    files += fr_runner.read_filelist("rtl/fr_chk.f")[0] + [fr_runner.ROOT / p for p in TB_SOURCES]
    mem_list = f"512'h{mm.mem_list_param(mm.DEFAULT_MEM_LIST):0128x}"
    parameters = {"NUM_MEMS": 8, "MEM_LIST": mem_list}
    args = fr_runner.verilator_args() + ["--timing", "--no-public-flat-rw"]
    stamp = directory / "build.stamp"
    digest = fr_runner.build_digest(TOPLEVEL, files, includes, defines, parameters, args)
    if not (stamp.exists() and stamp.read_text() == digest and (directory / TOPLEVEL).exists()):
        stamp.unlink(missing_ok=True)
        get_runner("verilator").build(sources=files, includes=includes, defines=defines, hdl_toplevel=TOPLEVEL,
                                      parameters=parameters, build_args=args, build_dir=directory, always=False)
        fr_runner.prune(directory)
        stamp.write_text(digest)
    return directory / TOPLEVEL


def run(directory, name, plusargs):
    from cocotb_tools.runner import get_results, get_runner

    label = f"test_bira_unit_{name}"
    results = get_runner("verilator").test(
        test_module="test_bira_unit", hdl_toplevel=TOPLEVEL, hdl_toplevel_lang="verilog",
        build_dir=directory, test_dir=directory, seed=SEED, testcase="play_maps",
        plusargs=fr_runner.plusargs(directory, label, SEED) + plusargs,
        results_xml=str(directory / f"results_{label}.xml"))
    total, failed = get_results(results)
    assert total == 1 and failed == 0, "the testbench run failed (time-out or assertion)"


def compare(maps, seen, row_repair):
    """RTL against the model on every map; returns the lines of every difference."""
    differences = []
    for repair_map in maps:
        expected_status, expected_repair = mm.bira_step(MEMS, repair_map.mem.group, repair_map.engine_step,
                                                        repair_map.old, repair_map.records, row_repair)
        got = seen[repair_map.number]
        problems = []
        if got.status != expected_status:
            name = mm.STATUS_NAMES.get(got.status, f"no result ({got.status:#x})")
            problems.append(f"status {name}, model {mm.STATUS_NAMES[expected_status]}")
        if got.repair.encode() != expected_repair.encode():
            problems.append(f"repair {got.repair}, model {expected_repair}")
        if got.changed != int(expected_status == mm.REPAIRED):
            problems.append(f"changed {got.changed}, model {int(expected_status == mm.REPAIRED)}")
        if problems:
            differences.append(bm.describe(repair_map) + "\n  " + "\n  ".join(problems))
    return differences


# builds alternate, so two workers start on different simulators
GROUP_BUILDS = [pytest.param(group, build, id=f"g{group}-{build}") for group in range(4)
                for build in ("default", "norow")]

# groups and builds whose figure is below the requirement, with the figure
KNOWN_SHORT = {}


def agreement_mark(group, build):
    key = (group, build)
    if key in KNOWN_SHORT:
        return pytest.mark.xfail(strict=True, raises=AgreementBelowTarget, reason=KNOWN_SHORT[key])
    return []


@pytest.mark.parametrize("group,build", [
    pytest.param(p.values[0], p.values[1], id=p.id, marks=agreement_mark(*p.values)) for p in GROUP_BUILDS])
def test_bira_maps(group, build):
    """2,000 frozen random maps: RTL equals the model on every map, is never optimistic and agrees with the
    exhaustive allocator on at least 99 percent."""
    row_repair = build != "norow"
    start = time.time()
    maps = bm.generate_maps(group, row_repair)
    seen = simulate(group, build, maps, "maps")
    differences = compare(maps, seen, row_repair)
    results = {n: (s.status, s.repair) for n, s in seen.items()}
    agree, optimistic, misses = bm.score(maps, results, row_repair)
    bm.print_score(f"fr_bira group {group}, {build} build", maps, agree, optimistic, misses)
    print(f"latest br_done: {max(s.cycles for s in seen.values()) - 1} cycles after the step end; "
          f"{time.time() - start:.0f} s")
    for text in differences[:10]:
        print("difference " + text)
    assert not differences, f"{len(differences)} maps differ from the model"
    assert not optimistic, f"{len(optimistic)} optimistic results"
    if agree < AGREEMENT_TARGET * len(maps):
        raise AgreementBelowTarget(f"agreement {100.0 * agree / len(maps):.2f} percent, 99 required")


class DirectedMiss(AssertionError):
    """A directed case that the exhaustive allocator repairs and the engine does not."""


# directed cases known to be missed by the specified algorithm, per build
KNOWN_DIRECTED_MISSES = {}


def directed_mark(group, build):
    if (group, build) in KNOWN_DIRECTED_MISSES:
        return pytest.mark.xfail(strict=True, raises=DirectedMiss, reason=KNOWN_DIRECTED_MISSES[(group, build)])
    return []


@pytest.mark.parametrize("group,build", [
    pytest.param(p.values[0], p.values[1], id=p.id, marks=directed_mark(*p.values)) for p in GROUP_BUILDS])
def test_bira_directed(group, build):
    """Directed cases: overflow, fails on used spares and in replacement columns, record timing."""
    row_repair = build != "norow"
    directed = cases.directed_maps(group, row_repair)
    wrong = [f"{m.kinds[0]} on memory {m.mem.index}" for m in directed
             if bm.exhaustive(m.mem, m.old, m.records, row_repair)[0] != m.expect]
    assert not wrong, f"cases not of their intended class: {wrong}"
    seen = simulate(group, build, directed, "directed")
    differences = compare(directed, seen, row_repair)
    results = {n: (s.status, s.repair) for n, s in seen.items()}
    agree, optimistic, misses = bm.score(directed, results, row_repair)
    bm.print_score(f"fr_bira group {group}, {build} build, directed", directed, agree, optimistic, misses)
    for text in differences:
        print("difference " + text)
    assert not differences, f"{len(differences)} directed cases differ from the model"
    assert not optimistic, f"{len(optimistic)} optimistic results"
    if misses:
        raise DirectedMiss(f"{len(misses)} directed cases missed")
