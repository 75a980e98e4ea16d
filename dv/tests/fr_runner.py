"""Build and run cocotb tests on Verilator from the project file lists."""
import os
from pathlib import Path

from cocotb_tools.runner import get_runner

ROOT = Path(__file__).resolve().parents[2]
BUILD = Path(os.environ.get("FR_BUILD_DIR", ROOT / "build"))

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
]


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
            includes.append(ROOT / line[len("+incdir+"):])
        elif line.startswith("+define+"):
            name, _, value = line[len("+define+"):].partition("=")
            defines[name] = value or 1
        else:
            sources.append(ROOT / line)
    return sources, includes, defines


def verilator_args():
    return [
        "--assert",
        "--x-assign", "unique",
        "--x-initial", "unique",
        "-Wno-fatal",
        "-Wno-lint",
        "-Wno-style",
        "--timescale", "1ns/1ps",
    ]


def build(name, toplevel, build="default", extra_sources=(), parameters=None, tb_models=True, bind_checkers=True):
    """Build one simulator and return its build directory."""
    sources, includes, defines = read_filelist(BUILDS[build])
    if tb_models:
        sources = [s for s in sources if s.name != "fr_ram_array.v"]
        sources += [ROOT / m for m in TB_MODELS]
    if bind_checkers and (ROOT / "rtl/fr_chk.f").exists():
        sources += read_filelist("rtl/fr_chk.f")[0]
    sources += [ROOT / s for s in extra_sources]
    build_dir = BUILD / name
    runner = get_runner("verilator")
    runner.build(
        sources=sources,
        includes=includes,
        defines=defines,
        parameters=parameters or {},
        hdl_toplevel=toplevel,
        build_args=verilator_args(),
        build_dir=build_dir,
        always=False,
    )
    return build_dir


def run(build_dir, toplevel, test_module, seed=1, testcase=None, extra_env=None):
    """Run cocotb tests from random initial state; return the results file."""
    runner = get_runner("verilator")
    return runner.test(
        test_module=test_module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=build_dir,
        seed=seed,
        testcase=testcase,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env=extra_env or {},
        results_xml=str(Path(build_dir) / f"results_{test_module}.xml"),
    )
