# Host and capture segment updates deferred to a packet boundary on the pads, checked against the model
import copy
import random

import cocotb
import pytest
from cocotb.triggers import SimTimeoutError, Timer, with_timeout

from fr_jtag import IR_SEGNET, SEG_CAP, SEG_HOST, SEG_TOP, FrJtag, field, set_field
from fr_pads import CLK_PS, ScanBench, cocotb_tests, run_cocotb, run_known_failure, to_int
from fr_scan_stimulus import random_configs, x_free_masks
from model.fr_scan_model import (
    DROP_CAUSES, DROP_HDR_CRC, DROP_LENGTH, DROP_PAYLOAD_CRC, DROP_UNCONFIGURED, FLAG_CAPTURE, FLAG_DISCARD,
    MASK, PATTERN, ST_DROPPED, STATUS, header, packet)

# top segment
TOP_PENDING = 22

# host segment
CLEAR_COUNTERS = 1 << 0
HOST_PENDING = 56
HOST_RESYNC = 58

# capture segment
SETTLE = (0, 8)
WINDOW = (8, 8)
RELEASE = (28, 12)
PULSES = (44, 8)
CAP_PENDING = 61

# clock controller model modes
MODE_NORMAL = 0
MODE_STUCK = 2

# An update shifted in reaches the head well within this many clk cycles of the end of its scan.
CROSSING_BOUND = 300

# Every stream must finish within this many clk cycles of its last submission, or the test fails as a hang.
WATCHDOG = 60000


def drop_counters(value):
    return [field(value, 8 + 8 * cause, 8) for cause in range(DROP_CAUSES)]


def pulse_field(counts):
    return sum((count - 1) << (2 * d) for d, count in enumerate(counts))


def bad_status(bench):
    words = packet(STATUS, 0, [0] * bench.num_nodes)
    words[-1] ^= 1
    return words


def corrupt_payload(words):
    words = list(words)
    words[1] ^= 1
    return words


async def setup(dut, seed, shifts=16):
    """Configure every node, then run one packet of each drop cause the stream can recover from, so every
    counter that a host update clears starts from a known non-zero value."""
    bench = ScanBench(dut, seed=seed)
    await bench.start()
    jtag = FrJtag(dut)
    await jtag.trst()
    rng = random.Random(seed)
    model = bench.model
    configs = random_configs(rng, bench.num_nodes, shifts=shifts, warmup=2, enable=1.0)
    # A STATUS ends the hunt that the head leaves reset with, so the header CRC error behind it counts. Then
    # a MASK dropped while unconfigured, and a CONFIG with a bad CRC-16.
    steps = [lambda: packet(STATUS, 0, [0] * bench.num_nodes),
             lambda: [header(MASK, 0, 4) ^ 0x10],
             lambda: packet(MASK, 0, [0] * 4),
             lambda: corrupt_payload(model.config_packet(configs)),
             lambda: model.config_packet(configs),
             lambda: model.mask_packet(x_free_masks(model)),
             # A wrong STATUS length, then a PATTERN with a bad CRC-16, one skipped in resync and one that ends
             # it. The wrong STATUS goes without payload, because a hunt over payload words with a bad CRC-8
             # would make the head unconfigured.
             lambda: [header(STATUS, 0, bench.num_nodes + 1)],
             lambda: corrupt_payload(model.random_pattern(rng)),
             lambda: model.random_pattern(rng),
             lambda: model.random_pattern(rng, FLAG_DISCARD)]
    # one at a time, so that every drop comes after the previous trailer has left the tail
    for step in steps:
        bench.submit(step())
        await bench.quiet(cycles=8)
    await jtag.open(1 << SEG_TOP | 1 << SEG_HOST | 1 << SEG_CAP)
    seen = await jtag.segnet()
    assert drop_counters(seen[SEG_HOST]) == model.counters, \
        f"drop counters {drop_counters(seen[SEG_HOST])} after setup, model {model.counters}"
    assert all(model.counters[cause] for cause in (0, 1, 2, 4, 5)), f"stimulus: model counters {model.counters}"
    return bench, jtag, rng


class Stream:
    """Packets submitted to the pads without the model, so the model can be fed once the pause is known."""

    def __init__(self, bench):
        self.bench = bench
        self.packets = []
        self.bad = set()

    def send(self, words, bad=False):
        self.bench.submit(words, model=False)
        if bad:
            self.bad.add(len(self.packets))
        self.packets.append(list(words))

    @property
    def lengths(self):
        return [len(words) for words in self.packets]

    def gaps(self, after):
        """(gap in cycles, packet, word offset) for every pair of words taken one after the other once the
        later one was taken after cycle after. Call once every word has been taken."""
        accepted = self.bench.accepted[:]
        base = len(accepted) - sum(self.lengths)
        places = [(index, offset) for index, length in enumerate(self.lengths) for offset in range(length)]
        cycles = accepted[base:]
        return [(cycles[i + 1] - cycles[i], *places[i]) for i in range(len(cycles) - 1) if cycles[i + 1] > after]

    def span(self, index):
        accepted = self.bench.accepted[:]
        base = len(accepted) - sum(self.lengths) + sum(self.lengths[:index])
        return accepted[base], accepted[base + self.lengths[index] - 1]


async def finish(bench, cycles=40):
    """Wait for the pads to empty and the tail to go quiet, failing past the watchdog."""
    try:
        await with_timeout(bench.quiet(cycles=cycles, timeout=WATCHDOG, check=False), WATCHDOG * CLK_PS,
                           timeout_unit="ps")
    except SimTimeoutError:
        raise AssertionError(f"hang: the stream did not finish within {WATCHDOG} cycles, {len(bench.queue)} words "
                             f"still on the pads") from None


def loosen_dropped(returned):
    """DROPPED is left open on a returned trailer that the model gives it and on the one before. A drop at
    the head of a packet that directly follows a trailer comes before that trailer leaves the tail, so the
    design can report it one returned trailer earlier than the model, which works in packet order."""
    for index, entry in enumerate(returned):
        if entry.status & ST_DROPPED:
            for near in returned[max(0, index - 1):index + 1]:
                near.unknown[-1] |= ST_DROPPED << 16


def replay(bench, packets, split, after=None):
    """Feed the model up to and including packet split, apply the update there and feed the rest."""
    model = bench.model
    start = len(bench.expected)
    for words in packets[:split + 1]:
        bench.expected += model.feed(words)
    if after is not None:
        after(model)
    for words in packets[split + 1:]:
        bench.expected += model.feed(words)
    loosen_dropped(bench.expected[start - 1 if start else 0:])


def clear_counters(model):
    model.counters = [0] * DROP_CAUSES


def pause_problems(stream, update_cycle, log):
    """The longest pause after the update must follow a trailer, of a packet that was still on the pads
    when the update was shifted in. Returns (problems, packet after which the pads paused)."""
    gaps = stream.gaps(update_cycle)
    if not gaps:
        return ["stimulus: no word was taken after the update was shifted in"], None
    gap, index, offset = max(gaps)
    longer = [(g, i, o) for g, i, o in gaps if g > 1]
    log.info(f"pauses after the update (cycles, packet, word): {longer[:12]}")
    problems = []
    if offset != stream.lengths[index] - 1:
        problems.append(f"the pads paused {gap} cycles inside packet {index}, after word {offset} of "
                        f"{stream.lengths[index]}")
    if stream.span(index)[1] < update_cycle:
        problems.append(f"the pads paused after packet {index}, which ended before the update was shifted in")
    return problems, index


async def read_pending(jtag):
    seen = await jtag.segnet()
    return (field(seen[SEG_TOP], TOP_PENDING, 1), field(seen[SEG_HOST], HOST_PENDING, 1),
            field(seen[SEG_CAP], CAP_PENDING, 1)), seen


@cocotb.test()
async def test_host_update_in_stream(dut):
    """A drop-counter clear shifted in while PATTERNs and bad STATUS packets stream: the pads pause after a
    trailer, the counters are cleared at that boundary whole, and the stream resumes as the model says.
    The same clear shifted in while a packet is cut short on the pads reads PENDING until the packet ends."""
    bench, jtag, rng = await setup(dut, 91)
    model = bench.model
    stream = Stream(bench)
    for _ in range(90):
        if rng.random() < 0.6:
            stream.send(model.random_pattern(rng))
        else:
            stream.send(bad_status(bench), bad=True)
    await bench.cycles(200)
    await jtag.segnet({SEG_HOST: CLEAR_COUNTERS})
    update_cycle = bench.cycle
    problems = []
    if not bench.queue:
        problems.append("stimulus: the stream had ended when the update was shifted in")
    # the update crosses to clk on TCK edges, so TCK keeps running while the stream goes on
    await jtag.idle(24)
    await finish(bench)
    pause_problems(stream, update_cycle, dut._log)
    await jtag.idle(24)
    pending, seen = await read_pending(jtag)
    if pending != (0, 0, 0):
        problems.append(f"top, host, capture PENDING read {pending} once the stream is quiet")
    # the bad STATUS packets after the boundary where the clear was applied are all the counters hold
    seen_counters = drop_counters(seen[SEG_HOST])
    first = next((i for i in range(len(stream.packets)) if stream.span(i)[1] >= update_cycle), len(stream.packets))
    split = None
    for index in range(first, len(stream.packets)):
        after = [0] * DROP_CAUSES
        after[DROP_PAYLOAD_CRC] = len([i for i in stream.bad if i > index])
        if after == seen_counters:
            split = index
            break
    if split is None:
        problems.append(f"drop counters {seen_counters} after the stream: no packet boundary after the update "
                        f"(from packet {first} of {len(stream.packets)}) gives them")
        split = len(stream.packets) - 1
    else:
        header_cycle = stream.span(split)[0]
        dut._log.info(f"the clear was applied after packet {split}, whose header was taken "
                      f"{header_cycle - update_cycle} cycles after the update was shifted in")
        # the crossing takes about 90 cycles, so the packet in flight when it lands starts well inside this
        if header_cycle - update_cycle > CROSSING_BOUND:
            problems.append(f"the clear was applied after packet {split}, whose header was taken "
                            f"{header_cycle - update_cycle} cycles after the update was shifted in, not at the "
                            f"first boundary after it crossed")
    replay(bench, stream.packets, split, after=clear_counters)
    bench.check_returned()

    # a cut packet keeps the update waiting for as long as we like
    bench.submit(bad_status(bench))
    before = list(model.counters)
    words = model.random_pattern(rng)
    bench.submit(words[:3], model=False)
    await bench.cycles(40)
    await jtag.segnet({SEG_HOST: CLEAR_COUNTERS})
    await jtag.idle(24)
    taken = len(bench.accepted)
    pending, seen = await read_pending(jtag)
    if pending != (1, 1, 0):
        problems.append(f"top, host, capture PENDING read {pending} with a packet in flight, expected (1, 1, 0)")
    if drop_counters(seen[SEG_HOST]) != before:
        problems.append(f"drop counters {drop_counters(seen[SEG_HOST])} while the clear waits, expected {before}")
    if len(bench.accepted) != taken:
        problems.append("stimulus: the pads took words of a cut packet while it waited")
    model.feed(words[:3])
    clear_counters(model)
    start = len(bench.expected)
    bench.submit(words[3:], model=False)
    bench.expected += model.feed(words[3:])
    tail = [bad_status(bench), model.random_pattern(rng)]
    for more in tail:
        bench.submit(more)
    loosen_dropped(bench.expected[start - 1:])
    await finish(bench)
    bench.check_returned()
    pending, seen = await read_pending(jtag)
    if pending != (0, 0, 0):
        problems.append(f"top, host, capture PENDING read {pending} after the cut packet ended")
    if drop_counters(seen[SEG_HOST]) != model.counters:
        problems.append(f"drop counters {drop_counters(seen[SEG_HOST])} after the cut packet, model "
                        f"{model.counters}")
    assert not problems, "host update in a stream:\n  " + "\n  ".join(problems)
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_capture_update_open_handshake(dut):
    """A capture-segment update shifted in while PATTERNs stream and domain 0 still holds its acknowledge
    from the capture before them: the pads pause after a trailer, PENDING reads 1 and the fields read the
    values written while the acknowledge is held, and once it falls the update is applied whole and the stream resumes."""
    bench, jtag, rng = await setup(dut, 92)
    model = bench.model
    # only the capture segment stays open, so the scans below fit well inside RELEASE
    await jtag.open(1 << SEG_CAP)
    await jtag.segnet({SEG_CAP: set_field(jtag.shadow[SEG_CAP], *RELEASE, 4000)})
    await bench.quiet()
    await jtag.idle(24)
    release = field((await jtag.segnet())[SEG_CAP], *RELEASE)
    assert release == 4000, f"stimulus: RELEASE reads {release} after writing 4000 with the pads quiet"
    old_pulses = list(model.domain_pulses)
    new_pulses = [2, 3, 1, 4]
    new_value = set_field(set_field(set_field(jtag.shadow[SEG_CAP], *SETTLE, 3), *WINDOW, 4), *PULSES,
                          pulse_field(new_pulses))
    stream = Stream(bench)
    bench.clkctl(0).mode.value = MODE_STUCK
    stream.send(model.random_pattern(rng, FLAG_CAPTURE))
    for _ in range(90):
        stream.send(model.random_pattern(rng) if rng.random() < 0.7 else bad_status(bench))
    for _ in range(3):
        stream.send(model.random_pattern(rng, FLAG_CAPTURE))
    stream.send(model.flush_packet())
    await bench.cycles(100)
    problems = []
    if not (to_int(dut.cap_ack) or 0) & 1:
        problems.append("stimulus: domain 0's acknowledge is not held")
    held_from = bench.cycle
    await jtag.segnet({SEG_CAP: new_value})
    update_cycle = bench.cycle
    if not bench.queue:
        problems.append("stimulus: the stream had ended when the update was shifted in")
    await jtag.idle(24)
    taken = len(bench.accepted)
    top = await jtag.snapshot()
    seen = (await jtag.segnet())[SEG_CAP]
    pending = (field(top, TOP_PENDING, 1), field(seen, CAP_PENDING, 1))
    if pending != (1, 1):
        problems.append(f"top and capture PENDING read {pending} with the acknowledge held, expected (1, 1)")
    if (field(seen, *SETTLE), field(seen, *WINDOW), field(seen, *PULSES)) != (3, 4, pulse_field(new_pulses)):
        problems.append(f"capture segment reads {seen:016x} while the update waits, expected the fields written")
    if len(bench.accepted) != taken:
        problems.append(f"the pads took {len(bench.accepted) - taken} words while the update waited")
    if not (to_int(dut.cap_ack) or 0) & 1:
        problems.append("stimulus: domain 0's acknowledge fell before the reads")
    if bench.cycle - held_from > 3500:
        problems.append(f"stimulus: the acknowledge was held {bench.cycle - held_from} cycles, close to RELEASE")
    bench.clkctl(0).mode.value = MODE_NORMAL
    await finish(bench)

    found, split = pause_problems(stream, update_cycle, dut._log)
    problems += found
    if split is not None:
        def new_fields(scan_model):
            scan_model.domain_pulses = list(new_pulses)
        replay(bench, stream.packets, split, after=new_fields)
        bench.check_returned()
        dut._log.info(f"pads paused after packet {split}; old pulses {old_pulses}, new {new_pulses}")
    top = await jtag.snapshot()
    seen = (await jtag.segnet())[SEG_CAP]
    pending = (field(top, TOP_PENDING, 1), field(seen, CAP_PENDING, 1))
    if pending != (0, 0):
        problems.append(f"top and capture PENDING read {pending} once the stream is quiet")
    fields = (field(seen, *SETTLE), field(seen, *WINDOW), field(seen, *PULSES))
    if fields != (3, 4, pulse_field(new_pulses)):
        problems.append(f"SETTLE, WINDOW, PULSES read {fields} after the update")
    assert not problems, "capture update behind an open handshake:\n  " + "\n  ".join(problems)
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_update_across_length_error(dut):
    """A drop-counter clear waits while a PATTERN with a good header CRC-8 but a length two words too long
    is on the pads. The pads count that packet by its header, so they stop after the header and first
    payload word of the next PATTERN. The head's hunt after the length error passes over payload words
    with a bad CRC-8, so it is unconfigured when it finds that PATTERN's header, drops it as one word and
    hunts on. The clear is applied as soon as the pads stop, after the length, header CRC and unconfigured
    drops. A payload word behind the stop passes as a MASK header and is counted after the clear. The
    tester then recovers CONFIG first, and the stream goes on."""
    bench, jtag, rng = await setup(dut, 93)
    model = bench.model
    configs = list(model.geometry.configs)
    before = list(model.counters)
    lead = model.random_pattern(rng)
    length = len(lead) - 2
    wrong = [header(PATTERN, 0, length + 2)] + model.random_pattern(rng)[1:]
    payload = model.random_pattern(rng)[1:-1]
    payload[1] = header(MASK, 0, 40)
    following = packet(PATTERN, 0, payload)
    stream = Stream(bench)
    stream.send(lead)
    # the wrong-length PATTERN is cut short on the pads while the update is shifted in
    bench.submit(wrong[:3], model=False)
    await bench.cycles(40)
    await jtag.segnet({SEG_HOST: CLEAR_COUNTERS})
    update_cycle = bench.cycle
    await jtag.idle(24)
    pending, seen = await read_pending(jtag)
    problems = []
    if pending != (1, 1, 0):
        problems.append(f"top, host, capture PENDING read {pending} inside the wrong-length PATTERN, "
                        f"expected (1, 1, 0)")
    # the length error and the hunt's header CRC drop are counted as their words are taken, before the clear
    scratch = copy.deepcopy(model)
    scratch.feed(lead + wrong[:3])
    if drop_counters(seen[SEG_HOST]) != scratch.counters:
        problems.append(f"drop counters {drop_counters(seen[SEG_HOST])} while the clear waits, expected "
                        f"{scratch.counters}")
    bench.submit(wrong[3:], model=False)
    stream.packets.append(wrong)
    tail = [following, model.config_packet(configs), model.mask_packet(x_free_masks(model)),
            model.random_pattern(rng, FLAG_DISCARD), model.random_pattern(rng), bad_status(bench),
            model.random_pattern(rng, FLAG_CAPTURE), packet(STATUS, 0, [0] * bench.num_nodes)]
    for words in tail:
        stream.send(words)
    await finish(bench)

    # the pads stop after word 1 of the PATTERN after the wrong one, and the clear is applied there
    start = len(bench.expected)
    for words in stream.packets[:2]:
        bench.expected += model.feed(words)
    bench.expected += model.feed(following[:2])
    at_clear = [count - earlier for count, earlier in zip(model.counters, before)]
    clear_counters(model)
    bench.expected += model.feed(following[2:])
    for words in stream.packets[3:]:
        bench.expected += model.feed(words)
    loosen_dropped(bench.expected[start - 1 if start else 0:])
    bench.check_returned()
    expected = [0] * DROP_CAUSES
    for cause in (DROP_HDR_CRC, DROP_LENGTH, DROP_UNCONFIGURED):
        expected[cause] = 1
    if at_clear != expected or not model.counters[DROP_UNCONFIGURED] or not model.configured:
        problems.append(f"stimulus: model counters rose by {at_clear} up to the clear and read {model.counters} "
                        f"at the end, configured {model.configured}")
    pending, seen = await read_pending(jtag)
    if pending != (0, 0, 0):
        problems.append(f"top, host, capture PENDING read {pending} once the stream is quiet")
    if drop_counters(seen[SEG_HOST]) != model.counters:
        problems.append(f"drop counters {drop_counters(seen[SEG_HOST])}, model with the clear after word 1 of the "
                        f"PATTERN behind the wrong one {model.counters}")
    if field(seen[SEG_HOST], HOST_RESYNC, 1) != int(model.resync):
        problems.append(f"RESYNC reads {field(seen[SEG_HOST], HOST_RESYNC, 1)}, model {int(model.resync)}")
    gaps = [(g, i, o) for g, i, o in stream.gaps(update_cycle) if g > 1]
    dut._log.info(f"pauses after the update (cycles, packet, word): {gaps[:12]}")
    # the cut after word 2 of the wrong-length PATTERN is the stimulus, and the stop after word 1 of the
    # next one is where the clear is applied
    inside = [(g, i, o) for g, i, o in gaps if i in (1, 2) and o != stream.lengths[i] - 1
              and (i, o) not in ((1, 2), (2, 1)) and g > 8]
    if inside:
        problems.append(f"the pads paused inside a packet while the clear waited: {inside}")
    assert not problems, "update across a length error:\n  " + "\n  ".join(problems)
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_update_meets_header(dut):
    """A drop-counter clear crossing to clk while a bad STATUS header is offered on the pads, swept over
    the cycles around the crossing. A header taken in the first cycle it is offered is in flight, so the
    packet is taken whole and its drop counted before the clear. A header held back is taken after the
    clear. Every trial must be one or the other, and the sweep must see both."""
    bench, jtag, rng = await setup(dut, 94)
    model = bench.model
    await jtag.open(1 << SEG_TOP | 1 << SEG_HOST)
    vector, length = jtag.segnet_vector({SEG_HOST: CLEAR_COUNTERS})
    tms, tdi = jtag.ir_sequence(IR_SEGNET)
    dr_tms, dr_tdi, _, update_edge = jtag.dr_sequence(length, vector)
    update_edge += len(tms)
    tms += dr_tms + [0] * 8
    tdi += dr_tdi + [0] * 8
    problems = []
    outcomes = []
    for delay in range(50, 170):
        words = bad_status(bench)
        first = bench.queue.stop

        async def offer(wait_ps):
            await Timer(wait_ps, unit="ps")
            bench.submit(words, model=False)

        def at_rise(index):
            if index == update_edge:
                cocotb.start_soon(offer(delay * CLK_PS + rng.randrange(1, CLK_PS)))

        await jtag.bitbang(tms, tdi, at_rise)
        jtag.synced_idle()
        await finish(bench, cycles=8)
        offered = bench.offer_cycle(first)
        cycles = bench.accepted[len(bench.accepted) - len(words):]
        whole = cycles == list(range(cycles[0], cycles[0] + len(words)))
        held = cycles[0] > offered
        seen = (await jtag.segnet())[SEG_HOST]
        counted = drop_counters(seen)[DROP_PAYLOAD_CRC]
        pending = field(seen, HOST_PENDING, 1)
        outcomes.append((delay, held, counted))
        if not whole:
            problems.append(f"delay {delay}: the STATUS words were taken in cycles {cycles}, not back to back")
        if pending:
            problems.append(f"delay {delay}: PENDING reads 1 once the pads are quiet")
        # the model gives the count for each order
        if held and counted != 1:
            problems.append(f"delay {delay}: header held {cycles[0] - offered} cycles, so taken after the clear, "
                            f"but the payload CRC count is {counted}")
        if held or counted:
            clear_counters(model)
            bench.expected += model.feed(words)
        else:
            bench.expected += model.feed(words)
            clear_counters(model)
    dut._log.info(f"(delay, held, counted) per trial: {outcomes}")
    bench.check_returned()
    # a header offered earlier is taken before the clear, one offered later after it; the crossing may move
    # by a cycle from trial to trial, so the two may overlap by that much
    before = [delay for delay, _, counted in outcomes if counted == 0]
    after = [delay for delay, _, counted in outcomes if counted == 1]
    if not before or not after or not any(held for _, held, _ in outcomes):
        problems.append("stimulus: the sweep did not reach both orders and a held header")
    elif max(before) > min(after) + 1:
        problems.append(f"headers offered up to delay {max(before)} came before the clear, but one at delay "
                        f"{min(after)} came after it")
    if any(counted not in (0, 1) for _, _, counted in outcomes):
        problems.append("a trial counted more than its own STATUS")
    assert not problems, "update meeting a header:\n  " + "\n  ".join(problems[:12])
    bench.check_timing()


# cocotb tests that fail on the current design, with the reason
KNOWN_FAILURES = {}


@pytest.mark.parametrize("num_nodes", [2])
def test_scan_updates(num_nodes):
    run_cocotb("test_scan_updates", f"tb_n{num_nodes}", num_nodes=num_nodes,
               testcase=cocotb_tests(globals(), leave_out=KNOWN_FAILURES))


if KNOWN_FAILURES:
    @pytest.mark.parametrize("case", [
        pytest.param(case, marks=pytest.mark.xfail(strict=True, raises=AssertionError, reason=reason))
        for case, reason in KNOWN_FAILURES.items()])
    def test_scan_updates_known(case):
        run_known_failure("test_scan_updates", "tb_n2", case, num_nodes=2)
