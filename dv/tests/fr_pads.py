# Pad driver, tail monitor and model checks for the scan tests on fr_tb
import os
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, First, RisingEdge, Timer
from cocotb_tools.runner import get_results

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


class PadLog:
    """Read-only view of one of the pad model's logs, read through the simulator on demand."""

    def __init__(self, length, item):
        self._length = length
        self._item = item

    def __len__(self):
        return self._length()

    def __getitem__(self, index):
        if isinstance(index, slice):
            return [self._item(i) for i in range(*index.indices(len(self)))]
        if index < 0:
            index += len(self)
        if not 0 <= index < len(self):
            raise IndexError(index)
        return self._item(index)

    def __iter__(self):
        return iter(self[:])


class ScanBench:
    """Scan traffic through the pad model of fr_tb, checked against the transaction model.

    The pad model offers the queued words, logs what is accepted and returned and checks the reset rules
    every cycle, so Python wakes only when a wait ends.
    """

    def __init__(self, dut, gaps=0.0, seed=1, chain_len=None, num_nodes=None, has_compare=True):
        self.dut = dut
        self.pads = dut.u_pads
        self.num_nodes = num_nodes or env_int("FR_NUM_NODES", 16)
        self.chain_len = chain_len or env_int("FR_CHAIN_LEN", 16)
        self._rng = random.Random(seed)
        self._gaps = gaps
        self.model = ScanModel(self.num_nodes, self.chain_len, NUM_DOMAINS, has_compare)
        self.expected = []
        self.in_reset = True
        self.core_shifts = [0] * self.num_nodes
        self.depth = 1 << 18
        self._tx_count = 0
        self._rx_base = 0
        self._out = []
        self._out_read = 0
        self._ready_base = 0
        self.accepted = PadLog(lambda: int(self.pads.accepted.value), lambda i: int(self.pads.accept_cycle[i].value))
        self.request_log = PadLog(lambda: min(4096, int(self.pads.req_count.value)), lambda i: (
            int(self.pads.req_cycle[i].value), int(self.pads.req_domain[i].value), int(self.pads.req_pulses[i].value)))

    # pad model settings
    @property
    def gaps(self):
        return self._gaps

    @gaps.setter
    def gaps(self, value):
        self._gaps = value
        self.pads.gap_threshold.value = min(65536, int(round(value * 65536)))

    @property
    def rng(self):
        return self._rng

    @rng.setter
    def rng(self, value):
        # the gap draws follow the bench's random source
        self._rng = value
        self.pads.draw_state.value = value.getrandbits(32) | 1

    @property
    def cycle(self):
        return int(self.pads.cycle.value)

    def offer_cycle(self, index):
        """Cycle in which queued word index (counted over every word submitted) was first offered."""
        return int(self.pads.offer_cycle[index].value)

    @property
    def queue(self):
        """The words still to be offered, as a range over the pad model's queue."""
        return range(int(self.pads.tx_next.value), self._tx_count)

    @property
    def out(self):
        """Words returned since the last reset, read from the pad model as they come."""
        count = int(self.pads.rx_count.value)
        while self._out_read < count:
            self._out.append(int(self.pads.rx_words[self._out_read].value))
            self._out_read += 1
        return self._out[self._rx_base:count]

    @property
    def ready_seen_after_reset(self):
        seen = int(self.pads.ready_seen.value)
        return seen or None

    @property
    def reset_violations(self):
        count = int(self.pads.reset_violations.value)
        return [int(self.pads.first_violation.value)] * count if count else []

    # setup
    async def start(self):
        dut = self.dut
        dut.mem_en.value = 0
        dut.mem_we.value = 0
        dut.mem_addr.value = 0
        dut.mem_wdata.value = 0
        dut.tck.value = 0
        dut.tms.value = 1
        dut.tdi.value = 0
        dut.trst_n.value = 1
        dut.rst_n.value = 1
        # models keep their settings from test to test
        for d in range(NUM_DOMAINS):
            self.clkctl(d).mode.value = 0
            self.clkctl(d).delay.value = 0
        for n in range(self.num_nodes):
            self.core(n).defect.value = 0
        # the pad model starts empty; the clock is stopped between tests, so nothing races these writes
        pads = self.pads
        for name in ("tx_count", "tx_next", "accepted", "rx_count", "rx_target", "req_count", "reset_violations",
                     "high_samples", "ready_seen", "quiet_run"):
            getattr(pads, name).value = 0
        pads.first_violation.value = -1
        pads.first_violation_kind.value = 0
        pads.quiet_target.value = 1 << 30
        pads.drop.value = 0
        pads.in_valid.value = 0
        self.gaps = self._gaps
        self.rng = self._rng
        # both resets fall, as edges, before the first clock edge, so that no checker samples random state
        dut.clk.value = 0
        await Timer(1, unit="ns")
        dut.rst_n.value = 0
        dut.trst_n.value = 0
        await Timer(1, unit="ns")
        cocotb.start_soon(Clock(dut.clk, CLK_PS, unit="ps").start())
        await self.reset()

    async def reset(self, cycles=4):
        await FallingEdge(self.dut.clk)
        self.assert_reset()
        await self.release_reset(cycles)

    def assert_reset(self):
        """rst_n falls now, at any point of the clk cycle."""
        self.dut.rst_n.value = 0
        self.in_reset = True

    async def release_reset(self, cycles=4):
        """rst_n rises on the falling clk edge cycles edges from now; the pads and the model restart."""
        for _ in range(cycles):
            await FallingEdge(self.dut.clk)
        self.reset_released()

    def reset_released(self):
        """rst_n rises now; the pads drop their queue and the model and core copies restart."""
        self.dut.rst_n.value = 1
        self.in_reset = False
        # a word offered when reset came is not offered again, and the queue is dropped
        self.pads.drop_to.value = self._tx_count
        self.pads.drop.value = 1
        self.model.reset()
        self.expected = []
        self._rx_base = int(self.pads.rx_count.value)
        self.load_cores()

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

    # traffic
    def submit(self, words, model=True):
        """Queue words on the pads and their expected returned packets."""
        returned = self.model.feed(words) if model else []
        self.expected += returned
        assert self._tx_count + len(words) <= self.depth, "pad model queue full"
        for word in words:
            self.pads.tx_words[self._tx_count].value = word & WORD_MASK
            self._tx_count += 1
        self.pads.tx_count.value = self._tx_count
        return returned

    async def _until(self, signal, cycles):
        """Wait until signal is high, at most cycles clk cycles; returns whether it rose."""
        if signal.value != 1:
            await First(RisingEdge(signal), Timer(cycles * CLK_PS, unit="ps"))
        return signal.value == 1

    async def wait_sent(self, timeout=20000):
        # the queue count reaches the model at the next clk edge
        await RisingEdge(self.dut.clk)
        if not await self._until(self.pads.tx_empty, timeout):
            raise AssertionError(f"pads still hold {len(self.queue)} words after {timeout} cycles")

    async def wait_returned(self, timeout=4000):
        """Wait until every expected word has returned, at most timeout cycles, then compare the stream.

        The returned word count is read itself, because the pad model's rx_reached keeps its old value
        after a new target is written until the next word returns.
        """
        total = sum(len(p.words) for p in self.expected)
        target = self._rx_base + total
        await RisingEdge(self.dut.clk)
        end = self.cycle + timeout
        while int(self.pads.rx_count.value) < target and self.cycle < end:
            await First(self.pads.rx_count.value_change, Timer((end - self.cycle) * CLK_PS, unit="ps"))
        returned = int(self.pads.rx_count.value) - self._rx_base
        if returned < total:
            problem = f"the tail returned {returned} of {total} words in {timeout} cycles"
            try:
                self.check_returned()
            except AssertionError as error:
                problem += f"; {error}"
            raise AssertionError(problem)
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
        pads = self.pads
        await FallingEdge(self.dut.clk)
        pads.quiet_target.value = cycles
        pads.quiet_restart.value = 1
        await RisingEdge(self.dut.clk)
        await self._until(pads.quiet_reached, timeout)
        pads.quiet_target.value = 1 << 30
        if check:
            self.check_returned()

    async def cycles(self, count):
        await Timer(count * CLK_PS, unit="ps")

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
        out = self.out
        problems = []
        for i, (word, mask) in enumerate(zip(expected_words, unknown)):
            if i >= len(out):
                break
            seen = out[i]
            if seen is None or (seen ^ word) & ~mask & WORD_MASK:
                index, opcode, offset, length = where[i]
                problems.append(f"packet {index} (opcode {opcode}, {length} words) word {offset}: "
                                f"expected {word:08x} (unknown {mask:08x}), seen "
                                + ("X" if seen is None else f"{seen:08x}"))
        # a trailer CRC over unknown payload bits is itself unknown; otherwise it must match its own packet
        position = 0
        for returned in self.expected:
            length = len(returned.words)
            seen = out[position:position + length]
            position += length
            if len(seen) == length and None not in seen:
                own = crc16(seen[:-1])
                if own != seen[-1] & 0xFFFF:
                    problems.append(f"returned packet {seen[0]:08x}: trailer CRC {seen[-1] & 0xFFFF:04x}, "
                                    f"its words give {own:04x}")
        if len(out) != len(expected_words):
            problems.append(f"tail returned {len(out)} words, expected {len(expected_words)}")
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
            kind = int(self.pads.first_violation_kind.value)
            names = [name for bit, name in enumerate(["in_ready", "out_valid", "scan_en low", "cap_req", "core_shift",
                                                      "in_ready within two cycles of the release"]) if kind >> bit & 1]
            problems.append(f"pads active in reset: {len(self.reset_violations)} cycles, the first at cycle "
                            f"{self.reset_violations[0]} with {', '.join(names)}")
        assert not problems, "timing checks failed:\n  " + "\n  ".join(problems)

    def efficiency(self, payload_bits, first, last):
        cycles = self.accepted[last] - self.accepted[first] + 1
        return payload_bits / (32 * cycles)


def cocotb_tests(namespace, leave_out=()):
    """Names of the cocotb tests defined in a test module's namespace, less those left out."""
    names = [obj.name for obj in list(namespace.values()) if hasattr(obj, "func") and hasattr(obj, "expect_fail")]
    return [name for name in names if name not in leave_out]


def build_path(name):
    return fr_runner.BUILD / name


def run_module(build_dir, toplevel, module, seed=1, testcase=None, extra_env=None):
    """fr_runner.run, kept for the tests that call it by this name."""
    return fr_runner.run(build_dir, toplevel, module, seed=seed, testcase=testcase, extra_env=extra_env)


# The scan tests never touch the memories, and the repair analyzers of wide memories cost more simulation
# time per cycle than the rest of the design, so their builds carry one 16 x 4 x 8 memory per group.
SCAN_MEM_LIST = [0x0008_2010, 0x0208_2010, 0x0408_2010, 0x0608_2010]


def run_cocotb(module, name, num_nodes=16, build="default", testcase=None, chain_len=16, seed=1,
               toplevel="fr_tb", sources=("dv/tb/fr_tb.sv",), parameters=None):
    """Build a scan testbench (fr_tb unless told) and run one cocotb module; fails when any cocotb test fails."""
    mem_list = sum(entry << (32 * index) for index, entry in enumerate(SCAN_MEM_LIST))
    build_dir = fr_runner.build(name, toplevel, build=build, extra_sources=list(sources),
                                parameters={"NUM_NODES": num_nodes, "CHAIN_LEN": chain_len,
                                            "NUM_MEMS": len(SCAN_MEM_LIST), "MEM_LIST": f"512'h{mem_list:0128x}",
                                            **(parameters or {})})
    # a list of cocotb tests would make a results file name too long, so it gets a short label
    label = f"{module}_selected" if isinstance(testcase, (list, tuple)) and len(testcase) > 1 else None
    fr_runner.run_checked(build_dir, toplevel, module, seed=seed, testcase=testcase, label=label,
                          extra_env={"FR_NUM_NODES": str(num_nodes), "FR_CHAIN_LEN": str(chain_len),
                                     "FR_BUILD_NAME": build})


def run_known_failure(module, name, case, num_nodes=16, **kwargs):
    """Run one cocotb test that fails on the current design, for a strict expected failure.

    Only a test that ran and failed raises AssertionError; a build or simulator fault, or a missing
    results file, stays an error.
    """
    try:
        run_cocotb(module, name, num_nodes=num_nodes, testcase=[case], **kwargs)
    except SystemExit:
        results = fr_runner.BUILD / name / f"results_{module}_{case}.xml"
        total, failed = get_results(results)
        if total == 1 and failed == 1:
            raise AssertionError(f"{module}.{case} failed") from None
        raise
