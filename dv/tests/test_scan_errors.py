# Scan delivery at the top: bad headers, lengths and CRCs, dropped CONFIG and pattern recovery
import copy
import random

import cocotb
import pytest

from fr_jtag import SEG_HOST, FrJtag, field
from fr_pads import ScanBench, cocotb_tests, run_cocotb, run_known_failure
from fr_scan_stimulus import compare_configs, random_configs, with_expected, x_free_masks
from model.fr_scan_model import (
    CLEAR, CONFIG, DISABLED, DROP_CAUSES, DROP_CFG_REJECT, DROP_HDR_CRC, DROP_LENGTH, DROP_UNCONFIGURED,
    FLAG_CAPTURE, FLAG_DISCARD, FLAG_UNLOAD_ONLY, FLUSH, MASK, PATTERN, ST_COMMIT, ST_RESYNC, ST_UNCONFIGURED,
    STATUS, NodeConfig, crc8, decode_header, header, packet, trailer)

OPCODES = (CONFIG, MASK, PATTERN, FLUSH, STATUS, CLEAR)

# host segment head states
HOST_UNCONFIGURED = 57
HOST_RESYNC = 58

# One bit of the length field, so the header fails its CRC-8.
LENGTH_BIT = 1 << 12


def status_packet(bench):
    return packet(STATUS, 0, [0] * bench.num_nodes)


def good_packet(bench, opcode, rng, configs):
    model = bench.model
    if opcode == CONFIG:
        return model.config_packet(configs)
    if opcode == MASK:
        return model.mask_packet(x_free_masks(model))
    if opcode == PATTERN:
        return model.random_pattern(rng, FLAG_CAPTURE)
    if opcode == FLUSH:
        return model.flush_packet()
    if opcode == STATUS:
        return status_packet(bench)
    return packet(CLEAR)


async def configure(bench, rng, configs):
    model = bench.model
    bench.submit(model.config_packet(configs))
    bench.submit(model.mask_packet(x_free_masks(model)))
    patterns = [model.random_pattern(rng, FLAG_CAPTURE) for _ in range(2)]
    for words in patterns:
        bench.submit(words)
    await bench.quiet()
    return patterns


async def recover(bench, rng, configs, previous):
    """CONFIG, the earlier pattern with discard-unload, MASK, then fresh patterns and FLUSH."""
    model = bench.model
    # DROPPED goes on the next trailer to reach the tail, so drops are kept clear of packets in flight
    bench.submit(status_packet(bench))
    await bench.quiet()
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    await bench.quiet()
    bench.submit(model.config_packet(configs))
    bench.submit(packet(PATTERN, FLAG_CAPTURE | FLAG_DISCARD, previous[1:-1]))
    bench.submit(model.mask_packet(x_free_masks(model)))
    for _ in range(2):
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(model.flush_packet())
    bench.submit(status_packet(bench))
    await bench.quiet()
    bench.check_cores()


async def error_case(dut, corrupt, label):
    bench = ScanBench(dut)
    await bench.start()
    rng = random.Random(21)
    configs = random_configs(rng, bench.num_nodes, shifts=16, warmup=1)
    for opcode in OPCODES:
        patterns = await configure(bench, rng, configs)
        before = list(bench.model.counters)
        words = corrupt(good_packet(bench, opcode, rng, configs), rng)
        bench.submit(words)
        await bench.quiet()
        dut._log.info(f"{label} on opcode {opcode}: counters {before} -> {bench.model.counters}")
        await recover(bench, rng, configs, patterns[-1])
    bench.check_timing()


def bad_header(words, rng):
    words = list(words)
    words[0] ^= 1 << rng.randint(8, 31)
    return words


def bad_length(words, rng):
    fields = words[0]
    opcode, flags, length = fields >> 28, (fields >> 24) & 0xF, (fields >> 8) & 0xFFFF
    payload = list(words[1:-1]) + [rng.getrandbits(32)]
    return packet(opcode, flags, payload) if length + 1 == len(payload) else words


def bad_crc(words, rng):
    words = list(words)
    index = rng.randint(1, len(words) - 1)
    words[index] ^= 1 << (rng.randint(0, 31) if index < len(words) - 1 else rng.randint(0, 15))
    return words


@cocotb.test()
async def test_header_crc_each_type(dut):
    await error_case(dut, bad_header, "header CRC error")


@cocotb.test()
async def test_length_each_type(dut):
    await error_case(dut, bad_length, "wrong length")


@cocotb.test()
async def test_payload_crc_each_type(dut):
    await error_case(dut, bad_crc, "payload CRC error")


@cocotb.test()
async def test_format_errors(dut):
    bench = ScanBench(dut)
    await bench.start()
    rng = random.Random(22)
    configs = random_configs(rng, bench.num_nodes, shifts=16)
    patterns = await configure(bench, rng, configs)
    # unknown opcode, flags on a non-PATTERN, PATTERN flag bit 3
    bench.submit(packet(7, 0, [1, 2, 3]))
    bench.submit(packet(STATUS, 1, [0] * bench.num_nodes))
    bench.submit(packet(PATTERN, 8, patterns[0][1:-1]))
    await bench.quiet()
    assert bench.model.counters[DROP_LENGTH] >= 3
    await recover(bench, rng, configs, patterns[-1])
    bench.check_timing()


@cocotb.test()
async def test_config_rules(dut):
    """CONFIGs that break a rule are dropped whole, counted, and leave the head unconfigured."""
    bench = ScanBench(dut)
    await bench.start()
    rng = random.Random(24)
    configs = random_configs(rng, bench.num_nodes, shifts=16)
    patterns = await configure(bench, rng, configs)
    broken = [
        # normal mode with eight outputs on a 5-bit slot
        [NodeConfig(True, 5, 3, False, 0, 8)] + configs[1:],
        # compare mode whose width leaves no stimulus bit
        [NodeConfig(True, 4, 1, True, 0, 8)] + configs[1:],
        # a reserved bit set
        [NodeConfig(True, 4, 2, False, 0, 8, reserved=2)] + configs[1:],
        # a disabled node with a field set
        [NodeConfig(False, 3, 0, False, 0, 0)] + configs[1:],
        # no node enabled
        [DISABLED] * bench.num_nodes,
    ]
    for words in broken:
        before = bench.model.counters[DROP_CFG_REJECT]
        bench.submit(bench.model.config_packet(words))
        # skipped while unconfigured
        bench.submit(bench.model.random_pattern(rng, FLAG_CAPTURE))
        bench.submit(status_packet(bench))
        await bench.quiet()
        assert bench.model.counters[DROP_CFG_REJECT] == before + 1
        assert not bench.model.configured
        await recover(bench, rng, configs, patterns[-1])
    bench.check_timing()


@cocotb.test()
async def test_dropped_config(dut):
    bench = ScanBench(dut)
    await bench.start()
    rng = random.Random(23)
    model = bench.model
    configs = random_configs(rng, bench.num_nodes, shifts=16, warmup=0)
    patterns = await configure(bench, rng, configs)
    # the lost CONFIG changes every warm-up count, so the old PATTERN length still fits
    changed = [copy.copy(c) for c in configs]
    for cfg in changed:
        if cfg.enabled:
            cfg.warmup = 0 if cfg.warmup else 2
    for corrupt in (bad_crc, bad_header):
        words = corrupt(model.config_packet(changed), rng)
        bench.submit(words)
        for words in patterns:
            bench.submit(words)
        bench.submit(model.flush_packet())
        bench.submit(status_packet(bench))
        await bench.quiet()
        assert model.counters[DROP_UNCONFIGURED] >= 2
        bench.check_cores()
        bench.submit(model.config_packet(changed))
        await recover(bench, rng, changed, model.random_pattern(rng, FLAG_CAPTURE))
    bench.check_timing()


async def compare_recovery(dut, defect):
    bench = ScanBench(dut)
    await bench.start()
    rng = random.Random(24)
    model = bench.model
    configs = compare_configs(rng, bench.num_nodes)
    bench.submit(model.config_packet(configs))
    bench.submit(model.mask_packet(x_free_masks(model)))
    await bench.quiet()
    if defect:
        bench.core(1).defect_chain.value = 0
        bench.core(1).defect_position.value = 5
        bench.core(1).defect.value = 1
        model.cores[1].defects.append((0, 5))
    # the tester's expected values come from a good machine over the planned sequence
    good = copy.deepcopy(model)
    good.cores[1].defects = []
    planned = []
    for index in range(4):
        words = with_expected(good, good.random_pattern(rng, FLAG_CAPTURE))
        good.feed(words)
        planned.append(words)
    flush = with_expected(good, good.flush_packet())
    # pattern 2 is lost; the tester re-sends 0 with discard-unload, then 1 and 2
    lost = bad_crc(planned[2], rng)
    stream = [planned[0], planned[1], lost,
              packet(PATTERN, FLAG_CAPTURE | FLAG_DISCARD, planned[0][1:-1]),
              planned[1], planned[2], planned[3], flush]
    for words in stream:
        bench.submit(words)
    status = bench.submit(status_packet(bench))[0]
    await bench.quiet()
    fails = [n for n in range(bench.num_nodes) if status.words[1 + n] >> 31]
    dut._log.info(f"defect {defect}: model fails {fails}, node 1 status {status.words[2]:08x}")
    if defect:
        assert fails == [1], "the model should see only the planted defect"
        assert int(dut.sts_scan_fail.value) == 1
    else:
        assert not fails, "the model sees a false fail"
        assert int(dut.sts_scan_fail.value) == 0
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_compare_recovery_no_false_fail(dut):
    await compare_recovery(dut, defect=False)


@cocotb.test()
async def test_compare_recovery_real_defect(dut):
    await compare_recovery(dut, defect=True)


def not_header(rng):
    """A random word whose low byte is not the CRC-8 of the rest, so a hunt passes over it."""
    upper = rng.getrandbits(24)
    return upper << 8 | (crc8(upper) ^ rng.randint(1, 255))


def blind_packet(rng, opcode, flags, length):
    """A packet with a good header and CRC-16 in which no payload word reads as a good header, nor the
    trailer when there is a payload word to change, so a length drop and a skip by length both resume at
    the next packet."""
    payload = [not_header(rng) for _ in range(length)]
    while True:
        words = [header(opcode, flags, length)] + payload
        last = trailer(words)
        if (last & 0xFF) != crc8(last >> 8) or not payload:
            return words + [last]
        payload[-1] = not_header(rng)


def host_counters(value):
    return [(value >> (8 + 8 * cause)) & 0xFF for cause in range(DROP_CAUSES)]


@cocotb.test()
async def test_unconfigured_after_reset(dut):
    """From reset to the first CONFIG every MASK, PATTERN and FLUSH is counted once as unconfigured whatever
    its length, nothing reaches the nodes or the capture sequencer, and the first CONFIG then works. The
    head leaves reset hunting, so it drops each MASK before the first STATUS as one word and hunts over its
    payload, which enters resync but counts no header CRC drop. The STATUS ends the hunt, and the packets
    after it are skipped by the length in their headers. Drop counters, UNCONFIGURED and RESYNC must read
    as the model gives them."""
    bench = ScanBench(dut)
    await bench.start()
    jtag = FrJtag(dut)
    await jtag.trst()
    rng = random.Random(25)
    model = bench.model
    # the largest length goes with PATTERN only, to keep the run short
    lengths = [0, 1, 2, 3, 4, 5, 7, 8, 31, 32, 33, 255, 256]
    sent = 0
    header_indexes = []
    # the pad model may log a request in the first cycle of the simulation, from random initial state
    before_requests = len(bench.request_log)
    for opcode in (MASK, PATTERN, FLUSH):
        flag_choices = [0, FLAG_CAPTURE, FLAG_DISCARD | FLAG_CAPTURE, FLAG_UNLOAD_ONLY] if opcode == PATTERN else [0]
        for length in lengths + ([65535] if opcode == PATTERN else []):
            header_indexes.append(bench._tx_count)
            bench.submit(blind_packet(rng, opcode, rng.choice(flag_choices), length))
            sent += 1
        bench.submit(status_packet(bench))
        await bench.quiet(timeout=80000)
        counters, unconfigured, resync = await host_state(jtag)
        dut._log.info(f"after the opcode {opcode} packets: drop counters {counters}, UNCONFIGURED {unconfigured}, "
                      f"RESYNC {resync}, model {model_state(model)}")
        assert (counters, unconfigured, resync) == model_state(model), \
            f"after the opcode {opcode} packets: drop counters, UNCONFIGURED and RESYNC read " \
            f"{(counters, unconfigured, resync)}, model {model_state(model)}"
    assert sum(counters) == sent, f"{sent} packets dropped, counters {counters} sum to {sum(counters)}"
    assert counters[DROP_LENGTH] + counters[DROP_UNCONFIGURED] == sent, f"drop counters {counters}"
    requests = bench.request_log[before_requests:]
    headers = [bench.accepted[i] for i in header_indexes if i < len(bench.accepted)]
    assert not requests, f"capture requests (cycle, domain, pulses) {requests[:8]} before the first CONFIG; " \
                         f"blind headers taken at cycles {headers}"
    bench.check_cores()

    # the first CONFIG after all that
    configs = random_configs(rng, bench.num_nodes, shifts=16, warmup=2)
    bench.submit(model.config_packet(configs))
    bench.submit(model.mask_packet(x_free_masks(model)))
    for _ in range(2):
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(model.flush_packet())
    bench.submit(status_packet(bench))
    await bench.quiet()
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_wrong_length_unconfigured(dut):
    """After a dropped CONFIG the head is unconfigured and skips a MASK, PATTERN or FLUSH of any length by
    its header as unconfigured. In resync a wrong length is a length drop and a hunt, and one of the right
    length is skipped and counted as resync. The wrong lengths in resync are sent as headers alone, because
    a hunt over payload words with a bad CRC-8 makes the head unconfigured."""
    bench = ScanBench(dut)
    await bench.start()
    jtag = FrJtag(dut)
    await jtag.trst()
    rng = random.Random(26)
    model = bench.model
    configs = random_configs(rng, bench.num_nodes, shifts=16, warmup=2)
    await configure(bench, rng, configs)
    geometry = model.geometry
    right = {MASK: geometry.mask_words, PATTERN: geometry.pattern_words, FLUSH: geometry.flush_words}

    async def probe(label, longest, bare_wrong=False):
        for opcode in (MASK, PATTERN, FLUSH):
            lengths = sorted({right[opcode], right[opcode] + 1, max(0, right[opcode] - 1), 1})
            if opcode == longest:
                lengths.append(65535)
            elif opcode == PATTERN:
                lengths.append(4096)
            for length in lengths:
                if bare_wrong and length != right[opcode]:
                    bench.submit([header(opcode, 0, length)])
                else:
                    bench.submit(blind_packet(rng, opcode, 0, length))
        bench.submit(status_packet(bench))
        await bench.quiet(timeout=80000, check=False)
        counters = host_counters(await jtag.read_seg(SEG_HOST))
        dut._log.info(f"{label}: drop counters {counters}, model {model.counters}")
        return counters

    problems = []
    # unconfigured: a CONFIG with the same words but a bad CRC-16
    words = model.config_packet(configs)
    words[-1] ^= 1
    bench.submit(words)
    counters = await probe("after a dropped CONFIG", PATTERN)
    if counters != model.counters:
        problems.append(f"unconfigured: drop counters {counters}, model {model.counters}")
    bench.submit(model.config_packet(configs))
    bench.submit(model.mask_packet(x_free_masks(model)))
    await bench.quiet(check=False)

    # resync: a PATTERN with a bad CRC-16
    words = model.random_pattern(rng, FLAG_CAPTURE)
    words[2] ^= 1 << 5
    bench.submit(words)
    counters = await probe("in resync", None, bare_wrong=True)
    if not model.configured or model.counters[DROP_HDR_CRC]:
        problems.append(f"stimulus: the resync probe left the model unconfigured or counted a header CRC drop "
                        f"(counters {model.counters})")
    if counters != model.counters:
        problems.append(f"resync: drop counters {counters}, model {model.counters}")
    bench.submit(model.config_packet(configs))
    bench.submit(model.mask_packet(x_free_masks(model)))
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(model.flush_packet())
    bench.submit(status_packet(bench))
    await bench.quiet(check=False)
    assert not problems, "\n  ".join(problems)
    bench.check_returned()
    bench.check_cores()
    bench.check_timing()


async def host_state(jtag):
    value = await jtag.read_seg(SEG_HOST)
    return host_counters(value), field(value, HOST_UNCONFIGURED, 1), field(value, HOST_RESYNC, 1)


def model_state(model):
    return list(model.counters), int(not model.configured), int(model.resync)


async def state_problems(jtag, model, label):
    seen = await host_state(jtag)
    expected = model_state(model)
    if seen != expected:
        return [f"{label}: drop counters, UNCONFIGURED and RESYNC read {seen}, model {expected}"]
    return []


def hunt_words(words):
    """Check that no word of words reads as a good header, so a hunt passes over all of them."""
    found = [i for i, word in enumerate(words) if decode_header(word).crc_ok]
    return [f"stimulus: words {found} of a stretch that a hunt should pass over read as good headers"] if found \
        else []


@cocotb.test()
async def test_lost_header_behind_each_hunt_start(dut):
    """A hunt starts from a format error, a wrong STATUS length or a CONFIG of the wrong length, each a
    header alone, and the header of the compare PATTERN right behind it has a bad CRC-8. The hunt counts
    that word as a header CRC drop and the head goes unconfigured and into resync, so the PATTERN after the
    lost one is dropped as one word and commits nothing against chains that the lost one never loaded. The
    same lost header behind a CONFIG rejected by a rule, which is dropped whole and starts no hunt, starts
    a hunt of its own. The tester recovers CONFIG first, and a good core ends with no sticky fail."""
    bench = ScanBench(dut)
    await bench.start()
    jtag = FrJtag(dut)
    await jtag.trst()
    rng = random.Random(27)
    model = bench.model
    nodes = bench.num_nodes
    configs = compare_configs(rng, nodes)
    starts = {
        "format error": [header(STATUS, 1, nodes)],
        "wrong STATUS length": [header(STATUS, 0, nodes + 1)],
        "CONFIG of the wrong length": [header(CONFIG, 0, nodes + 1)],
        "CONFIG rejected by a rule": model.config_packet([DISABLED] * nodes),
    }
    problems = []
    for label, stray in starts.items():
        bench.submit(model.config_packet(configs))
        bench.submit(model.mask_packet(x_free_masks(model)))
        bench.submit(packet(CLEAR))
        await bench.quiet()
        # the tester's expected values come from a good machine over the planned sequence
        good = copy.deepcopy(model)
        planned = []
        for _ in range(4):
            words = with_expected(good, good.random_pattern(rng, FLAG_CAPTURE))
            good.feed(words)
            planned.append(words)
        flush = with_expected(good, good.flush_packet())
        lost = list(planned[2])
        lost[0] ^= LENGTH_BIT
        before = list(model.counters)
        for words in (planned[0], planned[1], stray + lost, planned[3]):
            bench.submit(words)
        probe = bench.submit(status_packet(bench))[0]
        await bench.quiet()
        if model.counters[DROP_HDR_CRC] != before[DROP_HDR_CRC] + 1 or \
                model.counters[DROP_UNCONFIGURED] <= before[DROP_UNCONFIGURED] or \
                probe.status & (ST_UNCONFIGURED | ST_RESYNC) != ST_UNCONFIGURED | ST_RESYNC:
            problems.append(f"model, {label}: counters {before} -> {model.counters}, probe status {probe.status:02x}")
        problems += await state_problems(jtag, model, f"{label}, before the recovery")
        # pattern 2 is lost: CONFIG, pattern 0 with discard-unload, MASK, then 1 onwards
        recovery = [model.config_packet(configs), packet(PATTERN, FLAG_CAPTURE | FLAG_DISCARD, planned[0][1:-1]),
                    model.mask_packet(x_free_masks(model)), planned[1], planned[2], planned[3], flush]
        for words in recovery:
            bench.submit(words)
        status = bench.submit(status_packet(bench))[0]
        await bench.quiet()
        fails = [n for n in range(nodes) if status.words[1 + n] >> 31]
        dut._log.info(f"{label}: drop counters {model.counters}, model fails {fails}, "
                      f"sts_scan_fail {int(dut.sts_scan_fail.value)}")
        if fails:
            problems.append(f"model, {label}: nodes {fails} fail after the recovery")
        if int(dut.sts_scan_fail.value):
            problems.append(f"{label}: a good core ends with a sticky fail")
        problems += await state_problems(jtag, model, f"{label}, after the recovery")
        bench.check_cores()
    assert not problems, "lost header behind a hunt start:\n  " + "\n  ".join(problems)
    bench.check_timing()


@cocotb.test()
async def test_hunt_finds_header_at_once(dut):
    """A hunt whose first word is a good header passes over no word, so the head stays configured: after a
    format error and a wrong STATUS or CLEAR length the PATTERN right behind is taken and commits, and after a
    PATTERN of the wrong length the PATTERN right behind is skipped in resync by its length."""
    bench = ScanBench(dut)
    await bench.start()
    jtag = FrJtag(dut)
    await jtag.trst()
    rng = random.Random(28)
    model = bench.model
    nodes = bench.num_nodes
    configs = random_configs(rng, nodes, shifts=16, warmup=1)
    await configure(bench, rng, configs)
    problems = []
    cases = [("format error", header(STATUS, 3, nodes), ST_COMMIT),
             ("wrong STATUS length", header(STATUS, 0, nodes + 1), ST_COMMIT),
             ("wrong CLEAR length", header(CLEAR, 0, 1), ST_COMMIT),
             ("wrong PATTERN length", header(PATTERN, 0, model.geometry.pattern_words + 1), None)]
    for label, stray, status in cases:
        before = list(model.counters)
        returned = bench.submit([stray] + model.random_pattern(rng, FLAG_CAPTURE))
        probe = bench.submit(status_packet(bench))[0]
        await bench.quiet()
        expected_status = [status] if status is not None else []
        if [entry.status & (ST_COMMIT | ST_UNCONFIGURED) for entry in returned] != expected_status or \
                model.counters[DROP_HDR_CRC] != before[DROP_HDR_CRC] or probe.status & ST_UNCONFIGURED:
            problems.append(f"model, {label}: returned status {[entry.status for entry in returned]}, counters "
                            f"{before} -> {model.counters}, probe status {probe.status:02x}")
        problems += await state_problems(jtag, model, label)
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE | FLAG_DISCARD))
        await bench.quiet()
    dut._log.info(f"drop counters {model.counters}")
    assert not problems, "hunt that finds a header at once:\n  " + "\n  ".join(problems)
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_one_header_crc_drop_per_hunt(dut):
    """A hunt counts at most one header CRC drop. A format error followed by a lost PATTERN and a run of
    words with bad CRC-8s counts one, and a lost PATTERN on its own counts one, its payload included. A
    hunt ends when a header is taken by its length, so after a STATUS or a CONFIG the next hunt counts
    its own bad word, whether a bad CRC-8, a format error or a wrong length started it."""
    bench = ScanBench(dut)
    await bench.start()
    jtag = FrJtag(dut)
    await jtag.trst()
    rng = random.Random(29)
    model = bench.model
    nodes = bench.num_nodes
    configs = random_configs(rng, nodes, shifts=16, warmup=1)
    await configure(bench, rng, configs)
    problems = []
    noise = [not_header(rng) for _ in range(40)]
    lost = model.random_pattern(rng)
    lost[0] ^= LENGTH_BIT
    lost[1:-1] = [not_header(rng) for _ in lost[1:-1]]
    problems += hunt_words(lost + noise)
    stages = [("format error, lost PATTERN and noise", [header(STATUS, 1, nodes)] + lost + noise + lost[:1], 1),
              ("STATUS ends the hunt, then one bad word", status_packet(bench) + noise[:1], 1),
              ("recovery, then a lost PATTERN alone", model.config_packet(configs) + lost, 1),
              ("STATUS ends the hunt, then a format error and noise", status_packet(bench)
               + [header(STATUS, 1, nodes)] + noise[:3], 1),
              ("recovery, then a wrong MASK length and noise", model.config_packet(configs)
               + [header(MASK, 0, model.geometry.mask_words + 1)] + noise[:3], 1)]
    for label, words, rise in stages:
        before = model.counters[DROP_HDR_CRC]
        bench.submit(words)
        bench.submit(status_packet(bench))
        await bench.quiet()
        if model.counters[DROP_HDR_CRC] != before + rise:
            problems.append(f"model, {label}: header CRC count {before} -> {model.counters[DROP_HDR_CRC]}")
        problems += await state_problems(jtag, model, label)
    bench.submit(model.config_packet(configs))
    bench.submit(model.mask_packet(x_free_masks(model)))
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(model.flush_packet())
    await bench.quiet()
    dut._log.info(f"drop counters {model.counters}")
    assert not problems, "one header CRC drop per hunt:\n  " + "\n  ".join(problems)
    bench.check_cores()
    bench.check_timing()


# The head's rules do not depend on the node count, and these long streams run on the small ring only.
SMALL_RING_ONLY = ("test_unconfigured_after_reset",)

# cocotb tests that fail on the current design, with the reason
KNOWN_FAILURES = {}


@pytest.mark.parametrize("num_nodes", [2, 16])
def test_scan_errors(num_nodes):
    leave_out = set(KNOWN_FAILURES) | (set(SMALL_RING_ONLY) if num_nodes > 2 else set())
    run_cocotb("test_scan_errors", f"tb_n{num_nodes}", num_nodes=num_nodes,
               testcase=cocotb_tests(globals(), leave_out))


if KNOWN_FAILURES:
    @pytest.mark.parametrize("case", [
        pytest.param(case, marks=pytest.mark.xfail(strict=True, raises=AssertionError, reason=reason))
        for case, reason in KNOWN_FAILURES.items()])
    def test_scan_errors_known(case):
        run_known_failure("test_scan_errors", "tb_n2", case, num_nodes=2)
