# Scan delivery at the top: capture handshake faults, clk reset in mid-stream and pad backpressure
import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge, First, RisingEdge, Timer

from fr_pads import CLK_PS, ScanBench, run_cocotb, to_int
from fr_scan_stimulus import random_configs, x_free_masks
from model.fr_scan_model import CLEAR, FLAG_CAPTURE, ST_CAP_FAULT, ST_UNCONFIGURED, STATUS, packet

TIMEOUT = 100
RELEASE = 100
MODE_NORMAL = 0
MODE_NEVER = 1
MODE_STUCK = 2


def status_packet(bench):
    return packet(STATUS, 0, [0] * bench.num_nodes)


async def setup(dut, seed, gaps=0.0):
    bench = ScanBench(dut, gaps=gaps, seed=seed)
    await bench.start()
    rng = random.Random(seed)
    model = bench.model
    bench.submit(model.config_packet(random_configs(rng, bench.num_nodes, shifts=16, warmup=2, enable=1.0)))
    bench.submit(model.mask_packet(x_free_masks(model)))
    await bench.quiet()
    return bench, rng


def set_domain(bench, domain, mode, delay=0):
    bench.clkctl(domain).mode.value = mode
    bench.clkctl(domain).delay.value = delay


async def capture_round(bench, rng, patterns=2):
    for _ in range(patterns):
        bench.submit(bench.model.random_pattern(rng, FLAG_CAPTURE))
    await bench.quiet(cycles=2 * (TIMEOUT + RELEASE) + 50, timeout=20000)


@cocotb.test()
async def test_capture_slow_acknowledge(dut):
    bench, rng = await setup(dut, 31)
    set_domain(bench, 0, MODE_NORMAL, delay=40)
    await capture_round(bench, rng)
    status = bench.submit(status_packet(bench))[0]
    await bench.quiet()
    assert not status.status & ST_CAP_FAULT
    assert bench.counter("d0", "pulse_total") == 2
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_capture_late_acknowledge(dut):
    bench, rng = await setup(dut, 32)
    set_domain(bench, 1, MODE_NORMAL, delay=TIMEOUT + 40)
    await capture_round(bench, rng, patterns=1)
    # the late controller still pulses, so its cores capture; the request must stay up meanwhile
    bench.model.note_cap_fault()
    bench.submit(status_packet(bench))
    await bench.quiet()
    assert bench.counter("d1", "withdrawn") == 0, "request fell before the late acknowledge"
    assert to_int(dut.sts_cap_fault) == 1
    set_domain(bench, 1, MODE_NORMAL, delay=0)
    await capture_round(bench, rng, patterns=2)
    bench.submit(status_packet(bench))
    await bench.quiet()
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_capture_dead_domain(dut):
    bench, rng = await setup(dut, 33)
    set_domain(bench, 2, MODE_NEVER)
    bench.model.domain_captures[2] = False
    await capture_round(bench, rng, patterns=1)
    bench.model.note_cap_fault()
    bench.submit(status_packet(bench))
    await bench.quiet()
    assert to_int(dut.sts_cap_fault) == 1
    # a dead domain gets no further requests and the stream goes on
    await capture_round(bench, rng, patterns=3)
    bench.submit(status_packet(bench))
    await bench.quiet()
    assert bench.counter("d2", "requests") == 1
    assert bench.counter("d2", "withdrawn") == 0
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_capture_stuck_acknowledge(dut):
    bench, rng = await setup(dut, 34)
    set_domain(bench, 3, MODE_STUCK)
    await capture_round(bench, rng, patterns=1)
    bench.model.note_cap_fault()
    bench.model.domain_captures[3] = False
    bench.submit(status_packet(bench))
    await bench.quiet()
    await capture_round(bench, rng, patterns=2)
    bench.submit(status_packet(bench))
    await bench.quiet()
    assert bench.counter("d3", "requests") == 1
    assert bench.counter("d3", "raise_with_ack") == 0
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_clk_reset_mid_stream(dut):
    bench, rng = await setup(dut, 35)
    model = bench.model
    for _ in range(4):
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    for _ in range(rng.randint(60, 200)):
        await RisingEdge(dut.clk)
    # reset, then a STATUS offered from the cycle rst_n rises
    await bench.reset(cycles=3)
    released = bench.cycle
    bench.submit(status_packet(bench))
    await bench.wait_sent()
    dut._log.info(f"STATUS accepted at cycles {[c - released for c in bench.accepted[-(bench.num_nodes + 2):]]} "
                  f"after release, in_ready first high in sample {bench.ready_seen_after_reset}")
    await bench.quiet()
    assert bench.ready_seen_after_reset is not None and bench.ready_seen_after_reset >= 3, \
        f"in_ready first high in sample {bench.ready_seen_after_reset} after rst_n rose"
    dut._log.info(f"in_ready first high in sample {bench.ready_seen_after_reset} after rst_n rose")
    assert to_int(dut.sts_scan_fail) == 0
    bench.submit(model.config_packet(random_configs(rng, bench.num_nodes, shifts=16, warmup=1)))
    bench.submit(model.mask_packet(x_free_masks(model)))
    for _ in range(2):
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(model.flush_packet())
    await bench.quiet()
    bench.check_cores()
    bench.check_timing()


@cocotb.test()
async def test_clk_reset_first_word(dut):
    """rst_n in mid-stream, then a STATUS whose header is first offered in the first cycle in which in_ready
    may be high: it is taken in the first cycle in_ready is high, once, and returns as the model says."""
    bench, rng = await setup(dut, 38)
    model = bench.model
    for _ in range(3):
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    await bench.cycles(rng.randint(60, 200))
    await bench.reset(cycles=3)
    # sample 1 is the cycle in which rst_n rises; the logic leaves reset on the second edge after it
    first_sample = bench.cycle
    await FallingEdge(dut.clk)
    before = len(bench.accepted)
    header = bench.queue.stop
    returned = bench.submit(status_packet(bench))
    await bench.quiet()
    offered = bench.offer_cycle(header)
    taken = bench.accepted[before]
    ready = bench.ready_seen_after_reset
    dut._log.info(f"header offered in sample {offered - first_sample + 1}, taken in sample "
                  f"{taken - first_sample + 1}, in_ready first high in sample {ready}")
    assert offered - first_sample + 1 == 3, f"header first offered in sample {offered - first_sample + 1}, not 3"
    assert ready is not None and ready >= 3, f"in_ready first high in sample {ready} after rst_n rose"
    assert taken - first_sample + 1 == ready, \
        f"header taken in sample {taken - first_sample + 1}, in_ready first high in sample {ready}"
    assert len(bench.accepted) - before == len(returned[0].words), "STATUS words taken more or less than once"
    assert returned[0].status & ST_UNCONFIGURED, "model: the head is unconfigured after rst_n"
    bench.check_timing()


@cocotb.test()
async def test_clk_reset_during_capture(dut):
    bench, rng = await setup(dut, 36)
    set_domain(bench, 0, MODE_NORMAL, delay=30)
    bench.submit(bench.model.random_pattern(rng, FLAG_CAPTURE))
    await bench.wait_sent()
    if to_int(dut.scan_en) != 0:
        await First(FallingEdge(dut.scan_en), Timer(2000 * CLK_PS, unit="ps"))
    assert to_int(dut.scan_en) == 0, "no capture within 2,000 cycles of the pattern"
    await bench.reset(cycles=2)
    set_domain(bench, 0, MODE_NORMAL, delay=0)
    bench.submit(packet(CLEAR))
    bench.submit(status_packet(bench))
    await bench.quiet()
    assert to_int(dut.scan_en) == 1
    bench.check_timing()


@cocotb.test()
async def test_pad_backpressure(dut):
    bench, rng = await setup(dut, 37, gaps=0.6)
    model = bench.model
    for _ in range(3):
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
        bench.submit(status_packet(bench))
    bench.submit(model.flush_packet())
    await bench.quiet(timeout=20000)
    bench.check_cores()
    bench.check_timing()


@pytest.mark.parametrize("num_nodes", [2, 16])
def test_scan_capture(num_nodes):
    run_cocotb("test_scan_capture", f"tb_n{num_nodes}", num_nodes=num_nodes)
