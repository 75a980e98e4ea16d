# Stuck-at coverage of the sample core through the scan network against the same cubes applied directly
import json
import os
import random
import time
from pathlib import Path

import cocotb
import numpy as np
from cocotb.triggers import FallingEdge

from fr_pads import ScanBench, build_path, run_cocotb
from model.fr_scan_model import (
    CHAIN_MASK, CHAINS, FLAG_UNLOAD_ONLY, FLUSH, PATTERN, Encoder, ScanModel, compact, decode_header, field,
    normal, unpack_words)

CHAIN_LEN = 16
CELLS = CHAINS * CHAIN_LEN

# the encoding target's geometry: 8 injector bits per slot, 6 warm-up slots, one slot per shift
STIMULUS = 8
WARMUP = 6
OUTPUTS_CODE = 3
OUTPUTS = 8
CARE_TARGET = 20
LOSS_LIMIT = 1.0
SEED = 1
# faults whose compactor judgement is checked against the transaction model's compactor
MODEL_CHECKED_FAULTS = 24
TOP_NODES = 16
TOP_ROUNDS = 2


def node_config():
    return normal(STIMULUS, CHAIN_LEN, warmup=WARMUP, outputs_code=OUTPUTS_CODE)


def sample_core():
    import fr_atpg

    return fr_atpg.SampleCore(fr_atpg.netlist(build_path("sample_core")))


def encode(cubes, rng):
    """Seeds from the model's solver and the chain contents its decompressor loads; None for a miss."""
    encoder = Encoder(STIMULUS, WARMUP, CHAIN_LEN, CHAIN_LEN)
    encoded = []
    for cube in cubes:
        slots = encoder.solve(cube, rng)
        if slots is None:
            encoded.append(None)
            continue
        contents, _ = encoder.expand(slots).flat()
        for (chain, cell), value in cube.items():
            assert contents >> (chain * CHAIN_LEN + cell) & 1 == value, "decompressed load misses a care bit"
        encoded.append((slots, contents))
    return encoded


def unload_words(captured, mask):
    """Scan-out word of every unload shift: bit c of word s is cell CHAIN_LEN - 1 - s of chain c."""
    words = []
    for shift in range(CHAIN_LEN):
        cell = CHAIN_LEN - 1 - shift
        words.append(sum((captured >> (chain * CHAIN_LEN + cell) & 1) << chain for chain in range(CHAINS)) & mask)
    return words


def expected_responses(captured, mask):
    return [compact(word, CHAIN_MASK, OUTPUTS) for word in unload_words(captured, mask)]


def slot_responses(returned, geometry, node):
    """Response field and its unknown bits of every slot of node over the returned PATTERN and FLUSH
    packets, in order."""
    cfg = geometry.configs[node]
    slots = []
    for packet in returned:
        opcode = decode_header(packet.words[0]).opcode
        if opcode not in (PATTERN, FLUSH):
            continue
        frames = geometry.frames if opcode == PATTERN else 2
        stream = unpack_words(packet.words[1:-1])
        unknown = unpack_words(packet.unknown[1:-1])
        for k in range(frames):
            start = k * geometry.frame + geometry.prefix[node]
            slots.append((field(stream, start, cfg.width), field(unknown, start, cfg.width)))
    return slots


def unloads_from_slots(slots, patterns):
    """Responses of the shifts of each PATTERN after the first, from the node's returned slots (lag of
    2). The first PATTERN unloads what the chains held before, so it is left out."""
    frames = WARMUP + CHAIN_LEN
    unloads = []
    for number in range(1, patterns):
        base = number * frames + WARMUP
        shifts = [slots[base + shift + 2] for shift in range(CHAIN_LEN)]
        assert not any(unknown for _, unknown in shifts), "an unknown response bit passed the X mask"
        unloads.append([value & ((1 << OUTPUTS) - 1) for value, _ in shifts])
    return unloads


def through_model(encoded, captures):
    """Run the network patterns through the transaction model with one node and check what it loads
    and returns. captures[n] is (value, unknown, mask) of pattern n."""
    model = ScanModel(num_nodes=1, chain_len=CHAIN_LEN)
    returned = model.feed(model.config_packet([node_config()]))
    mask = CHAIN_MASK
    for number, (slots, contents) in enumerate(encoded):
        returned += model.feed(model.mask_packet([mask]))
        returned += model.feed(model.pattern_packet({0: slots}))
        core = model.cores[0]
        assert core.flat()[0] == contents, f"pattern {number}: model chains differ from the decompressed load"
        value, unknown, mask = captures[number]
        core.load(value)
        for cell in range(CELLS):
            if unknown >> cell & 1:
                chain, position = divmod(cell, CHAIN_LEN)
                core.unknown[position] |= 1 << chain
    returned += model.feed(model.mask_packet([mask]))
    returned += model.feed(model.pattern_packet({0: [0] * (WARMUP + CHAIN_LEN)}, FLAG_UNLOAD_ONLY))
    returned += model.feed(model.flush_packet())
    slots = slot_responses(returned, model.geometry, 0)
    unloads = unloads_from_slots(slots, len(encoded) + 1)
    for number, (value, _, mask) in enumerate(captures):
        expected = expected_responses(value, mask)
        assert unloads[number] == expected, f"pattern {number}: model responses differ from the compaction"


def model_judgement(simulator, fault):
    """Per pattern: the faulty responses differ from the good ones at the model's compactor for every
    sensor value."""
    count = simulator.patterns * simulator.cases
    good = np.unpackbits(simulator.good, axis=-1, count=count, bitorder="little")
    faulty = np.unpackbits(simulator.capture(fault), axis=-1, count=count, bitorder="little")
    flags = []
    for pattern in range(simulator.patterns):
        mask = int.from_bytes(np.packbits(simulator.masks[pattern], bitorder="little").tobytes(), "little")
        every = True
        for case in range(simulator.cases):
            column = pattern * simulator.cases + case
            good_value = int.from_bytes(np.packbits(good[:, column], bitorder="little").tobytes(), "little")
            faulty_value = int.from_bytes(np.packbits(faulty[:, column], bitorder="little").tobytes(), "little")
            every &= (expected_responses(good_value, mask) != expected_responses(faulty_value, mask))
        flags.append(every)
    return np.array(flags)


def test_coverage_loss():
    import fr_atpg

    times = {}
    started = time.process_time()

    def lap(name):
        times[name] = time.process_time() - started - sum(times.values())

    core = sample_core()
    lap("netlist")
    cubes, summary = fr_atpg.generate_cubes(core, care_target=CARE_TARGET, seed=SEED)
    lap("ATPG")
    care = [len(cube) for cube in cubes]
    rng = random.Random(SEED)

    # direct: random fill, judged at every known cell
    direct = [fr_atpg.fill(cube, rng) for cube in cubes]
    direct_result = fr_atpg.coverage(core, direct, outputs=OUTPUTS, at_outputs=False)
    lap("direct fault simulation")

    # through the network: decompressed loads, judged at the compactor outputs with the X masks
    encoded = encode(cubes, rng)
    loaded = [entry for entry in encoded if entry is not None]
    checked = []
    lap("encoding")

    def check(simulator, first):
        # the capture view agrees with kyupy, and the vectorized compactor with the model's
        for pattern in range(0, simulator.patterns, 16):
            value, unknown = core.capture(loaded[first + pattern][1])
            known = int.from_bytes(np.packbits(simulator.known[:, pattern], bitorder="little").tobytes(), "little")
            good = int.from_bytes(np.packbits(simulator.good_bits[:, pattern], bitorder="little").tobytes(), "little")
            assert unknown == (~known & ((1 << CELLS) - 1)), "three-valued capture and kyupy disagree on unknowns"
            assert value == good & known, "three-valued capture and kyupy disagree"
        if first == 0:
            step = max(1, len(core.faults) // MODEL_CHECKED_FAULTS)
            for fault in core.faults[::step]:
                _, compacted = simulator.detect(fault, OUTPUTS)
                assert np.array_equal(compacted, model_judgement(simulator, fault)), f"fault {fault}: judgement"
                checked.append(fault)

    network = fr_atpg.coverage(core, [contents for _, contents in loaded], outputs=OUTPUTS, check=check)
    lap("network fault simulation")
    captures = [(good, ~known & ((1 << CELLS) - 1), mask)
                for good, known, mask in zip(network.good, network.known, network.masks)]
    through_model(loaded, captures)
    lap("transaction model")

    faults = len(core.faults)
    direct_coverage = 100 * len(direct_result.at_cells) / faults
    network_cells = 100 * len(network.at_cells) / faults
    network_coverage = 100 * len(network.at_outputs) / faults
    loss = direct_coverage - network_coverage
    masked = sum(bin(CHAIN_MASK & ~mask).count("1") for mask in network.masks)
    lines = [
        f"sample core: {core.gates} gates, {CELLS} scan cells, {core.uncollapsed} stuck-at faults, "
        f"{faults} after collapsing",
        f"cubes: {len(cubes)}, care bits {np.mean(care):.1f} per cube ({100 * np.mean(care) / CELLS:.2f} percent, "
        f"{min(care)} to {max(care)}), untestable {len(summary['untestable'])}, aborted {len(summary['aborted'])}",
        f"encoded by the seed solver: {len(loaded)} of {len(cubes)}; masked chain unloads {masked}",
        f"coverage direct {direct_coverage:.2f} percent, through the network {network_coverage:.2f} percent "
        f"(decompressed loads at the cells {network_cells:.2f}), loss {loss:.2f} points (limit {LOSS_LIMIT:.0f})",
        f"model cross-checks: {len(loaded)} patterns through the transaction model, "
        f"{len(checked)} faults judged by its compactor",
        "time, seconds of one core: " + ", ".join(f"{name} {value:.1f}" for name, value in times.items())
        + f", total {time.process_time() - started:.1f}",
    ]
    report = build_path("sample_core") / "coverage_loss.txt"
    report.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    assert abs(np.mean(care) / CELLS - 0.02) < 0.005, "cubes are not near 2 percent care bits"
    assert loss <= LOSS_LIMIT, f"coverage loss {loss:.2f} points above {LOSS_LIMIT} ({direct_coverage:.2f} direct, " \
                               f"{network_coverage:.2f} through the network)"


# top level: a sample of the network patterns through the pads, the chains and the compactors of fr_tb

def top_sample(path):
    """The first TOP_NODES x TOP_ROUNDS cubes, encoded, with the sample core's good captures."""
    import fr_atpg

    core = sample_core()
    count = TOP_NODES * TOP_ROUNDS
    cubes, _ = fr_atpg.generate_cubes(core, care_target=CARE_TARGET, seed=SEED, max_cubes=count)
    encoded = encode(cubes, random.Random(SEED))
    assert all(entry is not None for entry in encoded), "a sample cube did not encode"
    patterns = []
    for slots, contents in encoded:
        value, unknown = core.capture(contents)
        mask = CHAIN_MASK
        for cell in range(CELLS):
            if unknown >> cell & 1:
                mask &= ~(1 << (cell // CHAIN_LEN))
        patterns.append({"slots": slots, "contents": contents, "captured": value, "unknown": unknown, "mask": mask,
                         "responses": expected_responses(value, mask)})
    path.write_text(json.dumps(patterns))


@cocotb.test()
async def test_coverage_sample(dut):
    bench = ScanBench(dut)
    await bench.start()
    model = bench.model
    patterns = json.loads(Path(os.environ["FR_COVLOSS_SAMPLE"]).read_text())
    rounds = [patterns[r * bench.num_nodes:(r + 1) * bench.num_nodes] for r in range(TOP_ROUNDS)]
    bench.submit(model.config_packet([node_config()] * bench.num_nodes))
    masks = [CHAIN_MASK] * bench.num_nodes
    first = len(bench.expected)
    for entries in rounds:
        bench.submit(model.mask_packet(masks))
        bench.submit(model.pattern_packet({n: entry["slots"] for n, entry in enumerate(entries)}))
        await bench.quiet()
        bench.check_cores()
        for n, entry in enumerate(entries):
            assert model.cores[n].flat()[0] == entry["contents"], f"core {n}: model load differs from the encoding"
        # the sample core's capture replaces the core model's own
        await FallingEdge(dut.clk)
        for n, entry in enumerate(entries):
            for chain in range(CHAINS):
                bench.core(n).cells[chain].value = entry["captured"] >> (chain * CHAIN_LEN) & ((1 << CHAIN_LEN) - 1)
            core = model.cores[n]
            core.load(entry["captured"])
            for cell in range(CELLS):
                if entry["unknown"] >> cell & 1:
                    chain, position = divmod(cell, CHAIN_LEN)
                    core.unknown[position] |= 1 << chain
            bench.core_shifts[n] = int(bench.core(n).shift_count.value)
        await FallingEdge(dut.clk)
        for n, entry in enumerate(entries):
            assert int(bench.core(n).contents.value) == entry["captured"], f"core {n}: capture not written"
        masks = [entry["mask"] for entry in entries]
    bench.submit(model.mask_packet(masks))
    bench.submit(model.pattern_packet({n: [0] * (WARMUP + CHAIN_LEN) for n in range(bench.num_nodes)},
                                      FLAG_UNLOAD_ONLY))
    bench.submit(model.flush_packet())
    await bench.quiet()
    bench.check_cores()
    bench.check_timing()

    # the responses the model expects, and the design returned, are the compacted captures
    returned = bench.expected[first:]
    for n in range(bench.num_nodes):
        unloads = unloads_from_slots(slot_responses(returned, model.geometry, n), TOP_ROUNDS + 1)
        for r, entries in enumerate(rounds):
            assert unloads[r] == entries[n]["responses"], f"core {n} round {r}: responses differ"


def test_coverage_loss_top(request):
    path = build_path("sample_core") / "top_sample.json"
    path.parent.mkdir(parents=True, exist_ok=True)
    top_sample(path)
    os.environ["FR_COVLOSS_SAMPLE"] = str(path)
    # the shared 16-node simulator may be used only from its own test group, else two workers build it at once
    groups = {mark.args[0] for mark in request.node.iter_markers("xdist_group") if mark.args}
    name = f"tb_n{TOP_NODES}" if f"tb_n{TOP_NODES}" in groups else f"tb_covloss_n{TOP_NODES}"
    run_cocotb("test_coverage_loss", name, num_nodes=TOP_NODES)
