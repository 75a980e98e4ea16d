# Top tests of the cases worked in the design review of the later changes
import copy
import random

import cocotb
import pytest
from cocotb.triggers import Timer

from fr_jtag import IR_SEGNET, SEG_CAP, SEG_HOST, SEG_TOP, FrJtag, field, set_field
from fr_pads import CLK_PS, ScanBench, cocotb_tests, run_cocotb, run_known_failure
from fr_scan_stimulus import compare, compare_configs, random_configs, width_configs, with_expected, x_free_masks
from model.fr_scan_model import (
    CLEAR, CONFIG, DROP_CAUSES, DROP_HDR_CRC, DROP_LENGTH, DROP_PAYLOAD_CRC, DROP_UNCONFIGURED, FLAG_CAPTURE,
    FLAG_DISCARD, FLUSH, MASK, PATTERN, STATUS, ST_COMMIT, ST_CRC_ERR, ST_DROPPED, ST_RESYNC, crc8, decode_header,
    header, packet, trailer)

# top segment
TOP_PENDING = 22

# host segment
CLEAR_COUNTERS = 1 << 0
HOST_PENDING = 56
HOST_UNCONFIGURED = 57
HOST_RESYNC = 58

# capture segment
SETTLE = (0, 8)
CAP_PENDING = 61

# An update shifted in reaches the head well within this many TCK cycles once the pads are quiet.
CROSSING_TCK = 48

# One bit of the length field, so the header fails its CRC-8.
LENGTH_BIT = 1 << 12


def drop_counters(value):
    return [field(value, 8 + 8 * cause, 8) for cause in range(DROP_CAUSES)]


def lost_pattern(model, rng, alias, at=2):
    """A PATTERN whose header fails its CRC-8 and whose payload word at holds alias. Any 32-bit value is a
    legal payload word, and about one random word in 6,500 passes as a MASK, PATTERN or FLUSH header."""
    words = model.random_pattern(rng)
    words[0] ^= LENGTH_BIT
    words[1 + at] = alias
    return words


async def configured(dut, seed):
    bench = ScanBench(dut, seed=seed)
    await bench.start()
    jtag = FrJtag(dut)
    await jtag.trst()
    rng = random.Random(seed)
    model = bench.model
    configs = random_configs(rng, bench.num_nodes, shifts=16, warmup=2, enable=1.0)
    bench.submit(model.config_packet(configs))
    bench.submit(model.mask_packet(x_free_masks(model)))
    bench.submit(model.random_pattern(rng))
    await bench.quiet()
    return bench, jtag, rng, configs


def recovery(model, rng, configs):
    """What the tester sends after a lost header: CONFIG first, MASK, then a discard-unload PATTERN."""
    return [model.config_packet(configs), model.mask_packet(x_free_masks(model)),
            model.random_pattern(rng, FLAG_DISCARD), model.random_pattern(rng),
            packet(STATUS, 0, [0] * model.num_nodes)]


def returned_opcodes(returned):
    return [(decode_header(entry.words[0]).opcode, entry.status & ST_COMMIT) for entry in returned]


def not_header(rng):
    """A random word whose low byte is not the CRC-8 of the rest, so a hunt passes over it."""
    upper = rng.getrandbits(24)
    return upper << 8 | (crc8(upper) ^ rng.randint(1, 255))


def blind_pattern(rng, length, claimed):
    """A PATTERN header that claims claimed words, then length payload words and a trailer, none of which
    reads as a good header."""
    payload = [not_header(rng) for _ in range(length)]
    while True:
        words = [header(PATTERN, 0, claimed)] + payload
        last = trailer(words)
        if not decode_header(last).crc_ok:
            return words + [last]
        payload[-1] = not_header(rng)


def bad_trailer(words):
    words = list(words)
    words[-1] ^= 1
    return words


async def head_state(jtag):
    """Drop counters, UNCONFIGURED and RESYNC from the host segment, and the top and host PENDING bits."""
    await jtag.idle(CROSSING_TCK)
    seen = await jtag.segnet()
    host = seen[SEG_HOST]
    return ((drop_counters(host), field(host, HOST_UNCONFIGURED, 1), field(host, HOST_RESYNC, 1)),
            (field(seen[SEG_TOP], TOP_PENDING, 1), field(host, HOST_PENDING, 1)))


def model_state(model):
    return list(model.counters), int(not model.configured), int(model.resync)


@cocotb.test()
async def test_hunt_meets_mask_alias(dut):
    """A PATTERN header loses one bit, so the head goes unconfigured and hunts through the payload. Its
    third payload word happens to read as a MASK header of 40 words with a good CRC-8. The hunt found it
    while unconfigured, so the head counts it and drops it as one word, and the CONFIG that the tester
    sends to recover is taken. The network must stay synchronized: the CONFIG and the packets after it
    come back, and the drop counters read, as the model gives them."""
    bench, jtag, rng, configs = await configured(dut, 141)
    model = bench.model
    alias = header(MASK, 0, 40)
    lost = lost_pattern(model, rng, alias)
    before = list(model.counters)
    returned = []
    for words in [lost] + recovery(model, rng, configs):
        returned += bench.submit(words)
    problems = []
    if (CONFIG, ST_COMMIT) not in returned_opcodes(returned):
        problems.append("stimulus: the model returns no committed CONFIG")
    if model.counters[DROP_UNCONFIGURED] != before[DROP_UNCONFIGURED] + 1:
        problems.append(f"stimulus: the model counts {model.counters[DROP_UNCONFIGURED] - before[DROP_UNCONFIGURED]} "
                        f"unconfigured drops, expected the alias alone")
    dut._log.info(f"model returns (opcode, commit) {returned_opcodes(returned)}, drop counters {model.counters}")
    await bench.quiet(cycles=64, check=False)
    counters = drop_counters(await jtag.read_seg(SEG_HOST))
    if counters != model.counters:
        problems.append(f"drop counters {counters}, model {model.counters}")
    bench.check_returned()
    assert not problems, "\n  ".join(problems)


@cocotb.test()
async def test_update_after_status_alias(dut):
    """A PATTERN header loses one bit and its third payload word reads as a STATUS header of 3,000 words
    with a good CRC-8. The head drops that word for its length and hunts on, so it recovers with the
    CONFIG that follows, and every packet after it is sent whole. With the pads quiet, a drop-counter
    clear is shifted in. No packet is in flight, so the clear must be applied within the crossing time."""
    bench, jtag, rng, configs = await configured(dut, 142)
    model = bench.model
    lost = lost_pattern(model, rng, header(STATUS, 0, 3000))
    bench.submit(lost)
    for words in recovery(model, rng, configs):
        bench.submit(words)
    await bench.quiet(cycles=64)
    problems = []
    if not model.configured or model.state != "header":
        problems.append("stimulus: the model head did not recover at a packet boundary")
    if not any(model.counters):
        problems.append("stimulus: no drop counted, so the clear cannot be seen")

    await jtag.open(1 << SEG_TOP | 1 << SEG_HOST)
    await jtag.segnet({SEG_HOST: CLEAR_COUNTERS})
    await jtag.idle(CROSSING_TCK)
    seen = await jtag.segnet()
    pending = (field(seen[SEG_TOP], TOP_PENDING, 1), field(seen[SEG_HOST], HOST_PENDING, 1))
    if pending != (0, 0):
        problems.append(f"top and host PENDING read {pending} with the pads quiet, expected (0, 0)")
    counters = drop_counters(seen[SEG_HOST])
    if any(counters):
        problems.append(f"drop counters {counters} after the clear, expected all zero")
    assert not problems, "update after a STATUS alias:\n  " + "\n  ".join(problems)
    bench.check_timing()


@cocotb.test()
async def test_second_capture_update_restores_field(dut):
    """A capture-segment update that sets SETTLE from 1 to 3 waits behind a packet cut short on the pads.
    A second update then writes SETTLE back to 1, its value before the first. Two capture updates before
    the first is applied: the later replaces the earlier, so SETTLE reads 1 once the packet ends."""
    bench, jtag, rng, _ = await configured(dut, 143)
    model = bench.model
    await jtag.open(1 << SEG_TOP | 1 << SEG_CAP)
    before = field((await jtag.segnet())[SEG_CAP], *SETTLE)
    problems = []
    if before != 1:
        problems.append(f"stimulus: SETTLE reads {before} before the updates, expected its reset value 1")

    words = model.random_pattern(rng)
    bench.submit(words[:3])
    await bench.cycles(40)
    await jtag.segnet({SEG_CAP: set_field(jtag.shadow[SEG_CAP], *SETTLE, 3)})
    await jtag.idle(CROSSING_TCK)
    seen = (await jtag.segnet())[SEG_CAP]
    if field(seen, CAP_PENDING, 1) != 1:
        problems.append("stimulus: the first update is not pending inside the cut packet")
    await jtag.segnet({SEG_CAP: set_field(jtag.shadow[SEG_CAP], *SETTLE, before)})
    await jtag.idle(CROSSING_TCK)

    bench.submit(words[3:])
    await bench.quiet()
    await jtag.idle(CROSSING_TCK)
    seen = (await jtag.segnet())[SEG_CAP]
    if field(seen, CAP_PENDING, 1):
        problems.append("capture PENDING reads 1 once the pads are quiet")
    if field(seen, *SETTLE) != before:
        problems.append(f"SETTLE reads {field(seen, *SETTLE)} after both updates, expected {before} from the later")
    assert not problems, "second capture update:\n  " + "\n  ".join(problems)


async def pending_settle(bench, jtag, rng, value):
    """Cut a PATTERN short on the pads and shift in a SETTLE update, which then waits; returns the rest of
    the PATTERN and the problems seen."""
    words = bench.model.random_pattern(rng)
    bench.submit(words[:3])
    await bench.cycles(40)
    await jtag.segnet({SEG_CAP: set_field(jtag.shadow[SEG_CAP], *SETTLE, value)})
    await jtag.idle(CROSSING_TCK)
    seen = await jtag.segnet()
    problems = []
    if (field(seen[SEG_TOP], TOP_PENDING, 1), field(seen[SEG_CAP], CAP_PENDING, 1)) != (1, 1):
        problems.append(f"stimulus: the SETTLE update to {value} is not pending inside the cut packet")
    # the read above shifts the shadow back in, which replaces the pending update with an equal one; it
    # must reach the clk side before any reset, or it would still be queued on the TCK side
    await jtag.idle(CROSSING_TCK)
    return words[3:], problems


@cocotb.test()
async def test_resets_meet_pending_update(dut):
    """A SETTLE update waits behind a packet cut short on the pads. A trst_n pulse alone leaves the clk
    side as it was, so the update is applied once the packet ends. A second update then waits the same
    way, and rst_n alone resets every clk side register, so it is lost: SETTLE reads its reset value, no
    update is pending, and the first packets after the reset are taken and returned as the model says."""
    bench, jtag, rng, configs = await configured(dut, 144)
    await jtag.open(1 << SEG_TOP | 1 << SEG_CAP)
    rest, problems = await pending_settle(bench, jtag, rng, 3)
    await jtag.trst()
    bench.submit(rest)
    await bench.quiet()
    await jtag.open(1 << SEG_TOP | 1 << SEG_CAP)
    seen = await jtag.segnet()
    if field(seen[SEG_CAP], *SETTLE) != 3 or field(seen[SEG_CAP], CAP_PENDING, 1):
        problems.append(f"after trst_n: SETTLE {field(seen[SEG_CAP], *SETTLE)}, PENDING "
                        f"{field(seen[SEG_CAP], CAP_PENDING, 1)}, expected 3 and 0")

    _, found = await pending_settle(bench, jtag, rng, 5)
    problems += found
    await bench.reset()
    jtag.after_clk_reset()
    model = bench.model
    bench.submit(model.config_packet(configs))
    bench.submit(model.random_pattern(rng))
    await bench.quiet()
    await jtag.idle(CROSSING_TCK)
    seen = await jtag.segnet()
    if field(seen[SEG_CAP], *SETTLE) != 1 or field(seen[SEG_CAP], CAP_PENDING, 1):
        problems.append(f"after rst_n: SETTLE {field(seen[SEG_CAP], *SETTLE)}, PENDING "
                        f"{field(seen[SEG_CAP], CAP_PENDING, 1)}, expected 1 and 0")
    assert not problems, "resets with a pending update:\n  " + "\n  ".join(problems)
    bench.check_timing()


@cocotb.test()
async def test_update_during_failing_config(dut):
    """A CONFIG with a bad CRC-16 is cut short on the pads while a drop-counter clear is shifted in. The
    CONFIG was in flight, so it is taken whole, dropped and counted before the clear. Then a MASK is
    skipped while unconfigured, after the clear, and a good CONFIG and a PATTERN follow."""
    bench, jtag, rng, configs = await configured(dut, 145)
    model = bench.model
    await jtag.open(1 << SEG_TOP | 1 << SEG_HOST)
    bad = model.config_packet(configs)
    bad[-1] ^= 1
    bench.submit(bad[:2])
    await bench.cycles(40)
    await jtag.segnet({SEG_HOST: CLEAR_COUNTERS})
    await jtag.idle(CROSSING_TCK)
    seen = await jtag.segnet()
    problems = []
    pending = (field(seen[SEG_TOP], TOP_PENDING, 1), field(seen[SEG_HOST], HOST_PENDING, 1))
    if pending != (1, 1):
        problems.append(f"top and host PENDING read {pending} inside the CONFIG, expected (1, 1)")
    bench.submit(bad[2:])
    model.counters = [0] * DROP_CAUSES
    mask = packet(MASK, 0, [0] * (2 * model.num_nodes))
    bench.submit(mask)
    bench.submit(model.config_packet(configs))
    bench.submit(model.random_pattern(rng))
    await bench.quiet()
    await jtag.idle(CROSSING_TCK)
    seen = await jtag.segnet()
    counters = drop_counters(seen[SEG_HOST])
    if counters != model.counters:
        problems.append(f"drop counters {counters}, model with the clear after the bad CONFIG {model.counters}")
    assert not problems, "update during a failing CONFIG:\n  " + "\n  ".join(problems)


@cocotb.test()
async def test_update_meets_back_to_back_pair(dut):
    """Two STATUS packets with bad CRC-16s are offered back to back while a drop-counter clear crosses to
    clk, swept so that the clear lands on every word of the pair. The pads may pause only before a
    header, and the clear is applied at that pause: two drops counted after it when the first header
    was held, one when the pause follows the first trailer. A pair that runs through had the clear
    applied before it (two counted) or after it (none)."""
    bench, jtag, rng, _ = await configured(dut, 146)
    model = bench.model
    await jtag.open(1 << SEG_TOP | 1 << SEG_HOST)
    vector, length = jtag.segnet_vector({SEG_HOST: CLEAR_COUNTERS})
    tms, tdi = jtag.ir_sequence(IR_SEGNET)
    dr_tms, dr_tdi, _, update_edge = jtag.dr_sequence(length, vector)
    update_edge += len(tms)
    tms += dr_tms + [0] * 8
    tdi += dr_tdi + [0] * 8
    single = packet(STATUS, 0, [0] * model.num_nodes)
    single[-1] ^= 1
    words = single + single
    problems = []
    outcomes = []
    for delay in [d for d in range(76, 94) for _ in range(2)]:
        first = bench.queue.stop

        async def offer(wait_ps):
            await Timer(wait_ps, unit="ps")
            bench.submit(words, model=False)

        def at_rise(index, delay=delay):
            if index == update_edge:
                cocotb.start_soon(offer(delay * CLK_PS + rng.randrange(1, CLK_PS)))

        await jtag.bitbang(tms, tdi, at_rise)
        jtag.synced_idle()
        await bench.quiet(cycles=8, check=False)
        offered = bench.offer_cycle(first)
        cycles = bench.accepted[len(bench.accepted) - len(words):]
        pauses = [offset for offset in range(len(words) - 1) if cycles[offset + 1] > cycles[offset] + 1]
        gaps = [cycles[offset + 1] - cycles[offset] for offset in pauses]
        counted = drop_counters((await jtag.segnet())[SEG_HOST])[DROP_PAYLOAD_CRC]
        held = cycles[0] > offered
        outcomes.append((delay, held, pauses, gaps, counted))
        inside = [offset for offset in pauses if offset != len(single) - 1]
        if inside:
            problems.append(f"delay {delay}: the pads paused after word {inside[0]} of the pair")
        if held and (pauses or counted != 2):
            problems.append(f"delay {delay}: first header held, pauses after words {pauses}, {counted} counted")
        if not held and pauses and counted != 1:
            problems.append(f"delay {delay}: pause after the first trailer, but {counted} counted after the clear")
        if not held and not pauses and counted == 1:
            problems.append(f"delay {delay}: the pair ran through, but one drop counted after the clear")
    dut._log.info(f"(delay, held, pauses, gaps, counted) per trial: {outcomes}")
    kinds = {(held, bool(pauses)) for _, held, pauses, _, _ in outcomes}
    if not {(True, False), (False, True), (False, False)} <= kinds:
        problems.append(f"stimulus: the sweep saw only the outcomes (held, paused) {sorted(kinds)}")
    assert not problems, "update meeting a back-to-back pair:\n  " + "\n  ".join(problems[:12])
    bench.check_timing()


@cocotb.test()
async def test_update_during_hunt_meets_alias(dut):
    """A drop-counter clear is shifted in while the pads are cut right behind a word that passes as a MASK
    header of 40 words. A hunt found that word and the head drops it, so the pads count it as one word:
    both are at a boundary, and the clear is applied within the crossing time without waiting for the
    alias's length. This is done behind a lost PATTERN header, with the head unconfigured, and right behind
    a format error, with the head configured and the alias dropped for its length."""
    bench, jtag, rng, configs = await configured(dut, 147)
    model = bench.model
    await jtag.open(1 << SEG_TOP | 1 << SEG_HOST)
    alias = header(MASK, 0, 40)
    lost = lost_pattern(model, rng, alias)
    # (label, words, cut after, counter and its rise up to the cut)
    cases = [("behind a lost PATTERN header", lost, 4, DROP_UNCONFIGURED, 1),
             ("right behind a format error", [header(STATUS, 1, model.num_nodes), alias], 2, DROP_LENGTH, 2)]
    problems = []
    for label, words, cut, cause, rise in cases:
        bench.submit(words[:cut], model=False)
        before = list(model.counters)
        if model.feed(words[:cut]) or not model.hunting or model.counters[cause] != before[cause] + rise:
            problems.append(f"stimulus, {label}: the model does not drop the alias in a hunt "
                            f"(counters {before} -> {model.counters})")
        if any(decode_header(word).crc_ok for word in words[1:cut - 1]):
            problems.append(f"stimulus, {label}: a word before the alias reads as a good header")
        await bench.cycles(40)
        await jtag.segnet({SEG_HOST: CLEAR_COUNTERS})
        await jtag.idle(CROSSING_TCK)
        seen = await jtag.segnet()
        pending = (field(seen[SEG_TOP], TOP_PENDING, 1), field(seen[SEG_HOST], HOST_PENDING, 1))
        if pending != (0, 0):
            problems.append(f"{label}: top and host PENDING read {pending} with the pads cut behind the alias, "
                            f"expected (0, 0)")
        counters = drop_counters(seen[SEG_HOST])
        if any(counters):
            problems.append(f"{label}: drop counters {counters} after the clear, expected all zero")
        model.counters = [0] * DROP_CAUSES
        bench.submit(words[cut:])
        for more in recovery(model, rng, configs):
            bench.submit(more)
        await bench.quiet(cycles=64)
        await jtag.idle(CROSSING_TCK)
        counters = drop_counters((await jtag.segnet())[SEG_HOST])
        if counters != model.counters:
            problems.append(f"{label}: drop counters {counters} after the recovery, model with the clear behind "
                            f"the alias {model.counters}")
    assert not problems, "update during a hunt that meets an alias:\n  " + "\n  ".join(problems)
    bench.check_timing()


@cocotb.test()
async def test_clk_reset_mid_packet_alias(dut):
    """rst_n pulses while a PATTERN is on the pads, and the pads then go on with the rest of it, which holds
    a payload word that passes as a MASK header of 40 words. The head leaves reset unconfigured and
    hunting, with the hunt's header CRC drop taken as counted, so the payload words with a bad CRC-8 in
    front of the alias count nothing. The alias is counted as unconfigured and dropped as one word, and the
    recovery CONFIG behind the PATTERN is taken."""
    bench, jtag, rng, _ = await configured(dut, 148)
    model = bench.model
    wide = width_configs(bench.num_nodes, [16] * bench.num_nodes, shifts=16, warmup=2)
    bench.submit(model.config_packet(wide))
    bench.submit(model.mask_packet(x_free_masks(model)))
    await bench.quiet()
    words = model.random_pattern(rng)
    sent = 2
    words[sent + 2] = header(MASK, 0, 40)
    bench.submit(words[:sent], model=False)
    await bench.cycles(40)
    await bench.reset()
    jtag.after_clk_reset()
    rest = words[sent:]
    problems = []
    if any(decode_header(word).crc_ok for word in rest[:2]):
        problems.append("stimulus: a word before the alias reads as a good header")
    returned = bench.submit(rest)
    # the reset cleared the model's geometry, so the recovery is built once its CONFIG is fed
    returned += bench.submit(model.config_packet(wide))
    for more in recovery(model, rng, wide)[1:]:
        returned += bench.submit(more)
    if (CONFIG, ST_COMMIT) not in returned_opcodes(returned):
        problems.append("stimulus: the model returns no committed CONFIG")
    if model.counters[DROP_HDR_CRC] or model.counters[DROP_UNCONFIGURED] < 1:
        problems.append(f"stimulus: model counters {model.counters}, expected no header CRC drop and the alias")
    await bench.quiet(cycles=64)
    counters = drop_counters(await jtag.read_seg(SEG_HOST))
    dut._log.info(f"drop counters {counters}, model {model.counters}")
    if counters != model.counters:
        problems.append(f"drop counters {counters}, model {model.counters}")
    assert not problems, "clk reset in a packet with an alias behind:\n  " + "\n  ".join(problems)
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_clk_reset_alias_first_then_update(dut):
    """rst_n pulses inside a PATTERN, and the first word on the pads after the reset passes as a MASK header
    of 40 words. The head leaves reset hunting, so it counts that word as unconfigured and drops it as one
    word, and the pads count it as one word too. A drop-counter clear shifted in after the reset, with the
    pads cut right behind the alias, is applied within the crossing time. The rest of the PATTERN has bad
    CRC-8s, which count no header CRC drop in the hunt that the reset started, and the recovery CONFIG
    behind it is taken."""
    bench, jtag, rng, _ = await configured(dut, 149)
    model = bench.model
    wide = width_configs(bench.num_nodes, [16] * bench.num_nodes, shifts=16, warmup=2)
    bench.submit(model.config_packet(wide))
    bench.submit(model.mask_packet(x_free_masks(model)))
    await bench.quiet()
    await jtag.open(1 << SEG_TOP | 1 << SEG_HOST)
    length = model.geometry.pattern_words
    words = blind_pattern(rng, length, length)
    sent = 2
    words[sent] = header(MASK, 0, 40)
    bench.submit(words[:sent], model=False)
    await bench.cycles(40)
    await bench.reset()
    jtag.after_clk_reset()

    problems = []
    if bench.submit(words[sent:sent + 1]) or model.counters != [0, 0, 0, 0, 1, 0] or not model.hunting:
        problems.append(f"stimulus: the model does not drop the alias as one word after the reset "
                        f"(counters {model.counters})")
    await bench.cycles(40)
    state, pending = await head_state(jtag)
    if state != model_state(model):
        problems.append(f"behind the alias: drop counters, UNCONFIGURED and RESYNC read {state}, model "
                        f"{model_state(model)}")
    await jtag.segnet({SEG_HOST: CLEAR_COUNTERS})
    state, pending = await head_state(jtag)
    model.counters = [0] * DROP_CAUSES
    if pending != (0, 0):
        problems.append(f"top and host PENDING read {pending} with the pads cut behind the alias, expected (0, 0)")
    if state != model_state(model):
        problems.append(f"after the clear: drop counters, UNCONFIGURED and RESYNC read {state}, model "
                        f"{model_state(model)}")

    bench.submit(words[sent + 1:])
    await bench.quiet(cycles=64)
    state, _ = await head_state(jtag)
    if model.counters[DROP_HDR_CRC]:
        problems.append(f"stimulus: the model counts a header CRC drop in the hunt from reset ({model.counters})")
    if state != model_state(model):
        problems.append(f"after the rest of the PATTERN: drop counters, UNCONFIGURED and RESYNC read {state}, "
                        f"model {model_state(model)}")
    # the reset cleared the model's geometry, so the recovery is built once its CONFIG is fed
    returned = bench.submit(model.config_packet(wide))
    for more in recovery(model, rng, wide)[1:]:
        returned += bench.submit(more)
    returned += bench.submit(bad_trailer(packet(STATUS, 0, [0] * model.num_nodes)))
    if (CONFIG, ST_COMMIT) not in returned_opcodes(returned):
        problems.append("stimulus: the model returns no committed CONFIG")
    await bench.quiet(cycles=64)
    state, _ = await head_state(jtag)
    dut._log.info(f"drop counters, UNCONFIGURED and RESYNC {state}, model {model_state(model)}")
    if state != model_state(model):
        problems.append(f"after the recovery: drop counters, UNCONFIGURED and RESYNC read {state}, model "
                        f"{model_state(model)}")
    assert not problems, "clk reset with an alias as the first word:\n  " + "\n  ".join(problems)
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_failed_status_or_clear_keeps_pending(dut):
    """A STATUS, and in a second run a CLEAR, with a bad CRC-16 between compare PATTERNs n and n + 1. A
    STATUS or CLEAR without COMMIT changes nothing in the nodes, so the responses of the last two shifts
    of n stay pending and are compared in the first two slots of n + 1. A defect in cell 0 of chain 0 of
    node 1's core is captured only at the end of n - 1, so it shows only in the last shift of n, and node 1
    must report a sticky fail with pattern 1 (n, counted from the CLEAR) and shift 15."""
    bench = ScanBench(dut, seed=150)
    await bench.start()
    rng = random.Random(150)
    model = bench.model
    nodes = bench.num_nodes
    target = 1
    configs = compare_configs(rng, nodes)
    # node 1 has the largest span, so the responses of its last two shifts land in the next PATTERN
    configs[target] = compare(3, 1, 16, warmup=3)
    bench.submit(model.config_packet(configs))
    bench.submit(model.mask_packet(x_free_masks(model)))
    await bench.quiet()
    bench.core(target).defect_chain.value = 0
    bench.core(target).defect_position.value = 0
    bench.core(target).defect.value = 1
    model.cores[target].defects.append((0, 0))

    problems = []
    for label in ("STATUS", "CLEAR"):
        bench.submit(packet(CLEAR))
        await bench.quiet()
        # the tester's expected values come from a good machine over the planned sequence
        good = copy.deepcopy(model)
        good.cores[target].defects = []
        failed = bad_trailer(packet(STATUS, 0, [0] * nodes) if label == "STATUS" else packet(CLEAR))
        steps = [lambda: good.random_pattern(rng, FLAG_CAPTURE), lambda: good.random_pattern(rng),
                 lambda: failed, lambda: good.random_pattern(rng), lambda: good.flush_packet()]
        planned = []
        for make in steps:
            words = make()
            if decode_header(words[0]).opcode in (PATTERN, FLUSH):
                words = with_expected(good, words)
            good.feed(words)
            planned.append(words)
        returned = []
        for words in planned:
            returned += bench.submit(words)
        status = bench.submit(packet(STATUS, 0, [0] * nodes))[0]
        await bench.quiet()
        expected = [0] * nodes
        expected[target] = (1 << 31) | (1 << 16) | 15
        if len(returned) != len(planned) or not returned[2].status & ST_CRC_ERR:
            problems.append(f"stimulus, {label}: the model does not return the failed {label} without COMMIT")
        if status.words[1:-1] != expected:
            problems.append(f"model, {label}: STATUS words {[f'{w:08x}' for w in status.words[1:-1]]}, expected "
                            f"{[f'{w:08x}' for w in expected]}")
        if int(dut.sts_scan_fail.value) != 1:
            problems.append(f"{label}: sts_scan_fail is low after the defect was compared")
        dut._log.info(f"{label}: node STATUS words {[f'{w:08x}' for w in status.words[1:-1]]}")
    bench.check_returned()
    assert not problems, "failed STATUS or CLEAR between compare patterns:\n  " + "\n  ".join(problems)
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_update_waits_for_claimed_length(dut):
    """A PATTERN header with a good CRC-8 claims 1,000 words more than its packet has. The head drops it for
    its length, and the hunt over its payload makes the head unconfigured, but the pads count it by its
    length. A drop-counter clear shifted in while it is on the pads stays PENDING through the rest of the
    packet and a stray CLEAR header of the wrong length, and is applied once the head has taken the
    recovery CONFIG, so a bad STATUS right behind the CONFIG is counted after the clear."""
    bench, jtag, rng, configs = await configured(dut, 151)
    model = bench.model
    await jtag.open(1 << SEG_TOP | 1 << SEG_HOST)
    length = model.geometry.pattern_words
    wrong = blind_pattern(rng, length, length + 1000)
    problems = []
    bench.submit(wrong[:3])
    await bench.cycles(40)
    await jtag.segnet({SEG_HOST: CLEAR_COUNTERS})
    state, pending = await head_state(jtag)
    if pending != (1, 1):
        problems.append(f"top and host PENDING read {pending} inside the wrong PATTERN, expected (1, 1)")
    if state != model_state(model):
        problems.append(f"inside the wrong PATTERN: drop counters, UNCONFIGURED and RESYNC read {state}, model "
                        f"{model_state(model)}")

    bench.submit(wrong[3:] + [header(CLEAR, 0, 1)])
    await bench.quiet(cycles=64)
    state, pending = await head_state(jtag)
    expected = [1, 2, 0, 0, 0, 0]
    if model.counters != expected or model.configured:
        problems.append(f"stimulus: model counters {model.counters} in front of the CONFIG, expected {expected} "
                        f"and the head unconfigured")
    if pending != (1, 1):
        problems.append(f"top and host PENDING read {pending} with the claimed length not yet taken and no "
                        f"CONFIG, expected (1, 1)")
    if state != model_state(model):
        problems.append(f"in front of the CONFIG: drop counters, UNCONFIGURED and RESYNC read {state}, model "
                        f"{model_state(model)}")

    returned = bench.submit(model.config_packet(configs))
    model.counters = [0] * DROP_CAUSES
    bench.submit(bad_trailer(packet(STATUS, 0, [0] * model.num_nodes)))
    for more in recovery(model, rng, configs)[1:]:
        bench.submit(more)
    if returned_opcodes(returned) != [(CONFIG, ST_COMMIT)]:
        problems.append("stimulus: the model does not take the recovery CONFIG")
    await bench.quiet(cycles=64)
    state, pending = await head_state(jtag)
    dut._log.info(f"drop counters, UNCONFIGURED and RESYNC {state}, model with the clear after the CONFIG "
                  f"{model_state(model)}")
    if pending != (0, 0):
        problems.append(f"top and host PENDING read {pending} after the recovery, expected (0, 0)")
    if state != model_state(model):
        problems.append(f"after the recovery: drop counters, UNCONFIGURED and RESYNC read {state}, model with "
                        f"the clear after the CONFIG {model_state(model)}")
    assert not problems, "update behind a PATTERN that claims too many words:\n  " + "\n  ".join(problems)
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_resync_skips_found_pattern_by_length(dut):
    """A stray FLUSH header of the wrong length is dropped for its length, enters resync and starts a hunt,
    which finds the next PATTERN at once. That PATTERN has the right length, so in resync it is skipped by
    that length and counted, and a CLEAR packet in its payload is not taken. The head reads one length drop
    and one resync drop and stays configured, and a discard-unload PATTERN then ends resync."""
    bench, jtag, rng, _ = await configured(dut, 152)
    model = bench.model
    await jtag.open(1 << SEG_TOP | 1 << SEG_HOST)
    geometry = model.geometry
    payload = model.random_pattern(rng)[1:-1]
    payload[:2] = packet(CLEAR)
    following = packet(PATTERN, 0, payload)
    problems = []
    returned = bench.submit([header(FLUSH, 0, geometry.flush_words + 1)] + following)
    probe = bench.submit(packet(STATUS, 0, [0] * model.num_nodes))[0]
    if returned or model.counters != [0, 1, 0, 0, 0, 1] or not model.configured or not model.resync:
        problems.append(f"stimulus: the model does not skip the PATTERN in resync (counters {model.counters})")
    if probe.status != ST_COMMIT | ST_DROPPED | ST_RESYNC:
        problems.append(f"stimulus: the model returns the STATUS with status {probe.status:02x}")
    await bench.quiet()
    state, _ = await head_state(jtag)
    if state != model_state(model):
        problems.append(f"behind the skipped PATTERN: drop counters, UNCONFIGURED and RESYNC read {state}, "
                        f"model {model_state(model)}")

    bench.submit(model.random_pattern(rng, FLAG_DISCARD))
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(model.flush_packet())
    bench.submit(packet(STATUS, 0, [0] * model.num_nodes))
    await bench.quiet()
    state, _ = await head_state(jtag)
    if model.resync or state != model_state(model):
        problems.append(f"after the discard-unload PATTERN: drop counters, UNCONFIGURED and RESYNC read "
                        f"{state}, model {model_state(model)}")
    assert not problems, "PATTERN found by a hunt in resync:\n  " + "\n  ".join(problems)
    bench.check_cores()
    bench.check_timing()


# cocotb tests that fail on the current design, with the reason
KNOWN_FAILURES = {}


@pytest.mark.parametrize("num_nodes", [2])
def test_design_review(num_nodes):
    run_cocotb("test_design_review", f"tb_n{num_nodes}", num_nodes=num_nodes,
               testcase=cocotb_tests(globals(), leave_out=KNOWN_FAILURES))


if KNOWN_FAILURES:
    @pytest.mark.parametrize("case", [
        pytest.param(case, marks=pytest.mark.xfail(strict=True, raises=AssertionError, reason=reason))
        for case, reason in KNOWN_FAILURES.items()])
    def test_design_review_known(case):
        run_known_failure("test_design_review", "tb_n2", case, num_nodes=2)
