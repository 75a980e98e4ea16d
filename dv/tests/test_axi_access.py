# AXI access at the top: register map, errors, in-field flows with trst_n held low, and resets
import copy
import os
import random
import re

import cocotb
import pytest
from cocotb.triggers import FallingEdge, RisingEdge, Timer

import fr_axi
from fr_axi import ROOT, AxiBench
from fr_jtag import FrJtag, set_field
from fr_pads import ScanBench, to_int
from model import fr_axi_model as am
from model.fr_lbist_model import expected_signature, plant_stuck_term, run as lbist_run
from model.fr_scan_model import CLEAR, packet
from test_lbist_run import lbist_configs, lbist_masks, lbist_view, lbist_write, pick_fault
from test_mem_top import MemBench, fault_map, mm, run_top

NUM_NODES = 2
BUILD_NAME = os.environ.get("FR_BUILD_NAME", "default")

# action bits of each segment, which an update carries only when it means them
ACTIONS = {am.TOP: [0], am.HOST: [0, 1], am.CAP: [52], am.MBIST: [0, 5, 26], am.BIRA: [], am.FUSE: [0, 1],
           am.LBIST: [0, 1]}
REPAIR_DONE_BOUND = 6000


def write_fields_of(seg, view):
    """The write fields of a view with every action bit cleared: an update of this value changes nothing."""
    value = view & am.write_mask(seg)
    for bit in ACTIONS[seg]:
        value &= ~(1 << bit)
    return value


def clear_packets(count):
    return [word for _ in range(count) for word in packet(CLEAR)]


class InField:
    """fr_tb with the AXI master, the pad and core models, trst_n held low and TCK stopped."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.axi = AxiBench(dut)
        self.scan = ScanBench(dut, seed=seed, num_nodes=NUM_NODES, has_compare=BUILD_NAME != "nocmp")
        self.model = am.AxiModel()
        self.mem = None

    async def start(self):
        dut = self.dut
        # earlier tests of one simulation leave faults, fuses and planted terms behind
        for n in range(NUM_NODES):
            self.scan.core(n).stuck.value = 0
        for word in range(128):
            dut.u_otp.fuse[word].value = 0
            dut.u_otp.weak_bits[word].value = 0
        for name in ["err_repulse", "err_pulse_width", "err_both", "err_addr_change", "err_no_idle",
                     "err_sense_width"]:
            getattr(dut.u_otp, name).value = 0
        self.mem = AxiMem(dut, self)
        for m in range(len(self.mem.mems)):
            self.mem.set_faults(m, {})
        await self.scan.start()
        await self.axi.start()
        await self.wait_repair_done()

    @property
    def cycle(self):
        return self.axi.cycle

    async def wait_repair_done(self, bound=REPAIR_DONE_BOUND):
        """sts_repair_done and the top view's REPAIR_DONE within the reload bound of the small list."""
        start = self.cycle
        value = await self.axi.wait_view(am.TOP, lambda v: v >> 9 & 1, timeout=bound, poll=64,
                                         what="REPAIR_DONE after a reload")
        assert to_int(self.dut.sts_repair_done) == 1
        return self.cycle - start

    async def clk_reset(self, cycles=4):
        """rst_n alone, with the port idle; the models restart."""
        await self.scan.reset(cycles)
        self.model.clk_reset()
        if self.mem is not None:
            self.mem.model.clk_reset()
            self.mem.loaded = None
        await self.wait_repair_done()

    # state reads

    async def snapshot(self):
        """Everything an access must leave unchanged: image, every view word, IN_TAKEN and STATUS."""
        axi = self.axi
        views = {}
        for seg in range(am.NUM_SEGS):
            record = await axi.read(fr_axi.view_address(seg), am.VIEW_WORDS)
            assert all(r == am.OKAY for r in record.resps), f"view {seg} read answered {record.resps}"
            views[seg] = record.words
        return {"image": await axi.read_image(), "views": views, "IN_TAKEN": await axi.in_taken(),
                "STATUS": (await axi.status()).raw}

    async def check_status(self, label=""):
        """STATUS as the model gives it with the port quiet, and as the host and LBIST views compose it."""
        status = await self.axi.status()
        host = await self.axi.read_view(am.HOST)
        lbist = await self.axi.read_view(am.LBIST)
        model = self.model
        want = am.status_word(model.in_free(), model.out_held, model.host_view_bits(), 0)
        assert status.raw == want, f"{label}STATUS {status.raw:#010x}, model {want:#010x}"
        composed = am.status_word(model.in_free(), model.out_held, host, lbist)
        assert status.raw == composed, f"{label}STATUS {status.raw:#010x}, from the views {composed:#010x}"
        mask = 1 << am.HOST_SOURCE | 1 << am.HOST_KEEP | 1 << am.HOST_SOURCE_ACTIVE | 1 << am.HOST_KEEP_ACTIVE \
            | 1 << am.HOST_PENDING
        assert host & mask == model.host_view_bits(), \
            f"{label}host view {host:#018x}, model SOURCE/KEEP bits {model.host_view_bits():#018x}"
        assert await self.axi.in_taken() == model.in_taken, f"{label}IN_TAKEN"
        return status

    # packets

    async def set_source(self, source, keep=0):
        self.model.host_update(source << am.HOST_SOURCE | keep << am.HOST_KEEP)
        await self.axi.set_source(source, keep)
        self.model.quiet_point()

    async def send_packets(self, words, lbist=False):
        """Packets through PKT_IN, the scan model fed and the returns awaited on the pads."""
        returned = self.scan.model.feed(words)
        self.scan.expected += returned
        resps = await self.axi.send(words)
        assert all(r == am.OKAY for r in resps), f"PKT_IN bursts answered {resps}"
        for first in range(0, len(words), 256):
            self.model.write_burst(am.PKT_IN, words[first:first + 256])
        self.model.take_all()
        self.model.keep_returned(returned, lbist)
        await self.scan.wait_returned()
        await self.axi.wait_status(lambda s: s.in_free == am.IN_DEPTH, what="PKT_IN queue empty")
        assert await self.axi.in_taken() == self.model.in_taken, "IN_TAKEN after the packets"
        return returned

    # logic BIST through the registers

    async def configure(self, configs, extra_masked=0):
        model = self.scan.model
        words = model.config_packet(configs)
        scratch = copy.deepcopy(model)
        scratch.feed(words)
        words += model.mask_packet(lbist_masks(scratch, self.rng, extra_masked))
        await self.send_packets(words)

    async def lbist(self, seed, patterns, expected=None, refuse_pkt_in=False):
        """START by UPDATE, DONE by the view; the view, the pads and STATUS are checked against the model."""
        axi = self.axi
        outcome = lbist_run(self.scan.model, seed, patterns)
        assert outcome.unknown == 0, "signature bits would depend on unknown responses"
        if expected is None:
            expected = outcome.signature
        self.scan.expected += outcome.returned
        await axi.send_update(am.LBIST, lbist_write(patterns, seed, expected))
        first = lbist_view(await axi.read_view(am.LBIST))
        assert (first["PENDING"] or first["BUSY"]) and not first["DONE"] and not first["REFUSED"], \
            f"LBIST view right after the START response: {first}"
        refused = None
        busy_seen = False
        if refuse_pkt_in:
            await axi.wait_status(lambda s: s.lbist_busy, poll=4, what="LBIST_BUSY")
            busy_seen = True
            before = await axi.in_taken()
            record = await axi.pkt_in(packet(CLEAR))
            refused = (record.resp, before, await axi.in_taken(), (await axi.status()).lbist_busy)
        limit = 40 * len(outcome.words) + 4000
        value = await axi.wait_view(am.LBIST, lambda v: lbist_view(v)["DONE"] or lbist_view(v)["ABORTED"],
                                    timeout=limit, poll=64, what="LBIST DONE")
        view = lbist_view(value)
        want = dict(BUSY=0, PENDING=0, DONE=1, PASS=int(expected == outcome.signature),
                    FAIL=int(expected != outcome.signature), REFUSED=0, ABORTED=0, CAP_FAULT=0,
                    COMPLETED=patterns, SIGNATURE=outcome.signature)
        problems = [f"{name} {view[name]:#x}, model {want[name]:#x}" for name in want if view[name] != want[name]]
        written = write_fields_of(am.LBIST, value)
        if written != lbist_write(patterns, seed, expected, action=0):
            problems.append(f"write fields read {written:#x}")
        await self.scan.wait_returned()
        status = await axi.status()
        if status.lbist_busy or status.in_free != am.IN_DEPTH:
            problems.append(f"STATUS after the run {status}")
        if refused is not None:
            resp, before, after, busy = refused
            if resp != am.SLVERR or before != after or not busy:
                problems.append(f"PKT_IN during the run: {fr_axi.RESP_NAMES[resp]}, IN_TAKEN {before} then {after}, "
                                f"LBIST_BUSY {busy} after it")
        assert not problems, f"LBIST run of {patterns} patterns, seed {seed:016x}:\n  " + "\n  ".join(problems)
        return outcome, view, busy_seen

    def plant(self, node, chain, cell, value):
        """Stick one AND term of a core's capture function in the core model and the scan model."""
        core = self.scan.core(node)
        core.stuck_chain.value = chain
        core.stuck_position.value = cell
        core.stuck_value.value = value or 0
        core.stuck.value = 0 if value is None else 1
        plant_stuck_term(self.scan.model.cores[node], chain, cell, value)


class AxiMem(MemBench):
    """Memory test and repair through the segment registers alone, checked with the memory model."""

    def __init__(self, dut, field_bench):
        super().__init__(dut)
        self.bench = field_bench
        self.axi = field_bench.axi
        self.loaded = None

    async def seg_write(self, seg, fields):
        """Read the view, change fields in its write bits and send it back by UPDATE; returns the value."""
        value = write_fields_of(seg, await self.axi.read_view(seg))
        for lsb, width, new in fields:
            value = set_field(value, lsb, width, new)
        await self.axi.send_update(seg, value)
        return value

    async def mbist_write(self, fields):
        await self.seg_write(am.MBIST, fields)

    async def run(self, fast=True):
        """START by UPDATE; the view right after its response shows BUSY, then polled until DONE."""
        await self.mbist_write([(0, 1, 1)])
        value = await self.axi.read_view(am.MBIST)
        assert value >> 62 & 1 and not value >> 65 & 1, f"MBIST view right after START's response {value:#x}"
        cycles = mm.run_cycles(self.mems, self.elements)
        started = self.bench.cycle
        value = await self.axi.wait_view(am.MBIST, lambda v: not v >> 62 & 1, timeout=2 * cycles + 40000,
                                         poll=256, what="MBIST end")
        self.last_run_cycles = self.bench.cycle - started
        self.fail_logs = self.model.run(self.elements, self.background, fast)
        return value

    async def read_image(self):
        image = []
        statuses = None
        for m in range(len(self.mems)):
            await self.seg_write(am.BIRA, [(0, 4, m)])
            value = await self.axi.read_view(am.BIRA)
            assert value & 0xF == m, f"BIRA view MEM_SEL {value & 0xF}, written {m}"
            statuses = value >> 4 & 0xFFFF_FFFF
            image.append([None, value >> 36 & ((1 << 44) - 1), value >> 80 & 1, value >> 81 & 1])
        for m in range(len(self.mems)):
            image[m][0] = statuses >> (2 * m) & 3
        return image

    async def fuse_status(self):
        return await self.axi.read_view(am.FUSE)

    async def program_fuses(self, limit=400000):
        await self.seg_write(am.FUSE, [(0, 1, 1)])
        value = await self.axi.read_view(am.FUSE)
        assert value >> 14 & 1 and not value >> 17 & 1, f"fuse view right after PROGRAM's response {value:#x}"
        return await self.axi.wait_view(am.FUSE, lambda v: not v >> 14 & 1, timeout=limit, poll=1024,
                                        what="fuse programming end")

    async def reload(self):
        """RELOAD by UPDATE: REPAIR_DONE low right after the response, then back within the bound."""
        await self.seg_write(am.FUSE, [(1, 1, 1)])
        value = await self.axi.read_view(am.FUSE)
        assert value >> 14 & 1 and not value >> 18 & 1, f"fuse view right after RELOAD's response {value:#x}"
        await self.bench.wait_repair_done()
        self.model.reload()

    async def check_fuse(self, label):
        value = await self.fuse_status()
        flags = sum(f << m for m, f in enumerate(self.model.flags))
        seen = {"FULL": value >> 15 & 1, "PROG_ERR": value >> 16 & 1, "REPAIR_DONE": value >> 18 & 1,
                "RECORDS": value >> 19 & 0x3F, "FLAGS": value >> 25 & 0xFFFF, "PULSE": value >> 2 & 0xFF,
                "SENSE": value >> 10 & 0xF}
        want = {"FULL": int(self.model.full), "PROG_ERR": 0, "REPAIR_DONE": 1,
                "RECORDS": mm.used_slots(self.model.array), "FLAGS": flags, "PULSE": 20, "SENSE": 2}
        return [f"{label}fuse {name} {seen[name]}, model {want[name]}" for name in want if seen[name] != want[name]]


def finish(problems):
    for line in problems:
        print(line)
    assert not problems, f"{len(problems)} mismatches, first: {problems[0]}"


def timing_problems(record, label):
    """A register burst with the master always ready and nothing waiting: B two cycles after the last W beat,
    the first R beat on the fourth edge after the AR handshake and one beat per cycle after it."""
    if record.write:
        if record.resp_cycle != record.w_cycles[-1] + 2:
            return [f"{label}: B {record.resp_cycle - record.w_cycles[-1]} cycles after the last W beat, expected 2"]
        return []
    want = [record.address_cycle + 4 + index for index in range(record.length)]
    seen = [beat.cycle for beat in record.beats]
    if seen != want:
        return [f"{label}: R beats {[cycle - record.address_cycle for cycle in seen]} cycles after the AR "
                f"handshake, expected {[cycle - record.address_cycle for cycle in want]}"]
    return []


# register map and model, without a simulator

def test_axi_map_agrees():
    """The include files, the register header and the model (typed from the specification) agree."""
    header = (ROOT / "sw/fr_regs.h").read_text()
    defines = {name: int(value, 0) for name, value in re.findall(r"#define\s+(FR_\w+)\s+(0x[0-9A-Fa-f]+|\d+)", header)}
    model = {"FR_AXI_ID": am.ID, "FR_AXI_STATUS": am.STATUS, "FR_AXI_IN_TAKEN": am.IN_TAKEN,
             "FR_AXI_IMAGE": am.IMAGE, "FR_AXI_IMAGE_WORDS": am.IMAGE_WORDS, "FR_AXI_UPDATE": am.UPDATE,
             "FR_AXI_SEG_VIEW": am.VIEW, "FR_AXI_SEG_STRIDE": am.VIEW_STRIDE, "FR_AXI_SEG_WORDS": am.VIEW_WORDS,
             "FR_AXI_PKT_IN": am.PKT_IN, "FR_AXI_PKT_IN_LAST": am.PKT_IN_LAST, "FR_AXI_PKT_OUT": am.PKT_OUT,
             "FR_AXI_PKT_OUT_LAST": am.PKT_OUT_LAST, "FR_AXI_ST_IN_FREE_LSB": am.IN_FREE_LSB,
             "FR_AXI_ST_IN_FREE_W": am.IN_FREE_W, "FR_AXI_ST_OUT_HELD_LSB": am.OUT_HELD_LSB,
             "FR_AXI_ST_OUT_HELD_W": am.OUT_HELD_W, "FR_AXI_ST_SOURCE": am.ST_SOURCE, "FR_AXI_ST_KEEP": am.ST_KEEP,
             "FR_AXI_ST_PENDING": am.ST_PENDING, "FR_AXI_ST_LBIST_BUSY": am.ST_LBIST_BUSY,
             "FR_AXI_ST_CREDIT_WAIT": am.ST_CREDIT_WAIT, "FR_AXI_IN_TAKEN_W": 16, "FR_AXI_UPDATE_SEG_W": 3,
             "FR_AXI_BURST_FIXED": am.FIXED, "FR_AXI_BURST_INCR": am.INCR, "FR_AXI_BURST_WRAP": am.WRAP,
             "FR_AXI_SIZE_WORD": am.WORD_SIZE, "FR_AXI_RESP_OKAY": am.OKAY, "FR_AXI_RESP_SLVERR": am.SLVERR,
             "FR_UPD_GAP": am.UPD_GAP, "FR_AXI_RET_DEPTH": am.RET_DEPTH, "FR_AXI_IN_DEPTH": am.IN_DEPTH,
             "FR_HOST_SOURCE": am.HOST_SOURCE, "FR_HOST_KEEP": am.HOST_KEEP, "FR_HOST_PENDING": am.HOST_PENDING,
             "FR_HOST_SOURCE_ACTIVE": am.HOST_SOURCE_ACTIVE, "FR_HOST_KEEP_ACTIVE": am.HOST_KEEP_ACTIVE,
             "FR_HOST_CREDIT_WAIT": am.HOST_CREDIT_WAIT, "FR_LB_BUSY": am.LBIST_BUSY}
    for index, name in enumerate(fr_axi.SEG_NAMES):
        model[f"FR_SEG_{name}_W"], model[f"FR_SEG_{name}_WR_W"] = am.SEGMENTS[index]
    problems = []
    for name, value in model.items():
        include = {**fr_axi.AXI_PARAMS, **fr_axi.SEG_PARAMS}.get(name)
        if include != value:
            problems.append(f"{name}: include {include}, specification {value}")
        if defines.get(name) != value:
            problems.append(f"{name}: register header {defines.get(name)}, specification {value}")
    finish(problems)


def test_axi_model_plan():
    """The model's decisions on the specification's own cases."""
    assert am.plan(True, am.PKT_IN + 0x3F0, 5).reason == "INCR burst runs past PKT_IN"
    assert am.plan(True, am.PKT_IN + 0x3F0, 4).kind == "pkt_in"
    assert am.plan(True, am.PKT_IN + 0x3FC, 200, burst=am.FIXED).kind == "pkt_in"
    assert am.plan(True, am.PKT_IN, 4, source=0).kind == "failed"
    assert am.plan(True, am.PKT_IN, 4, lbist_busy=1).kind == "failed"
    assert am.plan(True, am.PKT_OUT, 2).kind == "failed"
    assert am.plan(False, am.PKT_IN, 2).kind == "failed"
    assert am.plan(False, am.PKT_OUT + 0x200, 3).kind == "pkt_out"
    assert am.plan(False, am.IMAGE, 4, burst=am.WRAP).kind == "failed"
    assert am.plan(False, am.IMAGE, 4, size=1).kind == "failed"
    read = am.plan(False, am.ID, 8)
    assert [b.ok for b in read.beats] == [True, True, True, False, True, True, True, True]
    edge = am.plan(False, 0x7F8, 3)
    assert [b.register for b in edge.beats] == [None, None, "PKT_IN"] and edge.resp == am.SLVERR
    update = am.plan(True, am.UPDATE, 3, burst=am.FIXED, data=[2, 7, 5])
    assert [b.ok for b in update.beats] == [True, False, True] and update.resp == am.SLVERR
    cut = am.plan(True, am.PKT_IN, 4, strobes=[0xF, 0x7, 0xF, 0xF])
    assert [b.action for b in cut.beats] == ["push", "dropped", "dropped", "dropped"] and cut.resp == am.SLVERR
    model = am.AxiModel()
    model.image_write(1, 0xAABBCCDD, 0b0110)
    assert model.image == 0x00BBCC00 << 32 and model.update(am.HOST) == 0
    assert am.status_word(4, 3, 1 << 60 | 1 << 62, 1 << 114) == 4 | 3 << 8 | 1 << 24 | 1 << 27 | 1 << 28
    # host shadows: a write-back of the values written is ignored, a change waits for the quiet point
    assert model.host_update(1 << am.HOST_SOURCE) and model.host_pending
    assert not model.host_update(1 << am.HOST_SOURCE)
    model.quiet_point()
    assert model.source == 1 and not model.host_pending
    stream = clear_packets(3)
    assert am.packet_ends(stream) == [2, 4, 6]


# top level: registers

@cocotb.test()
async def test_registers(dut):
    """ID, STATUS, IN_TAKEN and the image after reset; the image under byte strobes and bursts; register
    bursts with failing beats; exclusive access; BID and RID; every view word against the reset values. With
    the master always ready, B comes two cycles after the last W beat and the first R beat four cycles after
    the AR handshake."""
    bench = InField(dut, 21)
    await bench.start()
    axi, model, rng = bench.axi, bench.model, bench.rng
    problems = []

    assert await axi.read_reg(am.ID) == (am.IDCODE, am.OKAY)
    await bench.check_status("after reset: ")
    # the image after rst_n is checked by test_image_reset
    model.image = await axi.read_image()

    # every view word: OKAY, zero past the segment, and the reset values of the write fields
    for seg in range(am.NUM_SEGS):
        record = await axi.read(fr_axi.view_address(seg), am.VIEW_WORDS, arid=seg)
        value = sum(w << (32 * i) for i, w in enumerate(record.words))
        if record.resps != [am.OKAY] * am.VIEW_WORDS:
            problems.append(f"view {seg}: {record.resps}")
        if value >> am.SEGMENTS[seg][0]:
            problems.append(f"view {seg} has bits past its length: {value:#x}")
        if write_fields_of(seg, value) != am.reset_write_fields(seg):
            problems.append(f"view {seg} write fields {write_fields_of(seg, value):#x} after reset")
    top = await axi.read_view(am.TOP)
    host = await axi.read_view(am.HOST)
    if not (top >> am.TOP_CLK_RESET_SEEN & 1 and top >> am.TOP_HOST_UNCONFIGURED & 1 and top >> 4 & 0xF == 0):
        problems.append(f"top view {top:#010x}: CLK_RESET_SEEN, HOST_UNCONFIGURED and UPD_COUNT 0 expected")
    if not host >> am.HOST_UNCONFIGURED & 1:
        problems.append(f"host view {host:#x}: UNCONFIGURED expected")

    # image, one beat at a time and in bursts, with random strobes
    for step in range(24):
        kind = rng.choice(["beat", "incr", "fixed"])
        if kind == "beat":
            index = rng.randrange(4)
            address, data, strobes, burst = am.IMAGE + 4 * index, [rng.getrandbits(32)], [rng.randrange(16)], am.INCR
        elif kind == "incr":
            index = rng.randrange(4)
            count = rng.randint(1, 4 - index)
            address = am.IMAGE + 4 * index
            data = [rng.getrandbits(32) for _ in range(count)]
            strobes = [rng.randrange(16) for _ in range(count)]
            burst = am.INCR
        else:
            address = am.IMAGE + 4 * rng.randrange(4)
            count = rng.randint(2, 6)
            data = [rng.getrandbits(32) for _ in range(count)]
            strobes = [rng.randrange(16) for _ in range(count)]
            burst = am.FIXED
        awid = rng.randrange(16)
        record = await axi.write(address, data, strobes, burst=burst, awid=awid)
        want, _ = model.write_burst(address, data, strobes, burst)
        if record.resp != want:
            problems.append(f"image {kind} write at {address:#05x} strobes {strobes}: {record.resp}, model {want}")
        problems += timing_problems(record, f"image {kind} write {step}")
        image = await axi.read_image()
        if image != model.image:
            problems.append(f"image after {kind} write {step}: {image:#034x}, model {model.image:#034x}")

    # a read burst over ID to IMAGE 3 fails at 0x00C only, and FIXED reads repeat one register
    record = await axi.read(am.ID, 8, arid=9)
    live = {"STATUS": (await axi.status()).raw, "IN_TAKEN": await axi.in_taken()}
    want = model.read_burst(am.ID, 8, live=lambda name, offset: live[name])
    seen = list(zip(record.words, record.resps))
    if seen != want:
        problems.append(f"INCR read 0x000 to 0x01C: {seen}, model {want}")
    problems += timing_problems(record, "INCR read 0x000 to 0x01C")
    record = await axi.read(am.IMAGE + 8, 5, burst=am.FIXED, arid=15)
    if record.words != [model.image_word(2)] * 5 or record.resps != [am.OKAY] * 5:
        problems.append(f"FIXED read of IMAGE 2: {record.words} {record.resps}")
    problems += timing_problems(record, "FIXED read of IMAGE 2")

    # register write bursts: failing beats before the image, and a FIXED UPDATE burst failing in the middle
    data = [rng.getrandbits(32) for _ in range(6)]
    record = await axi.write(am.IN_TAKEN, data, awid=3)
    want, _ = model.write_burst(am.IN_TAKEN, data)
    problems += timing_problems(record, "INCR write 0x008 to 0x01C")
    image = await axi.read_image()
    if record.resp != want or image != model.image:
        problems.append(f"INCR write 0x008 to 0x01C: {record.resp}, image {image:#x}; model {want}, {model.image:#x}")

    # CAP and FUSE fields from one image: SETTLE 0x5C keeps the fuse action bits clear
    cap = write_fields_of(am.CAP, await axi.read_view(am.CAP))
    cap = set_field(set_field(cap, 0, 8, 0x5C), 8, 8, 0x0A)
    assert await axi.write_image(cap) == am.OKAY
    model.image = cap
    record = await axi.write(am.UPDATE, [am.CAP, 7, am.FUSE], burst=am.FIXED, awid=12)
    want, decided = model.write_burst(am.UPDATE, [am.CAP, 7, am.FUSE], burst=am.FIXED)
    cap_view = write_fields_of(am.CAP, await axi.read_view(am.CAP))
    fuse_view = write_fields_of(am.FUSE, await axi.read_view(am.FUSE))
    if record.resp != want or want != am.SLVERR:
        problems.append(f"FIXED UPDATE burst with a bad middle beat answered {record.resp}")
    if cap_view != cap & am.write_mask(am.CAP) or fuse_view != cap & am.write_mask(am.FUSE):
        problems.append(f"FIXED UPDATE burst: CAP fields {cap_view:#x}, FUSE fields {fuse_view:#x}, both from "
                        f"image {cap:#x}")

    # exclusive access is done and answered OKAY
    record = await axi.write(am.IMAGE, [0x1234_5678], lock=1, awid=5)
    model.image_write(0, 0x1234_5678)
    read = await axi.read(am.IMAGE, 1, lock=1, arid=6)
    if record.resp != am.OKAY or read.resps != [am.OKAY] or read.words != [0x1234_5678]:
        problems.append(f"exclusive write {record.resp}, exclusive read {read.resps} {read.words}")

    axi.check()
    finish(problems)


@cocotb.test()
async def test_views_match_tap(dut):
    """With TCK running, each segment's view equals what a Capture-DR of it loads, after the port wrote
    the capture, MBIST, BIRA and LBIST fields; UPD_COUNT counts the TAP's updates only."""
    bench = InField(dut, 22)
    await bench.start()
    axi, rng = bench.axi, bench.rng
    jtag = FrJtag(dut)
    await jtag.trst()
    problems = []
    cap = write_fields_of(am.CAP, await axi.read_view(am.CAP))
    await axi.send_update(am.CAP, set_field(set_field(cap, 0, 8, 7), 44, 8, 0x1B))
    await axi.send_update(am.MBIST, set_field(0, 6, 4, 3))
    await axi.send_update(am.BIRA, 5)
    await axi.send_update(am.LBIST, lbist_write(rng.randint(1, 99), rng.getrandbits(64) | 1,
                                                rng.getrandbits(32), action=0))
    for seg in range(am.NUM_SEGS):
        view = await axi.read_view(seg)
        # the TAP writes back what the port wrote, which its unit ignores
        jtag.shadow[seg] = write_fields_of(seg, view)
        captured = await jtag.read_seg(seg, settle=24)
        await jtag.open(0)
        again = await axi.read_view(seg)
        if seg == am.TOP:
            # UPD_COUNT moved with the TAP's own updates, so it is left out here
            captured, view, again = (v & ~0xF0 for v in (captured, view, again))
        if not captured == view == again:
            problems.append(f"segment {seg}: TAP {captured:#x}, AXI before {view:#x}, after {again:#x}")
    # every segment was read by one scan and closed by another, each an update of its write fields
    await jtag.idle(16)
    top = await axi.read_view(am.TOP)
    count = top >> 4 & 0xF
    if count != 2 * am.NUM_SEGS % 16:
        problems.append(f"UPD_COUNT {count} after {2 * am.NUM_SEGS} TAP updates")
    await axi.send_update(am.CAP, write_fields_of(am.CAP, await axi.read_view(am.CAP)) ^ 1)
    if (await axi.read_view(am.TOP)) >> 4 & 0xF != count:
        problems.append("UPD_COUNT moved with an UPDATE write")
    axi.check()
    finish(problems)


# top level: errors

@cocotb.test()
async def test_slverr_cases(dut):
    """Every SLVERR case of the register map and the PKT_IN checks, each followed by reads showing that
    nothing changed: image, every view word, IN_TAKEN and STATUS, and nothing more returned on the pads."""
    bench = InField(dut, 23)
    await bench.start()
    axi, model, rng = bench.axi, bench.model, bench.rng
    problems = []
    image = rng.getrandbits(128) & ~0xFF
    assert await axi.write_image(image) == am.OKAY
    model.image = image

    async def case(label, write, address, length=1, data=None, strobes=None, burst=am.INCR, size=am.WORD_SIZE,
                   axi_en=True, source=None):
        """One failing access between two snapshots; with axi_en False the enable is low around it only."""
        before = await bench.snapshot()
        returned = len(bench.scan.out)
        data = data or [rng.getrandbits(32) for _ in range(length)]
        if strobes is None and size < am.WORD_SIZE:
            # narrow beats carry the strobes of their own byte lanes
            step = 1 << size
            strobes = [((1 << step) - 1) << ((address + step * i) % 4) for i in range(length)]
        decided = am.plan(write, address, length, burst, size, strobes, axi_en,
                          model.source if source is None else source, 0, data)
        if not axi_en:
            await axi.set_enable(0)
        if write:
            record = await axi.write(address, data, strobes, burst=burst, size=size, awid=rng.randrange(16))
            if record.resp != am.SLVERR or decided.resp != am.SLVERR:
                problems.append(f"{label}: BRESP {fr_axi.RESP_NAMES[record.resp]}, model "
                                f"{fr_axi.RESP_NAMES[decided.resp]}")
            if len(record.w_cycles) != length:
                problems.append(f"{label}: {len(record.w_cycles)} of {length} write beats taken")
        else:
            record = await axi.read(address, length, burst=burst, size=size, arid=rng.randrange(16))
            want = model.read_burst(address, length, burst, size, axi_en)
            if list(zip(record.words, record.resps)) != want or want != [(0, am.SLVERR)] * length:
                problems.append(f"{label}: read {record.words} {record.resps}, model {want}")
        if not axi_en:
            await axi.set_enable(1)
        await axi.cycles(16)
        after = await bench.snapshot()
        for name in before:
            if before[name] != after[name]:
                problems.append(f"{label}: {name} changed, {before[name]} then {after[name]}")
        if len(bench.scan.out) != returned:
            problems.append(f"{label}: {len(bench.scan.out) - returned} words returned on the pads")

    for offset, name in ((am.ID, "ID"), (am.STATUS, "STATUS"), (am.IN_TAKEN, "IN_TAKEN")):
        await case(f"write to {name}", True, offset)
    for seg in range(am.NUM_SEGS):
        await case(f"write to view {seg}", True, fr_axi.view_address(seg, rng.randrange(8)))
    await case("write burst over views", True, fr_axi.view_address(2), 8)
    await case("write to PKT_OUT", True, am.PKT_OUT)
    await case("write burst starting in PKT_OUT", True, am.PKT_OUT + 0x100, 16)
    await case("read of UPDATE", False, am.UPDATE)
    await case("read of PKT_IN", False, am.PKT_IN)
    await case("read burst of PKT_IN", False, am.PKT_IN_LAST - 12, 4)
    unlisted = [0x00C, 0x024, 0x0FC, 0x1E0, 0x7FC] + [rng.randrange(0x024, 0x100, 4) for _ in range(2)] \
        + [rng.randrange(0x1E0, 0x800, 4) for _ in range(3)]
    for offset in unlisted:
        await case(f"read of {offset:#05x}", False, offset)
        await case(f"write to {offset:#05x}", True, offset)
    await case("register read burst into PKT_IN", False, 0x7F4, 4)
    await case("register write burst into PKT_IN", True, 0x7F8, 3)
    await case("unaligned address into an unlisted offset", False, 0x00E)
    for strobe in (0x7, 0x1, 0x8, 0x0):
        await case(f"UPDATE with WSTRB {strobe:#x}", True, am.UPDATE, data=[am.CAP], strobes=[strobe])
    await case("UPDATE of segment 7", True, am.UPDATE, data=[7])
    await case("WRAP write to IMAGE", True, am.IMAGE, 4, burst=am.WRAP)
    await case("WRAP read of IMAGE", False, am.IMAGE, 4, burst=am.WRAP)
    await case("WRAP read of ID", False, am.ID, 2, burst=am.WRAP)
    for size in (0, 1):
        await case(f"AWSIZE {size} write to IMAGE", True, am.IMAGE, 2, size=size)
        await case(f"ARSIZE {size} read of IMAGE", False, am.IMAGE, 2, size=size)
    await case("PKT_IN with SOURCE 0", True, am.PKT_IN, 4, data=clear_packets(2))

    # axi_en low: every access fails, reads zero, UPDATE sends nothing
    await case("ID read with axi_en low", False, am.ID, axi_en=False)
    await case("image write with axi_en low", True, am.IMAGE, 4, axi_en=False)
    await case("UPDATE with axi_en low", True, am.UPDATE, data=[am.CAP], axi_en=False)
    await case("view read with axi_en low", False, fr_axi.view_address(am.CAP), 2, axi_en=False)
    await case("PKT_OUT read with axi_en low", False, am.PKT_OUT, 2, axi_en=False)

    # with SOURCE 1: PKT_IN refusals, and a cut by a partial strobe on the first beat
    await bench.set_source(1)
    await case("PKT_IN INCR past 0xBFC", True, am.PKT_IN_LAST - 12, 5, data=clear_packets(2) + [0])
    await case("WRAP PKT_IN", True, am.PKT_IN, 4, data=clear_packets(2), burst=am.WRAP)
    await case("AWSIZE 1 PKT_IN", True, am.PKT_IN, 4, data=clear_packets(2), size=1)
    await case("PKT_IN with axi_en low", True, am.PKT_IN, 4, data=clear_packets(2), axi_en=False)
    await case("PKT_IN with WSTRB 0x7 on its first beat", True, am.PKT_IN, 4, data=clear_packets(2),
               strobes=[0x7, 0xF, 0xF, 0xF])
    await case("PKT_OUT read on an empty queue", False, am.PKT_OUT, 3)

    # an accepted INCR burst that ends exactly at 0xBFC, and a FIXED one at 0xBFC
    for label, address, burst in (("INCR ending at 0xBFC", am.PKT_IN_LAST - 12, am.INCR),
                                  ("FIXED at 0xBFC", am.PKT_IN_LAST, am.FIXED)):
        words = clear_packets(2)
        returned = bench.scan.model.feed(words)
        bench.scan.expected += returned
        record = await axi.pkt_in(words, burst=burst, offset=address - am.PKT_IN)
        want, _ = model.write_burst(address, words, burst=burst)
        model.take_all()
        await bench.scan.wait_returned()
        taken = await axi.in_taken()
        if record.resp != want or want != am.OKAY or taken != model.in_taken:
            problems.append(f"PKT_IN {label}: {record.resp}, IN_TAKEN {taken}, model {want}, {model.in_taken}")

    # a partial strobe after a whole packet: the head took a packet boundary or less, and a resend from
    # IN_TAKEN gives exactly the model's returns
    words = clear_packets(3)
    base = await axi.in_taken()
    record = await axi.pkt_in(words, strobes=[0xF, 0xF, 0xF, 0x3, 0xF, 0xF])
    await axi.cycles(32)
    taken = (await axi.in_taken() - base) % 65536
    status = await axi.status()
    if record.resp != am.SLVERR or not 0 <= taken <= 3 or status.in_free != am.IN_DEPTH:
        problems.append(f"partial strobe on beat 3: {record.resp}, {taken} words taken, IN_FREE {status.in_free}")
    else:
        bench.scan.expected += bench.scan.model.feed(words)
        resend = await axi.pkt_in(words[taken:])
        await bench.scan.wait_returned()
        if resend.resp != am.OKAY or (await axi.in_taken() - base) % 65536 != len(words):
            problems.append(f"resend from IN_TAKEN: {resend.resp}")
    model.in_taken = await axi.in_taken()

    # with words held in PKT_OUT, failing accesses take none of them
    await bench.set_source(1, keep=1)
    await bench.send_packets(clear_packets(5))
    await axi.wait_status(lambda s: s.out_held == model.out_held, what="OUT_HELD")
    await case("WRAP read of PKT_OUT", False, am.PKT_OUT, 4, burst=am.WRAP)
    await case("ARSIZE 1 read of PKT_OUT", False, am.PKT_OUT, 2, size=1)
    await case("PKT_OUT read with axi_en low and words held", False, am.PKT_OUT, 2, axi_en=False)
    await case("write to PKT_OUT with words held", True, am.PKT_OUT + 4, 2)
    await case("register read burst into PKT_IN with words held", False, 0x7FC, 2)
    words, resps = await axi.pkt_out(model.out_held + 1)
    want = model.read_burst(am.PKT_OUT, len(words))
    if list(zip(words, resps)) != want:
        problems.append(f"PKT_OUT after the failing accesses: {words} {resps}, model {want}")
    axi.check()
    finish(problems)


@cocotb.test()
async def test_axi_en_falls_in_burst(dut):
    """Bursts accepted while axi_en reads high complete normally when it falls during them; the next ones
    fail, and raising it again restores the port."""
    bench = InField(dut, 24)
    await bench.start()
    axi, model, rng = bench.axi, bench.model, bench.rng
    problems = []
    axi.stalls(rng, read=0.5, write=0.5)
    data = [rng.getrandbits(32) for _ in range(16)]
    issued = len(axi.bursts)
    write = cocotb.start_soon(axi.write(am.IMAGE + 4, data, burst=am.FIXED, awid=4))
    read = cocotb.start_soon(axi.read(am.ID, 16, burst=am.FIXED, arid=7))
    while len(axi.bursts) < issued + 2 or any(b.address_cycle is None for b in axi.bursts[issued:]):
        await axi.cycles(1)
    dut.axi_en.value = 0
    left = 32 - sum(len(b.beats) + len(b.w_cycles) for b in axi.bursts[issued:])
    assert left >= 8, f"axi_en fell with only {left} beats to go"
    write, read = await write, await read
    model.write_burst(am.IMAGE + 4, data, burst=am.FIXED)
    if write.resp != am.OKAY or read.resps != [am.OKAY] * 16 or read.words != [am.IDCODE] * 16:
        problems.append(f"bursts across the fall of axi_en: write {write.resp}, read {set(read.resps)}")
    axi.stalls(rng)
    await axi.cycles(4)
    if await axi.read_reg(am.ID) != (0, am.SLVERR):
        problems.append("ID read after axi_en fell")
    await axi.set_enable(1)
    if await axi.read_reg(am.IMAGE + 4) != (model.image_word(1), am.OKAY):
        problems.append("IMAGE 1 after the FIXED burst across the fall of axi_en")
    axi.check()
    finish(problems)


# top level: in-field flows with trst_n held low and no TCK

@cocotb.test()
async def test_lbist_infield(dut):
    """SOURCE 1 by UPDATE, CONFIG and MASK from PKT_IN, LBIST started by UPDATE and read through the view:
    PASS with the model's signature; PKT_IN refused during the run; then a stuck capture term gives the
    model's failing signature."""
    bench = InField(dut, 25)
    await bench.start()
    rng = bench.rng
    assert dut.trst_n.value == 0
    await bench.set_source(1)
    await bench.check_status("SOURCE 1: ")
    enabled = list(range(NUM_NODES))
    configs = lbist_configs(rng, NUM_NODES, [rng.randint(6, 16) for _ in enabled], enabled)
    await bench.configure(configs)
    seed = rng.getrandbits(64) | 1
    outcome, view, busy = await bench.lbist(seed, 10, refuse_pkt_in=True)
    dut._log.info(f"signature {outcome.signature:08x} over {outcome.payload_words} words")
    assert busy

    # a stuck AND term in the capture function fails as the model says
    model = bench.scan.model
    good = copy.deepcopy(model)
    node, chain, cell, first = pick_fault(model, seed, rng, 8, enabled, earliest=1)
    bench.plant(node, chain, cell, 0)
    patterns = first
    good_signature = expected_signature(good, seed, patterns)
    outcome, view, _ = await bench.lbist(seed, patterns, expected=good_signature)
    assert view["FAIL"] and view["SIGNATURE"] != good_signature
    bench.plant(node, chain, cell, None)
    bench.scan.check_returned()
    bench.scan.check_cores()
    bench.scan.check_timing()
    assert dut.trst_n.value == 0 and dut.tck.value == 0
    bench.axi.check()


@cocotb.test()
async def test_mbist_infield(dut):
    """MBIST with injected memory faults, the BIRA view, a fuse PROGRAM and reloads after rst_n and by
    RELOAD, all through the registers, compared with the memory model; retests pass."""
    bench = InField(dut, 26)
    await bench.start()
    mem, rng = bench.mem, bench.rng
    problems = []
    mem.watch_chain()
    kinds = {0: "row", 2: "cells", 3: "col", 5: "cells", 6: "unrepairable", 7: "row"}
    if not mem.model.row_repair:
        kinds = {0: "cells", 3: "col", 5: "cells"}
    for m, kind in kinds.items():
        mem.set_faults(m, fault_map(rng, mem.mems[m], kind))
    await mem.load_program(mm.checkerboard(), 0)
    value = await mem.run()
    problems += mem.check_mbist(value, "first pass: ")
    problems += await mem.check_image("first pass: ")
    problems += mem.check_chain("first pass: ")
    top = await bench.axi.read_view(am.TOP)
    if top >> 11 & 1 != 1 or top >> 12 & 1 != int(any(mem.model.mem_fail)):
        problems.append(f"top view {top:#x} after the run")

    pulses = int(dut.u_otp.pulse_count.value)
    await mem.program_fuses()
    mem.model.program()
    words = mem.otp_words()
    if words != mm.array_to_words(mem.model.array):
        problems.append("OTP words after PROGRAM differ from the model")
    problems += await mem.check_fuse("after PROGRAM: ")
    problems += await mem.check_image("after PROGRAM: ")
    dut._log.info(f"PROGRAM burned {int(dut.u_otp.pulse_count.value) - pulses} pulses")

    # reload by rst_n, then retest
    await bench.clk_reset()
    mem.model.reload()
    problems += await mem.check_image("reload after rst_n: ")
    problems += mem.check_chain("reload after rst_n: ")
    problems += await mem.check_fuse("reload after rst_n: ")
    await mem.load_program(mm.checkerboard(), 0)
    value = await mem.run()
    problems += mem.check_mbist(value, "retest: ")
    for m, kind in kinds.items():
        if kind != "unrepairable" and mem.model.mem_fail[m]:
            problems.append(f"model: memory {m} fails its retest")

    # RELOAD by UPDATE brings back the fused repairs over the retest's image
    await mem.reload()
    problems += await mem.check_image("RELOAD: ")
    problems += mem.check_chain("RELOAD: ")
    problems += await mem.check_fuse("RELOAD: ")
    errors = mem.otp_errors()
    if errors:
        problems.append(f"OTP model errors {errors}")
    assert dut.trst_n.value == 0 and dut.tck.value == 0
    bench.axi.check()
    finish(problems)


# top level: resets

async def assert_rst(bench):
    """rst_n falls just after a rising clk edge, so that every handshake the monitor has logged is complete;
    returns the cycle count then."""
    await RisingEdge(bench.dut.clk)
    await Timer(100, unit="ps")
    bench.scan.assert_reset()
    return bench.cycle

class PortReset:
    """axi_rst_n pulses on an AxiBench, with the port outputs watched from the moment of the fall."""

    def __init__(self, axi):
        self.axi = axi
        self.falls = []

    async def pulse(self, cycles=4, offset=100, scramble=None):
        """axi_rst_n falls offset ps after the next rising clk edge and rises on a falling edge at least cycles
        cycles later. Returns the port outputs (VALID, READY or RLAST) seen high while it was low."""
        axi = self.axi
        await axi.assert_axi_reset(offset, scramble)
        fall = axi.cycle
        self.falls.append(fall)
        await Timer(1, unit="ps")
        seen = axi.port_outputs_high()
        while axi.cycle < fall + cycles:
            await FallingEdge(axi.clk)
            seen |= axi.port_outputs_high()
        await axi.release_axi_reset()
        return seen

    def check(self):
        self.axi.check()


async def keep_words(bench, packets):
    """SOURCE 1 and KEEP 1, then packets whose returns fill PKT_OUT; returns the words kept by the model."""
    await bench.set_source(1, keep=1)
    words = clear_packets(packets)
    await bench.send_packets(words)
    await bench.axi.wait_status(lambda s: s.out_held == bench.model.out_held, what="OUT_HELD")
    return list(bench.model.kept)


@cocotb.test()
async def test_rst_mid_burst(dut):
    """rst_n alone in a long PKT_OUT read burst, in a long PKT_IN write burst and during an UPDATE: each
    burst completes with SLVERR on its remaining beats, no address is taken while rst_n is low, the next
    access on the same ID is answered normally, and the port state is the reset state."""
    bench = InField(dut, 27)
    await bench.start()
    axi, rng = bench.axi, bench.rng
    problems = []

    async def rst_during(start_burst, label):
        """rst_n falls once the burst's address is taken and it has moved a few beats, and stays low until
        it has ended and 8 cycles more. Returns the burst and the cycle in which rst_n fell."""
        issued = len(axi.bursts)
        task = cocotb.start_soon(start_burst())
        while len(axi.bursts) <= issued or axi.bursts[issued].address_cycle is None:
            await FallingEdge(dut.clk)
        record = axi.bursts[issued]
        for _ in range(rng.randint(6, 20)):
            await FallingEdge(dut.clk)
        fall = await assert_rst(bench)
        high = set()
        after = 0
        while after < 8:
            await FallingEdge(dut.clk)
            # the port sees rst_n from the second edge after the fall
            if axi.cycle - fall >= 2:
                high |= {name for name in ("axi_awready", "axi_arready") if getattr(dut, name).value == 1}
            if task.done():
                after += 1
                high |= axi.port_outputs_high()
            elif axi.cycle - fall > 20000:
                break
        if high:
            problems.append(f"{label}: {sorted(high)} high while rst_n is low")
        if not task.done() or record.lost or not record.ended.is_set():
            problems.append(f"{label}: no response while rst_n is low")
        await bench.scan.release_reset(1)
        bench.model.clk_reset()
        await task
        return record, fall

    # PKT_OUT read of 256 beats under read stalls
    kept = await keep_words(bench, 12)
    axi.stalls(rng, read=0.7)
    record, fall = await rst_during(lambda: axi.read(am.PKT_OUT, 256, arid=3), "PKT_OUT read")
    axi.stalls(rng)
    problems += fr_axi.reset_read_problems(record, kept + [None] * (256 - len(kept)), fall + 1, label="PKT_OUT read")
    if not record.beats or record.beats[0].cycle >= fall:
        problems.append("stimulus: rst_n fell before the first PKT_OUT beat")
    await bench.wait_repair_done()
    data, resp = await axi.read_reg(am.STATUS, arid=3)
    if resp != am.OKAY or data != am.IN_DEPTH:
        problems.append(f"STATUS on ID 3 after rst_n: {data:#x} {resp}")
    await bench.check_status("after rst_n in a read: ")

    # PKT_IN write of 256 beats under write stalls: every beat taken, SLVERR
    await bench.set_source(1)
    axi.stalls(rng, write=0.6)
    words = clear_packets(128)
    record, fall = await rst_during(lambda: axi.pkt_in(words, awid=5), "PKT_IN write")
    axi.stalls(rng)
    if record.resp != am.SLVERR or len(record.w_cycles) != 256:
        problems.append(f"PKT_IN burst across rst_n: {record.resp}, {len(record.w_cycles)} beats taken")
    await bench.wait_repair_done()
    if await axi.write_reg(am.IMAGE, 0x5A5A_0001, awid=5) != am.OKAY or await axi.read_image() != 0x5A5A_0001:
        problems.append("image write on ID 5 after rst_n")
    bench.model.image = 0x5A5A_0001
    await bench.check_status("after rst_n in a write: ")

    # UPDATE waiting for its response when rst_n falls: SLVERR while rst_n is still low
    issued = len(axi.bursts)
    cocotb.start_soon(axi.write(am.UPDATE, [am.CAP], awid=9, wait=False))
    while len(axi.bursts) <= issued or axi.bursts[issued].address_cycle is None:
        await FallingEdge(dut.clk)
    record = axi.bursts[issued]
    fall = await assert_rst(bench)
    while not record.ended.is_set() and axi.cycle - fall < 2000:
        await axi.cycles(16)
    low = axi.cycle - fall
    await bench.scan.release_reset(2)
    bench.model.clk_reset()
    if not record.ended.is_set():
        while not record.ended.is_set() and axi.cycle - fall < low + 2000:
            await axi.cycles(16)
        problems.append(f"UPDATE (AWID 9, W beats taken {len(record.w_cycles)}) with rst_n falling after its "
                        f"address: no B in {low} cycles of rst_n low; after the release "
                        + (f"B {fr_axi.RESP_NAMES[record.resp]} at cycle {record.resp_cycle - fall}"
                           if record.ended.is_set() else "still none"))
    elif record.resp != am.SLVERR:
        problems.append(f"UPDATE across rst_n answered {fr_axi.RESP_NAMES[record.resp]}")
    await bench.wait_repair_done()
    if await axi.read_reg(am.ID, arid=9) != (am.IDCODE, am.OKAY):
        problems.append("ID read on ID 9 after rst_n")
    if record.ended.is_set():
        if await axi.write_reg(am.IMAGE, 0x77, awid=9) != am.OKAY:
            problems.append("image write on ID 9 after rst_n")
    axi.check()
    finish(problems)


@cocotb.test()
async def test_first_access_after_rst(dut):
    """An address offered through rst_n is taken on the seventh clk edge after rst_n rises, the fifth after
    the synchronized release, and answered with the reset state; a write offered the same way likewise."""
    bench = InField(dut, 28)
    await bench.start()
    axi = bench.axi
    problems = []
    for write in (False, True):
        await FallingEdge(dut.clk)
        bench.scan.assert_reset()
        await axi.cycles(3)
        task = cocotb.start_soon(axi.write(am.IMAGE + 4, [0xC0DE_0001 + write]) if write else axi.read(am.STATUS))
        await axi.cycles(8)
        if axi.bursts[-1].address_cycle is not None:
            problems.append("address taken while rst_n is low")
        await FallingEdge(dut.clk)
        rise = axi.cycle
        bench.scan.reset_released()
        record = await task
        bench.model.clk_reset()
        # rst_n rises before edge rise + 1, the logic leaves reset on rise + 2, the port sees that on rise + 6,
        # and the handshake on the seventh edge, rise + 7, is the one the monitor logs as rise + 6
        taken = record.address_cycle - rise
        if taken != 6:
            problems.append(f"{'write' if write else 'read'}: address taken {taken + 1} edges after rst_n rose")
        if write:
            bench.model.image_write(1, 0xC0DE_0002)
            if record.resp != am.OKAY:
                problems.append(f"first write after rst_n answered {record.resp}")
        elif record.beats[0].resp != am.OKAY or record.beats[0].data != am.IN_DEPTH:
            problems.append(f"first read after rst_n: {record.beats[0]}")
        await bench.wait_repair_done()
    if await axi.read_image() != bench.model.image:
        problems.append("image after the first write")
    axi.check()
    finish(problems)


@cocotb.test()
async def test_axi_rst(dut):
    """axi_rst_n alone in a long PKT_IN burst and in a long PKT_OUT burst: no response, every VALID and READY
    low, queued PKT_IN words go on to the head (IN_TAKEN), PKT_OUT keeps its words less those of the beats
    fetched and not delivered, and the first accesses after it are answered normally."""
    bench = InField(dut, 29)
    await bench.start()
    axi, model, rng = bench.axi, bench.model, bench.rng
    resets = PortReset(axi)
    problems = []

    # PKT_IN burst cut by axi_rst_n: the words taken by W handshakes all reach the head
    await bench.set_source(1)
    axi.stalls(rng, write=0.5)
    words = clear_packets(100)
    base = await axi.in_taken()
    task = cocotb.start_soon(axi.pkt_in(words, awid=2))
    await axi.cycles(60)
    seen = await resets.pulse()
    record = await task
    axi.stalls(rng)
    accepted = len(record.w_cycles)
    if seen or not record.lost or record.resp is not None:
        problems.append(f"PKT_IN under axi_rst_n: outputs high {seen}, response {record.resp}")
    # the first access right after axi_rst_n is test_first_access_after_axi_rst's
    await axi.cycles(16)
    if await axi.read_reg(am.ID, arid=2) != (am.IDCODE, am.OKAY):
        problems.append("ID read on ID 2 after axi_rst_n")
    taken = (await axi.in_taken() - base) % 65536
    status = await axi.status()
    # the beat in the W register is dropped unless it reached the queue by the second edge
    if taken not in (accepted - 1, accepted) or status.in_free != am.IN_DEPTH:
        problems.append(f"after axi_rst_n: IN_TAKEN grew {taken}, {accepted} beats taken, IN_FREE {status.in_free}")
    bench.scan.expected += bench.scan.model.feed(words)
    rest = await axi.pkt_in(words[taken:], awid=2)
    await bench.scan.wait_returned()
    if rest.resp != am.OKAY:
        problems.append(f"resend after axi_rst_n: {rest.resp}")
    model.in_taken = (base + len(words)) % 65536

    # PKT_OUT burst cut by axi_rst_n: held words stay, less those of the beats fetched and not delivered
    kept = await keep_words(bench, 14)
    axi.stalls(rng, read=0.6)
    task = cocotb.start_soon(axi.read(am.PKT_OUT, len(kept), arid=6))
    while not axi.bursts[-1].beats:
        await axi.cycles(1)
    await axi.cycles(8)
    seen = await resets.pulse()
    fall = resets.falls[-1]
    record = await task
    axi.stalls(rng)
    delivered = len(record.beats)
    fewest, most = fr_axi.lost_bounds(record, fall)
    await axi.cycles(16)
    status = await axi.status()
    lost = len(kept) - delivered - status.out_held
    if seen or not record.lost or record.words != kept[:delivered] or not fewest <= lost <= most:
        problems.append(f"PKT_OUT under axi_rst_n: outputs high {seen}, {delivered} delivered, "
                        f"{status.out_held} held of {len(kept)}, {fewest} to {most} fetched and not delivered")
    else:
        rest = await axi.drain(status.out_held)
        if rest != kept[len(kept) - status.out_held:]:
            problems.append("PKT_OUT words after axi_rst_n differ from the model's tail")
    model.kept.clear()
    if not status.source or not status.keep:
        problems.append(f"STATUS after axi_rst_n lost SOURCE or KEEP: {status}")
    resets.check()
    finish(problems)


@cocotb.test()
async def test_image_reset(dut):
    """rst_n clears the image: after the reset at power-up, and after a later rst_n alone."""
    bench = InField(dut, 32)
    await bench.start()
    axi = bench.axi
    problems = []
    image = await axi.read_image()
    if image:
        problems.append(f"image after the power-up rst_n {image:#034x}")
    assert await axi.write_image(bench.rng.getrandbits(128) | 1) == am.OKAY
    await bench.clk_reset()
    image = await axi.read_image()
    if image:
        problems.append(f"image after rst_n alone {image:#034x}")

    # rst_n pulsed inside an axi_rst_n pulse, as at power-up
    assert await axi.write_image(bench.rng.getrandbits(128) | 1) == am.OKAY
    await axi.assert_axi_reset()
    await axi.cycles(2)
    await bench.scan.reset(4)
    await axi.cycles(2)
    await axi.release_axi_reset()
    await axi.set_enable(1)
    bench.model.clk_reset()
    await bench.wait_repair_done()
    image = await axi.read_image()
    if image:
        problems.append(f"image after rst_n inside axi_rst_n {image:#034x}")
    axi.check()
    finish(problems)


@cocotb.test()
async def test_first_access_after_axi_rst(dut):
    """With axi_en high throughout, a read and a write offered as soon as axi_rst_n has risen, alone and in
    mid-burst, are answered normally."""
    bench = InField(dut, 33)
    await bench.start()
    axi = bench.axi
    resets = PortReset(axi)
    problems = []
    for label, burst in (("idle", None), ("in a read burst", "read"), ("in a write burst", "write")):
        task = None
        if burst == "read":
            axi.stalls(bench.rng, read=0.8)
            task = cocotb.start_soon(axi.read(am.ID, 16, burst=am.FIXED, arid=1))
        elif burst == "write":
            axi.stalls(bench.rng, write=0.8)
            task = cocotb.start_soon(axi.write(am.IMAGE, [1] * 16, burst=am.FIXED, awid=1))
        await axi.cycles(6)
        await resets.pulse()
        if task is not None:
            await task
        axi.stalls(bench.rng)
        read = cocotb.start_soon(axi.read(am.ID, arid=1))
        write = await axi.write(am.IMAGE + 8, [0xA5A5_0000 + len(label)], awid=1)
        read = await read
        edges = read.address_cycle + 1 - axi.release_cycle
        if read.resps != [am.OKAY] or read.words != [am.IDCODE]:
            problems.append(f"{label}: first read after axi_rst_n (address taken {edges} edges after the release) "
                            f"answered {read.words[0]:#x} {fr_axi.RESP_NAMES[read.resps[0]]}")
        if write.resp != am.OKAY:
            problems.append(f"{label}: first write after axi_rst_n answered {fr_axi.RESP_NAMES[write.resp]}")
        dut._log.info(f"{label}: first address taken {edges} edges after axi_rst_n rose")
    resets.check()
    finish(problems)


@cocotb.test()
async def test_trst_in_traffic(dut):
    """trst_n alone in the middle of a TAP scan while PKT_IN, PKT_OUT and register traffic runs: the AXI
    traffic completes as the model says and the scan's update never reaches the capture segment."""
    bench = InField(dut, 30)
    await bench.start()
    axi, rng = bench.axi, bench.rng
    problems = []
    jtag = FrJtag(dut)
    await jtag.trst()
    await jtag.open(1 << am.CAP)
    cap = write_fields_of(am.CAP, await axi.read_view(am.CAP))
    jtag.shadow[am.CAP] = cap
    await bench.set_source(1, keep=1)

    async def traffic():
        for _ in range(3):
            await bench.send_packets(clear_packets(6))
            words = await axi.drain(bench.model.out_held)
            want = [bench.model.kept.popleft() for _ in range(len(words))]
            if words != want:
                problems.append("PKT_OUT words in the traffic differ from the model")
            if await axi.read_reg(am.ID) != (am.IDCODE, am.OKAY):
                problems.append("ID read in the traffic")

    task = cocotb.start_soon(traffic())
    vector, length = jtag.segnet_vector({am.CAP: set_field(cap, 0, 8, 0x33)})
    tms, tdi, first, update = FrJtag.dr_sequence(length, vector)
    ir_tms, ir_tdi = FrJtag.ir_sequence(0b1000)
    cut = first + length // 2

    def at_rise(index):
        if index == len(ir_tms) + cut:
            dut.trst_n.value = 0

    await jtag.bitbang(ir_tms + tms[:cut + 4], ir_tdi + tdi[:cut + 4], at_rise=at_rise)
    await axi.cycles(200)
    dut.trst_n.value = 1
    jtag.after_tap_reset()
    await task
    if write_fields_of(am.CAP, await axi.read_view(am.CAP)) != cap:
        problems.append("a scan cut by trst_n changed the capture segment")
    await bench.check_status("after trst_n: ")
    axi.check()
    finish(problems)


# one small in-field LBIST flow in each reduced build

@cocotb.test()
async def test_lbist_infield_small(dut):
    """SOURCE 1, CONFIG and MASK from PKT_IN and a short LBIST run read through the view, trst_n low."""
    bench = InField(dut, 31)
    await bench.start()
    rng = bench.rng
    await bench.set_source(1)
    configs = lbist_configs(rng, NUM_NODES, [rng.randint(4, 12) for _ in range(NUM_NODES)], [0, 1])
    await bench.configure(configs)
    await bench.lbist(rng.getrandbits(64) | 1, 4)
    bench.scan.check_returned()
    assert dut.trst_n.value == 0
    bench.axi.check()


def run_axi(testcase, build="default"):
    run_top(testcase, build=build, module="test_axi_access",
            extra_env={"FR_NUM_NODES": str(NUM_NODES), "FR_CHAIN_LEN": "16"})


TOP_TESTS = ["test_registers", "test_views_match_tap", "test_slverr_cases", "test_axi_en_falls_in_burst",
             "test_lbist_infield", "test_mbist_infield", "test_rst_mid_burst", "test_first_access_after_rst",
             "test_axi_rst", "test_first_access_after_axi_rst", "test_image_reset", "test_trst_in_traffic"]


@pytest.mark.parametrize("testcase", TOP_TESTS)
def test_axi_top(testcase):
    run_axi([testcase])


@pytest.mark.parametrize("build", ["nocmp", "reload", "norow"])
def test_axi_reduced_build(build):
    run_axi(["test_lbist_infield_small"], build=build)
