"""Build and run cocotb tests on Verilator from the project file lists."""
import fcntl
import hashlib
import json
import os
import re
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("FR_BUILD_DIR", ROOT / "build" / "sim"))

# A mutant's copy builds from the tree's own source paths, all but its mutated file, because Verilator
# writes source paths into the C++. Its unchanged modules then compile to the test stage's cached objects.
SOURCE_ROOT = Path(os.environ.get("FR_SOURCE_ROOT", ROOT))
MUTATED_FILE = os.environ.get("FR_MUTATED_FILE", "")

# FR_COVERAGE=1 builds with line, branch and user coverage and has every run write its own data file
COVERAGE = os.environ.get("FR_COVERAGE", "") == "1"
COVERAGE_ARGS = ["--coverage-line", "--coverage-user"]

# The model's run-time C++ is compiled at -O1, which builds about a fifth faster than Verilator's -Os
# and runs faster too. The constructors stay at -O0, because -O1 there doubled the build time, and
# -O0 everywhere ran several times slower. make takes the setting from MAKEFLAGS, which is the one way
# to override verilated.mk without changing how cocotb calls it.
CXX_OPT = "-O1"
CXX_OPT_VARS = f"OPT_FAST={CXX_OPT} OPT_GLOBAL={CXX_OPT}"
if CXX_OPT_VARS not in os.environ.get("MAKEFLAGS", ""):
    os.environ["MAKEFLAGS"] = f"{os.environ.get('MAKEFLAGS', '')} {CXX_OPT_VARS}".strip()

# make jobs of one simulator build; pytest already runs several builds side by side
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = int(os.environ.get("FR_BUILD_JOBS", "2"))

# file lists of the four shipped builds
BUILDS = {
    "default": "rtl/fr_top.f",
    "nocmp": "rtl/fr_top_nocmp.f",
    "reload": "rtl/fr_top_reload.f",
    "norow": "rtl/fr_top_norow.f",
}

# testbench models replace the plain RAM array model
TB_MODELS = [
    "dv/models/fr_ram_array.v",
    "dv/models/fr_core_model.sv",
    "dv/models/fr_clkctl_model.sv",
    "dv/models/fr_otp_model.sv",
    "dv/models/fr_pad_model.sv",
]


def source(path):
    """Absolute path of a source file named relative to the tree."""
    return (ROOT if path == MUTATED_FILE else SOURCE_ROOT) / path


def read_filelist(path):
    """Return (sources, includes, defines) of a .f file, following nested -f."""
    sources, includes, defines = [], [], {}
    for raw in (ROOT / path).read_text().splitlines():
        line = raw.strip()
        if not line or line.startswith("//"):
            continue
        if line.startswith("-f "):
            sub = read_filelist(line[3:].strip())
            sources += sub[0]
            includes += sub[1]
            defines.update(sub[2])
        elif line.startswith("+incdir+"):
            includes.append(source(line[len("+incdir+"):]))
        elif line.startswith("+define+"):
            name, _, value = line[len("+define+"):].partition("=")
            defines[name] = value or 1
        else:
            sources.append(source(line))
    return sources, includes, defines


def verilator_args():
    args = [
        "--assert",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "--timescale", "1ns/1ps",
    ]
    return args + (COVERAGE_ARGS if COVERAGE else [])


def build(name, toplevel, build="default", extra_sources=(), parameters=None, tb_models=True, bind_checkers=True):
    """Build one simulator and return its build directory.

    Tests on several workers may share a build: the first builds it under a lock and the others find its
    stamp up to date.
    """
    sources, includes, defines = read_filelist(BUILDS[build])
    if tb_models:
        sources = [s for s in sources if s.name != "fr_ram_array.v"]
        sources += [source(m) for m in TB_MODELS]
    if bind_checkers and (ROOT / "rtl/fr_chk.f").exists():
        sources += read_filelist("rtl/fr_chk.f")[0]
    sources += [source(s) for s in extra_sources]
    build_dir = BUILD / name
    build_dir.mkdir(parents=True, exist_ok=True)
    args = verilator_args()
    stamp = build_dir / "build.stamp"
    with open(build_dir.parent / f".{build_dir.name}.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        # Verilator and make redo the whole build when called again, so an unchanged build is skipped here
        digest = build_digest(toplevel, sources, includes, defines, parameters or {}, args)
        if stamp.exists() and stamp.read_text() == digest and (build_dir / toplevel).exists():
            return build_dir
        stamp.unlink(missing_ok=True)
        get_runner("verilator").build(
            sources=sources,
            includes=includes,
            defines=defines,
            parameters=parameters or {},
            hdl_toplevel=toplevel,
            build_args=args,
            build_dir=build_dir,
            always=False,
        )
        prune(build_dir)
        stamp.write_text(digest)
    return build_dir


# C++ sources, objects and precompiled headers of a finished build; ccache keeps what a rebuild needs
BUILD_LEFTOVERS = {".gch", ".o", ".a", ".d", ".cpp", ".h"}


def prune(build_dir):
    """Delete the intermediate files of a build, about 240 MB each, so that CI fits a small disk."""
    for path in Path(build_dir).iterdir():
        if path.is_file() and path.suffix in BUILD_LEFTOVERS:
            path.unlink()


def build_digest(toplevel, sources, includes, defines, parameters, args):
    """Hash of everything a build reads: its options and the text of its sources and include files."""
    digest = hashlib.sha256(json.dumps([toplevel, [str(s) for s in sources], [str(i) for i in includes],
                                        {k: str(v) for k, v in defines.items()},
                                        {k: str(v) for k, v in parameters.items()}, args,
                                        CXX_OPT_VARS]).encode())
    files = list(sources)
    for folder in includes:
        files += sorted(Path(folder).glob("*"))
    for path in files:
        digest.update(Path(path).read_bytes())
    return digest.hexdigest()


def coverage_file(build_dir, label):
    """$FR_BUILD_DIR/coverage/<build>_<test>.dat, the names flattened to one file name."""
    path = Path(build_dir).resolve()
    build_name = str(path.relative_to(BUILD.resolve())) if path.is_relative_to(BUILD.resolve()) else path.name
    stem = re.sub(r"[^A-Za-z0-9_.-]+", "_", f"{build_name}_{label}")
    folder = BUILD / "coverage"
    folder.mkdir(parents=True, exist_ok=True)
    return folder / f"{stem}.dat"


def plusargs(build_dir, label, seed=1):
    """Random initial state from the seed, and the coverage file when coverage is on."""
    args = ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]
    if COVERAGE:
        args.append(f"+verilator+coverage+file+{coverage_file(build_dir, label)}")
    return args


def run(build_dir, toplevel, test_module, seed=1, testcase=None, extra_env=None, label=None, extra_plusargs=()):
    """Run cocotb tests from random initial state; return the results file.

    label names the run's results and coverage files; it defaults to the module and test names, so runs
    of one build side by side keep their own files.
    """
    if label is None:
        names = testcase if isinstance(testcase, (list, tuple)) else [testcase or "all"]
        label = "_".join([test_module] + list(names))
    # a list of many tests makes a label past the file system's name limit
    if len(label) > 120:
        label = f"{label[:80]}_{hashlib.sha256(label.encode()).hexdigest()[:12]}"
    return get_runner("verilator").test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=build_dir,
        seed=seed,
        testcase=testcase,
        plusargs=plusargs(build_dir, label, seed) + list(extra_plusargs),
        extra_env=extra_env or {},
        results_xml=str(Path(build_dir) / f"results_{label}.xml"),
    )


def run_checked(build_dir, toplevel, test_module, **kwargs):
    """run() and fail unless at least one cocotb test ran and none failed."""
    total, failed = get_results(run(build_dir, toplevel, test_module, **kwargs))
    assert total > 0, f"{test_module}: no cocotb test ran"
    assert failed == 0, f"{test_module}: {failed} of {total} cocotb tests failed"
    return total
