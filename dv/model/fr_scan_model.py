# Scan delivery transaction model
import random
import re
from collections import deque
from dataclasses import dataclass
from pathlib import Path

import numpy as np

_gf2 = None


def gf2():
    """GF(2) from galois, built on first use: the import and the field take about 3 s, which every
    simulator process that never solves a seed would pay."""
    global _gf2
    if _gf2 is None:
        import galois

        _gf2 = galois.GF(2)
    return _gf2


def __getattr__(name):
    if name == "GF2":
        return gf2()
    raise AttributeError(f"module {__name__!r} has no attribute {name!r}")
ROOT = Path(__file__).resolve().parents[2]

WORD_BITS = 32
WORD_MASK = 0xFFFF_FFFF
CHAINS = 64
CHAIN_MASK = (1 << CHAINS) - 1
RING_BITS = 48
RING_MASK = (1 << RING_BITS) - 1
INJECTORS = 8
LAG = 2
SHIFT_SPACING = 4
PACE_BITS = 128
MAX_SLOT = 16
PATTERN_SATURATE = 4095

# opcodes
CONFIG = 1
MASK = 2
PATTERN = 3
FLUSH = 4
STATUS = 5
CLEAR = 6
OPCODES = (CONFIG, MASK, PATTERN, FLUSH, STATUS, CLEAR)

# PATTERN flags
FLAG_CAPTURE = 1
FLAG_UNLOAD_ONLY = 2
FLAG_DISCARD = 4

# trailer status bits
ST_COMMIT = 1 << 0
ST_CRC_ERR = 1 << 1
ST_DROPPED = 1 << 2
ST_RESYNC = 1 << 3
ST_UNCONFIGURED = 1 << 4
ST_CAP_FAULT = 1 << 5

# wrapper modes, the MODE field of a CONFIG word
FUNCTIONAL = 0
INWARD = 1
OUTWARD = 2
SAFE = 3
MODE_FIELD = 3 << 1

# drop counters
DROP_HDR_CRC = 0
DROP_LENGTH = 1
DROP_PAYLOAD_CRC = 2
DROP_CFG_REJECT = 3
DROP_UNCONFIGURED = 4
DROP_RESYNC = 5
DROP_CAUSES = 6
DROP_SATURATE = 255


class ModelError(Exception):
    pass


# CRCs

def crc8(value24):
    crc = 0xFF
    for bit in range(23, -1, -1):
        feedback = ((crc >> 7) & 1) ^ ((value24 >> bit) & 1)
        crc = (crc << 1) & 0xFF
        if feedback:
            crc ^= 0x07
    return crc


def _crc16_byte_table():
    table = []
    for byte in range(256):
        crc = byte << 8
        for _ in range(8):
            crc = ((crc << 1) ^ 0x1021 if crc & 0x8000 else crc << 1) & 0xFFFF
        table.append(crc)
    return table


CRC16_TABLE = _crc16_byte_table()


# a byte at a time, most significant byte of each word first
def crc16(words, crc=0xFFFF):
    for word in words:
        for shift in (24, 16, 8, 0):
            crc = ((crc << 8) & 0xFFFF) ^ CRC16_TABLE[((crc >> 8) ^ (word >> shift)) & 0xFF]
    return crc


# header and trailer

def header(opcode, flags, length):
    value24 = ((opcode & 0xF) << 20) | ((flags & 0xF) << 16) | (length & 0xFFFF)
    return (value24 << 8) | crc8(value24)


@dataclass
class Header:
    opcode: int
    flags: int
    length: int
    crc_ok: bool


def decode_header(word):
    value24 = word >> 8
    return Header(opcode=(word >> 28) & 0xF, flags=(word >> 24) & 0xF, length=(word >> 8) & 0xFFFF,
                  crc_ok=crc8(value24) == (word & 0xFF))


def trailer(words, status=0):
    return ((status & 0xFFFF) << 16) | crc16(words)


def packet(opcode, flags=0, payload=()):
    words = [header(opcode, flags, len(payload))] + [w & WORD_MASK for w in payload]
    return words + [trailer(words)]


# CONFIG words and geometry

@dataclass
class NodeConfig:
    enabled: bool = False
    width: int = 0
    outputs_code: int = 0
    compare: bool = False
    warmup: int = 0
    shifts: int = 0
    # any non-zero value sets the reserved bit
    reserved: int = 0
    mode: int = FUNCTIONAL

    @property
    def outputs(self):
        return 1 << self.outputs_code

    @property
    def stimulus(self):
        return self.width - 2 * self.outputs if self.compare else self.width

    def encode(self):
        return ((1 if self.enabled else 0) | (self.mode & 3) << 1 | (1 if self.reserved else 0) << 3
                | (self.width & 0x1F) << 4 | (self.outputs_code & 3) << 9 | (1 if self.compare else 0) << 11
                | (self.warmup & 0xF) << 12 | (self.shifts & 0xFFFF) << 16)

    @classmethod
    def decode(cls, word):
        return cls(enabled=bool(word & 1), mode=(word >> 1) & 3, reserved=(word >> 3) & 1,
                   width=(word >> 4) & 0x1F, outputs_code=(word >> 9) & 3, compare=bool((word >> 11) & 1),
                   warmup=(word >> 12) & 0xF, shifts=(word >> 16) & 0xFFFF)


def normal(width, shifts, warmup=0, outputs_code=None, mode=FUNCTIONAL):
    if outputs_code is None:
        outputs_code = min(3, max(0, width.bit_length() - 1))
    return NodeConfig(True, width, outputs_code, False, warmup, shifts, mode=mode)


def compare(stimulus, outputs_code, shifts, warmup=0, mode=FUNCTIONAL):
    return NodeConfig(True, stimulus + 2 * (1 << outputs_code), outputs_code, True, warmup, shifts, mode=mode)


def disabled(mode=FUNCTIONAL):
    return NodeConfig(mode=mode)


DISABLED = NodeConfig()


class Geometry:
    def __init__(self, configs):
        self.configs = list(configs)
        self.frame = 0
        self.prefix = []
        self.rank = []
        self.enabled = []
        for index, cfg in enumerate(self.configs):
            self.prefix.append(self.frame)
            self.rank.append(len(self.enabled))
            if cfg.enabled:
                self.enabled.append(index)
                self.frame += cfg.width
        self.frames = max((self.configs[n].warmup + self.configs[n].shifts for n in self.enabled), default=0)

    @property
    def pattern_words(self):
        return -(-self.frames * self.frame // WORD_BITS)

    @property
    def flush_words(self):
        return -(-LAG * self.frame // WORD_BITS)

    @property
    def mask_words(self):
        return 2 * len(self.enabled)

    @property
    def ring_frame_words(self):
        return -(-self.frame // WORD_BITS)

    @property
    def stride(self):
        """Ring stride S: the frame itself from 128 bits up, else its frame rounded up to words."""
        return self.frame if self.frame >= PACE_BITS else WORD_BITS * self.ring_frame_words

    def payload_bits(self):
        # bits the nodes consume from one PATTERN
        return sum((self.configs[n].warmup + self.configs[n].shifts) * self.configs[n].width for n in self.enabled)


def config_reject_reason(configs, has_compare=True):
    """Return None for a good CONFIG, else the first broken rule."""
    for cfg in configs:
        if cfg.reserved:
            return "reserved"
        if not cfg.enabled:
            if cfg.encode() & ~MODE_FIELD:
                return "disabled not zero"
            continue
        if cfg.width == 0 or cfg.width > MAX_SLOT or cfg.shifts == 0:
            return "width or shifts"
        if cfg.compare:
            if not has_compare:
                return "no compare build"
            if cfg.width < 1 + 2 * cfg.outputs:
                return "compare width"
        elif cfg.outputs > cfg.width:
            return "outputs above width"
    geometry = Geometry(configs)
    if not geometry.enabled:
        return "none enabled"
    if geometry.pattern_words > 0xFFFF:
        return "pattern length"
    return None


# ring-side CONFIG

def ring_config_common(geometry):
    """Common word: N, then the stride as words and bits."""
    stride = geometry.stride
    return ((geometry.frames & 0x1FFFF) | ((stride >> 5) & 0x1F) << 17 | (stride & 31) << 22)


def ring_config_geometry(geometry, node):
    """Geometry word of one node position: span P + C, prefix as words and bits, rank; zero when disabled."""
    cfg = geometry.configs[node]
    if not cfg.enabled:
        return 0
    prefix = geometry.prefix[node]
    return (((cfg.warmup + cfg.shifts) & 0x1FFFF) | ((prefix >> 5) & 0x1F) << 17 | (prefix & 31) << 22
            | (geometry.rank[node] & 0x1F) << 27)


def ring_config_payload(configs):
    """Payload of a CONFIG as the head forwards it: the common word, then per node its CONFIG and geometry words."""
    geometry = Geometry(configs)
    words = [ring_config_common(geometry)]
    for node, cfg in enumerate(geometry.configs):
        words += [cfg.encode(), ring_config_geometry(geometry, node)]
    return words


def ring_config_words(words):
    """A pad CONFIG packet on the ring: the pad header and trailer around the ring-side payload."""
    configs = [NodeConfig.decode(w) for w in words[1:-1]]
    return [words[0]] + ring_config_payload(configs) + [words[-1]]


def pad_config_payload(ring_payload):
    """What the tail returns from a ring-side CONFIG payload: the CONFIG words alone."""
    return list(ring_payload[1::2])


# bit streams

def pack_bits(bits, nbits):
    """Pack an int bit stream of nbits into words, bit b at bit b mod 32 of word b // 32."""
    return [(bits >> (WORD_BITS * i)) & WORD_MASK for i in range(-(-nbits // WORD_BITS))]


def unpack_words(words):
    bits = 0
    for i, word in enumerate(words):
        bits |= (word & WORD_MASK) << (WORD_BITS * i)
    return bits


def field(bits, start, width):
    return (bits >> start) & ((1 << width) - 1)


def ring_words(words, geometry, frames):
    """Payload words of a PATTERN or FLUSH of frames frames as the head repacks them onto the ring."""
    if geometry.frame >= PACE_BITS:
        return list(words)
    stream = unpack_words(words)
    per_frame = geometry.ring_frame_words
    out = []
    for k in range(frames):
        frame_bits = field(stream, k * geometry.frame, geometry.frame)
        out += pack_bits(frame_bits, per_frame * WORD_BITS)
    return out


def unring_words(ring, geometry, length):
    """Inverse of ring_words: pack ring frames back into a continuous payload of length words."""
    if geometry.frame >= PACE_BITS:
        return list(ring)
    per_frame = geometry.ring_frame_words
    stream = 0
    for k in range(len(ring) // per_frame):
        frame_bits = unpack_words(ring[k * per_frame:(k + 1) * per_frame]) & ((1 << geometry.frame) - 1)
        stream |= frame_bits << (k * geometry.frame)
    return pack_bits(stream, length * WORD_BITS)[:length]


# decompressor

def _table_value(text, name):
    match = re.search(name + r"\s*=\s*\d+'h([0-9a-fA-F_]+)", text)
    if not match:
        raise ModelError(f"{name} missing from the decompressor table")
    return int(match.group(1).replace("_", ""), 16)


class DecompressorTable:
    def __init__(self, path=ROOT / "rtl/include/fr_dcmp_table.vh"):
        text = Path(path).read_text()
        self.feedback = _table_value(text, "FR_DCMP_FEEDBACK")
        sites = _table_value(text, "FR_DCMP_INJ_SITES")
        taps = _table_value(text, "FR_DCMP_PS_TAPS")
        self.sites = [(sites >> (6 * j)) & 0x3F for j in range(INJECTORS)]
        self.taps = [[(taps >> (18 * c + 6 * t)) & 0x3F for t in range(3)] for c in range(CHAINS)]
        for site in self.sites + [t for chain in self.taps for t in chain]:
            if site >= RING_BITS:
                raise ModelError("ring bit index beyond the ring")
        # phase shifter lookup, one table per state byte
        self.ps_table = []
        for byte in range(RING_BITS // 8):
            table = [0] * 256
            for value in range(256):
                out = 0
                for c in range(CHAINS):
                    parity = 0
                    for tap in self.taps[c]:
                        if tap // 8 == byte:
                            parity ^= (value >> (tap % 8)) & 1
                    out |= parity << c
                table[value] = out
            self.ps_table.append(table)
        self.inject_table = []
        for value in range(256):
            out = 0
            for j in range(INJECTORS):
                if (value >> j) & 1:
                    out ^= 1 << self.sites[j]
            self.inject_table.append(out)

    def step(self, state, inputs):
        top = (state >> (RING_BITS - 1)) & 1
        nxt = ((state << 1) & RING_MASK) | top
        if top:
            nxt ^= self.feedback & ~1 & RING_MASK
        return nxt ^ self.inject_table[inputs & 0xFF]

    def phase_shift(self, state):
        out = 0
        for byte in range(RING_BITS // 8):
            out ^= self.ps_table[byte][(state >> (8 * byte)) & 0xFF]
        return out

    def step_reference(self, state, inputs):
        """Bit-by-bit step exactly as worded, used to check step()."""
        s = [(state >> i) & 1 for i in range(RING_BITS)]
        n = [0] * RING_BITS
        n[0] = s[RING_BITS - 1]
        for i in range(1, RING_BITS):
            n[i] = s[i - 1] ^ (((self.feedback >> i) & 1) & s[RING_BITS - 1])
        for j in range(INJECTORS):
            n[self.sites[j]] ^= (inputs >> j) & 1
        return sum(bit << i for i, bit in enumerate(n))

    def phase_shift_reference(self, state):
        out = 0
        for c in range(CHAINS):
            bit = 0
            for tap in self.taps[c]:
                bit ^= (state >> tap) & 1
            out |= bit << c
        return out

    def slot(self, state, bits, stimulus):
        """Steps of one slot with stimulus bits; returns the new state."""
        state = self.step(state, bits & 0xFF if stimulus >= 8 else bits & ((1 << stimulus) - 1))
        if stimulus > 8:
            state = self.step(state, (bits >> 8) & ((1 << (stimulus - 8)) - 1))
        return state

    def slot_symbolic(self, state, first_var, stimulus):
        """Symbolic slot: state is a list of variable bitmasks per ring bit."""
        steps = [range(0, min(stimulus, 8))]
        if stimulus > 8:
            steps.append(range(8, stimulus))
        for inputs in steps:
            top = state[RING_BITS - 1]
            nxt = [top] + [state[i - 1] ^ (top if (self.feedback >> i) & 1 else 0) for i in range(1, RING_BITS)]
            for t in inputs:
                nxt[self.sites[t - inputs.start]] ^= 1 << (first_var + t)
            state = nxt
        return state

    def phase_shift_symbolic(self, state):
        return [state[a] ^ state[b] ^ state[c] for a, b, c in self.taps]


_TABLE = None


def dcmp_table():
    global _TABLE
    if _TABLE is None:
        _TABLE = DecompressorTable()
    return _TABLE


# compactor

def compact(scan_out, mask, outputs):
    x = scan_out & mask
    folded = 0
    for byte in range(8):
        folded ^= (x >> (8 * byte)) & 0xFF
    width = 8
    while width > outputs:
        width //= 2
        folded = (folded ^ (folded >> width)) & ((1 << width) - 1)
    return folded


def compact_unknown(unknown, mask, outputs):
    """Response bits that depend on an unknown chain bit."""
    x = unknown & mask
    seen = 0
    for c in range(CHAINS):
        if (x >> c) & 1:
            seen |= 1 << (c % outputs)
    return seen


def compactor_matrix(mask, outputs):
    """GF(2) matrix of the compactor, outputs x 64."""
    rows = np.zeros((outputs, CHAINS), dtype=np.uint8)
    for c in range(CHAINS):
        if (mask >> c) & 1:
            rows[(c % 8) % outputs, c] = 1
    return gf2()(rows)


# cores

def capture_constant(core, chain, cell):
    return 1 if (core * 13 + chain * 7 + cell * 3) % 5 < 2 else 0


def x_cells(core, length):
    return [((core * 5 + 9) % CHAINS, (core * 3 + 2) % length),
            ((core * 5 + 41) % CHAINS, (core * 3 + 7) % length)]


def _rotate_down(word, amount):
    """Bit c of the result is bit (c + amount) mod 64 of word."""
    amount %= CHAINS
    return ((word >> amount) | (word << (CHAINS - amount))) & CHAIN_MASK


class Core:
    """Mirror of fr_core_model. Cells are stored per position: cells[i] bit c is cell i of chain c."""

    def __init__(self, index, length):
        self.index = index
        self.length = length
        self.cells = [0] * length
        self.unknown = [CHAIN_MASK] * length
        self.constants = []
        for i in range(length):
            self.constants.append(sum(capture_constant(index, c, i) << c for c in range(CHAINS)))
        self.x_sources = x_cells(index, length)
        self.shifts = 0
        self.defects = []

    def load(self, contents):
        """Set every cell from a flat value, bit c * length + i for cell i of chain c."""
        self.cells = [0] * self.length
        for c in range(CHAINS):
            chain = (contents >> (c * self.length)) & ((1 << self.length) - 1)
            for i in range(self.length):
                self.cells[i] |= ((chain >> i) & 1) << c
        self.unknown = [0] * self.length
        self.shifts = 0

    def flat(self):
        value = 0
        unknown = 0
        for c in range(CHAINS):
            for i in range(self.length):
                value |= ((self.cells[i] >> c) & 1) << (c * self.length + i)
                unknown |= ((self.unknown[i] >> c) & 1) << (c * self.length + i)
        return value, unknown

    def scan_out(self):
        return self.cells[-1], self.unknown[-1]

    def shift(self, scan_in, scan_in_unknown=0):
        out = self.cells[-1], self.unknown[-1]
        self.shifts += 1
        self.cells = [scan_in & CHAIN_MASK] + self.cells[:-1]
        self.unknown = [scan_in_unknown & CHAIN_MASK] + self.unknown[:-1]
        return out

    def capture(self):
        self._take(*self._next_state())

    def _next_state(self):
        length = self.length
        cells, unknown = self.cells, self.unknown
        new_cells, new_unknown = [], []
        for i in range(length):
            a, ax = cells[i], unknown[i]
            b = _rotate_down(cells[(i + 1) % length], 1)
            bx = _rotate_down(unknown[(i + 1) % length], 1)
            product, product_x = _and(cells[(i + 3) % length], unknown[(i + 3) % length], 5, cells[i], unknown[i], 17)
            new_cells.append((a ^ b ^ product ^ self.constants[i]) & CHAIN_MASK)
            new_unknown.append((ax | bx | product_x) & CHAIN_MASK)
        return new_cells, new_unknown

    def _take(self, new_cells, new_unknown):
        for chain, cell in self.defects:
            new_cells[cell] ^= 1 << chain
        for chain, cell in self.x_sources:
            new_unknown[cell] |= 1 << chain
        self.cells, self.unknown = new_cells, new_unknown


def _and(first, first_x, first_turn, second, second_x, second_turn):
    """AND of two rotated cell words with its unknown bits: unknown when either side is unknown and the
    other is not a known 0."""
    d, dx = _rotate_down(first, first_turn), _rotate_down(first_x, first_turn)
    e, ex = _rotate_down(second, second_turn), _rotate_down(second_x, second_turn)
    return d & e, (dx & (e | ex)) | (ex & (d | dx))


def _ones(count):
    return (1 << count) - 1


class WrappedCore(Core):
    """Mirror of fr_wcore_model behind its fr_wrap.

    Wrapper cell k sits in segment k mod 64 at depth k div 64, inputs first, and segment c is the front of
    chain c. segment[d] bit c is the cell at depth d of segment c. Wrapper cells have no reset, so they start
    unknown.
    """

    def __init__(self, index, length, num_in, num_out, safe_in=0, safe_out=0):
        super().__init__(index, length)
        self.x_sources = []
        self.num_in = num_in
        self.num_out = num_out
        self.safe_in = safe_in & _ones(num_in)
        self.safe_out = safe_out & _ones(num_out)
        self.cell_count = num_in + num_out
        self.depth = -(-self.cell_count // CHAINS)
        self.present = [sum(1 << c for c in range(CHAINS) if d * CHAINS + c < self.cell_count)
                        for d in range(self.depth)]
        self.segment = [0] * self.depth
        self.segment_unknown = list(self.present)

    # layout
    def segment_length(self, chain):
        return sum((word >> chain) & 1 for word in self.present)

    def chain_length(self, chain):
        return self.segment_length(chain) + self.length

    def wrapper_position(self, cell):
        """(chain, position) of wrapper cell k on its wrapped chain, position 0 nearest the scan input."""
        return cell % CHAINS, cell // CHAINS

    def core_position(self, chain, cell):
        return chain, self.segment_length(chain) + cell

    def chain_cell(self, chain, position):
        """(value, unknown) of a cell by its wrapped chain position."""
        length = self.segment_length(chain)
        if position < length:
            return (self.segment[position] >> chain) & 1, (self.segment_unknown[position] >> chain) & 1
        return (self.cells[position - length] >> chain) & 1, (self.unknown[position - length] >> chain) & 1

    def load(self, contents):
        super().load(contents)
        self.segment = [0] * self.depth
        self.segment_unknown = list(self.present)

    # wrapper cells as one value, bit k for cell k
    def wrapper_cells(self):
        value = unknown = 0
        for d in range(self.depth):
            value |= self.segment[d] << (CHAINS * d)
            unknown |= self.segment_unknown[d] << (CHAINS * d)
        return value, unknown

    def set_wrapper_cells(self, value, unknown=0):
        self.segment = [(value >> (CHAINS * d)) & self.present[d] for d in range(self.depth)]
        self.segment_unknown = [(unknown >> (CHAINS * d)) & self.present[d] for d in range(self.depth)]

    def input_cells(self):
        value, unknown = self.wrapper_cells()
        return value & _ones(self.num_in), unknown & _ones(self.num_in)

    def output_cells(self):
        value, unknown = self.wrapper_cells()
        return (value >> self.num_in) & _ones(self.num_out), (unknown >> self.num_in) & _ones(self.num_out)

    # scan
    def shift(self, scan_in, scan_in_unknown=0):
        if not self.depth:
            return super().shift(scan_in, scan_in_unknown)
        last = self.present[-1]
        if self.depth > 1:
            into = (self.segment[-1] & last) | (self.segment[-2] & ~last)
            into_x = (self.segment_unknown[-1] & last) | (self.segment_unknown[-2] & ~last)
        else:
            into = (self.segment[0] & last) | (scan_in & ~last)
            into_x = (self.segment_unknown[0] & last) | (scan_in_unknown & ~last)
        self.segment = [scan_in & self.present[0]] + [self.segment[d - 1] & self.present[d]
                                                      for d in range(1, self.depth)]
        self.segment_unknown = [scan_in_unknown & self.present[0]] + [
            self.segment_unknown[d - 1] & self.present[d] for d in range(1, self.depth)]
        return super().shift(into & CHAIN_MASK, into_x & CHAIN_MASK)

    # functional ports; output j = 64g + c and input j = 64g + c belong to chain c
    def core_out(self):
        length = self.length
        value = unknown = 0
        for g in range(-(-self.num_out // CHAINS)):
            first = (5 * g + 1) % length
            second = (5 * g + 8) % length
            third = (5 * g + 13) % length
            product, product_x = _and(self.cells[second], self.unknown[second], 7,
                                      self.cells[third], self.unknown[third], 29)
            value |= (self.cells[first] ^ product) << (CHAINS * g)
            unknown |= (self.unknown[first] | product_x) << (CHAINS * g)
        return value & _ones(self.num_out), unknown & _ones(self.num_out)

    def core_in(self, mode, fabric_in=0, fabric_unknown=0):
        if mode == FUNCTIONAL:
            return fabric_in & _ones(self.num_in), fabric_unknown & _ones(self.num_in)
        if mode == INWARD:
            return self.input_cells()
        return self.safe_in, 0

    def fabric_out(self, mode):
        if mode == FUNCTIONAL:
            return self.core_out()
        if mode == OUTWARD:
            return self.output_cells()
        return self.safe_out, 0

    def capture(self, mode=FUNCTIONAL, fabric_in=0, fabric_unknown=0):
        """One clock edge with the scan enable low: the core's function, and the wrapper cells that the mode
        makes capture."""
        core_in, core_in_x = self.core_in(mode, fabric_in, fabric_unknown)
        core_out, core_out_x = self.core_out()
        new_cells, new_unknown = self._next_state()
        for g in range(-(-self.num_in // CHAINS)):
            position = (3 * g + 4) % self.length
            new_cells[position] ^= (core_in >> (CHAINS * g)) & CHAIN_MASK
            new_unknown[position] |= (core_in_x >> (CHAINS * g)) & CHAIN_MASK
        self._take(new_cells, new_unknown)
        value, unknown = self.wrapper_cells()
        if mode == INWARD:
            keep = _ones(self.num_in)
            value = (value & keep) | core_out << self.num_in
            unknown = (unknown & keep) | core_out_x << self.num_in
        elif mode == OUTWARD:
            keep = ~_ones(self.num_in)
            value = (value & keep) | (fabric_in & _ones(self.num_in))
            unknown = (unknown & keep) | (fabric_unknown & _ones(self.num_in))
        self.set_wrapper_cells(value, unknown)


# fabric

STUCK_0 = 1
STUCK_1 = 2
BRIDGE_AND = 3
BRIDGE_OR = 4


@dataclass
class WireFault:
    kind: int
    wire: int
    other: int = 0


class CrossWires:
    """Fabric between two wrapped cores: output j of core a drives input j of core b (wires 0 up), and
    output j of core b drives input j of core a (wires from a's output count up). faults lists one entry
    per capture sequence, in order, and no fault applies after the list. An entry is None, a WireFault or
    a tuple of WireFaults on different wires, applied in that order. tied holds the fixed fabric inputs
    of other wrapped cores."""

    def __init__(self, a, b, a_to_b, b_to_a, tied=None):
        self.a = a
        self.b = b
        self.a_to_b = a_to_b
        self.b_to_a = b_to_a
        self.wires = a_to_b + b_to_a
        self.tied = dict(tied or {})
        self.faults = []
        self.sequence = 0

    def fault(self):
        return self.faults[self.sequence] if self.sequence < len(self.faults) else None

    def inputs(self, outputs):
        """outputs: {core: (value, unknown)} of the fabric outputs; returns the fabric inputs the same way."""
        (a_value, a_x), (b_value, b_x) = outputs[self.a], outputs[self.b]
        value = (a_value & _ones(self.a_to_b)) | (b_value & _ones(self.b_to_a)) << self.a_to_b
        unknown = (a_x & _ones(self.a_to_b)) | (b_x & _ones(self.b_to_a)) << self.a_to_b
        entry = self.fault()
        for fault in entry if isinstance(entry, tuple) else (entry,):
            value, unknown = apply_fault(fault, value, unknown)
        inputs = {node: (value, 0) for node, value in self.tied.items()}
        inputs[self.b] = (value & _ones(self.a_to_b), unknown & _ones(self.a_to_b))
        inputs[self.a] = (value >> self.a_to_b, unknown >> self.a_to_b)
        return inputs


def apply_fault(fault, value, unknown):
    if fault is None:
        return value, unknown
    w, o = fault.wire, fault.other
    if fault.kind in (STUCK_0, STUCK_1):
        bit = 1 if fault.kind == STUCK_1 else 0
        return (value & ~(1 << w)) | bit << w, unknown & ~(1 << w)
    first, second = (value >> w) & 1, (value >> o) & 1
    first_x, second_x = (unknown >> w) & 1, (unknown >> o) & 1
    if fault.kind == BRIDGE_AND:
        bit = first & second
        bit_x = (first_x & (second | second_x)) | (second_x & (first | first_x))
    else:
        bit = first | second
        bit_x = (first_x & (second_x | (second ^ 1))) | (second_x & (first_x | (first ^ 1)))
    value = (value & ~(1 << w) & ~(1 << o)) | bit << w | bit << o
    unknown = (unknown & ~(1 << w) & ~(1 << o)) | bit_x << w | bit_x << o
    return value, unknown


# nodes

@dataclass
class Entry:
    response: int
    unknown: int
    pattern: int
    shift: int


class Node:
    def __init__(self, index):
        self.index = index
        self.config = DISABLED
        self.prefix = 0
        self.rank = 0
        self.mask = CHAIN_MASK
        self.pending = deque([None] * LAG)
        self.fail = False
        self.fail_pattern = 0
        self.fail_shift = 0
        self.pattern_count = 0

    def status_word(self):
        if not self.fail:
            return 0
        return (1 << 31) | (self.fail_pattern & 0xFFF) << 16 | (self.fail_shift & 0xFFFF)

    def drop_pending(self):
        self.pending = deque([None] * LAG)


@dataclass
class Returned:
    words: list
    unknown: list
    status: int


class ScanModel:
    """The head rules, the node ring, the cores and the tail, one packet at a time."""

    def __init__(self, num_nodes=16, chain_len=16, num_domains=4, has_compare=True):
        self.num_nodes = num_nodes
        self.chain_len = chain_len
        self.num_domains = num_domains
        self.has_compare = has_compare
        self.table = dcmp_table()
        self.nodes = [Node(n) for n in range(num_nodes)]
        self.cores = [Core(n, chain_len) for n in range(num_nodes)]
        self.domain_pulses = [1] * num_domains
        self.domain_captures = [True] * num_domains
        self.fabric = None
        self.reset()

    # host state
    def reset(self):
        self.configured = False
        self.resync = False
        self.counters = [0] * DROP_CAUSES
        self.dropped_since = False
        self.cap_fault_since = False
        self.geometry = Geometry([DISABLED] * self.num_nodes)
        self.state = "header"
        # The pads can be inside a packet when rst_n rises, so the head leaves reset hunting, with the
        # hunt's header CRC drop taken as already counted.
        self.hunting = True
        self.hunt_crc_counted = True
        self.skip = 0
        self.current = None
        for node in self.nodes:
            node.__init__(node.index)
        self.returned = []

    def count_drop(self, cause):
        if self.counters[cause] < DROP_SATURATE:
            self.counters[cause] += 1
            self.dropped_since = True

    def note_cap_fault(self):
        self.cap_fault_since = True

    # pad stream
    def feed(self, words):
        """Take words from the pad deserializer; return the packets completed at the tail."""
        start = len(self.returned)
        for word in words:
            self._word(word & WORD_MASK)
        return self.returned[start:]

    def _word(self, word):
        if self.state == "skip":
            self.skip -= 1
            if self.skip == 0:
                self.state = "header"
            return
        if self.state == "collect":
            self.current.append(word)
            if len(self.current) == self.expected + 2:
                self.state = "header"
                self._packet(self.current)
            return
        fields = decode_header(word)
        if not fields.crc_ok:
            # The word can be a CONFIG or PATTERN header with a bit error, whether or not a hunt is
            # already running, but one hunt counts only the first such word.
            if not self.hunt_crc_counted:
                self.count_drop(DROP_HDR_CRC)
                self.hunt_crc_counted = True
            self.configured = False
            self.resync = True
            self.hunting = True
            return
        self._header(word, fields)

    def _end_hunt(self):
        self.hunting = False
        self.hunt_crc_counted = False

    def _header(self, word, fields):
        opcode, flags = fields.opcode, fields.flags
        format_error = opcode not in OPCODES or (flags & ~(FLAG_CAPTURE | FLAG_UNLOAD_ONLY | FLAG_DISCARD)
                                                 if opcode == PATTERN else flags != 0)
        if format_error:
            self._bad_length(opcode)
            return
        # An unconfigured head has no figures, so a MASK, PATTERN or FLUSH is skipped by the length in
        # its header; in every other state the length is checked before resync applies.
        streamed = opcode in (MASK, PATTERN, FLUSH)
        if streamed and not self.configured:
            self.count_drop(DROP_UNCONFIGURED)
            # One found by a hunt can be payload, so its unchecked length is not followed.
            if not self.hunting:
                self._skip(fields.length)
            return
        expected = {
            CONFIG: self.num_nodes,
            STATUS: self.num_nodes,
            CLEAR: 0,
            MASK: self.geometry.mask_words,
            PATTERN: self.geometry.pattern_words,
            FLUSH: self.geometry.flush_words,
        }[opcode]
        if fields.length != expected:
            self._bad_length(opcode)
            return
        # In resync a checked length is followed, whether a hunt found the header or not.
        if streamed and self.resync and not (opcode == PATTERN and flags & FLAG_DISCARD):
            self.count_drop(DROP_RESYNC)
            self._end_hunt()
            self._skip(fields.length)
            return
        self._end_hunt()
        self.state = "collect"
        self.expected = expected
        self.current = [word]

    def _bad_length(self, opcode):
        self.count_drop(DROP_LENGTH)
        if opcode == CONFIG:
            self.configured = False
        elif opcode in (MASK, PATTERN, FLUSH):
            self.resync = True
        self.hunting = True

    def _skip(self, length):
        self.skip = length + 1
        self.state = "skip"

    def _packet(self, words):
        fields = decode_header(words[0])
        payload = words[1:-1]
        crc_ok = crc16(words[:-1]) == (words[-1] & 0xFFFF)
        opcode = fields.opcode
        if opcode == CONFIG:
            configs = [NodeConfig.decode(w) for w in payload]
            if not crc_ok:
                self.count_drop(DROP_PAYLOAD_CRC)
                self.configured = False
                return
            if config_reject_reason(configs, self.has_compare):
                self.count_drop(DROP_CFG_REJECT)
                self.configured = False
                return
            self.configured = True
            self.resync = False
            self._apply_config(configs)
            self._return(words[0], list(payload), [0] * len(payload), ST_COMMIT)
            return
        if not crc_ok:
            self.count_drop(DROP_PAYLOAD_CRC)
            if opcode in (MASK, PATTERN, FLUSH):
                self.resync = True
        elif opcode == PATTERN and fields.flags & FLAG_DISCARD:
            self.resync = False
        out, unknown = self.apply_nodes(words, crc_ok)
        if opcode == CLEAR and crc_ok:
            self.counters = [0] * DROP_CAUSES
        status = ST_COMMIT if crc_ok else ST_CRC_ERR
        self._return(words[0], out, unknown, status)

    def _return(self, head, payload, unknown, status):
        if self.dropped_since:
            status |= ST_DROPPED
        if self.resync:
            status |= ST_RESYNC
        if not self.configured:
            status |= ST_UNCONFIGURED
        if self.cap_fault_since:
            status |= ST_CAP_FAULT
        self.dropped_since = False
        self.cap_fault_since = False
        words = [head] + payload
        words.append(trailer(words, status))
        crc_unknown = 0xFFFF if any(unknown) else 0
        self.returned.append(Returned(words, [0] + unknown + [crc_unknown], status))

    # node effects
    def apply_nodes(self, words, commit):
        """What the nodes do to a forwarded packet; returns the payload and its unknown bits."""
        fields = decode_header(words[0])
        payload = list(words[1:-1])
        if fields.opcode == CONFIG:
            self._apply_config([NodeConfig.decode(w) for w in payload])
            return payload, [0] * len(payload)
        if fields.opcode in (PATTERN, FLUSH):
            return self._slots(fields, payload, commit)
        if fields.opcode == MASK and not commit:
            # a STATUS or CLEAR without COMMIT leaves the pending responses in place
            for node in self.nodes:
                node.drop_pending()
        if fields.opcode == MASK:
            return self._mask(payload, commit)
        if fields.opcode == STATUS:
            return [node.status_word() for node in self.nodes], [0] * self.num_nodes
        if commit:
            for node in self.nodes:
                node.fail = False
                node.fail_pattern = 0
                node.fail_shift = 0
                node.pattern_count = 0
        return [], []

    def _apply_config(self, configs):
        self.geometry = Geometry(configs)
        for node in self.nodes:
            node.config = configs[node.index]
            node.prefix = self.geometry.prefix[node.index]
            node.rank = self.geometry.rank[node.index]
            node.mask = CHAIN_MASK
            node.pattern_count = 0
            node.drop_pending()

    def _mask(self, payload, commit):
        for n in self.geometry.enabled:
            node = self.nodes[n]
            node.mask = (payload[2 * node.rank] | payload[2 * node.rank + 1] << 32) if commit else 0
        return list(payload), [0] * len(payload)

    def _slots(self, fields, payload, commit):
        geometry = self.geometry
        flush = fields.opcode == FLUSH
        discard = bool(fields.flags & FLAG_DISCARD) and not flush
        unload_only = bool(fields.flags & FLAG_UNLOAD_ONLY) and not flush
        frames = LAG if flush else geometry.frames
        stream_in = unpack_words(payload)
        stream_out = 0
        unknown_out = 0
        for n in geometry.enabled:
            node = self.nodes[n]
            core = self.cores[n]
            cfg = node.config
            stimulus = cfg.stimulus
            outputs = cfg.outputs
            state = 0
            first_fail = None
            for k in range(frames):
                start = k * geometry.frame + node.prefix
                bits = field(stream_in, start, cfg.width)
                entry = node.pending.popleft()
                if entry is not None and not discard:
                    stream_out |= entry.response << start
                    unknown_out |= entry.unknown << start
                    if cfg.compare:
                        expect = field(bits, stimulus, outputs)
                        care = field(bits, stimulus + outputs, outputs)
                        # A packet without COMMIT drops its compares, so an unknown bit there is harmless.
                        if entry.unknown & care and commit:
                            raise ModelError(f"node {n}: compare of an unknown response bit")
                        if (entry.response ^ expect) & care and first_fail is None:
                            first_fail = entry
                made = None
                if not flush:
                    if not unload_only:
                        state = self.table.slot(state, bits, stimulus)
                    if cfg.warmup <= k < cfg.warmup + cfg.shifts:
                        scan_in = 0 if unload_only else self.table.phase_shift(state)
                        scan_out, scan_unknown = core.shift(scan_in)
                        made = Entry(compact(scan_out, node.mask, outputs),
                                     compact_unknown(scan_unknown, node.mask, outputs),
                                     node.pattern_count, k - cfg.warmup)
                node.pending.append(made)
            if not commit or discard:
                node.drop_pending()
            if commit and not discard and first_fail is not None and not node.fail:
                node.fail = True
                node.fail_pattern = first_fail.pattern
                node.fail_shift = first_fail.shift
            if commit and not flush:
                node.pattern_count = min(PATTERN_SATURATE, node.pattern_count + 1)
        if commit and not flush and fields.flags & FLAG_CAPTURE:
            self.capture()
        nbits = len(payload) * WORD_BITS
        return pack_bits(stream_out, nbits), pack_bits(unknown_out, nbits)

    def wrap(self, node, num_in, num_out, safe_in=0, safe_out=0):
        """Put core node behind a wrapper."""
        self.cores[node] = WrappedCore(node, self.chain_len, num_in, num_out, safe_in, safe_out)
        return self.cores[node]

    def mode(self, node):
        return self.nodes[node].config.mode

    def core_enabled(self, node):
        return self.nodes[node].config.enabled

    def capture(self):
        # Every domain's pulse p comes in the same cycle, so the fabric outputs that a pulse captures are those
        # before it.
        pulses = []
        for n in range(self.num_nodes):
            domain = n % self.num_domains
            pulses.append(self.domain_pulses[domain] if self.domain_captures[domain] else 0)
        for pulse in range(max(pulses, default=0)):
            wrapped = {n: core for n, core in enumerate(self.cores) if isinstance(core, WrappedCore)}
            outputs = {n: core.fabric_out(self.mode(n)) for n, core in wrapped.items()}
            inputs = self.fabric.inputs(outputs) if self.fabric else {}
            for n, core in enumerate(self.cores):
                if pulses[n] <= pulse:
                    continue
                if n in wrapped:
                    core.capture(self.mode(n), *inputs.get(n, (0, _ones(core.num_in))))
                else:
                    core.capture()
        if self.fabric:
            self.fabric.sequence += 1

    # stream helpers
    def config_packet(self, configs):
        return packet(CONFIG, 0, [c.encode() for c in configs])

    def mask_packet(self, masks):
        """masks: one 64-bit mask per enabled node in rank order."""
        words = []
        for mask in masks:
            words += [mask & WORD_MASK, (mask >> 32) & WORD_MASK]
        return packet(MASK, 0, words)

    def pattern_packet(self, slot_bits, flags=0, geometry=None):
        """slot_bits[n][k]: the W bits of slot k of enabled node n."""
        geometry = geometry or self.geometry
        stream = 0
        for n, slots in slot_bits.items():
            for k, bits in enumerate(slots):
                stream |= (bits & ((1 << geometry.configs[n].width) - 1)) << (k * geometry.frame + geometry.prefix[n])
        return packet(PATTERN, flags, pack_bits(stream, geometry.frames * geometry.frame))

    def flush_packet(self, slot_bits=None, geometry=None):
        geometry = geometry or self.geometry
        stream = 0
        for n, slots in (slot_bits or {}).items():
            for k, bits in enumerate(slots):
                stream |= (bits & ((1 << geometry.configs[n].width) - 1)) << (k * geometry.frame + geometry.prefix[n])
        return packet(FLUSH, 0, pack_bits(stream, LAG * geometry.frame))

    def random_pattern(self, rng, flags=0):
        slots = {}
        for n in self.geometry.enabled:
            cfg = self.geometry.configs[n]
            slots[n] = [rng.getrandbits(cfg.width) for _ in range(self.geometry.frames)]
        return self.pattern_packet(slots, flags)


def payload_slot(words, geometry, node, k):
    """Slot k of node from a PATTERN or FLUSH payload."""
    stream = unpack_words(words)
    return field(stream, k * geometry.frame + geometry.prefix[node], geometry.configs[node].width)


# seed solving

class Encoder:
    """Linear map from one node's stimulus bits to its chain cells after one pattern."""

    def __init__(self, stimulus, warmup, shifts, chain_len, table=None):
        self.table = table or dcmp_table()
        self.stimulus = stimulus
        self.warmup = warmup
        self.shifts = shifts
        self.chain_len = chain_len
        self.variables = stimulus * (warmup + shifts)
        state = [0] * RING_BITS
        scan_ins = []
        for k in range(warmup + shifts):
            state = self.table.slot_symbolic(state, k * stimulus, stimulus)
            if k >= warmup:
                scan_ins.append(self.table.phase_shift_symbolic(state))
        # cell i of chain c holds the scan input of shift C - 1 - i, or is left from before
        self.cells = {}
        for c in range(CHAINS):
            for i in range(min(chain_len, shifts)):
                self.cells[(c, i)] = scan_ins[shifts - 1 - i][c]

    def solve(self, cube, rng=None):
        """cube: {(chain, cell): value}; returns the slot bits list or None when unsolvable."""
        rows = []
        for (c, i), value in cube.items():
            if (c, i) not in self.cells:
                return None
            equation = self.cells[(c, i)]
            rows.append([(equation >> v) & 1 for v in range(self.variables)] + [value & 1])
        if not rows:
            solution = [0] * self.variables
        else:
            reduced = np.array(gf2()(np.array(rows, dtype=np.uint8)).row_reduce())
            solution = [rng.getrandbits(1) if rng else 0 for _ in range(self.variables)]
            pivots = []
            for row in reduced:
                nonzero = np.nonzero(row[:-1])[0]
                if len(nonzero) == 0:
                    if row[-1]:
                        return None
                    continue
                pivots.append((nonzero[0], row))
            free = set(range(self.variables)) - {p for p, _ in pivots}
            for pivot, row in pivots:
                value = int(row[-1])
                for v in np.nonzero(row[:-1])[0]:
                    if v != pivot and v in free:
                        value ^= solution[v]
                solution[pivot] = value
        slots = []
        for k in range(self.warmup + self.shifts):
            bits = 0
            for t in range(self.stimulus):
                bits |= solution[k * self.stimulus + t] << t
            slots.append(bits)
        return slots

    def expand(self, slots):
        """Chain cells after one pattern from slot bits, by direct simulation."""
        state = 0
        core = Core(0, self.chain_len)
        for k, bits in enumerate(slots):
            state = self.table.slot(state, bits, self.stimulus)
            if k >= self.warmup:
                core.shift(self.table.phase_shift(state))
        return core


def random_cube(rng, chain_len, care=0.02):
    return {(c, i): rng.getrandbits(1) for c in range(CHAINS) for i in range(chain_len) if rng.random() < care}


def encode_rate(trials=1000, seed=1, chain_len=16, stimulus=8, warmup=6, care=0.02):
    rng = random.Random(seed)
    encoder = Encoder(stimulus, warmup, chain_len, chain_len)
    encoded = 0
    for _ in range(trials):
        cube = random_cube(rng, chain_len, care)
        slots = encoder.solve(cube, rng)
        if slots is None:
            continue
        core = encoder.expand(slots)
        for (c, i), value in cube.items():
            if (core.cells[i] >> c) & 1 != value:
                raise ModelError("solved seed does not reproduce its cube")
        encoded += 1
    return encoded / trials
