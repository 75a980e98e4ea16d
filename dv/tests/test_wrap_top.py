# Core wrapper at the top: inward and outward tests, mode changes, reset and safe values
import copy
import os
import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge, RisingEdge

from fr_jtag import SEG_CAP, SEG_HOST, FrJtag, field
from fr_pads import NUM_DOMAINS, ScanBench, run_cocotb
from fr_scan_stimulus import with_expected, x_free_masks
from model.fr_scan_model import (
    BRIDGE_AND, BRIDGE_OR, CHAINS, CLEAR, FLAG_CAPTURE, FLAG_UNLOAD_ONLY, FUNCTIONAL, INWARD, LAG, OUTWARD, SAFE, STATUS,
    STUCK_0, STUCK_1, CrossWires, Encoder, NodeConfig, WireFault, WrappedCore, apply_fault, compare,
    config_reject_reason, disabled, normal, packet, payload_slot)

# four nodes in CI; the regression build adds node 4 with core D
NUM_NODES = int(os.environ.get("FR_NUM_NODES", "4"))
CORE_A = 1
CORE_B = 2
A_TO_B = 72
B_TO_A = 40
WIRES = A_TO_B + B_TO_A
_SAFE = random.Random(0x5AFE)
SAFE_IN_A = _SAFE.getrandbits(B_TO_A)
SAFE_OUT_A = _SAFE.getrandbits(A_TO_B)
SAFE_IN_B = _SAFE.getrandbits(A_TO_B)
SAFE_OUT_B = _SAFE.getrandbits(B_TO_A)
# core C has three cells, so segments 3 to 63 are plain wires, and its one input is tied high
CORE_C = 0
C_IN = 1
C_OUT = 2
SAFE_IN_C = 0
SAFE_OUT_C = 0b10
C_FABRIC_IN = 1
# core D has 512 inputs and 512 outputs, the most a wrapper takes, so 16 cells on every segment
CORE_D = 4
D_IN = 512
D_OUT = 512
SAFE_IN_D = _SAFE.getrandbits(D_IN)
SAFE_OUT_D = _SAFE.getrandbits(D_OUT)
D_FABRIC_IN = _SAFE.getrandbits(D_IN)
D_SHIFTS = 32
HAS_D = NUM_NODES > CORE_D
WRAPPED = (CORE_C, CORE_A, CORE_B) + ((CORE_D,) if HAS_D else ())

# A and B have 112 cells, two on chains 0 to 47 and one on the rest, so 18 shifts fill every wrapped chain
WRAPPED_SHIFTS = 18
MODE_NAMES = {FUNCTIONAL: "FUNCTIONAL", INWARD: "INWARD", OUTWARD: "OUTWARD", SAFE: "SAFE"}

# capture and host segments
TIMEOUT = (16, 12)
RELEASE = (28, 12)
DOMAIN_EN = (40, 4)
PULSES = (44, 8)
CAP_PENDING = 61
HOST_FORCE_UNCONFIGURED = 1 << 1
HOST_PENDING = 56
HOST_UNCONFIGURED = 57

MONITOR_ERRORS = ("safe_out_errors", "safe_in_errors", "through_errors", "other_errors")
TB_ERRORS = ("se_errors", "reset_mode_errors")


def with_d(configs, d_config):
    """The CONFIG words with core D's appended when the build has it."""
    return configs + [d_config] if HAS_D else configs


def for_wrapped(modes):
    return {n: m for n, m in modes.items() if n in WRAPPED}


class WrapBench(ScanBench):
    """ScanBench on fr_wrap_tb, with cores A, B, C and D behind wrappers in the model."""

    def __init__(self, dut, seed=1, gaps=0.0):
        super().__init__(dut, gaps=gaps, seed=seed, num_nodes=NUM_NODES)
        self.model.wrap(CORE_A, B_TO_A, A_TO_B, SAFE_IN_A, SAFE_OUT_A)
        self.model.wrap(CORE_B, A_TO_B, B_TO_A, SAFE_IN_B, SAFE_OUT_B)
        self.model.wrap(CORE_C, C_IN, C_OUT, SAFE_IN_C, SAFE_OUT_C)
        tied = {CORE_C: C_FABRIC_IN}
        if HAS_D:
            self.model.wrap(CORE_D, D_IN, D_OUT, SAFE_IN_D, SAFE_OUT_D)
            tied[CORE_D] = D_FABRIC_IN
        self.model.fabric = CrossWires(CORE_A, CORE_B, A_TO_B, B_TO_A, tied=tied)

    def core(self, n):
        names = {CORE_A: "u_core_a", CORE_B: "u_core_b", CORE_C: "u_core_c"}
        if n in names:
            return getattr(self.dut, names[n])
        if n == CORE_D:
            return self.dut.g_wrap_d.u_core_d
        return self.dut.g_core[n].g_plain.u_core

    def monitor(self, n):
        if n == CORE_D:
            return self.dut.g_wrap_d.u_monitor_d
        return getattr(self.dut, {CORE_A: "u_monitor_a", CORE_B: "u_monitor_b", CORE_C: "u_monitor_c"}[n])

    async def start(self):
        dut = self.dut
        dut.c_fabric_in.value = C_FABRIC_IN
        if HAS_D:
            dut.g_wrap_d.d_fabric_in.value = D_FABRIC_IN
        dut.run_a.value = 0
        dut.run_b.value = 0
        dut.fault_count.value = 0
        dut.fault_sequence.value = 0
        dut.out_count.value = 0
        await super().start()
        await FallingEdge(dut.clk)
        dut.change_count.value = 0
        self.start_cycle = self.cycle
        self.error_base = self.wrapper_errors()
        self.mode_base = self.mode_cycles()

    # monitor counters
    def wrapper_errors(self):
        counts = {}
        for n in WRAPPED:
            for name in MONITOR_ERRORS + ("mode_changes_in_capture",):
                counts[(n, name)] = int(getattr(self.monitor(n), name).value)
        for name in TB_ERRORS:
            counts[("tb", name)] = int(getattr(self.dut, name).value)
        return counts

    def mode_cycles(self):
        return {(n, m): int(self.monitor(n).mode_cycles[m].value) for n in WRAPPED for m in range(4)}

    def check_wrappers(self, modes=None):
        """No monitor error since the start; modes: {node: modes that must have been checked}."""
        now = self.wrapper_errors()
        problems = [f"{key}: {now[key] - self.error_base[key]}" for key in now if now[key] != self.error_base[key]]
        for n in WRAPPED:
            monitor = self.monitor(n)
            first = int(monitor.first_error_cycle.value)
            if first >= 0 and any(key[0] == n for key in problems):
                problems.append(f"core {n}: first error in cycle {first}, kinds {int(monitor.first_error_kind.value):06b}")
        cycles = self.mode_cycles()
        for n, wanted in (modes or {}).items():
            for mode in wanted:
                if cycles[(n, mode)] == self.mode_base[(n, mode)]:
                    problems.append(f"core {n}: no cycle checked in {MODE_NAMES[mode]}")
        assert not problems, "wrapper monitors:\n  " + "\n  ".join(problems)
        return {f"{n}.{MODE_NAMES[m]}": cycles[(n, m)] - self.mode_base[(n, m)] for n, m in cycles}

    def check_modes(self):
        """At a quiet point: every core_mode and core_se as the model's active configuration gives."""
        mode = int(self.dut.core_mode.value)
        se = int(self.dut.core_se.value)
        want_mode = sum(self.model.mode(n) << (2 * n) for n in range(NUM_NODES))
        want_se = sum(int(self.model.core_enabled(n)) << n for n in range(NUM_NODES))
        assert int(self.dut.scan_en.value) == 1
        assert (mode, se) == (want_mode, want_se), \
            f"core_mode {mode:0{2 * NUM_NODES}b}, core_se {se:0{NUM_NODES}b}; model {want_mode:0{2 * NUM_NODES}b}, " \
            f"{want_se:0{NUM_NODES}b}"

    # logs
    def requests(self):
        """Cycles in which capture requests rose since the start; the first edge of a simulation can log one
        from the random initial state."""
        return [cycle for cycle, _, _ in self.request_log if cycle >= self.start_cycle]

    def changes(self):
        """(cycle, core_mode, core_se) of each logged change."""
        dut = self.dut
        return [(int(dut.change_cycle[i].value), int(dut.change_mode[i].value), int(dut.change_se[i].value))
                for i in range(int(dut.change_count.value))]

    def returned_at(self, index):
        """Offset in the returned stream of packet index of self.expected."""
        return sum(len(p.words) for p in self.expected[:index])

    def trailer_cycle(self, index):
        offset = self.returned_at(index) + len(self.expected[index].words) - 1
        return int(self.dut.out_cycle[self._rx_base + offset].value)

    def seen_packet(self, index):
        offset = self.returned_at(index)
        return self.out[offset:offset + len(self.expected[index].words)]

    async def set_domains(self, jtag, mask, pulses, bounds=None):
        """DOMAIN_EN and the pulse count of each domain through the capture segment, and (TIMEOUT, RELEASE)
        when bounds gives them, applied while the scan path is quiet."""
        code = sum((count - 1) << (2 * d) for d, count in enumerate(pulses))
        fields = [(*DOMAIN_EN, mask), (*PULSES, code)]
        if bounds:
            fields += [(*TIMEOUT, bounds[0]), (*RELEASE, bounds[1])]
        await jtag.write_fields(SEG_CAP, fields, settle=16)
        for _ in range(20):
            seen = await jtag.read_seg(SEG_CAP)
            if not field(seen, CAP_PENDING, 1):
                break
        assert [field(seen, lsb, width) for lsb, width, _ in fields] == [value for _, _, value in fields] \
            and not field(seen, CAP_PENDING, 1), f"capture segment {seen:016x}"
        self.model.domain_captures = [bool(mask >> d & 1) for d in range(len(self.model.domain_captures))]
        self.model.domain_pulses = list(pulses)


def status_packet():
    return packet(STATUS, 0, [0] * NUM_NODES)


def wrapped_encoder(model, node):
    cfg = model.geometry.configs[node]
    return Encoder(cfg.stimulus, cfg.warmup, cfg.shifts, WRAPPED_SHIFTS)


def solve(encoder, cube, rng, frames):
    """Slot bits of one node from a cube, random where the cube leaves them free, padded to frames."""
    if cube:
        slots = encoder.solve(cube, rng)
        assert slots is not None, f"cube of {len(cube)} bits does not encode"
    else:
        slots = [rng.getrandbits(encoder.stimulus) for _ in range(encoder.warmup + encoder.shifts)]
    return slots + [0] * (frames - len(slots))


def random_slots(model, rng, nodes):
    frames = model.geometry.frames
    return {n: [rng.getrandbits(model.geometry.configs[n].width) for _ in range(frames)] for n in nodes}


def check_cube(model, slots, node, cube):
    """The cube is in the wrapped chains after the shifts of the pattern, before its capture."""
    scratch = copy.deepcopy(model)
    scratch.feed(scratch.pattern_packet(slots, 0))
    core = scratch.cores[node]
    wrong = [(c, i) for (c, i), value in cube.items() if core.chain_cell(c, i) != (value, 0)]
    assert not wrong, f"core {node}: {len(wrong)} cube bits not loaded, first {wrong[:4]}"


# inward test with a functional neighbour

def inward_pattern(model, encoder, rng, flags=FLAG_CAPTURE):
    """A compare PATTERN for core A from a cube on every input cell and 3 percent of the core cells."""
    core = model.cores[CORE_A]
    cube = {core.wrapper_position(k): rng.getrandbits(1) for k in range(core.num_in)}
    for chain in range(CHAINS):
        for cell in range(core.length):
            if rng.random() < 0.03:
                cube[core.core_position(chain, cell)] = rng.getrandbits(1)
    slots = random_slots(model, rng, [n for n in model.geometry.enabled if n != CORE_A])
    slots[CORE_A] = solve(encoder, cube, rng, model.geometry.frames)
    check_cube(model, slots, CORE_A, cube)
    return with_expected(model, model.pattern_packet(slots, flags))


async def compare_set(bench, good, encoder, rng, patterns):
    for _ in range(patterns):
        words = inward_pattern(good, encoder, rng)
        good.feed(words)
        bench.submit(words)
    words = with_expected(good, good.flush_packet())
    good.feed(words)
    bench.submit(words)
    return bench.submit(status_packet())[0]


@cocotb.test()
async def test_inward_functional_neighbour(dut):
    """Inward test of core A with compressed compare patterns and two capture pulses while core B, bypassed
    and in a domain that the capture sequence leaves out, runs its function in every cycle; B's state
    afterwards matches a Python run of its function on A's safe outputs. Then a defect planted in A fails the
    compare, and a FORCE_UNCONFIGURED write leaves every mode alone."""
    bench = WrapBench(dut, seed=1)
    await bench.start()
    jtag = FrJtag(dut)
    await jtag.trst()
    rng = random.Random(1)
    model = bench.model
    # B's domain is left out, and A's takes two pulses, so A's output cells capture twice
    await bench.set_domains(jtag, 0xF & ~(1 << CORE_B), [1, 2, 1, 1])

    configs = with_d([normal(8, 16, warmup=2), compare(8, 1, WRAPPED_SHIFTS, warmup=4, mode=INWARD),
                      disabled(FUNCTIONAL), disabled(SAFE)], disabled(SAFE))
    bench.submit(model.config_packet(configs))
    bench.submit(model.mask_packet(x_free_masks(model)))
    await bench.quiet()
    bench.check_modes()
    bench.check_cores()

    # B runs from here
    core_b = bench.core(CORE_B)
    counts = {name: int(getattr(core_b, name).value) for name in ("capture_count", "shift_count", "scan_clock_count")}
    reference = copy.deepcopy(model.cores[CORE_B])
    await FallingEdge(dut.clk)
    dut.run_b.value = 1

    good = copy.deepcopy(model)
    encoder = wrapped_encoder(model, CORE_A)
    status = await compare_set(bench, good, encoder, rng, patterns=6)
    assert status.words[1 + CORE_A] == 0, f"model fails the good core: {status.words[1 + CORE_A]:08x}"
    await bench.quiet(timeout=8000)

    await FallingEdge(dut.clk)
    dut.run_b.value = 0
    steps = int(core_b.capture_count.value) - counts["capture_count"]
    shifts = int(core_b.shift_count.value) - counts["shift_count"]
    scan_clocks = int(core_b.scan_clock_count.value) - counts["scan_clock_count"]
    assert shifts == 0 and scan_clocks == 0, f"core B: {shifts} shifts and {scan_clocks} clocks with its scan enable high"
    assert steps > 300, f"core B ran only {steps} cycles"
    for _ in range(steps):
        reference.capture(FUNCTIONAL, SAFE_OUT_A)
    value, unknown = reference.flat()
    seen = int(core_b.contents.value)
    assert unknown == 0 and seen == value, \
        f"core B after {steps} functional cycles: {bin(seen ^ value).count('1')} cells differ from its function"
    model.cores[CORE_B].cells = list(reference.cells)
    model.cores[CORE_B].unknown = list(reference.unknown)
    dut._log.info(f"core B ran {steps} functional cycles during the inward test of core A and kept its state")
    bench.check_cores()

    # a defect in A's core: the good machine's expected values now fail
    chain, position = 21, 9
    core_a = bench.core(CORE_A)
    core_a.defect_chain.value = chain
    core_a.defect_position.value = position
    core_a.defect.value = 1
    model.cores[CORE_A].defects = [(chain, position)]
    status = await compare_set(bench, good, encoder, rng, patterns=2)
    assert status.words[1 + CORE_A] >> 31, "model misses the planted defect"
    await bench.quiet(timeout=8000)
    core_a.defect.value = 0
    model.cores[CORE_A].defects = []
    dut._log.info(f"defect in core A reported as {status.words[1 + CORE_A]:08x}")

    bench.check_cores()

    # the head's unconfigured state leaves the modes as they are
    changes = len(bench.changes())
    await jtag.write_seg(SEG_HOST, HOST_FORCE_UNCONFIGURED, settle=24)
    seen = await jtag.read_seg(SEG_HOST)
    assert field(seen, HOST_UNCONFIGURED, 1) and not field(seen, HOST_PENDING, 1), f"host segment {seen:016x}"
    model.configured = False
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(status_packet())
    await bench.quiet()
    bench.check_modes()
    assert len(bench.changes()) == changes, "a mode or scan enable changed with the head unconfigured"

    bench.check_timing()
    seen_cycles = bench.check_wrappers(for_wrapped({CORE_A: [INWARD], CORE_B: [FUNCTIONAL], CORE_C: [FUNCTIONAL],
                                                    CORE_D: [SAFE]}))
    dut._log.info(f"monitored cycles: {seen_cycles}")


# outward test of the wires

def wire_source(wire):
    """(core, output) that drives a wire."""
    return (CORE_A, wire) if wire < A_TO_B else (CORE_B, wire - A_TO_B)


def fault_list():
    """Both stuck-at faults on every wire, and a bridge between every pair of neighbouring wires, AND on
    even and OR on odd first wires."""
    faults = []
    for wire in range(WIRES):
        faults += [WireFault(STUCK_0, wire), WireFault(STUCK_1, wire)]
    for wire in range(WIRES - 1):
        faults.append(WireFault(BRIDGE_AND if wire % 2 == 0 else BRIDGE_OR, wire, wire + 1))
    return faults


def far_bridges():
    """Bridges between wires 45 apart, so that most of them join an A-to-B wire to a B-to-A wire."""
    return [WireFault(BRIDGE_AND if wire % 2 == 0 else BRIDGE_OR, wire, (wire + 45) % WIRES)
            for wire in range(0, WIRES, 7)]


# two faults in one capture, on four different wires, the second acting on what the first leaves
FAULT_PAIRS = [
    (WireFault(STUCK_0, 3), WireFault(STUCK_1, 90)),
    (WireFault(STUCK_1, 10), WireFault(STUCK_0, 11)),
    (WireFault(STUCK_0, 20), WireFault(BRIDGE_AND, 50, 100)),
    (WireFault(BRIDGE_OR, 30, 80), WireFault(STUCK_1, 60)),
    (WireFault(BRIDGE_AND, 5, 70), WireFault(BRIDGE_OR, 40, 105)),
    (WireFault(STUCK_1, 71), WireFault(STUCK_0, 72)),
]


def fault_wires(fault):
    return {fault.wire} if fault.kind in (STUCK_0, STUCK_1) else {fault.wire, fault.other}


def activating_cubes(model, entry):
    """Output cell values that make every fault of an entry change a wire: {core: cube}."""
    cubes = {CORE_A: {}, CORE_B: {}}
    for fault in entry if isinstance(entry, tuple) else (entry,):
        if fault is None:
            continue
        if fault.kind in (STUCK_0, STUCK_1):
            wanted = [(fault.wire, 1 if fault.kind == STUCK_0 else 0)]
        elif fault.kind == BRIDGE_AND:
            wanted = [(fault.wire, 1), (fault.other, 0)]
        else:
            wanted = [(fault.wire, 0), (fault.other, 1)]
        for wire, value in wanted:
            node, output = wire_source(wire)
            core = model.cores[node]
            position = core.wrapper_position(core.num_in + output)
            assert cubes[node].get(position, value) == value, f"faults of {entry} need both values on wire {wire}"
            cubes[node][position] = value
    return cubes


def response_slots(words, geometry, node, slots):
    return [payload_slot(words[1:-1], geometry, node, k) for k in slots]


async def load_faults(bench, faults):
    """One entry per capture sequence: None, a WireFault or a pair of them."""
    dut = bench.dut
    for i, entry in enumerate(faults):
        first, second = entry if isinstance(entry, tuple) else (entry, None)
        for kind, wire, other, fault in ((dut.fault_kind, dut.fault_wire, dut.fault_other, first),
                                         (dut.second_kind, dut.second_wire, dut.second_other, second)):
            kind[i].value = fault.kind if fault else 0
            wire[i].value = fault.wire if fault else 0
            other[i].value = fault.other if fault else 0
    await FallingEdge(dut.clk)
    dut.fault_count.value = len(faults)
    dut.fault_restart.value = 1
    await RisingEdge(dut.clk)
    bench.model.fabric.faults = list(faults)
    bench.model.fabric.sequence = 0


def unload_differs(geometry, seen, expect, slots_of):
    """Whether the response slots of A and B in seen differ from expect on any known bit; seen and expect are
    the packets of the two patterns that unload one capture."""
    for packet_words, returned, slots in zip(seen, expect, slots_of):
        for node in (CORE_A, CORE_B):
            seen_slots = response_slots(packet_words, geometry, node, slots)
            expect_slots = response_slots(returned.words, geometry, node, slots)
            unknown = response_slots(returned.unknown, geometry, node, slots)
            if any((s ^ e) & ~x for s, e, x in zip(seen_slots, expect_slots, unknown)):
                return True
    return False


async def outward_compare(bench, rng):
    """The outward test in on-chip compare mode, expected values from the fault-free fabric: fault-free
    captures pass, and a far bridge and a fault pair each fail with the pattern and shift the model gives."""
    model = bench.model
    configs = with_d([disabled(SAFE), compare(8, 1, WRAPPED_SHIFTS, warmup=4, mode=OUTWARD),
                      compare(8, 1, WRAPPED_SHIFTS, warmup=4, mode=OUTWARD), normal(4, 16, warmup=1)],
                     disabled(OUTWARD))
    bench.submit(model.config_packet(configs))
    bench.submit(model.mask_packet(x_free_masks(model)))
    await bench.quiet()
    bench.check_modes()

    bridge = WireFault(BRIDGE_OR, 30, 80)
    pair = (WireFault(STUCK_0, 3), WireFault(STUCK_1, 90))
    sets = [([None, None], set()), ([bridge, None], {CORE_B}), ([pair, None], {CORE_A, CORE_B})]
    await load_faults(bench, [entry for entries, _ in sets for entry in entries])
    good = copy.deepcopy(model)
    good.fabric.faults = []
    encoder = wrapped_encoder(model, CORE_A)
    statuses = []
    for entries, failing in sets:
        for entry in entries:
            cubes = activating_cubes(model, entry)
            slots = random_slots(model, rng, [3])
            for node in (CORE_A, CORE_B):
                slots[node] = solve(encoder, cubes[node], rng, model.geometry.frames)
            words = with_expected(good, model.pattern_packet(slots, FLAG_CAPTURE))
            good.feed(words)
            bench.submit(words)
        words = with_expected(good, good.flush_packet())
        good.feed(words)
        bench.submit(words)
        status = bench.submit(status_packet())[0]
        good.feed(status_packet())
        bench.submit(packet(CLEAR))
        good.feed(packet(CLEAR))
        fails = {n for n in (CORE_A, CORE_B) if status.words[1 + n] >> 31}
        assert fails == failing, f"model: cores {sorted(fails)} fail for {entries}, expected {sorted(failing)}"
        statuses.append([f"{status.words[1 + n]:08x}" for n in (CORE_A, CORE_B)])
    await bench.quiet(timeout=8000)
    bench.check_cores()
    bench.dut._log.info(f"compare mode, status words of A and B per set: {statuses}")


@cocotb.test()
async def test_outward_wires(dut):
    """Outward test of the 112 wires between A and B with a plain core in the same patterns: fault-free
    patterns pass, and every stuck-at on every wire, a bridge on every neighbouring pair, bridges between
    wires far apart and pairs of faults in one capture change what comes back exactly as the model of the
    faulty fabric says, each fault of a pair visibly. Then the same wires in on-chip compare mode."""
    bench = WrapBench(dut, seed=2)
    await bench.start()
    rng = random.Random(2)
    model = bench.model
    # A's and B's domains pulse in different cycles, which outward capture does not mind
    bench.clkctl(CORE_A % NUM_DOMAINS).delay.value = 3
    bench.clkctl(CORE_B % NUM_DOMAINS).delay.value = 6
    configs = with_d([disabled(SAFE), normal(8, WRAPPED_SHIFTS, warmup=2, outputs_code=3, mode=OUTWARD),
                      normal(8, WRAPPED_SHIFTS, warmup=2, outputs_code=3, mode=OUTWARD), normal(4, 16, warmup=1)],
                     disabled(OUTWARD))
    bench.submit(model.config_packet(configs))
    bench.submit(model.mask_packet(x_free_masks(model)))
    await bench.quiet()
    bench.check_modes()

    clean = 3
    faults = [None] * clean + fault_list() + far_bridges() + FAULT_PAIRS
    await load_faults(bench, faults)
    good = copy.deepcopy(model)
    good.fabric.faults = []
    geometry = model.geometry
    frames = geometry.frames
    encoder = wrapped_encoder(model, CORE_A)
    first = len(bench.expected)
    stream = []
    before_pair = {}
    for i, entry in enumerate(faults + [None]):
        cubes = activating_cubes(model, entry)
        slots = random_slots(model, rng, [3])
        for node in (CORE_A, CORE_B):
            slots[node] = solve(encoder, cubes[node], rng, frames)
        words = model.pattern_packet(slots, FLAG_CAPTURE)
        if isinstance(entry, tuple):
            before_pair[i] = copy.deepcopy(model)
        stream.append(words)
        good.feed(words)
        bench.submit(words)
    stream.append(model.flush_packet())
    bench.submit(stream[-1])
    good_returned = good.feed(stream[-1])
    good_packets = good.returned[-(len(faults) + 2):]
    assert good_returned and len(good_packets) == len(faults) + 2
    await bench.quiet(timeout=20000)
    bench.check_cores()

    # the capture of pattern i unloads in the shift slots of pattern i + 1 and the first LAG slots after it
    slots_of = (range(LAG, frames), range(LAG))
    found = []
    missed = []
    for i, entry in enumerate(faults):
        seen = [bench.seen_packet(first + i + 1), bench.seen_packet(first + i + 2)]
        differs = unload_differs(geometry, seen, good_packets[i + 1:i + 3], slots_of)
        if entry is None:
            assert not differs, f"fault-free pattern {i} differs from the good fabric"
        elif differs:
            found.append(entry)
        else:
            missed.append(entry)
    dut._log.info(f"{len(found)} of {len(faults) - clean} wire faults and pairs found, {clean} fault-free "
                  f"patterns passed")
    assert not missed, f"{len(missed)} wire faults not found, first {missed[:4]}"

    # each fault of a pair shows: the unload differs from the model with the other fault alone
    hidden = []
    for i, snapshot in before_pair.items():
        for alone in faults[i]:
            other = copy.deepcopy(snapshot)
            other.fabric.faults = list(faults)
            other.fabric.faults[i] = alone
            returned = []
            for words in stream[i:i + 3]:
                returned += other.feed(words)
            seen = [bench.seen_packet(first + i + 1), bench.seen_packet(first + i + 2)]
            if not unload_differs(geometry, seen, returned[1:3], slots_of):
                hidden.append((faults[i], alone))
    assert not hidden, f"a fault of a pair is hidden behind the other: {hidden}"

    await outward_compare(bench, rng)
    bench.check_timing()
    bench.check_wrappers(for_wrapped({CORE_A: [OUTWARD], CORE_B: [OUTWARD], CORE_C: [SAFE], CORE_D: [OUTWARD]}))


# mode changes

MODE_PLAN = [
    # (A mode, A enabled, B mode, B enabled)
    (INWARD, True, OUTWARD, True),
    (OUTWARD, True, INWARD, True),
    (SAFE, True, SAFE, False),
    (FUNCTIONAL, True, OUTWARD, True),
    (INWARD, False, FUNCTIONAL, True),
    (OUTWARD, True, SAFE, True),
    (FUNCTIONAL, True, FUNCTIONAL, True),
    (INWARD, True, INWARD, True),
]


# The clock controllers acknowledge this late in the mode-change test, so that a CONFIG right behind a capture
# PATTERN is checked well before the release and has to wait for it.
CAPTURE_DELAY = 24

# Pulses per domain in the mode-change test, so that inward captures of A run four pulses and of B and C
# three. The timed-out capture there waits TIMEOUT + RELEASE cycles, longer than a host-segment write.
MODE_PULSES = [3, 4, 3, 2]
MODE_BOUNDS = (1500, 1500)
MODE_TIMEOUT_STEP = (OUTWARD, True, OUTWARD, True)

# clock controller model modes
CLKCTL_NORMAL = 0
CLKCTL_NEVER = 1

# the modes of cores C and D at each step
C_MODES = [OUTWARD, SAFE, INWARD, FUNCTIONAL, OUTWARD, INWARD, SAFE, FUNCTIONAL]
D_MODES = [INWARD, OUTWARD, FUNCTIONAL, SAFE, INWARD, SAFE, OUTWARD, FUNCTIONAL]


def plan_configs(step, c_mode, d_mode):
    a_mode, a_on, b_mode, b_on = step
    wrapped = [normal(8, WRAPPED_SHIFTS, warmup=2, outputs_code=3, mode=mode) if on else disabled(mode)
               for mode, on in ((a_mode, a_on), (b_mode, b_on))]
    return with_d([normal(4, 16, warmup=1, mode=c_mode), wrapped[0], wrapped[1], disabled(SAFE if a_on else INWARD)],
                  normal(4, D_SHIFTS, warmup=1, mode=d_mode))


def bad_crc(words):
    return words[:-1] + [words[-1] ^ 0x0001]


def node_timelines(changes, node):
    """[(cycle, mode, se)] of one node from the change log, one entry per change of its own mode or se."""
    timeline = []
    last = (FUNCTIONAL, 0)
    for cycle, mode, se in changes:
        now = ((mode >> (2 * node)) & 3, (se >> node) & 1)
        if now != last:
            timeline.append((cycle,) + now)
            last = now
    return timeline


@cocotb.test()
async def test_mode_changes(dut):
    """A mode change at every CONFIG, each CONFIG right behind a capture PATTERN, through every mode of both
    wrapped cores and with nodes switched on and off, with three and four capture pulses. Responses match the
    model, which captures under the old mode; every mode and scan-enable change comes NUM_NODES - n cycles
    before the returned CONFIG trailer and never inside a capture. A CONFIG with a bad CRC-16 and one with the
    reserved bit set change no mode. Then A's domain never acknowledges during an inward capture: the domain
    goes dead, the CONFIG behind the capture waits for the release and no longer, a FORCE_UNCONFIGURED write
    made during that wait is applied after the CONFIG, and A in OUTWARD captures nothing while its domain
    is dead."""
    bench = WrapBench(dut, seed=3)
    await bench.start()
    jtag = FrJtag(dut)
    await jtag.trst()
    rng = random.Random(3)
    model = bench.model
    await bench.set_domains(jtag, 0xF, MODE_PULSES, MODE_BOUNDS)
    # only the host segment in the chain, so that the scans during the timed-out capture are short
    await jtag.open(1 << SEG_HOST)
    for domain in range(NUM_DOMAINS):
        bench.clkctl(domain).delay.value = CAPTURE_DELAY
    good_configs = []
    for index, step in enumerate(MODE_PLAN):
        configs = plan_configs(step, C_MODES[index], D_MODES[index])
        if index == 4:
            # dropped CONFIGs that would change every mode, each right behind a capture PATTERN
            other = plan_configs((SAFE, True, SAFE, True), SAFE, SAFE)
            bench.submit(bad_crc(model.config_packet(other)))
            bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
            reserved = [NodeConfig(**{**vars(c), "reserved": 1}) if n == CORE_A else c for n, c in enumerate(other)]
            bench.submit(model.config_packet(reserved))
            bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
        good_configs.append((len(bench.expected), configs))
        bench.submit(model.config_packet(configs))
        bench.submit(model.mask_packet(x_free_masks(model)))
        for _ in range(2):
            bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    await bench.quiet(timeout=8000)

    # A's domain times out in an inward capture of A and B, and goes dead, which the next trailer reports
    a_domain = CORE_A % NUM_DOMAINS
    bench.clkctl(a_domain).mode.value = CLKCTL_NEVER
    model.domain_captures[a_domain] = False
    stuck_request = len(bench.requests())
    a_requests = bench.counter(f"d{a_domain}", "requests")
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    model.note_cap_fault()
    configs = plan_configs(MODE_TIMEOUT_STEP, SAFE, OUTWARD)
    waiting = len(bench.expected)
    good_configs.append((waiting, configs))
    bench.submit(model.config_packet(configs))

    # a host update while the CONFIG waits is applied once the CONFIG is on the ring and the ring is empty
    await FallingEdge(dut.scan_en)
    fall = bench.cycle
    await jtag.write_seg(SEG_HOST, HOST_FORCE_UNCONFIGURED, settle=16)
    written = bench.cycle
    seen = await jtag.read_seg(SEG_HOST, settle=0)
    assert int(dut.scan_en.value) == 0, \
        f"stimulus: the capture ended before the host segment was read, {bench.cycle - fall} cycles after it began"
    assert field(seen, HOST_PENDING, 1) and not field(seen, HOST_UNCONFIGURED, 1), \
        f"host segment {seen:016x} while the CONFIG waits for the capture"
    model.configured = False
    bench.submit(model.mask_packet(x_free_masks(model)))
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(status_packet())

    # the same CONFIG again, then outward patterns that A's dead domain does not capture
    good_configs.append((len(bench.expected), configs))
    bench.submit(model.config_packet(configs))
    bench.submit(model.mask_packet(x_free_masks(model)))
    for _ in range(2):
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(model.flush_packet())
    await bench.quiet(timeout=8000)
    # the controller's mode outlives a clk reset, and the next test in this simulation expects it normal
    bench.clkctl(a_domain).mode.value = CLKCTL_NORMAL
    bench.check_modes()
    bench.check_cores()
    a_requests = bench.counter(f"d{a_domain}", "requests") - a_requests
    assert a_requests == 1, f"A's domain requested {a_requests} times from the timed-out capture on, dead after it"

    # every good CONFIG returned with COMMIT, and the dropped ones left the head unconfigured
    for index, configs in good_configs:
        assert bench.expected[index].status & 1, f"model: CONFIG {index} without COMMIT"

    # change timing from the returned trailers
    changes = bench.changes()
    requests = bench.requests()
    timed_out = requests[stuck_request]
    problems = []
    for node in range(NUM_NODES):
        expected = []
        last = (FUNCTIONAL, 0)
        for index, configs in good_configs:
            now = (configs[node].mode, int(configs[node].enabled))
            if now != last:
                expected.append((bench.trailer_cycle(index) - (NUM_NODES - node),) + now)
                last = now
        seen = node_timelines(changes, node)
        if seen != expected:
            problems.append(f"node {node}: changes (cycle, mode, se) {seen}, expected {expected}")

        # The CONFIG leaves the head after the release, which comes 2p + 6 cycles plus the acknowledge delay
        # after the requests with SETTLE and WINDOW of 1 and p the largest pulse count, and its trailer is
        # 2 x NUM_NODES + 2 ring words behind its header. Behind the timed-out capture it waits for the
        # dead domain, TIMEOUT + RELEASE cycles after the requests.
        for cycle, _, _ in seen:
            before = [r for r in requests if r < cycle]
            if before and cycle < before[-1] + 2 * max(MODE_PULSES) + 6 + CAPTURE_DELAY + 2 * NUM_NODES + 4:
                problems.append(f"node {node}: change in cycle {cycle}, request of the capture before it in "
                                f"cycle {before[-1]}")
            if before and before[-1] == timed_out and cycle < timed_out + sum(MODE_BOUNDS):
                problems.append(f"node {node}: change in cycle {cycle}, before the timed-out domain is dead")
    assert not problems, "mode and scan-enable changes:\n  " + "\n  ".join(problems)
    gaps = [cycle - max(r for r in requests if r < cycle)
            for cycle, _, _ in node_timelines(changes, CORE_A) if any(r < cycle for r in requests)]
    dut._log.info(f"core A's mode changes come {gaps} cycles after the capture request before them")
    dut._log.info(f"{len(changes)} logged changes over {len(good_configs)} CONFIGs match the returned trailers; "
                  f"host update {written - fall} cycles after scan_en fell for the timed-out capture")
    bench.check_timing()
    every = [FUNCTIONAL, INWARD, OUTWARD, SAFE]
    bench.check_wrappers({n: every for n in WRAPPED})


# rst_n alone in mid-pattern

def partial_shifts(before, words, shifts):
    """Cores of a copy of the model after the first shifts[n] shift slots of PATTERN words."""
    geometry = before.geometry
    payload = words[1:-1]
    cores = {}
    for n in geometry.enabled:
        cfg = geometry.configs[n]
        core = copy.deepcopy(before.cores[n])
        state = 0
        for k in range(cfg.warmup + shifts[n]):
            state = before.table.slot(state, payload_slot(payload, geometry, n, k), cfg.stimulus)
            if k >= cfg.warmup:
                core.shift(before.table.phase_shift(state))
        cores[n] = core
    return cores


@cocotb.test()
async def test_reset_mid_pattern(dut):
    """rst_n alone in the middle of an inward pattern of core A: every mode is FUNCTIONAL during and after the
    reset until the next CONFIG, A drives the fabric at once with its half-shifted state, and the wrapper cells
    keep what the cut pattern left in them, which the next unload shows."""
    bench = WrapBench(dut, seed=4, gaps=0.2)
    await bench.start()
    rng = random.Random(4)
    model = bench.model
    configs = with_d([normal(8, 16, warmup=2), normal(8, WRAPPED_SHIFTS, warmup=2, outputs_code=3, mode=INWARD),
                      disabled(SAFE), disabled(OUTWARD)], normal(4, D_SHIFTS, warmup=1, mode=OUTWARD))
    bench.submit(model.config_packet(configs))
    bench.submit(model.mask_packet(x_free_masks(model)))
    for _ in range(2):
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    await bench.quiet()
    bench.check_modes()

    before = copy.deepcopy(model)
    words = model.random_pattern(rng, FLAG_CAPTURE)
    start = {n: int(bench.core(n).shift_count.value) for n in model.geometry.enabled}
    bench.submit(words)
    core_a = bench.core(CORE_A)
    for _ in range(2000):
        await RisingEdge(dut.clk)
        if int(core_a.shift_count.value) - start[CORE_A] >= 7:
            break
    await FallingEdge(dut.clk)
    bench.assert_reset()
    for _ in range(3):
        await FallingEdge(dut.clk)
        assert int(dut.core_mode.value) == 0 and int(dut.core_se.value) == 0, "modes or scan enables set in reset"
    shifts = {n: int(bench.core(n).shift_count.value) - start[n] for n in start}
    assert 0 < shifts[CORE_A] < WRAPPED_SHIFTS, f"reset after {shifts[CORE_A]} shifts of core A"
    partial = partial_shifts(before, words, shifts)
    for n, core in partial.items():
        value, unknown = core.flat()
        seen = int(bench.core(n).contents.value)
        assert (seen ^ value) & ~unknown == 0, f"core {n}: chains differ from {shifts[n]} shifts of the cut pattern"
    await bench.release_reset(1)
    changes_after = len(bench.changes())

    # A's outputs go to the fabric at once, from the half-shifted core
    half = partial[CORE_A]
    out, out_x = half.core_out()
    assert out_x == 0
    await FallingEdge(dut.clk)
    assert int(dut.core_mode.value) == 0, "a mode other than FUNCTIONAL after the reset"
    assert int(dut.a_fabric_out.value) == out, "core A's fabric outputs are not its half-shifted outputs"
    for n, core in partial.items():
        if n in WRAPPED:
            model.cores[n].set_wrapper_cells(*core.wrapper_cells())
    model.cores[CORE_B].set_wrapper_cells(*before.cores[CORE_B].wrapper_cells())
    dut._log.info(f"reset after {shifts[CORE_A]} shifts of core A; its fabric outputs read {out:018x}")

    # nothing changes until the first CONFIG, whose unload shows the wrapper cells the pattern left
    await bench.cycles(200)
    assert len(bench.changes()) == changes_after and int(dut.core_mode.value) == 0
    bench.submit(model.config_packet(configs))
    bench.submit(model.mask_packet(x_free_masks(model)))
    bench.submit(model.random_pattern(rng, FLAG_UNLOAD_ONLY))
    bench.submit(model.flush_packet())
    await bench.quiet()
    bench.check_modes()
    bench.check_cores()
    bench.check_timing()
    bench.check_wrappers(for_wrapped({CORE_A: [INWARD, FUNCTIONAL], CORE_B: [SAFE, FUNCTIONAL],
                                      CORE_C: [FUNCTIONAL], CORE_D: [OUTWARD, FUNCTIONAL]}))


def test_wrapper_model_layout():
    """The specification's example of 66 inputs and 3 outputs."""
    core = WrappedCore(0, 16, 66, 3)
    assert [core.segment_length(c) for c in range(CHAINS)] == [2] * 5 + [1] * 59
    assert [core.wrapper_position(k) for k in (0, 64, 1, 65, 66, 68, 5)] == [
        (0, 0), (0, 1), (1, 0), (1, 1), (2, 1), (4, 1), (5, 0)]
    assert core.chain_length(4) == 18 and core.chain_length(5) == 17
    core.set_wrapper_cells(1 << 3)
    core.shift(0)
    assert core.output_cells() == (1 << 1, 0)
    # a segment with no cell passes its scan input to the chain
    short = WrappedCore(0, 16, 1, 1)
    short.shift(1 << 40)
    assert short.cells[0] == 1 << 40


def test_wrapper_model_config_and_faults():
    assert disabled(SAFE).encode() == SAFE << 1
    for mode in range(4):
        cfg = normal(5, 16, mode=mode)
        assert NodeConfig.decode(cfg.encode()) == cfg and (cfg.encode() >> 1) & 3 == mode
    assert config_reject_reason([normal(4, 16, mode=OUTWARD), disabled(SAFE)]) is None
    assert config_reject_reason([normal(4, 16), NodeConfig(True, 4, 2, False, 0, 8, reserved=1)]) == "reserved"
    assert config_reject_reason([normal(4, 16), NodeConfig(False, 4, mode=INWARD)]) == "disabled not zero"
    assert apply_fault(WireFault(STUCK_1, 3), 0b0000, 0) == (0b1000, 0)
    assert apply_fault(WireFault(BRIDGE_AND, 0, 1), 0b01, 0) == (0b00, 0)
    assert apply_fault(WireFault(BRIDGE_OR, 0, 1), 0b01, 0) == (0b11, 0)
    # an unknown wire bridged to a known 1 is unknown under AND and known under OR
    assert apply_fault(WireFault(BRIDGE_AND, 0, 1), 0b10, 0b01) == (0b00, 0b11)
    assert apply_fault(WireFault(BRIDGE_OR, 0, 1), 0b10, 0b01) == (0b11, 0b00)
    # a pair in one capture: the bridge acts on the stuck wire as the stuck-at leaves it
    fabric = CrossWires(0, 1, 2, 2)
    fabric.faults = [(WireFault(STUCK_1, 0), WireFault(BRIDGE_AND, 0, 3))]
    assert fabric.inputs({0: (0b00, 0), 1: (0b00, 0)}) == {1: (0b00, 0), 0: (0b00, 0)}
    assert fabric.inputs({0: (0b00, 0), 1: (0b10, 0)}) == {1: (0b01, 0), 0: (0b10, 0)}


def wrap_parameters():
    return {
        "CORE_A": CORE_A, "CORE_B": CORE_B, "A_TO_B": A_TO_B, "B_TO_A": B_TO_A,
        "SAFE_IN_A": f"{B_TO_A}'h{SAFE_IN_A:x}", "SAFE_OUT_A": f"{A_TO_B}'h{SAFE_OUT_A:x}",
        "SAFE_IN_B": f"{A_TO_B}'h{SAFE_IN_B:x}", "SAFE_OUT_B": f"{B_TO_A}'h{SAFE_OUT_B:x}",
        "CORE_C": CORE_C, "C_IN": C_IN, "C_OUT": C_OUT,
        "SAFE_IN_C": f"{C_IN}'h{SAFE_IN_C:x}", "SAFE_OUT_C": f"{C_OUT}'h{SAFE_OUT_C:x}",
        "CORE_D": CORE_D, "D_IN": D_IN, "D_OUT": D_OUT,
        "SAFE_IN_D": f"{D_IN}'h{SAFE_IN_D:x}", "SAFE_OUT_D": f"{D_OUT}'h{SAFE_OUT_D:x}",
    }


def run_wrap(name="tb_wrap", num_nodes=4, **kwargs):
    run_cocotb("test_wrap_top", name, num_nodes=num_nodes, toplevel="fr_wrap_tb",
               sources=("dv/models/fr_wcore_model.sv", "dv/models/fr_wrap_monitor.sv", "dv/tb/fr_wrap_tb.sv"),
               parameters=wrap_parameters(), **kwargs)


def test_wrap_top():
    run_wrap()


@pytest.mark.regression
def test_wrap_top_largest():
    """The same tests with core D, whose 1,024 wrapper cells double the build time."""
    run_wrap("tb_wrap_n5", num_nodes=5)


def test_wrap_top_initial_state():
    """A second random initial state, on the two shortest tests."""
    run_wrap(seed=2, testcase=["test_mode_changes", "test_reset_mid_pattern"])
