"""Segment updates back to back on the update bus, each read UPD_GAP cycles after its pulse, on fr_upd_tb."""
import random
import sys
from pathlib import Path

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, ReadOnly, RisingEdge

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import fr_mem_model as mm  # noqa: E402
import fr_runner  # noqa: E402
from fr_jtag import (  # noqa: E402
    LBIST_EXPECTED,
    LBIST_FIELDS,
    LBIST_PATTERNS,
    LBIST_SEED,
    SEG_BIRA,
    SEG_CAP,
    SEG_FUSE,
    SEG_LBIST,
    SEG_MBIST,
    field,
    lbist_status,
    lbist_value,
    reset_write_fields,
    set_field,
)

# the update bus never sends two pulses less than UPD_GAP cycles apart, and a read UPD_GAP cycles after a
# pulse must see its effect
UPD_GAP = 4

# the testbench's memory list: 64 x 32 in group 0 and 128 x 8 in group 3, both in step 0
MEM_LIST = [0x0120_2010, 0x0608_2020]
MEM_GROUPS = [0, 3]

VIEWS = {SEG_CAP: "seg_cap_rd", SEG_MBIST: "seg_mbist_rd", SEG_BIRA: "seg_bira_rd", SEG_FUSE: "seg_fuse_rd",
         SEG_LBIST: "seg_lbist_rd"}

# capture segment
CAP_FIELDS = (1 << 52) - 1
CAP_CLEAR = 52
CAP_PENDING = 61

# MBIST segment
MB_START = 0
MB_INS_WRITE = 5
MB_INS_ADDR = (6, 4)
MB_INS_DATA = (10, 16)
MB_BG_WRITE = 26
MB_BG_INDEX = (27, 3)
MB_BG_DATA = (30, 32)
MB_BUSY, MB_DONE, MB_FAIL, MB_REFUSED = 62, 63, 64, 65
MB_STEP = (66, 4)
MB_MEM_FAIL = (70, 16)

# BIRA segment
BR_MEM_SEL = (0, 4)
BR_STATUS = (4, 32)
BR_REPAIR = (36, 44)
BR_CHANGED, BR_FLAG = 80, 81

# fuse segment
FU_PROGRAM, FU_RELOAD = 0, 1
FU_PULSE = (2, 8)
FU_SENSE = (10, 4)
FU_BUSY, FU_FULL, FU_PROG_ERR, FU_REFUSED, FU_REPAIR_DONE = 14, 15, 16, 17, 18
FU_FLAGS = (25, 16)

# Reload senses all 127 words, each for at least 2 cycles, so it is busy at least this long.
RELOAD_MIN = 127 * 2
RELOAD_MAX = 127 * (2 + 36) + 58 * (len(MEM_LIST) + 2) + 200


def bit(value, index):
    return value >> index & 1


class CapModel:
    """Capture segment fields as a shadow of the last write, and PENDING until the quiet point."""

    def __init__(self):
        self.shadow = reset_write_fields(SEG_CAP)
        self.pending = 0

    def update(self, value, quiet):
        fields = value & CAP_FIELDS
        if not bit(value, CAP_CLEAR) and fields == self.shadow:
            return
        self.shadow = fields
        self.pending = 0 if quiet else 1

    def check(self, view):
        problems = []
        if view & CAP_FIELDS != self.shadow:
            problems.append(f"capture fields {view & CAP_FIELDS:#x}, expected {self.shadow:#x}")
        if bit(view, CAP_PENDING) != self.pending:
            problems.append(f"capture PENDING {bit(view, CAP_PENDING)}, expected {self.pending}")
        return problems


class MbistModel:
    """MBIST write fields, instruction store, background and run state, with a lower bound on a run."""

    def __init__(self, mems):
        self.mems = mems
        self.store = [0] * 16
        self.background = [0] * 5
        self.ins_addr = 0
        self.bg_index = 0
        self.refused = 0
        self.busy = 0
        self.done = 0
        self.fail = 0
        self.run_end_min = 0

    def bg_view(self, index):
        return self.background[index] if index < 5 else 0

    def update(self, value, now, repair_done):
        """Decide an update as it reaches clk at cycle now; returns 'ignored', 'refused' or 'accepted'."""
        start, ins_write, bg_write = bit(value, MB_START), bit(value, MB_INS_WRITE), bit(value, MB_BG_WRITE)
        ins_addr, ins_data = field(value, *MB_INS_ADDR), field(value, *MB_INS_DATA)
        bg_index, bg_data = field(value, *MB_BG_INDEX), field(value, *MB_BG_DATA)
        changes = (ins_addr != self.ins_addr or ins_data != self.store[self.ins_addr]
                   or bg_index != self.bg_index or bg_data != self.bg_view(self.bg_index))
        if not (start or ins_write or bg_write or changes):
            return "ignored"
        assert not self.busy or now < self.run_end_min, "model cannot tell whether MBIST still runs"
        if self.busy or (start and not repair_done):
            self.refused = 1
            return "refused"
        self.refused = 0
        self.ins_addr = ins_addr
        self.bg_index = bg_index
        if ins_write:
            self.store[ins_addr] = ins_data
        if bg_write and bg_index < 5:
            self.background[bg_index] = bg_data & (0xFFFF if bg_index == 4 else 0xFFFFFFFF)
        if start:
            elements = mm.program_elements(self.store)
            self.busy, self.done, self.fail = 1, 0, 0
            self.run_end_min = now + mm.run_cycles(self.mems, elements)
        return "accepted"

    def run_ended(self):
        self.busy, self.done, self.fail = 0, 1, 0

    def check(self, view):
        want = {
            "INS_ADDR": (field(view, *MB_INS_ADDR), self.ins_addr),
            "INS_DATA": (field(view, *MB_INS_DATA), self.store[self.ins_addr]),
            "BG_INDEX": (field(view, *MB_BG_INDEX), self.bg_index),
            "BG_DATA": (field(view, *MB_BG_DATA), self.bg_view(self.bg_index)),
            "BUSY": (bit(view, MB_BUSY), self.busy),
            "DONE": (bit(view, MB_DONE), self.done),
            "FAIL": (bit(view, MB_FAIL), self.fail),
            "REFUSED": (bit(view, MB_REFUSED), self.refused),
            "STEP": (field(view, *MB_STEP), 0),
            "MEM_FAIL": (field(view, *MB_MEM_FAIL), 0),
        }
        return [f"MBIST {name} {seen:#x}, expected {expected:#x}" for name, (seen, expected) in want.items()
                if seen != expected]


class FuseModel:
    """Fuse write fields and state, and the repair image seen through the BIRA segment."""

    def __init__(self, system):
        self.system = system
        self.pulse = 20
        self.sense = 2
        self.refused = 0
        self.busy = 0
        self.busy_end_min = 0
        self.repair_done = 1
        self.mem_sel = 0
        # the image is rebuilt during a reload, so its view is checked only outside one, and a pass clears
        # each changed bit when it builds that record
        self.image_known = True
        self.programming = False

    def update(self, value, now, mbist_busy):
        program, reload = bit(value, FU_PROGRAM), bit(value, FU_RELOAD)
        pulse, sense = field(value, *FU_PULSE), field(value, *FU_SENSE)
        if not (program or reload) and pulse == self.pulse and sense == self.sense:
            return "ignored"
        assert not self.busy or now < self.busy_end_min, "model cannot tell whether the fuse controller is busy"
        if self.busy or mbist_busy:
            self.refused = 1
            return "refused"
        self.refused = 0
        self.pulse, self.sense = pulse, sense
        if reload:
            self.repair_done = 0
            self.image_known = False
            self.busy = 1
            self.busy_end_min = now + RELOAD_MIN
        elif program:
            # a pass with a record burns at least its start bit, for PULSE cycles
            self.busy = 1
            self.busy_end_min = now + (pulse if any(self.system.changed) else 1)
            self.programming = True
        return "accepted"

    def program_ended(self):
        self.busy = 0
        self.programming = False
        self.system.program()

    def reload_ended(self):
        self.busy = 0
        self.repair_done = 1
        self.image_known = True
        self.system.reload()

    def check(self, view):
        want = {
            "PULSE": (field(view, *FU_PULSE), self.pulse),
            "SENSE": (field(view, *FU_SENSE), self.sense),
            "REFUSED": (bit(view, FU_REFUSED), self.refused),
            "REPAIR_DONE": (bit(view, FU_REPAIR_DONE), self.repair_done),
            "FULL": (bit(view, FU_FULL), int(self.system.full)),
            "PROG_ERR": (bit(view, FU_PROG_ERR), 0),
        }
        if self.image_known:
            want["FLAGS"] = (field(view, *FU_FLAGS), sum(f << m for m, f in enumerate(self.system.flags)))
        if self.busy and not self.repair_done:
            # a reload runs until REPAIR_DONE rises
            want["BUSY"] = (bit(view, FU_BUSY), 1)
        return [f"fuse {name} {seen:#x}, expected {expected:#x}" for name, (seen, expected) in want.items()
                if seen != expected]

    def check_bira(self, view):
        system = self.system
        want = {"MEM_SEL": (field(view, *BR_MEM_SEL), self.mem_sel)}
        if self.image_known:
            status = sum(s << (2 * m) for m, s in enumerate(system.status))
            want["STATUS"] = (field(view, *BR_STATUS), status)
            if self.mem_sel < len(system.mems):
                m = self.mem_sel
                want["REPAIR"] = (field(view, *BR_REPAIR), system.repairs[m])
                if not self.programming:
                    want["CHANGED"] = (bit(view, BR_CHANGED), system.changed[m])
                want["FLAG"] = (bit(view, BR_FLAG), system.flags[m])
            else:
                want["REPAIR, CHANGED, FLAG"] = (view >> BR_REPAIR[0] & ((1 << 46) - 1), 0)
        return [f"BIRA {name} {seen:#x}, expected {expected:#x}" for name, (seen, expected) in want.items()
                if seen != expected]


class LbistModel:
    """LBIST fields, start, decision and ABORT, for a run whose packets are never taken."""

    def __init__(self):
        self.fields = 0
        self.pending = 0
        self.busy = 0
        self.done = 0
        self.refused = 0
        self.aborted = 0

    def update(self, value, quiet, geometry_ok):
        fields = value & LBIST_FIELDS
        start, abort = bit(value, 0), bit(value, 1)
        engaged = self.pending or self.busy
        if abort:
            # no packet is ever taken, so a run ends at once
            if engaged:
                self.aborted = 1
            self.pending = self.busy = 0
            self.refused = 0
            return
        if start:
            if engaged or field(value, *LBIST_PATTERNS) == 0 or field(value, *LBIST_SEED) == 0:
                self.refused = 1
                return
            self.fields = fields
            self.done = self.refused = self.aborted = 0
            self.pending = 1
        elif fields != self.fields:
            if engaged:
                self.refused = 1
            else:
                self.fields = fields
                self.refused = 0
        if self.pending and quiet:
            self.pending = 0
            if geometry_ok:
                self.busy = 1
            else:
                self.refused = 1

    def check(self, view):
        status = lbist_status(view)
        want = {"fields": self.fields, "PENDING": self.pending, "BUSY": self.busy, "DONE": self.done,
                "PASS": 0, "FAIL": 0, "REFUSED": self.refused, "ABORTED": self.aborted, "CAP_FAULT": 0,
                "COMPLETED": 0, "SIGNATURE": 0}
        return [f"LBIST {name} {status[name]:#x}, expected {expected:#x}" for name, expected in want.items()
                if status[name] != expected]


class UpdBench:
    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.system = mm.System(MEM_LIST)
        self.cap = CapModel()
        self.mbist = MbistModel(self.system.mems)
        self.fuse = FuseModel(self.system)
        self.lbist = LbistModel()
        self.problems = []
        # input levels, applied with the next update
        self.inputs = {"host_quiet": 0, "lb_quiet": 0, "lb_geo_ok": 1}
        self.cycle = 0
        self.updates = 0
        cocotb.start_soon(Clock(dut.clk, 2, unit="ns").start())
        cocotb.start_soon(self._count())

    async def _count(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.cycle += 1

    async def reset(self):
        dut = self.dut
        dut.rst_n.value = 0
        dut.upd_valid.value = 0
        dut.upd_data.value = 0
        for name, level in self.inputs.items():
            getattr(dut, name).value = level
        dut.br_status.value = 0
        dut.br_repair.value = 0
        await ClockCycles(dut.clk, 5)
        await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        await self.wait_bit("seg_fuse_rd", FU_REPAIR_DONE, 1, RELOAD_MAX, "reload after reset")
        # the OTP array keeps what earlier tests burned
        self.system.array = mm.words_to_array([int(dut.u_otp.fuse[w].value) for w in range(128)])
        self.system.reload()

    def set_input(self, name, level):
        """Set an input level from the next update's pulse on. With no capture running, a pending capture
        update is applied as soon as the host is quiet."""
        self.inputs[name] = level
        if name == "host_quiet" and level:
            self.cap.pending = 0

    async def wait_bit(self, view, index, level, cycles, what):
        dut = self.dut
        for _ in range(cycles):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if bit(int(getattr(dut, view).value), index) == level:
                await FallingEdge(dut.clk)
                return
        raise AssertionError(f"{what}: {view} bit {index} not {level} after {cycles} cycles")

    def views(self):
        return {seg: int(getattr(self.dut, name).value) for seg, name in VIEWS.items()}

    async def send(self, seg, value, label):
        """Send one update, exactly UPD_GAP cycles after the last one, and check every view UPD_GAP cycles
        after its pulse against the models; returns the views of the cycles after the pulse."""
        dut = self.dut
        await FallingEdge(dut.clk)
        for name, level in self.inputs.items():
            getattr(dut, name).value = level
        dut.upd_valid.value = 1 << seg
        dut.upd_data.value = value
        now = self.cycle
        outcome = self.decide(seg, value, now)
        seen = []
        await RisingEdge(dut.clk)
        for k in range(1, UPD_GAP + 1):
            if k > 1:
                await RisingEdge(dut.clk)
            await ReadOnly()
            seen.append(self.views())
            if k == 1:
                await FallingEdge(dut.clk)
                dut.upd_valid.value = 0
        self.updates += 1
        views = seen[-1]
        problems = (self.cap.check(views[SEG_CAP]) + self.mbist.check(views[SEG_MBIST])
                    + self.fuse.check(views[SEG_FUSE]) + self.fuse.check_bira(views[SEG_BIRA])
                    + self.lbist.check(views[SEG_LBIST]))
        if seg == SEG_FUSE and outcome == "accepted" and (bit(value, FU_PROGRAM) or bit(value, FU_RELOAD)):
            # BUSY is high from the cycle after the accepted write
            if not bit(seen[0][SEG_FUSE], FU_BUSY):
                problems.append("fuse BUSY low in the cycle after an accepted action")
        self.problems += [f"{label} ({outcome}): {p}" for p in problems]
        return seen

    def decide(self, seg, value, now):
        if seg == SEG_CAP:
            self.cap.update(value, self.inputs["host_quiet"])
            return "sent"
        if seg == SEG_MBIST:
            return self.mbist.update(value, now, self.fuse.repair_done)
        if seg == SEG_BIRA:
            self.fuse.mem_sel = field(value, *BR_MEM_SEL)
            return "sent"
        if seg == SEG_FUSE:
            return self.fuse.update(value, now, self.mbist.busy)
        self.lbist.update(value, self.inputs["lb_quiet"], self.inputs["lb_geo_ok"])
        return "sent"

    # random updates

    def cap_update(self, kind):
        rng = self.rng
        if kind == "same":
            return self.cap.shadow
        if kind == "clear":
            return self.cap.shadow | 1 << CAP_CLEAR
        value = self.cap.shadow
        for lsb, width in [(0, 8), (8, 8), (16, 12), (28, 12), (40, 4), (44, 8)]:
            if rng.random() < 0.5:
                value = set_field(value, lsb, width, rng.getrandbits(width))
        return value if value != self.cap.shadow else value ^ 1

    def mbist_update(self, kind):
        rng = self.rng
        model = self.mbist
        value = set_field(0, *MB_INS_ADDR, model.ins_addr)
        value = set_field(value, *MB_INS_DATA, model.store[model.ins_addr])
        value = set_field(value, *MB_BG_INDEX, model.bg_index)
        value = set_field(value, *MB_BG_DATA, model.bg_view(model.bg_index))
        if kind == "ins":
            value = set_field(value, *MB_INS_ADDR, rng.randrange(1, 16))
            value = set_field(value, *MB_INS_DATA, rng.getrandbits(16)) | 1 << MB_INS_WRITE
        elif kind == "bg":
            value = set_field(value, *MB_BG_INDEX, rng.randrange(8))
            value = set_field(value, *MB_BG_DATA, rng.getrandbits(32)) | 1 << MB_BG_WRITE
        elif kind == "fields":
            value = set_field(value, *MB_INS_ADDR, rng.randrange(16))
            value = set_field(value, *MB_BG_INDEX, rng.randrange(8))
            value = set_field(value, *MB_BG_DATA, rng.getrandbits(32))
        elif kind == "start":
            value |= 1 << MB_START
        return value

    def fuse_update(self, kind, pulse=None, sense=None):
        rng = self.rng
        value = set_field(0, *FU_PULSE, self.fuse.pulse if pulse is None else pulse)
        value = set_field(value, *FU_SENSE, self.fuse.sense if sense is None else sense)
        if kind == "fields":
            value = set_field(value, *FU_PULSE, rng.choice([12, 16, 20, 24, 30]))
            value = set_field(value, *FU_SENSE, rng.randrange(16))
            if value == set_field(set_field(0, *FU_PULSE, self.fuse.pulse), *FU_SENSE, self.fuse.sense):
                value ^= 1 << FU_SENSE[0]
        elif kind == "program":
            value |= 1 << FU_PROGRAM
        elif kind == "reload":
            value |= 1 << FU_RELOAD
        return value

    def lbist_update(self, kind):
        rng = self.rng
        fields = self.lbist.fields
        patterns, seed, expected = field(fields, *LBIST_PATTERNS), field(fields, *LBIST_SEED), \
            field(fields, *LBIST_EXPECTED)
        if kind in ("fields", "start"):
            patterns, seed, expected = rng.randrange(1, 1 << 16), rng.randrange(1, 1 << 64), rng.getrandbits(32)
        elif kind == "start_zero":
            patterns, seed = rng.choice([(0, rng.randrange(1, 1 << 64)), (rng.randrange(1, 1 << 16), 0)])
        return lbist_value(patterns, seed, expected, start=kind in ("start", "start_zero", "start_abort"),
                           abort=kind in ("abort", "start_abort"))

    async def random_idle_updates(self, count):
        """Updates that change or write back fields with no run, reload or program going."""
        rng = self.rng
        for number in range(count):
            seg = rng.choice([SEG_CAP, SEG_MBIST, SEG_BIRA, SEG_FUSE, SEG_LBIST])
            if seg == SEG_CAP:
                kind = rng.choice(["fields", "same", "clear"])
                await self.send(seg, self.cap_update(kind), f"update {number}, capture {kind}")
            elif seg == SEG_MBIST:
                kind = rng.choice(["ins", "bg", "fields", "same"])
                await self.send(seg, self.mbist_update(kind), f"update {number}, MBIST {kind}")
            elif seg == SEG_BIRA:
                await self.send(seg, rng.randrange(16), f"update {number}, BIRA")
            elif seg == SEG_FUSE:
                kind = rng.choice(["fields", "same"])
                await self.send(seg, self.fuse_update(kind), f"update {number}, fuse {kind}")
            else:
                kind = rng.choice(["fields", "same"])
                await self.send(seg, self.lbist_update(kind), f"update {number}, LBIST {kind}")

    def finish(self):
        assert not self.problems, f"{len(self.problems)} problems in {self.updates} updates:\n" + "\n".join(
            self.problems[:40])


def march_element():
    """One element of four operations over every address, so a run lasts at least 4 x 128 cycles."""
    return mm.Instruction([mm.W0, mm.R0, mm.W1, mm.R1], last=True).encode()


@cocotb.test()
async def test_idle_updates(dut):
    """Field writes, write-backs and CLEAR to every unit, back to back at the gap, with nothing running."""
    bench = UpdBench(dut, random.Random(1))
    await bench.reset()
    await bench.random_idle_updates(150)
    bench.set_input("host_quiet", 1)
    await bench.random_idle_updates(80)
    bench.finish()


@cocotb.test()
async def test_updates_meet_mbist_run(dut):
    """An MBIST START, then updates to every unit at the gap while it runs, then the results."""
    rng = random.Random(2)
    bench = UpdBench(dut, rng)
    await bench.reset()
    system = bench.system
    statuses = [mm.REPAIRED, mm.CLEAN]
    repairs = [rng.getrandbits(mm.REP_W), rng.getrandbits(mm.REP_W)]
    dut.br_status.value = sum(statuses[m] << (2 * MEM_GROUPS[m]) for m in range(2))
    dut.br_repair.value = sum(repairs[m] << (mm.REP_W * MEM_GROUPS[m]) for m in range(2))

    # instruction 0 and a START right behind it
    value = set_field(bench.mbist_update("same"), *MB_INS_ADDR, 0)
    value = set_field(value, *MB_INS_DATA, march_element()) | 1 << MB_INS_WRITE
    await bench.send(SEG_MBIST, value, "instruction 0")
    await bench.send(SEG_MBIST, bench.mbist_update("start"), "START")
    await bench.send(SEG_MBIST, bench.mbist_update("ins"), "instruction write during the run")
    await bench.send(SEG_MBIST, bench.mbist_update("start"), "START during the run")
    await bench.send(SEG_FUSE, bench.fuse_update("reload"), "RELOAD during the run")
    await bench.send(SEG_FUSE, bench.fuse_update("fields"), "fuse fields during the run")
    await bench.send(SEG_LBIST, bench.lbist_update("start"), "LBIST START")
    await bench.send(SEG_LBIST, bench.lbist_update("fields"), "LBIST fields while pending")
    await bench.send(SEG_LBIST, bench.lbist_update("same"), "LBIST write-back while pending")
    await bench.send(SEG_LBIST, bench.lbist_update("start"), "LBIST START while pending")
    await bench.send(SEG_LBIST, bench.lbist_update("abort"), "LBIST ABORT of the pending start")
    await bench.send(SEG_LBIST, bench.lbist_update("abort"), "LBIST ABORT with nothing pending")
    await bench.send(SEG_CAP, bench.cap_update("fields"), "capture fields")
    await bench.send(SEG_BIRA, 1, "MEM_SEL 1")
    await bench.send(SEG_MBIST, bench.mbist_update("same"), "MBIST write-back during the run")
    await bench.send(SEG_BIRA, 0, "MEM_SEL 0")
    assert bench.cycle < bench.mbist.run_end_min, "the updates outlasted the shortest run"

    # run end: the step's results land in the image
    await bench.wait_bit("seg_mbist_rd", MB_BUSY, 0, 20000, "MBIST run")
    bench.mbist.run_ended()
    for m in range(2):
        system.status[m] = statuses[m]
        if statuses[m] == mm.REPAIRED:
            system.repairs[m] = repairs[m]
            system.changed[m] = 1
    for sel in [1, 0, 9, 1]:
        await bench.send(SEG_BIRA, sel, f"MEM_SEL {sel} after the run")

    # PROGRAM, then updates that meet it, then RELOAD of what was programmed
    await bench.send(SEG_FUSE, bench.fuse_update("program"), "PROGRAM")
    await bench.send(SEG_FUSE, bench.fuse_update("fields"), "fuse fields during PROGRAM")
    await bench.send(SEG_BIRA, 0, "MEM_SEL 0 during PROGRAM")
    await bench.wait_bit("seg_fuse_rd", FU_BUSY, 0, 40000, "PROGRAM")
    bench.fuse.program_ended()
    await bench.send(SEG_BIRA, 0, "MEM_SEL 0 after PROGRAM")

    await bench.send(SEG_FUSE, bench.fuse_update("reload"), "RELOAD")
    await bench.send(SEG_MBIST, bench.mbist_update("start"), "START during RELOAD")
    await bench.send(SEG_FUSE, bench.fuse_update("fields"), "fuse fields during RELOAD")
    await bench.send(SEG_MBIST, bench.mbist_update("fields"), "MBIST fields during RELOAD")
    await bench.send(SEG_FUSE, bench.fuse_update("same"), "fuse write-back during RELOAD")
    assert bench.cycle < bench.fuse.busy_end_min, "the updates outlasted the shortest reload"
    await bench.wait_bit("seg_fuse_rd", FU_REPAIR_DONE, 1, RELOAD_MAX, "RELOAD")
    await bench.wait_bit("seg_fuse_rd", FU_BUSY, 0, 10, "RELOAD")
    bench.fuse.reload_ended()
    for sel in [0, 1]:
        await bench.send(SEG_BIRA, sel, f"MEM_SEL {sel} after RELOAD")
    bench.finish()


@cocotb.test()
async def test_lbist_decisions(dut):
    """LBIST starts decided at once, refused at the decision and on arrival, ABORT of a run, at the gap."""
    rng = random.Random(3)
    bench = UpdBench(dut, rng)
    await bench.reset()
    bench.set_input("lb_quiet", 1)
    for _ in range(6):
        bench.set_input("lb_geo_ok", 1)
        await bench.send(SEG_LBIST, bench.lbist_update("start"), "START granted at once")
        await bench.send(SEG_LBIST, bench.lbist_update("fields"), "fields during the run")
        await bench.send(SEG_LBIST, bench.lbist_update("start"), "START during the run")
        await bench.send(SEG_LBIST, bench.lbist_update("same"), "write-back during the run")
        await bench.send(SEG_LBIST, bench.lbist_update("abort"), "ABORT before the first packet")
        await bench.send(SEG_LBIST, bench.lbist_update("start_zero"), "START with PATTERNS or SEED zero")
        await bench.send(SEG_LBIST, bench.lbist_update("start_abort"), "START and ABORT")
        bench.set_input("lb_geo_ok", 0)
        await bench.send(SEG_LBIST, bench.lbist_update("start"), "START refused at the decision")
        await bench.send(SEG_LBIST, bench.lbist_update("fields"), "fields after the refusal")
        await bench.send(SEG_MBIST, bench.mbist_update(rng.choice(["ins", "bg"])), "MBIST write between")
    bench.finish()


def test_upd_units():
    build_dir = fr_runner.build("upd_units", "fr_upd_tb", extra_sources=["dv/tb/fr_upd_tb.sv"])
    fr_runner.run_checked(build_dir, "fr_upd_tb", "test_upd_units", seed=5)
