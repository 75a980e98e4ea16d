# Scan delivery with capture settings from the TAP, deferred updates, and resets of either side in mid-update
import copy
import random

import cocotb
import pytest
from cocotb.triggers import ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from fr_jtag import (
    IDCODE_DEFAULT, IR_SEGNET, NUM_SEGS, SEG_CAP, SEG_HOST, SEG_MBIST, SEG_TOP, FrJtag, chain_layout, field, set_field)
from fr_pads import CLK_PS, NUM_DOMAINS, ScanBench, run_cocotb, to_int
from fr_scan_stimulus import random_configs, x_free_masks
from model.fr_scan_model import CLEAR, FLAG_CAPTURE, ST_UNCONFIGURED, STATUS, packet

SETTLE = (0, 8)
WINDOW = (8, 8)
PULSES = (44, 8)
HOST_PENDING = 56
HOST_UNCONFIGURED = 57
HOST_RESYNC = 58
CAP_PENDING = 61
TOP_UPD_COUNT = (4, 4)
TOP_PENDING = 22


async def setup(dut, seed):
    bench = ScanBench(dut, seed=seed)
    await bench.start()
    jtag = FrJtag(dut)
    await jtag.trst()
    rng = random.Random(seed)
    model = bench.model
    bench.submit(model.config_packet(random_configs(rng, bench.num_nodes, shifts=16, warmup=3, enable=1.0)))
    bench.submit(model.mask_packet(x_free_masks(model)))
    await bench.quiet()
    return bench, jtag, rng


def pulse_field(counts):
    return sum((count - 1) << (2 * d) for d, count in enumerate(counts))


@cocotb.test()
async def test_capture_pulse_counts(dut):
    bench, jtag, rng = await setup(dut, 51)
    for counts, settle, window in (([4, 1, 2, 3], 3, 5), ([2, 4, 3, 1], 1, 1)):
        await jtag.write_fields(SEG_CAP, [(*SETTLE, settle), (*WINDOW, window), (*PULSES, pulse_field(counts))])
        readback = await jtag.read_seg(SEG_CAP)
        assert (readback >> PULSES[0]) & 0xFF == pulse_field(counts), f"capture segment reads {readback:016x}"
        bench.model.domain_pulses = list(counts)
        before = [bench.counter(f"d{d}", "pulse_total") for d in range(NUM_DOMAINS)]
        for _ in range(2):
            bench.submit(bench.model.random_pattern(rng, FLAG_CAPTURE))
        await bench.quiet(cycles=60)
        bench.check_cores()
        after = [bench.counter(f"d{d}", "pulse_total") for d in range(NUM_DOMAINS)]
        assert [a - b for a, b in zip(after, before)] == [2 * c for c in counts], \
            f"pulses per domain {[a - b for a, b in zip(after, before)]}, expected {[2 * c for c in counts]}"
    bench.check_timing()


@cocotb.test()
async def test_capture_update_deferred(dut):
    bench, jtag, rng = await setup(dut, 52)
    model = bench.model
    await jtag.open(jtag.open_mask | 1 << SEG_CAP)
    packets = [model.random_pattern(rng, FLAG_CAPTURE) for _ in range(40)]
    for words in packets:
        bench.submit(words, model=False)
    start = len(bench.request_log)
    # write while the stream runs; the new pulse counts must wait for a quiet boundary
    await bench.cycles(150)
    new = [3, 2, 4, 1]
    await jtag.write_fields(SEG_CAP, [(*PULSES, pulse_field(new))])
    dut._log.info(f"update shifted in with {len(bench.queue)} words still on the pads")
    tail = [model.random_pattern(rng, FLAG_CAPTURE) for _ in range(3)]
    await bench.quiet(cycles=60, timeout=40000, check=False)
    for words in tail:
        bench.submit(words, model=False)
    packets += tail
    await bench.quiet(cycles=60, timeout=40000, check=False)
    log = bench.request_log[start:]
    groups = []
    for cycle, domain, count in log:
        if not groups or domain in groups[-1]:
            groups.append({})
        groups[-1][domain] = count
    captures = [[group.get(d) for d in range(NUM_DOMAINS)] for group in groups]
    dut._log.info(f"pulses per capture: {captures}")
    assert len(captures) == len(packets), f"{len(captures)} captures for {len(packets)} capture patterns"
    switch = next((i for i, counts in enumerate(captures) if counts == new), len(captures))
    assert all(counts == [1] * NUM_DOMAINS for counts in captures[:switch]), "a capture mixed old and new settings"
    assert all(counts == new for counts in captures[switch:]), "a capture mixed old and new settings"
    assert switch < len(captures), "the update was never applied"
    # replay the stream through the model with the settings each capture used
    for index, words in enumerate(packets):
        model.domain_pulses = new if index >= switch else [1] * NUM_DOMAINS
        bench.expected += model.feed(words)
    bench.check_returned()
    bench.check_cores()
    bench.check_timing()


def host_counters(value):
    return [(value >> (8 + 8 * cause)) & 0xFF for cause in range(6)]


@cocotb.test()
async def test_drop_counters(dut):
    bench, jtag, rng = await setup(dut, 53)
    model = bench.model
    good = model.random_pattern(rng, FLAG_CAPTURE)
    bad_header = list(good)
    bad_header[0] ^= 1 << 12
    bad_payload = list(good)
    bad_payload[2] ^= 1
    for words in (bad_payload, good, good, bad_header, good, packet(STATUS, 0, [0] * bench.num_nodes)):
        bench.submit(words)
        await bench.quiet()
    value = await jtag.read_seg(SEG_HOST)
    dut._log.info(f"host segment {value:016x}, model counters {model.counters}")
    assert host_counters(value) == model.counters, f"drop counters {host_counters(value)}, model {model.counters}"
    assert (value >> HOST_UNCONFIGURED & 1, value >> HOST_RESYNC & 1) == (int(not model.configured), int(model.resync))
    # the segment action and the CLEAR packet both clear the counters
    await jtag.write_fields(SEG_HOST, [(0, 1, 1)])
    model.counters = [0] * 6
    assert host_counters(await jtag.read_seg(SEG_HOST)) == [0] * 6
    bench.submit(bad_payload)
    await bench.quiet()
    bench.submit(packet(CLEAR))
    await bench.quiet()
    assert host_counters(await jtag.read_seg(SEG_HOST)) == [0] * 6
    bench.check_timing()


@cocotb.test()
async def test_top_pending(dut):
    """The top segment's PENDING is the OR of the host and capture PENDING bits: each alone, both, and
    neither, with the updates held back by a packet that is still coming in."""
    bench, jtag, rng = await setup(dut, 54)
    model = bench.model
    await jtag.open(1 << SEG_TOP | 1 << SEG_HOST | 1 << SEG_CAP)
    window = 1
    for host, capture in ((True, False), (False, True), (True, True), (False, False)):
        # a PATTERN cut short on the pads keeps a packet in flight for as long as we like
        words = model.random_pattern(rng, FLAG_CAPTURE)
        cut = 3
        bench.submit(words[:cut])
        await bench.cycles(40)
        writes = {}
        if host:
            writes[SEG_HOST] = 1 << 0
        if capture:
            window = window % 200 + 7
            writes[SEG_CAP] = set_field(jtag.shadow[SEG_CAP], *WINDOW, window)
        await jtag.segnet(writes)
        await jtag.idle(24)
        seen = await jtag.segnet()
        bits = (field(seen[SEG_TOP], TOP_PENDING, 1), field(seen[SEG_HOST], HOST_PENDING, 1),
                field(seen[SEG_CAP], CAP_PENDING, 1))
        dut._log.info(f"host update {host}, capture update {capture}: top, host, capture PENDING {bits}")
        assert bits == (int(host or capture), int(host), int(capture)), \
            f"host update {host}, capture update {capture}: top, host, capture PENDING read {bits}"
        # the capture fields read back the last write, pending or not
        assert field(seen[SEG_CAP], *WINDOW) == window, \
            f"WINDOW reads {field(seen[SEG_CAP], *WINDOW)} while the update waits, last written {window}"

        # the rest of the packet lets the head reach a quiet boundary and apply the updates
        bench.submit(words[cut:])
        await bench.quiet(cycles=60)
        await jtag.idle(24)
        seen = await jtag.segnet()
        bits = (field(seen[SEG_TOP], TOP_PENDING, 1), field(seen[SEG_HOST], HOST_PENDING, 1),
                field(seen[SEG_CAP], CAP_PENDING, 1))
        assert bits == (0, 0, 0), f"PENDING bits {bits} once the stream is quiet"
        assert field(seen[SEG_CAP], *WINDOW) == window, f"WINDOW reads {field(seen[SEG_CAP], *WINDOW)}"
    bench.check_cores()
    bench.check_timing()


# MBIST segment write fields used by the reset tests; the MBIST unit takes them at once while it is idle
MB_INS_WRITE = 5
MB_INS_ADDR = (6, 4)
MB_INS_DATA = (10, 16)
MB_BG_WRITE = 26
MB_BG_INDEX = (27, 3)
MB_BG_DATA = (30, 32)


class MbistStore:
    """What the MBIST segment should show: its two address fields, the instruction store and background."""

    def __init__(self):
        self.reset()

    def reset(self):
        self.ins_addr = 0
        self.bg_index = 0
        self.store = [0] * 16
        self.background = [0] * 5

    def view(self):
        background = self.background[self.bg_index] if self.bg_index < 5 else 0
        return self.ins_addr, self.store[self.ins_addr], self.bg_index, background

    def neutral(self):
        """A write value that sets no action bit and changes no field."""
        value = 0
        for (lsb, width), number in zip((MB_INS_ADDR, MB_INS_DATA, MB_BG_INDEX, MB_BG_DATA), self.view()):
            value = set_field(value, lsb, width, number)
        return value

    def apply(self, value):
        self.ins_addr = field(value, *MB_INS_ADDR)
        self.bg_index = field(value, *MB_BG_INDEX)
        if field(value, MB_INS_WRITE, 1):
            self.store[self.ins_addr] = field(value, *MB_INS_DATA)
        if field(value, MB_BG_WRITE, 1) and self.bg_index < 5:
            # word 4 holds background bits 143:128 only
            width = 16 if self.bg_index == 4 else 32
            self.background[self.bg_index] = field(value, MB_BG_DATA[0], width)


def mbist_view(value):
    return tuple(field(value, lsb, width) for lsb, width in (MB_INS_ADDR, MB_INS_DATA, MB_BG_INDEX, MB_BG_DATA))


def full_update(rng, store):
    """An update that writes an instruction and a background word at new addresses."""
    address = rng.choice([a for a in range(16) if a != store.ins_addr])
    index = rng.choice([i for i in range(4) if i != store.bg_index])
    value = set_field(0, MB_INS_WRITE, 1, 1)
    value = set_field(value, *MB_INS_ADDR, address)
    value = set_field(value, *MB_INS_DATA, rng.getrandbits(15) | 1)
    value = set_field(value, MB_BG_WRITE, 1, 1)
    value = set_field(value, *MB_BG_INDEX, index)
    return set_field(value, *MB_BG_DATA, rng.getrandbits(32) | 1)


async def upd_count(jtag):
    await jtag.idle(24)
    return field(await jtag.snapshot(), *TOP_UPD_COUNT)


async def check_mbist(jtag, store, sent, delivered, label):
    """Read the MBIST segment after an update that was delivered or lost as UPD_COUNT says, then look at
    the instruction and background word it addressed, which must hold the new words only if delivered."""
    before = copy.deepcopy(store)
    if delivered:
        store.apply(sent)
    problems = []
    if not jtag.open_mask >> SEG_MBIST & 1:
        await jtag.open(1 << SEG_MBIST)
    await jtag.idle(16)
    # the read writes back the fields from before the update, so a lost update still changes nothing
    jtag.shadow[SEG_MBIST] = before.neutral()
    seen = mbist_view((await jtag.segnet())[SEG_MBIST])
    if seen != store.view():
        problems.append(f"{label}: MBIST fields {seen}, expected {store.view()} "
                        f"({'delivered' if delivered else 'lost'} as UPD_COUNT says)")
    store.ins_addr, store.bg_index = before.ins_addr, before.bg_index
    # the instruction and background word the update addressed
    probe = set_field(set_field(0, *MB_INS_ADDR, field(sent, *MB_INS_ADDR)), *MB_BG_INDEX, field(sent, *MB_BG_INDEX))
    await jtag.segnet({SEG_MBIST: probe})
    store.apply(probe)
    await jtag.idle(16)
    jtag.shadow[SEG_MBIST] = store.neutral()
    seen = mbist_view((await jtag.segnet())[SEG_MBIST])
    if seen != store.view():
        problems.append(f"{label}: addressed words {seen}, expected {store.view()}")
    return problems


async def scan_with_events(jtag, value, events, idle=8, then_idcode=False):
    """Bit-bang a SEGNET scan that writes value into the open MBIST segment, followed by idle cycles in
    Run-Test/Idle. events are (ns, callback) pairs, each called that long after the rising TCK edge that
    enters Update-DR (negative times fall inside the scan). With then_idcode a DR scan from
    Test-Logic-Reset follows from the rising edge (idle + 2) cycles after that edge. Returns the insertion
    bits that the SEGNET scan captured and the 32 bits of the second scan (None without it)."""
    vector, length = jtag.segnet_vector({SEG_MBIST: value})
    tms, tdi = jtag.ir_sequence(IR_SEGNET)
    dr_tms, dr_tdi, dr_start, update_edge = jtag.dr_sequence(length, vector)
    dr_start += len(tms)
    update_edge += len(tms)
    tms += dr_tms + [0] * idle
    tdi += dr_tdi + [0] * idle
    idcode_start = len(tms)
    if then_idcode:
        more_tms, more_tdi, first, _ = jtag.dr_sequence(32, 0, from_reset=True)
        tms += more_tms
        tdi += more_tdi
    period = jtag.period_ns
    await RisingEdge(jtag.dut.clk)
    clk_edge = get_sim_time("ps")

    async def run_events():
        start = get_sim_time("ps")
        for offset, callback in sorted(events, key=lambda item: item[0]):
            when = start + round((update_edge * period + offset) * 1000)
            # a reset edge in the same step as a clk edge races the pads' checks, so it moves off by 100 ps
            if (when - clk_edge) % CLK_PS < 50 or (when - clk_edge) % CLK_PS > CLK_PS - 50:
                when += 100
            now = get_sim_time("ps")
            assert when >= now, "event before the scan starts"
            if when > now:
                await Timer(int(when - now), unit="ps")
            callback()

    def at_rise(index):
        if index == 0:
            cocotb.start_soon(run_events())

    tdo = await jtag.bitbang(tms, tdi, at_rise)
    jtag.synced_idle()
    # the insertion bits captured by the SEGNET scan show that it ran as planned
    shifted = tdo[dr_start:dr_start + length]
    layout, _ = chain_layout(jtag.open_mask)
    captured = sum((shifted[layout[("sib", seg)]] or 0) << seg for seg in range(NUM_SEGS))
    if then_idcode:
        bits = tdo[idcode_start + first:idcode_start + first + 32]
        idcode = None if None in bits else sum(bit << i for i, bit in enumerate(bits))
    else:
        idcode = None
    return captured, idcode


@cocotb.test()
async def test_trst_mid_update(dut):
    """trst_n pulses while an MBIST segment update crosses to clk, with scan traffic on the pads: the update
    is delivered whole or lost as UPD_COUNT says, a DR scan from the first TCK edge after trst_n rises reads
    IDCODE, and the pads carry on."""
    bench, jtag, rng = await setup(dut, 55)
    model = bench.model
    store = MbistStore()
    await jtag.open(1 << SEG_MBIST)
    problems = []
    delivered = 0
    idle = 8
    period = jtag.period_ns
    # TCK is 20 ns and clk 1.876 ns: before Update-DR, through the crossing, and after it
    delays = [-30.0, -5.0, 0.0, 0.5] + [round(rng.uniform(0.0, 100.0), 2) for _ in range(14)] + [120.0, 150.0]
    for delay in delays:
        for _ in range(12):
            bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
        if not jtag.open_mask >> SEG_MBIST & 1:
            await jtag.open(1 << SEG_MBIST)
        jtag.shadow[SEG_MBIST] = store.neutral()
        count = await upd_count(jtag)
        value = full_update(rng, store)
        tdo_en = []

        def pulse():
            dut.trst_n.value = 0

        def release():
            tdo_en.append(int(dut.tdo_en.value))
            dut.trst_n.value = 1

        # trst_n rises on the falling edge just before the first edge of the IDCODE scan
        events = [(delay, pulse), ((idle + 1.5) * period, release)]
        opened = jtag.open_mask
        sibs, idcode = await scan_with_events(jtag, value, events, idle=idle, then_idcode=True)
        jtag.after_tap_reset()
        jtag.synced_idle()
        if delay > 0 and sibs != opened:
            problems.append(f"delay {delay} ns: the SEGNET scan captured insertion bits {sibs:#x}")
        if idcode != IDCODE_DEFAULT:
            problems.append(f"delay {delay} ns: DR scan from the first TCK edge after trst_n read "
                            + ("X" if idcode is None else f"{idcode:#x}"))
        if tdo_en != [0]:
            problems.append(f"delay {delay} ns: tdo_en high while trst_n is low")
        step = (await upd_count(jtag) - count) % 16
        delivered += step == 1
        if step not in (0, 1):
            problems.append(f"delay {delay} ns: UPD_COUNT moved by {step} for one update")
        elif delay < 0 and step:
            problems.append(f"delay {delay} ns: trst_n came before Update-DR, yet an update was delivered")
        problems += await check_mbist(jtag, store, value, step == 1, f"delay {delay} ns")
    dut._log.info(f"trst_n across an update: {delivered} of {len(delays)} delivered")
    await bench.quiet(cycles=60, timeout=40000)
    bench.check_cores()
    bench.check_timing()
    assert not problems, "\n  ".join(problems[:12])


@cocotb.test()
async def test_clk_reset_mid_update(dut):
    """rst_n pulses while an MBIST segment update crosses to clk, in the middle of scan traffic: the update
    is delivered whole or lost as UPD_COUNT says, and a STATUS offered from the first cycle after rst_n
    rises is taken in the first cycle in_ready is high and returned."""
    bench, jtag, rng = await setup(dut, 56)
    model = bench.model
    store = MbistStore()
    await jtag.open(1 << SEG_MBIST)
    problems = []
    delivered = 0
    delays = [-30.0, -5.0, 0.0, 1.0] + [round(rng.uniform(0.0, 100.0), 2) for _ in range(10)] + [130.0]
    changes = []

    async def watch(signal):
        while True:
            await signal.value_change
            changes.append((bench.cycle, get_sim_time("ps"), signal._name, to_int(signal)))

    watchers = [cocotb.start_soon(watch(signal)) for signal in (dut.rst_n, dut.in_ready, dut.in_valid)]
    for delay in delays:
        configs = random_configs(rng, bench.num_nodes, shifts=16, warmup=3, enable=1.0)
        bench.submit(model.config_packet(configs))
        bench.submit(model.mask_packet(x_free_masks(model)))
        for _ in range(12):
            bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
        jtag.shadow[SEG_MBIST] = store.neutral()
        value = full_update(rng, store)
        released = []
        returned = []

        def release():
            bench.reset_released()
            released.append(bench.cycle)
            released.append(len(bench.accepted))
            returned.append(bench.submit(packet(STATUS, 0, [0] * bench.num_nodes))[0])

        sibs, _ = await scan_with_events(jtag, value, [(delay, bench.assert_reset), (delay + 9.0, release)])
        assert sibs == jtag.open_mask, f"the SEGNET scan captured insertion bits {sibs:#x}"
        jtag.after_clk_reset()
        store.reset()
        step = await upd_count(jtag)
        delivered += step == 1
        dut._log.info(f"rst_n {delay} ns after Update-DR, released before cycle {released[0]}: UPD_COUNT {step}")
        if step not in (0, 1):
            problems.append(f"delay {delay} ns: UPD_COUNT {step} after rst_n for one update")
        elif delay < 0 and not step:
            problems.append(f"delay {delay} ns: the update came while rst_n was low and was lost")
        problems += await check_mbist(jtag, store, value, step == 1, f"delay {delay} ns")
        await bench.quiet()
        ready = bench.ready_seen_after_reset
        first_cycle, before = released
        taken = bench.accepted[before] - first_cycle + 1 if len(bench.accepted) > before else None
        if ready is None or taken != ready or ready < 3:
            problems.append(f"delay {delay} ns: STATUS header taken in sample {taken}, in_ready first high in "
                            f"sample {ready}")
        assert returned[0].status & ST_UNCONFIGURED, "model: the head is unconfigured after rst_n"
    dut._log.info(f"rst_n across an update: {delivered} of {len(delays)} delivered")
    for watcher in watchers:
        watcher.cancel()
    if bench.reset_violations:
        first = bench.reset_violations[0]
        dut._log.info(f"pad changes around cycle {first}: {[c for c in changes if abs(c[0] - first) < 8]}")
    bench.check_timing()
    assert not problems, "\n  ".join(problems[:12])


@cocotb.test()
async def test_update_after_clk_reset(dut):
    """A SEGNET update whose Update-DR comes just after rst_n rises, before or after the clk logic has left
    reset, was not in flight at the reset: it waits on the TCK side if it must and is delivered whole."""
    bench, jtag, rng = await setup(dut, 57)
    store = MbistStore()
    await jtag.open(1 << SEG_MBIST)
    problems = []
    for after in (0.3, 1.0, 2.0, 3.0, 3.9, 4.5, 5.0, 5.7, 6.5, 7.6, 9.5, 12.0, 16.0, 19.0):
        jtag.shadow[SEG_MBIST] = store.neutral()
        value = full_update(rng, store)
        sibs, _ = await scan_with_events(jtag, value, [(-60.0, bench.assert_reset), (-after, bench.reset_released)])
        assert sibs == jtag.open_mask, f"the SEGNET scan captured insertion bits {sibs:#x}"
        jtag.after_clk_reset()
        store.reset()
        step = await upd_count(jtag)
        if step != 1:
            problems.append(f"Update-DR {after} ns after rst_n rose: UPD_COUNT {step} for one update")
        problems += await check_mbist(jtag, store, value, step == 1, f"Update-DR {after} ns after rst_n rose")
    bench.check_timing()
    assert not problems, "\n  ".join(problems[:12])

@cocotb.test()
async def test_clk_reset_assert_in_cycle(dut):
    """rst_n falls at several points of a clk cycle while the head takes words: from the first clk edge
    after the fall, in_ready, out_valid, core_shift and cap_req are low and scan_en is high."""
    bench, jtag, rng = await setup(dut, 58)
    model = bench.model
    problems = []
    for offset_ps in (100, 400, 900, 1300, 1700):
        configs = random_configs(rng, bench.num_nodes, shifts=16, warmup=3, enable=1.0)
        bench.submit(model.config_packet(configs))
        bench.submit(model.mask_packet(x_free_masks(model)))
        for _ in range(4):
            bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
        # wait for a cycle in which the head takes a word, then pull rst_n offset_ps after its edge
        for _ in range(2000):
            await RisingEdge(dut.clk)
            await ReadOnly()
            if dut.in_ready.value == 1 and dut.in_valid.value == 1:
                break
        await Timer(offset_ps, unit="ps")
        bench.assert_reset()
        # just after the fall, and just before the next clk edge, where the pads sample
        for when, wait_ps in (("just after the fall", 1), ("before the next clk edge", CLK_PS - offset_ps - 10)):
            await Timer(wait_ps, unit="ps")
            await ReadOnly()
            seen = {name: to_int(getattr(dut, name)) for name in ("in_ready", "out_valid", "scan_en", "core_shift",
                                                                  "cap_req")}
            if seen != {"in_ready": 0, "out_valid": 0, "scan_en": 1, "core_shift": 0, "cap_req": 0}:
                problems.append(f"rst_n fell {offset_ps} ps after a clk edge; {when}: {seen}")
        await bench.release_reset(4)
        await bench.quiet(check=False)
    assert not problems, "\n  ".join(problems)


@pytest.mark.parametrize("num_nodes", [2])
def test_scan_tap(num_nodes):
    run_cocotb("test_scan_tap", f"tb_n{num_nodes}", num_nodes=num_nodes)
