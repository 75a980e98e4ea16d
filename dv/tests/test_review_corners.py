# Capture windows, held pulse counts and updates around resets of either clock, checked at the pins
import math
import random
from bisect import bisect_right

import cocotb
import pytest
from cocotb.triggers import FallingEdge, First, RisingEdge, Timer
from cocotb.utils import get_sim_time

from fr_jtag import (
    IR_SEGNET, IR_SNAPSHOT, SEG_CAP, SEG_FUSE, SEG_HOST, SEG_MBIST, SEG_TOP, SEGMENTS, FrJtag, chain_layout,
    field, reset_write_fields, set_field)
from fr_pads import CLK_PS, NUM_DOMAINS, ScanBench, cocotb_tests, run_cocotb, to_int
from fr_scan_stimulus import x_free_masks
from model.fr_scan_model import DROP_CAUSES, FLAG_CAPTURE, STATUS, header, packet
from test_scan_capture_edges import (
    MODE_NORMAL, MODE_STUCK, PadClock, PinLog, controller_latency, cycles_between, pulse_field, release_ack,
    set_domain, table_problems, two_node_configs, wait_request_fall)

MODE_NEVER = 1

# top segment
TOP_CLEAR = 0
TOP_UPD_COUNT = (4, 4)
TOP_CLK_RESET_SEEN = 8
TOP_REPAIR_DONE = 9
TOP_MBIST_BUSY = 10
TOP_MBIST_DONE = 11
TOP_MBIST_FAIL = 12
TOP_HOST_UNCONFIGURED = 19
TOP_HOST_RESYNC = 20
TOP_PENDING = 22
# the action bit and bits 4 to 22 have a defined read value
TOP_READ_MASK = 1 | ((1 << 23) - 1) & ~0xF
TOP_RESET_STATE = 1 << TOP_CLK_RESET_SEEN | 1 << TOP_HOST_UNCONFIGURED

# host segment
CLEAR_COUNTERS = 1 << 0
HOST_PENDING = 56

# capture segment
SETTLE = (0, 8)
WINDOW = (8, 8)
TIMEOUT = (16, 12)
RELEASE = (28, 12)
DOMAIN_EN = (40, 4)
PULSES = (44, 8)
CAP_CLEAR = 52
DEAD = (56, 4)
CAP_PENDING = 61
CAP_READ_MASK = ((1 << 53) - 1) | (0x7F << 56)

# MBIST segment
MB_START = 0
MB_INS_WRITE = 5
MB_INS_ADDR = (6, 4)
MB_INS_DATA = (10, 16)
MB_READ_MASK = 1 | ((1 << 86) - 1) & ~0x1F

# fuse segment
FUSE_RELOAD = 1
FUSE_PULSE = (2, 8)
FUSE_REFUSED = 17

OPEN_RESET_VIEW = 1 << SEG_TOP | 1 << SEG_CAP | 1 << SEG_MBIST
OPEN_QUEUED = 1 << SEG_CAP | 1 << SEG_MBIST | 1 << SEG_FUSE


async def wait_level(signal, level, cycles, what):
    if to_int(signal) != level:
        await First(RisingEdge(signal) if level else FallingEdge(signal), Timer(cycles * CLK_PS, unit="ps"))
    assert to_int(signal) == level, f"{what} after {cycles} cycles"


async def start_bench(dut, seed):
    """Both resets, the two-node geometry of the capture tests and a finished fuse reload."""
    bench = ScanBench(dut, seed=seed)
    await bench.start()
    jtag = FrJtag(dut)
    await jtag.trst()
    rng = random.Random(seed)
    await configure(bench)
    await wait_level(dut.sts_repair_done, 1, 60000, "sts_repair_done low")
    return bench, jtag, rng


async def configure(bench):
    model = bench.model
    bench.submit(model.config_packet(two_node_configs(bench)))
    bench.submit(model.mask_packet(x_free_masks(model)))
    await bench.quiet()


def status_packet(bench):
    return packet(STATUS, 0, [0] * bench.num_nodes)


def bad_status(bench):
    words = status_packet(bench)
    words[-1] ^= 1
    return words


def drop_counters(value):
    return [field(value, 8 + 8 * cause, 8) for cause in range(DROP_CAUSES)]


def tdo_value(tdo, start, width):
    bits = tdo[start:start + width]
    if len(bits) < width or None in bits:
        return None
    return sum(bit << i for i, bit in enumerate(bits))


def segment_views(captured, open_mask):
    layout, _ = chain_layout(open_mask)
    return {seg: field(captured, offset, SEGMENTS[seg][0]) for (kind, seg), offset in layout.items() if kind == "seg"}


class TckEdges:
    """Time of every rising TCK edge, so that a capture can be placed in TCK cycles after a reset edge."""

    def __init__(self, dut):
        self.times = []
        self.task = cocotb.start_soon(self._watch(dut.tck))

    async def _watch(self, tck):
        while True:
            await RisingEdge(tck)
            self.times.append(get_sim_time("ps"))

    def count(self, after, upto):
        """Rising edges later than after and no later than upto."""
        return bisect_right(self.times, upto) - bisect_right(self.times, after)


class Sequence:
    """TMS and TDI bits for a bit-banged run of scans, with the edge indexes of each DR capture."""

    def __init__(self, jtag):
        self.jtag = jtag
        self.tms = []
        self.tdi = []
        self.reads = []

    def bits(self, tms, tdi=None):
        self.tms += tms
        self.tdi += tdi if tdi is not None else [0] * len(tms)

    def ir(self, code):
        self.bits(*self.jtag.ir_sequence(code))

    def dr(self, width, value=0):
        """A DR scan from Run-Test/Idle; returns (capture edge, first shift edge, Update-DR edge)."""
        base = len(self.tms)
        tms, tdi, first, update = self.jtag.dr_sequence(width, value)
        self.bits(tms, tdi)
        read = (base + first - 1, base + first, base + update)
        self.reads.append(read)
        return read

    @property
    def last(self):
        return len(self.tms) - 1


async def bitbang(jtag, sequence, actions=None):
    """Run a sequence; actions maps an edge index to callbacks run at that rising edge. Returns TDO and the
    time of every edge of the sequence."""
    times = {}
    actions = actions or {}

    def at_rise(index):
        times[index] = get_sim_time("ps")
        for action in actions.get(index, []):
            action()

    tdo = await jtag.bitbang(sequence.tms, sequence.tdi, at_rise)
    return tdo, times


def on_clk_fall(dut, action, delay_ns=3):
    """Run action on the first falling clk edge at least delay_ns from now, away from the rising edges."""

    async def go():
        await Timer(delay_ns, unit="ns")
        await FallingEdge(dut.clk)
        action()

    cocotb.start_soon(go())


def after_reset_problems(value, queued, label):
    """A read after a clk reset shows the reset state or live status, never status from before the reset:
    CLK_RESET_SEEN set, MBIST idle with no result, and no more updates counted than were queued."""
    if value is None:
        return [f"{label}: TDO was X"]
    problems = []
    seen = {"CLK_RESET_SEEN": field(value, TOP_CLK_RESET_SEEN, 1), "MBIST_BUSY": field(value, TOP_MBIST_BUSY, 1),
            "MBIST_DONE": field(value, TOP_MBIST_DONE, 1), "MBIST_FAIL": field(value, TOP_MBIST_FAIL, 1)}
    if seen != {"CLK_RESET_SEEN": 1, "MBIST_BUSY": 0, "MBIST_DONE": 0, "MBIST_FAIL": 0}:
        problems.append(f"{label}: top segment {value:08x} ({seen})")
    if field(value, *TOP_UPD_COUNT) > queued:
        problems.append(f"{label}: UPD_COUNT {field(value, *TOP_UPD_COUNT)} with {queued} updates queued")
    return problems


def reset_state_problems(value, label):
    if value is None:
        return [f"{label}: TDO was X"]
    if value & TOP_READ_MASK != TOP_RESET_STATE:
        return [f"{label}: top segment reads {value & TOP_READ_MASK:08x}, the reset state is {TOP_RESET_STATE:08x}"]
    return []


async def busy_before_reset(bench, jtag, rng, problems, label):
    """Capture fields away from their reset values, CLK_RESET_SEEN cleared, capture PATTERNs streaming and
    an MBIST run started."""
    dut = bench.dut
    model = bench.model
    await wait_level(dut.sts_repair_done, 1, 60000, f"{label}: sts_repair_done low")
    if jtag.open_mask != OPEN_RESET_VIEW:
        await jtag.open(OPEN_RESET_VIEW)
    await jtag.write_fields(SEG_CAP, [(*SETTLE, 3), (*WINDOW, 2), (*TIMEOUT, 77), (*RELEASE, 90), (*DOMAIN_EN, 7)],
                            settle=24)
    await jtag.write_fields(SEG_TOP, [(TOP_CLEAR, 1, 1)], settle=24)
    seen = await jtag.segnet()
    fields = tuple(field(seen[SEG_CAP], *f) for f in (SETTLE, WINDOW, TIMEOUT, RELEASE, DOMAIN_EN))
    if fields != (3, 2, 77, 90, 7) or field(seen[SEG_TOP], TOP_CLK_RESET_SEEN, 1):
        problems.append(f"{label}: stimulus: capture fields {fields}, CLK_RESET_SEEN "
                        f"{field(seen[SEG_TOP], TOP_CLK_RESET_SEEN, 1)} before the reset")
    for _ in range(60):
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    # the store is all zero: 16 one-write elements over the 64 words, about 1,100 cycles
    await jtag.write_fields(SEG_MBIST, [(MB_START, 1, 1)], settle=16)


def pre_reset_problems(value, label):
    if value is None or (field(value, TOP_MBIST_BUSY, 1), field(value, TOP_REPAIR_DONE, 1),
                         field(value, TOP_CLK_RESET_SEEN, 1)) != (1, 1, 0):
        return [f"{label}: stimulus: SNAPSHOT before the reset reads "
                + ("X" if value is None else f"{value:08x}") + ", expected MBIST_BUSY 1, REPAIR_DONE 1, CLK_RESET_SEEN 0"]
    return []


def view_problems(seen, label):
    """Every open segment shows the reset state of the clk side."""
    problems = []
    if seen[SEG_TOP] & TOP_READ_MASK != TOP_RESET_STATE:
        problems.append(f"{label}: top segment {seen[SEG_TOP] & TOP_READ_MASK:08x}, reset state {TOP_RESET_STATE:08x}")
    if seen[SEG_CAP] & CAP_READ_MASK != reset_write_fields(SEG_CAP):
        problems.append(f"{label}: capture segment {seen[SEG_CAP] & CAP_READ_MASK:016x}, reset state "
                        f"{reset_write_fields(SEG_CAP):016x}")
    if seen[SEG_MBIST] & MB_READ_MASK:
        problems.append(f"{label}: MBIST segment {seen[SEG_MBIST] & MB_READ_MASK:024x}, reset state 0")
    return problems


class ClkReset:
    """rst_n edges on falling clk edges, with the pads, the model and the shadow following."""

    def __init__(self, bench, jtag):
        self.bench = bench
        self.jtag = jtag
        self.fall = None
        self.rise = None
        self.busy_at_fall = None
        self.first_sample = None
        self.accepted_before = None
        self.returned = None

    def assert_now(self):
        self.busy_at_fall = to_int(self.bench.dut.sts_mbist_busy)
        self.bench.assert_reset()
        self.fall = get_sim_time("ps")

    def release_now(self):
        bench = self.bench
        bench.reset_released()
        self.rise = get_sim_time("ps")
        # a STATUS offered from the cycle rst_n rises
        self.first_sample = bench.cycle
        self.accepted_before = len(bench.accepted)
        self.returned = bench.submit(status_packet(bench))[0]

    async def status_problems(self, label):
        bench = self.bench
        await bench.quiet()
        ready = bench.ready_seen_after_reset
        taken = (bench.accepted[self.accepted_before] - self.first_sample + 1
                 if len(bench.accepted) > self.accepted_before else None)
        if ready is None or taken != ready or ready < 3:
            return [f"{label}: STATUS offered at the release taken in sample {taken}, in_ready first high in "
                    f"sample {ready}"]
        return []


@cocotb.test()
async def test_status_read_during_clk_reset(dut):
    """rst_n alone during an MBIST run and capture traffic, with SNAPSHOT polled through it. With TCK running,
    and with TCK stopped at each reset edge, every Capture-DR from the first TCK edge after rst_n falls reads
    the reset state, and no read that starts at the first TCK edge after rst_n rises or later shows the
    status from before the reset. Segment updates shifted in during the reset cross after it, and a STATUS
    offered at the release is taken when in_ready first rises."""
    bench, jtag, rng = await start_bench(dut, 141)
    edges = TckEdges(dut)
    problems = []

    # TCK running through the reset
    label = "TCK running"
    await busy_before_reset(bench, jtag, rng, problems, label)
    reset = ClkReset(bench, jtag)
    sequence = Sequence(jtag)
    sequence.ir(IR_SNAPSHOT)
    for _ in range(5):
        sequence.dr(32)
    fall_edge = sequence.reads[0][0] + 3
    tdo, times = await bitbang(jtag, sequence, {fall_edge: [lambda: on_clk_fall(dut, reset.assert_now)]})
    jtag.synced_idle()
    if reset.busy_at_fall != 1:
        problems.append(f"{label}: stimulus: MBIST not running when rst_n fell")
    for capture, shift, _ in sequence.reads:
        value = tdo_value(tdo, shift, 32)
        if times[capture] < reset.fall:
            problems += pre_reset_problems(value, label)
            continue
        problems += reset_state_problems(value, f"{label}: SNAPSHOT {edges.count(reset.fall, times[capture])} "
                                                f"TCK edges into the reset")
    # every open segment during the reset; the three updates of this scan wait for the release
    jtag.after_clk_reset()
    seen = await jtag.segnet()
    problems += view_problems(seen, f"{label}: SEGNET during the reset")
    queued = 3

    sequence = Sequence(jtag)
    sequence.ir(IR_SNAPSHOT)
    sequence.bits([0, 0])
    rise_edge = sequence.last
    for _ in range(3):
        sequence.dr(32)
    tdo, times = await bitbang(jtag, sequence, {rise_edge: [lambda: on_clk_fall(dut, reset.release_now)]})
    jtag.synced_idle()
    for capture, shift, _ in sequence.reads:
        after = edges.count(reset.rise, times[capture])
        problems += after_reset_problems(tdo_value(tdo, shift, 32), queued,
                                         f"{label}: SNAPSHOT on TCK edge {after} after the release")
    problems += await reset.status_problems(label)
    await jtag.idle(24)
    top = await jtag.snapshot()
    if (field(top, *TOP_UPD_COUNT), field(top, TOP_CLK_RESET_SEEN, 1)) != (queued, 1):
        problems.append(f"{label}: UPD_COUNT {field(top, *TOP_UPD_COUNT)} and CLK_RESET_SEEN "
                        f"{field(top, TOP_CLK_RESET_SEEN, 1)} once the updates queued in reset crossed, expected "
                        f"{queued} and 1")
    seen = await jtag.segnet()
    if seen[SEG_CAP] & ((1 << 52) - 1) != reset_write_fields(SEG_CAP):
        problems.append(f"{label}: capture write fields {seen[SEG_CAP] & ((1 << 52) - 1):014x} after the reset")
    await configure(bench)

    # TCK stopped at both reset edges, and reads both during the reset and in the first TCK edges after it
    label = "TCK stopped"
    await busy_before_reset(bench, jtag, rng, problems, label)
    reset = ClkReset(bench, jtag)
    sequence = Sequence(jtag)
    sequence.ir(IR_SNAPSHOT)
    capture, shift, _ = sequence.dr(32)
    tdo, _ = await bitbang(jtag, sequence)
    jtag.synced_idle()
    problems += pre_reset_problems(tdo_value(tdo, shift, 32), label)
    await FallingEdge(dut.clk)
    reset.assert_now()
    if reset.busy_at_fall != 1:
        problems.append(f"{label}: stimulus: MBIST not running when rst_n fell")
    await bench.cycles(300)
    sequence = Sequence(jtag)
    for _ in range(2):
        sequence.dr(32)
    tdo, times = await bitbang(jtag, sequence)
    jtag.synced_idle()
    for capture, shift, _ in sequence.reads:
        problems += reset_state_problems(tdo_value(tdo, shift, 32),
                                         f"{label}: SNAPSHOT on TCK edge {edges.count(reset.fall, times[capture])} "
                                         f"after rst_n fell")
    await bench.cycles(300)
    jtag.after_clk_reset()
    await FallingEdge(dut.clk)
    reset.release_now()
    await bench.cycles(400)
    sequence = Sequence(jtag)
    for _ in range(2):
        sequence.dr(32)
    tdo, times = await bitbang(jtag, sequence)
    jtag.synced_idle()
    for capture, shift, _ in sequence.reads:
        after = edges.count(reset.rise, times[capture])
        problems += after_reset_problems(tdo_value(tdo, shift, 32), 0,
                                         f"{label}: SNAPSHOT on TCK edge {after} after the release")
    problems += await reset.status_problems(label)
    await jtag.idle(24)
    top = await jtag.snapshot()
    if (field(top, *TOP_UPD_COUNT), field(top, TOP_CLK_RESET_SEEN, 1)) != (0, 1):
        problems.append(f"{label}: UPD_COUNT {field(top, *TOP_UPD_COUNT)} and CLK_RESET_SEEN "
                        f"{field(top, TOP_CLK_RESET_SEEN, 1)} after the reset, expected 0 and 1")
    edges.task.cancel()
    assert not problems, "status across a clk reset:\n  " + "\n  ".join(problems[:16])
    await configure(bench)
    bench.check_cores()
    bench.check_timing()


class QueuedState:
    """What the capture, MBIST and fuse segments hold between trials: SETTLE, WINDOW, the MBIST address and
    the instruction store (PULSE stays at its reset value)."""

    def __init__(self):
        self.settle = 1
        self.window = 1
        self.address = 0
        self.store = [0] * 16

    def writes(self):
        cap = set_field(set_field(reset_write_fields(SEG_CAP), *SETTLE, self.settle), *WINDOW, self.window)
        return {SEG_CAP: cap, SEG_MBIST: set_field(0, *MB_INS_ADDR, self.address),
                SEG_FUSE: reset_write_fields(SEG_FUSE)}

    def views(self):
        """(SETTLE, WINDOW), (INS_ADDR, INS_DATA) and PULSE as the segments read them."""
        return (self.settle, self.window), (self.address, self.store[self.address]), 20


def read_views(seen):
    return ((field(seen[SEG_CAP], *SETTLE), field(seen[SEG_CAP], *WINDOW)),
            (field(seen[SEG_MBIST], *MB_INS_ADDR), field(seen[SEG_MBIST], *MB_INS_DATA)),
            field(seen[SEG_FUSE], *FUSE_PULSE))


async def upd_count(jtag):
    await jtag.idle(24)
    return field(await jtag.snapshot(), *TOP_UPD_COUNT)


@cocotb.test()
async def test_trst_drops_queued_updates(dut):
    """One Update-DR writes the capture segment (SETTLE and WINDOW), the MBIST segment (an instruction) and
    the fuse segment (RELOAD and PULSE), with PATTERNs streaming, and trst_n falls 3 to 420 ns after it.
    The updates that crossed before trst_n are applied whole in index order and the rest never: UPD_COUNT
    rises by the number applied, the SNAPSHOT scanned from the first TCK edge after trst_n already shows the
    final count, a RELOAD is seen at sts_repair_done only before trst_n fell, and trst_n within one TCK
    cycle of the Update-DR leaves at most the capture update. A clk side change made while trst_n is low is
    seen by that first SNAPSHOT."""
    bench, jtag, rng = await start_bench(dut, 142)
    model = bench.model
    state = QueuedState()
    period_ns = jtag.period_ns
    problems = []
    outcomes = []
    reloads = []

    async def watch_reload():
        while True:
            await FallingEdge(dut.sts_repair_done)
            reloads.append(get_sim_time("ps"))

    watcher = cocotb.start_soon(watch_reload())
    await jtag.open(OPEN_QUEUED)
    jtag.shadow.update(state.writes())
    for delay_ns in (3, 12, 19, 35, 60, 90, 120, 150, 190, 240, 320, 420):
        label = f"trst_n {delay_ns} ns after Update-DR"
        if jtag.open_mask != OPEN_QUEUED:
            await jtag.open(OPEN_QUEUED)
        count_before = await upd_count(jtag)
        settle, window = state.settle % 9 + 2, state.window % 7 + 3
        address = (state.address + 5) % 16
        data = (state.store[address] + 0x1235) & 0x3FFF
        pulse = 21 + len(outcomes)
        cap = set_field(set_field(reset_write_fields(SEG_CAP), *SETTLE, settle), *WINDOW, window)
        mbist = set_field(set_field(set_field(0, MB_INS_WRITE, 1, 1), *MB_INS_ADDR, address), *MB_INS_DATA, data)
        fuse = set_field(set_field(reset_write_fields(SEG_FUSE), FUSE_RELOAD, 1, 1), *FUSE_PULSE, pulse)
        vector, length = jtag.segnet_vector({SEG_CAP: cap, SEG_MBIST: mbist, SEG_FUSE: fuse})

        sequence = Sequence(jtag)
        sequence.ir(IR_SEGNET)
        capture, shift, update = sequence.dr(length, vector)
        sequence.bits([0] * (math.ceil(delay_ns / period_ns) + 20))
        rise_edge = sequence.last
        # from Test-Logic-Reset to Run-Test/Idle, then SNAPSHOT
        sequence.bits([0])
        sequence.ir(IR_SNAPSHOT)
        _, snap_shift, _ = sequence.dr(32)
        edge_times = {}

        def traffic():
            for _ in range(20):
                bench.submit(model.random_pattern(rng))

        async def pull_trst():
            await Timer(delay_ns, unit="ns")
            dut.trst_n.value = 0
            edge_times["fall"] = get_sim_time("ps")

        async def release_trst():
            # TCK is low from half a period after the edge
            await Timer(period_ns * 0.6, unit="ns")
            dut.trst_n.value = 1

        first_reload = len(reloads)
        tdo, times = await bitbang(jtag, sequence, {
            update - 40: [traffic],
            update: [lambda: cocotb.start_soon(pull_trst())],
            rise_edge: [lambda: cocotb.start_soon(release_trst())]})
        jtag.after_tap_reset()
        jtag.synced_idle()
        before = read_views(segment_views(tdo_value(tdo, shift, length) or 0, OPEN_QUEUED))
        if before != state.views():
            problems.append(f"{label}: segments read {before} before the trial, expected {state.views()}")
        snapshot = tdo_value(tdo, snap_shift, 32)
        await bench.quiet(cycles=40, timeout=20000)
        await wait_level(dut.sts_repair_done, 1, 60000, f"{label}: sts_repair_done low")
        count_after = await upd_count(jtag)
        delivered = (count_after - count_before) % 16
        outcomes.append((delay_ns, delivered))
        if snapshot is None or field(snapshot, *TOP_UPD_COUNT) != count_after:
            problems.append(f"{label}: SNAPSHOT from the first TCK edge after trst_n reads UPD_COUNT "
                            f"{None if snapshot is None else field(snapshot, *TOP_UPD_COUNT)}, later {count_after}: "
                            f"an update crossed after trst_n fell")
        if delivered > 3:
            problems.append(f"{label}: UPD_COUNT rose by {delivered} for three updates")
        if delay_ns < period_ns and delivered > 1:
            problems.append(f"{label}: {delivered} updates delivered, but trst_n fell within one TCK cycle of the "
                            f"Update-DR, so at most the first can have been in flight")
        fell = reloads[first_reload:]
        if delivered >= 3:
            if len(fell) != 1 or fell[0] > edge_times["fall"] + 3 * CLK_PS:
                problems.append(f"{label}: RELOAD delivered, sts_repair_done fell at "
                                f"{[round((t - edge_times['fall']) / CLK_PS, 1) for t in fell]} cycles from trst_n")
        elif fell:
            problems.append(f"{label}: sts_repair_done fell with only {delivered} updates delivered")

        # read the outcome and write the next baseline in one scan; the baseline addresses the instruction
        # the trial wrote, so the next trial's capture shows whether it was written
        if delivered >= 1:
            state.settle, state.window = settle, window
        if delivered >= 2:
            state.store[address] = data
            state.address = address
        expected_views = (state.views()[0], state.views()[1], pulse if delivered >= 3 else 20)
        await jtag.open(OPEN_QUEUED)
        state.address = address
        seen = await jtag.segnet(state.writes())
        views = read_views(seen)
        if views != expected_views:
            problems.append(f"{label}: segments read {views} after {delivered} updates, expected {expected_views}")
        if field(seen[SEG_FUSE], FUSE_REFUSED, 1) or field(seen[SEG_CAP], CAP_PENDING, 1):
            problems.append(f"{label}: fuse REFUSED {field(seen[SEG_FUSE], FUSE_REFUSED, 1)}, capture PENDING "
                            f"{field(seen[SEG_CAP], CAP_PENDING, 1)} with the pads quiet")
    watcher.cancel()
    dut._log.info(f"(trst_n delay in ns, updates delivered): {outcomes}")
    counts = {delivered for _, delivered in outcomes}
    if not {0, 3} <= counts and not {1, 3} <= counts:
        problems.append(f"stimulus: the sweep delivered {sorted(counts)} updates, not both few and all")

    # a clk side change while trst_n is low, read from the first TCK edge after it rises
    await jtag.idle(24)
    count = field(await jtag.snapshot(), *TOP_UPD_COUNT)
    dut.trst_n.value = 0
    bench.submit([header(STATUS, 0, bench.num_nodes) ^ 1])
    await bench.cycles(60)
    dut.trst_n.value = 1
    await Timer(2, unit="ns")
    sequence = Sequence(jtag)
    sequence.bits([0])
    sequence.ir(IR_SNAPSHOT)
    _, shift, _ = sequence.dr(32)
    tdo, _ = await bitbang(jtag, sequence)
    jtag.after_tap_reset()
    jtag.synced_idle()
    top = tdo_value(tdo, shift, 32)
    want = (1, int(model.resync), count)
    seen = None if top is None else (field(top, TOP_HOST_UNCONFIGURED, 1), field(top, TOP_HOST_RESYNC, 1),
                                     field(top, *TOP_UPD_COUNT))
    if seen != want:
        problems.append(f"first SNAPSHOT after trst_n: HOST_UNCONFIGURED, HOST_RESYNC, UPD_COUNT {seen}, "
                        f"expected {want}")
    assert not problems, "trst_n with updates queued:\n  " + "\n  ".join(problems[:16])
    await configure(bench)
    for _ in range(3):
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    await bench.quiet()
    bench.check_cores()
    bench.check_timing()


def window_problems(pins, capture, settle, window, start, label, requested=0):
    """scan_en rises WINDOW cycles after the window starts in cycle start (scan_en low is cycle 1), the
    release comes SETTLE cycles later, and node n shifts 2 + n cycles after the release. No request rises
    in the sequence except those of the domains in requested."""
    fall, rise = capture
    s, w = max(1, settle), max(1, window)

    def cycle(time):
        return 1 + cycles_between(fall, time)

    if rise is None:
        return [f"{label}: scan_en never rose"]
    problems = []
    if cycle(rise) != start + w:
        problems.append(f"{label}: scan_en high in cycle {cycle(rise)}, expected {start + w}")
    for d in range(NUM_DOMAINS):
        raised = pins.edges("cap_req", d, after=fall - 1, before=rise)
        if bool(raised) != bool(requested >> d & 1):
            problems.append(f"{label}: domain {d} requested in cycles {[cycle(t) for t in raised]}")
    release = start + w + s
    for n in range(2):
        first = pins.first_edge("core_shift", n, after=fall - 1)
        if first is None or cycle(first) != release + 2 + n:
            problems.append(f"{label}: node {n} first shift in cycle {None if first is None else cycle(first)}, "
                            f"expected {release + 2 + n}")
    return problems


async def write_capture(jtag, fields, problems, label):
    await jtag.write_fields(SEG_CAP, fields)
    value = await jtag.read_seg(SEG_CAP)
    for lsb, width, expected in fields:
        if lsb != CAP_CLEAR and field(value, lsb, width) != expected:
            problems.append(f"{label}: capture field {lsb}+{width} reads {field(value, lsb, width)}, written {expected}")
    return value


async def capture_round(bench, rng, fault=False):
    """A capture PATTERN and a plain one behind it, which returns after the release and carries CAP_FAULT
    when the capture timed out or lost a domain."""
    model = bench.model
    start = get_sim_time("ps")
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    if fault:
        model.note_cap_fault()
    bench.submit(model.random_pattern(rng))
    await bench.quiet(cycles=60, timeout=8000)
    return start


@cocotb.test()
async def test_capture_window_without_domains(dut):
    """With DOMAIN_EN zero the window starts in cycle 1 + SETTLE. With domains 0 and 1 enabled, domain 0
    answering and domain 1 never, the window starts when domain 1 goes dead in cycle 3 + S + TIMEOUT +
    RELEASE (scan_en high in 205 and the release in 206 at 1, 1, 100 and 100), and the same when domain 0
    then never answers either. With every enabled domain dead no request rises and the window starts in
    cycle 1 + SETTLE again. The dead requests stay high until late acknowledges, and a CLEAR restores the
    capture cycle table."""
    bench, jtag, rng = await start_bench(dut, 143)
    model = bench.model
    pins = PinLog(dut)
    await jtag.open(1 << SEG_CAP)
    problems = []

    for settle, window in ((1, 1), (4, 3)):
        label = f"DOMAIN_EN 0, SETTLE {settle}, WINDOW {window}"
        await write_capture(jtag, [(*SETTLE, settle), (*WINDOW, window), (*DOMAIN_EN, 0)], problems, label)
        model.domain_captures = [False] * NUM_DOMAINS
        start = get_sim_time("ps")
        for _ in range(2):
            bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
        bench.submit(model.random_pattern(rng))
        await bench.quiet(cycles=60, timeout=8000)
        sequences = pins.captures(after=start)
        if len(sequences) != 2:
            problems.append(f"{label}: {len(sequences)} captures for 2 capture patterns")
        for index, capture in enumerate(sequences):
            problems += window_problems(pins, capture, settle, window, 1 + settle, f"{label}, capture {index}")

    timeout, release = 100, 100
    await write_capture(jtag, [(*SETTLE, 1), (*WINDOW, 1), (*TIMEOUT, timeout), (*RELEASE, release),
                               (*DOMAIN_EN, 0b0011)], problems, "domains 0 and 1")
    dead_start = 3 + 1 + timeout + release
    set_domain(bench, 1, MODE_NEVER)
    model.domain_captures = [True, False, False, False]
    start = await capture_round(bench, rng, fault=True)
    label = "domain 1 never answers"
    sequences = pins.captures(after=start)
    if len(sequences) != 1:
        problems.append(f"{label}: {len(sequences)} captures")
    else:
        problems += window_problems(pins, sequences[0], 1, 1, dead_start, label, requested=0b0011)
        fall = sequences[0][0]
        hs = pins.handshakes(0, after=fall - 1)
        if not hs or hs[0]["ack"] is None or cycles_between(hs[0]["req"], hs[0]["ack"]) != controller_latency(1):
            problems.append(f"{label}: domain 0 did not answer in {controller_latency(1)} cycles")
    if not (to_int(dut.cap_req) or 0) >> 1 & 1:
        problems.append(f"{label}: the dead domain's request fell before any acknowledge")

    set_domain(bench, 0, MODE_NEVER)
    model.domain_captures = [False] * NUM_DOMAINS
    start = await capture_round(bench, rng, fault=True)
    label = "domain 0 never answers, domain 1 dead"
    sequences = pins.captures(after=start)
    if len(sequences) != 1:
        problems.append(f"{label}: {len(sequences)} captures")
    else:
        problems += window_problems(pins, sequences[0], 1, 1, dead_start, label, requested=0b0001)

    for settle, window in ((1, 1), (4, 3)):
        label = f"every enabled domain dead, SETTLE {settle}, WINDOW {window}"
        await write_capture(jtag, [(*SETTLE, settle), (*WINDOW, window)], problems, label)
        start = await capture_round(bench, rng)
        sequences = pins.captures(after=start)
        if len(sequences) != 1:
            problems.append(f"{label}: {len(sequences)} captures")
        else:
            problems += window_problems(pins, sequences[0], settle, window, 1 + settle, label)
    if (to_int(dut.cap_req) or 0) & 3 != 3:
        problems.append(f"both dead requests should still be high, cap_req reads {to_int(dut.cap_req)}")

    # the controllers take the held requests late, while the pads are quiet, and pulse once each
    before = {d: len(pins.handshakes(d)) for d in range(2)}
    await FallingEdge(dut.clk)
    set_domain(bench, 0, MODE_NORMAL)
    set_domain(bench, 1, MODE_NORMAL)
    for n in range(2):
        model.cores[n].capture()
    await bench.cycles(40)
    for d in range(2):
        hs = pins.handshakes(d)
        if len(hs) != before[d] or hs[-1]["req_fall"] is None or hs[-1]["pulses"] != 1:
            problems.append(f"domain {d}: the late handshake of the held request was {hs[-1] if hs else None}")
    value = await write_capture(jtag, [(*SETTLE, 1), (*WINDOW, 1), (CAP_CLEAR, 1, 1)], problems, "CLEAR")
    if field(value, *DEAD):
        problems.append(f"DEAD reads {field(value, *DEAD):04b} after CLEAR with every handshake finished")
    model.domain_captures = [True] * NUM_DOMAINS
    start = await capture_round(bench, rng)
    for index, capture in enumerate(pins.captures(after=start)):
        problems += table_problems(pins, capture, 1, 1, [1] * NUM_DOMAINS, f"after CLEAR, capture {index}",
                                   domains=0b0011)
    assert not problems, "capture window without an answering domain:\n  " + "\n  ".join(problems[:16])
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_pulses_held_for_dead_request(dut):
    """Domain 1 never answers and goes dead with its request high. A capture-segment update that sets PULSES
    of domains 0 and 1 to 2 and 4 is applied at once, and cap_pulses keeps the old counts: domain 0 takes 2
    with its next request, and when domain 1's controller takes the held request late it pulses once. After
    a CLEAR domain 1's next request carries 4."""
    bench, jtag, rng = await start_bench(dut, 144)
    model = bench.model
    pins = PinLog(dut)
    await jtag.open(1 << SEG_CAP)
    problems = []
    await write_capture(jtag, [(*TIMEOUT, 30), (*RELEASE, 30)], problems, "bounds")
    set_domain(bench, 1, MODE_NEVER)
    model.domain_captures[1] = False
    start = await capture_round(bench, rng, fault=True)
    value = await jtag.read_seg(SEG_CAP)
    if field(value, *DEAD) != 0b0010 or not (to_int(dut.cap_req) or 0) >> 1 & 1:
        problems.append(f"stimulus: DEAD {field(value, *DEAD):04b}, cap_req {to_int(dut.cap_req)} after domain 1 "
                        f"never answered")

    new_pulses = [2, 4, 1, 1]
    await jtag.write_fields(SEG_CAP, [(*PULSES, pulse_field(new_pulses))])
    value = await jtag.read_seg(SEG_CAP)
    if (field(value, *PULSES), field(value, CAP_PENDING, 1)) != (pulse_field(new_pulses), 0):
        problems.append(f"PULSES {field(value, *PULSES):02x}, PENDING {field(value, CAP_PENDING, 1)} after an "
                        f"update with only a dead domain's request open")
    if to_int(dut.cap_pulses) != 0 or not (to_int(dut.cap_req) or 0) >> 1 & 1:
        problems.append(f"cap_pulses {to_int(dut.cap_pulses)}, cap_req {to_int(dut.cap_req)} after the update, "
                        f"expected the old counts and domain 1's request high")
    model.domain_pulses = list(new_pulses)
    logged = len(bench.request_log)
    middle = await capture_round(bench, rng)
    requests = bench.request_log[logged:]
    expected = [(0, 2), (2, 1), (3, 1)]
    if sorted((domain, pulses) for _, domain, pulses in requests) != expected:
        problems.append(f"requests (domain, pulses at the pins) {[(d, p) for _, d, p in requests]} in the capture "
                        f"after the update, expected {expected}")
    hs = pins.handshakes(0, after=middle)
    if len(hs) != 1 or hs[0]["pulses"] != 2:
        problems.append(f"domain 0 handshakes after the update {hs}, expected one of 2 pulses")
    if field(to_int(dut.cap_pulses) or 0, 2, 2) != 0:
        problems.append(f"cap_pulses[3:2] {field(to_int(dut.cap_pulses) or 0, 2, 2)} while domain 1's request "
                        f"is high, expected the count it rose with (0)")

    # the controller takes the held request late, with the pads quiet
    await FallingEdge(dut.clk)
    set_domain(bench, 1, MODE_NORMAL)
    model.cores[1].capture()
    await bench.cycles(40)
    hs = pins.handshakes(1, after=start)
    if len(hs) != 1 or hs[0]["pulses"] != 1 or hs[0]["req_fall"] is None:
        problems.append(f"domain 1's late handshake {hs}, expected one of 1 pulse, then the request low")
    for name in ("pulses_changed", "withdrawn", "raise_with_ack"):
        if bench.counter("d1", name):
            problems.append(f"domain 1: {name} {bench.counter('d1', name)}")
    value = await jtag.read_seg(SEG_CAP)
    if field(value, *DEAD) != 0b0010:
        problems.append(f"DEAD {field(value, *DEAD):04b} after the late acknowledge, expected 0010 until a CLEAR")

    value = await write_capture(jtag, [(CAP_CLEAR, 1, 1)], problems, "CLEAR")
    if field(value, *DEAD):
        problems.append(f"DEAD {field(value, *DEAD):04b} after CLEAR")
    model.domain_captures[1] = True
    logged = len(bench.request_log)
    after = await capture_round(bench, rng)
    requests = sorted((domain, pulses) for _, domain, pulses in bench.request_log[logged:])
    if requests != list(enumerate(new_pulses)):
        problems.append(f"requests (domain, pulses at the pins) {requests} after CLEAR, expected the new counts")
    for d in range(2):
        hs = pins.handshakes(d, after=after)
        if len(hs) != 1 or hs[0]["pulses"] != new_pulses[d]:
            problems.append(f"domain {d} handshakes after CLEAR {hs}, expected one of {new_pulses[d]} pulses")
    assert not problems, "PULSES with a dead request high:\n  " + "\n  ".join(problems[:16])
    bench.check_cores()
    bench.check_timing()


async def hold_domain(bench, rng, domain):
    """A capture whose domain keeps its acknowledge high once its request falls; returns when the pads
    are quiet again, with the time the request fell."""
    model = bench.model
    set_domain(bench, domain, MODE_STUCK)
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(model.random_pattern(rng))
    fell = await wait_request_fall(bench.dut, domain)
    await bench.quiet(cycles=30)
    return fell


@cocotb.test()
async def test_host_update_during_ack_fall(dut):
    """Domain 2 holds its acknowledge after a release. A host-segment CLEAR_COUNTERS is applied at once and
    a STATUS offered after it is taken and returned while the acknowledge is still high. With a capture
    update in the same scan, the host update is still applied at once but the pads wait for the capture
    update, which waits for the acknowledge to fall."""
    bench, jtag, rng = await start_bench(dut, 145)
    model = bench.model
    clock = PadClock(bench)
    await clock.start()
    # each scan costs about 200 clk cycles per 10 bits, and everything below must happen within RELEASE of
    # the request falling, so the chain is kept short
    await jtag.open(1 << SEG_CAP)
    problems = []
    release = 4095
    await write_capture(jtag, [(*RELEASE, release)], problems, "RELEASE")
    await jtag.open(1 << SEG_HOST)

    # host update alone
    label = "host update alone"
    bench.submit(bad_status(bench))
    await bench.quiet()
    held_from = await hold_domain(bench, rng, 2)
    await jtag.segnet({SEG_HOST: CLEAR_COUNTERS})
    await jtag.idle(16)
    seen = await jtag.segnet()
    top = await jtag.snapshot()
    read = (field(top, TOP_PENDING, 1), field(seen[SEG_HOST], HOST_PENDING, 1), drop_counters(seen[SEG_HOST]))
    if read != (0, 0, [0] * DROP_CAUSES):
        problems.append(f"{label}: top PENDING, host PENDING, counters {read} with domain 2's acknowledge high")
    model.counters = [0] * DROP_CAUSES
    offered = bench.queue.stop
    taken_before = len(bench.accepted)
    bench.submit(status_packet(bench))
    await bench.quiet(cycles=8, timeout=2000)
    if len(bench.accepted) > taken_before:
        wait = bench.accepted[taken_before] - bench.offer_cycle(offered)
        if wait > 20:
            problems.append(f"{label}: STATUS header taken {wait} cycles after it was offered")
    if not (to_int(dut.cap_ack) or 0) >> 2 & 1:
        problems.append(f"{label}: stimulus: domain 2's acknowledge fell before the STATUS returned")
    if (get_sim_time("ps") - held_from) / CLK_PS >= release:
        problems.append(f"{label}: stimulus: the acknowledge was held past RELEASE")
    await release_ack(bench, 2)
    await bench.cycles(20)

    # host and capture updates in one scan
    label = "host and capture updates"
    await jtag.open(1 << SEG_HOST | 1 << SEG_CAP)
    bench.submit(bad_status(bench))
    await bench.quiet()
    held_from = await hold_domain(bench, rng, 2)
    new_value = set_field(set_field(jtag.shadow[SEG_CAP], *SETTLE, 4), *WINDOW, 3)
    await jtag.segnet({SEG_HOST: CLEAR_COUNTERS, SEG_CAP: new_value})
    await jtag.idle(16)
    seen = await jtag.segnet()
    read = (field(seen[SEG_HOST], HOST_PENDING, 1), drop_counters(seen[SEG_HOST]), field(seen[SEG_CAP], CAP_PENDING, 1),
            (field(seen[SEG_CAP], *SETTLE), field(seen[SEG_CAP], *WINDOW)))
    if read != (0, [0] * DROP_CAUSES, 1, (4, 3)):
        problems.append(f"{label}: host PENDING, counters, capture PENDING, SETTLE and WINDOW {read} with domain 2's "
                        f"acknowledge high")
    model.counters = [0] * DROP_CAUSES
    taken_before = len(bench.accepted)
    bench.submit(status_packet(bench))
    await bench.cycles(150)
    if len(bench.accepted) != taken_before:
        problems.append(f"{label}: the pads took {len(bench.accepted) - taken_before} words while the capture "
                        f"update waited")
    if not (to_int(dut.cap_ack) or 0) >> 2 & 1:
        problems.append(f"{label}: stimulus: domain 2's acknowledge fell early")
    ack_low = await release_ack(bench, 2)
    dut._log.info(f"{label}: acknowledge held {cycles_between(held_from, ack_low)} cycles after the request fell")
    await bench.quiet(cycles=8, timeout=4000)
    if cycles_between(held_from, ack_low) >= release:
        problems.append(f"{label}: stimulus: the acknowledge was held {cycles_between(held_from, ack_low)} cycles, "
                        f"past RELEASE")
    if len(bench.accepted) > taken_before:
        resumed = bench.accepted[taken_before] - clock.pad_cycle(ack_low)
        if not 2 <= resumed <= 60:
            problems.append(f"{label}: STATUS header taken {resumed} cycles after the acknowledge fell, expected "
                            f"2 to 60")
    seen = await jtag.segnet()
    read = (field(seen[SEG_CAP], CAP_PENDING, 1), (field(seen[SEG_CAP], *SETTLE), field(seen[SEG_CAP], *WINDOW)))
    if read != (0, (4, 3)):
        problems.append(f"{label}: capture PENDING, SETTLE and WINDOW {read} once the acknowledge fell")
    assert not problems, "host update during a slow acknowledge:\n  " + "\n  ".join(problems[:16])
    bench.check_cores()
    bench.check_timing()


# cocotb tests that fail on the current design, with the reason; a failing case gets its own strict
# expected-failure item, as in test_scan_updates
KNOWN_FAILURES = {}


@pytest.mark.parametrize("num_nodes", [2])
def test_review_corners(num_nodes):
    run_cocotb("test_review_corners", f"tb_n{num_nodes}", num_nodes=num_nodes,
               testcase=cocotb_tests(globals(), leave_out=KNOWN_FAILURES))

