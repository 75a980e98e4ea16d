# Update bus data held through the gap: the image or the TAP data rewritten right after an update
import copy

import cocotb
import pytest
from cocotb.triggers import FallingEdge

import model.fr_axi_model as am
import model.fr_lbist_model as lbist
from fr_axi import FIXED, IMAGE, IMAGE_WORDS, OKAY, RESP_NAMES, UPD_GAP, UPDATE, view_address
from fr_jtag import SEG_MBIST
from fr_pads import cocotb_tests, run_cocotb
from test_axi_updates import (BIRA, CAP, CLEAR_COUNTERS, FUSE, HOST, KEEP, LBIST, MBIST, SEG_NAMES, TOP, TOP_CLEAR,
                              Bench, Registers, capture_value, configure, fuse_value, lbist_value, match_order,
                              mbist_value, order_sequences, order_text, place_problems, read_instruction,
                              read_upd_count, segnet_scan, shadow_bits, stream_problems, word_of)

# segments whose updates carry no action that stops a repeat, in the order the tests send them
FIELD_SEGMENTS = (TOP, HOST, CAP, MBIST, FUSE, BIRA, LBIST)

# view words polled while a TAP update meets an UPDATE, in FIXED bursts of the longest length AXI4 allows
POLL_BURSTS = 16
POLL_BEATS = 16


def image_words(value):
    return [word_of(value, word) for word in range(IMAGE_WORDS)]


def field_pair(rng, seg, state):
    """Two updates of seg whose views differ once applied: (first, second)."""
    if seg == TOP:
        return TOP_CLEAR, 0
    if seg == HOST:
        return (CLEAR_COUNTERS | KEEP, 0) if not state["host_shadow"] & 2 else (CLEAR_COUNTERS, KEEP)
    if seg == CAP:
        first = capture_value(rng.randint(2, 255), rng.randint(2, 255), rng.randint(101, 4095),
                              rng.randint(101, 4095), rng.randint(1, 14), rng.getrandbits(8))
        second = capture_value(rng.randint(2, 255), rng.randint(2, 255), rng.randint(101, 4095),
                               rng.randint(101, 4095), rng.randint(1, 14), rng.getrandbits(8))
        return first, second
    if seg == MBIST:
        first_address, second_address = rng.sample(range(10, 16), 2)
        first_index, second_index = rng.sample(range(5), 2)
        first = mbist_value(first_address, rng.getrandbits(15), True, first_index, rng.getrandbits(32), True)
        second = mbist_value(second_address, rng.getrandbits(15), True, second_index, rng.getrandbits(32), True)
        return first, second
    if seg == FUSE:
        pulses = rng.sample([p for p in range(1, 256) if p != state["pulse"]], 2)
        senses = rng.sample([s for s in range(16) if s != state["sense"]], 2)
        return fuse_value(pulses[0], senses[0]), fuse_value(pulses[1], senses[1])
    if seg == BIRA:
        first, second = rng.sample([m for m in range(16) if m != state["mem_sel"]], 2)
        return first, second
    return (lbist_value(rng.randint(1, 0xFFFF), rng.getrandbits(64) | 1, rng.getrandbits(32)),
            lbist_value(rng.randint(1, 0xFFFF), rng.getrandbits(64) | 1, rng.getrandbits(32)))


def rewrite_of(rng, image, seg, second):
    """An image whose every word differs from image and whose low write-width bits of seg are second."""
    mask = am.write_mask(seg)
    while True:
        value = (rng.getrandbits(32 * IMAGE_WORDS) & ~mask) | (second & mask)
        if all(word_of(value, word) != word_of(image, word) for word in range(IMAGE_WORDS)):
            return value


def settled_views(registers, seg, value, release=False):
    trial = copy.deepcopy(registers)
    trial.deliver(seg, value)
    if release:
        trial.release()
    trial.settle()
    return {Registers.view(world.state, seg)[0] for world in trial.worlds}


def sensitivity_problem(registers, label, seg, first, second, release=False):
    """A rewrite is only a test when the units would show it had they taken it."""
    first_views = settled_views(registers, seg, first, release)
    second_views = settled_views(registers, seg, second, release)
    if first_views & second_views:
        return f"stimulus: {label}: the view of {SEG_NAMES[seg]} would not show the rewritten image"
    return None


def single_state(bench, name):
    values = {world.state[name] for world in bench.registers.closure()}
    if len(values) != 1:
        raise AssertionError(f"testbench: the model leaves {name} open")
    return values.pop()


def hold_cycles(update, rewrite):
    """Cycles from the UPDATE's pulse to the first cycle with a rewritten image word. The pulse comes
    UPD_GAP cycles before the response, and a W beat reaches the image on the edge after its handshake
    edge."""
    pulse = update.resp_cycle - UPD_GAP
    return rewrite.w_cycles[0] + 2 - pulse


async def queue_rewrite(bench, value, label):
    """The whole image in one burst, queued now so that the master offers it in the first cycle it can."""
    words = image_words(value)
    burst = await bench.write(IMAGE, words, label, wait=False)
    for index, word in enumerate(words):
        bench.port.image_write(index, word)
    return burst


async def update_and_rewrite(bench, seg, first, second, label, outcome=None, release=False):
    """An UPDATE of seg with first in the image, and a burst that rewrites every image word right behind
    it, seg's write bits with second. The model takes first. Returns the UPDATE and the rewrite."""
    await bench.set_image(seg, first)
    problem = sensitivity_problem(bench.registers, label, seg, first, second, release) if outcome is None else None
    if problem:
        bench.problems.append(problem)
    update, sent = await bench.send_update(seg, f"{label}: UPDATE", wait=False)
    rewrite = await queue_rewrite(bench, rewrite_of(bench.rng, bench.port.image, seg, second),
                                  f"{label}: IMAGE rewrite")
    await bench.axi.result(update)
    await bench.axi.result(rewrite)
    bench.registers.deliver(seg, sent, outcome=outcome)
    bench.problems += stream_problems([update, rewrite])
    held = hold_cycles(update, rewrite)
    bench.check(held >= UPD_GAP, f"{label}: the image changed {held} cycles after the pulse")
    bench.dut._log.info(f"{label}: response {update.resp_cycle - update.w_cycles[0]} cycles after the UPDATE beat, "
                        f"image rewritten {held} cycles after the pulse")
    return update, rewrite


@cocotb.test()
async def test_rewrite_after_update(dut):
    """An UPDATE of each segment's fields, the image rewritten in every word by a burst whose address the
    master offers as the response arrives, and the view read: it shows the UPDATE's values. Twice for
    every segment (top CLEAR once, as only the first can clear CLK_RESET_SEEN)."""
    bench = Bench(dut, 201)
    rng = bench.rng
    await bench.start()
    await configure(bench)
    for round_number in range(2):
        for seg in FIELD_SEGMENTS:
            if seg == TOP and round_number:
                continue
            if seg == HOST:
                await bench.counters_up()
            label = f"round {round_number}, {SEG_NAMES[seg]}"
            state = bench.registers.closure()[0].state
            first, second = field_pair(rng, seg, state)
            await update_and_rewrite(bench, seg, first, second, label)
            await bench.read_segment(label, seg)
        await bench.read_all(f"after round {round_number}")
    bench.finish("image rewritten after an UPDATE")


@cocotb.test()
async def test_rewrite_after_deferred_update(dut):
    """Host and capture updates held by a packet cut on the pads, and an LBIST START waiting for the same
    packet, each with the image rewritten right behind it: once the packet ends, the applied fields, the
    counters and the run's seed, patterns and signature are the UPDATE's."""
    bench = Bench(dut, 202)
    rng = bench.rng
    await bench.start()
    await configure(bench)

    for seg in (HOST, CAP):
        if seg == HOST:
            await bench.counters_up()
        label = f"{SEG_NAMES[seg]} held"
        words = await bench.cut_packet()
        first, second = field_pair(rng, seg, bench.registers.closure()[0].state)
        if seg == CAP:
            # one pulse in every domain, which the mask of the run below is made for
            first = capture_value(rng.randint(2, 255), rng.randint(2, 255), rng.randint(101, 4095),
                                  rng.randint(101, 4095))
        await update_and_rewrite(bench, seg, first, second, label, release=True)
        await bench.read_segment(f"{label}, pending", seg)
        await bench.read_check(f"{label}, pending", "status")
        await bench.end_packet(words)
        await bench.read_all(f"{label}, applied")

    # LBIST START behind a cut packet
    label = "LBIST START held"
    words = await bench.cut_packet()
    plan = copy.deepcopy(bench.scan.model)
    returned = plan.feed(words)
    other_plan = copy.deepcopy(plan)
    seed, patterns = rng.getrandbits(64) | 1, 2
    run = lbist.run(plan, seed, patterns)
    bench.check(not run.unknown, f"stimulus: signature bits {run.unknown:#x} unknown")
    other_seed, other_patterns = rng.getrandbits(64) | 1, 3
    other = lbist.run(other_plan, other_seed, other_patterns)
    bench.check(other.signature != run.signature, "stimulus: the rewritten seed gives the same signature")
    outcome = (("lb_decide", "granted"), ("lb_end", 1, run.completed, run.signature))
    first = lbist_value(patterns, seed, run.signature, start=True)
    second = lbist_value(other_patterns, other_seed, run.signature ^ 1)
    await update_and_rewrite(bench, LBIST, first, second, label, outcome=outcome)
    await bench.read_segment(f"{label}, pending", LBIST)
    bench.scan.submit(words[1:], model=False)
    bench.scan.model = plan
    bench.scan.expected += returned + run.returned
    bench.registers.release()
    await bench.wait_pin(dut.sts_lbist_busy, 1, "the run was never granted", limit=20000)
    await bench.wait_pin(dut.sts_lbist_busy, 0, "the run never ended")
    await bench.scan.quiet(cycles=16, timeout=20000)
    bench.registers.set_head(plan)
    await bench.read_all(f"{label}, run ended")
    bench.finish("image rewritten after a deferred update")


async def wait_for(bench, condition, limit, what):
    for _ in range(limit):
        if condition():
            return
        await FallingEdge(bench.dut.clk)
    raise AssertionError(f"{what} within {limit} cycles")


@cocotb.test()
async def test_rewrite_after_axi_rst(dut):
    """An UPDATE, axi_rst_n alone pulsed for two cycles with its fall in each cycle of the gap after the
    pulse, and the image rewritten by a burst that the master offers as soon as the reset rises, without
    the UPDATE's response. The UPDATE stands and the view shows its values."""
    bench = Bench(dut, 203)
    rng = bench.rng
    axi = bench.axi
    await bench.start()

    # the UPDATE's response lag when nothing waits, to place the falls after its pulse
    update = await bench.write(UPDATE, [BIRA], "UPDATE BIRA, timing")
    bench.registers.deliver(BIRA, bench.port.update(BIRA))
    lag = update.resp_cycle - update.w_cycles[0]
    dut._log.info(f"response {lag} cycles after the UPDATE beat")

    for seg in FIELD_SEGMENTS:
        for fall in range(1 if seg == TOP else UPD_GAP):
            if seg == HOST:
                await bench.counters_up()
            label = f"{SEG_NAMES[seg]}, axi_rst_n {fall} cycles after the pulse"
            state = bench.registers.closure()[0].state
            first, second = field_pair(rng, seg, state)
            await bench.set_image(seg, first)
            problem = sensitivity_problem(bench.registers, label, seg, first, second)
            if problem:
                bench.problems.append(problem)
            update = await axi.write(UPDATE, [seg], wait=False)
            sent = bench.port.update(seg)
            await wait_for(bench, lambda: update.w_cycles, 200, f"{label}: no UPDATE beat taken")
            pulse = update.w_cycles[0] + lag - UPD_GAP
            await wait_for(bench, lambda: axi.cycle >= pulse + fall - 1, 200, f"{label}: no pulse cycle")
            await axi.assert_axi_reset()
            low = axi.cycle
            for _ in range(3):
                await FallingEdge(dut.clk)
            await axi.release_axi_reset()
            rewrite = await queue_rewrite(bench, rewrite_of(rng, bench.port.image, seg, second),
                                          f"{label}: IMAGE rewrite")
            await axi.result(update)
            await axi.result(rewrite)
            bench.check(low == pulse + fall, f"{label}: stimulus: axi_rst_n fell in cycle {low}, pulse in {pulse}")
            if not update.lost:
                bench.check(update.resp == OKAY and update.resp_cycle >= low,
                            f"{label}: UPDATE answered {RESP_NAMES[update.resp]} in cycle {update.resp_cycle}, "
                            f"axi_rst_n fell in cycle {low}")
            bench.registers.deliver(seg, sent)
            changed = rewrite.w_cycles[0] + 2 - pulse if rewrite.w_cycles else None
            bench.check(changed is not None and changed >= UPD_GAP,
                        f"{label}: the image changed {changed} cycles after the pulse")
            dut._log.info(f"{label}: UPDATE {'lost' if update.lost else 'answered'}, first address "
                          f"{rewrite.address_cycle - low} cycles after the fall, image rewritten {changed} cycles "
                          f"after the pulse")
            await bench.read_segment(label, seg)
    await bench.read_all("after the resets")
    bench.finish("image rewritten after axi_rst_n")


async def meet_and_rewrite(bench, seg, tap_value, offset, count, rewrite):
    """A SEGNET scan that writes tap_value into seg, count UPDATEs of seg and an image rewrite sent back to
    back from offset clk cycles after the TCK edge that enters Update-DR, and FIXED reads of view word 0
    polled from that edge. Returns the UPDATEs, the rewrite and the polled beats."""
    jtag = bench.jtag
    tms, tdi, update_edge = segnet_scan(jtag, seg, tap_value)
    done = {}

    async def poll():
        done["polls"] = [await bench.read(view_address(seg), POLL_BEATS, kind=FIXED, label="poll", wait=False)
                         for _ in range(POLL_BURSTS)]

    async def axi_side():
        # the master takes a few read addresses at a time, so the polls are queued beside the writes
        done["poller"] = cocotb.start_soon(poll())
        for _ in range(offset):
            await FallingEdge(bench.dut.clk)
        done["updates"] = [(await bench.send_update(seg, f"UPDATE {number + 1} at offset {offset}", wait=False))[0]
                           for number in range(count)]
        done["rewrite"] = await queue_rewrite(bench, rewrite, f"IMAGE rewrite at offset {offset}")

    def at_rise(index):
        if index == update_edge:
            done["task"] = cocotb.start_soon(axi_side())

    await jtag.bitbang(tms, tdi, at_rise)
    jtag.synced_idle()
    jtag.shadow[seg] = shadow_bits(seg, tap_value)
    await done["task"]
    await done["poller"]
    for burst in done["updates"] + [done["rewrite"]] + done["polls"]:
        await bench.axi.result(burst)
    beats = [beat.data for poll in done["polls"] for beat in poll.beats]
    return done["updates"], done["rewrite"], beats


@cocotb.test()
async def test_tap_meets_update_and_rewrite(dut):
    """A TAP update of the MBIST segment (instruction 3, background word 1) and one or two AXI UPDATEs of
    it (instruction 5, background word 1 with other data) started up to 35 clk cycles after the TCK edge
    that enters Update-DR, each followed at once by an image rewrite that would write instruction 5
    and background word 1 with a third pair. The TAP update lands before, between and after the UPDATEs,
    waiting in its one-entry register inside a gap. The polled view shows every update whole in one order,
    instructions 3 and 5 hold their own update's data, background word 1 the later update's, and
    UPD_COUNT moves by one per trial."""
    bench = Bench(dut, 204)
    rng = bench.rng
    await bench.start()
    jtag = bench.jtag
    await jtag.open(1 << SEG_MBIST)
    await jtag.idle(16)
    for count, offsets in ((1, range(6, 36)), (2, range(0, 36, 3))):
        places = []
        for offset in offsets:
            label = f"{count} UPDATE{'S' if count > 1 else ''}, offset {offset}"
            tap_value = mbist_value(3, rng.getrandbits(15), True, 1, rng.getrandbits(32), True)
            axi_value = mbist_value(5, rng.getrandbits(15), True, 1, rng.getrandbits(32), True)
            rewrite_value = mbist_value(5, rng.getrandbits(15), True, 1, rng.getrandbits(32), True)
            bench.check(rewrite_value >> 10 & 0x7FFF != axi_value >> 10 & 0x7FFF,
                        f"stimulus: {label}: the rewrite keeps instruction 5")
            await bench.set_image(MBIST, axi_value)
            before = await read_upd_count(bench, f"{label}, before")
            bench.registers.settle()
            sent = bench.port.image & am.write_mask(MBIST)
            orders = order_sequences(bench.registers, MBIST, 0, tap_value, [sent] * count)
            rewrite = rewrite_of(rng, bench.port.image, MBIST, rewrite_value)
            for _ in range(count):
                bench.port.update(MBIST)
            updates, rewrite_burst, beats = await meet_and_rewrite(bench, MBIST, tap_value, offset, count, rewrite)
            place = match_order(orders, beats)
            if place is None:
                bench.problems.append(f"{label}: MBIST word 0 read {order_text(orders, beats)}")
                break
            places.append((offset, place))
            bench.registers.worlds = orders[place][1]
            bench.problems += stream_problems(updates + [rewrite_burst])
            held = hold_cycles(updates[-1], rewrite_burst)
            bench.check(held >= UPD_GAP, f"{label}: the image changed {held} cycles after the last pulse")
            after = await read_upd_count(bench, f"{label}, after")
            bench.check((after - before) % 16 == 1, f"{label}: UPD_COUNT moved from {before} to {after}")
            for address in (3, 5):
                await read_instruction(bench, address, label)
            await bench.read_check(f"{label}, background word 1", MBIST, (0, 1))
            if bench.problems:
                break
        dut._log.info(f"{count} UPDATEs, (offset, AXI updates before the TAP one): {places}")
        bench.problems += place_problems(f"{count} UPDATEs", places)
        if not bench.problems and {place for _, place in places} != set(range(count + 1)):
            bench.problems.append(f"stimulus: with {count} UPDATEs the sweep saw the TAP update after "
                                  f"{sorted({p for _, p in places})} UPDATEs only")
        if bench.problems:
            break
    bench.finish("TAP update meeting UPDATEs and an image rewrite")


def shared_image(rng):
    """An image that is a valid update of every segment with no action bit: bits 2 to 0 clear (START,
    PROGRAM, CLEAR, ABORT, RELOAD, FORCE_UNCONFIGURED and SOURCE) and SETTLE at 8 or more."""
    value = rng.getrandbits(32 * IMAGE_WORDS) & ~0x7
    return value | rng.randint(1, 31) << 3 & 0xF8


@cocotb.test()
async def test_update_bursts(dut):
    """A FIXED burst of seven UPDATE beats, one per segment, on an unchanged image, then an image rewrite
    right behind it, seven times with every segment last once; then an INCR burst from IMAGE 3 into UPDATE
    of the LBIST segment and one from IMAGE 0 into UPDATE of the capture segment, each followed by a
    rewrite. Every update applies the image in effect at its beat."""
    bench = Bench(dut, 205)
    rng = bench.rng
    await bench.start()
    await configure(bench)
    order = [CAP, MBIST, BIRA, FUSE, LBIST, HOST, TOP]
    for rotation in range(len(order)):
        segs = order[rotation + 1:] + order[:rotation + 1]
        last = segs[-1]
        label = f"FIXED UPDATE burst, {SEG_NAMES[last]} last"
        image = shared_image(rng)
        await bench.write(IMAGE, image_words(image), f"{label}: IMAGE")
        for index, word in enumerate(image_words(image)):
            bench.port.image_write(index, word)
        bench.registers.settle()
        trial = copy.deepcopy(bench.registers)
        for seg in segs[:-1]:
            trial.deliver(seg, image & am.write_mask(seg))
        _, second = field_pair(rng, last, trial.closure()[0].state)
        if last == TOP:
            second = TOP_CLEAR
        elif last == HOST:
            second = (image & KEEP) ^ KEEP
        problem = sensitivity_problem(trial, label, last, image & am.write_mask(last), second)
        if problem:
            bench.problems.append(problem)
        burst = await bench.axi.write(UPDATE, segs, burst=FIXED, wait=False)
        burst.label = label
        bench.bursts.append(burst)
        rewrite = await queue_rewrite(bench, rewrite_of(rng, image, last, second), f"{label}: IMAGE rewrite")
        await bench.axi.result(burst)
        await bench.axi.result(rewrite)
        for seg in segs:
            bench.registers.deliver(seg, image & am.write_mask(seg))
        bench.problems += stream_problems([burst, rewrite])
        held = hold_cycles(burst, rewrite)
        bench.check(held >= UPD_GAP, f"{label}: the image changed {held} cycles after the last pulse")
        bench.check(burst.resp_cycle - burst.w_cycles[0] >= UPD_GAP * len(segs),
                    f"{label}: response {burst.resp_cycle - burst.w_cycles[0]} cycles after the first beat")
        dut._log.info(f"{label}: response {burst.resp_cycle - burst.w_cycles[0]} cycles after the first beat, "
                      f"image rewritten {held} cycles after the last pulse")
        await bench.read_all(label)

    for first_word, seg in ((3, LBIST), (0, CAP)):
        label = f"INCR burst from IMAGE {first_word} into UPDATE {SEG_NAMES[seg]}"
        image = shared_image(rng)
        if first_word:
            await bench.write(IMAGE, image_words(image)[:first_word], f"{label}: IMAGE below")
            for index, word in enumerate(image_words(image)[:first_word]):
                bench.port.image_write(index, word)
        written = image_words(image)[first_word:]
        bench.registers.settle()
        _, second = field_pair(rng, seg, bench.registers.closure()[0].state)
        problem = sensitivity_problem(bench.registers, label, seg, image & am.write_mask(seg), second)
        if problem:
            bench.problems.append(problem)
        burst = await bench.write(IMAGE + 4 * first_word, written + [seg], label, wait=False)
        for index, word in enumerate(written):
            bench.port.image_write(first_word + index, word)
        sent = bench.port.update(seg)
        bench.check(sent == image & am.write_mask(seg), f"testbench: {label} sends {sent:#x}")
        rewrite = await queue_rewrite(bench, rewrite_of(rng, bench.port.image, seg, second), f"{label}: IMAGE rewrite")
        await bench.axi.result(burst)
        await bench.axi.result(rewrite)
        bench.registers.deliver(seg, sent)
        bench.problems += stream_problems([burst, rewrite])
        held = hold_cycles(burst, rewrite)
        bench.check(held >= UPD_GAP, f"{label}: the image changed {held} cycles after the pulse")
        await bench.read_all(label)
    bench.finish("UPDATE bursts")


KNOWN_FAILURES = {}


@pytest.mark.parametrize("case", cocotb_tests(globals(), leave_out=KNOWN_FAILURES))
def test_axi_update_hold(case):
    run_cocotb("test_axi_update_hold", "tb_n2", num_nodes=2, testcase=[case])
