# Scan delivery at the top: capture handshake faults, clk reset in mid-stream and pad backpressure
import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge, First, RisingEdge, Timer
from cocotb.utils import get_sim_time

from fr_jtag import SEG_CAP, FrJtag, field
from fr_pads import CLK_PS, NUM_DOMAINS, ScanBench, run_cocotb, to_int
from fr_scan_stimulus import random_configs, x_free_masks
from model.fr_scan_model import CLEAR, FLAG_CAPTURE, ST_CAP_FAULT, ST_UNCONFIGURED, STATUS, packet

TIMEOUT = 100
RELEASE = 100
MODE_NORMAL = 0
MODE_NEVER = 1
MODE_STUCK = 2


def status_packet(bench):
    return packet(STATUS, 0, [0] * bench.num_nodes)


async def setup(dut, seed, gaps=0.0):
    bench = ScanBench(dut, gaps=gaps, seed=seed)
    await bench.start()
    rng = random.Random(seed)
    model = bench.model
    bench.submit(model.config_packet(random_configs(rng, bench.num_nodes, shifts=16, warmup=2, enable=1.0)))
    bench.submit(model.mask_packet(x_free_masks(model)))
    await bench.quiet()
    return bench, rng


def set_domain(bench, domain, mode, delay=0):
    bench.clkctl(domain).mode.value = mode
    bench.clkctl(domain).delay.value = delay


async def capture_round(bench, rng, patterns=2):
    for _ in range(patterns):
        bench.submit(bench.model.random_pattern(rng, FLAG_CAPTURE))
    await bench.quiet(cycles=2 * (TIMEOUT + RELEASE) + 50, timeout=20000)


@cocotb.test()
async def test_capture_slow_acknowledge(dut):
    bench, rng = await setup(dut, 31)
    set_domain(bench, 0, MODE_NORMAL, delay=40)
    await capture_round(bench, rng)
    status = bench.submit(status_packet(bench))[0]
    await bench.quiet()
    assert not status.status & ST_CAP_FAULT
    assert bench.counter("d0", "pulse_total") == 2
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_capture_late_acknowledge(dut):
    bench, rng = await setup(dut, 32)
    set_domain(bench, 1, MODE_NORMAL, delay=TIMEOUT + 40)
    await capture_round(bench, rng, patterns=1)
    # the late controller still pulses, so its cores capture; the request must stay up meanwhile
    bench.model.note_cap_fault()
    bench.submit(status_packet(bench))
    await bench.quiet()
    assert bench.counter("d1", "withdrawn") == 0, "request fell before the late acknowledge"
    assert to_int(dut.sts_cap_fault) == 1
    set_domain(bench, 1, MODE_NORMAL, delay=0)
    await capture_round(bench, rng, patterns=2)
    bench.submit(status_packet(bench))
    await bench.quiet()
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_capture_dead_domain(dut):
    bench, rng = await setup(dut, 33)
    set_domain(bench, 2, MODE_NEVER)
    bench.model.domain_captures[2] = False
    await capture_round(bench, rng, patterns=1)
    bench.model.note_cap_fault()
    bench.submit(status_packet(bench))
    await bench.quiet()
    assert to_int(dut.sts_cap_fault) == 1
    # a dead domain gets no further requests and the stream goes on
    await capture_round(bench, rng, patterns=3)
    bench.submit(status_packet(bench))
    await bench.quiet()
    assert bench.counter("d2", "requests") == 1
    assert bench.counter("d2", "withdrawn") == 0
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_capture_stuck_acknowledge(dut):
    bench, rng = await setup(dut, 34)
    set_domain(bench, 3, MODE_STUCK)
    await capture_round(bench, rng, patterns=1)
    bench.model.note_cap_fault()
    bench.model.domain_captures[3] = False
    bench.submit(status_packet(bench))
    await bench.quiet()
    await capture_round(bench, rng, patterns=2)
    bench.submit(status_packet(bench))
    await bench.quiet()
    assert bench.counter("d3", "requests") == 1
    assert bench.counter("d3", "raise_with_ack") == 0
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_clk_reset_mid_stream(dut):
    bench, rng = await setup(dut, 35)
    model = bench.model
    for _ in range(4):
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    for _ in range(rng.randint(60, 200)):
        await RisingEdge(dut.clk)
    # reset, then a STATUS offered from the cycle rst_n rises
    await bench.reset(cycles=3)
    released = bench.cycle
    bench.submit(status_packet(bench))
    await bench.wait_sent()
    dut._log.info(f"STATUS accepted at cycles {[c - released for c in bench.accepted[-(bench.num_nodes + 2):]]} "
                  f"after release, in_ready first high in sample {bench.ready_seen_after_reset}")
    await bench.quiet()
    assert bench.ready_seen_after_reset is not None and bench.ready_seen_after_reset >= 3, \
        f"in_ready first high in sample {bench.ready_seen_after_reset} after rst_n rose"
    dut._log.info(f"in_ready first high in sample {bench.ready_seen_after_reset} after rst_n rose")
    assert to_int(dut.sts_scan_fail) == 0
    bench.submit(model.config_packet(random_configs(rng, bench.num_nodes, shifts=16, warmup=1)))
    bench.submit(model.mask_packet(x_free_masks(model)))
    for _ in range(2):
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(model.flush_packet())
    await bench.quiet()
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_clk_reset_first_word(dut):
    """rst_n in mid-stream, then a STATUS whose header is first offered in the first cycle in which in_ready
    may be high: it is taken in the first cycle in_ready is high, once, and returns as the model says."""
    bench, rng = await setup(dut, 38)
    model = bench.model
    for _ in range(3):
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    await bench.cycles(rng.randint(60, 200))
    await bench.reset(cycles=3)
    # sample 1 is the cycle in which rst_n rises; the logic leaves reset on the second edge after it
    first_sample = bench.cycle
    await FallingEdge(dut.clk)
    before = len(bench.accepted)
    header = bench.queue.stop
    returned = bench.submit(status_packet(bench))
    await bench.quiet()
    offered = bench.offer_cycle(header)
    taken = bench.accepted[before]
    ready = bench.ready_seen_after_reset
    dut._log.info(f"header offered in sample {offered - first_sample + 1}, taken in sample "
                  f"{taken - first_sample + 1}, in_ready first high in sample {ready}")
    assert offered - first_sample + 1 == 3, f"header first offered in sample {offered - first_sample + 1}, not 3"
    assert ready is not None and ready >= 3, f"in_ready first high in sample {ready} after rst_n rose"
    assert taken - first_sample + 1 == ready, \
        f"header taken in sample {taken - first_sample + 1}, in_ready first high in sample {ready}"
    assert len(bench.accepted) - before == len(returned[0].words), "STATUS words taken more or less than once"
    assert returned[0].status & ST_UNCONFIGURED, "model: the head is unconfigured after rst_n"
    bench.check_timing()


@cocotb.test()
async def test_clk_reset_during_capture(dut):
    bench, rng = await setup(dut, 36)
    set_domain(bench, 0, MODE_NORMAL, delay=30)
    bench.submit(bench.model.random_pattern(rng, FLAG_CAPTURE))
    await bench.wait_sent()
    if to_int(dut.scan_en) != 0:
        await First(FallingEdge(dut.scan_en), Timer(2000 * CLK_PS, unit="ps"))
    assert to_int(dut.scan_en) == 0, "no capture within 2,000 cycles of the pattern"
    await bench.reset(cycles=2)
    set_domain(bench, 0, MODE_NORMAL, delay=0)
    bench.submit(packet(CLEAR))
    bench.submit(status_packet(bench))
    await bench.quiet()
    assert to_int(dut.scan_en) == 1
    bench.check_timing()


@cocotb.test()
async def test_pad_backpressure(dut):
    bench, rng = await setup(dut, 37, gaps=0.6)
    model = bench.model
    for _ in range(3):
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
        bench.submit(status_packet(bench))
    bench.submit(model.flush_packet())
    await bench.quiet(timeout=20000)
    bench.check_cores()
    bench.check_timing()


class PortLog:
    """Every change of scan_en, the capture handshake, the capture pulses and the core shifts, with its
    time, taken from value-change events so that Python does not wake every cycle."""

    NAMES = ("scan_en", "cap_req", "cap_ack", "capture_clock", "core_shift")

    def __init__(self, dut):
        self.events = []
        self.tasks = [cocotb.start_soon(self._watch(name, getattr(dut, name))) for name in self.NAMES]

    async def _watch(self, name, signal):
        while True:
            await signal.value_change
            self.events.append((get_sim_time("ps"), name, to_int(signal)))

    def stop(self):
        for task in self.tasks:
            task.cancel()


def capture_sequences(events, domains):
    """Split the log at each fall of scan_en: per sequence the fall, the request rises, acknowledge rises
    and falls and capture pulses per domain, the rise of scan_en and the first core shift after it."""
    sequences = []
    previous = {"scan_en": 1, "cap_req": 0, "cap_ack": 0, "capture_clock": 0, "core_shift": 0}
    current = None
    for time, name, value in sorted(events, key=lambda e: e[0]):
        value = 0 if value is None else value
        old = previous[name]
        previous[name] = value
        if name == "scan_en":
            if value == 0 and old == 1:
                current = {"fall": time, "req": {}, "req_fall": {}, "ack_rise": {}, "ack_fall": {},
                           "pulses": [0] * domains,
                           "pulse_outside": 0, "rise": None, "shift": None}
                sequences.append(current)
            elif value == 1 and current is not None:
                current["rise"] = time
            continue
        if current is None:
            continue
        rising = value & ~old
        falling = old & ~value
        for d in range(domains):
            if name == "cap_req" and rising >> d & 1:
                current["req"].setdefault(d, time)
            if name == "cap_req" and falling >> d & 1:
                current["req_fall"].setdefault(d, time)
            if name == "cap_ack" and rising >> d & 1:
                current["ack_rise"].setdefault(d, time)
            if name == "cap_ack" and falling >> d & 1:
                current["ack_fall"][d] = time
            if name == "capture_clock" and rising >> d & 1:
                current["pulses"][d] += 1
                if previous["scan_en"] != 0:
                    current["pulse_outside"] += 1
        if name == "core_shift" and rising and current["rise"] is not None and current["shift"] is None:
            current["shift"] = time
    return sequences


def cycles_between(start, end):
    span = (end - start) / CLK_PS
    assert abs(span - round(span)) < 1e-6, f"{start} to {end} ps is not a whole number of cycles"
    return round(span)


@cocotb.test()
async def test_capture_settle_window(dut):
    """scan_en, the requests, the pulses and the release follow SETTLE and WINDOW as the capture timing
    table gives them: a request rises SETTLE cycles after scan_en falls and falls 3 cycles after its
    acknowledge rises, scan_en rises WINDOW + 2 cycles after the last acknowledge rises, and the next
    shift comes SETTLE cycles after scan_en rises plus a fixed ring delay. A SETTLE or WINDOW of 0 acts
    as 1."""
    bench = ScanBench(dut)
    await bench.start()
    jtag = FrJtag(dut)
    await jtag.trst()
    rng = random.Random(39)
    model = bench.model
    # one warm-up count for every node, so the first shift after a release always comes from the held word
    bench.submit(model.config_packet(random_configs(rng, bench.num_nodes, shifts=16, warmup=2, enable=1.0)))
    bench.submit(model.mask_packet(x_free_masks(model)))
    await bench.quiet()
    log = PortLog(dut)
    settings = [(1, 1, [1, 1, 1, 1]), (0, 0, [2, 1, 4, 3]), (3, 5, [1, 2, 3, 4]), (7, 2, [4, 4, 1, 2]),
                (2, 12, [3, 1, 1, 1]), (1, 1, [1, 1, 1, 1])]
    release_offset = None
    problems = []
    for settle, window, pulses in settings:
        pulse_field = sum((count - 1) << (2 * d) for d, count in enumerate(pulses))
        await jtag.write_fields(SEG_CAP, [(0, 8, settle), (8, 8, window), (44, 8, pulse_field)])
        value = await jtag.read_seg(SEG_CAP)
        assert (field(value, 0, 8), field(value, 8, 8), field(value, 44, 8)) == (settle, window, pulse_field), \
            f"capture segment reads {value:016x}"
        model.domain_pulses = list(pulses)
        start = len(log.events)
        for _ in range(3):
            bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
        await bench.quiet(cycles=80, timeout=8000)
        sequences = capture_sequences(log.events[start:], NUM_DOMAINS)
        label = f"SETTLE {settle}, WINDOW {window}"
        if len(sequences) != 3:
            problems.append(f"{label}: {len(sequences)} falls of scan_en for 3 capture patterns")
            continue
        for index, seq in enumerate(sequences):
            where = f"{label}, capture {index}"
            if sorted(seq["req"]) != list(range(NUM_DOMAINS)) or sorted(seq["ack_fall"]) != list(range(NUM_DOMAINS)):
                problems.append(f"{where}: requests {sorted(seq['req'])}, acknowledges fell {sorted(seq['ack_fall'])}")
                continue
            for d, time in seq["req"].items():
                if cycles_between(seq["fall"], time) != max(1, settle):
                    problems.append(f"{where}: domain {d} request {cycles_between(seq['fall'], time)} cycles "
                                    f"after scan_en fell, expected {max(1, settle)}")
            if seq["pulses"] != pulses or seq["pulse_outside"]:
                problems.append(f"{where}: capture pulses {seq['pulses']} ({seq['pulse_outside']} with scan_en "
                                f"high), expected {pulses}")
            if seq["rise"] is None:
                problems.append(f"{where}: scan_en never rose")
                continue
            # two cycles of acknowledge synchronizer, then the window
            after_ack = cycles_between(max(seq["ack_rise"].values()), seq["rise"]) - max(1, window)
            if after_ack != 2:
                problems.append(f"{where}: scan_en rose WINDOW + {after_ack} cycles after the last acknowledge "
                                f"rose, expected WINDOW + 2")
            for d, time in seq["req_fall"].items():
                if d in seq["ack_rise"] and cycles_between(seq["ack_rise"][d], time) != 3:
                    problems.append(f"{where}: domain {d} request fell {cycles_between(seq['ack_rise'][d], time)} "
                                    f"cycles after its acknowledge rose, expected 3")
            if index < 2:
                if seq["shift"] is None:
                    problems.append(f"{where}: no shift after the release")
                    continue
                after_rise = cycles_between(seq["rise"], seq["shift"]) - max(1, settle)
                if release_offset is None:
                    release_offset = after_rise
                    dut._log.info(f"the first shift after a capture comes SETTLE + {after_rise} cycles after "
                                  f"scan_en rises")
                if after_rise != release_offset:
                    problems.append(f"{where}: first shift SETTLE + {after_rise} cycles after scan_en rose, "
                                    f"SETTLE + {release_offset} in the first capture")
        bench.check_cores()
    log.stop()
    bench.check_timing()
    assert not problems, "capture timing:\n  " + "\n  ".join(problems[:12])


@pytest.mark.parametrize("num_nodes", [2, 16])
def test_scan_capture(num_nodes):
    run_cocotb("test_scan_capture", f"tb_n{num_nodes}", num_nodes=num_nodes)
