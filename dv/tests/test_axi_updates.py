# Segment updates from the AXI port: back to back, read in the cycle of the write response, meeting TAP
# updates, and read-backs of the host segment while a SOURCE change waits
import copy
import random
from collections import deque
from dataclasses import dataclass

import cocotb
import pytest
from cocotb.triggers import Event, FallingEdge, First, RisingEdge, Timer
from cocotbext.axi.axi_master import AxiReadRespCmd
from cocotbext.axi.constants import AxiProt

import fr_axi
import fr_tap_stress as stress
import model.fr_axi_model as am
import model.fr_lbist_model as lbist
from fr_axi import FIXED, IMAGE, IMAGE_WORDS, INCR, OKAY, RESP_NAMES, SIZE_WORD, UPD_GAP, UPDATE, AxiBench
from fr_jtag import ACTION_BITS, IR_SEGNET, SEG_CAP, SEG_HOST, SEG_MBIST, FrJtag, field, set_field
from fr_mem_stress import legal_repair
from fr_pads import CLK_PS, ScanBench, cocotb_tests, run_cocotb, run_known_failure, to_int
from fr_scan_stimulus import random_configs, x_free_masks
from model.fr_scan_model import STATUS, packet

TOP, HOST, CAP, MBIST, BIRA, FUSE, LBIST = range(7)
NUM_SEGS = 7
SEG_NAMES = stress.SEG_NAMES
WRITE_BITS = stress.WRITE_BITS
SEG_BITS = stress.SEG_BITS
STATUS_REGISTER = fr_axi.STATUS
SEGMENT_VIEWS = fr_axi.SEG_VIEW
SEGMENT_STRIDE = fr_axi.SEG_STRIDE
view_address = fr_axi.view_address

# segment fields
TOP_CLEAR = 1
TOP_UPD_COUNT = (4, 4)
TOP_LBIST_BUSY = 23
TOP_LBIST_FAIL = 24
CLEAR_COUNTERS = 1 << 0
SOURCE = 1 << 2
KEEP = 1 << 3
SETTLE = (0, 8)
WINDOW = (8, 8)
TIMEOUT = (16, 12)
RELEASE = (28, 12)
DOMAIN_EN = (40, 4)
PULSES = (44, 8)
MB_START = 1 << 0
MB_INS_WRITE = 1 << 5
MB_INS_ADDR = (6, 4)
MB_INS_DATA = (10, 16)
MB_BG_WRITE = 1 << 26
MB_BG_INDEX = (27, 3)
MB_BG_DATA = (30, 32)
FU_PROGRAM = 1 << 0
FU_RELOAD = 1 << 1
FU_PULSE = (2, 8)
FU_SENSE = (10, 4)
LB_START = 1 << 0
LB_ABORT = 1 << 1
LB_PATTERNS = (2, 16)
LB_SEED = (18, 64)
LB_EXPECTED = (82, 32)
LB_FIELD_MASK = (1 << 114) - 4
LB_BUSY = 114
LB_PENDING = 115
LB_DONE = 116
LB_PASS = 117
LB_FAIL = 118
LB_REFUSED = 119
LB_ABORTED = 120
LB_COMPLETED = (122, 16)
LB_SIGNATURE = (138, 32)

# The MBIST program of these tests: ten elements, the last at address 9, so a run lasts about 2,200
# cycles on the scan build's 16 x 4 memories and addresses 10 to 15 can be written while it runs.
FREE_ADDRESSES = (12, 13, 14)

# A reload with SENSE 15 senses 127 words of at least 15 cycles each, so it outlasts every update
# stream of these tests.
LONG_SENSE = 15

# Every wait ends within this many clk cycles, or the test fails as a hang.
WATCHDOG = 200000


def word_of(value, word):
    return value >> (32 * word) & 0xFFFF_FFFF


def program_words():
    """w0, then eight times r0 w1 r1 w0, then r0, all solid."""
    mm = stress.memory.mm
    elements = [mm.Instruction([mm.W0])]
    elements += [mm.Instruction([mm.R0, mm.W1, mm.R1, mm.W0]) for _ in range(8)]
    elements.append(mm.Instruction([mm.R0], last=True))
    return [element.encode() for element in elements]


def mbist_value(ins_addr=0, ins_data=0, ins_write=False, bg_index=0, bg_data=0, bg_write=False, start=False):
    value = set_field(0, *MB_INS_ADDR, ins_addr)
    value = set_field(value, *MB_INS_DATA, ins_data)
    value = set_field(value, *MB_BG_INDEX, bg_index)
    value = set_field(value, *MB_BG_DATA, bg_data)
    return value | MB_INS_WRITE * ins_write | MB_BG_WRITE * bg_write | MB_START * start


def capture_value(settle=1, window=1, timeout=100, release=100, domains=0xF, pulses=0, clear=False):
    value = set_field(0, *SETTLE, settle)
    value = set_field(value, *WINDOW, window)
    value = set_field(value, *TIMEOUT, timeout)
    value = set_field(value, *RELEASE, release)
    value = set_field(value, *DOMAIN_EN, domains)
    value = set_field(value, *PULSES, pulses)
    return value | int(clear) << 52


def fuse_value(pulse=20, sense=2, program=False, reload=False):
    return set_field(set_field(0, *FU_PULSE, pulse), *FU_SENSE, sense) | FU_PROGRAM * program | FU_RELOAD * reload


def lbist_value(patterns=0, seed=0, expected=0, start=False, abort=False):
    value = set_field(0, *LB_PATTERNS, patterns)
    value = set_field(value, *LB_SEED, seed)
    value = set_field(value, *LB_EXPECTED, expected)
    return value | LB_START * start | LB_ABORT * abort


def label_of(burst):
    return getattr(burst, "label", None) or f"{'write' if burst.write else 'read'} at {burst.address:#05x}"


# register model

# unit events that can follow an update within a few cycles; the others take far longer than a stream
FAST_EVENTS = {"host_apply", "cap_apply", "lb_decide"}

LBIST_STATE = {"lb_pending": 0, "lb_busy": 0, "lb_done": 0, "lb_pass": 0, "lb_fail": 0, "lb_aborted": 0,
               "lb_completed": 0, "lb_signature": 0, "sequence": 0}


def world_key(world):
    return tuple(sorted(world.state.items())), world.queue, tuple(sorted(world.chains.items()))


class Registers:
    """The segments as the TAP stress's register model gives them, over every history that agrees with
    what was read, plus the LBIST run states that the stress never reaches. An AXI update is not counted
    by UPD_COUNT."""

    def __init__(self, array=0):
        self.context = stress.TapModel()
        self.context.allow_source = True
        state = stress.reset_state(array)
        state.update(LBIST_STATE)
        state["reset_view"] = False
        self.worlds = [stress.World(state, (), {"fuse": ("reload_end",)})]

    # histories

    def _event(self, world, name):
        events = world.chains[name]
        event = events[0]
        kind = event[0] if isinstance(event, tuple) else event
        if not kind.startswith("lb_"):
            return stress.unit_event(world, name)
        s = dict(world.state)
        chains = dict(world.chains)
        if len(events) > 1:
            chains[name] = events[1:]
        else:
            del chains[name]
        if kind == "lb_decide":
            s["lb_pending"] = 0
            if event[1] == "refused":
                s["lb_refused"] = 1
            else:
                s["lb_busy"] = 1
        elif kind == "lb_end":
            _, passed, completed, signature = event
            s["lb_busy"], s["lb_done"] = 0, 1
            s["lb_pass"], s["lb_fail"] = passed, 1 - passed
            s["lb_completed"], s["lb_signature"] = completed, signature
        return stress.World(s, world.queue, chains, world.captured)

    def _successors(self, world, slow):
        s = world.state
        for name, events in world.chains.items():
            event = events[0]
            kind = event[0] if isinstance(event, tuple) else event
            if not slow and kind not in FAST_EVENTS:
                continue
            # host and capture updates wait for the end of a run, and the start for them
            if kind in ("host_apply", "cap_apply") and s["lb_busy"]:
                continue
            if kind == "lb_decide" and (self.context.in_flight or s["host_pending"] is not None
                                        or s["cap_pending"] is not None):
                continue
            yield self._event(world, name)

    def closure(self, worlds=None, slow=False):
        frontier = list(worlds if worlds is not None else self.worlds)
        seen = {world_key(world): world for world in frontier}
        while frontier:
            following = []
            for world in frontier:
                for after in self._successors(world, slow):
                    key = world_key(after)
                    if key not in seen:
                        seen[key] = after
                        following.append(after)
            frontier = following
            if len(seen) > 5000:
                raise AssertionError(f"testbench: {len(seen)} register histories")
        return list(seen.values())

    def settle(self):
        """Every unit event has happened; the caller waited long enough."""
        worlds = [world for world in self.closure(slow=True) if not world.chains]
        if not worlds:
            raise AssertionError("testbench: no register history settles")
        self.worlds = worlds

    def common(self, name):
        values = {world.state[name] for world in self.worlds}
        if len(values) != 1:
            raise AssertionError(f"testbench: histories disagree on {name}: {values}")
        return values.pop()

    def set_head(self, model):
        for world in self.worlds:
            world.state = dict(world.state, counters=tuple(model.counters), configured=model.configured,
                               resync=model.resync)

    def hold(self):
        """A packet is cut on the pads, so host and capture updates and a start wait for it."""
        self.context.in_flight = True

    def release(self):
        self.context.in_flight = False
        for world in self.worlds:
            if world.state["host_pending"] is not None and "host" not in world.chains:
                world.chains = dict(world.chains, host=("host_apply",))
            if world.state["cap_pending"] is not None and "cap" not in world.chains:
                world.chains = dict(world.chains, cap=("cap_apply",))

    # updates

    def _lbist(self, world, value, outcome):
        s = dict(world.state)
        chains = dict(world.chains)
        start, abort = value & LB_START, value & LB_ABORT
        fields = value & LB_FIELD_MASK
        active = s["lb_pending"] or s["lb_busy"]
        if abort:
            s["lb_refused"] = 0
            if s["lb_busy"]:
                raise AssertionError("testbench: ABORT of a granted run is not modelled here")
            if s["lb_pending"]:
                s["lb_pending"], s["lb_aborted"] = 0, 1
                chains.pop("lbist", None)
        elif start:
            if not field(value, *LB_PATTERNS) or not field(value, *LB_SEED) or active:
                s["lb_refused"] = 1
            else:
                if outcome is None:
                    raise AssertionError("testbench: a START that can be accepted needs its outcome")
                s["lb_fields"] = fields
                for name in ("lb_done", "lb_pass", "lb_fail", "lb_refused", "lb_aborted", "lb_completed",
                             "lb_signature"):
                    s[name] = 0
                s["lb_pending"] = 1
                chains["lbist"] = outcome
        elif active:
            if fields != s["lb_fields"]:
                s["lb_refused"] = 1
        elif fields != s["lb_fields"]:
            s["lb_fields"] = fields
            s["lb_refused"] = 0
        return stress.World(s, world.queue, chains, world.captured)

    def deliver_one(self, world, seg, value, tap=False, outcome=None):
        value &= (1 << WRITE_BITS[seg]) - 1
        if seg == LBIST:
            after = self._lbist(world, value, outcome)
            if tap:
                after.state = dict(after.state, upd=(after.state["upd"] + 1) & 15)
        else:
            after = stress.deliver(world.clone(queue=((seg, value),)), seg, value, self.context)
            after.queue = world.queue
            if not tap:
                after.state = dict(after.state, upd=world.state["upd"], delivered=world.state["delivered"])
        after.state = dict(after.state, sequence=after.state["sequence"] + 1)
        return after

    def deliver(self, seg, value, tap=False, outcome=None):
        """One update reaches the units; fast unit events may come before it."""
        worlds = [self.deliver_one(world, seg, value, tap, outcome) for world in self.closure()]
        self.worlds = list({world_key(world): world for world in worlds}.values())

    # reads

    @staticmethod
    def view(state, seg):
        """(value, unknown) of a segment view, or of STATUS for seg "status"."""
        if seg == "status":
            # no PKT_IN or PKT_OUT traffic in these tests, so the queues are empty
            host, _ = Registers.view(state, HOST)
            lbist_view, _ = Registers.view(state, LBIST)
            return am.status_word(am.IN_DEPTH, 0, host, lbist_view), 0
        if seg == LBIST:
            value = state["lb_fields"] | state["lb_busy"] << LB_BUSY | state["lb_pending"] << LB_PENDING
            value |= state["lb_done"] << LB_DONE | state["lb_pass"] << LB_PASS | state["lb_fail"] << LB_FAIL
            value |= state["lb_refused"] << LB_REFUSED | state["lb_aborted"] << LB_ABORTED
            value |= state["lb_completed"] << LB_COMPLETED[0] | state["lb_signature"] << LB_SIGNATURE[0]
            unknown = 0
            if state["lb_busy"]:
                unknown = ((1 << LB_COMPLETED[1]) - 1) << LB_COMPLETED[0]
                unknown |= ((1 << LB_SIGNATURE[1]) - 1) << LB_SIGNATURE[0]
            return value, unknown
        value, unknown = stress.view(state, seg, False)
        if seg == TOP:
            value |= state["lb_busy"] << TOP_LBIST_BUSY | state["lb_fail"] << TOP_LBIST_FAIL
        return value, unknown

    @staticmethod
    def word_view(state, seg, word):
        value, unknown = Registers.view(state, seg)
        return word_of(value, word), word_of(unknown, word)

    def matches(self, world, seg, word, seen):
        value, unknown = self.word_view(world.state, seg, word)
        return (value ^ seen) & ~unknown == 0

    def observe(self, label, seg, word, seen, worlds=None):
        """Keep the histories that a read of seg word shows; returns a problem or None."""
        candidates = self.closure(worlds)
        keep = [world for world in candidates if self.matches(world, seg, word, seen)]
        if keep:
            self.worlds = keep
            return None
        return self.explain(label, seg, word, seen, candidates)

    def explain(self, label, seg, word, seen, candidates):
        name = "STATUS" if seg == "status" else f"{SEG_NAMES[seg]} word {word}"
        options = sorted({self.word_view(world.state, seg, word) for world in candidates})
        text = ", ".join(f"{value:#010x}" + (f" (unknown {unknown:#x})" if unknown else "")
                         for value, unknown in options[:4])
        return f"{label}: {name} read {seen:#010x}, model {text}"


# bench

class Bench:
    """fr_tb with the pads, the TAP, the shared AXI bench, the port model for the image and the register
    model for the segments."""

    def __init__(self, dut, seed):
        self.dut = dut
        self.rng = random.Random(seed)
        self.axi = AxiBench(dut)
        self.scan = ScanBench(dut, seed=seed)
        self.port = am.AxiModel()
        self.jtag = None
        self.registers = None
        self.problems = []
        self.bursts = []

    async def start(self, array=0):
        """Both resets with the fuse array loaded, then the first reload and the TAP reset."""
        dut = self.dut
        # earlier tests of one simulation leave fuses and planted terms behind
        for n in range(self.scan.num_nodes):
            self.scan.core(n).stuck.value = 0
        words = stress.memory.mm.array_to_words(array)
        for word in range(128):
            dut.u_otp.fuse[word].value = words[word]
            dut.u_otp.weak_bits[word].value = 0
        await self.scan.start()
        await self.axi.start()
        self.jtag = FrJtag(dut)
        await self.jtag.trst()
        self.registers = Registers(array)
        await self.wait_pin(dut.sts_repair_done, 1, "sts_repair_done never rose after reset")
        self.registers.settle()

    async def wait_pin(self, handle, level, what, limit=WATCHDOG):
        if to_int(handle) != level:
            await First(RisingEdge(handle) if level else FallingEdge(handle), Timer(limit * CLK_PS, unit="ps"))
            if to_int(handle) != level:
                raise AssertionError(what)

    async def cycles(self, count):
        await Timer(count * CLK_PS, unit="ps")

    def check(self, condition, text):
        if not condition:
            self.problems.append(text)

    def finish(self, label):
        for burst in self.bursts:
            responses = [burst.resp] if burst.write else burst.resps
            if burst.lost or any(response != OKAY for response in responses):
                self.problems.append(f"{label_of(burst)}: answered "
                                     f"{'nothing' if burst.lost else [RESP_NAMES[r] for r in responses]}")
        self.problems += self.axi.violations
        assert not self.problems, f"{label}:\n  " + "\n  ".join(self.problems[:16])

    # image and updates

    async def write(self, address, data, label, wait=True):
        burst = await self.axi.write(address, data, wait=wait)
        burst.label = label
        self.bursts.append(burst)
        return burst

    async def read(self, address, length=1, kind=INCR, label="", wait=True):
        burst = await self.axi.read(address, length, burst=kind, wait=wait)
        burst.label = label
        self.bursts.append(burst)
        return burst

    async def set_image(self, seg, value, wait=True):
        """Write the image words that differ so that its low write-width bits of seg hold value; returns
        the write, or None when the image already holds them."""
        target = (self.port.image & ~am.write_mask(seg)) | (value & am.write_mask(seg))
        changed = [word for word in range(IMAGE_WORDS) if word_of(target, word) != self.port.image_word(word)]
        if not changed:
            return None
        words = [word_of(target, word) for word in range(changed[0], changed[-1] + 1)]
        for index, word in enumerate(words):
            self.port.image_write(changed[0] + index, word)
        return await self.write(IMAGE + 4 * changed[0], words, f"IMAGE {changed[0]} to {changed[-1]}", wait)

    async def send_update(self, seg, label, wait=True):
        """An UPDATE of seg; returns the write and the value it sends."""
        burst = await self.write(UPDATE, [seg], label or f"UPDATE {SEG_NAMES[seg]}", wait)
        return burst, self.port.update(seg)

    async def update(self, seg, value, outcome=None, label=""):
        """One UPDATE, its image written first, with nothing read meanwhile; the model takes it."""
        await self.set_image(seg, value)
        burst, sent = await self.send_update(seg, label)
        self.registers.deliver(seg, sent, outcome=outcome)
        return burst

    async def read_check(self, label, seg, words=(0,)):
        """Read view words of seg (or STATUS) one by one and check them against the model."""
        values = []
        for word in words:
            address = STATUS_REGISTER if seg == "status" else view_address(seg, word)
            burst = await self.read(address, label=label)
            seen = burst.beats[0].data if burst.beats else 0
            problem = self.registers.observe(label, seg, word, seen)
            if problem:
                self.problems.append(problem)
            values.append(seen)
        return values

    async def read_segment(self, label, seg):
        values = await self.read_check(label, seg, range(-(-SEG_BITS[seg] // 32)))
        return sum(value << (32 * word) for word, value in enumerate(values))

    async def read_all(self, label):
        """Every segment view and STATUS, once every unit event has happened. A host CLEAR_COUNTERS has then
        been applied, and the scan model takes its counters from the register model."""
        self.registers.settle()
        self.scan.model.counters = list(self.registers.common("counters"))
        for seg in range(NUM_SEGS):
            await self.read_segment(label, seg)
        await self.read_check(label, "status")

    async def load_program(self):
        """The test program from address 0, then INS_ADDR back to 0, with the model settled."""
        for address, word in enumerate(program_words()):
            await self.update(MBIST, mbist_value(ins_addr=address, ins_data=word, ins_write=True),
                              label=f"INS_WRITE {address}")
        await self.update(MBIST, mbist_value(ins_data=program_words()[0]), label="INS_ADDR 0")
        self.registers.settle()

    # pads

    async def cut_packet(self):
        """A STATUS cut after its header, so host and capture updates and a start wait at the pads."""
        words = packet(STATUS, 0, [self.rng.getrandbits(32) for _ in range(self.scan.num_nodes)])
        self.scan.submit(words[:1], model=False)
        await self.scan.wait_sent(timeout=20000)
        self.registers.hold()
        return words

    async def end_packet(self, words):
        self.scan.submit(words[1:], model=False)
        self.scan.expected += self.scan.model.feed(words)
        self.registers.release()
        await self.scan.quiet(cycles=16, timeout=20000)
        self.registers.set_head(self.scan.model)

    async def counters_up(self):
        """A STATUS with a bad CRC-16, so a drop counter moves."""
        words = packet(STATUS, 0, [0] * self.scan.num_nodes)
        words[-1] ^= 1
        self.scan.submit(words)
        await self.scan.quiet(cycles=16, timeout=20000)
        self.registers.set_head(self.scan.model)


def fuse_array(rng):
    """One programming pass with a repair for every memory of the scan build."""
    mems = stress.memory.MEMS
    repairs = [legal_repair(rng, mem) for mem in mems]
    array, full = stress.memory.mm.program_pass(0, repairs, [1] * len(mems))
    assert not full
    return array


# replay of a stream against the model

@dataclass
class Sent:
    seg: int
    value: int
    burst: object
    outcome: tuple = None


def read_target(address):
    if address == STATUS_REGISTER:
        return "status", 0
    offset = address - SEGMENT_VIEWS
    return offset // SEGMENT_STRIDE, offset % SEGMENT_STRIDE // 4


def replay(registers, sent, reads, label):
    """Walk the model through a stream in cycle order. An update is in every history from the cycle of
    its response on, so a read whose address comes then sees it. A beat fetched before the edge of the
    UPDATE's W handshake, or more than UPD_GAP cycles before its response (before its pulse), cannot see it,
    and any other beat may. Returns the problems."""
    problems = []
    base = registers.common("sequence")
    delivered = 0

    def deliver_ahead(worlds, item, number):
        return [registers.deliver_one(world, item.seg, item.value, outcome=item.outcome)
                for world in worlds if world.state["sequence"] == base + number]

    def make_definite(number):
        worlds = registers.closure()
        keep = [world for world in worlds if world.state["sequence"] == base + number + 1]
        registers.worlds = list({world_key(world): world
                                 for world in keep + deliver_ahead(worlds, sent[number], number)}.values())

    for read in sorted(reads, key=lambda burst: burst.address_cycle):
        while delivered < len(sent) and sent[delivered].burst.resp_cycle <= read.address_cycle:
            make_definite(delivered)
            delivered += 1
        seg, word = read_target(read.address)
        pending = sent[delivered] if delivered < len(sent) else None
        worlds = registers.closure()
        for number, (beat, fetch) in enumerate(zip(read.beats, fr_axi.fetch_edges(read))):
            if pending is not None and fetch >= pending.burst.resp_cycle - UPD_GAP \
                    and fetch > pending.burst.w_cycles[0]:
                worlds = registers.closure(worlds + deliver_ahead(worlds, pending, delivered))
            target = word if read.burst == FIXED else word + number
            keep = [world for world in worlds if registers.matches(world, seg, target, beat.data)]
            if not keep:
                problems.append(registers.explain(f"{label}, read fetched on edge {fetch}", seg, target,
                                                  beat.data, worlds))
                keep = worlds
            worlds = registers.closure(keep)
        registers.worlds = list({world_key(world): world for world in worlds}.values())
    while delivered < len(sent):
        make_definite(delivered)
        delivered += 1
    return problems


def stream_problems(writes):
    """Each write taken only after the response of the one before it, and UPDATE responses at least
    UPD_GAP cycles apart."""
    problems = []
    for before, after in zip(writes, writes[1:]):
        if after.address_cycle < before.resp_cycle:
            problems.append(f"{label_of(after)} address taken in cycle {after.address_cycle}, before the response "
                            f"of {label_of(before)} in cycle {before.resp_cycle}")
    updates = [burst for burst in writes if burst.address == UPDATE]
    for before, after in zip(updates, updates[1:]):
        if after.resp_cycle - before.resp_cycle < UPD_GAP:
            problems.append(f"responses of {label_of(before)} and {label_of(after)} "
                            f"{after.resp_cycle - before.resp_cycle} cycles apart")
    return problems


# tests

# view words read while a stream runs: the fields and status bits that the updates of the streams change
STREAM_POLL = [view_address(TOP), view_address(HOST), view_address(HOST, 1), view_address(CAP),
               view_address(CAP, 1), view_address(MBIST), view_address(MBIST, 1), view_address(MBIST, 2),
               view_address(BIRA), view_address(BIRA, 1), view_address(BIRA, 2), view_address(FUSE),
               view_address(LBIST), view_address(LBIST, 3), STATUS_REGISTER]


async def poll_reads(bench, addresses, stop, reads):
    """One-beat reads of addresses in turn, two outstanding, until stop is set."""
    waiting = deque()
    index = 0
    while not stop.is_set() or waiting:
        if not stop.is_set() and len(waiting) < 2:
            burst = await bench.read(addresses[index % len(addresses)], label="poll", wait=False)
            index += 1
            waiting.append(burst)
            reads.append(burst)
            continue
        await bench.axi.result(waiting.popleft())


async def send_stream(bench, items, label, poll=STREAM_POLL, linger=8):
    """items (seg, value) sent as fast as the port takes them, each UPDATE behind the image words it
    needs, with reads of poll going on meanwhile; the model follows by replay."""
    reads = []
    stop = Event()
    poller = cocotb.start_soon(poll_reads(bench, poll, stop, reads))
    writes, sent = [], []
    for number, (seg, value) in enumerate(items):
        image = await bench.set_image(seg, value, wait=False)
        if image is not None:
            writes.append(image)
        burst, value_sent = await bench.send_update(seg, f"{label} update {number} ({SEG_NAMES[seg]} {value:#x})",
                                                    wait=False)
        writes.append(burst)
        sent.append(Sent(seg, value_sent, burst))
    await bench.axi.result(writes[-1])
    await bench.cycles(linger)
    stop.set()
    await poller
    bench.problems += stream_problems(writes)
    bench.problems += replay(bench.registers, sent, reads, label)
    bench.dut._log.info(f"{label}: {len(items)} updates in {writes[-1].resp_cycle - writes[0].address_cycle} cycles, "
                        f"{len(reads)} reads beside them")
    return writes, reads


async def read_instruction(bench, address, label):
    """INS_ADDR moved to address (an update that stores nothing) and the instruction read back."""
    state = bench.registers.worlds[0].state
    await bench.update(MBIST, mbist_value(ins_addr=address, bg_index=state["bg_index"]),
                       label=f"INS_ADDR {address}")
    await bench.read_check(f"{label}, instruction {address}", MBIST, (0,))


@cocotb.test()
async def test_back_to_back_updates(dut):
    """Two streams of UPDATE writes to every segment, each write offered as soon as the port can take it
    and reads of the segment views going on beside them. Every read is checked against the model at its
    cycle, and so is the state after each stream: the capture fields of a write, its replacement and a
    write-back; instructions and a background word; START, a second START and an instruction write while
    the run goes (refused), a fuse write while MBIST runs (refused); MEM_SEL inside and past the list;
    LBIST fields, a START refused as it arrives and the fields again; top CLEAR; host CLEAR_COUNTERS and
    KEEP, twice in a row. The second stream has RELOAD, a fuse write and START refused while the reload
    runs, an instruction write accepted then, MEM_SEL, CLEAR_COUNTERS and a capture CLEAR."""
    bench = Bench(dut, 101)
    rng = bench.rng
    await bench.start(fuse_array(rng))
    await bench.counters_up()
    await bench.load_program()
    await bench.read_all("before the streams")
    first, second, third = (rng.getrandbits(15) for _ in range(3))
    background = rng.getrandbits(32)
    seed = rng.getrandbits(64) | 1
    expected, later = rng.getrandbits(32), rng.getrandbits(32)
    capture = capture_value(3, 5, 200, 300, 0x5, 0x9C)
    settled = capture_value(7, 5, 200, 300, 0x5, 0x9C)
    start = mbist_value(12, first, bg_index=1, bg_data=background, start=True)
    items = [
        (TOP, TOP_CLEAR),
        (HOST, CLEAR_COUNTERS | KEEP),
        (HOST, CLEAR_COUNTERS | KEEP),
        (CAP, capture),
        (CAP, settled),
        (CAP, settled),
        (MBIST, mbist_value(12, first, ins_write=True)),
        (MBIST, mbist_value(13, second, ins_write=True)),
        (MBIST, mbist_value(12, first, bg_index=1, bg_data=background, bg_write=True)),
        (MBIST, start),
        (MBIST, start),
        (MBIST, mbist_value(14, third, ins_write=True, bg_index=1, bg_data=background)),
        (FUSE, fuse_value(30, 5)),
        (BIRA, 2),
        (BIRA, 9),
        (LBIST, lbist_value(3, seed, expected)),
        (LBIST, lbist_value(3, 0, expected, start=True)),
        (LBIST, lbist_value(3, seed, later)),
        (TOP, TOP_CLEAR),
        (HOST, 0),
    ]
    await send_stream(bench, items, "first stream")
    bench.check(to_int(dut.sts_mbist_busy) == 1, "stimulus: the run ended before the first stream did")
    await bench.wait_pin(dut.sts_mbist_busy, 0, "the MBIST run never ended")
    await bench.read_all("after the first stream")
    for address in FREE_ADDRESSES:
        await read_instruction(bench, address, "after the first stream")

    items = [
        (FUSE, fuse_value(20, LONG_SENSE, reload=True)),
        (FUSE, fuse_value(25, LONG_SENSE)),
        (MBIST, mbist_value(14, third, ins_write=True, bg_index=1, bg_data=background, start=True)),
        (MBIST, mbist_value(14, third, ins_write=True, bg_index=1, bg_data=background)),
        (BIRA, 1),
        (HOST, CLEAR_COUNTERS),
        (CAP, settled | 1 << 52),
    ]
    await bench.counters_up()
    await send_stream(bench, items, "second stream")
    bench.check(to_int(dut.sts_repair_done) == 0, "stimulus: the reload ended before the second stream did")
    await bench.wait_pin(dut.sts_repair_done, 1, "the reload never ended")
    await bench.read_all("after the second stream")
    for address in FREE_ADDRESSES:
        await read_instruction(bench, address, "after the second stream")
    for memory in range(len(stress.memory.MEMS)):
        await bench.update(BIRA, memory)
        await bench.read_segment(f"BIRA view of memory {memory} after the reload", BIRA)
    bench.finish("back-to-back updates")


async def aligned_read(bench, update, address, length, label):
    """A read of length words at address whose address handshake comes in the cycle of the response
    handshake of update, a write already sent. The master's response channel is held off and the read
    address is driven here, just after each rising clk edge, so that the bench's monitor sees both
    handshakes; the read is registered with the master as its own reads are."""
    axi = bench.axi
    dut = bench.dut
    record = fr_axi.Burst(False, address, length, INCR, SIZE_WORD, 0, 0)
    record.label = label
    rif = axi.read_if
    async with axi._read_lock:
        rif.in_flight_operations += 1
        rif._idle.clear()
        axi._reads.append(record)
        axi.bursts.append(record)
        bench.bursts.append(record)
        rif.active_id[0] += 1
        rif.tag_context_manager.start_cmd(0, AxiReadRespCmd(address, 4 * length, SIZE_WORD, length,
                                                            AxiProt.NONSECURE, [length], Event()))
        offered = False
        for _ in range(WATCHDOG):
            await RisingEdge(dut.clk)
            await Timer(1, unit="ps")
            if record.address_cycle is not None:
                break
            if offered or to_int(dut.axi_bvalid) == 1:
                dut.axi_araddr.value = address
                dut.axi_arlen.value = length - 1
                dut.axi_arsize.value = SIZE_WORD
                dut.axi_arburst.value = INCR
                dut.axi_arid.value = 0
                dut.axi_arvalid.value = 1
                offered = True
                await Timer(1, unit="ps")
                both = to_int(dut.axi_arready) == 1 and to_int(dut.axi_bvalid) == 1
                dut.axi_bready.value = int(both)
                if not both:
                    continue
                # both handshakes on the coming edge; the monitor logs them at the falling edge
                await RisingEdge(dut.clk)
                await Timer(1, unit="ps")
                dut.axi_arvalid.value = 0
                dut.axi_bready.value = 0
                break
        else:
            raise AssertionError(f"{label}: no write response within {WATCHDOG} cycles")
    axi.write_if.b_channel.pause = False
    await axi.result(update)
    await axi.result(record)
    return record


async def update_then_read(bench, seg, value, word, length, label, outcome=None):
    """An UPDATE whose response handshake comes in the cycle of the address handshake of a read of
    length view words of seg from word; the read is checked against the model with the update in."""
    axi = bench.axi
    await bench.set_image(seg, value)
    axi.write_if.b_channel.pause = True
    # the response channel's ready follows a pause from the second edge on
    await bench.cycles(3)
    update, sent = await bench.send_update(seg, f"UPDATE {SEG_NAMES[seg]} ({label})", wait=False)
    read = await aligned_read(bench, update, view_address(seg, word), length,
                              f"read of {SEG_NAMES[seg]} ({label})")
    bench.check(read.address_cycle == update.resp_cycle,
                f"{label}: stimulus: the read's address was taken in cycle {read.address_cycle}, the response "
                f"in cycle {update.resp_cycle}")
    bench.registers.deliver(seg, sent, outcome=outcome)
    worlds = bench.registers.closure()
    for number, beat in enumerate(read.beats):
        keep = [world for world in worlds if bench.registers.matches(world, seg, word + number, beat.data)]
        if not keep:
            bench.problems.append(bench.registers.explain(f"{label}, read in the response cycle", seg, word + number,
                                                          beat.data, worlds))
            keep = worlds
        worlds = bench.registers.closure(keep)
    bench.registers.worlds = worlds
    bench.dut._log.info(f"{label}: response {update.resp_cycle - update.w_cycles[0]} cycles after the UPDATE beat, "
                        f"read " + " ".join(f"{beat.data:08x}" for beat in read.beats))
    return read


async def configure(bench):
    """A CONFIG with every node in normal mode and a MASK that hides the X chains, from the pads."""
    model = bench.scan.model
    configs = random_configs(bench.rng, bench.scan.num_nodes, shifts=bench.scan.chain_len + 2, warmup=1,
                             enable=1.0)
    bench.scan.submit(model.config_packet(configs))
    bench.scan.submit(model.mask_packet(x_free_masks(model)))
    await bench.scan.quiet(cycles=16, timeout=20000)
    bench.registers.set_head(model)


@cocotb.test()
async def test_read_in_response_cycle(dut):
    """A read whose address handshake comes in the cycle of an UPDATE's response handshake shows the
    update's effect, for every segment: top CLEAR clears CLK_RESET_SEEN; host and capture updates show
    their fields and PENDING (held by a packet cut on the pads) or their effect; a write-back of the host
    fields read stays ignored; an instruction and a background word read back; START gives BUSY with DONE
    cleared, and REFUSED while running or before REPAIR_DONE; fuse writes are refused while MBIST or the
    fuse controller is busy, and RELOAD gives BUSY with REPAIR_DONE low; MEM_SEL gives the new memory's
    view; LBIST fields read back, a START with SEED 0 gives REFUSED and a START behind a cut packet gives
    PENDING, and its run then passes."""
    bench = Bench(dut, 102)
    rng = bench.rng
    await bench.start(fuse_array(rng))
    await configure(bench)
    await bench.counters_up()
    await bench.load_program()

    await update_then_read(bench, TOP, TOP_CLEAR, 0, 1, "top CLEAR")
    await update_then_read(bench, HOST, CLEAR_COUNTERS, 0, 2, "CLEAR_COUNTERS")
    await update_then_read(bench, CAP, capture_value(4, 6, 150, 250), 0, 2, "capture fields")
    await bench.read_all("quiet updates")

    # A packet cut on the pads holds host and capture updates. The capture settings keep one pulse in
    # every domain, which the mask of the logic BIST run below is made for.
    await bench.counters_up()
    words = await bench.cut_packet()
    await update_then_read(bench, HOST, CLEAR_COUNTERS | SOURCE | KEEP, 0, 2, "SOURCE, KEEP and CLEAR_COUNTERS held")
    await update_then_read(bench, HOST, SOURCE | KEEP, 0, 2, "host write-back held")
    await update_then_read(bench, CAP, capture_value(2, 9, 120, 220), 0, 2, "capture fields held")
    await bench.read_check("while held", "status")
    await bench.end_packet(words)
    await bench.read_all("held updates applied")
    await update_then_read(bench, HOST, 0, 0, 2, "SOURCE 0")
    await bench.read_all("SOURCE 0 applied")

    # MBIST
    await update_then_read(bench, MBIST, mbist_value(12, 0x1234, ins_write=True), 0, 1, "INS_WRITE")
    background = rng.getrandbits(32)
    await update_then_read(bench, MBIST, mbist_value(12, 0x1234, bg_index=2, bg_data=background, bg_write=True), 0, 2,
                           "BG_WRITE")
    start = mbist_value(12, 0x1234, bg_index=2, bg_data=background, start=True)
    await bench.update(MBIST, start, label="first START")
    await bench.wait_pin(dut.sts_mbist_busy, 0, "the first MBIST run never ended")
    await bench.read_all("first run ended")
    await update_then_read(bench, MBIST, start, 1, 2, "START after a run")
    await update_then_read(bench, MBIST, start, 1, 2, "START while running")
    await update_then_read(bench, FUSE, fuse_value(33, 4), 0, 1, "fuse write while MBIST runs")
    bench.check(to_int(dut.sts_mbist_busy) == 1, "stimulus: the run ended before the refused writes")
    await bench.wait_pin(dut.sts_mbist_busy, 0, "the second MBIST run never ended")
    await bench.read_all("second run ended")

    # fuse
    await update_then_read(bench, FUSE, fuse_value(20, LONG_SENSE, reload=True), 0, 1, "RELOAD")
    await update_then_read(bench, MBIST, start, 1, 2, "START during the reload")
    await update_then_read(bench, FUSE, fuse_value(24, LONG_SENSE), 0, 1, "fuse write during the reload")
    bench.check(to_int(dut.sts_repair_done) == 0, "stimulus: the reload ended before the refused writes")
    await bench.wait_pin(dut.sts_repair_done, 1, "the reload never ended")
    await bench.read_all("reload ended")

    # BIRA
    for memory in (2, 3, 0, 1):
        await update_then_read(bench, BIRA, memory, 0, 3, f"MEM_SEL {memory}")

    # logic BIST
    seed, patterns = rng.getrandbits(64) | 1, 2
    await update_then_read(bench, LBIST, lbist_value(patterns, seed, rng.getrandbits(32)), 0, 4, "LBIST fields")
    await update_then_read(bench, LBIST, lbist_value(patterns, 0, 0, start=True), 3, 1, "START with SEED 0")
    words = await bench.cut_packet()
    plan = copy.deepcopy(bench.scan.model)
    returned = plan.feed(words)
    run = lbist.run(plan, seed, patterns)
    bench.check(not run.unknown, f"stimulus: signature bits {run.unknown:#x} unknown")
    outcome = (("lb_decide", "granted"), ("lb_end", 1, run.completed, run.signature))
    await update_then_read(bench, LBIST, lbist_value(patterns, seed, run.signature, start=True), 3, 1,
                           "START behind a cut packet", outcome=outcome)
    bench.scan.submit(words[1:], model=False)
    bench.scan.model = plan
    bench.scan.expected += returned + run.returned
    bench.registers.release()
    await bench.wait_pin(dut.sts_lbist_busy, 1, "the run was never granted", limit=20000)
    await bench.wait_pin(dut.sts_lbist_busy, 0, "the run never ended")
    await bench.scan.quiet(cycles=16, timeout=20000)
    bench.registers.set_head(plan)
    await bench.read_all("run ended")
    bench.finish("read in the response cycle")


# TAP and AXI updates meeting

def compress(values):
    out = []
    for value in values:
        if not out or out[-1] != value:
            out.append(value)
    return out


def shadow_bits(seg, value):
    value &= (1 << WRITE_BITS[seg]) - 1
    for bit in ACTION_BITS[seg]:
        value &= ~(1 << bit)
    return value


def segnet_scan(jtag, seg, tap_value):
    """TMS and TDI of a SEGNET scan that writes tap_value into seg, with TCK running on after Update-DR so
    that the update crosses, and the index of the TCK edge that enters Update-DR."""
    vector, length = jtag.segnet_vector({seg: tap_value})
    tms, tdi = FrJtag.ir_sequence(IR_SEGNET)
    dr_tms, dr_tdi, _, update_edge = FrJtag.dr_sequence(length, vector)
    return tms + dr_tms + [0] * 12, tdi + dr_tdi + [0] * 12, update_edge + len(tms)


async def meet_trial(bench, seg, tap_value, offset, count, poll_word):
    """A SEGNET scan that writes tap_value into seg, with count UPDATEs of seg sent back to back from offset
    clk cycles after the TCK edge that enters Update-DR, and a FIXED read burst of 256 beats of view word
    poll_word started on that edge. Returns (the UPDATE writes, the read burst)."""
    jtag = bench.jtag
    tms, tdi, update_edge = segnet_scan(jtag, seg, tap_value)
    done = {}

    async def axi_side():
        done["poll"] = await bench.read(view_address(seg, poll_word), 256, kind=FIXED, label="poll", wait=False)
        for _ in range(offset):
            await FallingEdge(bench.dut.clk)
        done["writes"] = [(await bench.send_update(seg, f"UPDATE {number + 1} at offset {offset}", wait=False))[0]
                          for number in range(count)]

    def at_rise(index):
        if index == update_edge:
            done["task"] = cocotb.start_soon(axi_side())

    await jtag.bitbang(tms, tdi, at_rise)
    jtag.synced_idle()
    jtag.shadow[seg] = shadow_bits(seg, tap_value)
    await done["task"]
    for burst in done["writes"] + [done["poll"]]:
        await bench.axi.result(burst)
    return done["writes"], done["poll"]


def single_view(registers, seg, word):
    views = {registers.word_view(world.state, seg, word)[0] for world in registers.closure()}
    if len(views) != 1:
        raise AssertionError(f"testbench: the model leaves view word {word} of {SEG_NAMES[seg]} open")
    return views.pop()


def order_sequences(registers, seg, word, tap_value, axi_values):
    """For each place of the TAP update among the AXI updates: the view word before and after each update
    in that order, and the histories at the end."""
    orders = {}
    for place in range(len(axi_values) + 1):
        trial = copy.deepcopy(registers)
        sequence = list(axi_values)
        sequence.insert(place, None)
        values = [single_view(trial, seg, word)]
        for value in sequence:
            if value is None:
                trial.deliver(seg, tap_value, tap=True)
            else:
                trial.deliver(seg, value)
            values.append(single_view(trial, seg, word))
        orders[place] = (values, trial.worlds)
    return orders


def match_order(orders, beats):
    seen = compress(beats)
    return next((place for place, (values, _) in orders.items() if compress(values) == seen), None)


def order_text(orders, beats):
    return (" -> ".join(f"{value:#x}" for value in compress(beats)) + "; the orders give "
            + "; ".join(" -> ".join(f"{value:#x}" for value in compress(values)) for values, _ in orders.values()))


def place_problems(label, places):
    """The TAP update's place among the AXI updates can only move earlier as the writes start later, give
    or take the few cycles by which the TCK phase moves the crossing."""
    problems = []
    for index, (offset, place) in enumerate(places):
        for later, after in places[index + 1:]:
            if after > place and later - offset > 3:
                problems.append(f"{label}: the TAP update came after {place} UPDATEs with the writes started at "
                                f"offset {offset}, but after {after} at offset {later}")
    return problems


async def read_upd_count(bench, label):
    value = (await bench.read_check(label, TOP, (0,)))[0]
    return field(value, *TOP_UPD_COUNT)


@cocotb.test()
async def test_tap_meets_axi_capture(dut):
    """A TAP update and an AXI UPDATE of the capture segment with other values, the UPDATE sent from 0 to
    44 clk cycles after the TCK edge that enters Update-DR, so that it lands before, with and after the
    TAP update. A read burst of the capture fields in every cycle must show both updates applied, whole
    and in one order, the final value the later one's. A beat fetched on the edge after the UPDATE's response
    handshake or later shows the UPDATE, as the first beat of a read whose address comes with that response
    does, and one fetched more than UPD_GAP cycles before that response does not. UPD_COUNT moves by one per
    trial, and both orders are seen."""
    bench = Bench(dut, 103)
    rng = bench.rng
    await bench.start()
    jtag = bench.jtag
    await jtag.open(1 << SEG_CAP)
    await jtag.idle(16)
    places = []
    for offset in range(45):
        tap_value = capture_value(10 + offset, 100 + offset, 200 + offset, 300, 0xF, rng.getrandbits(8))
        axi_value = capture_value(60 + offset, 150 + offset, 400 + offset, 301, 0x5, rng.getrandbits(8))
        await bench.set_image(CAP, axi_value)
        count = await read_upd_count(bench, f"offset {offset}, before")
        bench.registers.settle()
        orders = order_sequences(bench.registers, CAP, 0, tap_value, [bench.port.image & am.write_mask(CAP)])
        writes, poll = await meet_trial(bench, CAP, tap_value, offset, 1, 0)
        bench.port.update(CAP)
        beats = [beat.data for beat in poll.beats]
        place = match_order(orders, beats)
        if place is None:
            bench.problems.append(f"offset {offset}: the capture fields read {order_text(orders, beats)}")
            break
        places.append((offset, place))
        values, worlds = orders[place]
        bench.registers.worlds = worlds
        # values: before, then after each update in order
        axi_position = 2 if place == 0 else 1
        response = writes[0].resp_cycle
        for beat, fetch in zip(poll.beats, fr_axi.fetch_edges(poll)):
            position = values.index(beat.data)
            if fetch >= response + 2 and position < axi_position:
                bench.problems.append(f"offset {offset}: fetch edge {fetch}, {fetch - response} after the UPDATE's "
                                      f"response, the capture fields read {beat.data:#x}, from before it")
                break
            if fetch < response - UPD_GAP and position >= axi_position:
                bench.problems.append(f"offset {offset}: fetch edge {fetch}, {response - fetch} before the UPDATE's "
                                      f"response, the capture fields already read its {beat.data:#x}")
                break
        after = await read_upd_count(bench, f"offset {offset}, after")
        bench.check((after - count) % 16 == 1, f"offset {offset}: UPD_COUNT moved from {count} to {after}")
        await bench.read_check(f"offset {offset}, after", CAP, (0, 1))
        if bench.problems:
            break
    dut._log.info(f"(offset, AXI updates before the TAP one): {places}")
    bench.problems += place_problems("capture", places)
    if not bench.problems and {place for _, place in places} != {0, 1}:
        bench.problems.append(f"stimulus: the sweep saw the TAP update after {sorted({p for _, p in places})} "
                              f"UPDATEs only")
    bench.finish("TAP and AXI updates of the capture segment")


@cocotb.test()
async def test_tap_in_update_gap(dut):
    """A TAP update and two back-to-back AXI UPDATEs of the MBIST segment: the TAP one writes instruction 3
    and background word 1, the AXI ones instruction 5 and background word 1 with other data. The UPDATEs
    start from 0 to 44 clk cycles after the TCK edge that enters Update-DR, so that the TAP update comes
    before them, inside the gap after the first (where it waits in its one-entry register and goes ahead
    of the second) and after both. A read burst in every cycle shows the order; every instruction is
    written whole and the background word holds the later of the two writes. The TAP update's place can
    only move earlier as the UPDATEs start later, and all three places are seen."""
    bench = Bench(dut, 104)
    rng = bench.rng
    await bench.start()
    jtag = bench.jtag
    await bench.load_program()
    await jtag.open(1 << SEG_MBIST)
    await jtag.idle(16)
    places = []
    for offset in range(45):
        tap_value = mbist_value(3, rng.getrandbits(15), True, 1, rng.getrandbits(32), True)
        axi_value = mbist_value(5, rng.getrandbits(15), True, 1, rng.getrandbits(32), True)
        await bench.set_image(MBIST, axi_value)
        count = await read_upd_count(bench, f"offset {offset}, before")
        bench.registers.settle()
        sent = bench.port.image & am.write_mask(MBIST)
        orders = order_sequences(bench.registers, MBIST, 0, tap_value, [sent, sent])
        writes, poll = await meet_trial(bench, MBIST, tap_value, offset, 2, 0)
        bench.port.update(MBIST)
        bench.port.update(MBIST)
        beats = [beat.data for beat in poll.beats]
        place = match_order(orders, beats)
        if place is None:
            bench.problems.append(f"offset {offset}: MBIST word 0 read {order_text(orders, beats)}")
            break
        places.append((offset, place))
        bench.registers.worlds = orders[place][1]
        bench.problems += stream_problems(writes)
        after = await read_upd_count(bench, f"offset {offset}, after")
        bench.check((after - count) % 16 == 1, f"offset {offset}: UPD_COUNT moved from {count} to {after}")
        for address in (3, 5):
            await read_instruction(bench, address, f"offset {offset}")
        await bench.read_check(f"offset {offset}, background word 1", MBIST, (0, 1))
        if bench.problems:
            break
    dut._log.info(f"(offset, AXI updates before the TAP one): {places}")
    bench.problems += place_problems("MBIST", places)
    if not bench.problems and {place for _, place in places} != {0, 1, 2}:
        bench.problems.append(f"stimulus: the sweep saw the TAP update after {sorted({p for _, p in places})} "
                              f"UPDATEs only")
    bench.finish("TAP update in the gap of AXI updates")


# host read-back while a SOURCE change waits

def check_capture(bench, label, seg, captured):
    """A TAP capture of seg against the model, word by word."""
    for word in range(-(-SEG_BITS[seg] // 32)):
        problem = bench.registers.observe(label, seg, word, word_of(captured, word))
        if problem:
            bench.problems.append(problem)
            return


async def tap_write(bench, label, value=None):
    """A SEGNET scan of the open host segment that shifts in value (the shadow when None); its capture is
    checked, and the model takes the update once it has crossed."""
    jtag = bench.jtag
    writes = {} if value is None else {SEG_HOST: value}
    captured = (await jtag.segnet(writes))[SEG_HOST]
    check_capture(bench, f"{label}, TAP capture", HOST, captured)
    bench.registers.deliver(HOST, jtag.shadow[SEG_HOST], tap=True)
    await jtag.idle(16)


async def capture_update(bench):
    """Select-DR, Capture-DR, Exit1-DR, Update-DR and no shift: the host segment takes back exactly what it
    captured."""
    jtag = bench.jtag
    captured = {world.state["host_shadow"] << 2 for world in bench.registers.closure()}
    if len(captured) != 1:
        raise AssertionError("testbench: the model leaves the host fields open")
    await jtag.bitbang([1, 0, 1, 1, 0])
    jtag.synced_idle()
    bench.registers.deliver(HOST, captured.pop(), tap=True)
    await jtag.idle(16)


async def pads_wait(bench, label):
    """A STATUS offered on the pads waits while SOURCE is 1; returns its words."""
    words = packet(STATUS, 0, [bench.rng.getrandbits(32) for _ in range(bench.scan.num_nodes)])
    taken = len(bench.scan.accepted)
    bench.scan.submit(words, model=False)
    await bench.cycles(400)
    bench.check(len(bench.scan.accepted) == taken,
                f"{label}: the pads took {len(bench.scan.accepted) - taken} words while SOURCE was 1")
    bench.check(to_int(bench.dut.in_ready) == 0, f"{label}: in_ready high while SOURCE is 1")
    return words


async def pads_taken(bench, words):
    """Words already on the pads are taken and return as the model says."""
    bench.scan.expected += bench.scan.model.feed(words)
    await bench.scan.quiet(cycles=16, timeout=20000)
    bench.registers.set_head(bench.scan.model)


@cocotb.test()
async def test_host_readback_while_source_pending(dut):
    """SOURCE 1 written while a packet is cut on the pads waits for the quiet point, with SOURCE reading 1
    and SOURCE_ACTIVE 0. A read-back scan that shifts back the values read, a scan that captures and
    updates with no shift, and an AXI read-modify-write of the host segment are all ignored, so the change
    stays pending and is applied once the packet ends; the pads then wait until SOURCE 0 is applied. The
    first time SOURCE is written from AXI, the second from the TAP. Last, a write of SOURCE 0 while SOURCE
    1 waits replaces it, and the pads go on."""
    bench = Bench(dut, 105)
    await bench.start()
    await configure(bench)
    jtag = bench.jtag
    await jtag.open(1 << SEG_HOST)
    await jtag.idle(16)

    # from AXI, read back by the TAP
    words = await bench.cut_packet()
    await bench.update(HOST, SOURCE | KEEP, label="SOURCE 1 from AXI")
    seen = (await bench.read_check("SOURCE 1 from AXI held", HOST, (0, 1)))[0]
    jtag.shadow[SEG_HOST] = seen & am.write_mask(HOST)
    await tap_write(bench, "read-back scan")
    await bench.read_check("after the read-back scan", HOST, (0, 1))
    await capture_update(bench)
    await bench.read_check("after the capture and update", HOST, (0, 1))
    await bench.read_check("SOURCE 1 from AXI held", "status")
    await bench.read_check("TAP updates counted", TOP, (0,))
    await bench.end_packet(words)
    await bench.read_all("SOURCE 1 from AXI applied")
    offered = await pads_wait(bench, "SOURCE 1 from AXI")
    await bench.update(HOST, 0, label="SOURCE 0 from AXI")
    await pads_taken(bench, offered)
    await bench.read_all("SOURCE 0 from AXI applied")

    # from the TAP, read-modify-write by AXI
    words = await bench.cut_packet()
    await tap_write(bench, "SOURCE 1 from the TAP", SOURCE | KEEP)
    seen = (await bench.read_check("SOURCE 1 from the TAP held", HOST, (0,)))[0]
    await bench.write(fr_axi.IMAGE, [seen], "IMAGE 0 from the host view")
    bench.port.image_write(0, seen)
    _, sent = await bench.send_update(HOST, "UPDATE host, read-modify-write")
    bench.registers.deliver(HOST, sent)
    await bench.read_check("after the read-modify-write", HOST, (0, 1))
    await tap_write(bench, "TAP read-back after the read-modify-write")
    await bench.read_check("SOURCE 1 from the TAP held", "status")
    await bench.end_packet(words)
    await bench.read_all("SOURCE 1 from the TAP applied")
    offered = await pads_wait(bench, "SOURCE 1 from the TAP")
    await tap_write(bench, "SOURCE 0 from the TAP", 0)
    await pads_taken(bench, offered)
    await bench.read_all("SOURCE 0 from the TAP applied")

    # a change withdrawn while it waits
    words = await bench.cut_packet()
    await bench.update(HOST, SOURCE, label="SOURCE 1 to withdraw")
    await bench.update(HOST, 0, label="SOURCE 0 over it")
    await bench.read_check("SOURCE 0 over a pending SOURCE 1", HOST, (0, 1))
    await bench.end_packet(words)
    await bench.read_all("withdrawn change applied")
    bench.scan.submit(packet(STATUS, 0, [0] * bench.scan.num_nodes))
    await bench.scan.quiet(cycles=16, timeout=20000)
    bench.registers.set_head(bench.scan.model)
    await bench.read_all("pads after the withdrawn change")
    bench.finish("host read-back while a SOURCE change waits")


# cocotb tests that fail on the current design, with the reason
KNOWN_FAILURES = {}


@pytest.mark.parametrize("num_nodes", [2])
def test_axi_updates(num_nodes):
    run_cocotb("test_axi_updates", f"tb_n{num_nodes}", num_nodes=num_nodes,
               testcase=cocotb_tests(globals(), leave_out=KNOWN_FAILURES))


if KNOWN_FAILURES:
    @pytest.mark.parametrize("case", [
        pytest.param(case, marks=pytest.mark.xfail(strict=True, raises=AssertionError, reason=reason))
        for case, reason in KNOWN_FAILURES.items()])
    def test_axi_updates_known(case):
        run_known_failure("test_axi_updates", "tb_n2", case, num_nodes=2)
