# Logic BIST runs at the top, and the LBIST model on its own
import copy
import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge, First, RisingEdge, Timer

from fr_jtag import SEG_CAP, SEG_LBIST, FrJtag, field
from fr_pads import CLK_PS, NUM_DOMAINS, ScanBench, cocotb_tests, run_cocotb, run_known_failure, to_int
from fr_scan_stimulus import x_free_masks
from model.fr_lbist_model import (
    MISR_DEGREES, MISR_FEEDBACK, PRPG_DEGREES, Prpg, expected_signature, first_failing_pattern, misr, misr_step,
    plant_stuck_term, prpg_bits, prpg_words, refusal, run, run_headers, run_packets)
from model.fr_scan_model import (
    CHAIN_MASK, CHAINS, FLAG_CAPTURE, FLAG_DISCARD, FLAG_UNLOAD_ONLY, FLUSH, INWARD, LAG, PATTERN, SAFE, ST_COMMIT,
    Core, Geometry, ModelError, ScanModel, compare, crc16, decode_header, disabled, normal)
from test_wrap_top import CORE_A, CORE_B, CORE_C, WRAPPED_SHIFTS, WrapBench, for_wrapped, with_d, wrap_parameters


# model alone

def configured_model(configs, num_nodes=None, masks=None):
    model = ScanModel(num_nodes or len(configs), 16)
    model.feed(model.config_packet(configs))
    model.feed(model.mask_packet(masks or x_free_masks(model)))
    return model


def test_lbist_model_prpg():
    import galois

    GF2 = galois.GF(2)
    assert prpg_words(1, 3) == [0x0000_0001, 0x0000_0000, 0x0000_0001]
    rng = random.Random(1)
    for _ in range(4):
        seed = rng.getrandbits(64) or 1
        words = prpg_words(seed, 40)
        bits = prpg_bits(seed, 32 * 40)
        assert words[0] == seed & 0xFFFF_FFFF and words[1] == seed >> 32
        assert all((words[j] >> t) & 1 == bits[32 * j + t] for j in range(40) for t in range(32))
        # an independent LFSR from the characteristic polynomial, and the polynomial found from the bits
        characteristic = galois.Poly.Degrees(PRPG_DEGREES)
        lfsr = galois.FLFSR(characteristic.reverse(), state=GF2(bits[63::-1]))
        assert [int(b) for b in lfsr.step(len(bits))] == bits
        assert galois.berlekamp_massey(GF2(bits)) == characteristic
    assert galois.Poly.Degrees(PRPG_DEGREES).is_primitive()
    with pytest.raises(ModelError):
        Prpg(0)


def test_lbist_model_misr():
    import galois

    GF2 = galois.GF(2)
    assert misr_step(0x8000_0000, 0x8000_0001) == 0x8040_0006
    poly = galois.Poly.Degrees(MISR_DEGREES)
    assert poly.is_primitive()
    assert sum(1 << d for d in MISR_DEGREES if d < 32) == MISR_FEEDBACK
    # the signature is the sum of w_i x^(n - 1 - i) modulo the polynomial
    rng = random.Random(2)
    words = [rng.getrandbits(32) for _ in range(50)]
    total = galois.Poly([0], field=GF2)
    for word in words:
        total = total * galois.Poly.Degrees([1], field=GF2) + galois.Poly.Int(word, field=GF2)
    remainder = total % poly
    assert misr(words) == int(remainder)


def test_lbist_model_packets():
    configs = [normal(5, 16, warmup=2), disabled(), normal(11, 18, warmup=1)]
    geometry = Geometry(configs)
    seed = 0x0123_4567_89AB_CDEF
    packets = run_packets(geometry, seed, 3)
    headers = run_headers(geometry, 3)
    assert [(op, fl) for op, fl, _ in headers] == [
        (PATTERN, FLAG_CAPTURE | FLAG_DISCARD), (PATTERN, FLAG_CAPTURE), (PATTERN, FLAG_CAPTURE),
        (PATTERN, FLAG_UNLOAD_ONLY), (FLUSH, 0)]
    assert geometry.frame == 16 and geometry.frames == 19
    assert [len(p) - 2 for p in packets] == [10, 10, 10, 10, 1]
    assert packets[0][0] == 0x3500_0A00 and packets[4][0] == 0x4000_0100
    assert all(p[-1] == 0 for p in packets)
    # PRPG words run on over every payload, never over a header or trailer
    assert [w for p in packets for w in p[1:-1]] == prpg_words(seed, 41)
    good = run_packets(geometry, seed, 3, good_crc=True)
    for plain, checked in zip(packets, good):
        assert checked[1:-1] == plain[1:-1] and checked[0] >> 8 == plain[0] >> 8
        assert decode_header(checked[0]).crc_ok and crc16(checked[:-1]) == checked[-1]
    with pytest.raises(ModelError):
        run_headers(geometry, 0)


def test_lbist_model_run():
    rng = random.Random(3)
    configs = [normal(rng.randint(1, 16), 16 + rng.randint(0, 3), rng.randint(0, 3)) for _ in range(6)]
    model = configured_model(configs)
    seed = rng.getrandbits(64)
    signature = expected_signature(model, seed, 7)
    outcome = run(copy.deepcopy(model), seed, 7)
    assert outcome.signature == signature and outcome.unknown == 0 and outcome.completed == 7
    assert len(outcome.returned) == 9
    payload = [w for r in outcome.returned for w in r.words[1:-1]]
    assert misr(payload) == signature and outcome.payload_words == len(payload)
    for returned in outcome.returned:
        assert returned.words[0] & 0xFF == 0 and returned.words[-1] >> 16 == ST_COMMIT
        assert crc16(returned.words[:-1]) == returned.words[-1] & 0xFFFF
    # PATTERN 1 discards the unload, so the first packet returns zeros
    assert all(w == 0 for w in outcome.returned[0].words[1:-1])
    # earlier traffic, other chain contents and a pending response change nothing
    other = copy.deepcopy(model)
    other.feed(other.random_pattern(rng, FLAG_CAPTURE))
    other.feed(other.random_pattern(rng, 0))
    assert expected_signature(other, seed, 7) == signature
    assert expected_signature(model, seed ^ 1, 7) != signature
    assert expected_signature(model, seed, 6) != signature
    # a shift count short of the chain leaves history in the signature
    short = configured_model([normal(8, 12)])
    outcome = run(short, seed, 2)
    assert outcome.unknown != 0
    # open masks let the X sources into the signature
    opened = configured_model(configs, masks=[CHAIN_MASK] * len(configs))
    assert run(opened, seed, 3).unknown != 0
    # refused at the decision
    assert refusal(ScanModel(2, 16)) == "unconfigured"
    assert refusal(configured_model([normal(4, 16), compare(4, 1, 16)])) == "compare"
    with pytest.raises(ModelError):
        run(configured_model([normal(4, 16), compare(4, 1, 16)]), seed, 1)
    # ABORT after two packets
    partial = run(copy.deepcopy(model), seed, 7, packets=2)
    assert partial.completed == 2 and len(partial.returned) == 2


def test_lbist_model_stuck_term():
    rng = random.Random(4)
    for value in (0, 1):
        good = Core(3, 16)
        good.load(rng.getrandbits(CHAINS * 16))
        faulty = copy.deepcopy(good)
        plant_stuck_term(faulty, 10, 5, value)
        term = (good.cells[8] >> 15 & 1) & (good.cells[5] >> 27 & 1)
        good.capture()
        faulty.capture()
        differ = [(c, i) for i in range(16) for c in range(CHAINS) if (good.cells[i] ^ faulty.cells[i]) >> c & 1]
        assert differ == ([] if term == value else [(10, 5)])
    plant_stuck_term(faulty, 10, 5, None)
    assert faulty.stuck is None


# top level

LBIST_START = 1 << 0
LBIST_ABORT = 1 << 1
PATTERNS_FIELD = (2, 16)
SEED_FIELD = (18, 64)
EXPECTED_FIELD = (82, 32)
STATUS_BITS = ("BUSY", "PENDING", "DONE", "PASS", "FAIL", "REFUSED", "ABORTED", "CAP_FAULT")
STATUS_FIRST = 114
COMPLETED_FIELD = (122, 16)
SIGNATURE_FIELD = (138, 32)
CAP_PENDING = 61


def lbist_write(patterns, seed, expected, action=LBIST_START):
    return (action | (patterns & 0xFFFF) << PATTERNS_FIELD[0] | (seed & ((1 << 64) - 1)) << SEED_FIELD[0]
            | (expected & 0xFFFF_FFFF) << EXPECTED_FIELD[0])


def lbist_view(value):
    view = {name: value >> (STATUS_FIRST + i) & 1 for i, name in enumerate(STATUS_BITS)}
    view["COMPLETED"] = field(value, *COMPLETED_FIELD)
    view["SIGNATURE"] = field(value, *SIGNATURE_FIELD)
    return view


def lbist_configs(rng, num_nodes, widths, enabled, warmup=range(0, 4), shifts=range(16, 19)):
    """Normal-mode CONFIG words: nodes in enabled take widths in order, the others are bypassed."""
    configs = [disabled()] * num_nodes
    for node, width in zip(enabled, widths):
        code = rng.randint(0, min(3, width.bit_length() - 1))
        configs[node] = normal(width, rng.choice(list(shifts)), rng.choice(list(warmup)), outputs_code=code)
    return configs


def x_chain_mask(core, pulses):
    """Chains that can hold an unknown value after a capture of pulses pulses, taking every AND term as
    passing it: the X sources, then one step of the capture function's reach per further pulse."""
    length = core.length
    unknown = set()
    for _ in range(pulses):
        unknown = {(c, i) for c in range(CHAINS) for i in range(length)
                   if {(c, i), ((c + 1) % CHAINS, (i + 1) % length), ((c + 5) % CHAINS, (i + 3) % length),
                       ((c + 17) % CHAINS, i)} & unknown} | set(core.x_sources)
    return CHAIN_MASK & ~sum(1 << c for c in {c for c, _ in unknown})


def lbist_masks(model, rng, extra=0):
    """Masks that block every chain of an enabled core that can capture an unknown value under the capture
    settings, and extra further chains of each at random."""
    masks = []
    for node in model.geometry.enabled:
        domain = node % NUM_DOMAINS
        pulses = model.domain_pulses[domain] if model.domain_captures[domain] else 0
        mask = x_chain_mask(model.cores[node], pulses)
        for chain in rng.sample(range(CHAINS), extra):
            mask &= ~(1 << chain)
        masks.append(mask)
    return masks


class LbistRuns:
    """LBIST runs from the TAP on a ScanBench, each checked against the LBIST model."""

    async def start(self):
        for n in range(self.num_nodes):
            self.core(n).stuck.value = 0
        await super().start()
        self.jtag = FrJtag(self.dut)
        await self.jtag.trst()

    async def configure(self, configs, rng, extra_masked=0):
        self.submit(self.model.config_packet(configs))
        self.submit(self.model.mask_packet(lbist_masks(self.model, rng, extra_masked)))
        await self.quiet()

    async def set_capture(self, domains, pulses, settle=1, window=1):
        """DOMAIN_EN, the pulse count of each domain, SETTLE and WINDOW through the capture segment, applied
        while the scan path is quiet."""
        code = sum((count - 1) << (2 * d) for d, count in enumerate(pulses))
        fields = [(0, 8, settle), (8, 8, window), (40, 4, domains), (44, 8, code)]
        await self.jtag.write_fields(SEG_CAP, fields, settle=16)
        seen = await self.jtag.read_seg(SEG_CAP)
        assert [field(seen, lsb, width) for lsb, width, _ in fields] == [value for _, _, value in fields] \
            and not field(seen, CAP_PENDING, 1), f"capture segment {seen:016x}"
        self.model.domain_captures = [bool(domains >> d & 1) for d in range(NUM_DOMAINS)]
        self.model.domain_pulses = list(pulses)

    def plant(self, node, chain, cell, value):
        """Stick one AND term of a core's capture function in the design and the model; None clears it."""
        core = self.core(node)
        core.stuck_chain.value = chain
        core.stuck_position.value = cell
        core.stuck_value.value = value or 0
        core.stuck.value = 0 if value is None else 1
        plant_stuck_term(self.model.cores[node], chain, cell, value)

    def run_timeout(self, outcome):
        """A bound in clk cycles: every word paced at one frame per 4 cycles, and 120 cycles per packet."""
        geometry = self.model.geometry
        frames = sum(geometry.frames if (r.words[0] >> 28) == PATTERN else LAG for r in outcome.returned)
        return 4 * frames * geometry.ring_frame_words + 120 * len(outcome.returned) + 4000

    async def lbist(self, seed, patterns, expected=None, span=None):
        """One run: START with EXPECTED (the model's signature unless given), the returned packets compared with
        the model on the pads, then the segment read back. span, a list, gets the cycles from the first
        returned header to the last returned trailer."""
        outcome = run(self.model, seed, patterns)
        assert outcome.unknown == 0, f"signature bits {outcome.unknown:08x} would depend on unknown responses"
        if expected is None:
            expected = outcome.signature
        offset = sum(len(p.words) for p in self.expected)
        self.expected += outcome.returned
        watch = cocotb.start_soon(self.out_span(offset, len(outcome.words))) if span is not None else None
        # TCK runs on after the scan, because the update crosses to clk on TCK edges
        await self.jtag.write_seg(SEG_LBIST, lbist_write(patterns, seed, expected), settle=16)
        ended = await self.wait_words(offset + len(outcome.words), self.run_timeout(outcome))
        if watch is not None and ended:
            span.append(await watch)
        elif watch is not None:
            watch.cancel()
            span.append(None)
        value = await self.jtag.read_seg(SEG_LBIST)
        view = lbist_view(value)
        want = dict.fromkeys(STATUS_BITS, 0)
        want.update(DONE=1, PASS=int(expected == outcome.signature), FAIL=int(expected != outcome.signature),
                    COMPLETED=patterns, SIGNATURE=outcome.signature)
        problems = [f"{name} {view[name]:#x}, model {want[name]:#x}" for name in want if view[name] != want[name]]
        try:
            self.check_returned()
        except AssertionError as error:
            problems.insert(0, str(error))
        written = [field(value, *f) for f in (PATTERNS_FIELD, SEED_FIELD, EXPECTED_FIELD)]
        if written != [patterns, seed, expected]:
            problems.append(f"PATTERNS, SEED, EXPECTED read {written}")
        pins = (to_int(self.dut.sts_lbist_busy), to_int(self.dut.sts_lbist_fail))
        if pins != (0, want["FAIL"]):
            problems.append(f"sts_lbist_busy, sts_lbist_fail {pins}, expected (0, {want['FAIL']})")
        problems += self.check_pad_packets(offset, outcome)
        assert not problems, f"LBIST run of {patterns} patterns, seed {seed:016x}:\n  " + "\n  ".join(problems)
        return outcome, view

    async def wait_words(self, count, timeout):
        """Wait until count words have returned since the reset, at most timeout cycles.

        The count is read back rather than taken from rx_reached, which a write of rx_target does not update
        until the next returned word.
        """
        target = self._rx_base + count
        self.pads.rx_target.value = target
        end = self.cycle + timeout
        while int(self.pads.rx_count.value) < target and self.cycle < end:
            await First(RisingEdge(self.pads.rx_reached), Timer(min(500, end - self.cycle) * CLK_PS, unit="ps"))
        return int(self.pads.rx_count.value) >= target

    def check_pad_packets(self, offset, outcome):
        """The returned packets as they left on out_data: generated headers with a zero CRC-8 field, trailers
        with COMMIT and a CRC-16 rebuilt over what was returned."""
        problems = []
        seen = self.out[offset:offset + len(outcome.words)]
        headers = run_headers(self.model.geometry, len(outcome.returned) - 2)
        for (opcode, flags, length), returned in zip(headers, outcome.returned):
            words, seen = seen[:len(returned.words)], seen[len(returned.words):]
            head = opcode << 28 | flags << 24 | length << 8
            if len(words) != length + 2 or words[0] != head:
                problems.append(f"packet {head:08x} returned as {len(words)} words, header "
                                + (f"{words[0]:08x}" if words else "none"))
            elif words[-1] >> 16 != ST_COMMIT or words[-1] & 0xFFFF != crc16(words[:-1]):
                problems.append(f"packet {head:08x}: trailer {words[-1]:08x}, CRC-16 {crc16(words[:-1]):04x}")
        return problems

    async def out_span(self, offset, count):
        """Watch returned words offset to offset + count - 1 at every clk cycle. Returns the cycles from the
        first to the last, the cycles among them with in_ready high and with sts_lbist_busy low, and the
        cycles after the last until sts_lbist_busy reads low (up to 8)."""
        dut = self.dut
        pads = self.pads
        first = self._rx_base + offset
        last = first + count - 1
        start = None
        watch = {"ready high": 0, "busy low": 0}
        while True:
            # read between edges, where what the last rising edge stored is settled
            await FallingEdge(dut.clk)
            received = int(pads.rx_count.value)
            if start is None and received > first:
                start = int(pads.cycle.value)
            if received > last:
                break
            if start is not None:
                watch["ready high"] += to_int(dut.in_ready) != 0
                watch["busy low"] += to_int(dut.sts_lbist_busy) != 1
        watch["span"] = int(pads.cycle.value) - start
        for lag in range(9):
            if to_int(dut.sts_lbist_busy) == 0:
                break
            await FallingEdge(dut.clk)
        watch["busy lag"] = lag
        return watch


class LbistBench(LbistRuns, ScanBench):
    pass


class LbistWrapBench(LbistRuns, WrapBench):
    pass


@cocotb.test()
async def test_lbist_geometries(dut):
    """Runs with random geometry and seeds: frames under 32 bits, repacked and paced; one node of width 1;
    frames over 128 bits with I above 8 and long warm-ups; mid-size frames with extra chains masked; a
    single pattern; and a run under capture settings with 2 to 4 pulses and one domain left out. Every
    signature equals the model's, and a wrong EXPECTED gives FAIL with the same signature."""
    bench = LbistBench(dut, seed=11)
    await bench.start()
    rng = random.Random(11)
    nodes = bench.num_nodes
    cases = [
        ("narrow", [rng.randint(9, 14), rng.randint(1, 8), rng.randint(1, 8)], [1, 6, 13], range(0, 4),
         rng.randint(1, 6), 0),
        ("width 1", [1], [nodes - 1], [3], 2, 0),
        ("wide", [rng.randint(9, 16) for _ in range(11)], sorted(rng.sample(range(nodes), 11)), range(0, 16),
         rng.randint(20, 30), 0),
        ("mid", [rng.randint(1, 16) for _ in range(6)], sorted(rng.sample(range(nodes), 6)), range(0, 8),
         rng.randint(8, 14), 6),
        ("one pattern", [rng.randint(9, 16) for _ in range(4)], [0, 2, 3, 9], range(0, 4), 1, 0),
        ("pulses", [rng.randint(1, 16) for _ in range(8)], [1, 2, 4, 7, 8, 11, 13, 14], range(0, 4),
         rng.randint(4, 8), 0),
    ]
    for name, widths, enabled, warmup, patterns, extra in cases:
        if name == "pulses":
            # domain 2 left out, so its cores keep the loaded stimulus, and the others pulse 2 to 4 times
            await bench.set_capture(0b1011, [3, 4, 1, 2], settle=3, window=2)
        configs = lbist_configs(rng, nodes, widths, enabled, warmup)
        await bench.configure(configs, rng, extra)
        geometry = bench.model.geometry
        seed = rng.getrandbits(64)
        outcome, _ = await bench.lbist(seed, patterns)
        dut._log.info(f"{name}: F {geometry.frame}, N {geometry.frames}, K {patterns}, seed {seed:016x}, "
                      f"signature {outcome.signature:08x} over {outcome.payload_words} words")
        if name in ("narrow", "one pattern"):
            wrong = outcome.signature ^ 1 << rng.randrange(32)
            await bench.lbist(seed, patterns, expected=wrong)
        bench.check_cores()
    bench.check_timing()


def pick_fault(model, seed, rng, limit, nodes, earliest=3):
    """A stuck-at-0 AND term on an observed chain of one of nodes whose first failing run is between earliest
    and limit patterns; returns (node, chain, cell, first)."""
    for _ in range(200):
        node = rng.choice(nodes)
        mask = model.nodes[node].mask
        chain = rng.choice([c for c in range(CHAINS) if mask >> c & 1])
        cell = rng.randrange(model.chain_len)
        faulty = copy.deepcopy(model)
        plant_stuck_term(faulty.cores[node], chain, cell, 0)
        first = first_failing_pattern(model, faulty, seed, limit)
        if first is not None and first >= earliest:
            return node, chain, cell, first
    raise AssertionError("no fault found whose first failing pattern is in range")


@cocotb.test()
async def test_lbist_fault_search(dut):
    """A stuck AND term in one core's capture function: the failing signature is the model's, and runs with
    smaller K, judged by PASS and FAIL alone, find the first failing pattern that the model gives."""
    bench = LbistBench(dut, seed=12)
    await bench.start()
    rng = random.Random(12)
    enabled = [2, 5, 11]
    configs = lbist_configs(rng, bench.num_nodes, [rng.randint(4, 12) for _ in enabled], enabled)
    await bench.configure(configs, rng)
    model = bench.model
    seed = rng.getrandbits(64)
    limit = 12
    node, chain, cell, first = pick_fault(model, seed, rng, limit, enabled)
    good = copy.deepcopy(model)
    bench.plant(node, chain, cell, 0)
    # every run from the first failing pattern on fails, so a search by halving finds it
    for patterns in range(first + 1, limit + 1):
        assert expected_signature(good, seed, patterns) != expected_signature(model, seed, patterns)
    dut._log.info(f"core {node}: AND term of chain {chain} cell {cell} stuck at 0, first failing pattern {first}")

    low, high = 1, limit
    outcome, view = await bench.lbist(seed, limit, expected=expected_signature(good, seed, limit))
    assert view["FAIL"] and outcome.signature != expected_signature(good, seed, limit)
    tried = [limit]
    while low < high:
        middle = (low + high) // 2
        _, view = await bench.lbist(seed, middle, expected=expected_signature(good, seed, middle))
        tried.append(middle)
        if view["FAIL"]:
            high = middle
        else:
            low = middle + 1
    dut._log.info(f"runs of K {tried}: first failing pattern {low}")
    assert low == first, f"search found pattern {low}, model {first}"
    bench.plant(node, chain, cell, None)
    await bench.lbist(seed, limit, expected=expected_signature(good, seed, limit))
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_lbist_history(dut):
    """Two runs with one seed after different earlier tester traffic (other chain contents, pending responses,
    another geometry in between) give the same signature, with C covering the chains."""
    bench = LbistBench(dut, seed=13)
    await bench.start()
    rng = random.Random(13)
    model = bench.model
    enabled = sorted(rng.sample(range(bench.num_nodes), 5))
    configs = lbist_configs(rng, bench.num_nodes, [rng.randint(1, 16) for _ in enabled], enabled)
    await bench.configure(configs, rng)
    masks = [model.nodes[n].mask for n in model.geometry.enabled]
    seed = rng.getrandbits(64)
    patterns = 6
    signatures = []
    for traffic in range(2):
        if traffic == 0:
            for _ in range(3):
                bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
        else:
            other = lbist_configs(rng, bench.num_nodes, [rng.randint(1, 16) for _ in range(3)], [0, 7, 15],
                                  shifts=range(4, 12))
            bench.submit(model.config_packet(other))
            bench.submit(model.mask_packet(x_free_masks(model)))
            bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
            bench.submit(model.config_packet(configs))
            bench.submit(model.mask_packet(masks))
            bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
            bench.submit(model.random_pattern(rng, 0))
        await bench.quiet()
        bench.check_cores()
        outcome, view = await bench.lbist(seed, patterns)
        signatures.append(view["SIGNATURE"])
    dut._log.info(f"signatures after two histories: {[f'{s:08x}' for s in signatures]}")
    assert signatures[0] == signatures[1]
    bench.check_timing()


@cocotb.test()
async def test_lbist_span(dut):
    """A run takes as long on out_data, from its first returned header to its last returned trailer, as the
    same packets with good CRCs sent from pads that never gap; for a paced frame and one over 128 bits.
    Through the run in_ready stays low and sts_lbist_busy high, and it falls within 2 cycles of the end."""
    bench = LbistBench(dut, seed=14)
    await bench.start()
    rng = random.Random(14)
    nodes = bench.num_nodes
    cases = [("paced", [rng.randint(9, 16), rng.randint(1, 16), rng.randint(1, 16)], [0, 4, 8], 5),
             ("wide", [rng.randint(12, 16) for _ in range(10)], list(range(3, 13)), 4)]
    for name, widths, enabled, patterns in cases:
        configs = lbist_configs(rng, nodes, widths, enabled)
        await bench.configure(configs, rng)
        seed = rng.getrandbits(64)
        spans = []
        outcome, _ = await bench.lbist(seed, patterns, span=spans)
        await bench.quiet()
        pads = run_packets(bench.model.geometry, seed, patterns, good_crc=True)
        offset = sum(len(p.words) for p in bench.expected)
        watch = cocotb.start_soon(bench.out_span(offset, sum(len(p) for p in pads)))
        for words in pads:
            bench.submit(words)
        assert await bench.wait_words(offset + sum(len(p) for p in pads), bench.run_timeout(outcome))
        bench.check_returned()
        spans.append(await watch)
        await bench.quiet()
        run_watch, pad_watch = spans
        dut._log.info(f"{name}: F {bench.model.geometry.frame}, K {patterns}, span of the run "
                      f"{run_watch['span']} cycles, from the pads {pad_watch['span']}; sts_lbist_busy low "
                      f"{run_watch['busy lag']} cycles after the last trailer was logged")
        assert run_watch["span"] == pad_watch["span"], \
            f"{name}: run {run_watch['span']} cycles on out_data, pad stream {pad_watch['span']}"
        assert run_watch["ready high"] == 0 and run_watch["busy low"] == 0, \
            f"{name}: during the run in_ready high {run_watch['ready high']} cycles, sts_lbist_busy low " \
            f"{run_watch['busy low']} cycles"
        assert run_watch["busy lag"] <= 2, \
            f"{name}: sts_lbist_busy still high {run_watch['busy lag']} cycles after the last trailer"
        assert pad_watch["busy low"] == pad_watch["span"] and pad_watch["busy lag"] == 0, \
            f"{name}: sts_lbist_busy high during the pad stream"
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_lbist_inward(dut):
    """Wrapped cores A, B and C in INWARD mode and a plain core under LBIST: signatures as the model gives,
    a stuck AND term in core A fails as predicted, and every fabric output of the wrapped cores stays at its
    safe value in every cycle."""
    bench = LbistWrapBench(dut, seed=15)
    await bench.start()
    rng = random.Random(15)
    model = bench.model
    configs = with_d([normal(5, 17, warmup=1, outputs_code=2, mode=INWARD),
                      normal(12, WRAPPED_SHIFTS, warmup=3, outputs_code=3, mode=INWARD),
                      normal(7, WRAPPED_SHIFTS + 1, warmup=0, outputs_code=1, mode=INWARD),
                      normal(4, 16, warmup=2)], disabled(SAFE))
    await bench.configure(configs, rng)
    bench.check_modes()
    for patterns in (rng.randint(4, 10), rng.randint(1, 3)):
        outcome, _ = await bench.lbist(rng.getrandbits(64), patterns)
        dut._log.info(f"INWARD run of {patterns} patterns: signature {outcome.signature:08x}")
    good = copy.deepcopy(model)
    seed = rng.getrandbits(64)
    mask = model.nodes[CORE_A].mask
    bench.plant(CORE_A, rng.choice([c for c in range(CHAINS) if mask >> c & 1]), rng.randrange(16), 1)
    outcome, view = await bench.lbist(seed, 6, expected=expected_signature(good, seed, 6))
    assert view["FAIL"], "the stuck term in core A was not seen in 6 patterns"
    bench.plant(CORE_A, 0, 0, None)
    bench.check_cores()
    bench.check_timing()
    seen = bench.check_wrappers(for_wrapped({CORE_A: [INWARD], CORE_B: [INWARD], CORE_C: [INWARD]}))
    dut._log.info(f"monitored cycles: {seen}")


@cocotb.test()
async def test_lbist_reduced(dut):
    """A short run pair on a small ring for the reduced builds: a run with the model's signature as EXPECTED,
    tester traffic, then the same seed with one EXPECTED bit flipped. Both signatures equal the model's, the
    first run passes and the second fails."""
    bench = LbistBench(dut, seed=16)
    await bench.start()
    rng = random.Random(16)
    model = bench.model
    enabled = list(range(bench.num_nodes))
    configs = lbist_configs(rng, bench.num_nodes, [rng.randint(1, 16) for _ in enabled], enabled)
    await bench.configure(configs, rng)
    seed = rng.getrandbits(64)
    patterns = 4
    first, _ = await bench.lbist(seed, patterns)
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(model.random_pattern(rng, 0))
    await bench.quiet()
    bench.check_cores()
    wrong = first.signature ^ 1 << rng.randrange(32)
    second, _ = await bench.lbist(seed, patterns, expected=wrong)
    dut._log.info(f"F {model.geometry.frame}, K {patterns}, seed {seed:016x}: signatures {first.signature:08x} "
                  f"and {second.signature:08x}")
    bench.check_cores()
    bench.check_timing()


# cocotb tests that fail on the current design, with the reason
KNOWN_FAILURES = {}
WRAP_TESTS = ("test_lbist_inward",)
# the run pair of the reduced builds, left out of the 16-node run
REDUCED_TESTS = ("test_lbist_reduced",)
# the build of the wrapper top tests
WRAP_SOURCES = ("dv/models/fr_wcore_model.sv", "dv/models/fr_wrap_monitor.sv", "dv/tb/fr_wrap_tb.sv")


def test_lbist_run_top():
    run_cocotb("test_lbist_run", "tb_n16", num_nodes=16,
               testcase=cocotb_tests(globals(), leave_out=tuple(KNOWN_FAILURES) + WRAP_TESTS + REDUCED_TESTS))


# one history pair in the build without on-chip compare, on the build of its efficiency seeds
def test_lbist_run_nocmp():
    run_cocotb("test_lbist_run", "tb_nocmp_n16", num_nodes=16, build="nocmp", testcase="test_lbist_history")


# one short run pair on 2 nodes in each of the reload-only and no-row builds
@pytest.mark.parametrize("build", ["reload", "norow"])
def test_lbist_run_reduced(build):
    run_cocotb("test_lbist_run", f"tb_{build}_n2", num_nodes=2, build=build, testcase="test_lbist_reduced")


def test_lbist_run_wrapped():
    run_cocotb("test_lbist_run", "tb_wrap", num_nodes=4, toplevel="fr_wrap_tb", sources=WRAP_SOURCES,
               parameters=wrap_parameters(), testcase=[case for case in WRAP_TESTS if case not in KNOWN_FAILURES])


if KNOWN_FAILURES:
    @pytest.mark.parametrize("case", [
        pytest.param(case, marks=pytest.mark.xfail(strict=True, raises=AssertionError, reason=reason))
        for case, reason in KNOWN_FAILURES.items()])
    def test_lbist_run_known(case):
        if case in WRAP_TESTS:
            run_known_failure("test_lbist_run", "tb_wrap", case, num_nodes=4, toplevel="fr_wrap_tb",
                              sources=WRAP_SOURCES, parameters=wrap_parameters())
        else:
            run_known_failure("test_lbist_run", "tb_n16", case, num_nodes=16)
