# Scan delivery at the top: packet sequences, slot widths, frame widths and compare mode
import random

import cocotb
import pytest

from fr_pads import ScanBench, run_cocotb
from fr_scan_stimulus import compare_configs, random_configs, width_configs, with_expected, x_free_masks
from model.fr_scan_model import (
    CLEAR, DISABLED, FLAG_CAPTURE, FLAG_DISCARD, FLAG_UNLOAD_ONLY, STATUS, Geometry, normal, packet)


async def run_set(bench, rng, patterns=3, flags=FLAG_CAPTURE, masks=None):
    model = bench.model
    bench.submit(model.mask_packet(masks or x_free_masks(model)))
    for _ in range(patterns):
        bench.submit(model.random_pattern(rng, flags))
    bench.submit(model.flush_packet())
    await bench.quiet()
    bench.check_cores()


@cocotb.test()
async def test_sequence_directed(dut):
    bench = ScanBench(dut)
    await bench.start()
    model = bench.model
    rng = random.Random(1)
    configs = width_configs(bench.num_nodes, [5, 3] + [4] * (bench.num_nodes - 2), shifts=16, warmup=2)
    bench.submit(packet(STATUS, 0, [0] * bench.num_nodes))
    bench.submit(model.config_packet(configs))
    await run_set(bench, rng, patterns=2)
    bench.submit(packet(STATUS, 0, [0] * bench.num_nodes))
    bench.submit(packet(CLEAR))
    bench.submit(model.random_pattern(rng, FLAG_UNLOAD_ONLY | FLAG_CAPTURE))
    bench.submit(model.random_pattern(rng, FLAG_DISCARD | FLAG_CAPTURE))
    bench.submit(model.random_pattern(rng))
    bench.submit(model.flush_packet())
    await bench.quiet()
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_sequence_random(dut):
    bench = ScanBench(dut, gaps=0.25)
    await bench.start()
    for seed in (2, 3, 4):
        if seed != 2:
            await bench.reset()
        bench.rng = random.Random(seed)
        rng = random.Random(seed)
        model = bench.model
        for _ in range(2):
            bench.submit(model.config_packet(random_configs(rng, bench.num_nodes)))
            bench.submit(model.mask_packet(x_free_masks(model)))
            for _ in range(3):
                flags = rng.choice([0, FLAG_CAPTURE, FLAG_CAPTURE, FLAG_UNLOAD_ONLY | FLAG_CAPTURE])
                bench.submit(model.random_pattern(rng, flags))
                if rng.random() < 0.3:
                    bench.submit(packet(STATUS, 0, [0] * bench.num_nodes))
            bench.submit(model.flush_packet())
            await bench.quiet()
            bench.check_cores()
        bench.check_timing()
        dut._log.info(f"random seed {seed}: {len(bench.out)} words returned and checked")


@cocotb.test()
async def test_every_width(dut):
    bench = ScanBench(dut)
    await bench.start()
    rng = random.Random(5)
    model = bench.model
    for width in range(0, 17):
        # width 0 bypasses node 0; node 1 keeps a fixed width so that some node is enabled
        widths = [width, 16 - width if width < 16 else 1] + [(width + n) % 17 for n in range(2, bench.num_nodes)]
        bench.submit(model.config_packet(width_configs(bench.num_nodes, widths, shifts=18, warmup=1)))
        await run_set(bench, rng, patterns=2)
    bench.check_timing()


def straddling_configs(num_nodes):
    """Widths 13 and 7 give F = 20; shifts chosen so node 1's last shift slot straddles a word."""
    widths = [13, 7]
    frame = 20
    for shifts in range(16, 40):
        start = (shifts - 1) * frame + 13
        if start % 32 + 7 > 32:
            break
    return width_configs(num_nodes, widths, shifts=shifts), shifts


@cocotb.test()
async def test_straddle_last_shift(dut):
    bench = ScanBench(dut)
    await bench.start()
    configs, shifts = straddling_configs(bench.num_nodes)
    geometry = Geometry(configs)
    start = (shifts - 1) * geometry.frame + geometry.prefix[1]
    assert start % 32 + 7 > 32
    bench.submit(bench.model.config_packet(configs))
    await run_set(bench, random.Random(6), patterns=3)
    bench.check_timing()


def frame_configs(num_nodes, frame):
    widths = []
    left = frame
    while left and len(widths) < num_nodes:
        widths.append(min(16, left))
        left -= widths[-1]
    return width_configs(num_nodes, widths, shifts=17, warmup=1) if not left else None


@cocotb.test()
async def test_frame_widths(dut):
    bench = ScanBench(dut)
    await bench.start()
    rng = random.Random(7)
    tried = []
    for frame in (1, 26, 31, 32, 33, 127, 128, 129):
        configs = frame_configs(bench.num_nodes, frame)
        if configs is None:
            continue
        tried.append(frame)
        bench.submit(bench.model.config_packet(configs))
        await run_set(bench, rng, patterns=2)
    dut._log.info(f"frame widths run: {tried}")
    bench.check_timing()


@cocotb.test()
async def test_single_width_one(dut):
    bench = ScanBench(dut)
    await bench.start()
    configs = [DISABLED] * bench.num_nodes
    configs[bench.num_nodes - 1] = normal(1, 16, warmup=3, outputs_code=0)
    bench.submit(bench.model.config_packet(configs))
    await run_set(bench, random.Random(8), patterns=3)
    assert bench.model.geometry.pattern_words == 1
    bench.check_timing()


async def compare_set(bench, good, rng, patterns, fail_at=None, flags=FLAG_CAPTURE):
    """Send patterns whose expected fields come from the good-machine model."""
    for index in range(patterns):
        words = with_expected(good, good.random_pattern(rng, flags), fail_at if index == patterns - 1 else None)
        good.feed(words)
        bench.submit(words)
    words = with_expected(good, good.flush_packet())
    good.feed(words)
    bench.submit(words)
    await bench.quiet()


@cocotb.test()
async def test_compare_pass_and_fail(dut):
    import copy
    bench = ScanBench(dut)
    await bench.start()
    rng = random.Random(9)
    model = bench.model
    configs = compare_configs(rng, bench.num_nodes)
    bench.submit(model.config_packet(configs))
    bench.submit(model.mask_packet(x_free_masks(model)))
    await bench.quiet()
    good = copy.deepcopy(model)
    await compare_set(bench, good, rng, 3)
    status = bench.submit(packet(STATUS, 0, [0] * bench.num_nodes))[0]
    assert all(word == 0 for word in status.words[1:-1]), "model fails a good machine"
    # one wrong expected bit in node 1, slot 5 of the third pattern
    await compare_set(bench, good, rng, 3, fail_at=(1, 5))
    status = bench.submit(packet(STATUS, 0, [0] * bench.num_nodes))[0]
    assert status.words[2] >> 31, "model missed the planted fail"
    await bench.quiet()
    bench.submit(packet(CLEAR))
    bench.submit(packet(STATUS, 0, [0] * bench.num_nodes))
    await bench.quiet()
    dut._log.info(f"first fail word of node 1: {status.words[2]:08x}")
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_restart_behind_commit(dut):
    """A CONFIG or a CLEAR right behind the trailer of a committed compare PATTERN, while that pattern's
    commit may still be on its way to the pattern count: the first fail after it reports pattern 0."""
    import copy
    bench = ScanBench(dut)
    await bench.start()
    rng = random.Random(11)
    model = bench.model
    configs = compare_configs(rng, bench.num_nodes)
    bench.submit(model.config_packet(configs))
    bench.submit(model.mask_packet(x_free_masks(model)))
    await bench.quiet()
    node = 1
    for restart in ("config", "clear", "config", "clear"):
        for flags in (FLAG_CAPTURE, 0):
            good = copy.deepcopy(model)
            stream = []
            for _ in range(2):
                words = with_expected(good, good.random_pattern(rng, flags))
                good.feed(words)
                stream.append(words)
            restart_words = good.config_packet(configs) if restart == "config" else packet(CLEAR)
            good.feed(restart_words)
            stream.append(restart_words)
            if restart == "config":
                mask = good.mask_packet(x_free_masks(good))
                good.feed(mask)
                stream.append(mask)
            # one wrong expected bit in a slot whose compare is inside the first pattern after the restart
            cfg = good.geometry.configs[node]
            slot = rng.randint(cfg.warmup + 2, cfg.warmup + cfg.shifts - 1)
            stream.append(with_expected(good, good.random_pattern(rng, flags), fail_at=(node, slot)))
            # the packets go to the pads back to back, with no idle word between them
            for words in stream:
                bench.submit(words)
            status = bench.submit(packet(STATUS, 0, [0] * bench.num_nodes))[0]
            await bench.quiet()
            word = status.words[1 + node]
            assert word >> 31 and (word >> 16) & 0xFFF == 0, f"model: node {node} status {word:08x}"
            dut._log.info(f"{restart} behind a commit, flags {flags}: node {node} status {word:08x}")
            bench.submit(packet(CLEAR))
            await bench.quiet()
    bench.check_cores()
    bench.check_timing()


def two_step_geometries(num_nodes, rng):
    """Configs whose last enabled node has a 16-bit slot (two ring steps), with the pattern's bit count
    ending exactly on a word, or leaving the last slot straddling into the last payload word."""
    found = []
    # (residue of the pattern's bit count mod 32, frame of 128 bits or more, where the ring words are the
    # packet words); residues 1 to 15 leave the 16-bit last slot straddling into the last word
    wide = num_nodes * 9 >= 128
    targets = [(0, False), (4, wide), (12, wide), (15, False), (0, wide)]
    for attempt in range(2000):
        count = rng.randint(8 if wide and attempt % 2 else 1, num_nodes)
        widths = [rng.randint(9, 16) for _ in range(count - 1)] + [16]
        frame = sum(widths)
        for shifts in range(3, 12):
            warmup = rng.randint(0, 3)
            residue = (warmup + shifts) * frame % 32
            target = (residue, frame >= 128)
            if target in targets:
                targets.remove(target)
                configs = [normal(w, shifts, warmup) for w in widths] + [DISABLED] * (num_nodes - count)
                found.append((configs, residue))
                break
        if not targets:
            break
    return found


@cocotb.test()
async def test_two_step_last_slot(dut):
    """The last slot of a pattern needs two ring steps and ends in the last payload word, and the next
    PATTERN header comes right behind the trailer: the last shift's stimulus and the next pattern's first
    shift are both as the model says."""
    bench = ScanBench(dut)
    await bench.start()
    rng = random.Random(12)
    model = bench.model
    geometries = two_step_geometries(bench.num_nodes, rng)
    assert len(geometries) >= 4, f"only {len(geometries)} geometries found"
    for configs, residue in geometries:
        geometry = Geometry(configs)
        last = geometry.enabled[-1]
        end = geometry.frames * geometry.frame
        start = end - 16
        assert start + 16 == end and (end - 1) // 32 == geometry.pattern_words - 1
        dut._log.info(f"F {geometry.frame}, N {geometry.frames}, last slot of node {last} at bits {start} to "
                      f"{end - 1}, {'straddling' if start // 32 != (end - 1) // 32 else 'in one word'}")
        for flags in (0, FLAG_CAPTURE):
            bench.submit(model.config_packet(configs))
            bench.submit(model.mask_packet(x_free_masks(model)))
            for _ in range(3):
                bench.submit(model.random_pattern(rng, flags))
            bench.submit(model.flush_packet())
            await bench.quiet()
            bench.check_cores()
    bench.check_timing()


@pytest.mark.parametrize("num_nodes", [2, 16])
def test_scan_basic(num_nodes):
    run_cocotb("test_scan_basic", f"tb_n{num_nodes}", num_nodes=num_nodes)
