"""Seeded random stress of memory test and repair through the TAP, against the transaction model."""
import os
import random
import sys
from pathlib import Path

import cocotb
import pytest
from cocotb.triggers import ClockCycles, FallingEdge
from cocotb_tools.runner import get_results

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import fr_mem_model as mm  # noqa: E402
import fr_mem_stress as stress  # noqa: E402
import fr_runner  # noqa: E402
from fr_jtag import SEG_BIRA, SEG_FUSE, SEG_MBIST, field, set_field  # noqa: E402
from test_mem_top import FAULT_SLOTS, SMALL_MEM_LIST, MemBench, check_otp, clk_time, finish, wait_level  # noqa: E402
from test_mem_top import check_steps, popcount  # noqa: E402

SEED = int(os.environ.get("FR_MEM_SEED", "1"))

# top segment bits
TOP_CLK_RESET_SEEN = 8
TOP_REPAIR_DONE, TOP_BUSY, TOP_DONE, TOP_FAIL, TOP_UNREPAIRABLE = 9, 10, 11, 12, 13
TOP_FULL, TOP_PROG_ERR, TOP_FLAG = 14, 15, 16
TOP_REFUSED = 21

# The scan side stays idle here: no CLEAR is ever written, the head is never configured and no capture
# runs, so these top bits keep their values from reset.
TOP_SCAN_IDLE = {"CLK_RESET_SEEN": (TOP_CLK_RESET_SEEN, 1), "SCAN_FAIL": (17, 0), "CAP_FAULT": (18, 0),
                 "HOST_UNCONFIGURED": (19, 1), "HOST_RESYNC": (20, 0), "PENDING": (22, 0)}

# fuse segment bits
FUSE_BUSY, FUSE_REFUSED, FUSE_REPAIR_DONE = 14, 17, 18


class StressBench(MemBench):
    """The memory bench with the edges the stress tests count and the expected status held on the side."""

    async def start(self):
        await super().start()
        dut = self.dut
        self.busy_rises = self.watch_edges(dut.sts_mbist_busy)
        self.done_falls = self.watch_edges(dut.sts_repair_done, rising=False)
        self.senses = self.watch_edges(dut.otp_sense)
        self.pulses = self.watch_edges(dut.otp_prog)
        self.pulse_falls = self.watch_edges(dut.otp_prog, rising=False)
        self.watch_chain()
        self.watch_steps()
        self.mbist_done = 0
        self.prog_err = 0
        self.faults = {mem.index: {} for mem in self.mems}

        # what landed inside runs, and the fuse REFUSED reads by expected value
        self.runs = 0
        self.inside = {"refused": 0, "reads": 0}
        self.refused_reads = [0, 0]

        # top REFUSED reads by the side that sets it, and refused RELOADs read back and then cut by rst_n
        self.top_refused_reads = {"neither": 0, "MBIST": 0, "fuse": 0, "both": 0}
        self.cut_refused = 0

    def after_clk_reset(self):
        """Status that rst_n returns to its reset value."""
        self.model.clk_reset()
        self.prog_err = 0
        self.mbist_done = 0

    async def mbist_write(self, fields):
        """Every MBIST write of the bench carries an action bit and is made while MBIST is idle after
        repair-done, so it is accepted."""
        await super().mbist_write(fields)
        self.model.mbist_update(True, False, refused=False)

    def top_refused_check(self, problems, label, seen, expected=None):
        """Top REFUSED against the model, which keeps the MBIST and fuse REFUSED bits apart."""
        model = self.model
        if expected is None:
            expected = (model.mbist_refused, model.fuse_refused)
        side = {(0, 0): "neither", (1, 0): "MBIST", (0, 1): "fuse", (1, 1): "both"}[expected]
        self.top_refused_reads[side] += 1
        if seen != int(any(expected)):
            problems.append(f"{label}top REFUSED {seen}, expected {int(any(expected))} (MBIST REFUSED "
                            f"{expected[0]}, fuse REFUSED {expected[1]})")

    def scan_idle_check(self, problems, label, top):
        for name, (bit, expected) in TOP_SCAN_IDLE.items():
            if field(top, bit, 1) != expected:
                problems.append(f"{label}top {name} {field(top, bit, 1)}, expected {expected}")

    def watch_steps(self):
        """The step monitor of the memory bench, restartable after rst_n cuts a step."""
        self.steps = []
        self.step_task = cocotb.start_soon(self._step_monitor())

    def restart_step_monitor(self, cycle):
        """After rst_n: a step cut by the reset ends at cycle, and the monitor waits for the next start."""
        self.step_task.cancel()
        if self.steps and self.steps[-1][1] is None:
            self.steps[-1][1] = cycle
        self.step_task = cocotb.start_soon(self._step_monitor())

    def add_faults(self, m, added):
        """Add cells to memory m's fault table; False when the RAM model's table cannot take them."""
        merged = {**self.faults[m], **added}
        if len(merged) > FAULT_SLOTS:
            return False
        self.faults[m] = merged
        self.set_faults(m, merged)
        return True

    async def snapshot_checks(self, problems, label):
        top = await self.jtag.snapshot()
        want = {
            "REPAIR_DONE": (TOP_REPAIR_DONE, 1),
            "MBIST_BUSY": (TOP_BUSY, 0),
            "MBIST_DONE": (TOP_DONE, self.mbist_done),
            "MBIST_FAIL": (TOP_FAIL, int(self.mbist_done and any(self.model.mem_fail))),
            "UNREPAIRABLE": (TOP_UNREPAIRABLE, int(mm.UNREPAIRABLE in self.model.status)),
            "FUSE_FULL": (TOP_FULL, int(self.model.full)),
            "FUSE_PROG_ERR": (TOP_PROG_ERR, self.prog_err),
            "FUSE_FLAG": (TOP_FLAG, int(any(self.model.flags))),
        }
        for name, (bit, expected) in want.items():
            if field(top, bit, 1) != expected:
                problems.append(f"{label}top {name} {field(top, bit, 1)}, expected {expected}")
        self.top_refused_check(problems, label, field(top, TOP_REFUSED, 1))
        self.scan_idle_check(problems, label, top)
        return top

    async def fuse_checks(self, problems, label):
        value = await self.fuse_status()
        expected_flags = sum(f << m for m, f in enumerate(self.model.flags))
        want = {"BUSY": (FUSE_BUSY, 1, 0), "FULL": (15, 1, int(self.model.full)), "PROG_ERR": (16, 1, self.prog_err),
                "REFUSED": (FUSE_REFUSED, 1, self.model.fuse_refused), "REPAIR_DONE": (FUSE_REPAIR_DONE, 1, 1),
                "RECORDS": (19, 6, mm.used_slots(self.model.array)), "FLAGS": (25, 16, expected_flags)}
        for name, (lsb, width, expected) in want.items():
            if field(value, lsb, width) != expected:
                problems.append(f"{label}fuse {name} {field(value, lsb, width)}, expected {expected}")
        self.refused_reads[self.model.fuse_refused] += 1
        return value

    async def fuse_fields(self, fields):
        """Write PULSE or SENSE while the fuse controller and MBIST are idle."""
        await self.focus(SEG_FUSE)
        before = self.jtag.shadow[SEG_FUSE]
        await self.jtag.write_fields(SEG_FUSE, fields, settle=24)
        self.model.fuse_update(False, self.jtag.shadow[SEG_FUSE] != before, busy=False)

    async def program(self, problems, label):
        """PROGRAM alone, checked against the model: array, pulse count and fuse segment."""
        before = self.model.array
        marks = len(self.pulses)
        await self.program_fuses()
        self.model.fuse_update(True, False, busy=False)
        self.prog_err = 0
        self.model.program()
        burns = popcount(self.model.array) - popcount(before)
        if len(self.pulses) - marks != burns:
            problems.append(f"{label}PROGRAM sent {len(self.pulses) - marks} pulses for {burns} bits")
        check_otp(self, problems, label.rstrip(": "))
        await self.fuse_checks(problems, label)

    async def reload(self, problems, label, array=None):
        """RELOAD alone; the model reloads what the array reads (array, when given)."""
        falls = len(self.done_falls)
        await self.focus(SEG_FUSE)
        await self.jtag.write_fields(SEG_FUSE, [(1, 1, 1)], settle=24)
        self.model.fuse_update(True, False, busy=False)
        await self.wait_repair_done()
        if len(self.done_falls) != falls + 1:
            problems.append(f"{label}RELOAD: repair-done fell {len(self.done_falls) - falls} times")
        result = self.model.reload(array)
        problems += await self.check_image(label)
        problems += self.check_chain(label)
        return result


async def run_probed(bench, problems, label, intrusion=None):
    """START the loaded program, send a request that must be refused (intrusion) and read status while it
    runs, wait for the end and check the run against the model. A run that nothing sent over TCK landed in
    fails. Returns the MBIST segment read after the run, the status reads that landed inside it and the
    request that did."""
    dut = bench.dut
    jtag = bench.jtag
    cycles = mm.run_cycles(bench.mems, bench.elements)
    before = {"status": list(bench.model.status), "repairs": list(bench.model.repairs),
              "changed": list(bench.model.changed)}
    bench.run_repairs = list(bench.model.repairs)
    busy_mark = len(bench.busy_rises)
    sense_mark = len(bench.senses)
    falls_mark = len(bench.done_falls)

    # fuse request in START's scan: the MBIST update crosses first, so the fuse update finds the run busy
    with_start = intrusion in ("program", "reload") and cycles <= stress.FUSE_REQUEST_MARGIN
    if with_start:
        both = 1 << SEG_MBIST | 1 << SEG_FUSE
        if jtag.open_mask != both:
            await jtag.open(both)
        fuse_value = set_field(jtag.shadow[SEG_FUSE], 0 if intrusion == "program" else 1, 1, 1)
        await jtag.segnet({SEG_MBIST: set_field(jtag.shadow[SEG_MBIST], 0, 1, 1), SEG_FUSE: fuse_value})
        await jtag.idle(24)
    else:
        await bench.mbist_write([(0, 1, 1)])
    await wait_level(dut.sts_mbist_busy, 1, 2000, f"{label}MBIST did not start")
    if with_start:
        bench.model.mbist_update(True, False, refused=False)
    started = bench.cycle()

    def left():
        return cycles - (bench.cycle() - started)

    # one request that meets the run
    sent = None
    stored = None
    if with_start:
        if dut.sts_mbist_busy.value == 1:
            sent = intrusion
        else:
            problems.append(f"{label}the run ended before the {intrusion} request sent with START was checked")
    elif intrusion is not None and left() <= stress.REQUEST_MARGIN:
        problems.append(f"{label}generator: a run of {cycles} cycles is too short for the {intrusion} request")
    elif intrusion is not None:
        if intrusion in ("start", "ins_write"):
            await bench.focus(SEG_MBIST)
            if intrusion == "start":
                await jtag.write_fields(SEG_MBIST, [(0, 1, 1)], settle=24)
            else:
                address = field(jtag.shadow[SEG_MBIST], 6, 4)
                stored = bench.loaded[0][address]
                await jtag.write_fields(SEG_MBIST, [(5, 1, 1), (10, 16, stored ^ 0x0C03)], settle=24)
                # INS_DATA has no register, so the shadow goes back to the stored word
                jtag.shadow[SEG_MBIST] = set_field(jtag.shadow[SEG_MBIST], 10, 16, stored)
        else:
            await bench.focus(SEG_FUSE)
            await jtag.write_fields(SEG_FUSE, [(0 if intrusion == "program" else 1, 1, 1)], settle=24)
        if dut.sts_mbist_busy.value == 1:
            sent = intrusion
        else:
            problems.append(f"{label}the run ended before the {intrusion} request crossed")
    if sent in ("program", "reload"):
        bench.model.fuse_update(True, False, busy=True)
    elif sent is not None:
        bench.model.mbist_update(True, False, refused=True)

    # status reads during the run, about 1,500 cycles each; a read counts when the run outlasts it
    probes = []
    kinds = ["mbist", "snapshot", "bira"]
    if sent in ("program", "reload"):
        kinds.insert(0, "fuse")
    for kind in kinds:
        if left() < 2500:
            break
        if kind == "fuse":
            value = await jtag.read_seg(SEG_FUSE)
        elif kind == "mbist":
            await bench.focus(SEG_MBIST)
            value = (await jtag.segnet())[SEG_MBIST]
        elif kind == "snapshot":
            value = await jtag.snapshot()
        else:
            await bench.focus(SEG_BIRA)
            value = (await jtag.segnet())[SEG_BIRA]
        if dut.sts_mbist_busy.value == 1:
            probes.append((kind, value))
    refused = (bench.model.mbist_refused, bench.model.fuse_refused)

    # a run too short for those reads still gets a SNAPSHOT, the shortest access
    if sent is None and not probes:
        value = await jtag.snapshot()
        if dut.sts_mbist_busy.value == 1:
            probes.append(("snapshot", value))
    if sent is None and not probes:
        problems.append(f"{label}generator: nothing sent over TCK landed inside the run of {cycles} cycles")
    bench.runs += 1
    bench.inside["refused"] += int(sent is not None)
    bench.inside["reads"] += len(probes)
    print(f"{label}{cycles} cycles; inside the run: {sent or 'no'} request, reads {[kind for kind, _ in probes]}")

    await wait_level(dut.sts_mbist_busy, 0, 2 * cycles + 40000, f"{label}MBIST still busy ({cycles} operations)")
    await clk_time(200)
    if len(bench.busy_rises) != busy_mark + 1:
        problems.append(f"{label}MBIST started {len(bench.busy_rises) - busy_mark} runs for one START")

    # the model's view, its two fail logs checked against each other first
    wrong = stress.fail_log_agrees(bench.mems, bench.model.faults, bench.model.repairs, bench.elements,
                                   bench.background)
    if wrong:
        problems.append(f"{label}model: the two fail logs differ on memories {wrong}")
    bench.fail_logs = bench.model.run(bench.elements, bench.background, fast=False)
    bench.mbist_done = 1

    await bench.focus(SEG_MBIST)
    value = await jtag.read_seg(SEG_MBIST)
    problems += bench.check_mbist(value, label)
    final_fail = field(value, 70, 16)
    if field(value, 65, 1) != bench.model.mbist_refused:
        problems.append(f"{label}MBIST REFUSED {field(value, 65, 1)} after a run met by {sent}")
    if field(value, 66, 4) != mm.num_steps(bench.mems) - 1:
        problems.append(f"{label}MBIST STEP {field(value, 66, 4)} after the run, expected the last step "
                        f"{mm.num_steps(bench.mems) - 1}")
    if sent == "ins_write" and field(value, 10, 16) != stored:
        problems.append(f"{label}a refused INS_WRITE changed instruction {field(value, 6, 4)} to "
                        f"{field(value, 10, 16):#06x}, stored {stored:#06x}")
    if sent in ("program", "reload"):
        if len(bench.senses) != sense_mark or len(bench.done_falls) != falls_mark:
            problems.append(f"{label}a {sent} sent during the run sensed {len(bench.senses) - sense_mark} words "
                            f"and dropped repair-done {len(bench.done_falls) - falls_mark} times")
        await bench.fuse_checks(problems, f"{label}after the refused {sent}: ")

    # During the run FAIL may already show a fail, and UNREPAIRABLE lies between what the statuses before
    # and after the run give, because each memory's status changes at its step end. A refused request
    # changes no other fuse status.
    model = bench.model
    final_any = int(any(model.mem_fail))
    unrepairable_low = int(any(old == new == mm.UNREPAIRABLE for old, new in zip(before["status"], model.status)))
    unrepairable_high = int(mm.UNREPAIRABLE in before["status"] + model.status)
    expected_flags = sum(flag << m for m, flag in enumerate(model.flags))
    for kind, seen in probes:
        if kind == "fuse":
            expected = (0, int(model.full), bench.prog_err, refused[1], 1, mm.used_slots(model.array), expected_flags)
            seen_bits = (field(seen, FUSE_BUSY, 1), field(seen, 15, 1), field(seen, 16, 1),
                         field(seen, FUSE_REFUSED, 1), field(seen, FUSE_REPAIR_DONE, 1), field(seen, 19, 6),
                         field(seen, 25, 16))
            bench.refused_reads[refused[1]] += 1
            if seen_bits != expected:
                problems.append(f"{label}fuse segment during the run: BUSY, FULL, PROG_ERR, REFUSED, REPAIR_DONE, "
                                f"RECORDS, FLAGS {seen_bits}, expected {expected}")
        elif kind == "mbist":
            wrong = []
            if field(seen, 62, 1) != 1 or field(seen, 63, 1) != 0:
                wrong.append(f"BUSY {field(seen, 62, 1)} DONE {field(seen, 63, 1)}")
            if field(seen, 64, 1) > final_any:
                wrong.append(f"FAIL {field(seen, 64, 1)} in a run that fails no memory")
            if field(seen, 65, 1) != refused[0]:
                wrong.append(f"REFUSED {field(seen, 65, 1)} after a START met by {sent}")
            if field(seen, 66, 4) >= mm.num_steps(bench.mems):
                wrong.append(f"STEP {field(seen, 66, 4)}")
            if field(seen, 70, 16) & ~final_fail:
                wrong.append(f"MEM_FAIL {field(seen, 70, 16):#x} not within the run's {final_fail:#x}")
            if wrong:
                problems.append(f"{label}MBIST segment during the run: {', '.join(wrong)}")
        elif kind == "snapshot":
            if (field(seen, TOP_REPAIR_DONE, 1), field(seen, TOP_BUSY, 1), field(seen, TOP_DONE, 1)) != (1, 1, 0):
                problems.append(f"{label}top snapshot during the run: REPAIR_DONE, MBIST_BUSY, MBIST_DONE "
                                f"{field(seen, TOP_REPAIR_DONE, 1)}{field(seen, TOP_BUSY, 1)}"
                                f"{field(seen, TOP_DONE, 1)}, expected 110")
            wrong = []
            if field(seen, TOP_FAIL, 1) > final_any:
                wrong.append(f"MBIST_FAIL {field(seen, TOP_FAIL, 1)} in a run that fails no memory")
            if not unrepairable_low <= field(seen, TOP_UNREPAIRABLE, 1) <= unrepairable_high:
                wrong.append(f"UNREPAIRABLE {field(seen, TOP_UNREPAIRABLE, 1)}, outside {unrepairable_low} to "
                             f"{unrepairable_high}")
            fuse_bits = (field(seen, TOP_FULL, 1), field(seen, TOP_PROG_ERR, 1), field(seen, TOP_FLAG, 1))
            if fuse_bits != (int(model.full), bench.prog_err, int(any(model.flags))):
                wrong.append(f"FUSE_FULL, FUSE_PROG_ERR, FUSE_FLAG {fuse_bits}")
            if wrong:
                problems.append(f"{label}top snapshot during the run: {', '.join(wrong)}")
            bench.top_refused_check(problems, f"{label}top snapshot during the run: ", field(seen, TOP_REFUSED, 1),
                                    refused)
            bench.scan_idle_check(problems, f"{label}top snapshot during the run: ", seen)
        else:
            selected = field(seen, 0, 4)
            for m in range(len(bench.mems)):
                status = field(seen, 4 + 2 * m, 2)
                if status not in (before["status"][m], bench.model.status[m]):
                    problems.append(f"{label}BIRA segment during the run: memory {m} status {status}, neither "
                                    f"{before['status'][m]} before nor {bench.model.status[m]} after")
            repair = field(seen, 36, 44)
            if repair not in (before["repairs"][selected], bench.model.repairs[selected]):
                problems.append(f"{label}BIRA segment during the run: memory {selected} repair "
                                f"{mm.Repair.decode(repair)} is neither the old nor the new one")
            changed, flag = field(seen, 80, 1), field(seen, 81, 1)
            if changed not in (before["changed"][selected], model.changed[selected]) or flag != model.flags[selected]:
                problems.append(f"{label}BIRA segment during the run: memory {selected} CHANGED {changed} FLAG {flag}, "
                                f"expected CHANGED {before['changed'][selected]} or {model.changed[selected]} and "
                                f"FLAG {model.flags[selected]}")
    problems += await bench.check_image(label)
    problems += bench.check_chain(label)
    return value, [kind for kind, _ in probes], sent


async def wait_fuse_idle(bench, label, limit=200000):
    started = bench.cycle()
    while field(await bench.jtag.read_seg(SEG_FUSE), 14, 1):
        await clk_time(2000)
        assert bench.cycle() - started < limit, f"{label}fuse BUSY for {limit} cycles"


def draw_faults(bench, rng, first=True):
    kinds = []
    for mem in bench.mems:
        for _ in range(20):
            added, kind = stress.pass_faults(rng, mem, bench.model.repairs[mem.index], first=first)
            if bench.add_faults(mem.index, added):
                break
        else:
            kind = "none (fault table full)"
        kinds.append(kind)
    return kinds


def visible_check(bench, problems, label):
    """A memory fails its run exactly when a stuck cell is reachable through the repair it ran with, because
    every program here reads both values of every cell; this needs neither the model's March nor its BIRA."""
    for mem in bench.mems:
        visible = stress.visible_faults(mem, bench.run_repairs[mem.index], bench.faults[mem.index])
        if bool(visible) != bool(bench.model.mem_fail[mem.index]):
            problems.append(f"{label}memory {mem.index}: cells {visible[:4]} reachable through its repair, but the "
                            f"model's run {'passes' if not bench.model.mem_fail[mem.index] else 'fails'}")


@cocotb.test(timeout_time=1.5, timeout_unit="ms")
async def test_random_passes(dut):
    """Random March programs and fault maps (spare rows and IO bits included) over several passes with PROGRAM
    after each, status read during every run, a START, INS_WRITE, PROGRAM or RELOAD sent while it runs, then
    RELOAD and a retest in which every memory passes exactly when no stuck cell is reachable."""
    rng = random.Random(7919 * SEED + 1)
    bench = StressBench(dut)
    await bench.start()
    problems = []
    intrusions = [None, "start", "ins_write", "program", "reload"]
    rng.shuffle(intrusions)
    passes = 3
    for number in range(1, passes + 1):
        label = f"seed {SEED} pass {number}: "
        kinds = draw_faults(bench, rng, first=number == 1)
        intrusion = intrusions[number % len(intrusions)]
        elements, background = stress.program_for(rng, bench.mems, intrusion)
        await bench.load_program(elements, background)
        _, probes, sent = await run_probed(bench, problems, label, intrusion)
        visible_check(bench, problems, label)
        print(f"{label}{stress.program_text(elements)}; {mm.run_cycles(bench.mems, elements)} cycles; probes "
              f"{probes}; met by {sent}; defects {kinds}; status "
              f"{[mm.STATUS_NAMES[s] for s in bench.model.status]}")
        await bench.snapshot_checks(problems, label)
        await bench.program(problems, label)
        problems += await bench.check_image(f"{label}after PROGRAM: ")

    cumulative = list(bench.model.repairs)
    label = f"seed {SEED} RELOAD: "
    await bench.reload(problems, label)
    if bench.model.repairs != cumulative:
        problems.append(f"{label}model: the reload does not give back the cumulative repair")
    await bench.fuse_checks(problems, label)
    await bench.snapshot_checks(problems, label)

    label = f"seed {SEED} retest: "
    elements, background = stress.random_program(rng)
    await bench.load_program(elements, background)
    await run_probed(bench, problems, label)
    visible_check(bench, problems, label)
    print(f"{label}{stress.program_text(elements)}; fails {bench.model.mem_fail}")
    problems += check_steps(bench)
    report(bench, "test_random_passes")
    finish(problems)


@cocotb.test(timeout_time=1.5, timeout_unit="ms")
async def test_damaged_images(dut):
    """Random multi-pass fuse images, nearly full and full among them, each damaged in its headers, payload,
    CRC, blank slots or by weak bits, reloaded after rst_n or by RELOAD, against the model's reload."""
    rng = random.Random(7919 * SEED + 2)
    bench = StressBench(dut)
    await bench.start()
    problems = []
    sizes = [rng.randint(2, 20), rng.randint(20, 50), rng.randint(50, 57), mm.REC_SLOTS]
    for number in range(8):
        image = stress.random_image(rng, bench.mems, sizes[number % len(sizes)])
        how, burned, weak = stress.damage(rng, image)
        reads = burned & ~weak
        by_reset = number % 2 == 0
        label = f"seed {SEED} image {number} ({mm.used_slots(image)} slots, {how}, " \
                f"{'rst_n' if by_reset else 'RELOAD'}): "
        bench.otp_load(burned, weak)
        bench.model.array = reads
        if by_reset:
            await bench.clk_reset()
            await bench.wait_repair_done()
            result = bench.model.reload()
            bench.after_clk_reset()
            problems += await bench.check_image(label)
            problems += bench.check_chain(label)
        else:
            result = await bench.reload(problems, label)
        await bench.fuse_checks(problems, label)
        await bench.snapshot_checks(problems, label)
        print(f"{label}flags {result.flags}, trace {result.trace}")
    errors = bench.otp_errors()
    if errors:
        problems.append(f"OTP model errors {errors}")
    report(bench, "test_damaged_images")
    finish(problems)


async def reset_during(bench, wait):
    """rst_n for 4 cycles once wait has returned; the clk side restarts from reset."""
    dut = bench.dut
    await wait
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    bench.reset_cycle = bench.cycle()
    bench.restart_step_monitor(bench.cycle())
    await ClockCycles(dut.clk, 4)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    bench.jtag.after_clk_reset()
    bench.loaded = None
    bench.after_clk_reset()


@cocotb.test(timeout_time=1.5, timeout_unit="ms")
async def test_program_meets_requests(dut):
    """A nearly full array: PROGRAM, RELOAD and START sent while a pass is programmed, rst_n in the middle of a
    pass, a later pass appended behind the cut one, and passes that do not fit."""
    rng = random.Random(7919 * SEED + 3)
    bench = StressBench(dut)
    free = rng.randint(10, 12)
    array = stress.random_image(rng, bench.mems, mm.REC_SLOTS - free, light=True)
    await bench.start()
    jtag = bench.jtag
    problems = []
    bench.otp_load(array)
    bench.model.array = array
    await reset_during(bench, clk_time(10))
    await bench.wait_repair_done()
    bench.model.reload()
    problems += await bench.check_image("preloaded: ")
    # long pulses and senses, so that requests land inside the pass
    await bench.fuse_fields([(2, 8, 40), (10, 4, 15)])
    order = list(range(8))
    rng.shuffle(order)

    # PROGRAM alone, then PROGRAM, RELOAD and START while it is programmed
    label = f"seed {SEED} requests during PROGRAM: "
    for m in order[:5]:
        bench.add_faults(m, stress.logical_cells(rng, bench.mems[m], bench.model.repairs[m], rng.randint(1, 2)))
    elements, background = stress.random_program(rng, length=rng.randint(2, 6))
    await bench.load_program(elements, background)
    await run_probed(bench, problems, label)
    before = bench.model.array
    pulse_mark = len(bench.pulses)
    falls = len(bench.done_falls)
    busy_mark = len(bench.busy_rises)
    await jtag.open(1 << SEG_MBIST | 1 << SEG_FUSE)
    await jtag.write_fields(SEG_FUSE, [(0, 1, 1)], settle=24)
    bench.model.fuse_update(True, False, busy=False)
    await wait_level(bench.dut.otp_prog, 1, 20000, f"{label}PROGRAM sent no pulse")
    # one scan: the MBIST segment crosses first and its START runs, then the fuse request finds the pass
    # (and now MBIST) busy
    request = rng.choice([[(0, 1, 1)], [(1, 1, 1)], [(0, 1, 1), (1, 1, 1)]])
    fuse_value = jtag.shadow[SEG_FUSE]
    for lsb, width, number in request:
        fuse_value = set_field(fuse_value, lsb, width, number)
    await jtag.segnet({SEG_MBIST: set_field(jtag.shadow[SEG_MBIST], 0, 1, 1), SEG_FUSE: fuse_value})
    bench.model.fuse_update(True, False, busy=True)
    await jtag.idle(24)
    await wait_level(bench.dut.sts_mbist_busy, 1, 4000, f"{label}START during a PROGRAM alone was not taken")
    bench.model.mbist_update(True, False, refused=False)
    bench.runs += 1
    bench.inside["refused"] += 1
    run_start = bench.cycle()
    await wait_level(bench.dut.sts_mbist_busy, 0, 200000, f"{label}the run during the pass never ended")
    await wait_fuse_idle(bench, label)
    fuse = await jtag.read_seg(SEG_FUSE)
    bench.refused_reads[bench.model.fuse_refused] += 1
    if field(fuse, FUSE_REFUSED, 1) != bench.model.fuse_refused:
        problems.append(f"{label}fuse request {request} during a pass: REFUSED {field(fuse, FUSE_REFUSED, 1)}")
    if not any(cycle > run_start for cycle in bench.pulses[pulse_mark:]):
        problems.append(f"{label}scenario: no pulse after the run started, so the pass and the run did not overlap")
    bench.model.program()
    bench.fail_logs = bench.model.run(bench.elements, bench.background, fast=False)
    bench.mbist_done = 1
    burns = popcount(bench.model.array) - popcount(before)
    if len(bench.pulses) - pulse_mark != burns or len(bench.done_falls) != falls:
        problems.append(f"{label}{len(bench.pulses) - pulse_mark} pulses for {burns} bits, repair-done fell "
                        f"{len(bench.done_falls) - falls} times")
    if len(bench.busy_rises) != busy_mark + 1:
        problems.append(f"{label}{len(bench.busy_rises) - busy_mark} runs started")
    value = await jtag.read_seg(SEG_MBIST)
    problems += bench.check_mbist(value, label)
    problems += await bench.check_image(label)
    problems += bench.check_chain(label)
    check_otp(bench, problems, label.rstrip(": "))
    await bench.fuse_checks(problems, label)
    await bench.snapshot_checks(problems, label)

    # rst_n in the middle of the next pass, between two pulses
    label = f"seed {SEED} rst_n inside a pass: "
    for m in order[5:8]:
        bench.add_faults(m, stress.logical_cells(rng, bench.mems[m], bench.model.repairs[m], rng.randint(1, 2)))
    await run_probed(bench, problems, label)
    old = bench.model.array
    planned, full = mm.program_pass(old, bench.model.repairs, bench.model.changed)
    bits = popcount(planned) - popcount(old)
    if full or bits < 2:
        problems.append(f"{label}scenario: the pass {'does not fit' if full else 'burns too few bits'}")
    else:
        cut = rng.randint(1, bits - 1)
        marks = len(bench.pulses)

        async def after_pulses():
            # The pulse monitor counts them. A pulse is PULSE (40) cycles long, so the reset comes about 3 cycles
            # after the counted pulse falls, which may cut the next pulse as it rises.
            started = bench.cycle()
            while len(bench.pulses) < marks + cut:
                await FallingEdge(bench.dut.clk)
                if bench.cycle() - started > 40000:
                    fuse = await bench.fuse_status()
                    problems.append(f"{label}{len(bench.pulses) - marks} of {cut} pulses in 40,000 cycles: fuse "
                                    f"BUSY {field(fuse, 14, 1)} FULL {field(fuse, 15, 1)} PROG_ERR "
                                    f"{field(fuse, 16, 1)} REFUSED {field(fuse, 17, 1)} RECORDS {field(fuse, 19, 6)}")
                    return
            await ClockCycles(bench.dut.clk, 40 + 3)

        await bench.focus(SEG_FUSE)
        # a short settle: TCK must run for the update to cross, and the pulses are counted from here
        await jtag.write_fields(SEG_FUSE, [(0, 1, 1)], settle=4)
        bench.model.fuse_update(True, False, busy=False)
        errors = bench.otp_errors()
        fall_mark = len(bench.pulse_falls)
        await reset_during(bench, after_pulses())
        # rst_n may cut a sense that has just begun, which the OTP model counts; that is allowed, so only
        # errors from before the reset count
        cut_errors = {name: count for name, count in bench.otp_errors().items() if count != errors.get(name, 0)}
        for name in cut_errors:
            getattr(bench.dut.u_otp, name).value = errors.get(name, 0)
        print(f"{label}OTP model errors at the reset: {cut_errors}")
        await bench.wait_repair_done()
        seen = mm.words_to_array(bench.otp_words())
        if seen & old != old or seen & ~planned:
            problems.append(f"{label}the cut pass burned bits outside its records")
        # The reset may cut a pulse that has just risen, which burns nothing, so only whole pulses count.
        rises, falls = bench.pulses[marks:], bench.pulse_falls[fall_mark:]
        whole = sum(1 for rise, fall in zip(rises, falls) if fall - rise >= 10)
        if popcount(seen) - popcount(old) != whole:
            problems.append(f"{label}{popcount(seen) - popcount(old)} bits burned by {whole} whole pulses (rises at "
                            f"cycles {rises}, falls {falls}, rst_n at {bench.reset_cycle})")
        bench.model.array = seen
        result = bench.model.reload()
        print(f"{label}{popcount(seen) - popcount(old)} of {bits} bits burned, reload trace {result.trace[-4:]}, flags {result.flags}")
        problems += await bench.check_image(label)
        problems += bench.check_chain(label)
        await bench.fuse_fields([(2, 8, 40), (10, 4, 15)])
        await bench.fuse_checks(problems, label)

    # a stuck cell on every memory, until the array is full
    for number in range(2):
        label = f"seed {SEED} pass {number} behind the cut: "
        for m in range(8):
            bench.add_faults(m, stress.logical_cells(rng, bench.mems[m], bench.model.repairs[m], 1))
        elements, background = stress.random_program(rng, length=rng.randint(2, 5))
        await bench.load_program(elements, background)
        await run_probed(bench, problems, label)
        await bench.program(problems, label)
        await bench.snapshot_checks(problems, label)
        print(f"{label}changed {bench.model.changed}, {mm.used_slots(bench.model.array)} slots, full "
              f"{bench.model.full}")
    if not bench.model.full:
        problems.append(f"seed {SEED}: scenario: the array never became full")
    await bench.reload(problems, f"seed {SEED} final RELOAD: ")
    await bench.fuse_checks(problems, f"seed {SEED} final RELOAD: ")
    problems += check_steps(bench)
    report(bench, "test_program_meets_requests")
    finish(problems)


@cocotb.test(timeout_time=1.5, timeout_unit="ms")
async def test_program_errors(dut):
    """A weak fuse bit inside a new record sets PROG_ERR and its reload flags the memory; SENSE of 0 and 1
    act as 2."""
    rng = random.Random(7919 * SEED + 4)
    bench = StressBench(dut)
    await bench.start()
    jtag = bench.jtag
    problems = []
    array = stress.random_image(rng, bench.mems, rng.randint(3, 30))
    bench.otp_load(array)
    bench.model.array = array
    await reset_during(bench, clk_time(10))
    await bench.wait_repair_done()
    bench.model.reload()
    order = list(range(8))
    rng.shuffle(order)

    # a bit of the new records that reads 0 after its pulse
    label = f"seed {SEED} weak bit: "
    for m in order[:2]:
        bench.add_faults(m, stress.logical_cells(rng, bench.mems[m], bench.model.repairs[m], 1))

    # The preloaded image can leave both memories with every spare in use, so their new cells are
    # unrepairable and the pass has no record. One more memory that still takes a repair gets a cell then.
    row_repair = bench.model.row_repair
    if not any(stress.takes_repair(bench.model.repairs[m], row_repair) for m in order[:2]):
        open_mems = [m for m in order[2:] if stress.takes_repair(bench.model.repairs[m], row_repair)]
        assert open_mems, f"{label}scenario: no memory of the preloaded image takes a repair"
        m = open_mems[0]
        bench.add_faults(m, stress.logical_cells(rng, bench.mems[m], bench.model.repairs[m], 1))
    elements, background = stress.random_program(rng, length=rng.randint(2, 5))
    await bench.load_program(elements, background)
    await run_probed(bench, problems, label)
    planned, _ = mm.program_pass(bench.model.array, bench.model.repairs, bench.model.changed)
    new_bits = [bit for bit in range(mm.FUSE_BITS) if (planned >> bit) & 1 and not (bench.model.array >> bit) & 1]
    assert new_bits, f"{label}scenario: the pass adds no fuse bit"
    weak_bit = rng.choice(new_bits)
    bench.otp_load(bench.model.array, 1 << weak_bit)
    await bench.program_fuses()
    bench.model.fuse_update(True, False, busy=False)
    bench.model.program()
    bench.prog_err = 1
    check_otp(bench, problems, label.rstrip(": "))
    await bench.fuse_checks(problems, label)
    await bench.snapshot_checks(problems, label)
    result = await bench.reload(problems, f"{label}RELOAD: ", array=bench.model.array & ~(1 << weak_bit))
    print(f"{label}array bit {weak_bit} (slot {weak_bit // mm.REC_W}, bit {weak_bit % mm.REC_W}), flags "
          f"{result.flags}")
    await bench.fuse_checks(problems, f"{label}RELOAD: ")

    # SENSE of 0 and 1 read the array as SENSE 2 does
    for sense in (0, 1):
        label = f"seed {SEED} SENSE {sense}: "
        await bench.fuse_fields([(2, 8, 20), (10, 4, sense)])
        await bench.reload(problems, label, array=bench.model.array & ~(1 << weak_bit))
        await bench.fuse_checks(problems, label)
    errors = bench.otp_errors()
    if errors:
        problems.append(f"OTP model errors {errors}")
    report(bench, "test_program_errors")
    finish(problems)


@cocotb.test(timeout_time=1.5, timeout_unit="ms")
async def test_pulse_zero(dut):
    """A PULSE of 0 burns nothing and sets PROG_ERR; RECORDS keeps the last non-blank slot, and the next pass
    is appended there, so its reload finds no blank slot inside the image."""
    rng = random.Random(7919 * SEED + 6)
    bench = StressBench(dut)
    await bench.start()
    jtag = bench.jtag
    problems = []
    array = stress.random_image(rng, bench.mems, rng.randint(3, 30))
    bench.otp_load(array)
    bench.model.array = array
    await reset_during(bench, clk_time(10))
    await bench.wait_repair_done()
    bench.model.reload()
    order = list(range(8))
    rng.shuffle(order)
    elements, background = stress.random_program(rng, length=rng.randint(2, 5))

    # PULSE of 0: the records are built, nothing burns, the read-back fails
    label = f"seed {SEED} PULSE 0: "
    for m in order[:4]:
        bench.add_faults(m, stress.logical_cells(rng, bench.mems[m], bench.model.repairs[m], 1))
    await bench.load_program(elements, background)
    await run_probed(bench, problems, label)
    if not any(bench.model.changed):
        problems.append(f"{label}scenario: no memory to program")
    await bench.fuse_fields([(2, 8, 0)])
    pulse_mark = len(bench.pulses)
    await bench.program_fuses()
    bench.model.fuse_update(True, False, busy=False)
    bench.model.changed = [0] * len(bench.mems)
    bench.prog_err = 1
    if len(bench.pulses) != pulse_mark:
        problems.append(f"{label}{len(bench.pulses) - pulse_mark} pulses")
    check_otp(bench, problems, label.rstrip(": "))
    await bench.fuse_checks(problems, label)
    problems += await bench.check_image(label)

    # the next pass appends after the last non-blank slot, so the image has no blank slot inside
    label = f"seed {SEED} pass after PULSE 0: "
    await bench.fuse_fields([(2, 8, 20)])
    for m in order[4:]:
        bench.add_faults(m, stress.logical_cells(rng, bench.mems[m], bench.model.repairs[m], 1))
    await bench.load_program(elements, background)
    await run_probed(bench, problems, label)
    if not any(bench.model.changed):
        problems.append(f"{label}scenario: no memory to program")
    await bench.program(problems, label)
    await bench.reload(problems, f"{label}RELOAD: ")
    await bench.fuse_checks(problems, f"{label}RELOAD: ")
    report(bench, "test_pulse_zero")
    finish(problems)


@cocotb.test(timeout_time=1.5, timeout_unit="ms")
async def test_clk_reset_mid_run(dut):
    """rst_n at a random point of a random run on repaired memories, which refused a RELOAD sent with its
    START; a START with an INS_WRITE that crosses before repair-done is refused whole; functional accesses
    from the first cycle of repair-done, one beyond the memory's words; the next run matches the model with
    the reloaded repairs, and a PULSE write after it clears REFUSED."""
    rng = random.Random(7919 * SEED + 5)
    bench = StressBench(dut)
    await bench.start()
    jtag = bench.jtag
    problems = []
    array = stress.random_image(rng, bench.mems, rng.randint(3, 12))
    bench.otp_load(array)
    bench.model.array = array
    await reset_during(bench, clk_time(10))
    await bench.wait_repair_done()
    bench.model.reload()
    draw_faults(bench, rng)
    elements, background = stress.random_program(rng, length=rng.randint(4, 16))
    await bench.load_program(elements, background)
    cycles = mm.run_cycles(bench.mems, elements)

    # START with a RELOAD in its scan, which the run refuses; rst_n must clear the REFUSED it sets
    label = f"seed {SEED} rst_n in a run: "
    both = 1 << SEG_MBIST | 1 << SEG_FUSE
    await jtag.open(both)
    await jtag.segnet({SEG_MBIST: set_field(jtag.shadow[SEG_MBIST], 0, 1, 1),
                       SEG_FUSE: set_field(jtag.shadow[SEG_FUSE], 1, 1, 1)})
    await jtag.idle(24)
    await wait_level(dut.sts_mbist_busy, 1, 2000, "MBIST did not start")
    bench.model.mbist_update(True, False, refused=False)
    bench.model.fuse_update(True, False, busy=True)
    bench.runs += 1
    bench.inside["refused"] += 1
    started = bench.cycle()
    into = rng.randint(cycles // 10, cycles * 9 // 10)

    # The refused RELOAD is read back before the cut: in the fuse segment when the cut leaves room for its
    # scans, otherwise in SNAPSHOT, whose REFUSED is the fuse one's alone because START was accepted. A cut
    # that falls inside the read comes right after it.
    if into > 2500:
        value = await jtag.read_seg(SEG_FUSE)
        bench.refused_reads[bench.model.fuse_refused] += 1
        seen = field(value, FUSE_REFUSED, 1)
        if seen != bench.model.fuse_refused:
            problems.append(f"{label}fuse REFUSED {seen} after a RELOAD sent with START")
    else:
        value = await jtag.snapshot()
        seen = field(value, TOP_REFUSED, 1)
        bench.top_refused_check(problems, f"{label}SNAPSHOT after a RELOAD sent with START: ", seen)
    read_inside = dut.sts_mbist_busy.value == 1
    await clk_time(max(1, into - (bench.cycle() - started)))
    if dut.sts_mbist_busy.value != 1:
        problems.append(f"{label}MBIST not busy {into} cycles into a run of {cycles}")
    elif read_inside and seen == 1:
        bench.cut_refused += 1
    await FallingEdge(dut.clk)
    dut.rst_n.value = 0
    bench.restart_step_monitor(bench.cycle())
    await ClockCycles(dut.clk, 2)
    quiet = {"sts_mbist_busy": dut.sts_mbist_busy, "sts_repair_done": dut.sts_repair_done,
             "otp_prog": dut.otp_prog, "otp_sense": dut.otp_sense}
    for name, handle in quiet.items():
        if handle.value != 0:
            problems.append(f"{label}{name} high while rst_n is low")

    # a START with an INS_WRITE, updated while rst_n is low, crosses once it rises and before repair-done
    jtag.after_clk_reset()
    bench.loaded = None
    busy_mark = len(bench.busy_rises)
    word = stress.random_program(rng, length=1)[0][0].encode()
    address = rng.randrange(16)
    await jtag.write_fields(SEG_MBIST, [(0, 1, 1), (5, 1, 1), (6, 4, address), (10, 16, word)], settle=0)
    await FallingEdge(dut.clk)
    dut.rst_n.value = 1
    released = bench.cycle()
    bench.after_clk_reset()
    bench.model.mbist_update(True, False, refused=True)
    await jtag.idle(24)
    await bench.wait_repair_done()
    repair_done = bench.cycle()

    # functional accesses in the first cycles of repair-done: data through every memory's reloaded repair,
    # and a write beyond the words, which must not land anywhere
    bench.model.reload()
    for m in rng.sample(range(8), 3):
        mem = bench.mems[m]
        address_in = rng.randrange(mem.words)
        data = rng.getrandbits(mem.width)
        await bench.functional_write(m, address_in, data)
        beyond = address_in + mem.words * rng.randint(1, 8192 // mem.words - 1)
        await bench.functional_write(m, beyond, data ^ ((1 << mem.width) - 1))
        got = await bench.functional_read(m, address_in)
        expected = stress.functional_expect(mem, bench.model.repairs[m], bench.faults[m], address_in, data)
        if got != expected:
            problems.append(f"{label}memory {m} address {address_in}: functional read {got:#x}, expected "
                            f"{expected:#x} (address {beyond} written with the inverse)")
    if len(bench.busy_rises) != busy_mark:
        problems.append(f"{label}MBIST started after rst_n")
    value = await jtag.read_seg(SEG_MBIST)
    if not field(value, 65, 1):
        problems.append(f"{label}START that crossed {repair_done - released} cycles before repair-done not refused")
    # The read's own update sends the refused scan's INS_ADDR and INS_DATA again. INS_DATA reads the addressed
    # word, which the reset store holds at 0, so the update changes a field and is accepted unless both are 0.
    bench.model.mbist_update(False, address != 0 or word != 0, refused=False)
    # the shadow takes the reset store's word, and INS_ADDR already holds address, so this write is ignored
    jtag.shadow[SEG_MBIST] = set_field(jtag.shadow[SEG_MBIST], 10, 16, 0)
    await jtag.write_fields(SEG_MBIST, [(6, 4, address)], settle=24)
    value = await jtag.read_seg(SEG_MBIST)
    if field(value, 10, 16) != 0:
        problems.append(f"{label}the refused update wrote instruction {address}: {field(value, 10, 16):#06x}")
    if field(value, 65, 1) != bench.model.mbist_refused:
        problems.append(f"{label}MBIST REFUSED {field(value, 65, 1)} after INS_ADDR {address} was written, "
                        f"expected {bench.model.mbist_refused}")
    if field(value, 62, 2) != 0:
        problems.append(f"{label}MBIST BUSY, DONE {field(value, 62, 1)}{field(value, 63, 1)} after rst_n")
    problems += await bench.check_image(label)
    problems += bench.check_chain(label)
    await bench.fuse_checks(problems, label)
    top = await bench.snapshot_checks(problems, label)
    if not field(top, 8, 1):
        problems.append(f"{label}CLK_RESET_SEEN clear after rst_n")

    label = f"seed {SEED} run after rst_n: "
    await bench.load_program(elements, background)
    intrusion = rng.choice([kind for kind in ("start", "reload") if stress.request_fits(kind, bench.mems, elements)])
    await run_probed(bench, problems, label, intrusion)
    visible_check(bench, problems, label)
    problems += check_steps(bench)

    # an accepted update that changes only PULSE clears REFUSED
    label = f"seed {SEED} PULSE after the run: "
    await bench.fuse_fields([(2, 8, 24)])
    await bench.fuse_checks(problems, label)
    await bench.snapshot_checks(problems, label)
    if bench.cut_refused < 1:
        problems.append(f"seed {SEED}: scenario: no refused RELOAD was read back before rst_n cut its run")
    report(bench, "test_clk_reset_mid_run")
    finish(problems)


def report(bench, test):
    print(f"seed {SEED} {test}: {bench.runs} runs, inside them {bench.inside['refused']} refused requests and "
          f"{bench.inside['reads']} status reads; fuse REFUSED compared {bench.refused_reads[0]} times at 0 and "
          f"{bench.refused_reads[1]} times at 1; top REFUSED compared with REFUSED set on "
          f"{bench.top_refused_reads}; refused RELOADs read back and cut by rst_n {bench.cut_refused}")


TESTS = ["test_random_passes", "test_damaged_images", "test_program_meets_requests", "test_program_errors",
         "test_pulse_zero", "test_clk_reset_mid_run"]
SEEDS = [1]
REGRESSION_SEEDS = [2, 3, 4]

# cocotb tests that fail on the current design, with the reason; they fail on every seed
KNOWN_FAILURES = {}

# single items that fail on one seed, with the reason
KNOWN_ITEM_FAILURES = {}


def known_reason(testcase, seed):
    return KNOWN_FAILURES.get(testcase) or KNOWN_ITEM_FAILURES.get((testcase, seed))


def run_stress(testcase, seed, known=False):
    """Run one cocotb test of this module on the small memory list with FR_MEM_SEED seed.

    A known failure raises AssertionError only when its test ran and the results file records it as failed
    (a bound checker's assertion stops the simulator, which the runner reports as an error); anything else
    stays an error.
    """
    parameters = {"NUM_NODES": 2, "CHAIN_LEN": 16, "NUM_MEMS": len(SMALL_MEM_LIST),
                  "MEM_LIST": f"{32 * 16}'h{mm.mem_list_param(SMALL_MEM_LIST):0128x}"}
    env = {"FR_BUILD_NAME": "default", "FR_MEM_SEED": str(seed),
           "FR_MEM_LIST": ",".join(f"{entry:08x}" for entry in SMALL_MEM_LIST)}
    build_dir = fr_runner.build("mem/top_default_small", "fr_tb", build="default", extra_sources=["dv/tb/fr_tb.sv"],
                                parameters=parameters)
    label = f"test_mem_stress_{testcase}_seed{seed}"
    try:
        fr_runner.run_checked(build_dir, "fr_tb", "test_mem_stress", seed=seed, testcase=[testcase], extra_env=env,
                              label=label)
    except (SystemExit, RuntimeError):
        results = Path(build_dir) / f"results_{label}.xml"
        if not known or not results.exists():
            raise
        total, failed = get_results(results)
        if known and total == 1 and failed == 1:
            raise AssertionError(f"{testcase} seed {seed} failed") from None
        raise


def stress_params(seeds, marks=()):
    params = []
    for testcase in TESTS:
        for seed in seeds:
            reason = known_reason(testcase, seed)
            case_marks = list(marks)
            if reason:
                case_marks.append(pytest.mark.xfail(strict=True, raises=AssertionError, reason=reason))
            params.append(pytest.param(testcase, seed, marks=case_marks, id=f"{testcase}-seed{seed}"))
    return params


@pytest.mark.parametrize("testcase,seed", stress_params(SEEDS))
def test_mem_stress(testcase, seed):
    run_stress(testcase, seed, known=bool(known_reason(testcase, seed)))


@pytest.mark.regression
@pytest.mark.parametrize("testcase,seed", stress_params(REGRESSION_SEEDS))
def test_mem_stress_regression(testcase, seed):
    run_stress(testcase, seed, known=bool(known_reason(testcase, seed)))
