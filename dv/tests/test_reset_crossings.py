# One reset domain alone at the AXI port and the TAP crossing, in mid-traffic and in the first cycles after
import math
from collections import deque

import cocotb
import pytest
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb_tools.runner import get_results

import fr_axi
import fr_runner
from fr_axi import CLK_PS, RESP_NAMES, Status
from fr_jtag import FrJtag, chain_layout, field, reset_write_fields, set_field
from model import fr_axi_model as am
from model.fr_scan_model import FLAG_CAPTURE, PATTERN, WORD_MASK, packet
from test_axi_access import InField, PortReset, write_fields_of
from test_lbist_run import lbist_configs
from test_mem_top import fault_map, mm, run_top

NUM_NODES = 2
TCK_NS = 20

# top and host segment bits
TOP_UPD_COUNT = (4, 4)
TOP_CLK_RESET_SEEN = 8
TOP_REPAIR_DONE = 9
TOP_MBIST_DONE = 11
TOP_MBIST_FAIL = 12
TOP_UNREPAIRABLE = 13
TOP_FUSE_FLAG = 16
TOP_UNCONFIGURED = 19
TOP_REFUSED = 21
HOST_KEEP = 3
HOST_DROP_UNCONFIGURED = (40, 8)
HOST_UNCONFIGURED = 57
HOST_KEEP_ACTIVE = 61

# what a Capture-DR reads while the clk side is in reset
TOP_RESET_VIEW = 1 << TOP_CLK_RESET_SEEN | 1 << TOP_UNCONFIGURED
HOST_RESET_VIEW = 1 << HOST_UNCONFIGURED

LBIST_FIELDS = (1 << 114) - 4
FIRST_AXI_EDGE = 5


def finish(problems):
    for line in problems:
        print(line)
    assert not problems, f"{len(problems)} mismatches, first: {problems[0]}"


# stimulus

def config_words(bench, count):
    """count CONFIG packets of random normal-mode nodes, which the head returns whole."""
    rng = bench.rng
    words = []
    for _ in range(count):
        configs = lbist_configs(rng, NUM_NODES, [rng.randint(1, 16) for _ in range(NUM_NODES)], range(NUM_NODES))
        words += bench.scan.model.config_packet(configs)
    return words


def pattern_words(bench, count):
    """count PATTERNs, half of them with a capture, and a FLUSH, on the geometry the model holds."""
    model, rng = bench.scan.model, bench.rng
    words = []
    for _ in range(count):
        words += model.random_pattern(rng, FLAG_CAPTURE if rng.random() < 0.5 else 0)
    return words + model.flush_packet()


def cap_value(rng):
    """Capture fields with every word changed at random, SETTLE and WINDOW nonzero and no action bit."""
    value = rng.getrandbits(52)
    value = set_field(value, 0, 8, rng.randint(1, 255))
    return set_field(value, 8, 8, rng.randint(1, 255))


def lbist_fields(rng):
    """LBIST write fields with PATTERNS and SEED nonzero and neither action bit."""
    return (rng.getrandbits(112) << 2 | 1 << 2 | 1 << 18) & LBIST_FIELDS


def kept_problems(label, expected, seen):
    """Words read from PKT_OUT against the model's returned packets, unknown bits aside."""
    words = [(word, mask) for entry in expected for word, mask in zip(entry.words, entry.unknown)]
    problems = [f"{label}: PKT_OUT word {i} {seen[i]:08x}, model {word:08x} (unknown {mask:08x})"
                for i, (word, mask) in enumerate(words[:len(seen)]) if (seen[i] ^ word) & ~mask & WORD_MASK]
    if len(seen) != len(words):
        problems.append(f"{label}: {len(seen)} PKT_OUT words, model {len(words)}")
    return problems[:6]


# waits and resets

async def logged(axi, condition, limit=20000):
    """Return just after the falling clk edge at which the bench's monitor has logged what condition asks
    for, so the handshake itself comes on the next rising edge."""
    end = axi.cycle + limit
    while not condition():
        assert axi.cycle < end, "testbench: the awaited handshake never came"
        await FallingEdge(axi.clk)
        await Timer(1, unit="ps")


async def issue(axi, start):
    """Start a burst; returns its task and, once the bench holds it, its record."""
    issued = len(axi.bursts)
    task = cocotb.start_soon(start())
    while len(axi.bursts) <= issued:
        await Timer(CLK_PS // 4, unit="ps")
    return task, axi.bursts[issued]


async def edges(clk, count):
    for _ in range(count):
        await RisingEdge(clk)


async def first_access(axi, offset, label, problems):
    """A read offered as axi_rst_n rises, with axi_en high throughout, taken on the fifth edge after it."""
    record = await axi.read(offset)
    taken = record.address_cycle + 1 - axi.release_cycle
    if taken != FIRST_AXI_EDGE:
        problems.append(f"{label}: first address after axi_rst_n taken on edge {taken} after its rise, expected "
                        f"{FIRST_AXI_EDGE}")
    if record.lost or record.resps != [am.OKAY]:
        problems.append(f"{label}: first read after axi_rst_n answered {record.resps}")
        return 0
    return record.words[0]


async def fall_at(delay_ns, action):
    await Timer(round(delay_ns * 1000), unit="ps")
    action()


def reset_released(bench, jtag=None):
    """rst_n rises now; the bench models restart."""
    bench.scan.reset_released()
    bench.model.clk_reset()
    if jtag is not None:
        jtag.after_clk_reset()


# rst_n at the port

def read_problems(record, old, fall, phase, label):
    """A read burst accepted before the port saw rst_n: a beat fetched before the first edge after the fall
    returns the old word with OKAY and a later one zero with SLVERR. When rst_n falls just before that edge,
    the beat fetched on it may fall on either side."""
    problems = fr_axi.reset_read_problems(record, [old] * record.length, fall + 1, either=phase == "before rise",
                                          label=label)
    if problems:
        near = [f"{beat.cycle - fall}:{'old' if beat.data == old else hex(beat.data)}/{RESP_NAMES[beat.resp]}"
                for beat in record.beats if -3 <= beat.cycle - fall <= 8]
        problems.append(f"{label}: beats by cycle from the fall {' '.join(near)}")
    return problems


def write_problems(record, fall, label):
    """A write burst accepted before the port saw rst_n takes every beat, and answers SLVERR when any beat
    came once the port saw the reset."""
    problems = []
    if record.lost or len(record.w_cycles) != record.length:
        problems.append(f"{label}: write burst of {record.length} beats: {len(record.w_cycles)} taken, "
                        f"response {record.resp}")
    elif any(cycle >= fall + 2 for cycle in record.w_cycles) and record.resp != am.SLVERR:
        problems.append(f"{label}: write burst with beats after the port saw rst_n answered {record.resp}")
    return problems


def address_problems(bursts, fall, rise, label):
    """No address is taken from the second edge after the fall until the third cycle after the synchronized
    release, which the monitor logs as rise + 4."""
    return [f"{label}: {'write' if burst.write else 'read'} at {burst.address:#05x} taken at cycle "
            f"{burst.address_cycle - fall} from the fall, the release at {rise - fall}"
            for burst in bursts if burst.address_cycle is not None and fall + 2 <= burst.address_cycle < rise + 4]


async def rst_fall(bench, phase):
    """rst_n falls at one of three points of a clk cycle; returns the cycle count then."""
    dut = bench.dut
    if phase == "after rise":
        await RisingEdge(dut.clk)
        await Timer(100, unit="ps")
    elif phase == "at fall":
        await FallingEdge(dut.clk)
    else:
        await RisingEdge(dut.clk)
        await Timer(CLK_PS - 150, unit="ps")
    bench.scan.assert_reset()
    return bench.cycle


async def rst_rise(bench):
    """rst_n rises on a falling clk edge; returns the cycle count then."""
    await FallingEdge(bench.dut.clk)
    rise = bench.cycle
    reset_released(bench)
    return rise


@cocotb.test()
async def test_axi_rst_in_pkt_out_read(dut):
    """axi_rst_n alone in a PKT_OUT INCR read with KEEP 1, falling at several points of the burst: the kept
    words come back in order, less the words of the beats fetched and not delivered, as many as the fetch
    timing allows and at most four. OUT_HELD agrees, and a KEEP stream longer than PKT_OUT then returns every
    word as the model does."""
    bench = InField(dut, 51)
    await bench.start()
    axi, model, rng = bench.axi, bench.model, bench.rng
    resets = PortReset(axi)
    problems = []
    await bench.set_source(1, keep=1)

    # the fall: offset edges after the address or after beat 2 or 5, under no stalls and half stalls
    trials = [(beats, offset, stalls) for stalls in (0.0, 0.5) for beats, offset in
              ((0, 0), (0, 1), (0, 2), (0, 3), (2, 0), (2, 1), (5, 0), (5, 2))]
    lost_words = 0
    lost_counts = []
    for number, (beats, offset, stalls) in enumerate(trials):
        label = f"trial {number} (fall {offset} edges after {'beat ' + str(beats) if beats else 'AR'}, " \
                f"RREADY stalls {stalls})"
        await bench.send_packets(config_words(bench, 7))
        kept = list(model.kept)
        await axi.wait_status(lambda s: s.out_held == len(kept), what="OUT_HELD after the fill")
        axi.stalls(rng, read=stalls)
        task, record = await issue(axi, lambda: axi.read(am.PKT_OUT, len(kept), arid=number % 16))
        if beats:
            await logged(axi, lambda: len(record.beats) >= beats)
        else:
            await logged(axi, lambda: record.address_cycle is not None)
        await edges(dut.clk, offset)
        high = await resets.pulse(rng.randint(3, 6))
        await task
        axi.stalls(rng)
        status = Status.decode(await first_access(axi, am.STATUS, label, problems))
        delivered = len(record.beats)
        fewest, most = fr_axi.lost_bounds(record, resets.falls[-1])
        lost = len(kept) - delivered - status.out_held
        if high or not record.lost:
            problems.append(f"{label}: outputs high {sorted(high)}, burst {'cut' if record.lost else 'answered'}")
        if record.words != kept[:delivered] or any(r != am.OKAY for r in record.resps):
            problems.append(f"{label}: beats before the fall differ from the kept words")
        if not fewest <= lost <= most:
            problems.append(f"{label}: {delivered} read and {status.out_held} held of {len(kept)} kept words, "
                            f"{fewest} to {most} beats fetched and not delivered")
            await axi.drain(status.out_held)
        else:
            rest = await axi.drain(status.out_held)
            if rest != kept[delivered + lost:]:
                problems.append(f"{label}: PKT_OUT after the reset reads {len(rest)} words that are not the kept "
                                f"words from {delivered + lost} on")
        lost_words += max(lost, 0)
        lost_counts.append(lost)
        model.kept.clear()
        if status.in_free != am.IN_DEPTH or not status.source or not status.keep:
            problems.append(f"{label}: STATUS after the reset {status}")
        await bench.check_status(f"{label}: ")
    dut._log.info(f"{lost_words} words lost in {len(trials)} trials, by trial {lost_counts}")

    # the credit is right: a stream four times PKT_OUT, read late and with stalls
    configs = lbist_configs(rng, NUM_NODES, [rng.randint(4, 12) for _ in range(NUM_NODES)], range(NUM_NODES))
    await bench.configure(configs)
    seen = await axi.drain(model.out_held)
    if seen != list(model.kept):
        problems.append("PKT_OUT after the CONFIG and MASK differs from the model")
    model.kept.clear()
    words = pattern_words(bench, 24)
    returned = bench.scan.model.feed(words)
    bench.scan.expected += returned
    total = sum(len(entry.words) for entry in returned)
    if total < 4 * am.RET_DEPTH:
        problems.append(f"stimulus: the stream returns {total} words")
    writer = cocotb.start_soon(axi.send(words, chunk=64))
    await axi.cycles(400)
    axi.stalls(rng, read=0.5)
    seen = await axi.drain(total)
    axi.stalls(rng)
    resps = await writer
    problems += kept_problems("stream after the resets", returned, seen)
    if any(resp != am.OKAY for resp in resps):
        problems.append(f"stream after the resets: PKT_IN answered {resps}")
    for first in range(0, len(words), 64):
        model.write_burst(am.PKT_IN, words[first:first + 64])
    model.take_all()
    await bench.scan.wait_returned()
    await bench.check_status("after the stream: ")
    finish(problems + axi.violations)


@cocotb.test()
async def test_axi_rst_in_pkt_in_burst(dut):
    """axi_rst_n alone in a PKT_IN burst, with the head taking words and with the head held by a full
    PKT_OUT: every word a W beat took reaches the head, but for the one waiting in the W register while the
    queue stays full, STATUS agrees with the queues, IN_TAKEN tells where to resume, and the resent rest
    completes the packets as the model returns them."""
    bench = InField(dut, 52)
    await bench.start()
    axi, model, scan, rng = bench.axi, bench.model, bench.scan, bench.rng
    resets = PortReset(axi)
    problems = []
    await bench.set_source(1)
    configs = lbist_configs(rng, NUM_NODES, [rng.randint(4, 12) for _ in range(NUM_NODES)], range(NUM_NODES))
    await bench.configure(configs)

    async def resume(label, words, base, accepted, dropped=(0, 1)):
        """IN_TAKEN once the queue is empty, against the beats taken less those dropped from the W register;
        then the rest is sent again."""
        await axi.wait_status(lambda s: s.in_free == am.IN_DEPTH, what=f"{label}: PKT_IN queue empty")
        taken = (await axi.in_taken() - base) % am.IN_TAKEN_MOD
        if accepted - taken not in dropped:
            problems.append(f"{label}: IN_TAKEN grew by {taken}, {accepted} W beats were taken")
        record = await axi.pkt_in(words[taken:]) if taken < len(words) else None
        if record is not None and (record.lost or record.resp != am.OKAY):
            problems.append(f"{label}: resent words answered {record.resp}")
        model.in_taken = (base + len(words)) % am.IN_TAKEN_MOD

    # the head takes words: the fall offset edges after the address or a W beat
    trials = [(beats, offset, stalls) for stalls in (0.0, 0.5) for beats, offset in
              ((0, 0), (0, 2), (1, 0), (1, 1), (6, 0), (6, 3), (20, 1))]
    for number, (beats, offset, stalls) in enumerate(trials):
        label = f"trial {number} (fall {offset} edges after {'W beat ' + str(beats) if beats else 'AW'}, " \
                f"WVALID stalls {stalls})"
        words = pattern_words(bench, 3)
        base = model.in_taken
        axi.stalls(rng, write=stalls)
        task, record = await issue(axi, lambda: axi.pkt_in(words, awid=number % 16))
        if beats:
            await logged(axi, lambda: len(record.w_cycles) >= beats)
        else:
            await logged(axi, lambda: record.address_cycle is not None)
        await edges(dut.clk, offset)
        high = await resets.pulse(rng.randint(3, 6))
        await task
        axi.stalls(rng)
        await first_access(axi, am.IN_TAKEN, label, problems)
        if high or not record.lost:
            problems.append(f"{label}: outputs high {sorted(high)}, burst {'cut' if record.lost else 'answered'}")
        scan.expected += scan.model.feed(words)
        await resume(label, words, base, len(record.w_cycles))
        await scan.wait_returned()

    # the head held by a full PKT_OUT, so PKT_IN is full and WREADY low when axi_rst_n falls
    await bench.set_source(1, keep=1)
    for number, offset in enumerate((0, 1, 3)):
        label = f"held trial {number}"
        words = pattern_words(bench, 5)
        returned = scan.model.feed(words)
        total = sum(len(entry.words) for entry in returned)
        base = model.in_taken
        out_base = len(scan.out)
        task, record = await issue(axi, lambda: axi.pkt_in(words, awid=7))
        start = axi.cycle
        still = 0
        while still < 60 and axi.cycle < start + 20000:
            count = len(record.w_cycles)
            await axi.cycles(1)
            still = still + 1 if len(record.w_cycles) == count else 0
        if len(record.w_cycles) >= len(words):
            problems.append(f"{label}: stimulus: the burst was not held, {total} words return")
        await edges(dut.clk, offset)
        high = await resets.pulse(4)
        await task
        accepted = len(record.w_cycles)
        before = await axi.in_taken()
        status = await axi.status()
        after = await axi.in_taken()
        # the queue is full and the next beat waits in the W register, which the port reset drops
        queued = accepted - 1 - (before - base) % am.IN_TAKEN_MOD
        if high or not record.lost:
            problems.append(f"{label}: outputs high {sorted(high)}, burst {'cut' if record.lost else 'answered'}")
        if before != after:
            problems.append(f"{label}: stimulus: the head moved with PKT_OUT full")
        elif queued != am.IN_DEPTH or status.in_free != 0 or status.out_held != len(scan.out) - out_base:
            problems.append(f"{label}: STATUS IN_FREE {status.in_free} and OUT_HELD {status.out_held}, "
                            f"{accepted - (before - base) % am.IN_TAKEN_MOD} W beats not taken by the head and "
                            f"{len(scan.out) - out_base} words returned")
        reader = cocotb.start_soon(axi.drain(total))
        await resume(label, words, base, accepted, dropped=(1,))
        seen = await reader
        problems += kept_problems(label, returned, seen)
        scan.expected += returned
        await scan.wait_returned()
    await bench.check_status("after the trials: ")
    finish(problems + axi.violations)


# master inputs changing with axi_rst_n between clk edges

class PktOutReader:
    """INCR PKT_OUT reads of 64 beats, two issued at a time, so that a beat is on offer in every cycle of a
    burst. Keeps the words answered OKAY; a beat on an empty queue must read zero with SLVERR."""

    def __init__(self, axi, problems, label):
        self.axi = axi
        self.problems = problems
        self.label = label
        self.words = []
        self.records = []
        self.on = False
        self.task = None

    def start(self):
        self.on = True
        self.task = cocotb.start_soon(self._run())

    async def stop(self):
        self.on = False
        await self.task

    def reading(self):
        return any(record.address_cycle is not None and not record.ended.is_set() for record in self.records)

    async def _run(self):
        axi = self.axi
        pending = deque()
        while self.on or pending:
            if self.on and not axi.in_reset and len(pending) < 2:
                record = await axi.read(am.PKT_OUT, 64, arid=3, wait=False)
                pending.append(record)
                self.records.append(record)
            elif pending:
                self._collect(await axi.result(pending.popleft()))
            else:
                await FallingEdge(axi.clk)

    def _collect(self, record):
        for beat in record.beats:
            if beat.resp == am.OKAY:
                self.words.append(beat.data)
            elif (beat.data, beat.resp) != (0, am.SLVERR):
                self.problems.append(f"{self.label}: PKT_OUT beat {beat.data:#010x} {RESP_NAMES[beat.resp]}")


async def settled(bench, label, limit=20000):
    """STATUS and IN_TAKEN once the head, the ring and the queues have stopped moving, with no PKT_IN or
    PKT_OUT traffic."""
    axi = bench.axi
    end = axi.cycle + limit
    last = None
    while True:
        state = ((await axi.status()).raw, await axi.in_taken(), len(bench.scan.out))
        if state == last:
            return Status.decode(state[0]), state[1]
        assert axi.cycle < end, f"{label}: the packet path never settled"
        last = state
        await axi.cycles(200)


def masked_problems(label, expected, seen):
    """Words read against (word, unknown mask) pairs of the model."""
    problems = [f"{label}: PKT_OUT word {i} {word:08x}, model {want:08x} (unknown {mask:08x})"
                for i, (word, (want, mask)) in enumerate(zip(seen, expected)) if (word ^ want) & ~mask & WORD_MASK]
    if len(seen) != len(expected):
        problems.append(f"{label}: {len(seen)} PKT_OUT words, model {len(expected)}")
    return problems[:6]


@cocotb.test()
async def test_axi_rst_between_edges(dut):
    """axi_rst_n falling at points all over a clk cycle while a PKT_IN burst streams packets with SOURCE and
    KEEP at 1 and INCR PKT_OUT reads take a beat every cycle, read from the start of the stream or only once
    PKT_OUT holds words. WVALID and RREADY drop and WDATA and WSTRB change at that instant. No handshake is
    taken at the edge that follows, the port outputs are low from the fall, IN_FREE, OUT_HELD and IN_TAKEN
    agree with the beats taken and read, the resent rest goes on from IN_TAKEN without a hang, and PKT_OUT
    returns every word in order but those of the beats fetched and not delivered, with the pads carrying the
    model's packets."""
    bench = InField(dut, 59)
    await bench.start()
    axi, model, scan, rng = bench.axi, bench.model, bench.scan, bench.rng
    resets = PortReset(axi)
    problems = []
    await bench.set_source(1, keep=1)
    configs = lbist_configs(rng, NUM_NODES, [rng.randint(4, 12) for _ in range(NUM_NODES)], range(NUM_NODES))
    await bench.configure(configs)
    if await axi.drain(model.out_held) != list(model.kept):
        problems.append("PKT_OUT after the CONFIG and MASK differs from the model")
    model.kept.clear()

    lost_counts = []
    dropped_counts = []
    trials = [(offset, held) for held in (False, True) for offset in (150, 500, 880, 1000, 1400, 1800, 1870)]
    for number, (offset, held) in enumerate(trials):
        label = f"trial {number} (axi_rst_n {offset} ps after a rising edge, {'words' if held else 'no words'} " \
                f"held in PKT_OUT)"
        words = pattern_words(bench, 6)
        returned = scan.model.feed(words)
        scan.expected += returned
        stream = [(word, mask) for entry in returned for word, mask in zip(entry.words, entry.unknown)]
        base = model.in_taken
        out_base = len(scan.out)

        # the fall in mid-stream, inside a PKT_OUT burst
        task, record = await issue(axi, lambda: axi.pkt_in(words, awid=number % 16))
        reader = PktOutReader(axi, problems, label)
        if not held:
            reader.start()
        threshold = rng.randint(12, len(words) // 2)
        await logged(axi, lambda: len(record.w_cycles) >= threshold)
        if held:
            await axi.wait_status(lambda s: s.out_held >= 12, poll=4, what=f"{label}: words in PKT_OUT")
            reader.start()
            beats = rng.randint(1, 6)
            await logged(axi, lambda: any(len(read.beats) >= beats for read in reader.records))
        await logged(axi, reader.reading)
        reader.on = False
        high = await resets.pulse(rng.randint(2, 5), offset=offset, scramble=rng)
        fall = resets.falls[-1]
        await task
        await reader.stop()
        accepted = len(record.w_cycles)
        if high or not record.lost:
            problems.append(f"{label}: outputs high {sorted(high)}, burst {'cut' if record.lost else 'answered'}")

        # queues and counts with the path settled
        status, in_taken = await settled(bench, label)
        taken = (in_taken - base) % am.IN_TAKEN_MOD
        queued = am.IN_DEPTH - status.in_free
        delivered = len(reader.words)
        lost = len(scan.out) - out_base - delivered - status.out_held
        # a beat fetched on an empty queue takes no word, so only with words held is every fetch a lost word
        bounds = [fr_axi.lost_bounds(read, fall) for read in reader.records if read.lost]
        fewest = sum(low for low, _ in bounds) if held else 0
        most = min(4, sum(high for _, high in bounds))
        if accepted - (taken + queued) not in (0, 1):
            problems.append(f"{label}: {accepted} W beats taken, IN_TAKEN grew by {taken} and {queued} words queued")
        if not fewest <= lost <= most:
            problems.append(f"{label}: {len(scan.out) - out_base} words returned, {delivered} read and "
                            f"{status.out_held} held, so {lost} lost, {fewest} to {most} beats fetched and not "
                            f"delivered")
        if not (status.source and status.keep):
            problems.append(f"{label}: STATUS after axi_rst_n {status}")
        lost = max(0, min(lost, 4))
        lost_counts.append(lost)
        dropped_counts.append(accepted - taken - queued)

        # resume from IN_TAKEN and read the rest
        reader = PktOutReader(axi, problems, label)
        reader.start()
        await axi.wait_status(lambda s: s.in_free == am.IN_DEPTH, what=f"{label}: PKT_IN queue empty")
        resumed = (await axi.in_taken() - base) % am.IN_TAKEN_MOD
        if resumed != taken + queued:
            problems.append(f"{label}: IN_TAKEN grew by {resumed} once the queue emptied, {taken + queued} words "
                            f"were taken or queued")
        if resumed < len(words):
            rest = await axi.pkt_in(words[resumed:], awid=number % 16)
            if rest.lost or rest.resp != am.OKAY:
                problems.append(f"{label}: resent words answered {rest.resp}")
        model.in_taken = (base + len(words)) % am.IN_TAKEN_MOD
        await scan.wait_returned()
        end = axi.cycle + 20000
        while len(reader.words) < len(stream) - delivered - lost and axi.cycle < end:
            await axi.cycles(64)
        await reader.stop()
        problems += masked_problems(label, stream[delivered + lost:], reader.words)
        await bench.check_status(f"{label}: ")
    dut._log.info(f"PKT_OUT words lost by trial {lost_counts}, W beats dropped {dropped_counts}")
    finish(problems + axi.violations)


# rst_n around the fetch of a segment view beat

def top_after_run(mem):
    """The top view after an MBIST run and a top CLEAR, from the memory model, with the head unconfigured and
    nothing else going on."""
    model = mem.model
    value = 1 << TOP_REPAIR_DONE | 1 << TOP_MBIST_DONE | 1 << TOP_UNCONFIGURED
    value |= int(any(model.mem_fail)) << TOP_MBIST_FAIL
    value |= int(any(status == mm.UNREPAIRABLE for status in model.status)) << TOP_UNREPAIRABLE
    value |= int(any(model.flags)) << TOP_FUSE_FLAG
    return value | model.top_refused << TOP_REFUSED


@cocotb.test()
async def test_rst_at_view_fetch(dut):
    """A one-beat read of the top view after an MBIST run that found a failing memory (MBIST_DONE 1,
    MBIST_FAIL 1, CLK_RESET_SEEN 0), with rst_n falling between edges around the edge after the AR handshake,
    which fetches the beat. Falling before that edge the beat reads zero with SLVERR, falling after it the
    whole word with OKAY although it is offered after the fall, and falling just before it either of the two.
    RVALID comes on the third edge after the AR handshake."""
    bench = InField(dut, 60)
    await bench.start()
    axi, mem, rng = bench.axi, bench.mem, bench.rng
    problems = []
    top = am.view_offset(am.TOP)
    cases = (("mid-cycle before the fetch edge", 0, CLK_PS // 2 - 200, "failed"),
             ("shortly before the fetch edge", 0, CLK_PS - 300, "failed"),
             ("just after the AR handshake edge", 0, 60, "failed"),
             ("just before the fetch edge", 0, CLK_PS - 5, "either"),
             ("just after the fetch edge", 1, 100, "whole"),
             ("late in the cycle after the fetch edge", 1, CLK_PS - 300, "whole"))
    outcomes = []
    for number, (where, edges_after, delay, outcome) in enumerate(cases):
        label = f"case {number} (rst_n {where})"
        kind = "unrepairable" if number % 2 else "cells"
        failing = rng.randrange(len(mem.mems))
        for m in range(len(mem.mems)):
            mem.set_faults(m, fault_map(rng, mem.mems[m], kind) if m == failing else {})
        await mem.load_program(mm.checkerboard(), 0)
        await mem.run()
        await axi.send_update(am.TOP, 1)
        word = top_after_run(mem)
        if (field(word, TOP_MBIST_DONE, 1), field(word, TOP_MBIST_FAIL, 1), field(word, TOP_CLK_RESET_SEEN, 1)) \
                != (1, 1, 0):
            problems.append(f"{label}: stimulus: the model's top view {word:#010x}")
        seen = await axi.read_ok(top)
        if seen != word:
            problems.append(f"{label}: top view {seen:#010x} before the reset, model {word:#010x}")

        # the fall, timed from the AR handshake edge
        task, record = await issue(axi, lambda: axi.read(top, arid=number))
        await logged(axi, lambda: record.address_cycle is not None)
        await RisingEdge(dut.clk)
        for _ in range(edges_after):
            await RisingEdge(dut.clk)
        await Timer(delay, unit="ps")
        bench.scan.assert_reset()
        fall = bench.cycle
        await task
        fetch = fr_axi.handshake_edge(record.address_cycle) + 1
        beat = record.beats[0]
        answer = (beat.data, beat.resp)
        allowed = {"failed": [(0, am.SLVERR)], "whole": [(word, am.OKAY)],
                   "either": [(0, am.SLVERR), (word, am.OKAY)]}[outcome]
        if answer not in allowed:
            problems.append(f"{label}: beat fetched on edge {fetch}, rst_n fell after edge {fall}: "
                            f"{beat.data:#010x} {RESP_NAMES[beat.resp]}, whole word {word:#010x}")
        if beat.cycle != record.address_cycle + 4:
            problems.append(f"{label}: R handshake {beat.cycle - record.address_cycle} cycles after the AR "
                            f"handshake, expected 4")
        outcomes.append(RESP_NAMES[beat.resp])

        # release, reload and the reset state in the view
        await axi.cycles(6)
        await FallingEdge(dut.clk)
        reset_released(bench)
        mem.model.clk_reset()
        mem.model.reload()
        mem.loaded = None
        await bench.wait_repair_done()
        after = await axi.read_ok(top)
        if (field(after, TOP_CLK_RESET_SEEN, 1), field(after, TOP_MBIST_DONE, 2)) != (1, 0):
            problems.append(f"{label}: top view {after:#010x} after the reset")
    dut._log.info(f"answers by case: {outcomes}")
    finish(problems + axi.violations)


@cocotb.test()
async def test_rst_holds_addresses(dut):
    """rst_n alone while read and write bursts run and further addresses wait, and through back-to-back
    single accesses: no address is taken from the second edge after the fall until the third cycle after the
    synchronized release, the beats of the two cycles before the port sees the reset act as if made before
    it, every later beat is SLVERR, and the accesses after the release complete normally."""
    bench = InField(dut, 53)
    await bench.start()
    axi, rng = bench.axi, bench.rng
    problems = []

    # bursts running and two addresses held behind them
    for number, phase in enumerate(("after rise", "at fall", "before rise", "after rise")):
        label = f"bursts, rst_n {phase} ({number})"
        image = rng.getrandbits(128) | 1 << 96 | 1
        assert await axi.write_image(image) == am.OKAY
        old = image & WORD_MASK
        issued = len(axi.bursts)
        axi.stalls(rng, read=0.5, write=0.5)
        read, read_record = await issue(axi, lambda: axi.read(am.IMAGE, 48, burst=am.FIXED, arid=1))
        write, write_record = await issue(
            axi, lambda: axi.write(am.IMAGE + 8, [rng.getrandbits(32) for _ in range(48)], burst=am.FIXED, awid=1))
        await logged(axi, lambda: len(read_record.beats) >= 6 and len(write_record.w_cycles) >= 6)
        value = rng.getrandbits(32)
        held_read = cocotb.start_soon(axi.read(am.IMAGE + 4, arid=2))
        held_write = cocotb.start_soon(axi.write(am.IMAGE + 12, [value], awid=2))
        await axi.cycles(rng.randint(2, 5))
        fall = await rst_fall(bench, phase)
        while not (read.done() and write.done()) and bench.cycle < fall + 20000:
            await FallingEdge(dut.clk)
        if not (read.done() and write.done()):
            problems.append(f"{label}: the running bursts did not end while rst_n was low")
        await axi.cycles(8)
        rise = await rst_rise(bench)
        held_read, held_write = await held_read, await held_write
        axi.stalls(rng)
        problems += read_problems(read_record, old, fall, phase, label)
        problems += write_problems(write_record, fall, label)
        problems += address_problems(axi.bursts[issued:], fall, rise, label)
        if held_read.resps != [am.OKAY] or held_read.words != [0]:
            problems.append(f"{label}: held read of IMAGE 1 answered {held_read.words} {held_read.resps}")
        if held_write.resp != am.OKAY:
            problems.append(f"{label}: held write answered {held_write.resp}")
        seen = await axi.read_image()
        if seen != value << 96:
            problems.append(f"{label}: image {seen:#034x} after the reset, only IMAGE 3 {value:#010x} written since")
        await bench.wait_repair_done()

    # single reads of IMAGE 0 and writes of IMAGE 1 back to back through the fall
    for number, (phase, stalls) in enumerate((("after rise", 0.0), ("at fall", 0.3), ("before rise", 0.0),
                                              ("at fall", 0.0))):
        label = f"back to back, rst_n {phase} ({number})"
        old = rng.getrandbits(32) | 1
        assert await axi.write_image(old | rng.getrandbits(96) << 32) == am.OKAY
        axi.stalls(rng, read=stalls)
        issued = len(axi.bursts)
        done = {"stop": False}
        reads, writes = [], []

        async def reader():
            while not done["stop"]:
                reads.append(await axi.read(am.IMAGE, arid=4))

        async def writer():
            while not done["stop"]:
                writes.append(await axi.write(am.IMAGE + 4, [rng.getrandbits(32)], awid=4))

        tasks = [cocotb.start_soon(reader()), cocotb.start_soon(writer())]
        await axi.cycles(rng.randint(20, 40))
        fall = await rst_fall(bench, phase)
        while bench.cycle < fall + 6:
            await FallingEdge(dut.clk)
        done["stop"] = True
        rise = await rst_rise(bench)
        for task in tasks:
            await task
        axi.stalls(rng)
        problems += address_problems(axi.bursts[issued:], fall, rise, label)
        written = 0
        for record in reads:
            if record.address_cycle >= fall + 2:
                if (record.words, record.resps) != ([0], [am.OKAY]):
                    problems.append(f"{label}: read after the release gave {record.words} {record.resps}")
            else:
                problems += read_problems(record, old, fall, phase, label)
        for record in writes:
            if record.address_cycle >= fall + 2:
                written = record.data[0]
                if record.resp != am.OKAY:
                    problems.append(f"{label}: write after the release answered {record.resp}")
            else:
                problems += write_problems(record, fall, label)
        if not [r for r in reads if fall - 4 <= r.beats[0].cycle <= fall + 3]:
            problems.append(f"{label}: stimulus: no read beat near the fall")
        seen = await axi.read_image()
        if seen != written << 32:
            problems.append(f"{label}: image {seen:#034x} after the reset, written since {written:#010x} in IMAGE 1")
        await bench.wait_repair_done()
    finish(problems + axi.violations)


@cocotb.test()
async def test_first_address_after_rst(dut):
    """A read, a write or both offered once the port sees rst_n and held through it, for short and long
    pulses falling at three points of a clk cycle: each is taken on the seventh clk edge after rst_n rises,
    the fifth after the synchronized release and the first at which an address is allowed, and answered from
    the reset state."""
    bench = InField(dut, 58)
    await bench.start()
    axi = bench.axi
    problems = []
    for number, (phase, low, offers) in enumerate((("after rise", 1, "read"), ("at fall", 2, "write"),
                                                   ("before rise", 1, "both"), ("after rise", 12, "read"),
                                                   ("at fall", 12, "write"), ("before rise", 5, "both"))):
        label = f"idle, {offers} offered, rst_n {phase} for {low} cycles"
        issued = len(axi.bursts)
        fall = await rst_fall(bench, phase)
        await edges(dut.clk, 2)
        value = 0xC0DE_0000 + number
        read = cocotb.start_soon(axi.read(am.STATUS, arid=number)) if offers != "write" else None
        write = cocotb.start_soon(axi.write(am.IMAGE + 4, [value], awid=number)) if offers != "read" else None
        while bench.cycle < fall + low:
            await FallingEdge(dut.clk)
        rise = await rst_rise(bench)
        records = [await task for task in (read, write) if task is not None]
        problems += address_problems(axi.bursts[issued:], fall, rise, label)
        for record in records:
            if record.address_cycle != rise + 6:
                problems.append(f"{label}: {'write' if record.write else 'read'} offered in reset taken at cycle "
                                f"{record.address_cycle - rise} from the release, expected 6")
            if not record.write and (record.resps != [am.OKAY] or record.words != [am.IN_DEPTH]):
                problems.append(f"{label}: STATUS after the reset {record.words} {record.resps}")
        image = await axi.read_image()
        if write is not None and (records[-1].resp != am.OKAY or image != value << 32):
            problems.append(f"{label}: first write after the reset answered {records[-1].resp}, image {image:#x}")
        elif write is None and image:
            problems.append(f"{label}: image {image:#x} after the reset")
        await bench.wait_repair_done()
    finish(problems + axi.violations)


@cocotb.test()
async def test_axi_rst_update_waiting(dut):
    """axi_rst_n alone while the second UPDATE of a FIXED burst (BIRA, then LBIST) waits out the update gap,
    swept over the cycles around its pulse: each segment shows its old fields or exactly the image's, the
    LBIST update never without the BIRA one, and both once the burst was answered."""
    bench = InField(dut, 54)
    await bench.start()
    axi, rng = bench.axi, bench.rng
    resets = PortReset(axi)
    problems = []
    select = 0
    fields = 0
    outcomes = set()
    for number, offset in enumerate(list(range(14)) + [0, 3, 5, 7, 9]):
        label = f"trial {number} (fall {offset} edges after the first W beat)"
        new_select = rng.choice([s for s in (4, 8, 12) if s != select])
        image = lbist_fields(rng) & ~0xF | new_select
        assert await axi.write_image(image) == am.OKAY
        axi.stalls(rng, write=0.5 if number >= 14 else 0.0)
        task, record = await issue(axi, lambda: axi.write(am.UPDATE, [am.BIRA, am.LBIST], burst=am.FIXED, awid=5))
        await logged(axi, lambda: len(record.w_cycles) >= 1)
        await edges(dut.clk, offset)
        high = await resets.pulse(3)
        await task
        axi.stalls(rng)
        await axi.cycles(4 * am.UPD_GAP)
        seen_fields = write_fields_of(am.LBIST, await axi.read_view(am.LBIST))
        seen_select = await axi.read_view(am.BIRA) & 0xF
        new_fields = image & LBIST_FIELDS
        if high:
            problems.append(f"{label}: outputs high {sorted(high)}")
        if seen_fields not in (fields, new_fields):
            problems.append(f"{label}: LBIST fields {seen_fields:#x}, old {fields:#x}, image {new_fields:#x}")
        if seen_select not in (select, new_select):
            problems.append(f"{label}: BIRA MEM_SEL {seen_select}, old {select}, image {new_select}")
        if seen_fields == new_fields and seen_select != new_select:
            problems.append(f"{label}: the LBIST update stands and the BIRA update before it does not")
        if not record.lost and (record.resp != am.OKAY or (seen_fields, seen_select) != (new_fields, new_select)):
            problems.append(f"{label}: UPDATE burst answered {record.resp} before the reset, segments "
                            f"{seen_select}, {seen_fields:#x}")
        outcomes.add((seen_select == new_select, seen_fields == new_fields))
        select, fields = seen_select, seen_fields
    dut._log.info(f"outcomes (BIRA new, LBIST new): {sorted(outcomes)}")
    if {lbist for _, lbist in outcomes} != {False, True}:
        problems.append(f"stimulus: the sweep gave only the outcomes {sorted(outcomes)}")
    finish(problems + axi.violations)


@cocotb.test()
async def test_trst_at_delivery(dut):
    """trst_n falling from under one to over three TCK cycles after the Update-DR of a capture segment
    update, in steps of about one clk cycle: over AXI the segment shows the old fields or exactly the new
    ones, and UPD_COUNT moved by one exactly when the new ones are shown. Before the update is taken it is
    dropped, and once it is delivered it stands."""
    bench = InField(dut, 55)
    await bench.start()
    axi, rng = bench.axi, bench.rng
    jtag = FrJtag(dut)
    await jtag.trst()
    problems = []
    delays = [6 + 1.9 * i for i in range(36)]
    outcomes = []
    for number, delay in enumerate(delays):
        label = f"trial {number} (trst_n {delay / TCK_NS:.2f} TCK after Update-DR)"
        await jtag.open(1 << am.CAP)
        old = write_fields_of(am.CAP, await axi.read_view(am.CAP))
        count = field(await axi.read_view(am.TOP), *TOP_UPD_COUNT)
        new = cap_value(rng)
        vector, length = jtag.segnet_vector({am.CAP: new})
        tms, tdi, _, update = FrJtag.dr_sequence(length, vector)

        def at_rise(index, update=update, delay=delay):
            if index == update:
                cocotb.start_soon(fall_at(delay, lambda: setattr(dut.trst_n, "value", 0)))

        await jtag.bitbang(tms + [0] * 6, tdi + [0] * 6, at_rise)
        await Timer(2 * TCK_NS, unit="ns")
        dut.trst_n.value = 1
        jtag.after_tap_reset()
        await axi.cycles(64)
        seen = write_fields_of(am.CAP, await axi.read_view(am.CAP))
        moved = (field(await axi.read_view(am.TOP), *TOP_UPD_COUNT) - count) % 16
        applied = seen == new
        if seen not in (old, new):
            problems.append(f"{label}: capture fields {seen:#015x}, old {old:#015x}, new {new:#015x}")
        elif moved != int(applied):
            problems.append(f"{label}: UPD_COUNT moved by {moved} with the {'new' if applied else 'old'} fields")
        if delay < TCK_NS and applied or delay > 3 * TCK_NS and not applied:
            problems.append(f"{label}: update {'applied' if applied else 'lost'}")
        outcomes.append(int(applied))
        jtag.shadow[am.CAP] = seen
    dut._log.info(f"applied by delay: {''.join(map(str, outcomes))}")
    finish(problems + axi.violations)


@cocotb.test()
async def test_rst_with_tap_updates(dut):
    """rst_n alone while the capture update of a scan that also writes the LBIST segment crosses, and the
    LBIST update waits: the LBIST update crosses once rst_n is high, and the capture update, taken before or
    on the second TCK edge after the fall, either crossed after the reset or is lost to it, whole either way,
    as UPD_COUNT tells."""
    bench = InField(dut, 56)
    await bench.start()
    axi, rng = bench.axi, bench.rng
    jtag = FrJtag(dut)
    await jtag.trst()
    await jtag.open(1 << am.CAP | 1 << am.LBIST)
    await jtag.idle(30)
    problems = []
    outcomes = []
    for number, delay in enumerate(11 + 4.3 * i for i in range(16)):
        label = f"trial {number} (rst_n {delay / TCK_NS:.2f} TCK after Update-DR)"
        new_cap, new_lbist = cap_value(rng), lbist_fields(rng)
        vector, length = jtag.segnet_vector({am.CAP: new_cap, am.LBIST: new_lbist})
        tms, tdi, _, update = FrJtag.dr_sequence(length, vector)

        def at_rise(index, update=update, delay=delay):
            if index == update:
                cocotb.start_soon(fall_at(delay, bench.scan.assert_reset))

        # the LBIST update's turn, six TCK cycles after the capture update's, comes while rst_n is low
        await jtag.bitbang(tms + [0] * 16, tdi + [0] * 16, at_rise)
        await FallingEdge(dut.clk)
        reset_released(bench, jtag)
        await jtag.idle(30)
        await bench.wait_repair_done()
        count = field(await axi.read_view(am.TOP), *TOP_UPD_COUNT)
        cap = write_fields_of(am.CAP, await axi.read_view(am.CAP))
        lbist = write_fields_of(am.LBIST, await axi.read_view(am.LBIST))
        if lbist != new_lbist:
            problems.append(f"{label}: LBIST fields {lbist:#x} after the reset, queued {new_lbist:#x}")
        if count not in (1, 2) or cap != (new_cap if count == 2 else reset_write_fields(am.CAP)):
            problems.append(f"{label}: UPD_COUNT {count} with capture fields {cap:#015x}, new {new_cap:#015x}")
        if delay > 3 * TCK_NS and count != 1:
            problems.append(f"{label}: UPD_COUNT {count} after the reset, with the capture update delivered before it")
        outcomes.append(count)
        jtag.shadow[am.CAP], jtag.shadow[am.LBIST] = cap, lbist
    dut._log.info(f"updates counted after the reset, by delay: {''.join(map(str, outcomes))}")
    finish(problems + axi.violations)


@cocotb.test()
async def test_capture_in_clk_reset(dut):
    """A Capture-DR of the top and host segments with rst_n falling from a fifth of a TCK cycle to four and
    a half cycles before it: from the third TCK edge after the fall it reads the reset view, and before that
    the reset view or the status from before the reset, each segment whole."""
    bench = InField(dut, 57)
    await bench.start()
    axi, scan, rng = bench.axi, bench.scan, bench.rng
    jtag = FrJtag(dut)
    await jtag.trst()
    open_mask = 1 << am.TOP | 1 << am.HOST
    await jtag.open(open_mask)
    layout, length = chain_layout(open_mask)
    lead = 5
    problems = []
    depths = [0.15, 0.45, 0.8, 1.1, 1.35, 1.7, 1.95, 2.2, 2.5, 2.8, 3.05, 3.3, 3.6, 3.9, 4.4]
    for number, depth in enumerate(depths):
        label = f"trial {number} (rst_n {depth} TCK before Capture-DR)"

        # status away from the reset view: a drop, a configured head, KEEP 1 and CLK_RESET_SEEN cleared
        configs = lbist_configs(rng, NUM_NODES, [rng.randint(4, 12) for _ in range(NUM_NODES)], range(NUM_NODES))
        scan.submit(packet(PATTERN, 0, [0, 0]) + scan.model.config_packet(configs))
        await scan.wait_returned()
        await jtag.segnet({am.TOP: 1, am.HOST: 1 << HOST_KEEP})
        await jtag.idle(30)
        top = await axi.read_view(am.TOP)
        host = await axi.read_view(am.HOST)
        if (field(top, TOP_REPAIR_DONE, 1), field(top, TOP_CLK_RESET_SEEN, 1), field(host, HOST_UNCONFIGURED, 1),
                field(host, HOST_KEEP_ACTIVE, 1), field(host, *HOST_DROP_UNCONFIGURED)) != (1, 0, 0, 1, 1):
            problems.append(f"{label}: stimulus: top {top:#010x} and host {host:#018x} before the reset")

        # rst_n falls depth TCK cycles before the Capture-DR edge
        vector, _ = jtag.segnet_vector()
        tms, tdi, first, _ = FrJtag.dr_sequence(length, vector)
        capture = lead + first - 1

        def at_rise(index, depth=depth):
            if index == 0:
                cocotb.start_soon(fall_at((capture - depth) * TCK_NS, bench.scan.assert_reset))

        tdo = await jtag.bitbang([0] * lead + tms, [0] * lead + tdi, at_rise)
        bits = tdo[lead + first:lead + first + length]
        after = math.ceil(depth)
        if None in bits:
            problems.append(f"{label}: TDO was X")
        else:
            captured = sum(bit << i for i, bit in enumerate(bits))
            seen = {am.TOP: field(captured, layout[("seg", am.TOP)], 32),
                    am.HOST: field(captured, layout[("seg", am.HOST)], 64)}
            for seg, before, reset_view in ((am.TOP, top, TOP_RESET_VIEW), (am.HOST, host, HOST_RESET_VIEW)):
                allowed = (reset_view,) if after >= 3 else (reset_view, before)
                if seen[seg] not in allowed:
                    problems.append(f"{label}: {'top' if seg == am.TOP else 'host'} segment captured "
                                    f"{seen[seg]:#x} on TCK edge {after} after the fall, reset view "
                                    f"{reset_view:#x}, before the reset {before:#x}")
        await FallingEdge(dut.clk)
        reset_released(bench, jtag)
        await jtag.idle(30)
        await bench.wait_repair_done()
    finish(problems + axi.violations)


TESTS = ["test_axi_rst_in_pkt_out_read", "test_axi_rst_in_pkt_in_burst", "test_axi_rst_between_edges",
         "test_rst_at_view_fetch", "test_rst_holds_addresses",
         "test_first_address_after_rst", "test_axi_rst_update_waiting", "test_trst_at_delivery",
         "test_rst_with_tap_updates", "test_capture_in_clk_reset"]




def run_crossing(testcase):
    run_top([testcase], module="test_reset_crossings",
            extra_env={"FR_NUM_NODES": str(NUM_NODES), "FR_CHAIN_LEN": "16"})


@pytest.mark.parametrize("testcase", TESTS)
def test_reset_crossing(testcase):
    run_crossing(testcase)
