"""Logic BIST transaction model, on top of the scan model.

    Prpg(seed).words(count)        PRPG payload words, word j = b[32j + 31 : 32j]
    prpg_words(seed, count)        the same as a list
    misr_step(signature, word)     one MISR update; misr(words, signature=0) over a list
    run_packets(geometry, seed, patterns, good_crc=False)
                                   the K + 2 generated packets as word lists: headers with a zero CRC-8
                                   field and zero trailers, or with good CRCs as the same packets would be
                                   sent from the pads
    refusal(model)                 None, or why a START would be refused at the decision
    run(model, seed, patterns, packets=None) -> Run
                                   the run through a ScanModel (its cores and nodes move on): the returned
                                   packets as they leave on out_data, the signature, its unknown bits and
                                   COMPLETED; packets limits how many packets are sent (ABORT)
    expected_signature(model, seed, patterns)
                                   the signature of a run on a copy of the model
    plant_stuck_term(core, chain, cell, value)
                                   the AND term of one cell's capture function stuck at value, as the core
                                   models' stuck controls do
    first_failing_pattern(good, faulty, seed, limit)
                                   smallest K whose signature differs between two models
"""
import copy
from dataclasses import dataclass, field

from model.fr_scan_model import (
    CHAINS, FLAG_CAPTURE, FLAG_DISCARD, FLAG_UNLOAD_ONLY, FLUSH, PATTERN, WORD_BITS, WORD_MASK, Core,
    ModelError, Returned, WrappedCore, crc16, packet)

SEED_BITS = 64
SEED_MASK = (1 << SEED_BITS) - 1
MAX_PATTERNS = 0xFFFF

# x^64 + x^4 + x^3 + x + 1, as the recurrence b[n + 64] = b[n] ^ b[n + 1] ^ b[n + 3] ^ b[n + 4]
PRPG_DEGREES = (64, 4, 3, 1, 0)
PRPG_TAPS = (0, 1, 3, 4)

# x^32 + x^22 + x^2 + x + 1
MISR_DEGREES = (32, 22, 2, 1, 0)
MISR_FEEDBACK = 0x0040_0007


# pattern generator

class Prpg:
    """The bit window b[32j] to b[32j + 63] before word j.

    Every tap of the next 32 bits lies inside the window (n + 4 < n + 64), so a whole word is made at once.
    """

    def __init__(self, seed):
        if not seed & SEED_MASK:
            raise ModelError("PRPG seed of zero")
        self.window = seed & SEED_MASK

    def word(self):
        window = self.window
        out = window & WORD_MASK
        new = (window ^ (window >> 1) ^ (window >> 3) ^ (window >> 4)) & WORD_MASK
        self.window = (window >> WORD_BITS) | (new << WORD_BITS)
        return out

    def words(self, count):
        return [self.word() for _ in range(count)]


def prpg_words(seed, count):
    return Prpg(seed).words(count)


def prpg_bits(seed, count):
    """Bit-serial reference of the sequence b, straight from the recurrence."""
    bits = [(seed >> i) & 1 for i in range(SEED_BITS)]
    for n in range(count - SEED_BITS):
        bits.append(bits[n] ^ bits[n + 1] ^ bits[n + 3] ^ bits[n + 4])
    return bits[:count]


# signature

def misr_step(signature, word):
    feedback = MISR_FEEDBACK if signature >> 31 & 1 else 0
    return ((signature << 1) & WORD_MASK) ^ feedback ^ (word & WORD_MASK)


def misr_unknown_step(unknown, word_unknown):
    """Bits of the MISR that depend on an unknown input bit."""
    feedback = MISR_FEEDBACK if unknown >> 31 & 1 else 0
    return ((unknown << 1) & WORD_MASK) | feedback | (word_unknown & WORD_MASK)


def misr(words, signature=0):
    for word in words:
        signature = misr_step(signature, word)
    return signature


# generated packets

def run_headers(geometry, patterns):
    """(opcode, flags, length) of the K + 2 packets of a run."""
    if not 1 <= patterns <= MAX_PATTERNS:
        raise ModelError(f"PATTERNS of {patterns}")
    length = geometry.pattern_words
    headers = [(PATTERN, FLAG_CAPTURE | FLAG_DISCARD, length)]
    headers += [(PATTERN, FLAG_CAPTURE, length)] * (patterns - 1)
    headers.append((PATTERN, FLAG_UNLOAD_ONLY, length))
    headers.append((FLUSH, 0, geometry.flush_words))
    return headers


def generated_header(opcode, flags, length):
    return (opcode & 0xF) << 28 | (flags & 0xF) << 24 | (length & 0xFFFF) << 8


def run_packets(geometry, seed, patterns, good_crc=False):
    prpg = Prpg(seed)
    packets = []
    for opcode, flags, length in run_headers(geometry, patterns):
        payload = prpg.words(length)
        if good_crc:
            packets.append(packet(opcode, flags, payload))
        else:
            packets.append([generated_header(opcode, flags, length)] + payload + [0])
    return packets


# runs

def refusal(model):
    if not model.configured:
        return "unconfigured"
    if any(model.geometry.configs[n].compare for n in model.geometry.enabled):
        return "compare"
    return None


@dataclass
class Run:
    returned: list = field(default_factory=list)
    signature: int = 0
    unknown: int = 0
    completed: int = 0
    payload_words: int = 0

    @property
    def words(self):
        return [word for returned in self.returned for word in returned.words]


def run(model, seed, patterns, packets=None):
    """A granted run of K patterns through model, which must be at the quiet point of the decision.

    The head takes the CRCs of generated packets as good, so each goes through the model with good CRCs
    and comes back with the generated header and a trailer rebuilt over it.
    """
    reason = refusal(model)
    if reason:
        raise ModelError(f"START refused at the decision: {reason}")
    if model.state != "header":
        raise ModelError("run granted inside a packet")
    result = Run()
    sent = run_packets(model.geometry, seed, patterns, good_crc=True)
    if packets is not None:
        sent = sent[:packets]
    for words in sent:
        back = model.feed(words)
        if len(back) != 1:
            raise ModelError(f"generated packet {words[0]:08x} not returned by the model")
        back = back[0]
        head = words[0] & ~0xFF
        payload = back.words[1:-1]
        body = [head] + payload
        trailer = (back.status & 0xFFFF) << 16 | crc16(body)
        unknown = back.unknown[1:-1]
        result.returned.append(Returned(body + [trailer], [0] + unknown + [0xFFFF if any(unknown) else 0],
                                        back.status))
        for word, word_unknown in zip(payload, unknown):
            result.unknown = misr_unknown_step(result.unknown, word_unknown)
            result.signature = misr_step(result.signature, word)
        result.payload_words += len(payload)
        if words[0] >> 28 == PATTERN and (words[0] >> 24) & FLAG_CAPTURE:
            result.completed += 1
    return result


def expected_signature(model, seed, patterns):
    outcome = run(copy.deepcopy(model), seed, patterns)
    if outcome.unknown:
        raise ModelError(f"signature bits {outcome.unknown:08x} depend on unknown responses")
    return outcome.signature


# capture-function fault

class _StuckTerm:
    stuck = None

    def _next_state(self):
        cells, unknown = super()._next_state()
        if self.stuck is None:
            return cells, unknown
        chain, cell, value = self.stuck
        length = self.length
        a, ax = self.cells[cell] >> chain & 1, self.unknown[cell] >> chain & 1
        b = self.cells[(cell + 1) % length] >> ((chain + 1) % CHAINS) & 1
        bx = self.unknown[(cell + 1) % length] >> ((chain + 1) % CHAINS) & 1
        bit = a ^ b ^ (value & 1) ^ (self.constants[cell] >> chain & 1)
        cells[cell] = (cells[cell] & ~(1 << chain)) | bit << chain
        unknown[cell] = (unknown[cell] & ~(1 << chain)) | (ax | bx) << chain
        return cells, unknown


class StuckCore(_StuckTerm, Core):
    pass


class StuckWrappedCore(_StuckTerm, WrappedCore):
    pass


def plant_stuck_term(core, chain, cell, value):
    """Stick the AND term of cell cell of chain chain at value; value None takes the fault out."""
    if not isinstance(core, _StuckTerm):
        core.__class__ = StuckWrappedCore if isinstance(core, WrappedCore) else StuckCore
    core.stuck = None if value is None else (chain, cell, value & 1)
    return core


def first_failing_pattern(good, faulty, seed, limit):
    """Smallest K up to limit whose run signature differs between the two models, or None."""
    for patterns in range(1, limit + 1):
        if expected_signature(good, seed, patterns) != expected_signature(faulty, seed, patterns):
            return patterns
    return None
