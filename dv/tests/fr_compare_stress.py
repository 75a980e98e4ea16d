# Compare-mode scan stream on 16 nodes: the set's own packets corrupted and lost, tester recovery, real defects
from fr_scan_stress import Item, Plan, Segment, Stress, fill_expected, frame_ranges, quick_copy, random_configs
from model.fr_scan_model import (
    CHAIN_MASK, CHAINS, CLEAR, FLAG_CAPTURE, FLAG_UNLOAD_ONLY, FLUSH, LAG, ST_COMMIT, STATUS, Geometry, crc16,
    decode_header, pack_bits, packet, unpack_words)

# pattern flags of a set, drawn per pattern
PATTERN_FLAGS = [FLAG_CAPTURE] * 3 + [0, 0, FLAG_UNLOAD_ONLY | FLAG_CAPTURE]

# Chance that a packet is hit, by what it is. A PATTERN is hit mostly when the compare cores hold
# unknown cells or responses that it unloads, and one without capture more often than one with.
HIT_CAPTURE = 0.45
HIT_NO_CAPTURE = 0.9
HIT_NO_UNKNOWN = 0.1
HIT_DISCARD = 0.12
HIT_CONFIG = 0.12
HIT_MASK = 0.06
HIT_FLUSH = 0.2
HIT_HEADER = 0.04

# faults per set, so that the recoveries of one set stay bounded
HITS_PER_SET = 8

# share of hit compare packets that take a single bit error instead of the compare field burst
SINGLE_BIT = 0.15

# packets of the set already on the pads behind a hit one when the tester learns of the loss
IN_FLIGHT = (0, 1, 1, 2, 3)

# every third set runs with a defect in one compare core
DEFECT_EVERY = 3


def compare_slot_fields(geometry, opcode):
    """(node, slot, slot start, expected-field start, outputs) of every compare slot of a PATTERN or
    FLUSH."""
    frames = LAG if opcode == FLUSH else geometry.frames
    slots = []
    for n in geometry.enabled:
        cfg = geometry.configs[n]
        if cfg.compare:
            for k in range(frames):
                start = k * geometry.frame + geometry.prefix[n]
                slots.append((n, k, start, start + cfg.stimulus, cfg.outputs))
    return slots


def cared_unknown(geometry, sent, returned):
    """Whether the mask field of a compare slot of a forwarded PATTERN or FLUSH cares for an unknown
    response bit."""
    stream = unpack_words(sent[1:-1])
    unknown = unpack_words(returned.unknown[1:-1])
    for _, _, start, at, outputs in compare_slot_fields(geometry, decode_header(sent[0]).opcode):
        full = (1 << outputs) - 1
        if stream >> (at + outputs) & unknown >> start & full:
            return True
    return False


def open_masks(rng, model, configs):
    """Chain masks that open the X-source chains of every compare core, all chains or those among random
    ones, so that the unknown cells of a capture reach the compare slots. Normal cores hide them."""
    masks = []
    for n in Geometry(configs).enabled:
        x_chains = sum(1 << chain for chain, _ in model.cores[n].x_sources)
        if configs[n].compare:
            mask = CHAIN_MASK if rng.random() < 0.6 else rng.getrandbits(CHAINS) | x_chains
        else:
            mask = CHAIN_MASK & ~x_chains
        masks.append(mask)
    return masks


def compare_plan(model, rng, configs, patterns):
    """A pattern set planned on a defect-free copy of the model, the tester's good machine."""
    good = quick_copy(model)
    for core in good.cores:
        core.defects = []
    config_words = good.config_packet(configs)
    good.feed(config_words)
    mask_words = good.mask_packet(open_masks(rng, good, configs))
    good.feed(mask_words)
    plan = Plan(configs, Item("config", config_words, 0), Item("mask", mask_words, 0), [], None)
    for j in range(patterns):
        words = good.random_pattern(rng, rng.choice(PATTERN_FLAGS))
        observe_from = 1 << 20 if j == 0 else (LAG if j == 1 else 0)
        words, _ = fill_expected(good, words, observe_from, None, rng)
        good.feed(words)
        plan.patterns.append(Item("pattern", words, j, j))
    words, _ = fill_expected(good, good.flush_packet(), 0, None, rng)
    plan.flush = Item("flush", words, patterns, patterns)
    return plan


def flip_bit(words, rng, trailer_only=False):
    words = list(words)
    if trailer_only or len(words) == 2:
        words[-1] ^= 1 << rng.randrange(16)
    else:
        index = rng.randint(1, len(words) - 2)
        words[index] ^= 1 << rng.randrange(32)
    return words


class CompareStress(Stress):
    """Compare-mode pattern sets whose own packets are hit by bit errors while the tester streams."""

    def __init__(self, dut, seed, sets):
        super().__init__(dut, seed, sets)
        self.defect_sets = 0
        self.hits_left = 0
        self.turns = {True: 0, False: 0}
        self.fails_expected = 0
        self.fails_seen = 0

    # faults
    def draw_fault(self, item):
        """None, or the fault of item: header, payload, trailer or the single-bit forms of the last two.
        Payload and trailer errors take turns on PATTERNs with capture and on those without."""
        rng = self.rng
        if not self.hits_left:
            return None
        if rng.random() < HIT_HEADER:
            self.hits_left -= 1
            return "header"
        capture = bool(decode_header(item.words[0]).flags & FLAG_CAPTURE)
        if item.kind == "pattern":
            chance = HIT_NO_UNKNOWN if not self.unknown_ahead() else HIT_CAPTURE if capture else HIT_NO_CAPTURE
        else:
            chance = {"discard": HIT_DISCARD, "config": HIT_CONFIG, "mask": HIT_MASK, "flush": HIT_FLUSH}[item.kind]
        if rng.random() >= chance:
            return None
        self.hits_left -= 1
        if item.kind == "pattern":
            turn = self.turns[capture]
            self.turns[capture] += 1
            where = ("payload", "trailer")[turn % 2]
        else:
            where = rng.choice(["payload", "trailer"])
        if item.kind in ("config", "mask") or rng.random() < SINGLE_BIT:
            return f"{where} bit"
        return where

    def unknown_ahead(self):
        """Whether a compare core holds an unknown cell in an open chain, or a compare node a pending
        response with an unknown bit, so that the next PATTERN unloads an unknown response bit."""
        model = self.model
        for n in model.geometry.enabled:
            node = model.nodes[n]
            if not node.config.compare:
                continue
            if any(entry is not None and entry.unknown for entry in node.pending):
                return True
            if any(cells & node.mask for cells in model.cores[n].unknown):
                return True
        return False

    def hit_words(self, item, fault):
        """Words of item with the fault. A compare field burst makes the slots that hold an unknown
        response bit care for it with random expected bits, and one slot with known bits expect the
        wrong value. In a payload error the trailer stays the tester's, and in a trailer error the
        CRC-16 is recomputed over the changed payload and then 1 to 3 of its bits flip."""
        rng = self.rng
        words = list(item.words)
        if fault == "header":
            words[0] ^= 1 << rng.randrange(32)
            return words
        if fault.endswith("bit"):
            return flip_bit(words, rng, trailer_only=fault.startswith("trailer"))
        scratch = quick_copy(self.model)
        returned = scratch.feed(words)
        stream = unpack_words(words[1:-1])
        if returned and returned[-1].words[0] == words[0]:
            response = unpack_words(returned[-1].words[1:-1])
            unknown = unpack_words(returned[-1].unknown[1:-1])
            geometry = self.model.geometry
            opcode = decode_header(words[0]).opcode
            known_slots = []
            for n, k, start, at, outputs in compare_slot_fields(geometry, opcode):
                full = (1 << outputs) - 1
                slot_unknown = unknown >> start & full
                if slot_unknown:
                    stream |= slot_unknown << (at + outputs)
                    stream ^= (rng.getrandbits(outputs) & slot_unknown) << at
                elif self.pending_at(n, k, opcode):
                    known_slots.append((start, at, outputs))
            if known_slots:
                start, at, outputs = rng.choice(known_slots)
                bit = rng.randrange(outputs)
                stream |= 1 << (at + outputs + bit)
                stream = stream & ~(1 << (at + bit)) | ((~response >> (start + bit)) & 1) << (at + bit)
        payload = pack_bits(stream, (len(words) - 2) * 32)
        changed = [words[0]] + payload
        if fault == "payload":
            if crc16(changed) == words[-1] & 0xFFFF:
                changed[1] ^= 1
            return changed + [words[-1]]
        flips = 0
        while not flips:
            flips = sum(1 << rng.randrange(16) for _ in range(rng.randint(1, 3))) & 0xFFFF
        return changed + [crc16(changed) ^ flips]

    def pending_at(self, node, slot, opcode):
        """Whether slot of a PATTERN or FLUSH sent now meets a pending response of node."""
        if slot < LAG:
            return self.model.nodes[node].pending[slot] is not None
        cfg = self.model.geometry.configs[node]
        return opcode != FLUSH and cfg.warmup <= slot - LAG < cfg.warmup + cfg.shifts

    # stream
    async def deliver(self, plan):
        rng, bench = self.rng, self.bench
        queue = list(plan.items)
        position = 0
        while position < len(queue):
            bench.gaps = rng.choice([0.0, 0.0, 0.0, 0.1, 0.3])
            if rng.random() < 0.15:
                self.random_controllers()
            item = queue[position]
            fault = self.draw_fault(item)
            if fault is None:
                self.history.append(f"{item.kind} {item.index}")
                self.submit(item.words)
                position += 1
                continue
            behind = queue[position + 1:position + 1 + rng.choice(IN_FLIGHT)]
            after = queue[position + 1 + len(behind)] if position + 1 + len(behind) < len(queue) else None
            seen = False
            for _ in range(8):
                words = self.hit_words(item, fault)
                segments = [Segment(words, item, f"{item.kind} {item.index} with a {fault} error")]
                segments += [Segment(b.words, b, f"{b.kind} {b.index} in flight") for b in behind]
                seen = self.outcome(segments, after.loss if after else None)
                if seen is not False:
                    break
                fault = "payload bit"
            if seen is False:
                raise AssertionError("stimulus: no fault of the packet leaves the model head at a boundary")
            loss, config_lost, _ = seen
            if loss is None:
                raise AssertionError(f"stimulus: a {fault} error on {item.kind} {item.index} loses nothing")
            self.history += [segment.label for segment in segments]
            lost = self.lost_in_flight(words, behind)
            if item.kind == "pattern" and fault != "header" and self.fails_if_committed(words):
                self.count("corrupted PATTERN that fails on known bits if committed")
            returned = self.submit([w for segment in segments for w in segment.words])
            self.account(item, fault, words, returned)
            queue = self.recover(plan, loss, config_lost)
            ahead = "CONFIG" if queue[0].kind == "config" else "discard-unload PATTERN"
            self.count(f"set packets lost ahead of a {ahead}", lost)
            position = 0
            if rng.random() < 0.15:
                await self.settle()

    def lost_in_flight(self, words, behind):
        """Packets of the set behind the hit words that the head does not forward, from a copy of the model."""
        scratch = quick_copy(self.model)
        scratch.feed(words)
        lost = 0
        for item in behind:
            lost += not any(entry.words[0] == item.words[0] for entry in scratch.feed(item.words))
        return lost

    def fails_if_committed(self, words):
        """Whether the compares of the hit words, applied with COMMIT on a copy of the nodes with no sticky
        fail, fail on known response bits. Care for unknown bits is left out, since the model refuses to
        compare them."""
        scratch = quick_copy(self.model)
        for node in scratch.nodes:
            node.fail = False
        _, unknown = quick_copy(scratch).apply_nodes(words, False)
        unknown = unpack_words(unknown)
        stream = unpack_words(words[1:-1])
        for _, _, start, at, outputs in compare_slot_fields(scratch.geometry, decode_header(words[0]).opcode):
            stream &= ~((unknown >> start & ((1 << outputs) - 1)) << (at + outputs))
        known = [words[0]] + pack_bits(stream, (len(words) - 2) * 32) + [words[-1]]
        scratch.apply_nodes(known, True)
        return any(node.fail for node in scratch.nodes)

    def account(self, item, fault, words, returned):
        kind = {"pattern": "PATTERN", "discard": "discard-unload PATTERN", "flush": "FLUSH", "mask": "MASK",
                "config": "CONFIG"}[item.kind]
        if fault == "header":
            self.count(f"header CRC-8 error on a {kind}")
            return
        where = "payload" if fault.startswith("payload") else "trailer"
        if item.kind == "pattern":
            capture = "with capture" if decode_header(words[0]).flags & FLAG_CAPTURE else "without capture"
            self.count(f"corrupted PATTERN, {where}, {capture}")
        else:
            self.count(f"corrupted {kind}, {where}")
        if item.kind == "config":
            return
        forwarded = returned[0] if returned and returned[0].words[0] == words[0] else None
        if forwarded is None or forwarded.status & ST_COMMIT:
            raise AssertionError(f"stimulus: the {fault} error on {item.kind} {item.index} is not returned "
                                 f"without COMMIT by the model")
        if item.kind in ("pattern", "flush") and cared_unknown(self.model.geometry, words, forwarded):
            self.count(f"corrupted {kind} that cares for an unknown response bit")

    def count(self, name, amount=1):
        self.stats[name] = self.stats.get(name, 0) + amount

    # sets
    def place_defect(self, plan, configs):
        """A defect in one cell of an open chain of a compare core, not an X source, that the planned set
        shows as a fail when sent clean. Returns the node or None."""
        rng, model = self.rng, self.model
        geometry = Geometry(configs)
        nodes = [n for n in geometry.enabled if configs[n].compare]
        masks = unpack_words(plan.mask.words[1:-1])
        for _ in range(12):
            node = rng.choice(nodes)
            rank = geometry.rank[node]
            mask = masks >> (64 * rank) & CHAIN_MASK
            chain = rng.choice([c for c in range(CHAINS) if mask >> c & 1])
            cell = rng.randrange(self.bench.chain_len)
            if (chain, cell) in model.cores[node].x_sources:
                continue
            trial = quick_copy(model)
            for core in trial.cores:
                core.defects = []
            trial.cores[node].defects = [(chain, cell)]
            trial.feed(packet(CLEAR))
            for planned in plan.items:
                trial.feed(planned.words)
            if [n for n, state in enumerate(trial.nodes) if state.fail] == [node]:
                core = self.bench.core(node)
                core.defect_chain.value = chain
                core.defect_position.value = cell
                core.defect.value = 1
                model.cores[node].defects = [(chain, cell)]
                return node
        return None

    def clear_defect(self, node):
        self.bench.core(node).defect.value = 0
        self.model.cores[node].defects = []

    async def episode(self, number):
        rng, model, bench = self.rng, self.model, self.bench
        configs = None
        while configs is None or not any(c.enabled and c.compare for c in configs):
            configs = random_configs(rng, bench.num_nodes, True, rng.choice(frame_ranges(bench.num_nodes)))
        geometry = Geometry(configs)
        patterns = rng.randint(4, 7)
        self.recoveries = 0
        self.hits_left = HITS_PER_SET
        plan = compare_plan(model, rng, configs, patterns)
        defect = None
        if number % DEFECT_EVERY == 1:
            # a set whose captures are all left unobserved cannot show a defect, so its plan is drawn again
            for _ in range(4):
                defect = self.place_defect(plan, configs)
                if defect is not None:
                    break
                plan = compare_plan(model, rng, configs, patterns)
        self.log.info(f"set {number}: F {geometry.frame}, N {geometry.frames}, {len(geometry.enabled)} nodes "
                      f"enabled, {sum(c.enabled and c.compare for c in configs)} in compare mode, {patterns} "
                      f"patterns, defect in node {defect}")
        # a clean start, so that the sticky fail and its pattern number belong to this set
        self.history.append("CLEAR")
        self.submit(packet(CLEAR))
        await self.deliver(plan)
        self.log.info(f"set {number}: {self.recoveries} recoveries")
        self.history.append("STATUS at the end of the set")
        before = len(bench.expected)
        self.submit(packet(STATUS, 0, [0] * bench.num_nodes))
        await self.check_quiet(f"set {number}")
        position = sum(len(entry.words) for entry in bench.expected[:before])
        seen_words = bench.out[position + 1:position + 1 + bench.num_nodes]
        seen = {n for n, word in enumerate(seen_words) if word >> 31}
        expected = {n for n, state in enumerate(model.nodes) if state.fail}
        wanted = {defect} if defect is not None else set()
        if expected != wanted:
            raise AssertionError(f"stimulus or model: set {number} fails nodes {sorted(expected)}, the defect is "
                                 f"in {sorted(wanted)}")
        if defect is not None:
            self.log.info(f"set {number}: node {defect} STATUS {seen_words[defect]:08x}, model "
                          f"{model.nodes[defect].status_word():08x}")
            self.defect_sets += 1
            self.fails_expected += defect in expected
            self.fails_seen += defect in seen
            self.clear_defect(defect)
        if seen != expected:
            self.problems.append(f"set {number}: STATUS shows sticky fails in nodes {sorted(seen)}, model "
                                 f"{sorted(expected)}")

    def figures(self):
        stats = self.stats
        kinds = {f"{where}, {capture}": stats.get(f"corrupted PATTERN, {where}, {capture}", 0)
                 for where in ("payload", "trailer") for capture in ("with capture", "without capture")}
        return {
            "corrupted": sum(kinds.values()),
            "kinds": kinds,
            "reached": stats.get("corrupted PATTERN that cares for an unknown response bit", 0),
            "known fail": stats.get("corrupted PATTERN that fails on known bits if committed", 0),
            "recoveries": stats.get("recovery", 0) + stats.get("recovery with CONFIG", 0),
            "recoveries with CONFIG": stats.get("recovery with CONFIG", 0),
            "lost ahead of discard": stats.get("set packets lost ahead of a discard-unload PATTERN", 0),
            "lost ahead of CONFIG": stats.get("set packets lost ahead of a CONFIG", 0),
            "defect sets": self.defect_sets,
            "fails expected": self.fails_expected,
            "fails seen": self.fails_seen,
        }

    async def run(self):
        await self.start()
        for number in range(self.episodes):
            await self.episode(number)
            assert not self.problems, f"seed {self.seed}:\n  " + "\n  ".join(self.problems[:16])
        self.bench.check_timing()
        self.log.info(f"seed {self.seed}: {len(self.bench.out)} words returned and checked; "
                      f"events {dict(sorted(self.stats.items()))}")
        self.log.info(f"seed {self.seed}: figures {self.figures()}")
