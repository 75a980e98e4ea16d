# Top tests of the cases worked in the design review of the later changes
import random

import cocotb
import pytest
from cocotb.triggers import Timer

from fr_jtag import IR_SEGNET, SEG_CAP, SEG_HOST, SEG_TOP, FrJtag, field, set_field
from fr_pads import CLK_PS, ScanBench, cocotb_tests, run_cocotb, run_known_failure
from fr_scan_stimulus import random_configs, width_configs, x_free_masks
from model.fr_scan_model import (
    CONFIG, DROP_CAUSES, DROP_HDR_CRC, DROP_LENGTH, DROP_PAYLOAD_CRC, DROP_UNCONFIGURED, FLAG_DISCARD, MASK,
    STATUS, ST_COMMIT, decode_header, header, packet)

# top segment
TOP_PENDING = 22

# host segment
CLEAR_COUNTERS = 1 << 0
HOST_PENDING = 56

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
    a payload word that passes as a MASK header of 40 words. The head comes out of reset unconfigured, and
    the first word it takes is payload with a bad CRC-8, so it counts a header CRC drop and hunts. The
    alias is counted as unconfigured and dropped as one word, and the recovery CONFIG behind the PATTERN is
    taken."""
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
    if model.counters[DROP_HDR_CRC] != 1 or model.counters[DROP_UNCONFIGURED] < 1:
        problems.append(f"stimulus: model counters {model.counters}, expected one header CRC drop and the alias")
    await bench.quiet(cycles=64)
    counters = drop_counters(await jtag.read_seg(SEG_HOST))
    dut._log.info(f"drop counters {counters}, model {model.counters}")
    if counters != model.counters:
        problems.append(f"drop counters {counters}, model {model.counters}")
    assert not problems, "clk reset in a packet with an alias behind:\n  " + "\n  ".join(problems)
    bench.check_cores()
    bench.check_timing()


# cocotb tests that fail on the current design, with the reason
KNOWN_FAILURES = {
    "test_second_capture_update_restores_field": "a second capture update that writes back the values in "
                                                 "effect is ignored, so the first one is applied instead of "
                                                 "the later",
    "test_hunt_meets_mask_alias": "an unconfigured head skips a MASK, PATTERN or FLUSH found by a hunt by its "
                                  "unchecked header length, so a payload word that passes as a header swallows "
                                  "the recovery CONFIG",
}


@pytest.mark.parametrize("num_nodes", [2])
def test_design_review(num_nodes):
    run_cocotb("test_design_review", f"tb_n{num_nodes}", num_nodes=num_nodes,
               testcase=cocotb_tests(globals(), leave_out=KNOWN_FAILURES))


@pytest.mark.parametrize("case", [
    pytest.param(case, marks=pytest.mark.xfail(strict=True, raises=AssertionError, reason=reason))
    for case, reason in KNOWN_FAILURES.items()])
def test_design_review_known(case):
    run_known_failure("test_design_review", "tb_n2", case, num_nodes=2)
