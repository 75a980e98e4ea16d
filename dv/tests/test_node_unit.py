# fr_node alone: ring words in, ring words and core shifts out, checked against the model
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, Timer
from cocotb_tools.runner import get_results

import fr_runner
from fr_pads import CLK_PS, to_int
from fr_scan_stimulus import compare, compare_configs, random_configs, width_configs, with_expected, x_free_masks
from model.fr_scan_model import (
    CLEAR, CONFIG, FLAG_DISCARD, FLAG_UNLOAD_ONLY, FLUSH, LAG, PACE_BITS, PATTERN, STATUS, WORD_MASK,
    Core, ScanModel, decode_header, pack_bits, packet, ring_config_words, ring_words, unpack_words)

NODE = 2
POSITIONS = 4
CHAIN_LEN = 16


class NodeBench:
    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.model = ScanModel(POSITIONS, CHAIN_LEN)
        self.model.domain_captures = [False] * 4
        self.core = Core(NODE, CHAIN_LEN)
        self.core.load(0)
        for core in self.model.cores:
            core.load(0)
        self.words = []
        self.expected = []
        self.seen = []
        self.valid_in = []
        self.valid_out = []
        self.gaps = 0.0

    async def start(self):
        dut = self.dut
        dut.node_index.value = NODE
        dut.ri_valid.value = 0
        dut.ri_sop.value = 0
        dut.ri_eop.value = 0
        dut.ri_commit.value = 0
        dut.ri_data.value = 0
        dut.core_so.value = 0
        dut.rst_n.value = 0
        dut.clk.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLK_PS, unit="ps").start())
        for _ in range(4):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        for _ in range(3):
            await FallingEdge(dut.clk)
        cocotb.start_soon(self._ring())

    def mine(self, frames):
        """Stream mask of this node's slots."""
        geometry = self.model.geometry
        mask = 0
        if NODE in geometry.enabled:
            width = geometry.configs[NODE].width
            for k in range(frames):
                mask |= ((1 << width) - 1) << (k * geometry.frame + geometry.prefix[NODE])
        return mask

    def send(self, words, commit=True):
        """Queue one packet as ring words and record what should leave the node."""
        fields = decode_header(words[0])
        geometry_before = self.model.geometry
        payload = list(words[1:-1])
        if fields.opcode in (PATTERN, FLUSH):
            frames = geometry_before.frames if fields.opcode == PATTERN else LAG
            out, unknown = self.model.apply_nodes(words, commit)
            mine = self.mine(frames)
            stream = (unpack_words(payload) & ~mine) | (unpack_words(out) & mine)
            expected = pack_bits(stream, len(payload) * 32)
            ring_in = ring_words(payload, geometry_before, frames)
            ring_out = ring_words(expected, geometry_before, frames)
            unknown_out = ring_words(pack_bits(unpack_words(unknown) & mine, len(payload) * 32), geometry_before, frames)
            paced = geometry_before.frame < PACE_BITS
            per_frame = geometry_before.ring_frame_words
        elif fields.opcode == CONFIG:
            # the head sends the common and geometry words along with the CONFIG words
            self.model.apply_nodes(words, commit)
            ring_in = ring_config_words(words)[1:-1]
            ring_out = ring_in
            unknown_out = [0] * len(ring_in)
            paced = False
            per_frame = 1
        else:
            out, unknown = self.model.apply_nodes(words, commit)
            ring_in = payload
            ring_out = payload
            unknown_out = [0] * len(payload)
            if fields.opcode == STATUS:
                ring_out = list(payload)
                ring_out[NODE] = out[NODE]
            paced = False
            per_frame = 1
        self.words.append((1, 0, 0, words[0], 0))
        for index, word in enumerate(ring_in):
            # frames below 128 bits go at most one every 4 cycles
            self.words.append((0, 0, 0, word, 4 if paced and index % per_frame == 0 else 0))
        self.words.append((0, 1, 1 if commit else 0, words[-1], 0))
        self.expected.append((1, 0, 0, words[0], 0))
        self.expected += [(0, 0, 0, word, mask) for word, mask in zip(ring_out, unknown_out)]
        self.expected.append((0, 1, 1 if commit else 0, words[-1], 0))

    async def _ring(self):
        dut = self.dut
        position = 0
        since_frame = 99
        while True:
            await FallingEdge(dut.clk)
            dut.core_so.value = self.core.scan_out()[0]
            since_frame += 1
            drive = None
            if position < len(self.words) and self.rng.random() >= self.gaps:
                sop, eop, commit, word, spacing = self.words[position]
                if since_frame >= spacing:
                    drive = self.words[position]
                    position += 1
                    if spacing:
                        since_frame = 0
            if drive:
                dut.ri_valid.value = 1
                dut.ri_sop.value = drive[0]
                dut.ri_eop.value = drive[1]
                dut.ri_commit.value = drive[2]
                dut.ri_data.value = drive[3]
            else:
                dut.ri_valid.value = 0
                dut.ri_sop.value = 0
                dut.ri_eop.value = 0
                dut.ri_commit.value = 0
            await ReadOnly()
            self.valid_in.append(1 if drive else 0)
            out_valid = to_int(dut.ro_valid)
            self.valid_out.append(out_valid)
            if out_valid:
                self.seen.append((to_int(dut.ro_sop), to_int(dut.ro_eop), to_int(dut.ro_commit), to_int(dut.ro_data)))
            if to_int(dut.core_shift):
                self.core.shift(to_int(dut.core_si) or 0)

    async def drain(self, extra=40):
        for _ in range(100000):
            await FallingEdge(self.dut.clk)
            if len(self.seen) >= len(self.expected):
                break
        for _ in range(extra):
            await FallingEdge(self.dut.clk)
        self.check()

    def check(self):
        problems = []
        for index, (want, got) in enumerate(zip(self.expected, self.seen)):
            sop, eop, commit, word, unknown = want
            if got[:3] != (sop, eop, commit) or got[3] is None or (got[3] ^ word) & ~unknown & WORD_MASK:
                problems.append(f"ring word {index}: expected sop/eop/commit {sop}{eop}{commit} data {word:08x}, "
                                f"seen {got[0]}{got[1]}{got[2]} " + ("X" if got[3] is None else f"{got[3]:08x}"))
        if len(self.seen) != len(self.expected):
            problems.append(f"{len(self.seen)} ring words out, expected {len(self.expected)}")
        # one register stage
        if self.valid_out[1:] != self.valid_in[:-1]:
            first = next(i for i, (a, b) in enumerate(zip(self.valid_in[:-1], self.valid_out[1:])) if a != b)
            problems.append(f"ro_valid is not ri_valid one cycle later, first at sample {first}")
        model_core = self.model.cores[NODE]
        if model_core.cells != self.core.cells or model_core.shifts != self.core.shifts:
            problems.append(f"core chains differ: {self.core.shifts} shifts seen, model {model_core.shifts}")
        if to_int(self.dut.node_fail) != int(self.model.nodes[NODE].fail):
            problems.append(f"node_fail {to_int(self.dut.node_fail)}, model {int(self.model.nodes[NODE].fail)}")
        assert not problems, "node output differs from the model:\n  " + "\n  ".join(problems[:12])


def status(bench):
    return packet(STATUS, 0, [0] * POSITIONS)


@cocotb.test()
async def test_node_widths_and_offsets(dut):
    bench = NodeBench(dut, 41)
    await bench.start()
    model = bench.model
    rng = bench.rng
    cases = [[5, 3, 7, 0], [0, 0, 16, 0], [16, 16, 13, 9], [1, 1, 1, 1], [9, 16, 16, 16], [0, 15, 11, 0]]
    for widths in cases:
        bench.send(model.config_packet(width_configs(POSITIONS, widths, shifts=17, warmup=2)))
        bench.send(model.mask_packet(x_free_masks(model)))
        for _ in range(2):
            bench.send(model.random_pattern(rng))
        bench.send(model.flush_packet())
        bench.send(status(bench))
    await bench.drain()


@cocotb.test()
async def test_node_random(dut):
    bench = NodeBench(dut, 42)
    await bench.start()
    bench.gaps = 0.3
    model = bench.model
    rng = bench.rng
    for _ in range(4):
        bench.send(model.config_packet(random_configs(rng, POSITIONS, shifts=None, enable=0.9)))
        bench.send(model.mask_packet([rng.getrandbits(64) for _ in model.geometry.enabled]))
        for _ in range(3):
            flags = rng.choice([0, FLAG_UNLOAD_ONLY, FLAG_DISCARD, 0])
            bench.send(model.random_pattern(rng, flags), commit=rng.random() > 0.15)
        bench.send(model.flush_packet())
    await bench.drain()


@cocotb.test()
async def test_node_compare(dut):
    import copy
    bench = NodeBench(dut, 43)
    await bench.start()
    model = bench.model
    rng = bench.rng
    bench.send(model.config_packet(compare_configs(rng, POSITIONS)))
    bench.send(model.mask_packet(x_free_masks(model)))
    good = copy.deepcopy(model)
    for index in range(3):
        words = with_expected(good, good.random_pattern(rng), (NODE, 6) if index == 2 else None)
        good.apply_nodes(words, True)
        bench.send(words)
    words = with_expected(good, good.flush_packet())
    bench.send(words)
    bench.send(status(bench))
    await bench.drain()
    assert model.nodes[NODE].fail


@cocotb.test()
async def test_node_pending_over_failed_status(dut):
    import copy
    bench = NodeBench(dut, 44)
    await bench.start()
    model = bench.model
    rng = bench.rng
    # The node under test has the largest span, so its last two shifts are pending at the end of a pattern.
    configs = compare_configs(rng, POSITIONS)
    configs[NODE] = compare(3, 1, 16, warmup=3)
    bench.send(model.config_packet(configs))
    bench.send(model.mask_packet(x_free_masks(model)))
    good = copy.deepcopy(model)
    steps = [
        (lambda: with_expected(good, good.random_pattern(rng)), True),
        (lambda: status(bench), False),
        # the defect shows only in the first slot, which compares a response of pattern 0
        (lambda: with_expected(good, good.random_pattern(rng), (NODE, 0)), True),
        (lambda: packet(CLEAR, 0, []), False),
        (lambda: with_expected(good, good.random_pattern(rng)), True),
        (lambda: with_expected(good, good.flush_packet()), True),
    ]
    for make, commit in steps:
        words = make()
        good.apply_nodes(words, commit)
        bench.send(words, commit)
    bench.send(status(bench))
    await bench.drain()
    assert model.nodes[NODE].fail


MODEL_CASES = ["test_node_widths_and_offsets", "test_node_random", "test_node_compare"]


def test_node_unit():
    build_dir = fr_runner.build("node_unit", "fr_node", tb_models=False)
    fr_runner.run_checked(build_dir, "fr_node", "test_node_unit", seed=4, testcase=MODEL_CASES)


def test_node_unit_pending_over_failed_status():
    # Only a case that ran and failed raises AssertionError; a missing run stays an error.
    case = "test_node_pending_over_failed_status"
    build_dir = fr_runner.build("node_unit", "fr_node", tb_models=False)
    results = build_dir / f"results_test_node_unit_{case}.xml"
    results.unlink(missing_ok=True)
    try:
        fr_runner.run(build_dir, "fr_node", "test_node_unit", seed=4, testcase=case)
    except SystemExit:
        if not results.exists():
            raise
    total, failed = get_results(results)
    if total != 1:
        raise RuntimeError(f"{case}: {total} cocotb tests ran")
    assert failed == 0, f"{case} failed (see the log)"
