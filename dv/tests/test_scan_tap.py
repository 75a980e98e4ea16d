# Scan delivery with capture settings from the TAP, and a capture update deferred during a stream
import random

import cocotb
import pytest

from fr_jtag import SEG_CAP, SEG_HOST, FrJtag
from fr_pads import NUM_DOMAINS, ScanBench, run_cocotb
from fr_scan_stimulus import random_configs, x_free_masks
from model.fr_scan_model import CLEAR, FLAG_CAPTURE, STATUS, packet

SETTLE = (0, 8)
WINDOW = (8, 8)
PULSES = (44, 8)
HOST_UNCONFIGURED = 57
HOST_RESYNC = 58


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


@pytest.mark.parametrize("num_nodes", [2])
def test_scan_tap(num_nodes):
    run_cocotb("test_scan_tap", f"tb_n{num_nodes}", num_nodes=num_nodes)
