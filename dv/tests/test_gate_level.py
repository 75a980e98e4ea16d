"""Gate-level simulation of the synthesized fr_top, two nodes and the small memory list, in Icarus."""
import fcntl
import hashlib
import os
import re
import subprocess
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, Timer
from cocotb_tools.runner import get_results, get_runner

import fr_runner
from model.fr_scan_model import FUNCTIONAL
from test_mem_top import CLK_PS, SMALL_MEM_LIST, mm

ROOT = fr_runner.ROOT
GATE_BUILD = fr_runner.BUILD / "gate_level"
CELL_MODELS = Path(os.environ.get("FLOW_HOME", "FLOW_HOME-unset")) / "platforms/asap7/verilog/stdcell"
NUM_NODES = 2
MEM_LIST = f"{32 * 16}'h{mm.mem_list_param(SMALL_MEM_LIST):0128x}"
SYNTH_ARGS = ["-G", f"NUM_NODES={NUM_NODES}", "-G", f"NUM_MEMS={len(SMALL_MEM_LIST)}", "-G", f"MEM_LIST={MEM_LIST}"]

# fr_top outputs that steer a pad, core, clock controller, the OTP or the AXI master, and the status pins.
# The testbench holds the AXI inputs idle and axi_rst_n low, because no test here attaches a master.
CONTROL_OUTPUTS = [
    "in_ready", "out_valid", "scan_en", "core_shift", "core_se", "core_mode", "cap_req", "cap_pulses",
    "otp_addr", "otp_bit", "otp_prog", "otp_sense", "tdo_en", "sts_repair_done", "sts_mbist_busy",
    "sts_mbist_fail", "sts_scan_fail", "sts_cap_fault", "sts_lbist_busy", "sts_lbist_fail",
    "axi_awready", "axi_wready", "axi_bvalid", "axi_arready", "axi_rvalid",
]

# fr_tb leaves these fr_top outputs open, so they are read on the fr_top instance
TOP_ONLY_OUTPUTS = {"core_se", "core_mode"}

# The OTP address and bit hold through the first edges of a reset, so that a reset never moves them under
# a strobe (interface specification, OTP interface). From power-up they are known from in-reset cycle 2.
LATE_OUTPUTS = {"otp_addr": 2, "otp_bit": 2}

# values while both resets are asserted (interface specification, Clocks and resets)
IN_RESET = {"in_ready": 0, "out_valid": 0, "core_shift": 0, "core_se": 0,
            "core_mode": sum(FUNCTIONAL << 2 * n for n in range(NUM_NODES)), "cap_req": 0, "otp_prog": 0,
            "otp_sense": 0, "scan_en": 1, "tdo_en": 0, "axi_awready": 0, "axi_wready": 0, "axi_bvalid": 0,
            "axi_arready": 0, "axi_rvalid": 0, "otp_addr": 0, "otp_bit": 0}

PORT_RE = re.compile(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s+)?(\\\S+|\w+)\s*;", re.M)
RAM_RE = re.compile(r"^\\g_mem\[(\d+)\]\.u_coll\.u_ram\.u_array\.(\w+)$")


def digest():
    """Hash of the RTL, the synthesis recipe and this file, which decide the netlist and its wrapper."""
    files = sorted(ROOT.glob("rtl/**/*.v")) + sorted(ROOT.glob("rtl/**/*.vh")) + sorted(ROOT.glob("rtl/*.f"))
    files += sorted(ROOT.glob("syn/*")) + [Path(__file__)]
    value = hashlib.sha256(" ".join(SYNTH_ARGS).encode())
    for path in files:
        value.update(path.read_bytes())
    return value.hexdigest()


def synthesize():
    """The make synth recipe on the reduced fr_top; the netlist is renamed fr_top_gates."""
    env = dict(os.environ, FR_SYN_OUT=str(GATE_BUILD), TMPDIR="/tmp")
    result = subprocess.run(["bash", "syn/synth_unit.sh", "fr_top", *SYNTH_ARGS], cwd=ROOT, env=env,
                            capture_output=True, text=True, timeout=1800)
    assert result.returncode == 0, f"synthesis failed:\n{result.stdout}\n{result.stderr}"
    text = (GATE_BUILD / "syn/fr_top.v").read_text()
    text, count = re.subn(r"^module fr_top\(", "module fr_top_gates(", text, flags=re.M)
    assert count == 1, "no fr_top module in the netlist"
    (GATE_BUILD / "fr_top_gates.v").write_text(text)
    return text


def write_wrapper(netlist):
    """fr_top around the netlist, with a RAM model for every black-boxed array at its RTL path.

    The RAM models sit at g_mem[m].u_coll.u_ram.u_array as in the RTL, so the tests reach their fault
    tables by the same names.
    """
    body = netlist[netlist.index("module fr_top_gates("):]
    body = body[:body.index("endmodule")]
    ports, rams = [], {}
    for direction, msb, lsb, name in PORT_RE.findall(body):
        width = int(msb) - int(lsb) + 1 if msb else 1
        match = RAM_RE.match(name)
        if match:
            rams.setdefault(int(match.group(1)), {})[match.group(2)] = width
        else:
            ports.append((direction, width, name))
    assert sorted(rams) == list(range(len(SMALL_MEM_LIST))), f"RAM arrays found for memories {sorted(rams)}"

    lines = [
        "// Gate-level fr_top: the synthesized netlist and a RAM model per array",
        "module fr_top #(",
        "    parameter NUM_NODES = 16,",
        "    parameter NUM_DOMAINS = 4,",
        "    parameter NUM_MEMS = 8,",
        "    parameter [32*16-1:0] MEM_LIST = {32 * 16{1'b0}}",
        ") (",
        ",\n".join(f"    {name}" for _, _, name in ports),
        ");",
    ]
    for direction, width, name in ports:
        vector = f"[{width - 1}:0] " if width > 1 else ""
        lines.append(f"  {direction} wire {vector}{name};")

    # RAM buses, one slice per memory
    addr_lsb, data_lsb = [], []
    addr_total = data_total = 0
    for m in sorted(rams):
        addr_lsb.append(addr_total)
        data_lsb.append(data_total)
        addr_total += rams[m]["addr"]
        data_total += rams[m]["wdata"]
    count = len(rams)
    lines += [
        f"  wire [{count - 1}:0] ram_clk;",
        f"  wire [{count - 1}:0] ram_en;",
        f"  wire [{count - 1}:0] ram_we;",
        f"  wire [{addr_total - 1}:0] ram_addr;",
        f"  wire [{data_total - 1}:0] ram_wdata;",
        f"  wire [{data_total - 1}:0] ram_rdata;",
        "",
        "  initial begin",
        f"    if (NUM_NODES != {NUM_NODES} || NUM_MEMS != {len(SMALL_MEM_LIST)} || MEM_LIST != {MEM_LIST})",
        "      $fatal(1, \"the netlist was synthesized for other parameters\");",
        "  end",
        "",
        "  fr_top_gates u_gates (",
    ]
    connections = [f"      .{name} ({name} )" for _, _, name in ports]
    for m in sorted(rams):
        widths = rams[m]
        prefix = f"\\g_mem[{m}].u_coll.u_ram.u_array."
        connections += [
            f"      .{prefix}clk (ram_clk[{m}])",
            f"      .{prefix}en (ram_en[{m}])",
            f"      .{prefix}we (ram_we[{m}])",
            f"      .{prefix}addr (ram_addr[{addr_lsb[m] + widths['addr'] - 1}:{addr_lsb[m]}])",
            f"      .{prefix}wdata (ram_wdata[{data_lsb[m] + widths['wdata'] - 1}:{data_lsb[m]}])",
            f"      .{prefix}rdata (ram_rdata[{data_lsb[m] + widths['rdata'] - 1}:{data_lsb[m]}])",
        ]
    lines.append(",\n".join(connections))
    lines.append("  );")

    def table(values):
        return " : ".join(f"m == {m} ? {value}" for m, value in enumerate(values)) + " : 0"

    lines += [
        "",
        "  genvar m;",
        "  generate",
        f"    for (m = 0; m < {count}; m = m + 1) begin : g_mem",
        f"      localparam integer AddrWidth = {table([rams[m]['addr'] for m in sorted(rams)])};",
        f"      localparam integer DataWidth = {table([rams[m]['wdata'] for m in sorted(rams)])};",
        f"      localparam integer AddrLsb = {table(addr_lsb)};",
        f"      localparam integer DataLsb = {table(data_lsb)};",
        "      fr_gate_coll #(",
        "          .ADDR_W(AddrWidth),",
        "          .WIDTH (DataWidth)",
        "      ) u_coll (",
        "          .clk  (ram_clk[m]),",
        "          .en   (ram_en[m]),",
        "          .we   (ram_we[m]),",
        "          .addr (ram_addr[AddrLsb+:AddrWidth]),",
        "          .wdata(ram_wdata[DataLsb+:DataWidth]),",
        "          .rdata(ram_rdata[DataLsb+:DataWidth])",
        "      );",
        "    end",
        "  endgenerate",
        "",
        "endmodule",
        "",
    ]
    for name, inner, instance in (("fr_gate_coll", "fr_gate_ram", "u_ram"), ("fr_gate_ram", "fr_ram_array", "u_array")):
        depth = ["      .DEPTH (1 << ADDR_W),"] if inner == "fr_ram_array" else []
        lines += [
            "// Level of the RTL path to the RAM array",
            f"module {name} #(",
            "    parameter ADDR_W = 6,",
            "    parameter WIDTH  = 8",
            ") (",
            "    input  wire              clk,",
            "    input  wire              en,",
            "    input  wire              we,",
            "    input  wire [ADDR_W-1:0] addr,",
            "    input  wire [ WIDTH-1:0] wdata,",
            "    output wire [ WIDTH-1:0] rdata",
            ");",
            "",
            f"  {inner} #(",
            *depth,
            "      .ADDR_W(ADDR_W),",
            "      .WIDTH (WIDTH)",
            f"  ) {instance} (",
            "      .clk  (clk),",
            "      .en   (en),",
            "      .we   (we),",
            "      .addr (addr),",
            "      .wdata(wdata),",
            "      .rdata(rdata)",
            "  );",
            "",
            "endmodule",
            "",
        ]
    (GATE_BUILD / "fr_top_wrapper.v").write_text("\n".join(lines))


def gate_build():
    """Synthesize, wrap and compile once per revision; later calls find the stamp up to date."""
    GATE_BUILD.mkdir(parents=True, exist_ok=True)
    stamp = GATE_BUILD / "build.stamp"
    sim_dir = GATE_BUILD / "sim"
    with open(GATE_BUILD.parent / ".gate_level.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        key = digest()
        if stamp.exists() and stamp.read_text() == key:
            return sim_dir
        stamp.unlink(missing_ok=True)
        write_wrapper(synthesize())
        cells = sorted(CELL_MODELS.glob("*RVT*.v")) + [CELL_MODELS / "empty.v"]
        assert len(cells) > 1 and all(path.exists() for path in cells), f"no ASAP7 cell models in {CELL_MODELS}"
        sources = cells + [GATE_BUILD / "fr_top_gates.v", GATE_BUILD / "fr_top_wrapper.v"]
        sources += [ROOT / model for model in fr_runner.TB_MODELS] + [ROOT / "dv/tb/fr_tb.sv"]
        get_runner("icarus").build(
            sources=sources,
            includes=[ROOT / "rtl/include"],
            hdl_toplevel="fr_tb",
            parameters={"NUM_NODES": NUM_NODES, "CHAIN_LEN": 16, "NUM_MEMS": len(SMALL_MEM_LIST),
                        "MEM_LIST": MEM_LIST},
            build_dir=sim_dir,
            timescale=("1ns", "1ps"),
            always=True,
        )
        stamp.write_text(key)
    return sim_dir


def gate_run(test_module, testcase=None):
    sim_dir = gate_build()
    label = f"{test_module}_{testcase or 'all'}"
    results = get_runner("icarus").test(
        test_module=test_module,
        hdl_toplevel="fr_tb",
        hdl_toplevel_lang="verilog",
        build_dir=sim_dir,
        test_dir=sim_dir,
        seed=1,
        testcase=testcase,
        extra_env={"FR_MEM_LIST": ",".join(f"{entry:08x}" for entry in SMALL_MEM_LIST), "FR_BUILD_NAME": "default"},
        results_xml=str(sim_dir / f"results_{label}.xml"),
    )
    total, failed = get_results(results)
    assert total > 0, f"{test_module}: no cocotb test ran"
    assert failed == 0, f"{test_module}: {failed} of {total} cocotb tests failed"


def output(dut, name):
    return getattr(dut.g_top.u_dut if name in TOP_ONLY_OUTPUTS else dut, name)


def unknown(dut):
    """Control outputs with an X or Z bit, with their values."""
    return {name: str(output(dut, name).value) for name in CONTROL_OUTPUTS
            if not output(dut, name).value.is_resolvable}


@cocotb.test()
async def test_reset_from_x(dut):
    """Every flop starts at X. Both resets are asserted, held and released, and every control output must be
    known from the first clk cycle in reset (the OTP address and bit from the third) through the fuse reload to
    200 cycles after repair-done."""
    dut.mem_en.value = 0
    dut.mem_we.value = 0
    dut.mem_addr.value = 0
    dut.mem_wdata.value = 0
    dut.tck.value = 0
    dut.tms.value = 1
    dut.tdi.value = 0
    dut.trst_n.value = 1
    dut.rst_n.value = 1
    dut.clk.value = 0
    await Timer(1, unit="ns")
    # no reset yet, so flop outputs must still be X, or the netlist did not start from X
    assert unknown(dut), "every control output known before reset"
    dut.rst_n.value = 0
    dut.trst_n.value = 0
    await Timer(1, unit="ns")
    cocotb.start_soon(Clock(dut.clk, CLK_PS, unit="ps").start())
    cocotb.start_soon(Clock(dut.tck, 20, unit="ns").start())
    problems = []

    for cycle in range(10):
        await FallingEdge(dut.clk)
        for name, value in unknown(dut).items():
            if cycle >= LATE_OUTPUTS.get(name, 0):
                problems.append(f"in reset, cycle {cycle}: {name} = {value}")
        for name, expected in IN_RESET.items():
            if cycle < LATE_OUTPUTS.get(name, 0):
                continue
            signal = output(dut, name)
            if signal.value.is_resolvable and int(signal.value) != expected:
                problems.append(f"in reset, cycle {cycle}: {name} = {int(signal.value)}, expected {expected}")

    dut.trst_n.value = 1
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    done_cycle = None
    for cycle in range(60000):
        await FallingEdge(dut.clk)
        for name, value in unknown(dut).items():
            problems.append(f"cycle {cycle} after reset: {name} = {value}")
        if len(problems) > 20:
            break
        if done_cycle is None and int(dut.sts_repair_done.value) == 1:
            done_cycle = cycle
        if done_cycle is not None and cycle >= done_cycle + 200:
            break
    if done_cycle is None and len(problems) <= 20:
        problems.append("sts_repair_done did not rise within 60,000 cycles")
    dut._log.info(f"repair-done {done_cycle} cycles after reset")
    for line in problems:
        print(line)
    assert not problems, f"{len(problems)} problems, first: {problems[0]}"


# About ten minutes each in Icarus, so they run with make pnr and make regression, outside CI
@pytest.mark.regression
def test_gate_reset_from_x():
    gate_run("test_gate_level")


@pytest.mark.regression
def test_gate_tap_top():
    """The top-level TAP test (IDCODE, BYPASS, SNAPSHOT) on the netlist."""
    gate_run("test_tap_top", "test_idcode_bypass_snapshot")
