"""AXI access transaction model: the register map, the write image, UPDATE, STATUS, PKT_IN and PKT_OUT.

    plan(write, address, length, ...) -> Plan    what every beat of one burst does and answers
    AxiModel                                     image, IN_TAKEN, the host SOURCE and KEEP shadows, the
                                                 PKT_IN stream and the PKT_OUT queue, beat by beat
    status_word(...), decode_status(word)        STATUS from the segment bits it shows
    view_word(seg, value, i)                     word i of a segment view
    packet_ends(words)                           the word counts at which packets of a stream end

The segment read views and the head's timing are not modelled here: a read of STATUS, IN_TAKEN or a view
takes the live values from the caller, and PKT_OUT holds what the scan model returns for the packets sent.
"""
from collections import deque
from dataclasses import dataclass, field

from model.fr_scan_model import WORD_MASK, decode_header

# register map, byte offsets
ID = 0x000
STATUS = 0x004
IN_TAKEN = 0x008
IMAGE = 0x010
IMAGE_WORDS = 4
UPDATE = 0x020
VIEW = 0x100
VIEW_STRIDE = 0x20
VIEW_WORDS = 8
PKT_IN = 0x800
PKT_IN_LAST = 0xBFC
PKT_OUT = 0xC00
PKT_OUT_LAST = 0xFFC
IN_TAKEN_MOD = 1 << 16

# STATUS
IN_FREE_LSB, IN_FREE_W = 0, 8
OUT_HELD_LSB, OUT_HELD_W = 8, 9
ST_SOURCE, ST_KEEP, ST_PENDING, ST_LBIST_BUSY, ST_CREDIT_WAIT = 24, 25, 26, 27, 28

# bursts and responses
FIXED, INCR, WRAP = 0, 1, 2
WORD_SIZE = 2
OKAY, EXOKAY, SLVERR = 0, 1, 2

# depths and spacing
IN_DEPTH = 4
RET_DEPTH = 32
UPD_GAP = 4
IDCODE = 0x1F0D_F001

# segments: (length, write width)
TOP, HOST, CAP, MBIST, BIRA, FUSE, LBIST = range(7)
SEGMENTS = {TOP: (32, 1), HOST: (64, 4), CAP: (64, 53), MBIST: (96, 62), BIRA: (96, 4), FUSE: (64, 14),
            LBIST: (176, 114)}
NUM_SEGS = len(SEGMENTS)

# segment bits the port uses
HOST_CLEAR_COUNTERS, HOST_FORCE_UNCONFIGURED, HOST_SOURCE, HOST_KEEP = 0, 1, 2, 3
HOST_PENDING, HOST_UNCONFIGURED, HOST_SOURCE_ACTIVE, HOST_KEEP_ACTIVE, HOST_CREDIT_WAIT = 56, 57, 60, 61, 62
HOST_ACTIONS = 1 << HOST_CLEAR_COUNTERS | 1 << HOST_FORCE_UNCONFIGURED
LBIST_BUSY = 114
TOP_CLK_RESET_SEEN, TOP_HOST_UNCONFIGURED = 8, 19

# write fields at rst_n as (lsb, width, value); every other write field resets to zero
RESET_FIELDS = {
    CAP: [(0, 8, 1), (8, 8, 1), (16, 12, 100), (28, 12, 100), (40, 4, 0xF)],
    FUSE: [(2, 8, 20), (10, 4, 2)],
}


def bits(value, lsb, width=1):
    return (value >> lsb) & ((1 << width) - 1)


def write_mask(seg):
    return (1 << SEGMENTS[seg][1]) - 1


def view_offset(seg, word=0):
    return VIEW + VIEW_STRIDE * seg + 4 * word


def view_word(seg, value, word):
    """Word i of segment seg's view for a read view value: zero past the segment's length."""
    length = SEGMENTS[seg][0]
    return (value & ((1 << length) - 1)) >> (32 * word) & WORD_MASK


def reset_write_fields(seg):
    value = 0
    for lsb, width, init in RESET_FIELDS.get(seg, []):
        value |= init << lsb
    return value


def status_word(in_free, out_held, host_view, lbist_view):
    """STATUS from the PKT_IN free count, the PKT_OUT held count and the host and LBIST segment bits."""
    return (in_free << IN_FREE_LSB | out_held << OUT_HELD_LSB
            | bits(host_view, HOST_SOURCE_ACTIVE) << ST_SOURCE | bits(host_view, HOST_KEEP_ACTIVE) << ST_KEEP
            | bits(host_view, HOST_PENDING) << ST_PENDING | bits(lbist_view, LBIST_BUSY) << ST_LBIST_BUSY
            | bits(host_view, HOST_CREDIT_WAIT) << ST_CREDIT_WAIT)


def decode_status(word):
    return {"IN_FREE": bits(word, IN_FREE_LSB, IN_FREE_W), "OUT_HELD": bits(word, OUT_HELD_LSB, OUT_HELD_W),
            "SOURCE": bits(word, ST_SOURCE), "KEEP": bits(word, ST_KEEP), "PENDING": bits(word, ST_PENDING),
            "LBIST_BUSY": bits(word, ST_LBIST_BUSY), "CREDIT_WAIT": bits(word, ST_CREDIT_WAIT),
            "reserved": word & ~(0x1F << 24 | 0x1FFFF)}


# address decode

def register_name(offset):
    """The register at a word offset, or None for an offset that the map does not list."""
    offset &= 0xFFC
    if offset == ID:
        return "ID"
    if offset == STATUS:
        return "STATUS"
    if offset == IN_TAKEN:
        return "IN_TAKEN"
    if IMAGE <= offset < IMAGE + 4 * IMAGE_WORDS:
        return "IMAGE"
    if offset == UPDATE:
        return "UPDATE"
    if VIEW <= offset < view_offset(NUM_SEGS):
        return "VIEW"
    if PKT_IN <= offset <= PKT_IN_LAST:
        return "PKT_IN"
    if PKT_OUT <= offset <= PKT_OUT_LAST:
        return "PKT_OUT"
    return None


@dataclass
class BeatPlan:
    """What one beat does: the register it reaches (None when it reaches nothing) and whether it fails."""
    offset: int
    register: str
    ok: bool
    action: str = ""


@dataclass
class Plan:
    """One burst as the port decides it. kind is register, pkt_in, pkt_out or failed (every beat fails with
    no effect). For a write, resp is the B response when no cut comes; for a read each beat's resp is in
    beats (a PKT_OUT beat's answer then depends on the queue)."""
    write: bool
    kind: str
    beats: list = field(default_factory=list)
    reason: str = ""

    @property
    def resp(self):
        if self.kind == "failed":
            return SLVERR
        return OKAY if all(beat.ok for beat in self.beats) else SLVERR


def beat_offsets(address, length, burst):
    start = address & 0xFFC
    if burst == FIXED:
        return [start] * length
    return [(start + 4 * i) & 0xFFF for i in range(length)]


def plan(write, address, length, burst=INCR, size=WORD_SIZE, strobes=None, axi_en=True, source=1,
         lbist_busy=0, data=None):
    """Decide a burst from its address handshake, its strobes and, for UPDATE beats, its data.

    source is SOURCE in effect and lbist_busy the LBIST segment's BUSY, both at the address handshake; axi_en
    is the synchronized enable there. A PKT_IN beat with partial strobes cuts its burst: the beats from it on
    get action 'dropped'. The segment number of an UPDATE is taken from bits 2:0."""
    strobes = list(strobes) if strobes is not None else [0xF] * length
    data = list(data) if data is not None else [0] * length
    offsets = beat_offsets(address, length, burst)
    first = register_name(address)
    queue = first in ("PKT_IN", "PKT_OUT")

    def failed(reason):
        return Plan(write, "failed", [BeatPlan(o, None, False, "dropped") for o in offsets], reason)

    if not axi_en:
        return failed("axi_en low")
    if burst == WRAP or burst not in (FIXED, INCR):
        return failed("WRAP burst")
    if size != WORD_SIZE:
        return failed("AxSIZE not 4 bytes")

    if queue and not write:
        if first == "PKT_IN":
            return failed("read of PKT_IN")
        return Plan(False, "pkt_out", [BeatPlan(o, "PKT_OUT", True, "pop") for o in offsets])
    if queue and write:
        if first == "PKT_OUT":
            return failed("write to PKT_OUT")
        if not source:
            return failed("SOURCE in effect is pads")
        if lbist_busy:
            return failed("logic BIST run in progress")
        if burst == INCR and (address & 0xFFC) + 4 * (length - 1) > PKT_IN_LAST:
            return failed("INCR burst runs past PKT_IN")
        beats = []
        cut = False
        for o, strobe in zip(offsets, strobes):
            cut = cut or strobe != 0xF
            beats.append(BeatPlan(o, "PKT_IN", not cut, "dropped" if cut else "push"))
        return Plan(True, "pkt_in", beats, "partial strobes" if cut else "")

    beats = []
    for o, strobe, word in zip(offsets, strobes, data):
        name = register_name(o)
        if write:
            if name == "IMAGE":
                beats.append(BeatPlan(o, name, True, "image"))
            elif name == "UPDATE":
                ok = strobe == 0xF and (word & 0x7) < NUM_SEGS
                beats.append(BeatPlan(o, name, ok, "update" if ok else "dropped"))
            else:
                beats.append(BeatPlan(o, name, False, "dropped"))
        else:
            ok = name in ("ID", "STATUS", "IN_TAKEN", "IMAGE", "VIEW")
            beats.append(BeatPlan(o, name, ok, "read" if ok else "zero"))
    return Plan(write, "register", beats)


def packet_ends(words, start=0):
    """Word counts, from start, at which the well-formed packets of a stream end (header length + 2)."""
    ends = []
    position = 0
    while position < len(words):
        length = decode_header(words[position]).length
        position += length + 2
        if position > len(words):
            break
        ends.append(start + position)
    return ends


class AxiModel:
    """The port's own state, beat by beat: image, IN_TAKEN, SOURCE and KEEP (written and in effect), the
    PKT_IN stream and the PKT_OUT queue."""

    def __init__(self, idcode=IDCODE, ret_depth=RET_DEPTH):
        self.idcode = idcode
        self.ret_depth = ret_depth
        self.clk_reset()

    def clk_reset(self):
        """rst_n: queues emptied, IN_TAKEN and image cleared, SOURCE and KEEP back to 0."""
        self.image = 0
        self.in_taken = 0
        self.source_written = 0
        self.keep_written = 0
        self.source = 0
        self.keep = 0
        self.host_pending = False
        self.lbist_busy = 0
        self.stream = []
        self.queued = 0
        self.kept = deque()
        self.updates = []

    # register writes and reads

    def image_write(self, index, data, strobe=0xF):
        for byte in range(4):
            if strobe >> byte & 1:
                lsb = 32 * index + 8 * byte
                self.image = (self.image & ~(0xFF << lsb)) | ((data >> (8 * byte)) & 0xFF) << lsb

    def image_word(self, index):
        return self.image >> (32 * index) & WORD_MASK

    def update(self, seg):
        """An UPDATE of seg: the update's write bits, the image's low write-width bits."""
        value = self.image & write_mask(seg)
        self.updates.append((seg, value))
        if seg == HOST:
            self.host_update(value)
        return value

    def write_burst(self, address, data, strobes=None, burst=INCR, size=WORD_SIZE, axi_en=True):
        """Apply one write burst that no cut or reset meets; returns (B response, Plan)."""
        strobes = list(strobes) if strobes is not None else [0xF] * len(data)
        decided = plan(True, address, len(data), burst, size, strobes, axi_en, self.source, self.lbist_busy, data)
        for beat, word, strobe in zip(decided.beats, data, strobes):
            if beat.action == "image":
                self.image_write((beat.offset - IMAGE) // 4, word, strobe)
            elif beat.action == "update":
                self.update(word & 0x7)
            elif beat.action == "push":
                self.stream.append(word & WORD_MASK)
                self.queued += 1
        if decided.kind == "pkt_in" and any(beat.action == "dropped" for beat in decided.beats):
            self.cut()
        return decided.resp, decided

    def read_burst(self, address, length, burst=INCR, size=WORD_SIZE, axi_en=True, live=None):
        """Answer one read burst; returns [(data, resp)] per beat. live(name, offset) gives STATUS, IN_TAKEN
        and view words, which the model does not hold. A PKT_OUT beat takes the oldest kept word, or answers
        zero with SLVERR on an empty queue."""
        decided = plan(False, address, length, burst, size, None, axi_en, self.source, self.lbist_busy)
        answers = []
        for beat in decided.beats:
            if not beat.ok:
                answers.append((0, SLVERR))
            elif beat.register == "ID":
                answers.append((self.idcode, OKAY))
            elif beat.register == "IMAGE":
                answers.append((self.image_word((beat.offset - IMAGE) // 4), OKAY))
            elif beat.register == "IN_TAKEN":
                answers.append(((live("IN_TAKEN", beat.offset) if live else self.in_taken) & 0xFFFF, OKAY))
            elif beat.register == "PKT_OUT":
                if self.kept:
                    answers.append((self.kept.popleft(), OKAY))
                else:
                    answers.append((0, SLVERR))
            else:
                answers.append((live(beat.register, beat.offset), OKAY))
        return answers

    # host segment shadows

    def host_update(self, value):
        """A host update from either interface. Without an action bit, one whose SOURCE and KEEP equal the
        values written last is ignored; any other waits for the quiet point. Returns whether it is taken."""
        source, keep = bits(value, HOST_SOURCE), bits(value, HOST_KEEP)
        if not value & HOST_ACTIONS and (source, keep) == (self.source_written, self.keep_written):
            return False
        self.source_written, self.keep_written = source, keep
        self.host_pending = True
        return True

    def quiet_point(self):
        """The head applies the pending host update; a SOURCE change from 1 to 0 cuts."""
        if not self.host_pending:
            return
        self.host_pending = False
        leaving = self.source and not self.source_written
        self.source, self.keep = self.source_written, self.keep_written
        if leaving:
            self.cut()

    def host_view_bits(self):
        """The host view bits that the port sets: SOURCE and KEEP as written, their values in effect and
        PENDING."""
        return (self.source_written << HOST_SOURCE | self.keep_written << HOST_KEEP
                | self.source << HOST_SOURCE_ACTIVE | self.keep << HOST_KEEP_ACTIVE
                | int(self.host_pending) << HOST_PENDING)

    # packet path

    def taken(self, count):
        """The head takes count queued words."""
        assert count <= self.queued, f"the head takes {count} words, {self.queued} queued"
        self.queued -= count
        self.in_taken = (self.in_taken + count) % IN_TAKEN_MOD

    def take_all(self):
        self.taken(self.queued)

    def cut(self):
        """The queue is emptied: queued words are never taken."""
        dropped = self.queued
        self.stream = self.stream[:len(self.stream) - dropped]
        self.queued = 0
        return dropped

    def cut_points(self, base=0):
        """IN_TAKEN values at which a stop at a packet boundary can leave the stream sent since base."""
        return [(base + end) % IN_TAKEN_MOD for end in [0] + packet_ends(self.stream[base:])]

    def keep_returned(self, returned, lbist=False):
        """Words that leave on out_data: kept while SOURCE and KEEP are in effect and no LBIST run goes."""
        if self.source and self.keep and not lbist:
            for packet in returned:
                words = packet.words if hasattr(packet, "words") else packet
                self.kept.extend(words)
        assert len(self.kept) <= self.ret_depth, "PKT_OUT over its depth, which the credit must prevent"

    @property
    def out_held(self):
        return len(self.kept)

    def in_free(self):
        return IN_DEPTH - self.queued
