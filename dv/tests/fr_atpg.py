# Sample core in capture mode: netlist, PODEM test cubes and stuck-at fault simulation with kyupy
import fcntl
import heapq
import os
import random
import re
import subprocess
from pathlib import Path

import numpy as np
from kyupy import sim as kyupy_sim
from kyupy import verilog
from kyupy.logic_sim import LogicSim

ROOT = Path(__file__).resolve().parents[2]
CORE_SOURCES = [
    "dv/core/fr_sample_core.v",
    "dv/core/fr_sample_lane.v",
    "dv/core/fr_sample_scan_cell.v",
    "dv/core/fr_sample_cells.v",
    "dv/core/fr_sample_core.tcl",
]

CHAINS = 64
CHAIN_LEN = 16
CELLS = CHAINS * CHAIN_LEN
X = 2
INFINITE = 1 << 30

BUF, INV, AND, NAND, OR, NOR, XOR, XNOR = range(8)
PRIMITIVES = {
    int(kyupy_sim.BUF1): BUF,
    int(kyupy_sim.INV1): INV,
    int(kyupy_sim.AND2): AND,
    int(kyupy_sim.NAND2): NAND,
    int(kyupy_sim.OR2): OR,
    int(kyupy_sim.NOR2): NOR,
    int(kyupy_sim.XOR2): XOR,
    int(kyupy_sim.XNOR2): XNOR,
}
INVERTING = {INV, NAND, NOR, XNOR}
FUNCTIONS = {
    BUF: lambda a, b: a,
    INV: lambda a, b: 1 - a,
    AND: lambda a, b: a & b,
    NAND: lambda a, b: 1 - (a & b),
    OR: lambda a, b: a | b,
    NOR: lambda a, b: 1 - (a | b),
    XOR: lambda a, b: a ^ b,
    XNOR: lambda a, b: 1 - (a ^ b),
}


def _three_valued(function):
    table = []
    for a in (0, 1, X):
        for b in (0, 1, X):
            outs = {function(p, q) for p in ((0, 1) if a == X else (a,)) for q in ((0, 1) if b == X else (b,))}
            table.append(outs.pop() if len(outs) == 1 else X)
    return table


TABLES = {kind: _three_valued(function) for kind, function in FUNCTIONS.items()}


def netlist(build_dir):
    """Synthesize the sample core unless its netlist is newer than every source.

    Two tests on different workers may ask at once, so one synthesizes under a lock into a scratch
    file that is renamed into place, and the other never reads a netlist still being written.
    """
    path = Path(build_dir) / "fr_sample_core.v"
    path.parent.mkdir(parents=True, exist_ok=True)
    newest = max((ROOT / source).stat().st_mtime for source in CORE_SOURCES)
    with open(path.parent / ".fr_sample_core.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        if not path.exists() or path.stat().st_mtime < newest:
            scratch = path.with_suffix(".partial.v")
            env = dict(os.environ, FR_CORE_NETLIST=str(scratch), TMPDIR="/tmp")
            subprocess.run(["yosys", "-q", "-c", "dv/core/fr_sample_core.tcl"], cwd=ROOT, env=env, check=True)
            os.replace(scratch, path)
    return path


class SampleCore:
    """The netlist with its scan path cut, as the capture cycle sees it."""

    def __init__(self, path):
        circuit = verilog.load(str(path))
        flops = [n for n in circuit.nodes if "dff" in n.kind.lower()]
        if len(flops) != CELLS:
            raise ValueError(f"sample core has {len(flops)} scan cells, expected {CELLS}")
        # only D is captured; the scan-in, scan-enable, clock and reset pins leave the view
        for flop in flops:
            for line in list(flop.ins)[1:]:
                if line is not None:
                    line.remove()
        keep = set(circuit.io_nodes) | set(flops)
        for node in list(circuit.nodes):
            if node.circuit is not None and node not in keep and all(o is None for o in node.outs):
                circuit.remove_dangling_nodes(node, keep=keep)
        circuit.eliminate_1to1_forks()
        self.circuit = circuit
        self.gates = sum(1 for n in circuit.nodes if n.kind != "__fork__" and "dff" not in n.kind.lower()
                         and n not in keep)

        s_nodes = circuit.s_nodes
        s_index = {id(n): i for i, n in enumerate(s_nodes)}
        self.cell_s = [None] * CELLS
        self.cell_ppo = [None] * CELLS
        for flop in flops:
            match = re.fullmatch(r"g_chain\[(\d+)\]\.g_cell\[(\d+)\]\.u_cell", flop.name)
            if not match:
                raise ValueError(f"scan cell {flop.name} has no chain position")
            cell = int(match.group(1)) * CHAIN_LEN + int(match.group(2))
            self.cell_s[cell] = s_index[id(flop)]
            self.cell_ppo[cell] = flop.ins[0].index
        self.sensor_s = [i for i, n in enumerate(s_nodes) if n.name.startswith("sensor")]

        view = kyupy_sim.SimOps(circuit)
        self.ppi_offset = view.ppi_offset
        self.nets = view.c_locs_len
        zero = view.zero_idx
        gates = []
        level = {}
        for row in view.ops:
            kind = PRIMITIVES.get(int(np.uint16(row[0])))
            if kind is None:
                raise ValueError(f"primitive {row[0]} outside the two-input set")
            inputs = [int(x) for x in row[2:6] if int(x) != zero]
            if len(inputs) != (1 if kind in (BUF, INV) else 2):
                raise ValueError(f"gate at line {row[1]} has {len(inputs)} inputs")
            level[int(row[1])] = 1 + max(level.get(net, 0) for net in inputs)
            gates.append((level[int(row[1])], int(row[1]), kind, inputs))
        # kyupy's schedule depends on set order, so gates are sorted by level and line for repeatable runs
        gates.sort(key=lambda gate: gate[:2])
        self.kind = [gate[2] for gate in gates]
        self.out = [gate[1] for gate in gates]
        self.ins = [gate[3] for gate in gates]
        self.driver = [-1] * self.nets
        self.readers = [[] for _ in range(self.nets)]
        for k, (out, inputs) in enumerate(zip(self.out, self.ins)):
            self.driver[out] = k
            for net in inputs:
                self.readers[net].append(k)

        self.scan_pi = [self.ppi_offset + s for s in self.cell_s]
        self.pi_cell = {net: cell for cell, net in enumerate(self.scan_pi)}
        self.unknown_pi = {self.ppi_offset + s for s in self.sensor_s}
        self.observe = list(self.cell_ppo)
        self.observed = set(self.observe)
        for net in range(self.nets):
            if self.readers[net] and self.driver[net] < 0 and net not in self.pi_cell and net not in self.unknown_pi:
                raise ValueError(f"net {net} is read in the capture view but is neither a scan cell nor the sensor")

        # fault sites: every line that reaches a scan cell
        reach = set()
        stack = list(self.observe)
        while stack:
            net = stack.pop()
            if net in reach:
                continue
            reach.add(net)
            k = self.driver[net]
            if k >= 0:
                stack.extend(self.ins[k])
        self.sites = sorted(net for net in reach if self.driver[net] >= 0)
        self._collapse()
        self._testability()
        self.empty = self._simulate({})

    # stuck-at faults, equivalence collapsed through gates
    def _collapse(self):
        parent = {}

        def find(fault):
            while parent.get(fault, fault) != fault:
                fault = parent[fault]
            return fault

        def union(a, b):
            a, b = find(a), find(b)
            if a != b:
                parent[max(a, b)] = min(a, b)

        site_set = set(self.sites)
        for k, kind in enumerate(self.kind):
            out = self.out[k]
            if out not in site_set:
                continue
            for net in self.ins[k]:
                if net not in site_set:
                    continue
                if kind in (BUF, INV):
                    # a fork branch is a fault site of its own; only single-reader lines collapse
                    if len(self.readers[net]) != 1:
                        continue
                    for value in (0, 1):
                        union((net, value), (out, value ^ (kind == INV)))
                elif kind in (AND, NAND):
                    union((net, 0), (out, 0 ^ (kind == NAND)))
                elif kind in (OR, NOR):
                    union((net, 1), (out, 1 ^ (kind == NOR)))
        classes = {}
        for net in self.sites:
            for value in (0, 1):
                classes.setdefault(find((net, value)), []).append((net, value))
        self.faults = sorted(classes)
        self.fault_class = classes
        self.uncollapsed = 2 * len(self.sites)

    def _testability(self):
        cc0 = [INFINITE] * self.nets
        cc1 = [INFINITE] * self.nets
        for net in self.scan_pi:
            cc0[net] = cc1[net] = 1
        for k, kind in enumerate(self.kind):
            a = self.ins[k][0]
            b = self.ins[k][1] if len(self.ins[k]) > 1 else a
            if kind in (BUF, INV):
                zero, one = cc0[a], cc1[a]
            elif kind in (AND, NAND):
                zero, one = min(cc0[a], cc0[b]), cc1[a] + cc1[b]
            elif kind in (OR, NOR):
                zero, one = cc0[a] + cc0[b], min(cc1[a], cc1[b])
            else:
                zero, one = min(cc0[a] + cc0[b], cc1[a] + cc1[b]), min(cc0[a] + cc1[b], cc1[a] + cc0[b])
            if kind in INVERTING:
                zero, one = one, zero
            out = self.out[k]
            cc0[out] = min(INFINITE, zero + 1)
            cc1[out] = min(INFINITE, one + 1)
        self.cc0, self.cc1 = cc0, cc1
        depth = [INFINITE] * self.nets
        for net in self.observe:
            depth[net] = 0
        for k in range(len(self.kind) - 1, -1, -1):
            out = self.out[k]
            for net in self.ins[k]:
                depth[net] = min(depth[net], depth[out] + 1)
        self.depth = depth

    def capture(self, pattern):
        """Good-machine capture of a loaded pattern: (value, unknown), flat like the pattern."""
        assignment = {net: pattern >> cell & 1 for cell, net in enumerate(self.scan_pi)}
        values = self._simulate(assignment)
        value = 0
        unknown = 0
        for cell, net in enumerate(self.observe):
            if values[net] == X:
                unknown |= 1 << cell
            else:
                value |= values[net] << cell
        return value, unknown

    # three-valued simulation of a partial assignment, good machine only
    def _simulate(self, assignment):
        values = [X] * self.nets
        for net, value in assignment.items():
            values[net] = value
        for kind, out, inputs in zip(self.kind, self.out, self.ins):
            a = values[inputs[0]]
            b = values[inputs[1]] if len(inputs) > 1 else 0
            values[out] = TABLES[kind][3 * a + b]
        return values


class Podem:
    """PODEM on the capture view with a good and a faulty three-valued machine."""

    def __init__(self, core, backtrack_limit=64):
        self.core = core
        self.limit = backtrack_limit

    def generate(self, fault, assignment, good):
        """Extend assignment (scan PI net -> value, good its simulation) to detect fault.

        Returns (assignment, good) or None when the fault is untestable under it or aborted.
        """
        core = self.core
        site, stuck = fault
        self.site, self.stuck = site, stuck
        self.aborted = False
        self.g = list(good)
        self.f = list(good)
        self.f[site] = stuck
        self._propagate(core.readers[site])
        assigned = dict(assignment)
        stack = []
        backtracks = 0
        while True:
            result = self._objective()
            if result is True:
                return assigned, self.g
            target = None
            if result is not None:
                target = self._backtrace(*result)
            if target is not None:
                net, value = target
                assigned[net] = value
                stack.append([net, value, False])
                self._assign(net, value)
                continue
            while stack and stack[-1][2]:
                net = stack.pop()[0]
                del assigned[net]
                self._assign(net, X)
            if not stack:
                return None
            backtracks += 1
            if backtracks > self.limit:
                self.aborted = True
                return None
            entry = stack[-1]
            entry[1] ^= 1
            entry[2] = True
            assigned[entry[0]] = entry[1]
            self._assign(entry[0], entry[1])

    def _assign(self, net, value):
        self.g[net] = value
        self.f[net] = value
        self._propagate(self.core.readers[net])

    def _propagate(self, gates):
        core = self.core
        g, f = self.g, self.f
        heap = list(gates)
        heapq.heapify(heap)
        queued = set(heap)
        while heap:
            k = heapq.heappop(heap)
            queued.discard(k)
            inputs = core.ins[k]
            table = TABLES[core.kind[k]]
            a = inputs[0]
            b = inputs[1] if len(inputs) > 1 else None
            out = core.out[k]
            new_g = table[3 * g[a] + (g[b] if b is not None else 0)]
            new_f = self.stuck if out == self.site else table[3 * f[a] + (f[b] if b is not None else 0)]
            if new_g != g[out] or new_f != f[out]:
                g[out] = new_g
                f[out] = new_f
                for reader in core.readers[out]:
                    if reader not in queued:
                        queued.add(reader)
                        heapq.heappush(heap, reader)

    def _objective(self):
        """True when detected, None on a conflict, else the next (net, value) objective."""
        core = self.core
        g, f = self.g, self.f
        site = self.site
        if g[site] == X:
            return site, 1 - self.stuck
        if g[site] == self.stuck:
            return None
        # walk the fault effect forward to find the D-frontier
        frontier = []
        stack = [site]
        seen = set()
        while stack:
            net = stack.pop()
            if net in core.observed:
                return True
            for k in core.readers[net]:
                if k in seen:
                    continue
                seen.add(k)
                out = core.out[k]
                if g[out] != X and f[out] != X:
                    if g[out] != f[out]:
                        stack.append(out)
                elif core.depth[out] < INFINITE:
                    frontier.append(k)
        best = None
        for k in frontier:
            kind = core.kind[k]
            for net in core.ins[k]:
                if g[net] == X or f[net] == X:
                    value = 1 if kind in (AND, NAND) else 0
                    key = (core.depth[core.out[k]], core.cc0[net] if value == 0 else core.cc1[net])
                    if best is None or key < best[0]:
                        best = (key, net, value)
        if best is None:
            return None
        return best[1], best[2]

    def _backtrace(self, net, value):
        core = self.core
        g = self.g
        while net not in core.pi_cell:
            k = core.driver[net]
            if k < 0:
                return None
            kind = core.kind[k]
            if kind in INVERTING:
                value ^= 1
            inputs = [n for n in core.ins[k] if g[n] == X]
            if not inputs:
                return None
            if kind in (BUF, INV):
                net = inputs[0]
                continue
            cost = core.cc1 if value else core.cc0
            if kind in (XOR, XNOR):
                choice = min(inputs, key=lambda n: min(core.cc0[n], core.cc1[n]))
                other = [n for n in core.ins[k] if n != choice]
                if other and g[other[0]] != X:
                    value ^= g[other[0]]
                net = choice
                continue
            # all inputs must take the value: hardest first; any one input will do: easiest
            every = (kind in (AND, NAND) and value == 1) or (kind in (OR, NOR) and value == 0)
            usable = [n for n in inputs if cost[n] < INFINITE]
            if not usable:
                return None
            net = max(usable, key=lambda n: cost[n]) if every else min(usable, key=lambda n: cost[n])
        if g[net] != X:
            return None
        return net, value


class ParallelFaults:
    """Three-valued parallel-fault simulation of a cube: one bit per fault in Python integers."""

    def __init__(self, core, faults):
        self.core = core
        self.faults = list(faults)
        self.sa0 = {}
        self.sa1 = {}
        for bit, (net, value) in enumerate(self.faults):
            table = self.sa1 if value else self.sa0
            table[net] = table.get(net, 0) | (1 << bit)
        self.good_bit = 1 << len(self.faults)
        self.everyone = (self.good_bit << 1) - 1

    def detected(self, assignment):
        """Bit mask of the faults that every fill of the cube detects."""
        core = self.core
        ones = [0] * core.nets
        zeros = [0] * core.nets
        everyone = self.everyone
        for net in core.scan_pi:
            value = assignment.get(net, X)
            if value == 1:
                ones[net] = everyone
            elif value == 0:
                zeros[net] = everyone
        sa0, sa1 = self.sa0, self.sa1
        for kind, out, inputs in zip(core.kind, core.out, core.ins):
            a = inputs[0]
            if kind == BUF:
                one, zero = ones[a], zeros[a]
            elif kind == INV:
                one, zero = zeros[a], ones[a]
            else:
                b = inputs[1]
                if kind == AND or kind == NAND:
                    one, zero = ones[a] & ones[b], zeros[a] | zeros[b]
                elif kind == OR or kind == NOR:
                    one, zero = ones[a] | ones[b], zeros[a] & zeros[b]
                else:
                    one = (ones[a] & zeros[b]) | (zeros[a] & ones[b])
                    zero = (ones[a] & ones[b]) | (zeros[a] & zeros[b])
                if kind in (NAND, NOR, XNOR):
                    one, zero = zero, one
            if out in sa0:
                mask = sa0[out]
                one &= ~mask
                zero |= mask
            if out in sa1:
                mask = sa1[out]
                zero &= ~mask
                one |= mask
            ones[out] = one
            zeros[out] = zero
        found = 0
        good = self.good_bit
        for net in core.observe:
            if ones[net] & good:
                found |= zeros[net]
            elif zeros[net] & good:
                found |= ones[net]
        return found & (good - 1)


def generate_cubes(core, care_target=20, seed=1, max_cubes=None, merge_tries=40, primary_limit=64,
                   merge_limit=8):
    """Test cubes for the collapsed faults with dynamic compaction up to care_target care bits.

    Fault dropping counts only what the care bits themselves detect, so neither fill is favoured.
    Returns (cubes, summary); a cube is {(chain, cell): value}.
    """
    rng = random.Random(seed)
    order = list(core.faults)
    rng.shuffle(order)
    remaining = dict.fromkeys(order)
    podem = Podem(core, primary_limit)
    merger = Podem(core, merge_limit)
    cubes = []
    untestable = []
    aborted = []
    while remaining:
        if max_cubes is not None and len(cubes) >= max_cubes:
            break
        primary = next(iter(remaining))
        found = podem.generate(primary, {}, core.empty)
        if found is None:
            del remaining[primary]
            (aborted if podem.aborted else untestable).append(primary)
            continue
        assignment, good = found
        targeted = [primary]
        tries = 0
        for fault in list(remaining):
            if len(assignment) >= care_target or tries >= merge_tries:
                break
            if fault == primary:
                continue
            tries += 1
            extended = merger.generate(fault, assignment, good)
            if extended is not None and len(extended[0]) <= care_target + 4:
                assignment, good = extended
                targeted.append(fault)
        simulator = ParallelFaults(core, list(remaining))
        mask = simulator.detected(assignment)
        dropped = [fault for bit, fault in enumerate(simulator.faults) if mask >> bit & 1]
        for fault in targeted:
            if fault not in dropped:
                raise AssertionError(f"cube for fault {fault} does not detect it in simulation")
        for fault in dropped:
            del remaining[fault]
        cubes.append({divmod(core.pi_cell[net], CHAIN_LEN): value for net, value in assignment.items()})
    summary = {"untestable": untestable, "aborted": aborted, "left": list(remaining)}
    return cubes, summary


def fill(cube, rng):
    """Cube with random fill as a flat cell value, bit c * CHAIN_LEN + i for cell i of chain c."""
    value = rng.getrandbits(CELLS)
    for (chain, cell), bit in cube.items():
        position = chain * CHAIN_LEN + cell
        value = (value & ~(1 << position)) | (bit << position)
    return value


def pattern_bits(patterns):
    """Flat cell values as a (patterns, CELLS) array of bits."""
    raw = b"".join(p.to_bytes(CELLS // 8, "little") for p in patterns)
    return np.unpackbits(np.frombuffer(raw, dtype=np.uint8), bitorder="little").reshape(len(patterns), CELLS)


class FaultSimulator:
    """kyupy stuck-at simulation of a batch of loaded patterns under every value of the sensor inputs.

    Simulation k holds pattern k // cases with sensor value k % cases. Arrays over simulations are packed
    eight to a byte, first simulation in bit 0.
    """

    def __init__(self, core, batch=64):
        self.core = core
        self.cases = 1 << len(core.sensor_s)
        self.batch = batch
        self.logic = LogicSim(core.circuit, sims=batch * self.cases, m=2)
        self.nbytes = self.logic.s.shape[-1]

    def _pack(self, bits):
        padded = np.zeros(bits.shape[:-1] + (8 * self.nbytes,), dtype=np.uint8)
        padded[..., :bits.shape[-1]] = bits
        return np.packbits(padded, axis=-1, bitorder="little")

    def load(self, patterns):
        core = self.core
        count = len(patterns)
        if count > self.batch:
            raise ValueError("batch too large")
        self.patterns = count
        sims = self.batch * self.cases
        load = np.zeros((len(core.circuit.s_nodes), sims), dtype=np.uint8)
        bits = pattern_bits(patterns)
        load[core.cell_s, :count * self.cases] = np.repeat(bits.T, self.cases, axis=1)
        for number, s in enumerate(core.sensor_s):
            load[s, :count * self.cases] = np.tile([case >> number & 1 for case in range(self.cases)], count)
        self.logic.s[0, :, 0, :] = self._pack(load)
        self.good = self.capture(None)
        good = np.unpackbits(self.good, axis=-1, count=sims, bitorder="little")[:, :count * self.cases]
        cases = good.reshape(CELLS, count, self.cases)
        # a cell is known when every sensor value captures the same bit
        self.known = np.all(cases == cases[:, :, :1], axis=2)
        self.good_bits = cases[:, :, 0]
        self.known_packed = self._pack(np.repeat(self.known, self.cases, axis=1))
        chain_known = self.known.reshape(CHAINS, CHAIN_LEN, count).all(axis=1)
        self.masks = chain_known.T.astype(np.uint8)
        self.masks_packed = self._pack(np.repeat(chain_known, self.cases, axis=1))

    def capture(self, fault):
        """Captured cell values, packed over the simulations, for the good machine or one fault."""
        logic = self.logic
        logic.s_to_c()
        if fault is None:
            logic.c_prop()
        else:
            logic.c_prop(fault_line=fault[0], fault_model=fault[1])
        logic.c_to_s()
        return logic.s[1, self.core.cell_s, 0, :].copy()

    def _per_pattern(self, packed):
        bits = np.unpackbits(packed, count=self.patterns * self.cases, bitorder="little")
        return bits.reshape(self.patterns, self.cases).all(axis=1)

    def detect(self, fault, outputs=8):
        """Patterns of the batch that detect fault at the cells and at the compactor outputs.

        At the compactor chain c feeds output (c mod 8) mod outputs while its mask bit is set, the mask
        hiding every chain that holds an unknown cell. A pattern detects only when it does so for every
        sensor value.
        """
        difference = self.capture(fault) ^ self.good
        direct = self._per_pattern(np.bitwise_or.reduce(difference & self.known_packed, axis=0))
        observed = difference.reshape(CHAINS, CHAIN_LEN, -1) & self.masks_packed[:, None, :]
        folded = np.zeros((outputs, CHAIN_LEN, self.nbytes), dtype=np.uint8)
        for group in range(8):
            folded[group % outputs] ^= np.bitwise_xor.reduce(observed[group::8], axis=0)
        compacted = self._per_pattern(np.bitwise_or.reduce(folded.reshape(-1, self.nbytes), axis=0))
        return direct, compacted


class Coverage:
    """Faults detected at the cells and at the compactor outputs, with the good captures and masks."""

    def __init__(self):
        self.at_cells = set()
        self.at_outputs = set()
        self.good = []
        self.known = []
        self.masks = []


def coverage(core, patterns, batch=64, outputs=8, at_cells=True, at_outputs=True, check=None):
    """Fault-simulate patterns with kyupy. Faults are dropped per judgement once detected.

    check(simulator, first) is called after each batch is loaded, for cross-checks on its good captures.
    """
    simulator = FaultSimulator(core, batch)
    result = Coverage()
    for start in range(0, len(patterns), batch):
        simulator.load(patterns[start:start + batch])
        result.good += [int.from_bytes(np.packbits(column, bitorder="little").tobytes(), "little")
                        for column in simulator.good_bits.T]
        result.known += [int.from_bytes(np.packbits(column, bitorder="little").tobytes(), "little")
                         for column in simulator.known.T]
        result.masks += [int.from_bytes(np.packbits(row, bitorder="little").tobytes(), "little")
                         for row in simulator.masks]
        if check is not None:
            check(simulator, start)
        for fault in core.faults:
            need_cells = at_cells and fault not in result.at_cells
            need_outputs = at_outputs and fault not in result.at_outputs
            if not (need_cells or need_outputs):
                continue
            direct, compacted = simulator.detect(fault, outputs)
            if need_cells and direct.any():
                result.at_cells.add(fault)
            if need_outputs and compacted.any():
                result.at_outputs.add(fault)
    return result
