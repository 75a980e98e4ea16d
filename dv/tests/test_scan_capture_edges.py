# Capture sequencer corner cases at the top, timed at the pins against the capture cycle table
import itertools
import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

from fr_jtag import SEG_CAP, SEG_HOST, FrJtag, field, set_field
from fr_pads import CLK_PS, NUM_DOMAINS, ScanBench, cocotb_tests, run_cocotb, to_int
from fr_scan_stimulus import x_free_masks
from model.fr_scan_model import (
    DISABLED, FLAG_CAPTURE, FLAG_DISCARD, PATTERN, ST_CAP_FAULT, STATUS, decode_header, normal, packet, trailer)

# capture segment
SETTLE = (0, 8)
WINDOW = (8, 8)
TIMEOUT = (16, 12)
RELEASE = (28, 12)
DOMAIN_EN = (40, 4)
PULSES = (44, 8)
CLEAR_BIT = 52
DEAD = (56, 4)
TIMED_OUT = 60
CAP_PENDING = 61
BUSY = 62

# top segment, as SNAPSHOT reads it
TOP_CAP_FAULT = 18
TOP_PENDING = 22

HOST_HOLD = 59

# clock controller model modes
MODE_NORMAL = 0
MODE_STUCK = 2

ALL_DOMAINS = (1 << NUM_DOMAINS) - 1

# Trailers this close to the cycle from which CAP_FAULT is due leave the carrier to a cycle's reading of
# the rule, so the tests keep every trailer further away and fail if one comes this close.
CARRIER_MARGIN = 4


def pulse_field(counts):
    return sum((count - 1) << (2 * d) for d, count in enumerate(counts))


def cycles_between(start, end):
    span = (end - start) / CLK_PS
    assert abs(span - round(span)) < 1e-6, f"{start} to {end} ps is not a whole number of cycles"
    return round(span)


def status_packet(bench):
    return packet(STATUS, 0, [0] * bench.num_nodes)


def set_domain(bench, domain, mode, delay=0):
    bench.clkctl(domain).mode.value = mode
    bench.clkctl(domain).delay.value = delay


def controller_latency(pulses, delay=0):
    """Cycles from a request rising to the testbench controller's acknowledge rising, at the pins."""
    return 2 * pulses + 2 + delay


class PinLog:
    """Every change of the capture pins, the core shifts and sts_cap_fault, with its time, taken from
    value-change events so that Python does not wake every cycle."""

    NAMES = ("scan_en", "cap_req", "cap_ack", "capture_clock", "core_shift", "sts_cap_fault")

    def __init__(self, dut):
        now = get_sim_time("ps")
        self.changes = {name: [(now, to_int(getattr(dut, name)) or 0)] for name in self.NAMES}
        self.tasks = [cocotb.start_soon(self._watch(name, getattr(dut, name))) for name in self.NAMES]

    async def _watch(self, name, signal):
        while True:
            await signal.value_change
            value = to_int(signal)
            self.changes[name].append((get_sim_time("ps"), 0 if value is None else value))

    def edges(self, name, bit, rising=True, after=None, before=None):
        times = []
        previous = self.changes[name][0][1] >> bit & 1
        for time, value in self.changes[name][1:]:
            level = value >> bit & 1
            if level != previous and level == int(rising):
                if (after is None or time > after) and (before is None or time < before):
                    times.append(time)
            previous = level
        return times

    def first_edge(self, name, bit, rising=True, after=None, before=None):
        times = self.edges(name, bit, rising, after, before)
        return times[0] if times else None

    def captures(self, after=None):
        """(fall, rise) of scan_en for every capture sequence, rise None while it is still low."""
        falls = self.edges("scan_en", 0, rising=False, after=after)
        result = []
        for fall in falls:
            result.append((fall, self.first_edge("scan_en", 0, rising=True, after=fall)))
        return result

    def handshakes(self, domain, after=None):
        """Per request of a domain: its rise and fall and the acknowledge's rise and fall after it."""
        result = []
        for rise in self.edges("cap_req", domain, rising=True, after=after):
            ack_rise = self.first_edge("cap_ack", domain, rising=True, after=rise)
            req_fall = self.first_edge("cap_req", domain, rising=False, after=rise)
            ack_fall = self.first_edge("cap_ack", domain, rising=False, after=ack_rise) if ack_rise else None
            pulses = len(self.edges("capture_clock", domain, after=rise - 1,
                                    before=ack_rise if ack_rise else None))
            result.append({"req": rise, "ack": ack_rise, "req_fall": req_fall, "ack_fall": ack_fall,
                           "pulses": pulses})
        return result


class OutLog:
    """The time of every word the tail returns; Python wakes each cycle only while out_valid is high."""

    def __init__(self, dut, bench):
        self.dut = dut
        self.times = []
        # returned packets that carry CAP_FAULT, kept over the checks of a test
        self.carriers = set()
        # words returned before the log started
        self.base = len(bench.out)
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        dut = self.dut
        while True:
            await ReadOnly()
            if dut.out_valid.value != 1:
                await RisingEdge(dut.out_valid)
                await ReadOnly()
            self.times.append(get_sim_time("ps"))
            await RisingEdge(dut.clk)

    def trailer_times(self, bench):
        """Time of the returned trailer of each expected packet, None for one not returned yet."""
        times = []
        position = -self.base
        for returned in bench.expected:
            position += len(returned.words)
            times.append(self.times[position - 1] if 0 < position <= len(self.times) else None)
        return times


class PadClock:
    """Conversion from simulation time to the pad model's cycle count, for its accept log."""

    def __init__(self, bench):
        self.bench = bench

    async def start(self):
        await RisingEdge(self.bench.dut.clk)
        await ReadOnly()
        self.time = get_sim_time("ps")
        self.cycle = self.bench.cycle
        await FallingEdge(self.bench.dut.clk)

    def pad_cycle(self, time):
        """The cycle that holds time; a time on a clk edge starts its cycle."""
        return self.cycle + int((time - self.time + 1) // CLK_PS)


def two_node_configs(bench, shifts=8):
    """Node 0 of width 6 and node 1 of width 5, no warm-up: both slots sit in the first ring word of every
    frame, so the first word of frame 0 is the held word and completes a slot of each node."""
    configs = [DISABLED] * bench.num_nodes
    configs[0] = normal(6, shifts, 0)
    if bench.num_nodes > 1:
        configs[1] = normal(5, shifts, 0)
    return configs


async def setup(dut, seed, shifts=8):
    bench = ScanBench(dut, seed=seed)
    await bench.start()
    jtag = FrJtag(dut)
    await jtag.trst()
    rng = random.Random(seed)
    model = bench.model
    bench.submit(model.config_packet(two_node_configs(bench, shifts)))
    bench.submit(model.mask_packet(x_free_masks(model)))
    await bench.quiet()
    pins = PinLog(dut)
    out = OutLog(dut, bench)
    clock = PadClock(bench)
    await clock.start()
    await jtag.open(1 << SEG_CAP)
    return bench, jtag, rng, pins, out, clock


async def write_capture(jtag, fields):
    await jtag.write_fields(SEG_CAP, fields)
    value = await jtag.read_seg(SEG_CAP)
    for lsb, width, expected in fields:
        if lsb == CLEAR_BIT:
            continue
        assert field(value, lsb, width) == expected, \
            f"capture segment field {lsb}+{width} reads {field(value, lsb, width)}, written {expected}"
    return value


def table_problems(pins, capture, settle, window, pulses, label, domains=ALL_DOMAINS, shift_after=True):
    """The capture cycle table, when no acknowledge is left high from an earlier request: scan_en low in
    cycle 1, each request at 1 + S, its acknowledge at 1 + S + A, the request low at 4 + S + A, scan_en
    high at 3 + S + A + W with A of the slowest domain, and the release at 3 + 2S + A + W. The head takes
    the held word into its ring register in the release cycle, so the word passes node 0 in the next cycle
    and node 0 shifts one cycle after that, node 1 a cycle later again."""
    fall, rise = capture
    s = max(1, settle)
    w = max(1, window)
    problems = []

    def cycle(time):
        return 1 + cycles_between(fall, time)

    if rise is None:
        return [f"{label}: scan_en never rose"]
    latencies = []
    for d in range(NUM_DOMAINS):
        requests = [h for h in pins.handshakes(d, after=fall - 1) if h["req"] <= rise]
        if not domains >> d & 1:
            if requests:
                problems.append(f"{label}: domain {d} is not enabled but was requested in cycle "
                                f"{cycle(requests[0]['req'])}")
            continue
        if len(requests) != 1:
            problems.append(f"{label}: domain {d} requested {len(requests)} times")
            continue
        hs = requests[0]
        a = controller_latency(pulses[d])
        latencies.append(a)
        seen = {"cap_req high": cycle(hs["req"]),
                "cap_ack high": cycle(hs["ack"]) if hs["ack"] else None,
                "cap_req low": cycle(hs["req_fall"]) if hs["req_fall"] else None}
        expected = {"cap_req high": 1 + s, "cap_ack high": 1 + s + a, "cap_req low": 4 + s + a}
        for event, value in expected.items():
            if seen[event] != value:
                problems.append(f"{label}: domain {d} {event} in cycle {seen[event]}, table gives {value}")
        if hs["pulses"] != pulses[d]:
            problems.append(f"{label}: domain {d} pulsed {hs['pulses']} times, expected {pulses[d]}")
    if not latencies:
        return problems
    a = max(latencies)
    if cycle(rise) != 3 + s + a + w:
        problems.append(f"{label}: scan_en high in cycle {cycle(rise)}, table gives {3 + s + a + w}")
    release = 3 + 2 * s + a + w
    shifts_low = [t for n in range(2) for t in pins.edges("core_shift", n, after=fall - 1, before=rise)]
    if shifts_low:
        problems.append(f"{label}: a core shifted in cycle {cycle(shifts_low[0])} with scan_en low")
    if shift_after:
        for n in range(2):
            first = pins.first_edge("core_shift", n, after=rise - 1)
            if first is None:
                problems.append(f"{label}: node {n} never shifted after the release")
            elif cycle(first) != release + 2 + n:
                problems.append(f"{label}: node {n} first shift in cycle {cycle(first)}, expected "
                                f"{release + 2 + n} (release in cycle {release})")
    return problems


def running_release(pins, settle, time):
    """The release of the capture running at time, or None when none runs: from scan_en low until
    SETTLE cycles after it rises."""
    for fall, rise in pins.captures():
        if fall <= time and (rise is None or time < rise + max(1, settle) * CLK_PS):
            return None if rise is None else rise + max(1, settle) * CLK_PS
    return None


def cap_fault_carriers(bench, out, thresholds):
    """Index of the returned packet that carries CAP_FAULT for each threshold (the first trailer after
    it), and a problem when a trailer comes too close to a threshold to tell."""
    times = out.trailer_times(bench)
    carriers = []
    problems = []
    for threshold in thresholds:
        close = [i for i, t in enumerate(times) if t is not None and abs(t - threshold) <= CARRIER_MARGIN * CLK_PS]
        if close:
            problems.append(f"stimulus: returned packet {close[0]} comes within {CARRIER_MARGIN} cycles of the "
                            f"cycle from which CAP_FAULT is due")
        later = [i for i, t in enumerate(times) if t is not None and t > threshold]
        carriers.append(later[0] if later else None)
    return carriers, problems


def mark_cap_fault(bench, carriers):
    """Set CAP_FAULT on the carriers and clear it elsewhere in the expected stream."""
    for index, returned in enumerate(bench.expected):
        status = returned.status | ST_CAP_FAULT if index in carriers else returned.status & ~ST_CAP_FAULT
        returned.status = status
        returned.words[-1] = trailer(returned.words[:-1], status)


def returned_names(bench):
    names = []
    for returned in bench.expected:
        fields = decode_header(returned.words[0])
        names.append({PATTERN: "PATTERN", STATUS: "STATUS"}.get(fields.opcode, f"opcode {fields.opcode}"))
    return names


async def finish(bench, out, thresholds=(), expect_carriers=None, cycles=60, timeout=20000):
    """Wait for the stream to end, place CAP_FAULT by the thresholds and check the returned stream."""
    await bench.quiet(cycles=cycles, timeout=timeout, check=False)
    total = sum(len(p.words) for p in bench.expected)
    assert len(bench.out) == total, f"tail returned {len(bench.out)} words, expected {total}"
    assert out.base + len(out.times) == total, f"{out.base + len(out.times)} returned words timed, {total} returned"
    carriers, problems = cap_fault_carriers(bench, out, thresholds)
    assert not problems, "\n  ".join(problems)
    assert None not in carriers, "no trailer returned after a capture fault"
    if expect_carriers is not None:
        assert carriers == expect_carriers, \
            f"CAP_FAULT due on returned packets {carriers}, the stimulus meant {expect_carriers}"
    out.carriers.update(carriers)
    mark_cap_fault(bench, out.carriers)
    bench.check_returned()
    return carriers


async def hold_next_ack(bench, domain, cycles):
    """Hold the acknowledge of the domain's next handshake for cycles after its request falls. Returns the
    times of the request fall and the acknowledge fall."""
    dut = bench.dut
    controller = bench.clkctl(domain)
    controller.mode.value = MODE_STUCK
    while not (to_int(dut.cap_req) or 0) >> domain & 1:
        await dut.cap_req.value_change
    while (to_int(dut.cap_req) or 0) >> domain & 1:
        await dut.cap_req.value_change
    fell = get_sim_time("ps")
    await Timer((cycles - 1) * CLK_PS, unit="ps")
    await FallingEdge(dut.clk)
    controller.mode.value = MODE_NORMAL
    while (to_int(dut.cap_ack) or 0) >> domain & 1:
        await dut.cap_ack.value_change
    released = get_sim_time("ps")
    await FallingEdge(dut.clk)
    return fell, released


@cocotb.test()
async def test_capture_cycle_table(dut):
    """For SETTLE, WINDOW and pulse counts of 1 to 4 the pins follow the capture cycle table exactly, and
    the first shift after each release comes from the held word."""
    bench, jtag, rng, pins, out, clock = await setup(dut, 71)
    model = bench.model
    settings = [(1, 1, [1, 1, 1, 1]), (3, 5, [2, 2, 2, 2]), (7, 2, [4, 4, 4, 4]), (0, 0, [3, 1, 4, 2]),
                (2, 9, [1, 3, 2, 4]), (5, 3, [4, 2, 3, 1]), (1, 1, [1, 1, 1, 1])]
    problems = []
    for settle, window, pulses in settings:
        await write_capture(jtag, [(*SETTLE, settle), (*WINDOW, window), (*PULSES, pulse_field(pulses))])
        model.domain_pulses = list(pulses)
        start = get_sim_time("ps")
        for _ in range(3):
            bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
        bench.submit(model.random_pattern(rng))
        await bench.quiet(cycles=80, timeout=8000)
        sequences = pins.captures(after=start)
        label = f"SETTLE {settle}, WINDOW {window}, pulses {pulses}"
        if len(sequences) != 3:
            problems.append(f"{label}: {len(sequences)} falls of scan_en for 3 capture patterns")
            continue
        for index, capture in enumerate(sequences):
            problems += table_problems(pins, capture, settle, window, pulses, f"{label}, capture {index}")
        bench.check_cores()
    bench.check_timing()
    assert not problems, "capture cycle table:\n  " + "\n  ".join(problems[:16])


@cocotb.test()
async def test_ack_high_at_next_request(dut):
    """Domain 0 holds its acknowledge 60 cycles after each request falls, longer than one pattern's shifts
    and shorter than RELEASE. The next request to it waits for the synchronized fall, the other domains go
    at 1 + S, scan_en rises WINDOW + 2 cycles after the last acknowledge, and nothing goes dead."""
    bench, jtag, rng, pins, out, clock = await setup(dut, 72)
    model = bench.model
    hold = 60
    start = get_sim_time("ps")
    patterns = 5
    for _ in range(patterns):
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(model.random_pattern(rng))
    bench.submit(model.flush_packet())
    releases = []
    for _ in range(patterns):
        releases.append(await hold_next_ack(bench, 0, hold))
    await finish(bench, out)
    problems = []
    sequences = pins.captures(after=start)
    if len(sequences) != patterns:
        problems.append(f"{len(sequences)} captures for {patterns} capture patterns")
    waited = 0
    for index, (fall, rise) in enumerate(sequences):
        label = f"capture {index}"

        def cycle(time, fall=fall):
            return 1 + cycles_between(fall, time)

        acks = []
        for d in range(NUM_DOMAINS):
            requests = [h for h in pins.handshakes(d, after=fall - 1) if rise is None or h["req"] <= rise]
            if len(requests) != 1:
                problems.append(f"{label}: domain {d} requested {len(requests)} times")
                continue
            hs = requests[0]
            acks.append(hs["ack"])
            # the held acknowledge is low at the pin from cycle low and through the synchronizer two cycles later
            low = cycle(releases[index - 1][1]) if d == 0 and index else -100
            if low + 3 > 2:
                waited += 1
                if not max(2, low + 2) <= cycle(hs["req"]) <= low + 3:
                    problems.append(f"{label}: domain 0 acknowledge low from cycle {low}, request rose in cycle "
                                    f"{cycle(hs['req'])}, expected {max(2, low + 2)} to {low + 3}")
            elif cycle(hs["req"]) != 2:
                problems.append(f"{label}: domain {d} request in cycle {cycle(hs['req'])}, table gives 2")
            if hs["ack"] and cycles_between(hs["req"], hs["ack"]) != controller_latency(1):
                problems.append(f"{label}: domain {d} acknowledged {cycles_between(hs['req'], hs['ack'])} cycles "
                                f"after its request")
            if hs["ack"] and hs["req_fall"] and cycles_between(hs["ack"], hs["req_fall"]) != 3:
                problems.append(f"{label}: domain {d} request fell {cycles_between(hs['ack'], hs['req_fall'])} "
                                f"cycles after its acknowledge rose, expected 3")
        if rise is not None and acks and None not in acks:
            if cycles_between(max(acks), rise) != 3:
                problems.append(f"{label}: scan_en rose {cycles_between(max(acks), rise)} cycles after the last "
                                f"acknowledge, expected WINDOW + 2 = 3")
    if waited < patterns - 2:
        problems.append(f"stimulus: only {waited} requests found the acknowledge still high")
    if pins.edges("sts_cap_fault", 0, after=start):
        problems.append("sts_cap_fault rose")
    assert not problems, "acknowledge left high:\n  " + "\n  ".join(problems[:16])
    value = await jtag.read_seg(SEG_CAP)
    assert (field(value, *DEAD), field(value, TIMED_OUT, 1)) == (0, 0), \
        f"DEAD {field(value, *DEAD):04b}, TIMEOUT {field(value, TIMED_OUT, 1)} after acknowledges within RELEASE"
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_ack_high_past_release(dut):
    """Domain 0 holds its acknowledge 140 cycles after its request falls, past RELEASE (100). The next
    capture skips it and waits for the bound, the domain goes dead RELEASE cycles after its request fell,
    CAP_FAULT comes on the first trailer returned after that capture's release (not on the STATUS that
    returns during it), the stream goes on without the domain, and a capture-segment CLEAR re-enables it."""
    bench, jtag, rng, pins, out, clock = await setup(dut, 73)
    model = bench.model
    release = 100
    start = get_sim_time("ps")
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    model.domain_captures[0] = False
    bench.submit(status_packet(bench))
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(status_packet(bench))
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(model.random_pattern(rng))
    bench.submit(model.flush_packet())
    fell, _ = await hold_next_ack(bench, 0, release + 40)
    await bench.wait_sent()
    await bench.quiet(cycles=60, timeout=20000, check=False)
    sequences = pins.captures(after=start)
    assert len(sequences) == 3, f"{len(sequences)} captures for 3 capture patterns"
    problems = []
    dead = fell + release * CLK_PS
    fault = pins.first_edge("sts_cap_fault", 0, after=start)
    if fault is None or not 0 <= cycles_between(dead, fault) <= 4:
        problems.append(f"sts_cap_fault rose {None if fault is None else cycles_between(fell, fault)} cycles after "
                        f"domain 0's request fell, expected RELEASE ({release}) to RELEASE + 4")
    fall, rise = sequences[1]
    if not fall < dead < rise:
        problems.append("stimulus: domain 0 did not go dead inside the second capture")
    elif not dead <= rise <= dead + 7 * CLK_PS:
        problems.append(f"second capture: scan_en rose {cycles_between(fell, rise)} cycles after domain 0's "
                        f"request fell, expected RELEASE + WINDOW to RELEASE + 7")
    for index, (fall, rise) in enumerate(sequences[1:], 1):
        for d in range(1, NUM_DOMAINS):
            requests = [h for h in pins.handshakes(d, after=fall - 1) if h["req"] <= rise]
            if len(requests) != 1 or cycles_between(fall, requests[0]["req"]) != 1:
                seen = [1 + cycles_between(fall, h["req"]) for h in requests]
                problems.append(f"capture {index}: domain {d} requested in cycles {seen}, table gives cycle 2")
    requests_0 = [h["req"] for h in pins.handshakes(0, after=start)]
    if len(requests_0) != 1:
        problems.append(f"domain 0 requested {len(requests_0)} times; it is dead after the first capture")
    assert not problems, "acknowledge past RELEASE:\n  " + "\n  ".join(problems)

    threshold = running_release(pins, 1, dead)
    # returned packets: CONFIG, MASK, then the first capture PATTERN at index 2
    carriers = await finish(bench, out, [threshold], expect_carriers=[6])
    dut._log.info(f"CAP_FAULT on returned packet {carriers[0]} of {returned_names(bench)}")
    value = await jtag.read_seg(SEG_CAP)
    assert field(value, *DEAD) == 0b0001, f"DEAD reads {field(value, *DEAD):04b}, expected 0001"
    assert to_int(dut.sts_cap_fault) == 1
    bench.check_cores()

    # CLEAR with both request and acknowledge low re-enables the domain at once
    await write_capture(jtag, [(CLEAR_BIT, 1, 1)])
    value = await jtag.read_seg(SEG_CAP)
    assert (field(value, *DEAD), field(value, TIMED_OUT, 1)) == (0, 0), \
        f"after CLEAR: DEAD {field(value, *DEAD):04b}, TIMEOUT {field(value, TIMED_OUT, 1)}"
    await bench.cycles(4)
    assert to_int(dut.sts_cap_fault) == 0, "sts_cap_fault still high after CLEAR"
    model.domain_captures[0] = True
    again = get_sim_time("ps")
    for _ in range(2):
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(model.random_pattern(rng))
    await finish(bench, out)
    problems = []
    for index, capture in enumerate(pins.captures(after=again)):
        problems += table_problems(pins, capture, 1, 1, [1] * NUM_DOMAINS, f"after CLEAR, capture {index}")
    assert not problems, "after CLEAR:\n  " + "\n  ".join(problems)
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_late_ack_after_dead(dut):
    """Domain 2 acknowledges 154 cycles after its request, past TIMEOUT (60) and RELEASE (30). TIMEOUT
    sets at the timeout, the domain goes dead at TIMEOUT + RELEASE and the capture goes on without it,
    and its request stays high until the late acknowledge rises. That acknowledge comes while the next
    capture waits for domain 1, which it does not shorten. CAP_FAULT comes once, on the first trailer
    after the first release. The dead domain gets no request until a capture-segment CLEAR."""
    bench, jtag, rng, pins, out, clock = await setup(dut, 74)
    model = bench.model
    timeout, release, late = 60, 30, 150
    await write_capture(jtag, [(*TIMEOUT, timeout), (*RELEASE, release)])
    set_domain(bench, 2, MODE_NORMAL, delay=late)
    requests_before = bench.counter("d2", "requests")
    start = get_sim_time("ps")
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(status_packet(bench))
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(status_packet(bench))
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(model.random_pattern(rng))
    bench.submit(model.flush_packet())

    # domain 1 answers the second capture 20 cycles after domain 2's late acknowledge
    await FallingEdge(dut.scan_en)
    await RisingEdge(dut.scan_en)
    await FallingEdge(dut.scan_en)
    second_fall = get_sim_time("ps")
    first_request = pins.first_edge("cap_req", 2, after=start)
    late_ack = first_request + controller_latency(1, late) * CLK_PS
    delay = cycles_between(second_fall + CLK_PS, late_ack) + 20 - controller_latency(1)
    assert 0 <= delay and controller_latency(1, delay) < timeout - 4, \
        f"stimulus: domain 1 would need a delay of {delay} cycles"
    await FallingEdge(dut.clk)
    set_domain(bench, 1, MODE_NORMAL, delay=delay)
    await RisingEdge(dut.scan_en)
    set_domain(bench, 1, MODE_NORMAL, delay=0)
    await bench.wait_sent()
    await bench.quiet(cycles=60, timeout=20000, check=False)

    sequences = pins.captures(after=start)
    assert len(sequences) == 3, f"{len(sequences)} captures for 3 capture patterns"
    problems = []
    d2 = pins.handshakes(2, after=start)
    if len(d2) != 1:
        problems.append(f"domain 2 requested {len(d2)} times; it is dead after the first capture")
    hs = d2[0]
    if hs["ack"] is None or cycles_between(hs["req"], hs["ack"]) != controller_latency(1, late):
        problems.append("domain 2's late acknowledge did not come as the controller was set")
    elif hs["req_fall"] is None or cycles_between(hs["ack"], hs["req_fall"]) != 3:
        held = None if hs["req_fall"] is None else cycles_between(hs["req"], hs["req_fall"])
        problems.append(f"domain 2's request fell {held} cycles after it rose; it must stay high until 3 cycles "
                        f"after the late acknowledge")
    if bench.counter("d2", "withdrawn"):
        problems.append("domain 2's request fell before its acknowledge")
    fault = pins.first_edge("sts_cap_fault", 0, after=start)
    if fault is None or not timeout <= cycles_between(hs["req"], fault) <= timeout + 4:
        problems.append(f"sts_cap_fault rose {None if fault is None else cycles_between(hs['req'], fault)} cycles "
                        f"after domain 2's request, expected TIMEOUT ({timeout}) to TIMEOUT + 4")
    fall, rise = sequences[0]
    dead = hs["req"] + (timeout + release) * CLK_PS
    if rise is None or not dead <= rise <= dead + 7 * CLK_PS:
        problems.append(f"first capture: scan_en rose {None if rise is None else cycles_between(hs['req'], rise)} "
                        f"cycles after domain 2's request, expected TIMEOUT + RELEASE + WINDOW to that + 7")
    fall, rise = sequences[1]
    if hs["ack"] is None or not fall < hs["ack"] < rise:
        problems.append("stimulus: domain 2's late acknowledge did not come inside the second capture")
    second = [h for h in pins.handshakes(1, after=fall - 1) if h["req"] <= rise]
    if len(second) == 1 and second[0]["ack"] and second[0]["ack"] < rise:
        if cycles_between(second[0]["ack"], rise) != 3:
            problems.append(f"second capture: scan_en rose {cycles_between(second[0]['ack'], rise)} cycles after "
                            f"domain 1's acknowledge, expected WINDOW + 2 = 3")
    else:
        problems.append("second capture: scan_en rose before domain 1 acknowledged")
    problems += table_problems(pins, sequences[2], 1, 1, [1] * NUM_DOMAINS, "third capture",
                               domains=ALL_DOMAINS & ~(1 << 2), shift_after=False)
    assert not problems, "late acknowledge:\n  " + "\n  ".join(problems)

    threshold = running_release(pins, 1, hs["req"] + timeout * CLK_PS)
    assert threshold == running_release(pins, 1, dead), "stimulus: the timeout and the dead domain in two captures"
    carriers = await finish(bench, out, [threshold], expect_carriers=[4])
    dut._log.info(f"CAP_FAULT on returned packet {carriers[0]} of {returned_names(bench)}")
    value = await jtag.read_seg(SEG_CAP)
    assert (field(value, *DEAD), field(value, TIMED_OUT, 1), field(value, BUSY, 1)) == (0b0100, 1, 0), \
        f"DEAD {field(value, *DEAD):04b}, TIMEOUT {field(value, TIMED_OUT, 1)}, BUSY {field(value, BUSY, 1)}"
    top = await jtag.snapshot()
    assert field(top, TOP_CAP_FAULT, 1) == 1, "top segment CAP_FAULT clear with a dead domain"
    bench.check_cores()

    # CLEAR re-enables domain 2 and clears TIMEOUT
    await write_capture(jtag, [(CLEAR_BIT, 1, 1)])
    value = await jtag.read_seg(SEG_CAP)
    assert (field(value, *DEAD), field(value, TIMED_OUT, 1)) == (0, 0), \
        f"after CLEAR: DEAD {field(value, *DEAD):04b}, TIMEOUT {field(value, TIMED_OUT, 1)}"
    assert to_int(dut.sts_cap_fault) == 0, "sts_cap_fault still high after CLEAR"
    set_domain(bench, 2, MODE_NORMAL, delay=0)
    again = get_sim_time("ps")
    for _ in range(2):
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(model.random_pattern(rng))
    await finish(bench, out)
    problems = []
    for index, capture in enumerate(pins.captures(after=again)):
        problems += table_problems(pins, capture, 1, 1, [1] * NUM_DOMAINS, f"after CLEAR, capture {index}")
    assert bench.counter("d2", "requests") - requests_before == 3, \
        f"domain 2 requested {bench.counter('d2', 'requests') - requests_before} times, expected 1 + 2"
    assert not problems, "after CLEAR:\n  " + "\n  ".join(problems)
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_clear_while_ack_high(dut):
    """Domain 3 keeps its acknowledge high and goes dead RELEASE cycles after its request falls, after the
    release, so CAP_FAULT comes on the first trailer after that event. A CLEAR while the acknowledge is
    still high leaves the domain dead, and it is requested again once the acknowledge falls."""
    bench, jtag, rng, pins, out, clock = await setup(dut, 75)
    model = bench.model
    release = 30
    await write_capture(jtag, [(*RELEASE, release)])
    set_domain(bench, 3, MODE_STUCK)
    start = get_sim_time("ps")
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(status_packet(bench))
    await bench.quiet(cycles=2 * release + 40, check=False)
    bench.submit(status_packet(bench))
    await bench.quiet(check=False)
    problems = []
    d3 = pins.handshakes(3, after=start)
    assert len(d3) == 1 and d3[0]["req_fall"], "domain 3 was not requested once"
    dead = d3[0]["req_fall"] + release * CLK_PS
    fault = pins.first_edge("sts_cap_fault", 0, after=start)
    if fault is None or not 0 <= cycles_between(dead, fault) <= 4:
        problems.append(f"sts_cap_fault rose {None if fault is None else cycles_between(d3[0]['req_fall'], fault)} "
                        f"cycles after domain 3's request fell, expected RELEASE ({release}) to RELEASE + 4")
    assert not problems, "\n  ".join(problems)
    threshold = running_release(pins, 1, dead)
    assert threshold is None, "stimulus: domain 3 went dead inside a capture"
    carriers = await finish(bench, out, [dead], expect_carriers=[4])
    dut._log.info(f"CAP_FAULT on returned packet {carriers[0]} of {returned_names(bench)}")

    # CLEAR with the acknowledge still high: the domain stays dead and gets no request
    await write_capture(jtag, [(CLEAR_BIT, 1, 1)])
    value = await jtag.read_seg(SEG_CAP)
    assert (field(value, *DEAD), field(value, CAP_PENDING, 1)) == (0b1000, 0), \
        f"CLEAR with domain 3's acknowledge high: DEAD {field(value, *DEAD):04b}, " \
        f"PENDING {field(value, CAP_PENDING, 1)}"
    assert to_int(dut.sts_cap_fault) == 1, "sts_cap_fault low with domain 3 dead"
    middle = get_sim_time("ps")
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(model.random_pattern(rng))
    await finish(bench, out)
    problems += table_problems(pins, pins.captures(after=middle)[0], 1, 1, [1] * NUM_DOMAINS,
                               "capture with domain 3 dead", domains=ALL_DOMAINS & ~(1 << 3))

    # the acknowledge falls and the CLEAR takes effect
    await FallingEdge(dut.clk)
    set_domain(bench, 3, MODE_NORMAL)
    await bench.cycles(8)
    value = await jtag.read_seg(SEG_CAP)
    if field(value, *DEAD):
        problems.append(f"DEAD reads {field(value, *DEAD):04b} once domain 3's acknowledge fell after a CLEAR")
    if to_int(dut.sts_cap_fault) != 0:
        problems.append("sts_cap_fault high once the cleared domain's acknowledge fell")
    after = get_sim_time("ps")
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(model.random_pattern(rng))
    await finish(bench, out)
    sequences = pins.captures(after=after)
    if len(sequences) != 1:
        problems.append(f"{len(sequences)} captures for one capture pattern after the acknowledge fell")
    else:
        problems += table_problems(pins, sequences[0], 1, 1, [1] * NUM_DOMAINS, "capture after the acknowledge fell")
    assert not problems, "CLEAR while the acknowledge is high:\n  " + "\n  ".join(problems)
    bench.check_cores()
    bench.check_timing()


def with_flags(words, flags):
    """The same PATTERN payload under other flags."""
    return packet(PATTERN, flags, words[1:-1])


def corrupt(words):
    bad = list(words)
    bad[1] ^= 1 << 3
    return bad


@cocotb.test()
async def test_capture_pattern_bad_crc(dut):
    """A capture-flagged PATTERN whose CRC-16 fails starts no capture and arms no hold. The STATUS behind it
    returns at once, the recovery patterns run, and a bad capture PATTERN at the end of a stream leaves
    scan_en high and the head free for the next one."""
    bench, jtag, rng, pins, out, clock = await setup(dut, 76)
    model = bench.model
    start = get_sim_time("ps")
    first = model.random_pattern(rng, FLAG_CAPTURE)
    second = model.random_pattern(rng, FLAG_CAPTURE)
    lost = model.random_pattern(rng, FLAG_CAPTURE)
    for words in (first, second, corrupt(lost), status_packet(bench),
                  with_flags(first, FLAG_CAPTURE | FLAG_DISCARD), second, lost, status_packet(bench)):
        bench.submit(words)
    bench.submit(model.flush_packet())
    await finish(bench, out)
    captures = pins.captures(after=start)
    assert len(captures) == 5, f"{len(captures)} captures for 5 committed capture patterns and one with a bad CRC"
    problems = []
    for index, capture in enumerate(captures):
        problems += table_problems(pins, capture, 1, 1, [1] * NUM_DOMAINS, f"capture {index}",
                                   shift_after=index != 4)
    assert not problems, "\n  ".join(problems)
    bench.check_cores()

    # a bad capture PATTERN ends the stream: nothing waits for a release
    tail = get_sim_time("ps")
    bench.submit(corrupt(model.random_pattern(rng, FLAG_CAPTURE)))
    await finish(bench, out, cycles=200)
    assert not pins.captures(after=tail), "a capture started for a PATTERN with a bad CRC"
    value = await jtag.read_seg(SEG_HOST)
    assert field(value, HOST_HOLD, 1) == 0, "capture hold armed by a PATTERN with a bad CRC"
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE | FLAG_DISCARD))
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(model.flush_packet())
    await finish(bench, out)
    assert len(pins.captures(after=tail)) == 2, "the stream did not go on after a capture PATTERN with a bad CRC"
    bench.check_cores()
    bench.check_timing()


def capture_value(jtag, settle, window, pulses, domains=ALL_DOMAINS):
    """The capture segment's write fields with new SETTLE, WINDOW, PULSES and DOMAIN_EN."""
    value = jtag.shadow[SEG_CAP]
    for (lsb, width), number in ((SETTLE, settle), (WINDOW, window), (PULSES, pulse_field(pulses)),
                                 (DOMAIN_EN, domains)):
        value = set_field(value, lsb, width, number)
    return value


def capture_fields(value):
    return (field(value, *SETTLE), field(value, *WINDOW), field(value, *PULSES), field(value, *DOMAIN_EN))


async def wait_request_fall(dut, domain):
    while not (to_int(dut.cap_req) or 0) >> domain & 1:
        await dut.cap_req.value_change
    while (to_int(dut.cap_req) or 0) >> domain & 1:
        await dut.cap_req.value_change
    return get_sim_time("ps")


async def release_ack(bench, domain):
    """Let a held acknowledge fall; returns the time it fell at the pin."""
    dut = bench.dut
    await FallingEdge(dut.clk)
    bench.clkctl(domain).mode.value = MODE_NORMAL
    while (to_int(dut.cap_ack) or 0) >> domain & 1:
        await dut.cap_ack.value_change
    return get_sim_time("ps")


async def pending_problems(jtag, written_fields, label="while the update waits"):
    """PENDING through SNAPSHOT and the capture segment, BUSY, and the field values last written, while an
    update waits with no sequence running. The read shifts the shadow back in, which is the last write."""
    problems = []
    top = await jtag.snapshot()
    seen = await jtag.read_seg(SEG_CAP)
    if field(top, TOP_PENDING, 1) != 1:
        problems.append(f"{label}: top segment PENDING reads 0")
    if (field(seen, CAP_PENDING, 1), field(seen, BUSY, 1)) != (1, 0):
        problems.append(f"{label}: capture segment PENDING {field(seen, CAP_PENDING, 1)}, BUSY {field(seen, BUSY, 1)} "
                        f"with no sequence running, expected 1 and 0")
    if capture_fields(seen) != written_fields:
        problems.append(f"{label}: SETTLE, WINDOW, PULSES, DOMAIN_EN read {capture_fields(seen)}, expected the "
                        f"last written {written_fields}")
    return problems


async def applied_problems(jtag, new_fields):
    after = await jtag.read_seg(SEG_CAP)
    if capture_fields(after) + (field(after, CAP_PENDING, 1),) != new_fields + (0,):
        return [f"after the update SETTLE, WINDOW, PULSES, DOMAIN_EN, PENDING read "
                f"{capture_fields(after) + (field(after, CAP_PENDING, 1),)}"]
    return []


OLD_FIELDS = (1, 1, 0, ALL_DOMAINS)


async def update_behind_handshake(dut, seed, status_first):
    """A capture-segment update shifted in when no packet is in flight but domain 0's acknowledge is still
    held from the last capture: PENDING reads 1, BUSY 0 and the fields the values just written, the head
    takes no packet, and the update is applied whole only after the acknowledge falls. Every later capture
    runs on all the new fields."""
    bench, jtag, rng, pins, out, clock = await setup(dut, seed)
    model = bench.model
    release = 4000
    await write_capture(jtag, [(*RELEASE, release)])
    new_settle, new_window, new_pulses, new_domains = 4, 3, [2, 4, 1, 3], 0b0111
    bench.clkctl(0).mode.value = MODE_STUCK
    start = get_sim_time("ps")
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(model.random_pattern(rng))
    held_from = await wait_request_fall(dut, 0)
    await bench.quiet(cycles=30, check=False)

    await jtag.segnet({SEG_CAP: capture_value(jtag, new_settle, new_window, new_pulses, new_domains)})
    updated = get_sim_time("ps")
    await jtag.idle(8)
    arrived = get_sim_time("ps")
    problems = []
    if field(await jtag.snapshot(), TOP_PENDING, 1) != 1:
        problems.append("top segment PENDING reads 0 before the packets are offered")
    taken = len(bench.accepted)
    model.domain_pulses = list(new_pulses)
    first = status_packet(bench) if status_first else model.random_pattern(rng, FLAG_CAPTURE)
    bench.submit(first)
    for _ in range(2):
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    if status_first:
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(status_packet(bench))
    bench.submit(model.random_pattern(rng))
    bench.submit(model.flush_packet())
    problems += await pending_problems(jtag, (new_settle, new_window, pulse_field(new_pulses), new_domains))
    if len(bench.accepted) != taken:
        problems.append(f"the head took {len(bench.accepted) - taken} words of the {len(first)}-word "
                        f"{'STATUS' if status_first else 'PATTERN'} offered first while the update waited")
    if not (to_int(dut.cap_ack) or 0) & 1:
        problems.append("stimulus: domain 0's acknowledge is no longer held")

    ack_low = await release_ack(bench, 0)
    await finish(bench, out, timeout=40000)
    if cycles_between(held_from, ack_low) >= release:
        problems.append("stimulus: the acknowledge was held past RELEASE")
    low_cycle = clock.pad_cycle(ack_low)
    resumed = next(cycle for cycle in bench.accepted[taken:] if cycle > low_cycle - 60)
    dut._log.info(f"update shifted in by pad cycle {clock.pad_cycle(updated)}, crossed by {clock.pad_cycle(arrived)}; "
                  f"acknowledge low from {low_cycle}; next words taken in {bench.accepted[taken:taken + 6]}")
    if not low_cycle + 2 <= resumed <= low_cycle + 60:
        problems.append(f"the head took its next word {resumed - low_cycle} cycles after domain 0's acknowledge "
                        f"fell, expected 2 to 60")
    problems += await applied_problems(jtag, (new_settle, new_window, pulse_field(new_pulses), new_domains))
    sequences = pins.captures(after=start)
    if len(sequences) != 4:
        problems.append(f"{len(sequences)} captures for 4 capture patterns")
    else:
        for index, capture in enumerate(sequences[1:]):
            problems += table_problems(pins, capture, new_settle, new_window, new_pulses,
                                       f"capture {index} after the update", domains=new_domains)
    assert not problems, "capture update behind a handshake:\n  " + "\n  ".join(problems)
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_update_waits_for_handshake(dut):
    """The update behind an open handshake, with a capture PATTERN queued next."""
    await update_behind_handshake(dut, 79, status_first=False)


@cocotb.test()
async def test_update_waits_for_handshake_status(dut):
    """The update behind an open handshake, with a STATUS queued next: it too waits for the update."""
    await update_behind_handshake(dut, 80, status_first=True)


@cocotb.test()
async def test_update_withdrawn(dut):
    """A capture update that changes every field waits behind a capture PATTERN cut short on the pads, and
    the fields read back its values with PENDING set. A second update writes back the values in effect:
    the fields read them at once, PENDING stays set until the packet ends, a read-back scan in between
    changes nothing, and every capture runs on the old fields."""
    bench, jtag, rng, pins, out, clock = await setup(dut, 82)
    model = bench.model
    start = get_sim_time("ps")
    words = model.random_pattern(rng, FLAG_CAPTURE)
    bench.submit(words[:3])
    await bench.cycles(40)
    new_pulses = [2, 4, 1, 3]
    await jtag.segnet({SEG_CAP: capture_value(jtag, 4, 3, new_pulses, 0b0111)})
    await jtag.idle(8)
    problems = await pending_problems(jtag, (4, 3, pulse_field(new_pulses), 0b0111), "after the first update")
    await jtag.segnet({SEG_CAP: capture_value(jtag, 1, 1, [1] * NUM_DOMAINS)})
    await jtag.idle(8)
    problems += await pending_problems(jtag, OLD_FIELDS, "after the update that writes back the fields in effect")
    problems += await pending_problems(jtag, OLD_FIELDS, "after a read-back scan")

    bench.submit(words[3:])
    for _ in range(2):
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(model.random_pattern(rng))
    await finish(bench, out)
    problems += await applied_problems(jtag, OLD_FIELDS)
    sequences = pins.captures(after=start)
    if len(sequences) != 3:
        problems.append(f"{len(sequences)} captures for 3 capture patterns")
    else:
        # the pads stop behind the cut PATTERN until the second update is applied, so the shifts after the
        # first release wait for the next packet
        for index, capture in enumerate(sequences):
            problems += table_problems(pins, capture, 1, 1, [1] * NUM_DOMAINS, f"capture {index}",
                                       shift_after=index > 0)
    assert not problems, "withdrawn capture update:\n  " + "\n  ".join(problems)
    bench.check_cores()
    bench.check_timing()


def packet_spans(bench, lengths):
    """(first, last) accept cycle of each packet of a stream submitted whole at the end of the pad log."""
    accepted = bench.accepted[:]
    position = len(accepted) - sum(lengths)
    spans = []
    for length in lengths:
        spans.append((accepted[position], accepted[position + length - 1]))
        position += length
    return spans


@cocotb.test()
async def test_update_behind_stream(dut):
    """The same update shifted in while plain PATTERNs stream, with domain 0's acknowledge held from the
    capture before them: the head takes the rest of the packet in flight, stops at its trailer, and takes
    the next packet only once the acknowledge has fallen and the update is in."""
    bench, jtag, rng, pins, out, clock = await setup(dut, 77)
    model = bench.model
    release = 4000
    await write_capture(jtag, [(*RELEASE, release)])
    new_settle, new_window, new_pulses, new_domains = 4, 3, [2, 4, 1, 3], 0b0111
    lengths = []

    def send(words):
        bench.submit(words)
        lengths.append(len(words))

    bench.clkctl(0).mode.value = MODE_STUCK
    start = get_sim_time("ps")
    send(model.random_pattern(rng, FLAG_CAPTURE))
    for _ in range(60):
        send(model.random_pattern(rng))
    send(status_packet(bench))
    model.domain_pulses = list(new_pulses)
    for _ in range(3):
        send(model.random_pattern(rng, FLAG_CAPTURE))
    send(model.random_pattern(rng))
    send(model.flush_packet())
    held_from = await wait_request_fall(dut, 0)

    await jtag.segnet({SEG_CAP: capture_value(jtag, new_settle, new_window, new_pulses, new_domains)})
    updated = get_sim_time("ps")
    await jtag.idle(8)
    arrived = get_sim_time("ps")
    problems = []
    if not bench.queue:
        problems.append("stimulus: the stream had ended when the update was shifted in")
    problems += await pending_problems(jtag, (new_settle, new_window, pulse_field(new_pulses), new_domains))
    await bench.cycles(40)
    if not (to_int(dut.cap_ack) or 0) & 1:
        problems.append("stimulus: domain 0's acknowledge is no longer held")
    if not bench.queue:
        problems.append("stimulus: the pads ran dry before the acknowledge was released")
    ack_low = await release_ack(bench, 0)
    await finish(bench, out, timeout=40000)
    if cycles_between(held_from, ack_low) >= release:
        problems.append("stimulus: the acknowledge was held past RELEASE")

    # the packet in flight when the update arrived is taken whole, the next one only after the fall
    spans = packet_spans(bench, lengths)
    update_cycle, arrived_cycle, low_cycle = (clock.pad_cycle(t) for t in (updated, arrived, ack_low))
    inflight = [i for i, (first, last) in enumerate(spans) if first <= arrived_cycle and last >= update_cycle]
    boundary = [i for i, (first, last) in enumerate(spans) if update_cycle <= last < arrived_cycle]
    stop = inflight[-1] if inflight else boundary[0] if boundary else None
    dut._log.info(f"update shifted in by pad cycle {update_cycle}, crossed by {arrived_cycle}; packets "
                  f"{[(i, spans[i]) for i in range(max(0, (stop or 0) - 1), min(len(spans), (stop or 0) + 3))]}; "
                  f"acknowledge low from {low_cycle}")
    if stop is None:
        problems.append("stimulus: no packet in flight when the update arrived")
    else:
        # the pause is the longest gap between words taken after the update
        accepted = bench.accepted[:]
        base = len(accepted) - sum(lengths)
        gap, word = max((accepted[i + 1] - accepted[i], i) for i in range(base, len(accepted) - 1)
                        if accepted[i + 1] > update_cycle)
        ends = list(itertools.accumulate(lengths))
        packet = next(i for i, end in enumerate(ends) if word - base < end)
        offset = word - base - (ends[packet] - lengths[packet])
        dut._log.info(f"head paused {gap} cycles after word {offset} of packet {packet} ({lengths[packet]} words)")
        # a trailer taken while the update crossed may already count as the boundary
        if offset != lengths[packet] - 1:
            problems.append(f"the head paused {gap} cycles inside packet {packet}, after its word {offset} of "
                            f"{lengths[packet]}, with its trailer still on the pads")
        elif packet not in {stop} | set(boundary):
            problems.append(f"the head paused after packet {packet}, expected after packet {stop}, the one in "
                            f"flight when the update arrived")
        resumed = accepted[word + 1]
        if not low_cycle + 2 <= resumed <= low_cycle + 60:
            problems.append(f"the head took its next word {resumed - low_cycle} cycles after domain 0's "
                            f"acknowledge fell, expected 2 to 60")
    problems += await applied_problems(jtag, (new_settle, new_window, pulse_field(new_pulses), new_domains))
    sequences = pins.captures(after=start)
    if len(sequences) != 4:
        problems.append(f"{len(sequences)} captures for 4 capture patterns")
    else:
        for index, capture in enumerate(sequences[1:]):
            problems += table_problems(pins, capture, new_settle, new_window, new_pulses,
                                       f"capture {index} after the update", domains=new_domains)
    assert not problems, "capture update behind a running stream:\n  " + "\n  ".join(problems)
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_update_mid_capture_pattern(dut):
    """A capture-segment update arrives while a long capture PATTERN is in flight: that PATTERN's capture
    still runs on the old fields, and every capture from the next PATTERN on runs on all the new ones."""
    bench, jtag, rng, pins, out, clock = await setup(dut, 78, shifts=120)
    model = bench.model
    old_pulses = [1] * NUM_DOMAINS
    new_settle, new_window, new_pulses = 3, 2, [2, 3, 4, 1]
    packets = [model.random_pattern(rng, FLAG_CAPTURE) for _ in range(8)]
    start = get_sim_time("ps")
    for words in packets:
        bench.submit(words, model=False)
    await bench.cycles(700)
    await jtag.segnet({SEG_CAP: capture_value(jtag, new_settle, new_window, new_pulses)})
    updated = get_sim_time("ps")
    await jtag.idle(8)
    arrived = get_sim_time("ps")
    await bench.quiet(cycles=60, timeout=40000, check=False)

    spans = packet_spans(bench, [len(words) for words in packets])
    update_cycle, arrived_cycle = clock.pad_cycle(updated), clock.pad_cycle(arrived)
    inflight = [i for i, (first, last) in enumerate(spans) if first <= update_cycle and last >= arrived_cycle]
    assert len(inflight) == 1, f"stimulus: packets {inflight} span the update's crossing ({update_cycle} to " \
                               f"{arrived_cycle}), accept spans {spans}"
    stop = inflight[0]
    sequences = pins.captures(after=start)
    assert len(sequences) == len(packets), f"{len(sequences)} captures for {len(packets)} capture patterns"
    used = pulses_per_capture(pins, sequences)
    dut._log.info(f"update in flight with packet {stop}; pulses per capture {used}")
    problems = []
    mixed = [i for i, counts in enumerate(used) if counts not in (old_pulses, new_pulses)]
    if mixed:
        problems.append(f"captures {mixed} used pulse counts {[used[i] for i in mixed]}, neither all old nor all new")
    switch = next((i for i, counts in enumerate(used) if counts == new_pulses), len(used))
    if any(counts != new_pulses for counts in used[switch:]):
        problems.append("an old capture came after a new one")
    if switch != stop + 1:
        problems.append(f"the first capture on the new fields is that of packet {switch}; the update arrived while "
                        f"packet {stop} was in flight, so its capture must still use the old fields")
    for index, capture in enumerate(sequences):
        if index < switch:
            problems += table_problems(pins, capture, 1, 1, old_pulses, f"capture {index}", shift_after=False)
        else:
            problems += table_problems(pins, capture, new_settle, new_window, new_pulses, f"capture {index}",
                                       shift_after=False)
    for index, words in enumerate(packets):
        model.domain_pulses = list(new_pulses if index >= switch else old_pulses)
        bench.expected += model.feed(words)
    await finish(bench, out, timeout=40000)
    assert not problems, "capture update during a capture PATTERN:\n  " + "\n  ".join(problems)
    bench.check_cores()
    bench.check_timing()


def pulses_per_capture(pins, sequences):
    used = []
    for fall, rise in sequences:
        counts = []
        for d in range(NUM_DOMAINS):
            requests = [h for h in pins.handshakes(d, after=fall - 1) if rise is None or h["req"] <= rise]
            counts.append(requests[0]["pulses"] if len(requests) == 1 else None)
        used.append(counts)
    return used


@cocotb.test()
async def test_update_mid_capture_pattern_behind_handshake(dut):
    """As above, with domain 0's acknowledge held from the capture before: the update arrives while a
    capture PATTERN is in flight whose capture then waits for the acknowledge to fall. That capture still
    runs on the old fields, and the update goes in only after it."""
    bench, jtag, rng, pins, out, clock = await setup(dut, 81, shifts=120)
    model = bench.model
    await write_capture(jtag, [(*RELEASE, 4000)])
    old_pulses = [1] * NUM_DOMAINS
    new_settle, new_window, new_pulses = 3, 2, [2, 3, 4, 1]
    packets = [model.random_pattern(rng, FLAG_CAPTURE) for _ in range(5)]
    start = get_sim_time("ps")
    for words in packets:
        bench.submit(words, model=False)

    async def hold_from_second():
        # capture 0 finishes its handshake; the acknowledge of capture 1 stays high
        await wait_request_fall(dut, 0)
        while (to_int(dut.cap_ack) or 0) & 1:
            await dut.cap_ack.value_change
        await FallingEdge(dut.clk)
        bench.clkctl(0).mode.value = MODE_STUCK

    holder = cocotb.start_soon(hold_from_second())
    await bench.cycles(200)
    await jtag.segnet({SEG_CAP: capture_value(jtag, new_settle, new_window, new_pulses)})
    updated = get_sim_time("ps")
    await jtag.idle(8)
    arrived = get_sim_time("ps")
    await holder
    # the capture of the PATTERN in flight waits for domain 0
    while len(pins.captures(after=start)) < 3:
        await FallingEdge(dut.scan_en)
    await bench.cycles(200)
    problems = []
    if to_int(dut.scan_en) != 0:
        problems.append("stimulus: no capture waits for domain 0's held acknowledge")
    ack_low = await release_ack(bench, 0)
    await bench.quiet(cycles=60, timeout=40000, check=False)

    spans = packet_spans(bench, [len(words) for words in packets])
    update_cycle, arrived_cycle = clock.pad_cycle(updated), clock.pad_cycle(arrived)
    inflight = [i for i, (first, last) in enumerate(spans) if first <= update_cycle and last >= arrived_cycle]
    assert inflight == [2], f"stimulus: packets {inflight} span the update's crossing ({update_cycle} to " \
                            f"{arrived_cycle}), accept spans {spans}"
    sequences = pins.captures(after=start)
    assert len(sequences) == len(packets), f"{len(sequences)} captures for {len(packets)} capture patterns"
    used = pulses_per_capture(pins, sequences)
    dut._log.info(f"update shifted in by pad cycle {update_cycle}, crossed by {arrived_cycle}; packet accept spans "
                  f"{spans}; acknowledge low from {clock.pad_cycle(ack_low)}; pulses per capture {used}")
    if used[:3] != [old_pulses] * 3 or used[3:] != [new_pulses] * 2:
        problems.append(f"pulses per capture {used}; the update arrived while packet 2 was in flight, so captures "
                        f"0 to 2 must use the old fields and 3 and 4 the new")
    switch = next((i for i, counts in enumerate(used) if counts == new_pulses), len(used))
    for index, words in enumerate(packets):
        model.domain_pulses = list(new_pulses if index >= switch else old_pulses)
        bench.expected += model.feed(words)
    await finish(bench, out, timeout=40000)
    assert not problems, "capture update during a capture PATTERN behind a handshake:\n  " + "\n  ".join(problems)
    bench.check_cores()
    bench.check_timing()


@pytest.mark.parametrize("num_nodes", [2])
def test_scan_capture_edges(num_nodes):
    run_cocotb("test_scan_capture_edges", f"tb_n{num_nodes}", num_nodes=num_nodes,
               testcase=cocotb_tests(globals()))
