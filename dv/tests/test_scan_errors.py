# Scan delivery at the top: bad headers, lengths and CRCs, dropped CONFIG and pattern recovery
import copy
import random

import cocotb
import pytest

from fr_pads import ScanBench, run_cocotb
from fr_scan_stimulus import compare_configs, random_configs, with_expected, x_free_masks
from model.fr_scan_model import (
    CLEAR, CONFIG, DISABLED, DROP_CFG_REJECT, DROP_LENGTH, DROP_UNCONFIGURED, FLAG_CAPTURE, FLAG_DISCARD,
    FLUSH, MASK, PATTERN, STATUS, NodeConfig, packet)

OPCODES = (CONFIG, MASK, PATTERN, FLUSH, STATUS, CLEAR)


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


@pytest.mark.parametrize("num_nodes", [2, 16])
def test_scan_errors(num_nodes):
    run_cocotb("test_scan_errors", f"tb_n{num_nodes}", num_nodes=num_nodes)
