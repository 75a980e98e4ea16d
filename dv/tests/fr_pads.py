# Pad driver, tail monitor and model checks for the scan tests on fr_tb
import os
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer

import fr_runner
from model.fr_scan_model import WORD_MASK, ScanModel, crc16, decode_header

CLK_PS = 1876
NUM_DOMAINS = 4


def env_int(name, default):
    return int(os.environ.get(name, default))


def to_int(handle):
    try:
        return int(handle.value)
    except ValueError:
        return None


class ScanBench:
    def __init__(self, dut, gaps=0.0, seed=1, chain_len=None, num_nodes=None, has_compare=True):
        self.dut = dut
        self.num_nodes = num_nodes or env_int("FR_NUM_NODES", 16)
        self.chain_len = chain_len or env_int("FR_CHAIN_LEN", 16)
        self.rng = random.Random(seed)
        self.gaps = gaps
        self.model = ScanModel(self.num_nodes, self.chain_len, NUM_DOMAINS, has_compare)
        self.queue = deque()
        self.out = []
        self.expected = []
        self.accepted = []
        self.cycle = 0
        self.high_samples = 0
        self.last_requests = 0
        self.request_log = []
        self.in_reset = True
        self.drop_offer = False
        self.reset_violations = []
        self.ready_seen_after_reset = None
        self.core_shifts = [0] * self.num_nodes

    # setup
    async def start(self):
        dut = self.dut
        dut.in_valid.value = 0
        dut.in_data.value = 0
        dut.mem_en.value = 0
        dut.mem_we.value = 0
        dut.mem_addr.value = 0
        dut.mem_wdata.value = 0
        dut.tck.value = 0
        dut.tms.value = 1
        dut.tdi.value = 0
        dut.trst_n.value = 0
        dut.rst_n.value = 0
        # models keep their settings from test to test
        for d in range(NUM_DOMAINS):
            self.clkctl(d).mode.value = 0
            self.clkctl(d).delay.value = 0
        for n in range(self.num_nodes):
            self.core(n).defect.value = 0
        # reset goes low before the first clock edge so that no checker samples random state
        dut.clk.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLK_PS, unit="ps").start())
        cocotb.start_soon(self._pads())
        await self.reset()

    async def reset(self, cycles=4):
        dut = self.dut
        await FallingEdge(dut.clk)
        dut.rst_n.value = 0
        self.in_reset = True
        for _ in range(cycles):
            await FallingEdge(dut.clk)
        dut.rst_n.value = 1
        self.in_reset = False
        # a word offered when reset came is not offered again
        self.drop_offer = True
        self.queue.clear()
        self.model.reset()
        self.expected = []
        self.out = []
        self.load_cores()
        self.ready_seen_after_reset = None

    def load_cores(self):
        for n in range(self.num_nodes):
            self.model.cores[n].load(int(self.core(n).contents.value))
            self.core_shifts[n] = int(self.core(n).shift_count.value)
        # counts from before this reset ended are not the design's
        self.baseline = {}
        for n in range(self.num_nodes):
            for name in ("spacing_errors", "collision_errors"):
                self.baseline[(n, name)] = int(getattr(self.core(n), name).value)
        for d in range(NUM_DOMAINS):
            for name in ("raise_with_ack", "pulses_changed", "withdrawn", "requests", "pulse_total"):
                self.baseline[(f"d{d}", name)] = int(getattr(self.clkctl(d), name).value)

    def counter(self, unit, name):
        handle = self.core(unit) if isinstance(unit, int) else self.clkctl(int(unit[1:]))
        return int(getattr(handle, name).value) - self.baseline[(unit, name)]

    def core(self, n):
        return self.dut.g_core[n].u_core

    def clkctl(self, d):
        return self.dut.g_domain[d].u_clkctl

    # pads, one coroutine for both directions
    async def _pads(self):
        dut = self.dut
        current = None
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            if self.drop_offer:
                current = None
                self.drop_offer = False
            if current is None and self.queue and self.rng.random() >= self.gaps:
                current = self.queue[0]
            if current is not None:
                dut.in_valid.value = 1
                dut.in_data.value = current
            else:
                dut.in_valid.value = 0
            await ReadOnly()
            ready = to_int(dut.in_ready)
            out_valid = to_int(dut.out_valid)
            requests = to_int(dut.cap_req) or 0
            rising = requests & ~self.last_requests
            self.last_requests = requests
            if rising:
                pulses = to_int(dut.cap_pulses) or 0
                for d in range(NUM_DOMAINS):
                    if rising >> d & 1:
                        self.request_log.append((self.cycle, d, (pulses >> (2 * d) & 3) + 1))
            if to_int(dut.rst_n) != 1:
                self.high_samples = 0
                if ready or out_valid or to_int(dut.scan_en) != 1 or to_int(dut.cap_req) or to_int(dut.core_shift):
                    self.reset_violations.append(self.cycle)
            else:
                self.high_samples += 1
                # rst_n rose before sample 1; the logic leaves reset on the second edge after that
                if ready and self.high_samples <= 2:
                    self.reset_violations.append(self.cycle)
                if ready and self.ready_seen_after_reset is None:
                    self.ready_seen_after_reset = self.high_samples
            if out_valid and not self.in_reset:
                self.out.append(to_int(dut.out_data))
            if current is not None and ready:
                self.queue.popleft()
                self.accepted.append(self.cycle)
                current = None

    # traffic
    def submit(self, words, model=True):
        """Queue words on the pads and their expected returned packets."""
        returned = self.model.feed(words) if model else []
        self.expected += returned
        self.queue.extend(w & WORD_MASK for w in words)
        return returned

    async def wait_sent(self, timeout=20000):
        for _ in range(timeout):
            if not self.queue:
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"pads still hold {len(self.queue)} words after {timeout} cycles")

    async def wait_returned(self, timeout=4000):
        total = sum(len(p.words) for p in self.expected)
        idle = 0
        while len(self.out) < total:
            await RisingEdge(self.dut.clk)
            idle += 1
            if idle > timeout:
                break
        self.check_returned()

    async def exchange(self, words, timeout=4000):
        returned = self.submit(words)
        await self.wait_sent(timeout * 4)
        await self.wait_returned(timeout)
        return returned

    async def quiet(self, cycles=24, timeout=4000, check=True):
        """Wait until the pads are empty and scan_en has been high, and the tail idle, for cycles cycles."""
        await self.wait_sent(timeout * 4)
        if check:
            await self.wait_returned(timeout)
        high = 0
        count = len(self.out)
        for _ in range(timeout):
            await RisingEdge(self.dut.clk)
            idle = to_int(self.dut.scan_en) == 1 and len(self.out) == count
            count = len(self.out)
            high = high + 1 if idle else 0
            if high >= cycles:
                break
        if check:
            self.check_returned()

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    # checks
    def check_returned(self):
        expected_words = []
        unknown = []
        where = []
        for index, returned in enumerate(self.expected):
            opcode = decode_header(returned.words[0]).opcode
            for offset, (word, mask) in enumerate(zip(returned.words, returned.unknown)):
                expected_words.append(word)
                unknown.append(mask)
                where.append((index, opcode, offset, len(returned.words)))
        problems = []
        for i, (word, mask) in enumerate(zip(expected_words, unknown)):
            if i >= len(self.out):
                break
            seen = self.out[i]
            if seen is None or (seen ^ word) & ~mask & WORD_MASK:
                index, opcode, offset, length = where[i]
                problems.append(f"packet {index} (opcode {opcode}, {length} words) word {offset}: "
                                f"expected {word:08x} (unknown {mask:08x}), seen "
                                + ("X" if seen is None else f"{seen:08x}"))
        # a trailer CRC over unknown payload bits is itself unknown; otherwise it must match its own packet
        position = 0
        for returned in self.expected:
            length = len(returned.words)
            seen = self.out[position:position + length]
            position += length
            if len(seen) == length and None not in seen:
                own = crc16(seen[:-1])
                if own != seen[-1] & 0xFFFF:
                    problems.append(f"returned packet {seen[0]:08x}: trailer CRC {seen[-1] & 0xFFFF:04x}, "
                                    f"its words give {own:04x}")
        if len(self.out) != len(expected_words):
            problems.append(f"tail returned {len(self.out)} words, expected {len(expected_words)}")
        if problems:
            self.dump()
        assert not problems, "returned stream differs from the model:\n  " + "\n  ".join(problems[:12])

    def dump(self):
        """Write both streams next to the build for a look at the failure."""
        import json
        path = fr_runner.Path(os.environ.get("FR_DUMP", "scan_dump.json"))
        path.write_text(json.dumps({"expected": [p.words for p in self.expected],
                                    "unknown": [p.unknown for p in self.expected], "seen": self.out}))

    def check_cores(self):
        problems = []
        for n in range(self.num_nodes):
            value, unknown = self.model.cores[n].flat()
            seen = int(self.core(n).contents.value)
            diff = (seen ^ value) & ~unknown
            if diff:
                cells = [(b // self.chain_len, b % self.chain_len) for b in range(diff.bit_length()) if diff >> b & 1]
                problems.append(f"core {n}: {len(cells)} cells differ, first (chain, cell) {cells[:4]}")
            shifts = int(self.core(n).shift_count.value) - self.core_shifts[n]
            if shifts != self.model.cores[n].shifts:
                problems.append(f"core {n}: {shifts} shifts, model {self.model.cores[n].shifts}")
        assert not problems, "chain contents differ from the model:\n  " + "\n  ".join(problems[:12])

    def check_timing(self):
        problems = []
        for n in range(self.num_nodes):
            spacing = self.counter(n, "spacing_errors")
            collisions = self.counter(n, "collision_errors")
            if spacing or collisions:
                gap = int(self.core(n).capture_gap.value)
                closest = int(self.core(n).shift_gap.value)
                problems.append(f"core {n}: {spacing} shifts closer than 4 cycles (closest {closest}, first at "
                                f"{float(self.core(n).first_violation.value):.1f} ns), {collisions} within 4 cycles "
                                f"of a capture (closest {gap})")
        for d in range(NUM_DOMAINS):
            for name in ("raise_with_ack", "pulses_changed", "withdrawn"):
                count = self.counter(f"d{d}", name)
                if count:
                    problems.append(f"domain {d}: {name} {count}")
        if self.reset_violations:
            problems.append(f"pads active in reset at cycles {self.reset_violations[:4]}")
        assert not problems, "timing checks failed:\n  " + "\n  ".join(problems)

    def efficiency(self, payload_bits, first, last):
        cycles = self.accepted[last] - self.accepted[first] + 1
        return payload_bits / (32 * cycles)


def build_path(name):
    return fr_runner.Path(os.environ.get("FR_BUILD_DIR", str(fr_runner.ROOT / "build" / "vscan"))) / name


def run_module(build_dir, toplevel, module, seed=1, testcase=None, extra_env=None):
    """fr_runner.run with the toplevel language given, which a fresh runner needs."""
    from cocotb_tools.runner import get_runner

    return get_runner("verilator").test(
        test_module=module,
        hdl_toplevel=toplevel,
        hdl_toplevel_lang="verilog",
        build_dir=build_dir,
        test_dir=build_dir,
        seed=seed,
        testcase=testcase,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env=extra_env or {},
        results_xml=str(fr_runner.Path(build_dir) / f"results_{module}.xml"),
    )


def run_cocotb(module, name, num_nodes=16, build="default", testcase=None, chain_len=16, seed=1):
    """Build fr_tb and run one cocotb module; fails when any cocotb test fails."""
    from cocotb_tools.runner import get_results

    os.environ.setdefault("FR_BUILD_DIR", str(fr_runner.ROOT / "build" / "vscan"))
    fr_runner.BUILD = fr_runner.Path(os.environ["FR_BUILD_DIR"])
    build_dir = fr_runner.build(name, "fr_tb", build=build, extra_sources=["dv/tb/fr_tb.sv"],
                                parameters={"NUM_NODES": num_nodes, "CHAIN_LEN": chain_len})
    results = run_module(build_dir, "fr_tb", module, seed=seed, testcase=testcase,
                         extra_env={"FR_NUM_NODES": str(num_nodes), "FR_CHAIN_LEN": str(chain_len),
                                    "FR_BUILD_NAME": build})
    total, failed = get_results(results)
    assert total > 0, f"{module}: no cocotb test ran"
    assert failed == 0, f"{module}: {failed} of {total} cocotb tests failed"

