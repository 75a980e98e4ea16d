"""Memory test and repair through the TAP on fr_tb: March runs, BIRA, fuses, reload and resets."""
import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, First, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import fr_mem_model as mm  # noqa: E402
import fr_runner  # noqa: E402
from fr_jtag import SEG_BIRA, SEG_FUSE, SEG_MBIST, SEG_TOP, FrJtag, field, set_field  # noqa: E402

CLK_PS = 1876
FAULT_SLOTS = 16

# A small list with the default list's structure: two steps per group, every latency, 144-bit and
# 8-bit words, 2, 4 and 8 columns, and step 0 shaped so that neither its tallest memory (32 rows)
# nor its widest (8 columns) sets both ranges. A March C- run is 3,200 cycles instead of 169,000.
SMALL_MEM_LIST = [
    0x0040_2020,  # 0: 32 x 4 words of 64 bits, latency 1, group 0
    0x0120_2010,  # 1: 16 x 4 of 32, latency 2, group 0
    0x0320_1020,  # 2: 32 x 2 of 32, latency 2, group 1
    0x0290_2010,  # 3: 16 x 4 of 144, latency 1, group 1
    0x0420_2020,  # 4: 32 x 4 of 32, latency 1, group 2
    0x0548_2010,  # 5: 16 x 4 of 72, latency 2, group 2
    0x0710_3010,  # 6: 16 x 8 of 16, latency 2, group 3
    0x0608_2010,  # 7: 16 x 4 of 8, latency 1, group 3
]


def env_mem_list():
    """The memory list the simulation was built with; empty means fr_top's default."""
    text = os.environ.get("FR_MEM_LIST", "")
    return [int(entry, 16) for entry in text.split(",")] if text else None


def clk_time(cycles):
    return Timer(cycles * CLK_PS, unit="ps")


async def wait_level(signal, level, cycles, what):
    """Wait for signal to reach level, at most cycles clk cycles, without waking every cycle."""
    if signal.value == level:
        return
    edge = RisingEdge(signal) if level else FallingEdge(signal)
    await First(edge, clk_time(cycles))
    assert signal.value == level, f"{what} after {cycles} cycles"


class MemBench:
    def __init__(self, dut, row_repair=None):
        if row_repair is None:
            row_repair = os.environ.get("FR_BUILD_NAME", "default") != "norow"
        self.dut = dut
        self.model = mm.System(env_mem_list(), row_repair=row_repair)
        self.mems = self.model.mems
        self.jtag = None
        self.top = dut.g_top.u_dut

    def cycle(self):
        return int(self.dut.cycle.value)

    # setup and resets

    async def start(self):
        dut = self.dut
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
        self.jtag = FrJtag(dut)
        # both resets fall before the first clk edge, so no checker sees random state
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        dut.trst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLK_PS, unit="ps").start())
        await ClockCycles(dut.clk, 4)

        # earlier tests of the same simulation leave faults, fuses and counts behind
        for m in range(len(self.mems)):
            self.set_faults(m, {})
        self.otp_load(0)
        for name in ["err_repulse", "err_pulse_width", "err_both", "err_addr_change", "err_no_idle",
                     "err_sense_width"]:
            getattr(dut.u_otp, name).value = 0
        dut.trst_n.value = 1
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await self.wait_repair_done()

    async def clk_reset(self, cycles=4):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, cycles)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.jtag.after_clk_reset()
        # the instruction store and background reset with the clk side
        self.loaded = None

    async def wait_repair_done(self, limit=60000):
        await wait_level(self.dut.sts_repair_done, 1, limit, "sts_repair_done never rose")

    # MBIST program and runs

    async def focus(self, seg):
        if self.jtag.open_mask != 1 << seg:
            await self.jtag.open(1 << seg)

    async def mbist_write(self, fields):
        await self.focus(SEG_MBIST)
        await self.jtag.write_fields(SEG_MBIST, fields, settle=24)

    async def load_program(self, elements, background):
        """Write the background words and instructions that differ from what the store holds."""
        loaded = getattr(self, "loaded", None) or ([0] * 16, 0)
        for index in range(5):
            word = background >> (32 * index) & 0xFFFFFFFF
            if word != loaded[1] >> (32 * index) & 0xFFFFFFFF:
                await self.mbist_write([(26, 1, 1), (27, 3, index), (30, 32, word)])
        for address, ins in enumerate(elements):
            if ins.encode() != loaded[0][address]:
                await self.mbist_write([(5, 1, 1), (6, 4, address), (10, 16, ins.encode())])
        words = list(loaded[0])
        for address, ins in enumerate(elements):
            words[address] = ins.encode()
        self.loaded = (words, background)
        self.elements = elements
        self.background = background

    async def run(self, fast=True):
        """START, wait for the end, return the MBIST segment; the model runs alongside."""
        dut = self.dut
        cycles = mm.run_cycles(self.mems, self.elements)
        await self.mbist_write([(0, 1, 1)])
        await wait_level(dut.sts_mbist_busy, 1, 2000, "MBIST did not start")
        started = self.cycle()
        limit = cycles * 2 + 40000
        await wait_level(dut.sts_mbist_busy, 0, limit, f"MBIST still busy ({cycles} operations)")
        self.last_run_cycles = self.cycle() - started
        self.fail_logs = self.model.run(self.elements, self.background, fast)
        await self.focus(SEG_MBIST)
        return await self.jtag.read_seg(SEG_MBIST)

    def check_mbist(self, value, label=""):
        problems = []
        if field(value, 62, 1):
            problems.append("BUSY still set")
        if not field(value, 63, 1):
            problems.append("DONE not set")
        expected_fail = int(any(self.model.mem_fail))
        if field(value, 64, 1) != expected_fail:
            problems.append(f"FAIL {field(value, 64, 1)}, expected {expected_fail}")
        mem_fail = field(value, 70, 16)
        expected = sum(bit << m for m, bit in enumerate(self.model.mem_fail))
        if mem_fail != expected:
            problems.append(f"MEM_FAIL {mem_fail:#06x}, expected {expected:#06x}")
        if int(self.dut.sts_mbist_fail.value) != expected_fail:
            problems.append(f"sts_mbist_fail {int(self.dut.sts_mbist_fail.value)}")
        return [f"{label}{p}" for p in problems]

    # BIRA results and the repair image

    async def read_image(self):
        """Per memory: (status, repair, changed, flag) from the BIRA segment.

        Each scan captures the memory selected by the scan before it and selects the next.
        """
        jtag = self.jtag
        if jtag.open_mask != 1 << SEG_BIRA:
            await jtag.open(1 << SEG_BIRA)
        image = []
        statuses = None
        count = len(self.mems)
        for number in range(count + 1):
            value = (await jtag.segnet({SEG_BIRA: number % count}))[SEG_BIRA]
            await jtag.idle(24)
            if number == 0:
                continue
            selected = field(value, 0, 4)
            assert selected == number - 1, f"BIRA segment shows MEM_SEL {selected}, expected {number - 1}"
            statuses = field(value, 4, 32)
            image.append((number - 1, [None, field(value, 36, 44), field(value, 80, 1), field(value, 81, 1)]))
        image = [entry for _, entry in sorted(image)]
        for m in range(count):
            image[m][0] = statuses >> (2 * m) & 3
        return image

    async def check_image(self, label="", flags=None):
        image = await self.read_image()
        problems = []
        for mem in self.mems:
            status, repair, changed, flag = image[mem.index]
            want = (self.model.status[mem.index], self.model.repairs[mem.index], self.model.changed[mem.index],
                    self.model.flags[mem.index])
            if (status, repair, changed, flag) != want:
                problems.append(
                    f"{label}memory {mem.index}: status {status} repair {mm.Repair.decode(repair)} changed {changed}"
                    f" flag {flag}; expected status {want[0]} repair {mm.Repair.decode(want[1])}"
                    f" changed {want[2]} flag {want[3]}")
        return problems

    # fault tables of the RAM models

    def array(self, m):
        return self.top.g_mem[m].u_coll.u_ram.u_array

    def set_faults(self, m, faults):
        """faults: {(physical row, column, physical bit): value}, also kept by the model."""
        assert len(faults) <= FAULT_SLOTS
        mem = self.mems[m]
        array = self.array(m)
        enable = 0
        values = 0
        for slot, ((prow, col, pbit), value) in enumerate(sorted(faults.items())):
            array.fault_addr[slot].value = prow * mem.cols + col
            array.fault_bit[slot].value = pbit
            enable |= 1 << slot
            values |= value << slot
        array.fault_value.value = values
        array.fault_enable.value = enable
        self.model.faults[m] = dict(faults)

    # OTP array

    def otp_words(self):
        return [int(self.dut.u_otp.fuse[w].value) for w in range(128)]

    def otp_load(self, array, weak=0):
        for index, word in enumerate(mm.array_to_words(array)):
            self.dut.u_otp.fuse[index].value = word
        for index, word in enumerate(mm.array_to_words(weak)):
            self.dut.u_otp.weak_bits[index].value = word

    def otp_errors(self):
        otp = self.dut.u_otp
        names = ["err_repulse", "err_pulse_width", "err_both", "err_addr_change", "err_no_idle", "err_sense_width"]
        return {name: int(getattr(otp, name).value) for name in names if int(getattr(otp, name).value)}

    async def fuse_status(self):
        await self.focus(SEG_FUSE)
        return await self.jtag.read_seg(SEG_FUSE)

    async def top_status(self):
        await self.focus(SEG_TOP)
        return await self.jtag.read_seg(SEG_TOP)

    async def program_fuses(self, limit=400000):
        dut = self.dut
        await self.focus(SEG_FUSE)
        await self.jtag.write_fields(SEG_FUSE, [(0, 1, 1)], settle=24)
        started = self.cycle()
        while True:
            value = await self.fuse_status()
            if not field(value, 14, 1):
                break
            # poll by time, so that nothing in Python runs per clk cycle
            await clk_time(2000)
            assert self.cycle() - started < limit, "fuse programming never finished"
        return value

    # functional port

    async def functional_write(self, m, address, data):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.mem_en.value = 1 << m
        dut.mem_we.value = 1 << m
        dut.mem_addr.value = address << (13 * m)
        dut.mem_wdata.value = data << (144 * m)
        await FallingEdge(dut.clk)
        dut.mem_en.value = 0
        dut.mem_we.value = 0

    async def functional_read(self, m, address):
        dut = self.dut
        mem = self.mems[m]
        await FallingEdge(dut.clk)
        dut.mem_en.value = 1 << m
        dut.mem_we.value = 0
        dut.mem_addr.value = address << (13 * m)
        await FallingEdge(dut.clk)
        dut.mem_en.value = 0
        for _ in range(mem.latency - 1):
            await FallingEdge(dut.clk)
        return int(dut.mem_rdata.value) >> (144 * m) & ((1 << mem.width) - 1)

    # repair chain monitor

    def watch_chain(self):
        self.chain_bits = []
        self.shift_cycles = []
        cocotb.start_soon(self._chain_monitor())

    async def _chain_monitor(self):
        # wake only while the chain shifts, which keeps the per-cycle Python work small
        dut = self.dut
        while True:
            await RisingEdge(self.top.rc_shift)
            while True:
                await FallingEdge(dut.clk)
                if self.top.rc_shift.value != 1:
                    break
                self.chain_bits.append(int(self.top.rc_chain.value) & 1)
                self.shift_cycles.append(self.cycle())

    def watch_steps(self):
        """Record every MBIST step as (start cycle, end cycle); a step still running has no end."""
        self.steps = []
        cocotb.start_soon(self._step_monitor())

    async def _step_monitor(self):
        dut = self.dut
        while True:
            await RisingEdge(self.top.mb_step_start)
            await FallingEdge(dut.clk)
            self.steps.append([self.cycle(), None])
            await RisingEdge(self.top.mb_step_end)
            await FallingEdge(dut.clk)
            self.steps[-1][1] = self.cycle()

    def shifts_in_steps(self):
        """Chain shift cycles that fall inside an MBIST step, from its start strobe to its end strobe."""
        inside = []
        for start, end in self.steps:
            inside += [c for c in self.shift_cycles if start <= c and (end is None or c <= end)]
        return inside

    def watch_edges(self, signal, rising=True):
        """A list that collects the clk cycle of every rising (or falling) edge of signal."""
        cycles = []

        async def monitor():
            while True:
                await (RisingEdge(signal) if rising else FallingEdge(signal))
                cycles.append(self.cycle())

        cocotb.start_soon(monitor())
        return cycles

    def check_chain(self, label=""):
        expected = self.model.chain()
        seen = self.chain_bits[-len(expected):]
        if len(self.chain_bits) < len(expected) or seen != expected:
            return [f"{label}repair chain: {len(self.chain_bits)} bits shifted, last {len(expected)} differ from the"
                    f" image ({sum(a != b for a, b in zip(seen, expected))} bits)"]
        return []


# fault maps small enough for the RAM model's table

def far_row(mem, rng):
    return mem.rows - 1 - rng.randrange(min(4, mem.rows))


def fault_map(rng, mem, kind):
    faults = {}

    def cell(row, col, bit, value=None):
        faults[(row, col, bit)] = rng.getrandbits(1) if value is None else value

    if kind == "cells":
        for _ in range(rng.randint(1, 3)):
            cell(rng.randrange(mem.rows), rng.randrange(mem.cols), rng.randrange(mem.width))
    elif kind == "row":
        row = far_row(mem, rng)
        for bit in rng.sample(range(mem.width), min(mem.width, 3)):
            cell(row, rng.randrange(mem.cols), bit)
        cell(rng.randrange(mem.rows), rng.randrange(mem.cols), rng.randrange(mem.width))
    elif kind == "col":
        bit = rng.randrange(mem.width)
        for row in rng.sample(range(mem.rows), 4):
            cell(row, rng.randrange(mem.cols), bit)
        cell(far_row(mem, rng), mem.cols - 1, rng.randrange(mem.width))
    elif kind == "unrepairable":
        rows = rng.sample(range(mem.rows), 5)
        bits = rng.sample(range(mem.width), min(mem.width, 5))
        for number, row in enumerate(rows):
            cell(row, rng.randrange(mem.cols), bits[number % len(bits)])
    elif kind == "spare":
        # defects only in the spare rows and spare IO bits, which a fresh memory never uses
        cell(mem.rows, rng.randrange(mem.cols), rng.randrange(mem.width + 2))
        cell(mem.rows + 1, rng.randrange(mem.cols), mem.width + 1)
    return faults


def solid_program():
    return [
        mm.Instruction([mm.W0]),
        mm.Instruction([mm.R0, mm.W1]),
        mm.Instruction([mm.R1], last=True),
    ]


def column_fast_program():
    """The solid test in column-fast order, up and down, ending with a row-fast read."""
    return [
        mm.Instruction([mm.W0], col_fast=True),
        mm.Instruction([mm.R0, mm.W1], down=True, col_fast=True),
        mm.Instruction([mm.R1, mm.W0], col_fast=True),
        mm.Instruction([mm.R0], down=True, last=True),
    ]


async def retest(bench, problems, label):
    bench_program = (bench.elements, bench.background)
    value = await bench.run()
    problems += bench.check_mbist(value, f"{label}: ")
    problems += await bench.check_image(f"{label}: ")
    return bench_program


def check_steps(bench):
    """Every run's steps were seen, and the repair chain never shifted inside one."""
    problems = []
    if not bench.steps or any(end is None for _, end in bench.steps):
        problems.append(f"step monitor: {len(bench.steps)} steps seen, some without an end")
    inside = bench.shifts_in_steps()
    if inside:
        problems.append(f"the repair chain shifted in {len(inside)} cycles inside MBIST steps, first at cycle "
                        f"{inside[0]}")
    return problems


def finish(problems):
    for line in problems:
        print(line)
    assert not problems, f"{len(problems)} mismatches, first: {problems[0]}"


@cocotb.test()
async def test_march_c(dut):
    """March C- on every memory with random maps, then a retest with the repairs applied."""
    bench = MemBench(dut)
    await bench.start()
    bench.watch_chain()
    rng = random.Random(1)
    kinds = ["row", "cells", "col", "unrepairable", "cells", "clean", "row", "spare"]
    for m, kind in enumerate(kinds):
        bench.set_faults(m, fault_map(rng, bench.mems[m], kind))
    await bench.load_program(mm.march_c_minus(), 0)
    problems = []
    value = await bench.run()
    print(f"March C- took about {bench.last_run_cycles} cycles, "
          f"{mm.run_cycles(bench.mems, bench.elements)} operations")
    problems += bench.check_mbist(value, "March C-: ")
    problems += await bench.check_image("March C-: ")
    problems += bench.check_chain("March C-: ")
    top = await bench.jtag.snapshot()
    if field(top, 11, 1) != 1 or field(top, 13, 1) != 1:
        problems.append(f"top segment {top:#x}: MBIST_DONE and UNREPAIRABLE expected")

    # retest in column-fast order: repaired memories pass
    await bench.load_program(column_fast_program(), 0x0123456789ABCDEF0123456789ABCDEF0123)
    value = await bench.run()
    problems += bench.check_mbist(value, "retest: ")
    problems += await bench.check_image("retest: ")
    for m, kind in enumerate(kinds):
        if kind != "unrepairable" and bench.model.mem_fail[m]:
            problems.append(f"model: memory {m} still fails after repair")
    finish(problems)


def far_faults(mem, m):
    """Defects in the last rows and columns of the step-0 memories of either list."""
    rows, cols, width = mem.rows, mem.cols, mem.width
    return {
        0: {(rows - 1, cols - 1, width - 1): 0},
        2: {(rows - 1, cols - 1, width - 1): 1},
        4: {(rows - 1, cols - 1, width - 1): 0, (rows - 2, 0, 5): 1, (rows - 3, 2, 5): 1, (rows - 4, 1, 5): 0},
        6: {(rows - 1, cols - 1, width - 1): 1, (rows - 2, cols - 1, 0): 0, (rows - 1, cols - 2, 7): 1},
    }[m]


@cocotb.test()
async def test_two_shapes_one_step(dut):
    """Memories of different shapes share step 0 (512 x 4 and 256 x 16 in the default list, 32 x 2 and
    16 x 8 in the small one); defects in the far rows and columns of each."""
    bench = MemBench(dut)
    await bench.start()
    rows, cols = mm.step_range(bench.mems, 0)
    assert all(not (mem.rows == rows and mem.cols == cols) for mem in mm.step_mems(bench.mems, 0)), \
        "no memory of step 0 sets both ranges"
    for m in (4, 6, 2, 0):
        bench.set_faults(m, far_faults(bench.mems[m], m))
    await bench.load_program(mm.checkerboard(), 0)
    problems = []
    value = await bench.run()
    problems += bench.check_mbist(value, "checkerboard: ")
    problems += await bench.check_image("checkerboard: ")
    for m in (0, 2, 4, 6):
        if not bench.model.mem_fail[m]:
            problems.append(f"model: memory {m} has no fail")
    value = await bench.run()
    problems += bench.check_mbist(value, "retest: ")
    problems += await bench.check_image("retest: ")
    finish(problems)


def legal_repair(rng, mem):
    repair = mm.Repair()
    cols = sorted(rng.sample(range(mem.width + 2), rng.randint(0, 2)))
    if cols:
        repair.c0v, repair.c0 = 1, cols[0]
    if len(cols) > 1:
        repair.c1v, repair.c1 = 1, cols[1]
    rows = rng.sample(range(mem.rows), 2)
    if rng.random() < 0.7:
        repair.r0v, repair.r0 = 1, rows[0]
    if rng.random() < 0.5:
        repair.r1v, repair.r1 = 1, rows[1]
    # a bad spare row may keep its row, when a column covers its fail, or have none
    repair.bad0 = int(rng.random() < 0.3)
    repair.bad1 = int(rng.random() < 0.3)
    return repair.encode()


async def check_fuse_segment(bench, problems, label):
    value = await bench.fuse_status()
    expected_flags = sum(f << m for m, f in enumerate(bench.model.flags))
    seen = {"FULL": field(value, 15, 1), "PROG_ERR": field(value, 16, 1), "REPAIR_DONE": field(value, 18, 1),
            "RECORDS": field(value, 19, 6), "FLAGS": field(value, 25, 16)}
    want = {"FULL": int(bench.model.full), "PROG_ERR": 0, "REPAIR_DONE": 1,
            "RECORDS": mm.used_slots(bench.model.array), "FLAGS": expected_flags}
    for name, number in want.items():
        if seen[name] != number:
            problems.append(f"{label}fuse {name} {seen[name]}, expected {number}")
    top = await bench.jtag.snapshot()
    if field(top, 16, 1) != int(any(bench.model.flags)):
        problems.append(f"{label}top FUSE_FLAG {field(top, 16, 1)}")


async def reset_and_reload(bench, problems, label):
    await bench.clk_reset()
    await bench.wait_repair_done()
    bench.model.reload()
    # FULL and PROG_ERR are clk-side state, so rst_n clears them
    bench.model.full = False
    problems += await bench.check_image(f"{label}: ")
    problems += bench.check_chain(f"{label}: ")
    await check_fuse_segment(bench, problems, f"{label}: ")


def check_otp(bench, problems, label):
    words = bench.otp_words()
    expected = mm.array_to_words(bench.model.array)
    if words != expected:
        wrong = [w for w in range(128) if words[w] != expected[w]]
        problems.append(f"{label}: OTP words {wrong[:6]} differ, e.g. word {wrong[0]} {words[wrong[0]]:#010x}"
                        f" expected {expected[wrong[0]]:#010x}")
    errors = bench.otp_errors()
    if errors:
        problems.append(f"{label}: OTP model errors {errors}")


@cocotb.test()
async def test_fuse_program_reload(dut):
    """Program the repairs, reload them after reset, retest, then a second pass on a used spare."""
    bench = MemBench(dut)
    await bench.start()
    bench.watch_chain()
    rng = random.Random(3)
    kinds = {0: "row", 2: "cells", 3: "col", 5: "cells", 7: "row", 6: "unrepairable"}
    for m, kind in kinds.items():
        bench.set_faults(m, fault_map(rng, bench.mems[m], kind))
    await bench.load_program(mm.checkerboard(), 0)
    problems = []
    value = await bench.run()
    problems += bench.check_mbist(value, "first pass: ")
    problems += await bench.check_image("first pass: ")

    pulses = int(dut.u_otp.pulse_count.value)
    await bench.program_fuses()
    bench.model.program()
    check_otp(bench, problems, "first pass")
    print(f"first pass burned {int(dut.u_otp.pulse_count.value) - pulses} pulses")
    await check_fuse_segment(bench, problems, "after PROGRAM: ")
    problems += await bench.check_image("after PROGRAM: ")

    await reset_and_reload(bench, problems, "reload 1")
    await bench.load_program(mm.checkerboard(), 0)
    value = await bench.run()
    problems += bench.check_mbist(value, "retest 1: ")
    problems += await bench.check_image("retest 1: ")
    for m in kinds:
        if kinds[m] != "unrepairable" and bench.model.mem_fail[m]:
            problems.append(f"model: memory {m} fails its retest")

    # new defect in the spare row that memory 0 now uses
    repair = mm.Repair.decode(bench.model.repairs[0])
    spare = 0 if repair.r0v else 1
    faults = dict(bench.model.faults[0])
    faults[(bench.mems[0].rows + spare, 1, 9)] = 1
    bench.set_faults(0, faults)
    value = await bench.run()
    problems += bench.check_mbist(value, "second pass: ")
    problems += await bench.check_image("second pass: ")
    if bench.model.status[0] != mm.REPAIRED:
        problems.append("model: the used spare's defect gave no new repair")
    await bench.program_fuses()
    bench.model.program()
    check_otp(bench, problems, "second pass")
    await reset_and_reload(bench, problems, "reload 2")
    await bench.load_program(mm.checkerboard(), 0)
    value = await bench.run()
    problems += bench.check_mbist(value, "retest 2: ")
    finish(problems)


def spare_row_faults(bench):
    """Three memories whose spare rows fail in later passes, by pass: {memory: {cell: value}}.

    Memory 7 is the review case: row 5 takes spare row 0, spare row 0 fails and row 5 moves to spare row 1,
    then row 9 fails in one bit and must take a column, because spare row 0 is bad and a spare row 0 under
    row 9 would fail its retest. Memory 0 has both spare rows in use and each fails in a later pass, so
    columns cover them and both keep their rows. Memory 5 starts from a fuse record with spare row 1 bad
    under row 7 behind an old skip and spare row 0 free, so a wide row takes spare row 0.
    """
    rows7 = bench.mems[7].rows
    rows0 = bench.mems[0].rows
    rows5 = bench.mems[5].rows
    return [
        {7: {(5, 0, 1): 1, (5, 1, 4): 0, (5, 2, 6): 1},
         0: {(5, 0, 3): 1, (5, 1, 20): 0, (5, 3, 50): 1, (12, 2, 7): 0, (12, 0, 33): 1, (12, 1, 63): 1},
         5: {(11, 0, 2): 1, (11, 1, 40): 0, (11, 3, 71): 1}},
        {7: {(rows7, 2, 3): 1},
         0: {(rows0, 1, 10): 1}},
        {7: {(9, 1, 2): 0},
         0: {(rows0 + 1, 3, 40): 0},
         5: {(rows5 + 1, 2, 30): 1}},
    ]


@cocotb.test()
async def test_bad_spare_rows_three_passes(dut):
    """Three passes with programming between them and a reload at the end: each retest passes, the image
    and the fuses equal the model's, and the reload brings back the cumulative repair with its bad bits."""
    bench = MemBench(dut)
    assert len(bench.mems) == 8 and bench.model.row_repair
    await bench.start()
    bench.watch_chain()
    bench.watch_steps()
    problems = []

    # memory 5's earlier repair: spare row 1 failed under row 7 and an old skip of column 12 covers it
    mem5 = bench.mems[5]
    earlier = mm.Repair(c0v=1, c0=12, r1v=1, r1=7, bad1=1)
    repairs = [0] * 8
    repairs[5] = earlier.encode()
    array, _ = mm.program_pass(0, repairs, [0, 0, 0, 0, 0, 1, 0, 0])
    bench.otp_load(array)
    bench.model.array = array
    await reset_and_reload(bench, problems, "preloaded")
    faults = {m: {} for m in range(8)}
    faults[5][(mem5.rows + 1, 1, 12)] = 1

    await bench.load_program(solid_program(), 0)
    history = []
    for number, added in enumerate(spare_row_faults(bench), start=1):
        label = f"pass {number}"
        for m, cells in added.items():
            faults[m].update(cells)
            bench.set_faults(m, faults[m])
        value = await bench.run()
        problems += bench.check_mbist(value, f"{label}: ")
        problems += await bench.check_image(f"{label}: ")
        problems += bench.check_chain(f"{label}: ")
        for m in added:
            if bench.model.status[m] != mm.REPAIRED:
                problems.append(f"model: {label} gives memory {m} status {mm.STATUS_NAMES[bench.model.status[m]]}")
        history.append([mm.Repair.decode(r) for r in bench.model.repairs])

        await retest(bench, problems, f"{label} retest")
        if any(bench.model.mem_fail):
            problems.append(f"model: {label} retest fails in memories {bench.model.mem_fail}")

        await bench.program_fuses()
        bench.model.program()
        check_otp(bench, problems, label)
        await check_fuse_segment(bench, problems, f"{label} PROGRAM: ")
        problems += await bench.check_image(f"{label} PROGRAM: ")

    # the scenario did what it is for, in the model
    wanted = [
        (7, 0, mm.Repair(r0v=1, r0=5)),
        (7, 1, mm.Repair(r1v=1, r1=5, bad0=1)),
        (7, 2, mm.Repair(c0v=1, c0=2, r1v=1, r1=5, bad0=1)),
        (0, 1, mm.Repair(c0v=1, c0=10, r0v=1, r0=5, r1v=1, r1=12, bad0=1)),
        (0, 2, mm.Repair(c0v=1, c0=10, c1v=1, c1=40, r0v=1, r0=5, r1v=1, r1=12, bad0=1, bad1=1)),
        (5, 0, mm.Repair(c0v=1, c0=12, r0v=1, r0=11, r1v=1, r1=7, bad1=1)),
    ]
    for m, number, repair in wanted:
        if history[number][m] != repair:
            problems.append(f"model: memory {m} after pass {number + 1} has {history[number][m]}, scenario wants {repair}")

    cumulative = list(bench.model.repairs)
    await reset_and_reload(bench, problems, "reload")
    if bench.model.repairs != cumulative:
        problems.append("model: the reload does not give back the cumulative repair")
    await bench.load_program(mm.march_c_minus(), 0)
    await retest(bench, problems, "retest after reload")
    if any(bench.model.mem_fail):
        problems.append(f"model: the retest after reload fails in memories {bench.model.mem_fail}")
    problems += check_steps(bench)
    finish(problems)


def random_defects(rng, mem, repair_value, second):
    """Physical stuck-at cells of one memory for one pass, drawn in logical positions and placed where the
    current repair puts them; the second pass also hits the spare rows and replacement columns in use."""
    repair = mm.Repair.decode(repair_value)
    row, col, bit = rng.randrange(mem.rows), rng.randrange(mem.cols), rng.randrange(mem.width)
    kind = rng.choice(["clean", "cells", "cells", "row", "column", "cluster", "unrepairable"])
    cells = []
    if kind == "cells":
        cells = [(rng.randrange(mem.rows), rng.randrange(mem.cols), rng.randrange(mem.width))
                 for _ in range(rng.randint(1, 3))]
    elif kind == "row":
        cells = [(row, rng.randrange(mem.cols), b) for b in rng.sample(range(mem.width), 3)]
    elif kind == "column":
        cells = [(r, rng.randrange(mem.cols), bit) for r in rng.sample(range(mem.rows), rng.randint(2, 4))]
    elif kind == "cluster":
        first = rng.randrange(mem.rows - 2)
        low = rng.randrange(mem.width - 2)
        cells = [(r, col, b) for r in range(first, first + rng.choice([2, 3]))
                 for b in range(low, low + rng.choice([2, 3]))]
    elif kind == "unrepairable":
        rows = rng.sample(range(mem.rows), 5)
        bits = rng.sample(range(mem.width), 5)
        cells = [(r, rng.randrange(mem.cols), b) for r, b in zip(rows, bits)]
    faults = {}
    for r, c, b in cells:
        faults[(repair.row_map(r, mem.rows)[0], c, repair.phys_col(b))] = rng.getrandbits(1)
    if second:
        for spare in (0, 1):
            if repair.spare_row(spare)[0] and rng.random() < 0.5:
                faults[(mem.rows + spare, rng.randrange(mem.cols), rng.randrange(mem.width + 2))] = 1
                kind += f", spare row {spare}"
        used = {repair.phys_col(b) for b in range(mem.width)}
        for column in (mem.width, mem.width + 1):
            if column in used and rng.random() < 0.3:
                faults[(rng.randrange(mem.rows), rng.randrange(mem.cols), column)] = 0
                kind += f", column {column}"
    return faults, kind


def random_program(rng):
    """A March program that reads both values at every cell, so a repair of its fails passes its retest."""
    background = rng.getrandbits(144)
    choice = rng.randrange(4)
    if choice == 0:
        return mm.march_c_minus(col_fast=bool(rng.getrandbits(1)), background=rng.randrange(4)), background
    if choice == 1:
        return mm.checkerboard(), background
    if choice == 2:
        return column_fast_program(), background
    return solid_program(), background


@cocotb.test()
async def test_random_two_passes(dut):
    """Random defects on every memory in two passes, the second on top of the first's repairs and spares,
    programmed after each pass, reloaded at the end and retested, all against the model."""
    seed = int(os.environ.get("FR_MEM_SEED", "1"))
    rng = random.Random(seed)
    bench = MemBench(dut)
    await bench.start()
    bench.watch_chain()
    bench.watch_steps()
    problems = []
    faults = {mem.index: {} for mem in bench.mems}
    for number in (1, 2):
        label = f"seed {seed} pass {number}"
        kinds = []
        for mem in bench.mems:
            while True:
                added, kind = random_defects(rng, mem, bench.model.repairs[mem.index], number == 2)
                if len({**faults[mem.index], **added}) <= FAULT_SLOTS:
                    break
            faults[mem.index].update(added)
            bench.set_faults(mem.index, faults[mem.index])
            kinds.append(kind)
        elements, background = random_program(rng)
        await bench.load_program(elements, background)
        value = await bench.run()
        print(f"{label}: defects {kinds}, status {[mm.STATUS_NAMES[s] for s in bench.model.status]}")
        problems += bench.check_mbist(value, f"{label}: ")
        problems += await bench.check_image(f"{label}: ")
        problems += bench.check_chain(f"{label}: ")

        repaired = [m for m, status in enumerate(bench.model.status) if status in (mm.REPAIRED, mm.CLEAN)]
        await retest(bench, problems, f"{label} retest")
        still = [m for m in repaired if bench.model.mem_fail[m]]
        if still:
            problems.append(f"model: {label} retest fails in repaired memories {still}")

        await bench.program_fuses()
        bench.model.program()
        check_otp(bench, problems, label)
        await check_fuse_segment(bench, problems, f"{label} PROGRAM: ")

    cumulative = list(bench.model.repairs)
    await reset_and_reload(bench, problems, f"seed {seed} reload")
    if bench.model.repairs != cumulative:
        problems.append("model: the reload does not give back the cumulative repair")
    await bench.load_program(mm.march_c_minus(), 0)
    await retest(bench, problems, f"seed {seed} retest after reload")
    problems += check_steps(bench)
    finish(problems)


def popcount(value):
    return bin(value).count("1")


@cocotb.test()
async def test_program_with_reload(dut):
    """PROGRAM alone lets a run start during the pass, and its step ends shift the chain; PROGRAM and RELOAD
    in one write hold repair-done low from the write to the end of the reload, so every START in between
    is refused; START in the same scan as PROGRAM and RELOAD runs and the fuse update is refused. The chain
    never shifts inside a step, and the fuses, image and chain equal the model's."""
    bench = MemBench(dut)
    assert len(bench.mems) == 8 and bench.model.row_repair
    await bench.start()
    bench.watch_chain()
    bench.watch_steps()
    jtag = bench.jtag
    problems = []
    busy_rises = bench.watch_edges(dut.sts_mbist_busy)
    done_falls = bench.watch_edges(dut.sts_repair_done, rising=False)
    done_rises = bench.watch_edges(dut.sts_repair_done)
    pulses = bench.watch_edges(dut.otp_prog)
    senses = bench.watch_edges(dut.otp_sense)

    # A long pulse and sense stretch programming and the reload (about 2,300 cycles) past the
    # 2,000 cycles of one segment write, so that a START can land in either.
    await jtag.write_fields(SEG_FUSE, [(2, 8, 40), (10, 4, 15)], settle=24)

    # first pass: repairs on four memories
    rng = random.Random(8)
    for m, kind in {0: "row", 3: "cells", 5: "col", 6: "row"}.items():
        bench.set_faults(m, fault_map(rng, bench.mems[m], kind))
    await bench.load_program(solid_program(), 0)
    value = await bench.run()
    problems += bench.check_mbist(value, "pass 1: ")
    problems += await bench.check_image("pass 1: ")

    # PROGRAM alone, and a retest started once the first pulse is out; the retest changes no repair, so
    # the records do not depend on when its steps end
    await jtag.open(1 << SEG_MBIST | 1 << SEG_FUSE)
    mark = len(pulses)
    falls = len(done_falls)
    # the settle runs TCK on, which the update needs to cross to clk
    await jtag.write_fields(SEG_FUSE, [(0, 1, 1)], settle=24)
    await wait_level(dut.otp_prog, 1, 20000, "PROGRAM sent no pulse")
    await jtag.write_fields(SEG_MBIST, [(0, 1, 1)], settle=24)
    await wait_level(dut.sts_mbist_busy, 1, 4000, "START during a PROGRAM alone was not taken")
    started = bench.cycle()
    # the bound of bench.run(), so that the default memory list gets its longer steps
    limit = 2 * mm.run_cycles(bench.mems, bench.elements) + 40000
    await wait_level(dut.sts_mbist_busy, 0, limit, "the run during PROGRAM never ended")
    value = await jtag.read_seg(SEG_MBIST)
    while field(await jtag.read_seg(SEG_FUSE), 14, 1):
        await clk_time(2000)
    if not any(cycle > started for cycle in pulses[mark:]):
        problems.append("PROGRAM alone: no pulse after the run started, so the two did not overlap")
    if len(done_falls) != falls:
        problems.append("PROGRAM alone: repair-done fell")
    bench.model.program()
    bench.fail_logs = bench.model.run(bench.elements, bench.background)
    if any(bench.model.mem_fail):
        problems.append(f"model: the retest during PROGRAM fails in memories {bench.model.mem_fail}")
    problems += bench.check_mbist(value, "run during PROGRAM: ")
    problems += await bench.check_image("run during PROGRAM: ")
    problems += bench.check_chain("run during PROGRAM: ")
    check_otp(bench, problems, "PROGRAM alone")
    await check_fuse_segment(bench, problems, "PROGRAM alone: ")

    # second pass on other memories
    for m, kind in {1: "row", 2: "cells", 4: "col", 7: "row"}.items():
        bench.set_faults(m, fault_map(rng, bench.mems[m], kind))
    value = await bench.run()
    problems += bench.check_mbist(value, "pass 2: ")
    problems += await bench.check_image("pass 2: ")
    before = bench.model.array
    bench.model.program()
    burns = popcount(bench.model.array) - popcount(before)
    if burns < 40:
        problems.append(f"model: the second pass burns only {burns} bits, too few to overlap a START")

    # PROGRAM and RELOAD in one write, then STARTs until repair-done rises, each read back while it is low
    await jtag.open(1 << SEG_MBIST | 1 << SEG_FUSE)
    mark = len(pulses)
    sense_mark = len(senses)
    busy_mark = len(busy_rises)
    falls, rises = len(done_falls), len(done_rises)
    await jtag.write_fields(SEG_FUSE, [(0, 1, 1), (1, 1, 1)], settle=24)
    written = bench.cycle()
    attempts = []
    while len(done_rises) == rises:
        await jtag.write_fields(SEG_MBIST, [(0, 1, 1)], settle=16)
        if len(done_rises) == rises:
            attempts.append(bench.cycle())
            value = await jtag.read_seg(SEG_MBIST, settle=0)
            if not field(value, 65, 1) or field(value, 62, 1):
                problems.append(f"START at cycle {attempts[-1]}: MBIST REFUSED {field(value, 65, 1)}, BUSY "
                                f"{field(value, 62, 1)} while repair-done is low")
        assert bench.cycle() - written < 400000, "repair-done never rose after PROGRAM with RELOAD"
    # The last START can reach the clk side just after repair-done rises, and then it runs.
    await clk_time(200)
    rise_cycle = done_rises[rises]
    early = [c for c in busy_rises[busy_mark:] if c <= rise_cycle]
    late = [c for c in busy_rises[busy_mark:] if c > rise_cycle]
    if early:
        problems.append(f"MBIST started during PROGRAM with RELOAD, at cycles {early}")
    if late:
        await wait_level(dut.sts_mbist_busy, 0, limit, "the run after PROGRAM with RELOAD never ended")
    value = await jtag.read_seg(SEG_MBIST)
    if not late:
        problems += bench.check_mbist(value, "after the refused STARTs: ")
    elif field(value, 65, 1):
        problems.append("MBIST REFUSED still set after the START that ran")

    new_pulses = pulses[mark:]
    new_senses = senses[sense_mark:]
    fall = done_falls[falls:]
    rise = done_rises[rises:]
    if len(fall) != 1 or len(rise) != 1 or len(new_pulses) != burns:
        problems.append(f"PROGRAM with RELOAD: repair-done fell {len(fall)} and rose {len(rise)} times, "
                        f"{len(new_pulses)} pulses for {burns} bits")
    else:
        if not fall[0] < min(new_pulses + new_senses):
            problems.append("repair-done fell after the first OTP operation of PROGRAM with RELOAD")
        if not rise[0] > max(new_pulses + new_senses):
            problems.append("repair-done rose before the last OTP operation of the reload")
        last_pulse = max(new_pulses)
        during_program = [c for c in attempts if fall[0] < c < last_pulse]
        during_reload = [c for c in attempts if last_pulse < c < rise[0]]
        print(f"PROGRAM with RELOAD: write at cycle {written}, repair-done low {fall[0]} to {rise[0]}, "
              f"pulses {min(new_pulses)} to {last_pulse}, STARTs at {attempts}")
        if not during_program or not during_reload:
            problems.append(f"STARTs did not land in both halves: {len(during_program)} while programming, "
                            f"{len(during_reload)} while reloading")

    bench.model.reload()
    check_otp(bench, problems, "PROGRAM with RELOAD")
    problems += bench.check_chain("PROGRAM with RELOAD: ")
    if late:
        print(f"the last START reached MBIST after repair-done rose, at cycle {late[0]}, and ran")
        bench.fail_logs = bench.model.run(bench.elements, bench.background)
        problems += bench.check_mbist(value, "run after PROGRAM with RELOAD: ")
    problems += await bench.check_image("PROGRAM with RELOAD: ")
    await check_fuse_segment(bench, problems, "PROGRAM with RELOAD: ")

    # a START after repair-done runs, and the reloaded repairs pass their retest
    await retest(bench, problems, "retest after PROGRAM with RELOAD")
    if any(bench.model.mem_fail):
        problems.append(f"model: the retest after PROGRAM with RELOAD fails in memories {bench.model.mem_fail}")

    # START and PROGRAM with RELOAD in one scan: the MBIST segment crosses first and starts the run, so
    # the fuse update finds MBIST busy and is refused
    await jtag.open(1 << SEG_MBIST | 1 << SEG_FUSE)
    sense_mark = len(senses)
    falls = len(done_falls)
    await jtag.segnet({SEG_MBIST: set_field(jtag.shadow[SEG_MBIST], 0, 1, 1),
                       SEG_FUSE: set_field(jtag.shadow[SEG_FUSE], 0, 2, 0b11)})
    await jtag.idle(24)
    await wait_level(dut.sts_mbist_busy, 1, 4000, "START sent with PROGRAM and RELOAD did not run")
    await wait_level(dut.sts_mbist_busy, 0, limit, "the run sent with PROGRAM and RELOAD never ended")
    value = await jtag.read_seg(SEG_MBIST)
    fuse = await jtag.read_seg(SEG_FUSE)
    bench.fail_logs = bench.model.run(bench.elements, bench.background)
    problems += bench.check_mbist(value, "START with PROGRAM and RELOAD: ")
    problems += await bench.check_image("START with PROGRAM and RELOAD: ")
    if not field(fuse, 17, 1) or len(senses) != sense_mark or len(done_falls) != falls:
        problems.append(f"PROGRAM with RELOAD sent with START: fuse REFUSED {field(fuse, 17, 1)}, "
                        f"{len(senses) - sense_mark} senses, repair-done fell {len(done_falls) - falls} times")
    problems += check_steps(bench)
    finish(problems)


@cocotb.test()
async def test_fuse_full(dut):
    """PROGRAM that does not fit sets FULL and burns nothing; one that fits exactly fills the array."""
    bench = MemBench(dut)
    assert len(bench.mems) == 8, "the slot counts below are worked out for eight memories"
    assert mm.REC_SLOTS == 58
    rng = random.Random(4)
    array = 0
    # seven passes fill 55 of the 58 slots
    for number in range(7):
        repairs = [legal_repair(rng, mem) for mem in bench.mems]
        if number >= 5:
            # the last passes leave most memories unrepaired, so new defects there are visible
            repairs = [repairs[m] if m == 6 else 0 for m in range(8)]
        changed = [1] * 7 + [int(number < 6)]
        array, full = mm.program_pass(array, repairs, changed)
        assert not full
    assert mm.used_slots(array) == 55
    await bench.start()
    bench.watch_chain()
    bench.otp_load(array)
    bench.model.array = array
    problems = []
    await reset_and_reload(bench, problems, "preloaded")

    # four new repairs, three free slots
    for m in (1, 3, 5, 7):
        bench.set_faults(m, fault_map(rng, bench.mems[m], "cells"))
    await bench.load_program(solid_program(), 0)
    await bench.run()
    problems += await bench.check_image("four repairs: ")
    pulses = int(dut.u_otp.pulse_count.value)
    await bench.program_fuses()
    bench.model.program()
    if not bench.model.full:
        problems.append("model: the pass should not fit")
    if int(dut.u_otp.pulse_count.value) != pulses:
        problems.append("PROGRAM pulsed the OTP although the pass did not fit")
    check_otp(bench, problems, "full")
    await check_fuse_segment(bench, problems, "full: ")

    # three new repairs fill the array exactly
    await reset_and_reload(bench, problems, "after full")
    for m in range(8):
        bench.set_faults(m, {})
    for m in (0, 2, 4):
        bench.set_faults(m, fault_map(rng, bench.mems[m], "cells"))
    await bench.load_program(solid_program(), 0)
    await bench.run()
    await bench.program_fuses()
    bench.model.program()
    check_otp(bench, problems, "exact fill")
    await check_fuse_segment(bench, problems, "exact fill: ")
    await reset_and_reload(bench, problems, "reload of a full array")
    finish(problems)


def watch_pulses(bench):
    """A list that collects (clk cycle, array bit) at the rise of every program pulse."""
    dut = bench.dut
    log = []

    async def monitor():
        while True:
            await RisingEdge(dut.otp_prog)
            log.append((bench.cycle(), int(dut.otp_addr.value) * 32 + int(dut.otp_bit.value)))

    cocotb.start_soon(monitor())
    return log


def cells_through_repair(rng, mem, repair_value):
    """One to three stuck-at-1 cells at random logical positions, placed where the current repair puts them."""
    repair = mm.Repair.decode(repair_value)
    faults = {}
    for _ in range(rng.randint(1, 3)):
        row, col, bit = rng.randrange(mem.rows), rng.randrange(mem.cols), rng.randrange(mem.width)
        faults[(repair.row_map(row, mem.rows)[0], col, repair.phys_col(bit))] = 1
    return faults


def write_read_program():
    """Write 0 and read it back, which finds stuck-at-1 cells in half the cycles of the solid test."""
    return [mm.Instruction([mm.W0]), mm.Instruction([mm.R0], last=True)]


@cocotb.test()
async def test_program_fills_during_run(dut):
    """The array one pass from full: PROGRAM alone fills it exactly while a run started during the pass makes
    memories below and above the record being programmed REPAIRED. Those keep their changed bits, the next
    PROGRAM finds the array full, and a RELOAD gives back the programmed repairs."""
    bench = MemBench(dut)
    assert len(bench.mems) == 8 and bench.model.row_repair
    assert mm.REC_SLOTS == 58
    rng = random.Random(13)
    # The write programs the step-1 memories and step 0 of the run repairs the others, so whichever of
    # the records of memories 1, 3 and 5 is being programmed when step 0 ends, repaired memories lie
    # below it and above it.
    written = (1, 3, 5, 7)
    during = (0, 2, 4, 6)
    first_slot = mm.REC_SLOTS - len(written)

    # earlier passes with one spare column each on memories 0, 6 and 7 fill all but the write's slots
    array = 0
    while mm.used_slots(array) < first_slot:
        members = (0, 6, 7)[:first_slot - mm.used_slots(array)]
        repairs = [0] * 8
        for m in members:
            repairs[m] = mm.Repair(c0v=1, c0=rng.randrange(bench.mems[m].width + 2)).encode()
        array, _ = mm.program_pass(array, repairs, [int(m in members) for m in range(8)])
    assert mm.used_slots(array) == first_slot

    await bench.start()
    bench.watch_chain()
    bench.watch_steps()
    jtag = bench.jtag
    problems = []
    bench.otp_load(array)
    bench.model.array = array
    await reset_and_reload(bench, problems, "preloaded")
    pulses = watch_pulses(bench)
    senses = bench.watch_edges(dut.otp_sense)
    busy_rises = bench.watch_edges(dut.sts_mbist_busy)
    done_falls = bench.watch_edges(dut.sts_repair_done, rising=False)

    # A long pulse and sense stretch the pass (about 46 cycles a bit), so that step 0 of a run
    # started right after the write ends while the records of memories 1 to 5 are programmed.
    await jtag.write_fields(SEG_FUSE, [(2, 8, 40), (10, 4, 15)], settle=24)

    # first run: the repairs that the write will program
    for m in written:
        bench.set_faults(m, cells_through_repair(rng, bench.mems[m], bench.model.repairs[m]))
    await bench.load_program(write_read_program(), 0)
    value = await bench.run()
    problems += bench.check_mbist(value, "first run: ")
    problems += await bench.check_image("first run: ")
    if tuple(m for m in range(8) if bench.model.changed[m]) != written:
        problems.append(f"model: the first run changes {bench.model.changed}, the scenario wants {written}")

    # defects for the run during the pass
    for m in during:
        bench.set_faults(m, cells_through_repair(rng, bench.mems[m], bench.model.repairs[m]))

    # PROGRAM alone, then START in the next scan, which opens only the MBIST segment to be short
    await jtag.open(1 << SEG_FUSE)
    mark = len(pulses)
    sense_mark = len(senses)
    busy_mark = len(busy_rises)
    step_mark = len(bench.steps)
    await jtag.segnet({SEG_FUSE: set_field(jtag.shadow[SEG_FUSE], 0, 1, 1)}, next_open=1 << SEG_MBIST)
    await jtag.segnet({SEG_MBIST: set_field(jtag.shadow[SEG_MBIST], 0, 1, 1)})
    # TCK must run on for the update to cross to clk
    await jtag.idle(24)
    await wait_level(dut.sts_mbist_busy, 1, 4000, "START during the pass was not taken")
    await wait_level(dut.sts_mbist_busy, 0, 40000, "the run during the pass never ended")
    value = await jtag.read_seg(SEG_MBIST)
    while field(await jtag.read_seg(SEG_FUSE), 14, 1):
        await clk_time(2000)

    expected_before = bench.model.array
    bench.model.program()
    bench.fail_logs = bench.model.run(bench.elements, bench.background)
    for m in during:
        if bench.model.status[m] != mm.REPAIRED:
            problems.append(f"model: memory {m} is {mm.STATUS_NAMES[bench.model.status[m]]} after the run")
    for m in written:
        if bench.model.mem_fail[m]:
            problems.append(f"model: memory {m} fails its retest during the pass")

    # the scenario: START inside the pass, and step 0's results land while one record is programmed
    new_pulses = pulses[mark:]
    steps = bench.steps[step_mark:]
    starts = busy_rises[busy_mark:]
    slots = sorted({bit // mm.REC_W for _, bit in new_pulses})
    pass_start = senses[sense_mark] if len(senses) > sense_mark else None
    if len(starts) != 1 or not new_pulses or pass_start is None or not pass_start < starts[0] < new_pulses[-1][0]:
        problems.append(f"START at {starts} is not inside the pass (first sense {pass_start}, pulses "
                        f"{new_pulses[0][0] if new_pulses else None} to {new_pulses[-1][0] if new_pulses else None})")
    elif len(steps) != 2 or steps[0][1] is None:
        problems.append(f"{len(steps)} steps seen in the run during the pass")
    else:
        step_end = steps[0][1]
        # the analysis and the image write follow mb_step_end by at most 64 cycles
        at_end = [bit // mm.REC_W for cycle, bit in new_pulses if cycle <= step_end]
        after = [bit // mm.REC_W for cycle, bit in new_pulses if cycle > step_end + 64]
        print(f"pass: first sense {pass_start}, pulses {new_pulses[0][0]} to {new_pulses[-1][0]} in slots {slots}, "
              f"START {starts[0]}, "
              f"steps {steps}, slot at the step end {at_end[-1] if at_end else None}, "
              f"slot 64 cycles later {after[0] if after else None}")
        for slot in slots:
            cycles = [cycle for cycle, bit in new_pulses if bit // mm.REC_W == slot]
            print(f"  slot {slot}: {len(cycles)} pulses, cycles {cycles[0]} to {cycles[-1]}")
        # the records being programmed while step 0's results land, and the memories on either side of them
        position = {at_end[-1] if at_end else None, after[0] if after else None}
        inner = set(range(first_slot, first_slot + len(written) - 1))
        if not position <= inner:
            problems.append(f"scenario: step 0 ended at cycle {step_end} with slots {position} being programmed, "
                            f"not within slots {sorted(inner)}")
        else:
            records = [written[slot - first_slot] for slot in sorted(position)]
            print(f"step 0 results landed during the records of memories {records}: memories "
                  f"{[m for m in during if m < records[0]]} below and {[m for m in during if m > records[-1]]} above")

    # exactly the write's records, nothing past the last slot and nothing wrapped into used slots
    outside = [bit for _, bit in new_pulses if not first_slot * mm.REC_W <= bit < mm.REC_SLOTS * mm.REC_W]
    if outside:
        problems.append(f"the pass pulsed array bits {outside[:6]} outside slots {first_slot} to {mm.REC_SLOTS - 1}")
    burns = popcount(bench.model.array) - popcount(expected_before)
    if len(new_pulses) != burns:
        problems.append(f"the pass sent {len(new_pulses)} pulses for {burns} bits")
    if mm.used_slots(bench.model.array) != mm.REC_SLOTS:
        problems.append("model: the pass does not fill the array")
    problems += bench.check_mbist(value, "run during the pass: ")
    problems += await bench.check_image("run during the pass: ")
    problems += bench.check_chain("run during the pass: ")
    check_otp(bench, problems, "pass that fills the array")
    await check_fuse_segment(bench, problems, "pass that fills the array: ")

    # the second PROGRAM finds the array full and burns nothing
    mark = len(pulses)
    await bench.program_fuses()
    bench.model.program()
    if not bench.model.full:
        problems.append("model: the second PROGRAM fits")
    if len(pulses) != mark:
        problems.append(f"the second PROGRAM sent {len(pulses) - mark} pulses into a full array")
    check_otp(bench, problems, "second PROGRAM")
    await check_fuse_segment(bench, problems, "second PROGRAM: ")
    problems += await bench.check_image("second PROGRAM: ")

    # RELOAD gives back the programmed repairs, and they pass their retest
    await bench.focus(SEG_FUSE)
    falls = len(done_falls)
    await jtag.write_fields(SEG_FUSE, [(1, 1, 1)], settle=24)
    await clk_time(100)
    if len(done_falls) != falls + 1:
        problems.append(f"RELOAD: repair-done fell {len(done_falls) - falls} times")
    await bench.wait_repair_done()
    bench.model.reload()
    problems += await bench.check_image("RELOAD: ")
    problems += bench.check_chain("RELOAD: ")
    await check_fuse_segment(bench, problems, "RELOAD: ")
    await retest(bench, problems, "retest after RELOAD")
    still = [m for m in written if bench.model.mem_fail[m]]
    if still:
        problems.append(f"model: the reloaded repairs of memories {still} fail their retest")
    problems += check_steps(bench)
    finish(problems)


@cocotb.test()
async def test_fuse_damaged_records(dut):
    """Flipped skip, pass-start and payload bits and a weak start bit in a two-pass image."""
    bench = MemBench(dut)
    rng = random.Random(5)
    first = [0] * 8
    for m in (1, 4, 6):
        first[m] = legal_repair(rng, bench.mems[m])
    array, _ = mm.program_pass(0, first, [0, 1, 0, 0, 1, 0, 1, 0])
    second = list(first)
    for m in (2, 4, 7):
        second[m] = legal_repair(rng, bench.mems[m])
    array, _ = mm.program_pass(array, second, [0, 0, 1, 0, 1, 0, 0, 1])
    slot = mm.REC_W
    variants = [
        ("clean", array, 0),
        ("payload of memory 4, pass 2", array ^ 1 << (4 * slot + 30), 0),
        ("skip of memory 4, pass 2", array ^ 1 << (4 * slot + 3), 0),
        ("pass start of pass 2", array ^ 1 << (3 * slot + 1), 0),
        ("skip of the first record", array ^ 1 << 2, 0),
        ("weak start bit of pass 2", array, 1 << (3 * slot)),
    ]
    await bench.start()
    bench.watch_chain()
    problems = []
    for label, image, weak in variants:
        bench.otp_load(image, weak)
        bench.model.array = image & ~weak
        await reset_and_reload(bench, problems, label)
        print(f"{label}: model flags {bench.model.flags}, trace {mm.reload(image & ~weak, 8).trace}")
    finish(problems)


@cocotb.test()
async def test_clk_reset_mid_run(dut):
    """rst_n alone during a run, a TAP update at its release and a functional access after reload."""
    bench = MemBench(dut)
    await bench.start()
    problems = []
    bench.set_faults(1, {(3, 2, 7): 1})
    await bench.load_program(solid_program(), 0)
    # a third of the way into the run on the small list, as far as 3,000 cycles on the default one
    into = min(3000, mm.run_cycles(bench.mems, bench.elements) // 3)
    await bench.mbist_write([(0, 1, 1)])
    await clk_time(into)
    if dut.sts_mbist_busy.value != 1:
        problems.append(f"MBIST not busy {into} cycles after START")

    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    await ClockCycles(dut.clk, 3)
    quiet = {"sts_mbist_busy": dut.sts_mbist_busy, "otp_prog": dut.otp_prog, "otp_sense": dut.otp_sense}
    for name, handle in quiet.items():
        if handle.value != 0:
            problems.append(f"{name} high while rst_n is low")
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.jtag.after_clk_reset()
    bench.loaded = None

    # top CLEAR sent right at the release, which must be applied
    clear = cocotb.start_soon(bench.jtag.write_fields(SEG_TOP, [(0, 1, 1)], settle=32))

    # functional access in the first cycle after repair-done
    await wait_level(dut.sts_repair_done, 1, 60000, "sts_repair_done never rose")
    await bench.functional_write(5, 17, 0x5A5A5A5A5A5A5A5A5A)
    data = await bench.functional_read(5, 17)
    if data != 0x5A5A5A5A5A5A5A5A5A:
        problems.append(f"functional read after reload {data:#x}")

    await clear
    top = await bench.top_status()
    if field(top, 8, 1) != 0:
        problems.append("CLK_RESET_SEEN not cleared by the CLEAR sent at reset release")
    if field(top, 10, 2) != 0:
        problems.append(f"MBIST BUSY/DONE {field(top, 10, 2)} after rst_n")

    bench.model.reload()
    await bench.load_program(solid_program(), 0)
    value = await bench.run()
    problems += bench.check_mbist(value, "run after rst_n: ")
    problems += await bench.check_image("run after rst_n: ")
    finish(problems)


# rst_n in a program pulse: share of the pass's pulses sent before the cut one, rising clk edges into the
# cut pulse, ps after that edge (the clk period is 1,876 ps) and cycles with rst_n low
PULSE_CUTS = [
    (0.15, 1, 0, 2),
    (0.50, 5, 300, 1),
    (0.35, 9, 1875, 4),
    (0.60, 10, 938, 1),
    (0.25, 14, 1700, 2),
    (0.45, 19, 1500, 3),
]
# defects from the start, then one fresh memory for each pass after the first
FIRST_DEFECTS = {0: "row", 3: "col", 5: "cells"}
LATER_DEFECTS = [(6, "cells"), (1, "row"), (7, "col"), (2, "cells"), (4, "row")]
OTP_COUNTERS = ["err_repulse", "err_pulse_width", "err_both", "err_addr_change", "err_no_idle", "err_sense_width"]


def otp_counters(bench):
    return {name: int(getattr(bench.dut.u_otp, name).value) for name in OTP_COUNTERS}


def counter_growth(bench, before):
    after = otp_counters(bench)
    return {name: after[name] - before[name] for name in OTP_COUNTERS}


async def cut_pulse(bench, index, into, offset, low, rises):
    """Drop rst_n alone into program pulse index of the pass, offset ps after its rising clk edge number into,
    and release it at the first falling edge at least low cycles later. Returns the pulse's array bit, the
    problems seen up to the first OTP operation after the reset, the sense count at the release and the cycles
    from the fall to the return of address and bit to 0."""
    dut = bench.dut
    problems = []
    for _ in range(index + 1):
        timeout = clk_time(20000)
        fired = await First(RisingEdge(dut.otp_prog), timeout)
        assert fired is not timeout, f"program pulse {index} of the pass never came"
    pulse = (int(dut.otp_addr.value), int(dut.otp_bit.value))
    await ClockCycles(dut.clk, into)
    if offset:
        await Timer(offset, unit="ps")
    assert dut.otp_prog.value == 1, f"the pulse ended before edge {into} and {offset} ps"
    dut.rst_n.value = 0
    fall = get_sim_time("ps")
    marks = {name: len(edges) for name, edges in rises.items()}

    # strobes drop with rst_n
    await ReadOnly()
    if dut.otp_prog.value != 0 or dut.otp_sense.value != 0:
        problems.append(f"otp_prog {dut.otp_prog.value} and otp_sense {dut.otp_sense.value} as rst_n falls")
    samples = [(fall, int(dut.otp_addr.value), int(dut.otp_bit.value), 0, 0)]

    # what each clk edge leaves on the lines, up to the first strobe after the reset
    released = None
    senses = None
    while len(samples) < low + 200:
        await RisingEdge(dut.clk)
        await ReadOnly()
        samples.append((get_sim_time("ps"), int(dut.otp_addr.value), int(dut.otp_bit.value),
                        int(dut.otp_prog.value), int(dut.otp_sense.value)))
        if released is not None and (samples[-1][3] or samples[-1][4]):
            break
        await FallingEdge(dut.clk)
        if released is None and get_sim_time("ps") >= fall + low * CLK_PS:
            strobes = {name: len(edges) - marks[name] for name, edges in rises.items() if len(edges) > marks[name]}
            if strobes:
                problems.append(f"strobes rose while rst_n was low: {strobes}")
            senses = len(rises["otp_sense"])
            dut.rst_n.value = 1
            released = get_sim_time("ps")

    # The logic leaves reset on the second clk edge after rst_n rises. Until then address and bit hold the
    # pulse's values for one cycle after the fall and may then clear, and from then on they are 0 up to the
    # setup cycle of the first operation.
    edges = [sample[0] for sample in samples if sample[0] > released]
    awake = edges[1] if len(edges) > 1 else None
    checked = samples
    if samples[-1][3] or samples[-1][4]:
        checked = samples[:-2]
        if awake is None or samples[-1][0] < awake:
            problems.append("a strobe rose before the logic left reset")
    cleared = None
    for time, address, bit, prog, sense in checked:
        cycles = (time - fall) / CLK_PS
        if time < fall + CLK_PS:
            wanted = {pulse}
        elif (awake is None or time < awake) and cleared is None:
            wanted = {pulse, (0, 0)}
        else:
            wanted = {(0, 0)}
        if (address, bit) not in wanted:
            problems.append(f"otp_addr and otp_bit {(address, bit)} {cycles:.2f} cycles after rst_n fell, "
                            f"expected {' or '.join(map(str, sorted(wanted)))} (rst_n low {low} cycles)")
            break
        if prog or sense:
            problems.append(f"a strobe is high {cycles:.2f} cycles after rst_n fell, with no operation started")
            break
        if cleared is None and (address, bit) == (0, 0) and pulse != (0, 0):
            cleared = cycles
    return pulse[0] * 32 + pulse[1], problems, senses, cleared


async def cut_pass(bench, problems, label, cut, pulses, rises):
    """Run MBIST, start PROGRAM, cut it with rst_n inside one pulse, and check the reload of what was burned."""
    model = bench.model
    fraction, into, offset, low = cut
    if getattr(bench, "loaded", None) is None:
        await bench.load_program(solid_program(), 0)
    value = await bench.run()
    problems += bench.check_mbist(value, f"{label} run: ")
    problems += await bench.check_image(f"{label} run: ")

    before = model.array
    planned, full = mm.program_pass(before, model.repairs, model.changed)
    burns = popcount(planned) - popcount(before)
    members = [m for m in range(len(bench.mems)) if model.changed[m]]
    assert not full and len(members) >= 2, f"{label}: the pass would program memories {members}"
    index = int(fraction * burns)
    counts = otp_counters(bench)
    mark = len(pulses)
    await bench.focus(SEG_FUSE)
    write = cocotb.start_soon(bench.jtag.write_fields(SEG_FUSE, [(0, 1, 1)], settle=24))
    cut_bit, seen, senses, cleared = await cut_pulse(bench, index, into, offset, low, rises)
    problems += [f"{label}: {line}" for line in seen]
    await write
    bench.jtag.after_clk_reset()
    bench.loaded = None
    await bench.wait_repair_done()
    if len(rises["otp_sense"]) - senses < 127:
        problems.append(f"{label}: the reload after rst_n sensed {len(rises['otp_sense']) - senses} words")

    # burned bits: every pulse before the cut one, perhaps the cut one, nothing outside the pass
    burned = mm.words_to_array(bench.otp_words())
    new = burned & ~before
    sent = pulses[mark:]
    whole = 0
    for _, bit in sent[:-1]:
        whole |= 1 << bit
    if len(sent) != index + 1 or sent[-1][1] != cut_bit:
        problems.append(f"{label}: {len(sent)} pulses logged, the cut was pulse {index} on bit {cut_bit}")
    if new & ~planned:
        problems.append(f"{label}: bits {hex(new & ~planned)} burned outside the pass")
    if whole & ~new:
        problems.append(f"{label}: full pulses on bits {hex(whole & ~new)} burned nothing")
    if new & ~whole & ~(1 << cut_bit):
        problems.append(f"{label}: bits {hex(new & ~whole & ~(1 << cut_bit))} burned with no pulse")
    growth = counter_growth(bench, counts)
    if growth["err_pulse_width"] > 1 or any(growth[name] for name in OTP_COUNTERS if name != "err_pulse_width"):
        problems.append(f"{label}: OTP model counts grew by {growth}")

    # the reload applies exactly what was burned
    model.array = burned
    model.clk_reset()
    result = model.reload()
    cleared_text = "-" if cleared is None else f"{cleared:.2f}"
    print(f"{label}: pulse {index} of {burns} (bit {cut_bit}) cut {into} edges and {offset} ps in, rst_n low "
          f"{low} cycles, address and bit 0 from {cleared_text} cycles after the fall, "
          f"cut bit {'burned' if new >> cut_bit & 1 else 'blank'}, memories {members} programmed, "
          f"reload trace {result.trace[-len(members) - 1:]}, counts grew by "
          f"{ {name: number for name, number in growth.items() if number} }")
    problems += await bench.check_image(f"{label} reload: ")
    problems += bench.check_chain(f"{label} reload: ")
    await check_fuse_segment(bench, problems, f"{label} reload: ")


@cocotb.test()
async def test_clk_reset_mid_pulse(dut):
    """rst_n alone inside program pulses, swept over the cycles of the pulse and the time within a cycle: the
    strobe falls with rst_n, address and bit hold for a cycle and read 0 after the reset until the reload
    senses, the reload applies the bits actually burned, and a last pass appends and reloads the cumulative
    repair."""
    bench = MemBench(dut)
    assert len(bench.mems) >= 8
    await bench.start()
    bench.watch_chain()
    pulses = watch_pulses(bench)
    rises = {"otp_prog": bench.watch_edges(dut.otp_prog), "otp_sense": bench.watch_edges(dut.otp_sense)}
    problems = []
    rng = random.Random(21)
    for m, kind in FIRST_DEFECTS.items():
        bench.set_faults(m, fault_map(rng, bench.mems[m], kind))
    start_counts = otp_counters(bench)

    # cut passes, each after a run that repairs the lost memories and one new one
    for number, cut in enumerate(PULSE_CUTS):
        if number:
            m, kind = LATER_DEFECTS[number - 1]
            bench.set_faults(m, fault_map(rng, bench.mems[m], kind))
        await cut_pass(bench, problems, f"cut {number + 1}", cut, pulses, rises)

    # a last pass runs to its end and appends
    await bench.load_program(solid_program(), 0)
    value = await bench.run()
    problems += bench.check_mbist(value, "last pass run: ")
    problems += await bench.check_image("last pass run: ")
    if not any(bench.model.changed):
        problems.append("scenario: the last cut lost no record, so the last pass programs nothing")
    before = bench.model.array
    counts = otp_counters(bench)
    await bench.program_fuses()
    bench.model.program()
    if bench.model.full or not bench.model.array & ~before:
        problems.append("model: the last pass does not append")
    if bench.otp_words() != mm.array_to_words(bench.model.array):
        problems.append("last pass: the OTP array differs from the model's")
    growth = counter_growth(bench, counts)
    if any(growth.values()):
        problems.append(f"last pass: OTP model counts grew by {growth}")
    await check_fuse_segment(bench, problems, "last pass: ")

    # the final reload gives the cumulative repair, and every defective memory passes its retest
    await reset_and_reload(bench, problems, "final reload")
    defective = [m for m in range(len(bench.mems)) if bench.model.faults[m]]
    bare = [m for m in defective if not bench.model.repairs[m]]
    if bare:
        problems.append(f"model: memories {bare} have no repair after the final reload")
    await bench.load_program(solid_program(), 0)
    await retest(bench, problems, "retest after the final reload")
    if any(bench.model.mem_fail):
        problems.append(f"model: the retest fails in memories {bench.model.mem_fail}")
    growth = counter_growth(bench, start_counts)
    if growth["err_pulse_width"] > len(PULSE_CUTS) or any(growth[name] for name in OTP_COUNTERS
                                                          if name != "err_pulse_width"):
        problems.append(f"OTP model counts over the test grew by {growth}")
    finish(problems)


async def update_dr_edge(dut, scans=2):
    """Wait for the TCK edge that enters Update-DR: tdo_en falls once per shift, IR first."""
    for _ in range(scans):
        await FallingEdge(dut.tdo_en)
    await RisingEdge(dut.tck)


async def snapshot_counts(bench):
    """(UPD_COUNT, CLK_RESET_SEEN) through SNAPSHOT, which updates nothing."""
    await bench.jtag.idle(16)
    top = await bench.jtag.snapshot()
    return field(top, 4, 4), field(top, 8, 1)


@cocotb.test()
async def test_tap_access_after_clk_reset(dut):
    """A top CLEAR that reaches the clk side in the first cycles after rst_n ends is applied; one in flight
    when rst_n rises is applied whole or lost, and UPD_COUNT says which."""
    bench = MemBench(dut)
    await bench.start()
    jtag = bench.jtag
    problems = []
    await jtag.open(1 << SEG_TOP)
    outcomes = {}
    # release of rst_n in clk cycles after the Update-DR edge; None releases it one TCK half period before.
    # The later releases hold the clk side in reset while the update crosses.
    for offset in (None, 0, 1, 2, 3, 4, 6, 10, 20, 40):
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        write = cocotb.start_soon(jtag.write_fields(SEG_TOP, [(0, 1, 1)], settle=0))
        if offset is None:
            for _ in range(2):
                await FallingEdge(dut.tdo_en)
        else:
            await update_dr_edge(dut)
            await ClockCycles(dut.clk, offset)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await write
        jtag.after_clk_reset()
        await bench.wait_repair_done()
        count, seen = await snapshot_counts(bench)
        delivered = count == 1
        outcomes[offset] = "applied" if delivered else "lost"
        if count not in (0, 1) or delivered != (seen == 0):
            problems.append(f"release {offset}: UPD_COUNT {count} and CLK_RESET_SEEN {seen} disagree")
        if offset is None and not delivered:
            problems.append("CLEAR updated after rst_n ended was not applied")
    print(f"CLEAR released around rst_n: {outcomes}")

    # a plain access long after the reset is applied too
    await jtag.write_fields(SEG_TOP, [(0, 1, 1)], settle=0)
    count, seen = await snapshot_counts(bench)
    if seen != 0:
        problems.append("CLEAR well after rst_n not applied")
    finish(problems)


@cocotb.test()
async def test_tck_reset_mid_run(dut):
    """trst_n alone during TAP traffic and a run: the interrupted update never leaves the TCK side, MBIST goes
    on, the TAP answers from the first TCK edge after trst_n rises, functional access after DONE."""
    bench = MemBench(dut)
    await bench.start()
    jtag = bench.jtag
    problems = []
    mem7, mem3 = bench.mems[7], bench.mems[3]
    row7 = mem7.rows - 1
    bench.set_faults(7, {(row7, 3, 7): 0, (row7, 2, 6): 0, (row7, 1, 5): 1})
    bench.set_faults(3, {(min(100, mem3.rows - 1), 1, 143): 1})
    # March C- keeps the small list busy through the accesses below
    await bench.load_program(mm.march_c_minus(), 0)
    await bench.mbist_write([(0, 1, 1)])
    await clk_time(min(2000, mm.run_cycles(bench.mems, bench.elements) // 8))

    # trst_n in the middle of a segment write's DR shift; the MBIST segment is already open from START
    await bench.focus(SEG_MBIST)
    count_before, _ = await snapshot_counts(bench)
    write = cocotb.start_soon(jtag.write_fields(SEG_MBIST, [(5, 1, 1), (6, 4, 15), (10, 16, 0x4004)], settle=0))
    await FallingEdge(dut.tdo_en)
    for _ in range(20):
        await FallingEdge(dut.tck)
    if dut.tdo_en.value != 1:
        problems.append("the write was not in its DR shift when trst_n fell")
    write.cancel()

    # the pulse, and an IDCODE read whose first TCK edge comes half a period after trst_n rises
    value, tdo_en_low = await jtag.trst_then_dr(32)
    if not tdo_en_low:
        problems.append("tdo_en high while trst_n is low")
    if value != 0x1F0DF001:
        problems.append(f"first DR scan after trst_n {value:#x}, expected IDCODE")
    if dut.sts_mbist_busy.value != 1:
        problems.append("MBIST stopped by trst_n")
    count_after, _ = await snapshot_counts(bench)
    if count_after != count_before:
        problems.append(f"UPD_COUNT {count_before} before trst_n, {count_after} after: the cut write left the TCK side")

    await wait_level(dut.sts_mbist_busy, 0, 2 * mm.run_cycles(bench.mems, bench.elements) + 40000, "MBIST still busy")
    # functional access in the first cycle after the run
    address = min(200, mem3.words - 1)
    await bench.functional_write(3, address, (1 << 144) - 3)
    data = await bench.functional_read(3, address)
    if data != (1 << 144) - 3:
        problems.append(f"functional read after the run {data:#x}")
    bench.fail_logs = bench.model.run(bench.elements, bench.background)
    value = await jtag.read_seg(SEG_MBIST)
    problems += bench.check_mbist(value, "run across trst_n: ")
    problems += await bench.check_image("run across trst_n: ")
    # MBIST was running, so the cut write would have been refused had it arrived
    if field(value, 65, 1):
        problems.append("REFUSED set by the write that trst_n cut")

    # the repaired row of memory 7 reads back through the functional port
    value = await bench.run()
    for col in range(mem7.cols):
        await bench.functional_write(7, row7 * mem7.cols + col, 0xFF)
        data = await bench.functional_read(7, row7 * mem7.cols + col)
        if data != 0xFF:
            problems.append(f"memory 7 row {row7} column {col}: functional read {data:#x} after repair")
    finish(problems)


@cocotb.test()
async def test_reload_only_refuses_program(dut):
    """In the reload-only build PROGRAM is refused and the OTP stays blank."""
    bench = MemBench(dut)
    await bench.start()
    problems = []
    bench.set_faults(1, {(2, 1, 3): 1})
    await bench.load_program(solid_program(), 0)
    await bench.run()
    problems += await bench.check_image("run: ")
    pulses = int(dut.u_otp.pulse_count.value)
    value = await bench.program_fuses()
    if not field(value, 17, 1):
        problems.append("PROGRAM not refused in the reload-only build")
    if int(dut.u_otp.pulse_count.value) != pulses or any(bench.otp_words()):
        problems.append("the reload-only build pulsed the OTP")
    finish(problems)


def run_top(testcase, build="default", seed=1, mem_list=SMALL_MEM_LIST, module="test_mem_top", extra_env=None):
    """Run cocotb tests of module on fr_tb with two nodes; mem_list None keeps fr_top's default list.

    Every group of tests on one build and list shares its simulator, which the first group builds.
    """
    parameters = {"NUM_NODES": 2, "CHAIN_LEN": 16}
    env = {"FR_BUILD_NAME": build, **(extra_env or {})}
    name = f"mem/top_{build}"
    if mem_list is not None:
        name += "_small" if mem_list == SMALL_MEM_LIST else f"_{mm.mem_list_param(mem_list):x}"
        parameters["NUM_MEMS"] = len(mem_list)
        parameters["MEM_LIST"] = f"{32 * 16}'h{mm.mem_list_param(mem_list):0128x}"
        env["FR_MEM_LIST"] = ",".join(f"{entry:08x}" for entry in mem_list)
    build_dir = fr_runner.build(name, "fr_tb", build=build, extra_sources=["dv/tb/fr_tb.sv"], parameters=parameters)
    fr_runner.run_checked(build_dir, "fr_tb", module, seed=seed, testcase=testcase, extra_env=env)


def test_small_list_shape():
    """The small list keeps the structure the tests rely on."""
    mems = mm.parse_mem_list(SMALL_MEM_LIST)
    assert len(mems) == 8 and mm.num_steps(mems) == 2
    assert all(64 <= mem.words <= 8192 and 16 <= mem.rows for mem in mems)
    assert {mem.latency for mem in mems} == {1, 2} and {mem.group for mem in mems} == {0, 1, 2, 3}
    assert {mem.cols for mem in mems} == {2, 4, 8} and {144, 8} <= {mem.width for mem in mems}
    assert mm.step_range(mems, 0) == (32, 8)
    assert mm.run_cycles(mems, mm.march_c_minus()) == 3200


# One pytest test per cocotb test, so that xdist runs them side by side on one shared build
SMALL_LIST_TESTS = [
    "test_march_c", "test_two_shapes_one_step",
    "test_fuse_program_reload", "test_bad_spare_rows_three_passes", "test_program_with_reload", "test_fuse_full",
    "test_program_fills_during_run", "test_fuse_damaged_records",
    "test_clk_reset_mid_run", "test_clk_reset_mid_pulse", "test_tap_access_after_clk_reset",
    "test_tck_reset_mid_run",
]


@pytest.mark.parametrize("testcase", SMALL_LIST_TESTS)
def test_mem_small_list(testcase):
    run_top([testcase])


@pytest.mark.parametrize("seed", [1, 2])
def test_mem_random_two_passes(seed):
    run_top(["test_random_two_passes"], extra_env={"FR_MEM_SEED": str(seed)})


def test_mem_default_list():
    # the default shapes of the review case: 1,024 x 8, 512 x 4 and 256 x 16 in one step
    run_top(["test_two_shapes_one_step"], mem_list=None)


def test_mem_norow():
    run_top(["test_two_shapes_one_step"], build="norow")


def test_mem_reload_only():
    run_top(["test_reload_only_refuses_program"], build="reload")


# every test above on the default list as well, outside CI (make regression)
REGRESSION = {
    # the pass timing of test_program_fills_during_run is worked out for the small list
    "default": [test for test in SMALL_LIST_TESTS
                if test not in ("test_two_shapes_one_step", "test_program_fills_during_run")],
    "norow": ["test_two_shapes_one_step"],
    "reload": ["test_reload_only_refuses_program"],
}


@pytest.mark.regression
@pytest.mark.parametrize("build", list(REGRESSION))
def test_mem_default_list_regression(build):
    run_top(REGRESSION[build], build=build, mem_list=None)
