# Seeded random scan streams with faults, tester recovery and TAP writes, checked against the model
import copy
import random
from dataclasses import dataclass, field as dataclass_field

from cocotb.triggers import SimTimeoutError, with_timeout

from fr_jtag import SEG_CAP, SEG_HOST, FrJtag, field, set_field
from fr_pads import CLK_PS, NUM_DOMAINS, ScanBench, to_int
from model.fr_scan_model import (
    CHAIN_MASK, CLEAR, CONFIG, FLAG_CAPTURE, FLAG_DISCARD, FLAG_UNLOAD_ONLY, FLUSH, LAG, MASK, PATTERN, ModelError,
    ST_COMMIT, ST_RESYNC, ST_UNCONFIGURED, STATUS, NodeConfig, compare, config_reject_reason, crc8, decode_header,
    header, normal, pack_bits, packet, trailer, unpack_words, Geometry)

# host segment
HOST_CLEAR_COUNTERS = 1 << 0
HOST_FORCE_UNCONFIGURED = 1 << 1
HOST_PENDING = 56
HOST_UNCONFIGURED = 57
HOST_RESYNC = 58

# capture segment
SETTLE = (0, 8)
WINDOW = (8, 8)
DOMAIN_EN = (40, 4)
PULSES = (44, 8)
CAP_PENDING = 61

# top segment, as SNAPSHOT reads it
TOP_SCAN_FAIL = 17
TOP_CAP_FAULT = 18
TOP_UNCONFIGURED = 19
TOP_RESYNC = 20
TOP_PENDING = 22

# the clock controllers acknowledge well inside the reset TIMEOUT of 100 cycles
MAX_ACK_DELAY = 60

# a stream that has not gone quiet this many cycles after its last word is a hang
WATCHDOG = 200000

# a pattern set that needs more recoveries than this has a tester that does not converge
MAX_RECOVERIES = 60

# chance of lost packets with resync aliases ahead of a CONFIG or a recovery's discard-unload PATTERN
RESYNC_NOISE = 0.6

# weight of corrupted compare PATTERNs among the faults of a PATTERN behind one that captures, and the
# chance that a burst's fault goes to such a PATTERN as a corrupted compare one
COMPARE_X_WEIGHT = 4
CORRUPT_CHANCE = 0.8

FAULTS = ("header_crc", "payload_crc", "length", "format", "cut", "alias", "lost_in_hunt")


@dataclass
class Item:
    """One packet of the tester's stream. loss is the pattern index whose observation is lost when this
    packet does not commit: the tester then restarts at loss - 1 behind loss - 2 with discard-unload."""
    kind: str
    words: list
    loss: int
    index: int = -1


@dataclass
class Segment:
    """Words of a burst. item is the plan item that these words carry, whole or with a fault. aliases
    holds the positions of alias headers in words, and probed marks a compare packet with a bad CRC-16
    whose unknown response bits are counted."""
    words: list
    item: Item = None
    label: str = ""
    aliases: tuple = ()
    probed: bool = False


@dataclass
class Plan:
    """A pattern set planned on a good-machine copy of the model: CONFIG, MASK, patterns and FLUSH, with
    the expected and mask fields of compare nodes filled in and failing compares planted where asked."""
    configs: list
    config: Item
    mask: Item
    patterns: list
    flush: Item
    planted: set = dataclass_field(default_factory=set)

    @property
    def items(self):
        return [self.config, self.mask] + self.patterns + [self.flush]


def quick_copy(model):
    """Deep copy of the model that shares the decompressor table and leaves the returned packets behind."""
    return copy.deepcopy(model, {id(model.table): model.table, id(model.returned): []})


def not_header(rng):
    upper = rng.getrandbits(24)
    return upper << 8 | (crc8(upper) ^ rng.randint(1, 255))


def blind_packet(rng, opcode, flags, length):
    """A packet whose payload and trailer never read as a good header, so a hunt passes over all of it."""
    payload = [not_header(rng) for _ in range(length)]
    while True:
        words = [header(opcode, flags, length)] + payload
        last = trailer(words)
        if (last & 0xFF) != crc8(last >> 8):
            return words + [last]
        if payload:
            payload[-1] = not_header(rng)
        else:
            return words + [last]


# geometry

def random_configs(rng, num_nodes, compare_mode, frame_range, chain_len=16):
    """Random CONFIG words whose frame width F falls in frame_range; some nodes bypassed, compare nodes
    mixed with normal ones when compare_mode is set. Returns None when the draw misses the range."""
    low, high = frame_range
    enabled = rng.randint(max(1, -(-low // 16)), min(num_nodes, high))
    positions = sorted(rng.sample(range(num_nodes), enabled))
    budget = rng.randint(max(low, enabled), min(high, 16 * enabled))
    widths = []
    left = budget
    for index in range(enabled):
        remaining = enabled - index - 1
        most = min(16, left - remaining)
        least = max(1, left - 16 * remaining)
        if most < least:
            return None
        widths.append(rng.randint(least, most) if remaining else left)
        left -= widths[-1]
    if left or any(not 1 <= w <= 16 for w in widths):
        return None
    configs = [NodeConfig() for _ in range(num_nodes)]
    for position, width in zip(positions, widths):
        warmup = rng.choice([0, 0, 1, 2, 3, rng.randint(0, 15)])
        shifts = rng.choice([1, 2, rng.randint(3, 12), rng.randint(12, 24)])
        codes = [code for code in range(4) if width >= 1 + 2 * (1 << code)]
        if compare_mode and codes and rng.random() < 0.7:
            # The recovery re-creates the chain contents only when a pattern loads every cell, so a
            # compare node shifts at least the chain length.
            code = rng.choice(codes)
            shifts = rng.randint(chain_len, chain_len + 8)
            configs[position] = compare(width - 2 * (1 << code), code, shifts, warmup)
        else:
            code = rng.randint(0, min(3, width.bit_length() - 1))
            configs[position] = normal(width, shifts, warmup, outputs_code=code)
    if config_reject_reason(configs) is not None:
        return None
    return configs


def frame_ranges(num_nodes):
    ranges = [(1, 31), (32, 32), (33, 127)]
    if num_nodes * 16 >= 128:
        ranges.append((128, num_nodes * 16))
    return [(low, min(high, num_nodes * 16)) for low, high in ranges if low <= num_nodes * 16]


def broken_configs(rng, configs):
    """A copy of configs that breaks one CONFIG rule."""
    broken = [copy.copy(c) for c in configs]
    enabled = [n for n, c in enumerate(broken) if c.enabled]
    disabled = [n for n, c in enumerate(broken) if not c.enabled]
    choice = rng.choice(["reserved", "width", "shifts", "outputs", "disabled", "none"])
    node = rng.choice(enabled)
    if choice == "reserved":
        broken[node].reserved = rng.randint(1, 7)
    elif choice == "width":
        broken[node].width = rng.choice([0, 17, 31])
    elif choice == "shifts":
        broken[node].shifts = 0
    elif choice == "outputs":
        broken[node] = NodeConfig(True, rng.randint(1, 3), 3, False, 0, 4)
    elif choice == "disabled" and disabled:
        broken[rng.choice(disabled)] = NodeConfig(False, rng.randint(1, 16), 0, False, 0, 0)
    else:
        broken = [NodeConfig() for _ in broken]
    if config_reject_reason(broken) is None:
        broken = [NodeConfig() for _ in broken]
    return broken


# expected values

def fill_expected(model, words, observe_from=0, fail_rng=None, rng=None):
    """Expected and mask fields of the compare slots of a PATTERN or FLUSH, from a copy of the model.

    Slots before observe_from are not observed, since the tester cannot know what the chains held before
    the first pattern of a set. Slots that can never hold a pending response get random expected and mask
    bits, which the nodes must ignore. With fail_rng one observed, known response bit is planted as a failing compare;
    returns (words, planted node or None)."""
    scratch = quick_copy(model)
    opcode, flags = words[0] >> 28, (words[0] >> 24) & 0xF
    geometry = model.geometry
    frames = LAG if opcode == FLUSH else geometry.frames
    # the copy runs with every mask field clear, so that it compares nothing
    stream = unpack_words(words[1:-1])
    for n in geometry.enabled:
        cfg = geometry.configs[n]
        if cfg.compare:
            for k in range(frames):
                at = k * geometry.frame + geometry.prefix[n] + cfg.stimulus + cfg.outputs
                stream &= ~(((1 << cfg.outputs) - 1) << at)
    blank = [words[0]] + pack_bits(stream, (len(words) - 2) * 32) + [words[-1]]
    pending = {n: list(scratch.nodes[n].pending) for n in geometry.enabled}
    out, unknown = scratch.apply_nodes(blank, True)
    out = unpack_words(out)
    unknown = unpack_words(unknown)
    candidates = []
    for n in geometry.enabled:
        cfg = geometry.configs[n]
        if not cfg.compare:
            continue
        full = (1 << cfg.outputs) - 1
        for k in range(frames):
            start = k * geometry.frame + geometry.prefix[n]
            if k < LAG:
                has_entry = pending[n][k] is not None
            else:
                made = k - LAG
                has_entry = opcode == PATTERN and cfg.warmup <= made < cfg.warmup + cfg.shifts
            response = (out >> start) & full
            known = ~(unknown >> start) & full
            if has_entry and k >= observe_from:
                expect, care = response, known
                if known:
                    candidates.append((n, start, known))
            elif has_entry or k < LAG:
                # what is pending at the start of a packet depends on the packet before it, which a
                # recovery can change, so these slots stay unobserved
                expect, care = rng.getrandbits(cfg.outputs), 0
            else:
                expect, care = rng.getrandbits(cfg.outputs), rng.getrandbits(cfg.outputs)
            at = start + cfg.stimulus
            clear = ((1 << (2 * cfg.outputs)) - 1) << at
            stream = (stream & ~clear) | (expect << at) | (care << (at + cfg.outputs))
    planted = None
    if fail_rng is not None and candidates:
        n, start, known = fail_rng.choice(candidates)
        cfg = geometry.configs[n]
        bit = fail_rng.choice([b for b in range(cfg.outputs) if known >> b & 1])
        stream ^= 1 << (start + cfg.stimulus + bit)
        planted = n
    payload = pack_bits(stream, (len(words) - 2) * 32)
    return packet(opcode, flags, payload), planted


def random_masks(rng, model):
    masks = []
    for n in model.geometry.enabled:
        mask = CHAIN_MASK
        for chain, _ in model.cores[n].x_sources:
            mask &= ~(1 << chain)
        kind = rng.random()
        if kind < 0.2:
            mask = rng.getrandbits(64)
        elif kind < 0.4:
            mask &= rng.getrandbits(64)
        masks.append(mask)
    return masks


def make_plan(model, rng, configs, patterns, compare_mode, fail_chance, allow_unload_only=True):
    scratch = quick_copy(model)
    config_words = scratch.config_packet(configs)
    scratch.feed(config_words)
    mask_words = scratch.mask_packet(random_masks(rng, scratch))
    scratch.feed(mask_words)
    plan = Plan(configs, Item("config", config_words, 0), Item("mask", mask_words, 0), [], None)
    for j in range(patterns):
        choices = [0, FLAG_CAPTURE, FLAG_CAPTURE, FLAG_CAPTURE]
        if allow_unload_only:
            choices.append(FLAG_UNLOAD_ONLY | FLAG_CAPTURE)
        flags = rng.choice(choices)
        words = scratch.random_pattern(rng, flags)
        planted = None
        if compare_mode:
            observe_from = 1 << 20 if j == 0 else (LAG if j == 1 else 0)
            fail_rng = rng if rng.random() < fail_chance else None
            words, planted = fill_expected(scratch, words, observe_from, fail_rng, rng)
        if planted is not None:
            plan.planted.add(planted)
        scratch.feed(words)
        plan.patterns.append(Item("pattern", words, j, j))
    words = scratch.flush_packet()
    if compare_mode:
        fail_rng = rng if rng.random() < fail_chance / 2 else None
        words, planted = fill_expected(scratch, words, 0, fail_rng, rng)
        if planted is not None:
            plan.planted.add(planted)
    plan.flush = Item("flush", words, patterns, patterns)
    return plan


def discard_item(plan, index, loss):
    words = plan.patterns[index].words
    fields = decode_header(words[0])
    return Item("discard", packet(PATTERN, fields.flags | FLAG_DISCARD, words[1:-1]), loss)


def recovery(plan, loss, status):
    """The tester's recovery from a lost observation at pattern index loss, given the status of the last
    returned trailer: CONFIG when it reads UNCONFIGURED, pattern loss - 2 with discard-unload, MASK, then
    patterns from loss - 1 and FLUSH."""
    items = []
    config_sent = bool(status & ST_UNCONFIGURED)
    if config_sent:
        items.append(Item("config", plan.config.words, loss))
    restart = max(0, loss - 1)
    if loss >= 2:
        items.append(discard_item(plan, loss - 2, loss))
    elif status & ST_RESYNC and not config_sent:
        items.append(discard_item(plan, 0, loss))
    items.append(Item("mask", plan.mask.words, loss))
    items += plan.patterns[restart:] + [plan.flush]
    return items


# faults

def exact_lengths(geometry):
    return {MASK: geometry.mask_words, PATTERN: geometry.pattern_words, FLUSH: geometry.flush_words}


def alias_header(rng, geometry):
    """A payload value that reads as a MASK, PATTERN or FLUSH header with a good CRC-8 and legal flags.
    Now and then its length is the one the geometry gives, so that a head in resync skips by it."""
    opcode = rng.choice([MASK, PATTERN, FLUSH])
    flags = rng.randint(0, 7) if opcode == PATTERN else 0
    exact = exact_lengths(geometry)[opcode]
    return header(opcode, flags, rng.choice([40, rng.randint(1, 300), rng.randint(300, 0xFFFF), exact]))


def hunt_starter(rng, num_nodes):
    """Words that make the head drop a header with a good CRC-8 and hunt from the next word: a format
    error or a wrong fixed length, alone or with a payload and trailer that the hunt passes over."""
    choice = rng.choice(["format", "stray", "clear_length", "status_length", "blind"])
    if choice == "format":
        return [header(rng.choice([STATUS, CLEAR, CONFIG, MASK, FLUSH]), rng.randint(1, 15), rng.randint(0, 6))]
    if choice == "stray":
        return [header(rng.choice([0, 7, 8, 11, 15]), rng.randint(0, 15), rng.randint(0, 6))]
    if choice == "clear_length":
        return [header(CLEAR, 0, rng.randint(1, 6))]
    if choice == "status_length":
        return [header(STATUS, 0, num_nodes + rng.choice([-1, 1, 2]))]
    return blind_packet(rng, rng.choice([0, 7, STATUS, CLEAR]), rng.randint(1, 15), rng.randint(0, 4))


def resync_aliases(rng, geometry, words=(), wrong_length=True):
    """Rounds of a lost MASK, PATTERN or FLUSH header, with a format error or a wrong length, and right
    behind it an alias with the length that the geometry gives. A configured head enters resync at the
    lost header, and its hunt finds the alias and skips it by that length. The alias must be the next
    word, because a hunt over a word with a bad CRC-8 leaves the head unconfigured. Each round is cut or
    filled so that the skip ends with it, and the first round is words when given. Without wrong_length
    every lost header has a format error, so that an unconfigured head drops each alias as one word and
    hunts on. Returns the words and the positions of the aliases."""
    out = []
    places = []
    for round_number in range(rng.choice([1, 2, 2, 3])):
        if round_number or not words:
            opcode = rng.choice([MASK, PATTERN, FLUSH])
            fields = decode_header(header(opcode, 0, exact_lengths(geometry)[opcode]))
            rest = []
        else:
            fields = decode_header(words[0])
            rest = list(words[1:])
        if rng.random() < 0.5 or not wrong_length:
            flags = fields.flags | 8 if fields.opcode == PATTERN else rng.randint(1, 15)
            out.append(header(fields.opcode, flags, fields.length))
        else:
            out.append(header(fields.opcode, fields.flags, fields.length + rng.choice([-1, 1, 2])))
        # mostly the short ones, because the skip costs its length in pad words
        opcode = rng.choice([MASK] * 4 + [FLUSH] * 4 + [PATTERN])
        # a discard-unload PATTERN would be forwarded instead
        flags = rng.randint(0, 3) if opcode == PATTERN else 0
        length = exact_lengths(geometry)[opcode]
        places.append(len(out))
        out.append(header(opcode, flags, length))
        skipped = rest[:length + 1]
        out += skipped + [not_header(rng) for _ in range(length + 1 - len(skipped))]
    return out, tuple(places)


def compare_slots(geometry, opcode):
    """(stream bit of the expected field, outputs) of every compare slot of a PATTERN or FLUSH."""
    frames = LAG if opcode == FLUSH else geometry.frames
    slots = []
    for n in geometry.enabled:
        cfg = geometry.configs[n]
        if cfg.compare:
            for k in range(frames):
                slots.append((k * geometry.frame + geometry.prefix[n] + cfg.stimulus, cfg.outputs))
    return slots


def apply_fault(kind, item, rng, num_nodes, configs):
    """Words that replace item's words for the fault; returns (words, extra words to send behind, words
    to send ahead, positions of alias headers in words)."""
    words = list(item.words)
    fields = decode_header(words[0])
    if kind == "alias" and fields.opcode in (MASK, PATTERN, FLUSH) and rng.random() < 0.5:
        words, places = resync_aliases(rng, Geometry(configs), words)
        return words, [], [], places
    if kind == "alias":
        # The header is lost so that a hunt starts at it or right behind it, and payload words that read
        # as MASK, PATTERN or FLUSH headers wait for the hunt.
        start = rng.choice(["header_crc", "format", "length"])
        if start == "header_crc":
            words[0] ^= 1 << rng.randrange(32)
        elif start == "format":
            flags = fields.flags | 8 if fields.opcode == PATTERN else rng.randint(1, 15)
            words[0] = header(fields.opcode, flags, fields.length)
        else:
            words[0] = header(fields.opcode, fields.flags, fields.length + rng.choice([-1, 1, 2]))
        places = sorted(rng.sample(range(1, len(words) - 1), min(len(words) - 2, rng.choice([1, 1, 2]))))
        for place in places:
            words[place] = alias_header(rng, Geometry(configs))
        return words, [], [], tuple(places)
    if kind == "lost_in_hunt":
        # a hunt is running when this header arrives with a bad CRC-8
        words[0] ^= 1 << rng.randrange(32)
        return words, [], hunt_starter(rng, num_nodes), ()
    if kind == "compare_x":
        # Every compare slot cares for every response bit, unknown ones included, and expects random
        # values, in a packet whose CRC-16 fails, so nothing of it may take effect.
        geometry = Geometry(configs)
        stream = unpack_words(words[1:-1])
        for at, outputs in compare_slots(geometry, fields.opcode):
            full = (1 << outputs) - 1
            stream = (stream & ~(((1 << (2 * outputs)) - 1) << at)) | rng.getrandbits(outputs) << at \
                | full << (at + outputs)
        words = packet(fields.opcode, fields.flags, pack_bits(stream, fields.length * 32))
        words[-1] ^= 1 << rng.randrange(16)
        return words, [], [], ()
    if kind == "header_crc":
        words[0] ^= 1 << rng.randrange(32)
        return words, [], [], ()
    if kind == "payload_crc":
        index = rng.randint(1, len(words) - 1)
        words[index] ^= 1 << (rng.randrange(32) if index < len(words) - 1 else rng.randrange(16))
        return words, [], [], ()
    if kind == "length":
        change = rng.choice([d for d in (-2, -1, 1, 2) if fields.length + d >= 0])
        words[0] = header(fields.opcode, fields.flags, fields.length + change)
        return words, [], [], ()
    if kind == "format":
        flags = fields.flags | 8 if fields.opcode == PATTERN else rng.randint(1, 15)
        words[0] = header(fields.opcode, flags, fields.length)
        return words, [], [], ()
    if kind == "rule":
        return packet(CONFIG, 0, [c.encode() for c in broken_configs(rng, configs)]), [], [], ()
    # cut short, then either nothing or a run of words that are never headers
    keep = rng.randint(1, len(words) - 2)
    fill = [] if rng.random() < 0.5 else [not_header(rng) for _ in range(rng.randint(1, len(words) - keep + 2))]
    return words[:keep], fill, [], ()


def unknown_compare(geometry, returned):
    """Whether a returned PATTERN or FLUSH holds an unknown bit in the response field of a compare slot."""
    unknown = unpack_words(returned.unknown[1:-1])
    frames = LAG if decode_header(returned.words[0]).opcode == FLUSH else geometry.frames
    for n in geometry.enabled:
        cfg = geometry.configs[n]
        for k in range(frames if cfg.compare else 0):
            if unknown >> (k * geometry.frame + geometry.prefix[n]) & ((1 << cfg.outputs) - 1):
                return True
    return False


def behind_capture(plan, item):
    """Whether a plan PATTERN follows one that captures. A recovery sends that one, or its discard-unload
    copy, right ahead of it."""
    return item.kind == "pattern" and item.index >= 1 \
        and bool(decode_header(plan.patterns[item.index - 1].words[0]).flags & FLAG_CAPTURE)


def fault_kinds(item, plan, captured=True):
    kinds = list(FAULTS)
    if item.kind == "config":
        kinds.append("rule")
    if len(item.words) < 3:
        kinds.remove("alias")
    if any(c.enabled and c.compare for c in plan.configs):
        # the chains hold unknown cells only after a capture
        behind = captured and behind_capture(plan, item)
        kinds += ["compare_x"] * (COMPARE_X_WEIGHT if behind else int(item.kind == "flush"))
    return kinds


def drop_counters(value):
    return [field(value, 8 + 8 * cause, 8) for cause in range(6)]


class Stress:
    """One seeded random stream on fr_tb."""

    def __init__(self, dut, seed, episodes):
        self.dut = dut
        self.seed = seed
        self.episodes = episodes
        self.rng = random.Random(seed * 7919 + 13)
        self.bench = ScanBench(dut, seed=seed)
        self.jtag = FrJtag(dut)
        self.log = dut._log
        self.problems = []
        self.stats = {}
        self.clean_since_fault = True
        self.capture_changed = False
        self.history = []
        self.recoveries = 0

    def count(self, name):
        self.stats[name] = self.stats.get(name, 0) + 1

    @property
    def model(self):
        return self.bench.model

    async def start(self):
        await self.bench.start()
        await self.jtag.trst()
        await self.jtag.open(1 << SEG_HOST | 1 << SEG_CAP)
        self.bench.rng = random.Random(self.seed)

    # stream
    def submit(self, words):
        return self.bench.submit(words)

    def outcome(self, segments, next_loss):
        """Feed the segments of a burst to a copy of the model and return the loss that the tester sees,
        whether a CONFIG of the plan was lost and the events to count, or False when the burst does not
        leave the head at a packet boundary.

        The tester knows each packet it sent by the trailer that comes back for it. A plan item whose own
        trailer does not return with COMMIT loses its observation, and a MASK, PATTERN or FLUSH trailer
        that returns without COMMIT drops the pending responses that the next plan item would carry."""
        scratch = quick_copy(self.model)
        loss = None
        config_lost = False
        events = []
        try:
            for index, segment in enumerate(segments):
                following = next((s.item.loss for s in segments[index:] if s.item is not None), next_loss)
                if segment.aliases:
                    returned = []
                    for position, word in enumerate(segment.words[:-1]):
                        hunting = scratch.hunting and scratch.state == "header" and scratch.configured \
                            and scratch.resync
                        returned += scratch.feed([word])
                        if position in segment.aliases and hunting and scratch.state == "skip":
                            events.append("resync skip of an alias by its length")
                else:
                    returned = scratch.feed(segment.words[:-1])
                closing = scratch.feed(segment.words[-1:])
                if segment.probed:
                    kind = f"corrupted compare {segment.item.kind}"
                    events.append(kind)
                    if not closing or closing[-1].words[0] != segment.words[0]:
                        events.append(f"{kind} dropped at the head")
                    elif unknown_compare(scratch.geometry, closing[-1]):
                        events.append(f"{kind} with an unknown response bit")
                    else:
                        events.append(f"{kind} with known response bits only")
                for entry in returned + closing:
                    discards = decode_header(entry.words[0]).opcode in (MASK, PATTERN, FLUSH)
                    if discards and not entry.status & ST_COMMIT and following is not None:
                        loss = following if loss is None else min(loss, following)
                item = segment.item
                if item is not None:
                    whole = bool(closing) and closing[-1].status & ST_COMMIT and closing[-1].words[0] == item.words[0]
                    if not whole:
                        loss = item.loss if loss is None else min(loss, item.loss)
                        config_lost |= item.kind == "config"
        except ModelError:
            self.count("fault drawn again for the model")
            return False
        if scratch.state != "header":
            return False
        return loss, config_lost, events

    def random_controllers(self):
        for d in range(NUM_DOMAINS):
            self.bench.clkctl(d).delay.value = self.rng.choice([0, 0, 1, 5, self.rng.randint(0, MAX_ACK_DELAY)])

    def insert(self, next_item, plan):
        """A STATUS, CLEAR or stray packet before next_item, or nothing; returns (words, fault, positions
        of alias headers in words)."""
        rng = self.rng
        if (next_item is plan.config or next_item.kind == "discard") and rng.random() < RESYNC_NOISE:
            # Either ends the resync that these words leave. The head holds the plan's geometry before a
            # discard-unload PATTERN, and before the first CONFIG of a set the geometry of the last one
            # taken. A recovery CONFIG is left out, because the head is unconfigured then.
            geometry = Geometry(plan.configs) if next_item.kind == "discard" else self.model.geometry
            words, places = resync_aliases(rng, geometry, wrong_length=False)
            return words, None, places
        draw = rng.random()
        if draw < 0.08:
            # every node overwrites its own word, so the payload sent is any value
            self.count("status")
            return packet(STATUS, 0, [rng.getrandbits(32) for _ in range(self.bench.num_nodes)]), None, ()
        if draw < 0.11:
            self.count("clear")
            return packet(CLEAR), None, ()
        if draw < 0.14:
            self.count("stray")
            opcode = rng.choice([0, 7, 8, 11, 15, STATUS, CLEAR])
            flags = rng.randint(1, 15) if opcode in (STATUS, CLEAR) else rng.randint(0, 15)
            return blind_packet(rng, opcode, flags, rng.randint(0, 6)), None, ()
        if draw < 0.17:
            self.count("bad status or clear")
            words = packet(STATUS, 0, [0] * self.bench.num_nodes) if rng.random() < 0.5 else packet(CLEAR)
            words[-1] ^= 1 << rng.randrange(16)
            return words, "inserted", ()
        return [], None, ()

    async def deliver(self, plan, compare_mode):
        rng = self.rng
        queue = list(plan.items)
        position = 0
        while position < len(queue):
            self.bench.gaps = rng.choice([0.0, 0.0, 0.1, 0.3, 0.6, 0.9])
            if rng.random() < 0.2:
                self.random_controllers()
            if self.clean_since_fault and rng.random() < 0.12 and self.model.state == "header" \
                    and not self.model.hunting:
                loss = await self.tap_write(queue[position], compare_mode)
                position += 1
                if loss is not None:
                    queue = self.recover(plan, loss)
                    position = 0
                continue
            burst = queue[position:position + rng.randint(1, 4)]
            after = queue[position + len(burst)] if position + len(burst) < len(queue) else None
            fault_at = rng.randrange(len(burst)) if rng.random() < 0.35 else None
            fault_kind = None
            behind = [index for index, item in enumerate(burst) if behind_capture(plan, item)]
            if fault_at is not None and self.x_captured(plan) and behind and rng.random() < CORRUPT_CHANCE:
                fault_at = rng.choice(behind)
                fault_kind = "compare_x"
            words, (loss, config_lost) = self.build_burst(plan, burst, fault_at, after.loss if after else None,
                                                          fault_kind)
            self.submit(words)
            position += len(burst)
            if loss is not None:
                self.clean_since_fault = False
                queue = self.recover(plan, loss, config_lost)
                position = 0
            else:
                self.clean_since_fault = True
            if rng.random() < 0.25:
                await self.settle()

    def recover(self, plan, loss, config_lost=False):
        """A STATUS whose returned trailer tells the head state, then the recovery that it calls for. A
        CONFIG that did not come back committed is sent again whatever the head state."""
        self.recoveries += 1
        if self.recoveries > MAX_RECOVERIES:
            raise AssertionError(f"stimulus: {self.recoveries} recoveries in one pattern set")
        probe = self.submit(packet(STATUS, 0, [0] * self.bench.num_nodes))
        if len(probe) != 1:
            raise AssertionError("stimulus: the STATUS that reads the head state after a loss is not returned")
        status = probe[0].status | (ST_UNCONFIGURED if config_lost else 0)
        queue = recovery(plan, loss, status)
        self.count("recovery with CONFIG" if status & ST_UNCONFIGURED else "recovery")
        self.history.append(f"STATUS after the loss reads status {status:02x}; recovery from pattern {loss}: "
                            f"{[(item.kind, item.index) for item in queue]}")
        return queue

    def build_burst(self, plan, burst, fault_at, next_loss, fault_kind=None):
        """Words of a burst of items with inserted packets and at most one fault, of fault_kind when given,
        and the loss that the tester sees; the fault is drawn again when it would leave the head inside a
        packet at the end of the burst."""
        rng = self.rng
        for _ in range(8):
            segments = []
            fault = None
            for index, item in enumerate(burst):
                extra, inserted_fault, extra_aliases = self.insert(item, plan)
                if inserted_fault and (fault_at is not None or fault is not None):
                    # one fault per burst
                    extra = packet(STATUS, 0, [0] * self.bench.num_nodes)
                    inserted_fault = None
                elif inserted_fault:
                    fault = "bad status or clear"
                if extra_aliases:
                    segments.append(Segment(extra, None, f"{len(extra)} words of lost packets with aliases at "
                                                         f"{extra_aliases}", extra_aliases))
                elif extra:
                    segments.append(Segment(extra, None, f"{decode_header(extra[0])}"
                                                         f"{' with a bad CRC-16' if inserted_fault else ''}"))
                if index == fault_at and fault is None:
                    kind = fault_kind or rng.choice(fault_kinds(item, plan, self.x_captured(plan)))
                    faulted, fill, ahead, aliases = apply_fault(kind, item, rng, self.bench.num_nodes,
                                                                plan.configs)
                    fault = f"{kind} on {item.kind}"
                    if ahead:
                        segments.append(Segment(ahead, None, f"{len(ahead)} words that start a hunt"))
                    if kind == "compare_x":
                        segments.append(Segment(self.opened_mask(plan), None, "MASK that opens the chains of "
                                                                              "compare nodes"))
                    segments.append(Segment(faulted, item, f"{item.kind} {item.index} with {kind}: {len(faulted)} "
                                                           f"words of {len(item.words)}", aliases,
                                            kind == "compare_x"))
                    if fill:
                        segments.append(Segment(fill, None, f"{len(fill)} fill words"))
                else:
                    segments.append(Segment(item.words, item, f"{item.kind} {item.index} "
                                                              f"{decode_header(item.words[0])}"))
            seen = self.outcome(segments, next_loss)
            if seen is not False:
                if fault is not None:
                    self.count(f"fault {fault}")
                if seen[0] is not None:
                    self.count("bursts with a loss")
                for event in seen[2]:
                    self.count(event)
                self.history += [segment.label for segment in segments]
                return [w for segment in segments for w in segment.words], seen[:2]
        # no draw kept the head at a boundary: send the burst clean
        self.count("burst sent clean")
        segments = [Segment(item.words, item, f"{item.kind} {item.index}") for item in burst]
        seen = self.outcome(segments, next_loss)
        if seen is False:
            raise AssertionError("stimulus: a clean burst leaves the model head inside a packet")
        self.history += [segment.label for segment in segments]
        return [w for item in burst for w in item.words], seen[:2]

    def x_captured(self, plan):
        """Whether a capture leaves unknown cells in a compare core. Core n sits in clock domain n mod
        NUM_DOMAINS, and a domain left out of captures keeps its cores' contents."""
        return any(plan.configs[n].compare and self.model.domain_captures[n % NUM_DOMAINS]
                   for n in range(self.bench.num_nodes))

    def opened_mask(self, plan):
        """A MASK that keeps the plan's masks for normal nodes and opens, for compare nodes, every chain or
        the X-source chains among random ones, so that a corrupted compare packet behind it meets the
        unknown cells that a capture leaves. Every recovery sends the plan's MASK again."""
        rng = self.rng
        payload = list(plan.mask.words[1:-1])
        geometry = Geometry(plan.configs)
        for rank, n in enumerate(geometry.enabled):
            if not plan.configs[n].compare:
                continue
            mask = CHAIN_MASK
            if rng.random() < 0.4:
                mask = rng.getrandbits(64)
                for chain, _ in self.model.cores[n].x_sources:
                    mask |= 1 << chain
            payload[2 * rank:2 * rank + 2] = [mask & 0xFFFF_FFFF, mask >> 32]
        return packet(MASK, 0, payload)

    async def tap_write(self, item, compare_mode):
        """A host or capture segment write shifted in while item is cut on the pads after its first words:
        PENDING reads 1 while the item is in flight, and the update is applied at the boundary behind it."""
        bench, jtag, rng, model = self.bench, self.jtag, self.rng, self.model
        words = item.words
        keep = rng.randint(1, len(words) - 1)
        bench.submit(words[:keep], model=False)
        await bench.wait_sent(timeout=WATCHDOG)
        scratch = quick_copy(model)
        scratch.feed(words[:keep])
        waiting_counters = list(scratch.counters)
        host = rng.random() < 0.5
        loss = None
        if host:
            action = HOST_CLEAR_COUNTERS if rng.random() < 0.6 else HOST_FORCE_UNCONFIGURED
            await jtag.segnet({SEG_HOST: action})
            what = "tap clear counters" if action == HOST_CLEAR_COUNTERS else "tap force unconfigured"
        else:
            value = jtag.shadow[SEG_CAP]
            new = set_field(set_field(value, *SETTLE, rng.randint(0, 6)), *WINDOW, rng.randint(0, 6))
            pulses = list(model.domain_pulses)
            domains = [int(c) for c in model.domain_captures]
            if not compare_mode and rng.random() < 0.6:
                pulses = [rng.randint(1, 4) for _ in range(NUM_DOMAINS)]
                new = set_field(new, *PULSES, sum((p - 1) << (2 * d) for d, p in enumerate(pulses)))
                if rng.random() < 0.3:
                    domains = [int(rng.random() < 0.75) for _ in range(NUM_DOMAINS)]
                    new = set_field(new, *DOMAIN_EN, sum(e << d for d, e in enumerate(domains)))
            if new == value:
                new = set_field(new, *SETTLE, (field(value, *SETTLE) + 1) % 7)
            await jtag.segnet({SEG_CAP: new})
            what = f"tap capture fields {new:014x}"
        self.count(what if host else "tap capture fields")
        await jtag.idle(24)
        top = await jtag.snapshot()
        seen = await jtag.segnet()
        pending = (field(top, TOP_PENDING, 1), field(seen[SEG_HOST], HOST_PENDING, 1),
                   field(seen[SEG_CAP], CAP_PENDING, 1))
        want = (1, 1, 0) if host else (1, 0, 1)
        label = f"TAP write in item {item.kind} after word {keep} of {len(words)}"
        self.log.info(f"{label}: {what}, {len(bench.expected)} packets returned before it")
        self.history.append(f"{label}: {what}")
        if pending != want:
            self.problems.append(f"{label}: top, host, capture PENDING read {pending}, expected {want}")
        if drop_counters(seen[SEG_HOST]) != waiting_counters:
            self.problems.append(f"{label}: drop counters {drop_counters(seen[SEG_HOST])} while the update "
                                 f"waits, model {waiting_counters}")
        bench.submit(words[keep:], model=False)
        bench.expected += model.feed(words)
        if host and action == HOST_CLEAR_COUNTERS:
            model.counters = [0] * 6
        elif host:
            model.configured = False
            # CONFIG discards the responses still pending behind item, which the next pattern carries
            loss = {"pattern": item.index + 1, "flush": None}.get(item.kind, item.loss)
            self.clean_since_fault = False
        else:
            if pulses != model.domain_pulses or domains != [int(c) for c in model.domain_captures]:
                self.capture_changed = True
            model.domain_pulses = pulses
            model.domain_captures = [bool(e) for e in domains]
        return loss

    async def settle(self, cycles=40):
        bench = self.bench
        try:
            await with_timeout(bench.quiet(cycles=cycles, timeout=WATCHDOG), 4 * WATCHDOG * CLK_PS,
                               timeout_unit="ps")
        except SimTimeoutError:
            self.log_history()
            raise AssertionError(f"hang: the stream did not go quiet within {4 * WATCHDOG} cycles, "
                                 f"{len(bench.queue)} words still on the pads") from None
        except AssertionError:
            self.log_history()
            raise

    def log_history(self):
        self.log.info("the last packets sent, oldest first:\n  " + "\n  ".join(self.history[-30:]))
        if self.problems:
            self.log.info("other problems:\n  " + "\n  ".join(self.problems))

    async def check_quiet(self, label):
        """Chains, drop counters, head state and fail status against the model with the pads quiet."""
        bench, jtag, model = self.bench, self.jtag, self.model
        await self.settle()
        bench.check_cores()
        await jtag.idle(16)
        seen = await jtag.segnet()
        top = await jtag.snapshot()
        host = seen[SEG_HOST]
        fail = any(node.fail for node in model.nodes)
        checks = [
            ("drop counters", drop_counters(host), model.counters),
            ("host UNCONFIGURED", field(host, HOST_UNCONFIGURED, 1), int(not model.configured)),
            ("host RESYNC", field(host, HOST_RESYNC, 1), int(model.resync)),
            ("host PENDING", field(host, HOST_PENDING, 1), 0),
            ("top SCAN_FAIL", field(top, TOP_SCAN_FAIL, 1), int(fail)),
            ("top HOST_UNCONFIGURED", field(top, TOP_UNCONFIGURED, 1), int(not model.configured)),
            ("top HOST_RESYNC", field(top, TOP_RESYNC, 1), int(model.resync)),
            ("top CAP_FAULT", field(top, TOP_CAP_FAULT, 1), 0),
            ("top PENDING", field(top, TOP_PENDING, 1), 0),
            ("sts_scan_fail", to_int(self.dut.sts_scan_fail), int(fail)),
        ]
        for name, got, want in checks:
            if got != want:
                self.problems.append(f"{label}: {name} reads {got}, model {want}")

    async def episode(self, number):
        rng, model, bench = self.rng, self.model, self.bench
        compare_mode = rng.random() < 0.55
        configs = None
        frame_range = rng.choice(frame_ranges(bench.num_nodes))
        while configs is None:
            configs = random_configs(rng, bench.num_nodes, compare_mode, frame_range)
        compare_mode = any(c.compare for c in configs)
        geometry = Geometry(configs)
        patterns = rng.randint(2, 6)
        self.capture_changed = False
        self.recoveries = 0
        plan = make_plan(model, rng, configs, patterns, compare_mode, fail_chance=0.15)
        self.log.info(f"episode {number}: F {geometry.frame}, N {geometry.frames}, "
                      f"{len(geometry.enabled)} nodes enabled, compare {compare_mode}, {patterns} patterns, "
                      f"planted fails in nodes {sorted(plan.planted)}")
        fails_before = {n for n, node in enumerate(model.nodes) if node.fail}
        await self.deliver(plan, compare_mode)
        self.history.append("STATUS at the end of the set")
        self.submit(packet(STATUS, 0, [0] * bench.num_nodes))
        await self.check_quiet(f"episode {number}")
        fails = {n for n, node in enumerate(model.nodes) if node.fail}
        if fails - fails_before:
            self.count("episodes with a new sticky fail")
        unplanned = fails - fails_before - plan.planted
        if unplanned and not self.capture_changed:
            raise AssertionError(f"stimulus or model: episode {number} fails nodes {sorted(unplanned)} with no "
                                 f"planted fail")
        # the next set starts from clean status now and then
        if rng.random() < 0.5:
            self.history.append("CLEAR")
            self.submit(packet(CLEAR))

    def figures(self):
        """Corrupted compare PATTERNs sent, those that reach an unknown response bit, and resync skips of
        an alias by its length."""
        return (self.stats.get("corrupted compare pattern", 0),
                self.stats.get("corrupted compare pattern with an unknown response bit", 0),
                self.stats.get("resync skip of an alias by its length", 0))

    async def run(self):
        await self.start()
        for number in range(self.episodes):
            await self.episode(number)
            assert not self.problems, f"seed {self.seed}:\n  " + "\n  ".join(self.problems[:16])
        self.bench.check_timing()
        self.log.info(f"seed {self.seed}: {len(self.bench.out)} words returned and checked; "
                      f"events {dict(sorted(self.stats.items()))}")
        corrupted, reached, skips = self.figures()
        self.log.info(f"seed {self.seed}: {reached} of {corrupted} corrupted compare PATTERNs reach an unknown "
                      f"response bit, {skips} resync skips of an alias by its length")
