# LBIST stuck-at coverage of the sample core beside purely random patterns, for information
import random
import time

import numpy as np

from fr_pads import build_path
from model.fr_lbist_model import run
from model.fr_scan_model import CHAIN_MASK, CHAINS, ScanModel, normal

CHAIN_LEN = 16
CELLS = CHAINS * CHAIN_LEN
PATTERN_COUNTS = (1024, 4096)
LBIST_SEED = 0x5EED_C0DE_0000_0001
RANDOM_SEED = 1
OUTPUTS_CODE = 3
OUTPUTS = 8
FIRST_BATCH = 64
BATCH = 1024


def node_config():
    return normal(8, CHAIN_LEN, warmup=6, outputs_code=OUTPUTS_CODE)


def x_chains(core):
    """Chains with a cell that the sensor inputs reach, which the MASK of a run must block."""
    reached = set()
    stack = [core.ppi_offset + s for s in core.sensor_s]
    while stack:
        net = stack.pop()
        if net in reached:
            continue
        reached.add(net)
        stack.extend(core.out[k] for k in core.readers[net])
    return {cell // CHAIN_LEN for cell, net in enumerate(core.observe) if net in reached}


class LoadRecorder(ScanModel):
    """One node whose chain contents are kept at every capture, before the capture changes them."""

    def __init__(self):
        super().__init__(num_nodes=1, chain_len=CHAIN_LEN)
        self.loads = []

    def capture(self):
        value, unknown = self.cores[0].flat()
        assert unknown == 0, "a chain cell was not loaded by the run"
        self.loads.append(value)
        super().capture()


def lbist_loads(patterns, mask):
    """Chain contents of the patterns of one run, as the model's PRPG, decompressor and chains give them."""
    model = LoadRecorder()
    model.feed(model.config_packet([node_config()]))
    model.feed(model.mask_packet([mask]))
    outcome = run(model, LBIST_SEED, patterns)
    assert outcome.completed == patterns and len(model.loads) == patterns
    return model.loads


def batches(count, checkpoints):
    """A first small batch, in which every fault is simulated, then large ones that end on the checkpoints.
    A fault costs about twice as much in a batch 16 times larger, so the few faults left go fast."""
    edges = sorted({FIRST_BATCH, count} | set(range(BATCH, count, BATCH)) | set(checkpoints))
    return list(zip([0] + edges[:-1], edges))


def fault_coverage(core, patterns, mask, checkpoints):
    """Faults detected at the compactor outputs behind the fixed chain mask, after each checkpoint count."""
    import fr_atpg

    simulators = {}
    observed = np.array([mask >> c & 1 for c in range(CHAINS)], dtype=np.uint8)
    left = list(core.faults)
    found = {}
    for start, end in batches(len(patterns), checkpoints):
        size = FIRST_BATCH if end - start <= FIRST_BATCH else BATCH
        simulator = simulators.setdefault(size, fr_atpg.FaultSimulator(core, size))
        simulator.load(patterns[start:end])
        # the mask of a run is fixed, so it must cover every chain that captured an unknown value
        assert not np.any(observed[:, None] & (1 - simulator.masks.T)), "an unknown capture passes the mask"
        fixed = np.repeat(np.repeat(observed[:, None], end - start, axis=1), simulator.cases, axis=1)
        simulator.masks_packed = simulator._pack(fixed)
        left = [fault for fault in left if not simulator.detect(fault, OUTPUTS)[1].any()]
        if end in checkpoints:
            found[end] = len(core.faults) - len(left)
    return found


def test_lbist_coverage():
    import fr_atpg

    times = {}
    started = time.process_time()

    def lap(name):
        times[name] = time.process_time() - started - sum(times.values())

    core = fr_atpg.SampleCore(fr_atpg.netlist(build_path("sample_core")))
    blocked = x_chains(core)
    mask = CHAIN_MASK & ~sum(1 << c for c in blocked)
    lap("netlist")
    count = max(PATTERN_COUNTS)
    loads = lbist_loads(count, mask)
    assert len(set(loads)) == count, "a run repeats a chain load"
    lap("LBIST model run")
    rng = random.Random(RANDOM_SEED)
    random_loads = [fr_atpg.fill({}, rng) for _ in range(count)]
    lbist_found = fault_coverage(core, loads, mask, PATTERN_COUNTS)
    lap("LBIST fault simulation")
    random_found = fault_coverage(core, random_loads, mask, PATTERN_COUNTS)
    lap("random fault simulation")

    faults = len(core.faults)
    figures = {}
    for patterns in PATTERN_COUNTS:
        figures[patterns] = (100 * lbist_found[patterns] / faults, 100 * random_found[patterns] / faults)
    lines = [f"sample core: {core.gates} gates, {CELLS} scan cells, {faults} collapsed stuck-at faults, "
             f"chains {sorted(blocked)} masked for the sensor's unknown values"]
    for patterns, (lbist, purely_random) in figures.items():
        lines.append(f"{patterns} patterns: LBIST {lbist:.2f} percent, purely random {purely_random:.2f} percent")
    lines.append("time, seconds of one core: " + ", ".join(f"{name} {value:.1f}" for name, value in times.items())
                 + f", total {time.process_time() - started:.1f}")
    report = build_path("sample_core") / "lbist_coverage.txt"
    report.write_text("\n".join(lines) + "\n")
    print("\n".join(lines))
    for lbist, purely_random in figures.values():
        assert 0 < lbist <= 100 and 0 < purely_random <= 100
    low, high = (figures[p] for p in PATTERN_COUNTS)
    assert high[0] >= low[0] and high[1] >= low[1], "coverage fell with more patterns"
