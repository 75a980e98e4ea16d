# Seeded random stress of the TAP and segment network at the top, with a register model of every segment
import copy
import math
import random

import cocotb
from cocotb.triggers import FallingEdge, ReadOnly, RisingEdge, Timer
from cocotb.utils import get_sim_time

import fr_tap_stress_mem as memory
from fr_jtag import FrJtag
from fr_pads import CLK_PS, NUM_DOMAINS, SCAN_MEM_LIST, ScanBench, to_int
from fr_scan_stimulus import random_configs, x_free_masks
from model.fr_scan_model import CLEAR, FLAG_CAPTURE, FLAG_DISCARD, STATUS, crc8, packet

# TAP

IR_BITS = 4
IR_CAPTURE = 0b0001
IR_IDCODE = 0b0001
IR_SEGNET = 0b1000
IR_SNAPSHOT = 0b1001
IDCODE = 0x1F0DF001

TLR, RTI, SELDR, CAPDR, SHDR, EX1DR, PADR, EX2DR, UPDR, SELIR, CAPIR, SHIR, EX1IR, PAIR, EX2IR, UPIR = range(16)
STATE_NAMES = ["Test-Logic-Reset", "Run-Test/Idle", "Select-DR", "Capture-DR", "Shift-DR", "Exit1-DR", "Pause-DR",
               "Exit2-DR", "Update-DR", "Select-IR", "Capture-IR", "Shift-IR", "Exit1-IR", "Pause-IR", "Exit2-IR",
               "Update-IR"]
# next state for TMS 0 and TMS 1
NEXT = {
    TLR: (RTI, TLR), RTI: (RTI, SELDR), SELDR: (CAPDR, SELIR), CAPDR: (SHDR, EX1DR), SHDR: (SHDR, EX1DR),
    EX1DR: (PADR, UPDR), PADR: (PADR, EX2DR), EX2DR: (SHDR, UPDR), UPDR: (RTI, SELDR), SELIR: (CAPIR, TLR),
    CAPIR: (SHIR, EX1IR), SHIR: (SHIR, EX1IR), EX1IR: (PAIR, UPIR), PAIR: (PAIR, EX2IR), EX2IR: (SHIR, UPIR),
    UPIR: (RTI, SELDR),
}

# segments, numbered from the TDO end
TOP, HOST, CAP, MBIST, BIRA, FUSE, LBIST = range(7)
NUM_SEGS = 7
SEG_BITS = {TOP: 32, HOST: 64, CAP: 64, MBIST: 96, BIRA: 96, FUSE: 64, LBIST: 176}
WRITE_BITS = {TOP: 1, HOST: 4, CAP: 53, MBIST: 62, BIRA: 4, FUSE: 14, LBIST: 114}
SEG_NAMES = ["top", "host", "capture", "MBIST", "BIRA", "fuse", "LBIST"]

# capture segment write fields as (lsb, width, reset value)
CAP_FIELDS = {"SETTLE": (0, 8, 1), "WINDOW": (8, 8, 1), "TIMEOUT": (16, 12, 100), "RELEASE": (28, 12, 100),
              "DOMAIN_EN": (40, 4, 0xF), "PULSES": (44, 8, 0)}
CAP_FIELD_MASK = (1 << 52) - 1
CAP_CLEAR = 52
CAP_RESET = sum(reset << lsb for lsb, _, reset in CAP_FIELDS.values())
PULSE_RESET = 20
SENSE_RESET = 2

# MBIST segment
MB_START = 0
MB_INS_WRITE = 5
MB_BG_WRITE = 26
MB_FIELD_MASK = ((1 << 20) - 1) << 6 | ((1 << 35) - 1) << 27

# LBIST segment. The stress sets START only with PATTERNS or SEED at zero, which is refused as it
# arrives, so no start is ever pending and every status bit but REFUSED stays low.
LB_START = 0
LB_ABORT = 1
LB_PATTERNS = (2, 16)
LB_SEED = (18, 64)
LB_EXPECTED = (82, 32)
LB_FIELD_MASK = (1 << 114) - 4
LB_REFUSED = 119

# The capture segment is a shadow register: its fields read back the values last written, pending or in
# effect, and an update is ignored only when it sets no action and writes exactly what they read back.
# False models the earlier rule, in which they read the values in effect and an update equal to those
# was ignored.
CAPTURE_READS_PENDING = True

# host segment: the actions, and SOURCE and KEEP, shadow fields like the capture fields, whose values in
# effect read at SOURCE_ACTIVE and KEEP_ACTIVE
HOST_ACTIONS = 3
HOST_SOURCE = 2
HOST_KEEP = 3
HOST_SOURCE_ACTIVE = 60
HOST_KEEP_ACTIVE = 61

# the scan build's memory list: one 16 x 4 x 8 memory per group, all tested in step 0
NUM_MEMS = len(SCAN_MEM_LIST)
MEM_ROWS = 16
MEM_COLS = 4

TCK_NS = 20
CLK_NS = CLK_PS / 1000

# Crossing pace: the k updates of one scan are delivered within 6k - 3 TCK cycles of its Update-DR edge,
# and a clk side change shows in a Capture-DR at most STATUS_LAG TCK cycles later. A later Update-DR that
# writes segments comes no sooner than both allow, so that its updates never meet queued ones, and the
# model then takes every earlier update as delivered. Only op_queue_meet breaks the rule, on purpose.
TCK_PER_UPDATE = 6
TCK_UPDATE_BASE = -3
STATUS_LAG = 9

# clk reset seen from TCK. The TCK side learns of an rst_n fall through its own synchronizer, so a
# Capture-DR on one of the first RESET_EDGES TCK edges after the fall reads either the status from before
# it or the reset view, and later ones the reset view. The first snapshot after the reset must show in a
# Capture-DR RESET_SNAPSHOT TCK cycles after rst_n rises.
RESET_EDGES = 2
RESET_SNAPSHOT = 10

# A clk side change shows in a Capture-DR at most STATUS_LAG TCK cycles later, which is STATUS_LAG_CYCLES
# clk cycles. The Capture-DR edge comes up to CAPTURE_SKEW clk cycles after the cycle count sampled in its
# TCK cycle.
STATUS_LAG_CYCLES = math.ceil(STATUS_LAG * TCK_NS / CLK_NS)
CAPTURE_SKEW = math.ceil(TCK_NS / 2 / CLK_NS) + 1

# The head decides a word at most three pad words after taking it, and the specification fixes neither the
# cycle within a packet in which a drop is counted nor the head pipeline. So a head state may show from
# the pads taking the first word of the packet that causes it, and must show once the pads have taken that
# packet's last word, plus one TCK cycle for the head, plus the status lag.
HEAD_LATE_CYCLES = math.ceil(TCK_NS / CLK_NS) + STATUS_LAG_CYCLES

# The capture table gives every event in exact cycles from the request rising. The pads log the request one
# cycle late, and the TIMEOUT edge is not in the table, so each event gets CAPTURE_SLACK cycles either way.
CAPTURE_SLACK = 3

# status reads aimed into a burst while the pads still hold words
BURST_READS = 6

# fault sets drawn for a run that must leave a new repair, and the PROGRAMs that must burn fuses per seed
FAULT_DRAWS = 8
BURN_FLOOR = 1

# reload length: 127 sensed words, E at most 58 x (NUM_MEMS + 2), and at most 42 repair register bits
# a memory
FUSE_WORDS = 127
RELOAD_WORD_CYCLES = 36
RELOAD_SLOT_CYCLES = 58
REPAIR_BITS_MAX = 42


def delivery_cycles(updates):
    """TCK cycles from an Update-DR edge by which all of its updates have reached the clk side."""
    return TCK_PER_UPDATE * updates + TCK_UPDATE_BASE if updates else 0


def settled_gap(updates):
    """TCK cycles from an Update-DR edge after which every Capture-DR shows all of its updates."""
    return delivery_cycles(updates) + STATUS_LAG


def bits(value, lsb, width):
    return (value >> lsb) & ((1 << width) - 1)


def put(value, lsb, width, new):
    mask = ((1 << width) - 1) << lsb
    return (value & ~mask) | ((new << lsb) & mask)


class TestbenchError(Exception):
    """The stress broke one of its own rules; never a finding about the design."""


class PlanRejected(Exception):
    """A planned sequence would write unknown bits or start an unsafe March program."""


class GapTooShort(Exception):
    def __init__(self, needed):
        super().__init__(f"{needed} more TCK cycles needed")
        self.needed = needed


# March programs

def program_operations(store):
    total = 0
    for address in range(16):
        total += (store[address] & 3) + 1
        if store[address] >> 14 & 1:
            break
    return total


def random_program(rng, elements, long_run=False):
    kind = rng.randrange(4)
    written = None
    words = []
    for index in range(elements):
        ops = rng.randint(3, 4) if long_run else rng.randint(1, 4)
        word = (ops - 1) | rng.randint(0, 1) << 10 | rng.randint(0, 1) << 11 | kind << 12
        for op in range(ops):
            if written is None or rng.random() < 0.4:
                written = rng.randint(0, 1)
                word |= written << (3 + 2 * op)
            else:
                word |= 1 << (2 + 2 * op) | written << (3 + 2 * op)
        if index == elements - 1 and (elements < 16 or rng.random() < 0.5):
            word |= 1 << 14
        words.append(word)
    return words


# clk side state: a dict, copied on every change, so that worlds share nothing

STATE_KEYS = ("reset_view", "upd", "delivered", "seen_reset", "repair_done", "mb_busy", "mb_done", "mb_refused",
              "ins_addr", "bg_index", "store", "background", "status", "mem_sel", "pulse", "sense",
              "fuse_busy", "full", "prog_err", "fuse_refused", "cap_fields", "cap_pending", "host_pending",
              "counters", "configured", "resync", "repairs", "changed", "flags", "array", "mem_fail", "mb_fail",
              "run_next", "stage", "prog_next", "image_busy", "cap_busy", "cap_timeout", "cap_dead", "cap_held",
              "cap_clear_wait", "runs", "lb_fields", "lb_refused", "host_shadow", "host_active")


def reset_state(array=0, runs=0):
    return {
        "reset_view": True, "upd": 0, "delivered": 0, "seen_reset": 1, "repair_done": 0, "mb_busy": 0, "mb_done": 0,
        "mb_refused": 0, "ins_addr": 0, "bg_index": 0, "store": (0,) * 16, "background": (0,) * 5,
        "status": (0,) * NUM_MEMS, "mem_sel": 0, "pulse": PULSE_RESET, "sense": SENSE_RESET,
        "fuse_busy": 1, "full": 0, "prog_err": 0, "fuse_refused": 0, "cap_fields": CAP_RESET, "cap_pending": None,
        "host_pending": None, "counters": (0,) * 6, "configured": False, "resync": False,
        "repairs": (0,) * NUM_MEMS, "changed": (0,) * NUM_MEMS, "flags": (0,) * NUM_MEMS, "array": array,
        "mem_fail": (0,) * NUM_MEMS, "mb_fail": 0, "run_next": None, "stage": 0, "prog_next": None,
        "image_busy": True, "cap_busy": 0, "cap_timeout": 0, "cap_dead": 0, "cap_held": 0, "cap_clear_wait": 0,
        "runs": runs, "lb_fields": 0, "lb_refused": 0, "host_shadow": 0, "host_active": 0,
    }


def state_key(state):
    return tuple(state[key] for key in STATE_KEYS)


def write_fields(state, seg):
    """The write fields of a segment as a read shows them."""
    if seg == CAP:
        if CAPTURE_READS_PENDING and state["cap_pending"] is not None:
            return state["cap_pending"] & CAP_FIELD_MASK
        return state["cap_fields"]
    if seg == MBIST:
        index = state["bg_index"]
        background = state["background"][index] if index < 5 else 0
        return state["ins_addr"] << 6 | state["store"][state["ins_addr"]] << 10 | index << 27 | background << 30
    if seg == BIRA:
        return state["mem_sel"]
    if seg == FUSE:
        return state["pulse"] << 2 | state["sense"] << 10
    if seg == LBIST:
        return state["lb_fields"]
    if seg == HOST:
        return state["host_shadow"] << HOST_SOURCE
    return 0


def reset_view(seg):
    if seg == TOP:
        return 1 << 8 | 1 << 19
    if seg == HOST:
        return 1 << 57
    if seg == CAP:
        return CAP_RESET
    if seg == FUSE:
        return PULSE_RESET << 2 | SENSE_RESET << 10
    return 0


def image_view(s, seg):
    """(value, unknown) of the image fields that a read of seg shows. A reload rebuilds the image record by
    record and a programming pass clears changed bits one memory at a time, so those bits are open then."""
    value = unknown = 0
    busy = s["image_busy"]
    # the fuse controller writes a step's results into the image in an order and at a pace that the
    # specification leaves open, so they stay open until the chain shift can start
    writing = busy or s["stage"] == 1
    programming = s["prog_next"] is not None
    if seg == BIRA:
        for m in range(NUM_MEMS):
            value |= s["status"][m] << (4 + 2 * m)
        if writing:
            unknown |= ((1 << (2 * NUM_MEMS)) - 1) << 4
        m = s["mem_sel"]
        if m < NUM_MEMS:
            value |= s["repairs"][m] << 36 | s["changed"][m] << 80 | s["flags"][m] << 81
            if writing:
                unknown |= ((1 << 44) - 1) << 36 | 3 << 80
            elif programming and m in s["prog_next"][2]:
                unknown |= 1 << 80
    elif seg == FUSE:
        value |= memory.used_slots(s["array"]) << 19
        for m in range(NUM_MEMS):
            value |= s["flags"][m] << (25 + m)
        if busy:
            unknown |= ((1 << 6) - 1) << 19 | ((1 << NUM_MEMS) - 1) << 25
        if programming:
            unknown |= ((1 << 6) - 1) << 19
            if s["prog_next"][1]:
                unknown |= 1 << 15
    elif seg == TOP:
        value |= int(any(status == memory.mm.UNREPAIRABLE for status in s["status"])) << 13
        value |= int(any(s["flags"])) << 16
        if writing:
            unknown |= 1 << 13
        if busy:
            unknown |= 1 << 16
    return value, unknown


def run_fail_unknown(s):
    """MEM_FAIL bits rise as fails arrive, so before the step end a memory that will fail may read either."""
    if not s["mb_busy"] or s["stage"] or s["run_next"] is None:
        return 0
    return sum(bit << m for m, bit in enumerate(s["run_next"][3]))


def fail_open(s):
    """The specification fixes FAIL at the end of a run only, so while a failing run lasts it may read
    either."""
    return bool(s["mb_busy"] and s["run_next"] is not None and any(s["run_next"][3]))


def view(state, seg, traffic, capture_traffic=False):
    """(value, unknown bits) that a Capture-DR of the segment reads in this state."""
    if state["reset_view"]:
        return reset_view(seg), 0
    s = state
    unknown = 0
    pending = int(s["host_pending"] is not None or s["cap_pending"] is not None)
    cap_fault = int(bool(s["cap_timeout"] or s["cap_dead"]))
    if seg == TOP:
        value = (s["upd"] & 15) << 4 | s["seen_reset"] << 8 | s["repair_done"] << 9 | s["mb_busy"] << 10 \
            | s["mb_done"] << 11 | s["mb_fail"] << 12 | s["full"] << 14 | s["prog_err"] << 15 \
            | cap_fault << 18 | int(not s["configured"]) << 19 \
            | int(s["resync"]) << 20 | (s["mb_refused"] | s["fuse_refused"]) << 21 | pending << 22
        extra, unknown = image_view(s, TOP)
        value |= extra
        if fail_open(s):
            unknown |= 1 << 12
        if s["prog_next"] is not None and s["prog_next"][1]:
            unknown |= 1 << 14
        if traffic:
            unknown |= 1 << 19 | 1 << 20
        return value, unknown
    if seg == HOST:
        value = sum(count << (8 + 8 * cause) for cause, count in enumerate(s["counters"]))
        value |= int(s["host_pending"] is not None) << 56 | int(not s["configured"]) << 57 | int(s["resync"]) << 58
        value |= write_fields(s, HOST) | s["host_active"] << HOST_SOURCE_ACTIVE
        if traffic:
            unknown |= ((1 << 48) - 1) << 8 | 1 << 57 | 1 << 58
        if capture_traffic:
            unknown |= 1 << 59
        return value, unknown
    if seg == CAP:
        value = write_fields(s, CAP) | s["cap_dead"] << 56 | s["cap_timeout"] << 60 \
            | int(s["cap_pending"] is not None) << 61 | s["cap_busy"] << 62
        return value, 0
    if seg == MBIST:
        value = write_fields(s, MBIST) | s["mb_busy"] << 62 | s["mb_done"] << 63 | s["mb_fail"] << 64 \
            | s["mb_refused"] << 65
        for m in range(NUM_MEMS):
            value |= s["mem_fail"][m] << (70 + m)
        unknown = run_fail_unknown(s) << 70
        if fail_open(s):
            unknown |= 1 << 64
        return value, unknown
    if seg == BIRA:
        value, unknown = image_view(s, BIRA)
        return value | write_fields(s, BIRA), unknown
    if seg == LBIST:
        return write_fields(s, LBIST) | s["lb_refused"] << LB_REFUSED, 0
    value = write_fields(s, FUSE) | s["fuse_busy"] << 14 | s["full"] << 15 | s["prog_err"] << 16 \
        | s["fuse_refused"] << 17 | s["repair_done"] << 18
    extra, unknown = image_view(s, FUSE)
    return value | extra, unknown


class World:
    """One clk side history consistent with everything seen: its state, the updates still on their way
    in order, and the unit events still to come, each chain in its own order."""

    __slots__ = ("state", "queue", "chains", "captured")

    def __init__(self, state, queue=(), chains=None, captured=None):
        self.state = state
        self.queue = tuple(queue)
        self.chains = dict(chains or {})
        self.captured = captured

    def key(self):
        return state_key(self.state), self.queue, tuple(sorted(self.chains.items())), self.captured

    def clone(self, **changes):
        world = World(self.state, self.queue, self.chains, self.captured)
        for name, value in changes.items():
            setattr(world, name, value)
        return world


def deliver(world, seg, value, context):
    """The world after one segment update reaches the clk side. context holds the stress's flags: a packet
    cut on the pads (in_flight), updates that must not wait behind traffic (forbid_deferred) and the
    memories' stuck-at cells (faults)."""
    in_flight = context.in_flight
    s = dict(world.state)
    chains = dict(world.chains)
    s["upd"] = (s["upd"] + 1) & 15
    s["delivered"] += 1
    if seg == TOP:
        if value & 1:
            s["seen_reset"] = 0
    elif seg == HOST:
        settings = value >> HOST_SOURCE & 3
        if value & HOST_ACTIONS or settings != s["host_shadow"]:
            if settings & 1 and not context.allow_source:
                # the pads stop while SOURCE is 1, so only the source case writes it
                raise PlanRejected("host update with SOURCE 1")
            s["host_pending"] = value & 15
            s["host_shadow"] = settings
            if context.forbid_deferred:
                raise PlanRejected("host update during traffic")
            if not in_flight:
                chains["host"] = ("host_apply",)
    elif seg == CAP:
        clear = value >> CAP_CLEAR & 1
        fields = value & CAP_FIELD_MASK
        if clear or fields != (write_fields(s, CAP) if CAPTURE_READS_PENDING else s["cap_fields"]):
            s["cap_pending"] = value & ((1 << 53) - 1)
            if context.forbid_deferred:
                raise PlanRejected("capture update during traffic")
            if not in_flight:
                chains["cap"] = ("cap_apply",)
    elif seg == MBIST:
        start, ins_write, bg_write = value & 1, value >> MB_INS_WRITE & 1, value >> MB_BG_WRITE & 1
        address, index = bits(value, 6, 4), bits(value, 27, 3)
        # INS_DATA and BG_DATA other than the addressed words count as a change as well
        changed = value & MB_FIELD_MASK != write_fields(s, MBIST)
        if start or ins_write or bg_write or changed:
            if s["mb_busy"] or (start and not s["repair_done"]):
                s["mb_refused"] = 1
            else:
                s["mb_refused"] = 0
                s["ins_addr"] = address
                s["bg_index"] = index
                if ins_write:
                    store = list(s["store"])
                    store[address] = bits(value, 10, 16)
                    s["store"] = tuple(store)
                if bg_write and index < 5:
                    background = list(s["background"])
                    background[index] = bits(value, 30, 16 if index == 4 else 32)
                    s["background"] = tuple(background)
                if start:
                    if not memory.program_reads_written(s["store"]):
                        raise PlanRejected(f"START of a program that reads unwritten data "
                                           f"{[hex(w) for w in s['store']]}")
                    result = memory.run_result(s["store"], s["background"], s["repairs"], s["changed"],
                                               context.faults)
                    if s["prog_next"] is not None and result[1] != s["repairs"]:
                        # a repair that lands while the pass builds its records may or may not be in them
                        raise PlanRejected("START with a new repair during a programming pass")
                    s["mb_busy"], s["mb_done"], s["mb_fail"], s["stage"] = 1, 0, 0, 0
                    s["mem_fail"] = (0,) * NUM_MEMS
                    s["run_next"] = result
                    s["runs"] += 1
                    chains["run"] = ("step_end", "image_written", "run_end")
    elif seg == BIRA:
        s["mem_sel"] = value & 15
    elif seg == FUSE:
        program, reload = value & 1, value >> 1 & 1
        pulse, sense = bits(value, 2, 8), bits(value, 10, 4)
        if program or reload or pulse != s["pulse"] or sense != s["sense"]:
            if s["fuse_busy"] or s["mb_busy"]:
                s["fuse_refused"] = 1
            else:
                s["fuse_refused"] = 0
                s["pulse"], s["sense"] = pulse, sense
                events = ()
                if program:
                    s["full"], s["prog_err"] = 0, 0
                    s["prog_next"] = memory.program_result(s["array"], s["repairs"], s["changed"])
                    if s["prog_next"][2] and not s["prog_next"][1] and pulse not in memory.PULSE_BURNS:
                        raise PlanRejected(f"PROGRAM with a pulse of {pulse} cycles, which the OTP model does not "
                                           f"burn")
                    s["fuse_busy"] = 1
                    events += ("program_end",)
                if reload:
                    s["fuse_busy"], s["repair_done"] = 1, 0
                    if events:
                        events += ("reload_start", "reload_end")
                    else:
                        s["image_busy"] = True
                        events = ("reload_end",)
                if events:
                    chains["fuse"] = events
    elif seg == LBIST:
        start, abort = value >> LB_START & 1, value >> LB_ABORT & 1
        fields = value & LB_FIELD_MASK
        if start and abort:
            # the specification leaves open which of the two decides such an update's REFUSED
            raise PlanRejected("LBIST update with both START and ABORT")
        if start:
            if bits(value, *LB_PATTERNS) and bits(value, *LB_SEED):
                raise PlanRejected("LBIST START that would be accepted")
            s["lb_refused"] = 1
        elif abort:
            s["lb_refused"] = 0
        elif fields != s["lb_fields"]:
            s["lb_fields"] = fields
            s["lb_refused"] = 0
    return World(s, world.queue[1:], chains, world.captured)


def unit_event(world, name):
    s = dict(world.state)
    chains = dict(world.chains)
    event = chains[name][0]
    rest = chains[name][1:]
    if rest:
        chains[name] = rest
    else:
        del chains[name]
    kind = event[0] if isinstance(event, tuple) else event
    if kind == "step_end":
        s["status"], s["repairs"], s["changed"], s["mem_fail"] = s["run_next"]
        s["stage"] = 1
    elif kind == "image_written":
        s["stage"] = 2
    elif kind == "run_end":
        s["mb_busy"], s["mb_done"], s["stage"] = 0, 1, 0
        s["mb_fail"] = int(any(s["mem_fail"]))
        s["run_next"] = None
    elif kind == "reload_start":
        s["image_busy"] = True
    elif kind == "reload_end":
        s["fuse_busy"], s["repair_done"] = 0, 1
        s["repairs"], s["flags"] = memory.reload_result(s["array"])
        s["changed"], s["status"] = (0,) * NUM_MEMS, (0,) * NUM_MEMS
        s["image_busy"] = False
    elif kind == "program_end":
        array, full, members = s["prog_next"]
        s["array"], s["full"] = array, full
        if not full:
            s["changed"] = tuple(0 if m in members else bit for m, bit in enumerate(s["changed"]))
        s["prog_next"] = None
        if "reload_end" not in rest:
            s["fuse_busy"] = 0
    elif kind == "host_apply":
        actions = s["host_pending"]
        if actions & 1:
            s["counters"] = (0,) * 6
        if actions & 2:
            s["configured"] = False
        s["host_active"] = actions >> HOST_SOURCE & 3
        s["host_pending"] = None
    elif kind == "cap_apply":
        s["cap_fields"] = s["cap_pending"] & CAP_FIELD_MASK
        if s["cap_pending"] >> CAP_CLEAR & 1:
            # a dead domain whose request is still held comes back once its handshake has finished
            s["cap_timeout"] = 0
            s["cap_clear_wait"] = s["cap_dead"] & s["cap_held"]
            s["cap_dead"] &= s["cap_held"]
        s["cap_pending"] = None
    elif kind == "snapshot":
        s["reset_view"] = False
    elif kind == "head":
        s["counters"], s["configured"], s["resync"] = event[1:]
    elif kind == "cap_start":
        s["cap_busy"] = 1
    elif kind == "cap_timeout":
        s["cap_timeout"] = 1
    elif kind == "cap_dead":
        s["cap_dead"] |= event[1]
        s["cap_held"] |= event[1]
    elif kind == "cap_release":
        s["cap_busy"] = 0
    elif kind == "cap_handshake_done":
        s["cap_held"] &= ~event[1]
        s["cap_dead"] &= ~(event[1] & s["cap_clear_wait"])
        s["cap_clear_wait"] &= ~event[1]
    return World(s, world.queue, chains, world.captured)


def clk_reset_world(queue, captured=None, array=0, runs=0):
    """The clk side just after rst_n falls; a scan in progress keeps what its Capture-DR took. The fuse array
    keeps what was burned."""
    return World(reset_state(array, runs), queue, {"snap": ("snapshot",), "fuse": ("reload_end",)}, captured)


class TapModel:
    """The TAP and the segment network from the specification, cycle by cycle, over the set of clk side
    histories that agree with every bit read so far."""

    def __init__(self):
        self.observe = True
        self.tap = TLR
        self.ir = IR_IDCODE
        self.open = 0
        self.trst_low = False
        self.rst_low = False
        self.traffic = False
        self.capture_traffic = False
        self.burst = False
        self.in_flight = False
        self.forbid_deferred = False
        self.allow_meet = False
        self.allow_source = False
        self.faults = memory.freeze([{}] * NUM_MEMS)
        self.worlds = [clk_reset_world(())]
        self.gap = 0
        self.gap_needed = 0
        self.paced = False
        self.cycle = 0
        self.updates_sent = 0
        self.reset_counts = {"trst": 0, "rst": 0, "tms": 0}
        self.failures = []
        self.trace = []
        self.seen = {}
        self.values = {}
        self.burst_start = None
        self._scan = None
        # clk cycle sampled in the current TCK cycle, and per unit-event chain the events added and the
        # (earliest, latest) clk cycles in which a read can first and must show each one
        self.clk_now = None
        self.chain_added = {}
        self.windows = {}
        self.capture_cycle = None
        self.update_cycle = None
        self.update_count = 0
        # TCK cycle of the last rst_n fall and rise, and what a read could still show from before the fall
        self.fall_cycle = None
        self.rise_cycle = None
        self.before_reset = None

    # world set

    def _successors(self, world):
        if self.rst_low:
            return
        if world.queue:
            yield deliver(world, *world.queue[0], self)
        for name in list(world.chains):
            yield unit_event(world, name)

    def _unique(self, worlds):
        seen = {}
        for world in worlds:
            seen.setdefault(world.key(), world)
        if len(seen) > 20000:
            raise TestbenchError(f"{len(seen)} clk side histories kept")
        return list(seen.values())

    def reachable(self, worlds=None, keep=lambda world: True):
        frontier = self._unique(worlds if worlds is not None else self.worlds)
        seen = {world.key(): world for world in frontier}
        while frontier:
            following = []
            for world in frontier:
                for after in self._successors(world):
                    key = after.key()
                    if key not in seen:
                        seen[key] = after
                        following.append(after)
            frontier = following
            if len(seen) > 20000:
                raise TestbenchError(f"{len(seen)} clk side histories reached")
        return [world for world in seen.values() if keep(world)]

    def settle(self):
        """Everything queued and every unit event has happened (the caller waited long enough)."""
        self.worlds = self.reachable(keep=lambda world: not world.queue and not world.chains)
        self._check_alive("settle")
        self.chain_added = {}
        self.windows = {}

    def drain(self):
        """Every queued update has arrived (the caller waited long enough); unit events are left open."""
        self.worlds = self.reachable(keep=lambda world: not world.queue)
        self._check_alive("drain")

    def _check_alive(self, where):
        if not self.worlds:
            raise TestbenchError(f"no clk side history left at {where}")

    def common(self, name):
        values = {world.state[name] for world in self.worlds}
        if len(values) != 1:
            raise TestbenchError(f"histories disagree on {name}: {values}")
        return values.pop()

    def set_host(self, counters, configured, resync):
        for world in self.worlds:
            state = dict(world.state)
            state.update(counters=tuple(counters), configured=configured, resync=resync)
            world.state = state
        self.worlds = self._unique(self.worlds)

    def begin_burst(self, start, trajectory):
        """The head passes through trajectory, in order, while the burst runs."""
        self.burst = True
        self.burst_start = start
        events = tuple(("head",) + state for state in trajectory)
        if events:
            for world in self.worlds:
                world.chains["head"] = events
            self.worlds = self._unique(self.worlds)
        self.chain_added["head"] = len(events)
        self.windows.pop("head", None)

    def add_events(self, name, events):
        """Unit events that the stress set off, in order, after any still to come on the same chain."""
        for world in self.worlds:
            world.chains[name] = world.chains.get(name, ()) + tuple(events)
        self.worlds = self._unique(self.worlds)
        self.chain_added[name] = self.chain_added.get(name, 0) + len(events)

    def set_window(self, name, index, earliest, latest):
        """Event index (counted over the events added to the chain) can show in a read from clk cycle
        earliest on and must show from latest on."""
        self.windows.setdefault(name, {})[index] = (earliest, latest)

    def _on_time(self, world, low=None, high=None, windows=None, chain_added=None):
        low = self.clk_now if low is None else low
        high = self.clk_now + CAPTURE_SKEW if high is None else high
        windows = self.windows if windows is None else windows
        chain_added = self.chain_added if chain_added is None else chain_added
        for name, marks in windows.items():
            done = chain_added.get(name, 0) - len(world.chains.get(name, ()))
            for index, (earliest, latest) in marks.items():
                if high < earliest and done > index or low > latest and done <= index:
                    return False
        return True

    def release_in_flight(self):
        self.in_flight = False
        for world in self.worlds:
            if world.state["host_pending"] is not None and "host" not in world.chains:
                world.chains["host"] = ("host_apply",)
            if world.state["cap_pending"] is not None and "cap" not in world.chains:
                world.chains["cap"] = ("cap_apply",)
        self.worlds = self._unique(self.worlds)

    # resets

    def _tap_reset(self):
        self._prune()
        self.tap = TLR
        self.ir = IR_IDCODE
        self.open = 0
        self._scan = None

    def trst_fall(self):
        self._prune()
        self.trst_low = True
        self.reset_counts["trst"] += 1
        self.paced = False
        # trst_n holds the snapshot crossing as well, so the bound after an rst_n rise no longer applies
        self.rise_cycle = None
        self._tap_reset()
        # the update in flight arrives whole or not at all, and those queued behind it are dropped
        worlds = []
        for world in self.reachable():
            worlds.append(world.clone(queue=world.queue[:1]))
            worlds.append(world.clone(queue=()))
        self.worlds = self._unique(worlds)

    def trst_rise(self):
        self.trst_low = False

    def rst_fall(self):
        self.reset_counts["rst"] += 1
        held = self.reachable()

        # the TCK side's copy of the status as a read could show it at the fall
        shown = held
        if self.paced and self.gap >= self.gap_needed:
            shown = [world for world in held if not world.queue]
        self.before_reset = {"worlds": shown, "windows": self.windows, "chain_added": self.chain_added,
                             "low": self.clk_now, "traffic": (self.traffic, self.capture_traffic)}
        self._note_take_at_fall()

        # Updates delivered before the fall are wiped with the clk side. The next one, in flight at the fall
        # or taken on the first TCK edges after it, crosses whole after the reset or is lost, and UPD_COUNT
        # counts from 0 again, so a read tells which. The rest wait and cross after the reset.
        worlds = []
        for world in held:
            if world.state["prog_next"] is not None:
                raise PlanRejected("rst_n during a programming pass, which leaves the burned bits unknown")
            for queue in (world.queue, world.queue[1:]):
                worlds.append(clk_reset_world(queue, world.captured, world.state["array"], world.state["runs"]))
        self.rst_low = True
        self.fall_cycle = self.cycle
        self.rise_cycle = None
        self.in_flight = False
        self.paced = False
        # the reset wipes the unit-event chains, so their timing goes with them
        self.chain_added = {}
        self.windows = {}
        if self.burst:
            # the pads drop their queue, so the head state after the reset is taken from the pads' model
            self.traffic = True
        self.worlds = self._unique(worlds)
        self.gap = 0

    def _note_take_at_fall(self):
        """Count falls on which the pace of the last scan puts the take of one of its updates on the first
        TCK edges after the fall."""
        if not self.observe or not self.paced or not any(world.queue for world in self.before_reset["worlds"]):
            return
        takes = {self.update_cycle + TCK_PER_UPDATE * index + TCK_UPDATE_BASE - 1
                 for index in range(1, self.update_count + 1)}
        if takes & set(range(self.cycle + 1, self.cycle + RESET_EDGES + 1)):
            name = "rst_n fall just before an update is taken"
            self.seen[name] = self.seen.get(name, 0) + 1

    def rst_rise(self):
        self.rst_low = False
        self.rise_cycle = self.cycle

    # one TCK cycle

    def step(self, tms, tdi, tdo=None, tdo_en=None):
        """One TCK cycle: the state held before the rising edge, what TDO showed, then the edge."""
        state = self.tap
        shifting = state in (SHDR, SHIR) and not self.trst_low
        if self.observe:
            if tdo_en != int(shifting):
                self._fail(f"tdo_en {tdo_en} in {STATE_NAMES[state]}" + (" with trst_n low" if self.trst_low else ""))
            if shifting:
                self._observe_tdo(tdo, tdi)
        if not self.rst_low and not self.trst_low:
            self.gap += 1
        if self.before_reset is not None and self.cycle - self.fall_cycle >= RESET_EDGES:
            self.before_reset = None
        self.cycle += 1
        if self.trst_low:
            return
        if state == CAPIR:
            self._scan = {"kind": "ir", "length": IR_BITS, "value": IR_CAPTURE, "tdi": [], "shifts": 0}
        elif state == SHIR:
            self._shift(tdi)
        elif state == CAPDR:
            self._capture_dr()
        elif state == SHDR:
            self._shift(tdi)
        self.tap = NEXT[state][tms]
        if state == SHDR and self.tap != SHDR:
            self._prune()
        if self.tap == TLR and state != TLR:
            self.reset_counts["tms"] += 1
            self._tms_reset()
        if self.tap == UPDR:
            self._update_dr()
        elif self.tap == UPIR:
            self._update_ir()

    def _tms_reset(self):
        # queued updates and the one in flight cross as TCK runs on
        self._tap_reset()
        if self.observe and any(world.queue for world in self.worlds):
            self.seen["TMS reset with updates queued"] = self.seen.get("TMS reset with updates queued", 0) + 1

    def _fail(self, text):
        self.failures.append(f"TCK cycle {self.cycle}: {text}")

    def _shift(self, tdi):
        scan = self._scan
        scan["tdi"].append(tdi)
        scan["shifts"] += 1

    def _expected_out(self, scan, index):
        """(value, unknown) of the shift-out bit index for deterministic registers."""
        if index >= scan["length"]:
            return scan["tdi"][index - scan["length"]], 0
        return scan["value"] >> index & 1, 0

    def _observe_tdo(self, tdo, tdi):
        scan = self._scan
        if scan is None:
            raise TestbenchError("a shift state with no capture before it")
        index = scan["shifts"]
        if index >= scan["length"] or scan["kind"] != "worlds":
            bit, _ = self._expected_out(scan, index)
            if tdo != bit:
                self._fail(f"{scan['kind']} shift bit {index}: TDO {tdo}, expected {bit}")
            return
        scan["seen"] |= (tdo or 0) << index
        scan["seen_mask"] |= 1 << index
        if tdo is None:
            self._fail(f"shift bit {index}: TDO unknown")

    def chain_layout(self, open_mask):
        layout = {}
        offset = 0
        for seg in range(NUM_SEGS):
            layout[("sib", seg)] = offset
            offset += 1
            if open_mask >> seg & 1:
                layout[("seg", seg)] = offset
                offset += SEG_BITS[seg]
        return layout, offset

    def _captures(self, world, traffic=None, capture_traffic=None):
        s = world.state
        traffic = self.traffic if traffic is None else traffic
        capture_traffic = self.capture_traffic if capture_traffic is None else capture_traffic
        if self.ir == IR_SNAPSHOT:
            return view(s, TOP, traffic, capture_traffic)
        layout, _ = self.chain_layout(self.open)
        value = unknown = 0
        for seg in range(NUM_SEGS):
            value |= (self.open >> seg & 1) << layout[("sib", seg)]
            if ("seg", seg) in layout:
                seg_value, seg_unknown = view(s, seg, traffic, capture_traffic)
                value |= seg_value << layout[("seg", seg)]
                unknown |= seg_unknown << layout[("seg", seg)]
        return value, unknown

    def _captures_before_reset(self):
        """Every capture that the status from before the last rst_n fall can give, each one whole."""
        before = self.before_reset
        shown = before["worlds"]
        if self.observe and before["windows"] and before["low"] is not None and self.clk_now is not None:
            shown = [world for world in shown if self._on_time(world, before["low"], self.clk_now + CAPTURE_SKEW,
                                                                before["windows"], before["chain_added"])]
            if not shown:
                raise TestbenchError("no clk side history from before the reset fits the pad timing")
        return {self._captures(world, *before["traffic"]) for world in shown}

    def _capture_dr(self):
        if self.ir in (IR_SEGNET, IR_SNAPSHOT):
            worlds = []
            # past the crossing bound of the last scan every one of its updates shows
            delivered = self.paced and self.gap >= self.gap_needed
            reached = self.reachable()
            if delivered:
                before = len(reached)
                reached = [world for world in reached if not world.queue]
                if self.observe and len(reached) < before:
                    self.seen["reads after the crossing bound"] = self.seen.get("reads after the crossing bound", 0) + 1
            if self.observe and self.windows and self.clk_now is not None:
                timed = [world for world in reached if self._on_time(world)]
                if not timed:
                    raise TestbenchError("no clk side history fits the pad timing of its unit events")
                if len(timed) < len(reached):
                    name = f"reads narrowed by the {' and '.join(sorted(self.windows))} timing"
                    self.seen[name] = self.seen.get(name, 0) + 1
                reached = timed

            # clk reset as the TCK side sees it
            early = self.before_reset is not None
            if early:
                reached = [world for world in reached if world.state["reset_view"]]
            elif self.rise_cycle is not None and self.cycle - self.rise_cycle > RESET_SNAPSHOT:
                before = len(reached)
                reached = [world for world in reached if not world.state["reset_view"]]
                if self.observe and len(reached) < before:
                    name = "reads after the snapshot bound of rst_n"
                    self.seen[name] = self.seen.get(name, 0) + 1
            if not reached:
                raise TestbenchError("no clk side history left at a Capture-DR")

            self.capture_cycle = self.cycle
            for world in reached:
                worlds.append(world.clone(captured=self._captures(world)))
            reset_views = {world.captured for world in worlds} if early else set()
            stale = self._captures_before_reset() if early else set()
            if stale:
                # the clk side is in reset whatever the read shows
                worlds += [world.clone(captured=captured) for world in reached for captured in stale]
                worlds = self._unique(worlds)
            self.worlds = worlds
            length = 32 if self.ir == IR_SNAPSHOT else self.chain_layout(self.open)[1]
            self._scan = {"kind": "worlds", "length": length, "tdi": [], "shifts": 0, "seen": 0, "seen_mask": 0,
                          "open": self.open, "ir": self.ir, "early": early, "reset_views": reset_views,
                          "stale": stale}
        elif self.ir == IR_IDCODE:
            self._scan = {"kind": "IDCODE", "length": 32, "value": IDCODE, "tdi": [], "shifts": 0}
        else:
            self._scan = {"kind": "BYPASS", "length": 1, "value": 0, "tdi": [], "shifts": 0}

    def _prune(self):
        scan = self._scan
        if not self.observe or scan is None or scan["kind"] != "worlds" or not scan["seen_mask"]:
            return
        keep = []
        for world in self.worlds:
            value, unknown = world.captured
            if (value ^ scan["seen"]) & scan["seen_mask"] & ~unknown == 0:
                keep.append(world)
        if not keep:
            self._fail(self._explain(scan))
            # go on from the closest history, so that one fault gives one report
            keep = [min(self.worlds, key=lambda w: bin((w.captured[0] ^ scan["seen"]) & scan["seen_mask"]
                                                        & ~w.captured[1]).count("1"))]
        self.worlds = keep
        self._note_seen(scan)
        scan["seen_mask"] = 0

    def _note_seen(self, scan):
        """Count the conditions that a read pinned down in every history left, for the run's summary."""
        opened = scan["open"] if scan["ir"] == IR_SEGNET else 1 << TOP
        conditions = {
            "reset view read": lambda s: s["reset_view"],
            "PENDING read": lambda s: opened >> TOP & 1 and not s["reset_view"]
            and (s["host_pending"] is not None or s["cap_pending"] is not None),
            "capture shadow differs from fields in effect": lambda s: opened >> CAP & 1
            and s["cap_pending"] is not None and s["cap_pending"] & CAP_FIELD_MASK != s["cap_fields"],
            "host SOURCE or KEEP differs from the value in effect": lambda s: opened >> HOST & 1
            and s["host_pending"] is not None and s["host_shadow"] != s["host_active"],
            "host KEEP in effect": lambda s: opened >> HOST & 1 and s["host_active"] >> 1 & 1,
            "MBIST REFUSED read": lambda s: opened >> MBIST & 1 and s["mb_refused"],
            "fuse REFUSED read": lambda s: opened >> FUSE & 1 and s["fuse_refused"],
            "LBIST REFUSED read": lambda s: opened >> LBIST & 1 and s["lb_refused"],
            "LBIST fields read back": lambda s: opened >> LBIST & 1 and s["lb_fields"] and not s["reset_view"],
            "MBIST BUSY read": lambda s: opened >> TOP & 1 and s["mb_busy"],
            "repair-done low read": lambda s: opened >> TOP & 1 and not s["repair_done"] and not s["reset_view"],
        }
        if scan["early"]:
            # the states are after the reset, while the read may show the status from before it
            self._note_early(scan)
        else:
            for name, test in conditions.items():
                if all(test(world.state) for world in self.worlds):
                    self.seen[name] = self.seen.get(name, 0) + 1
        if opened >> FUSE & 1 and any(world.state["mb_busy"] for world in self.worlds):
            self.seen["fuse read while a run may last"] = self.seen.get("fuse read while a run may last", 0) + 1
        if len(self.worlds) > 1:
            self.seen["reads left open between histories"] = self.seen.get("reads left open between histories", 0) + 1
        if scan["seen_mask"].bit_length() >= scan["length"]:
            self._note_values(opened)

    def _note_early(self, scan):
        """Count what a whole read on the first TCK edges after an rst_n fall showed."""
        if scan["seen_mask"].bit_length() < scan["length"] or scan.get("early_noted"):
            return
        scan["early_noted"] = True
        captured = {world.captured for world in self.worlds}
        if captured <= scan["reset_views"] - scan["stale"]:
            name = "read on the first TCK edges after rst_n fell, reset view"
        elif captured <= scan["stale"] - scan["reset_views"]:
            name = "read on the first TCK edges after rst_n fell, status from before the fall"
        else:
            name = "read on the first TCK edges after rst_n fell, either view"
        self.seen[name] = self.seen.get(name, 0) + 1

    def _note_values(self, opened):
        """Record the values that a whole read pinned down in every history left."""
        states = [world.state for world in self.worlds]
        if any(state["reset_view"] for state in states):
            return

        def pinned(name, get):
            values = {get(state) for state in states}
            if len(values) == 1:
                self.values.setdefault(name, set()).add(values.pop())
                return True
            return False

        def count(name):
            self.seen[name] = self.seen.get(name, 0) + 1

        if opened >> CAP & 1:
            pinned("capture BUSY", lambda s: s["cap_busy"])
            pinned("capture TIMEOUT", lambda s: s["cap_timeout"])
            pinned("capture DEAD", lambda s: s["cap_dead"])
        if opened >> TOP & 1:
            pinned("top CAP_FAULT", lambda s: int(bool(s["cap_timeout"] or s["cap_dead"])))
        if opened >> BIRA & 1 and not any(state["image_busy"] or state["stage"] == 1 for state in states):
            for m in range(NUM_MEMS):
                pinned("BIRA STATUS", lambda s: s["status"][m])
        if opened >> FUSE & 1 and not any(state["image_busy"] or state["prog_next"] for state in states):
            pinned("fuse RECORDS", lambda s: memory.used_slots(s["array"]))
        if opened >> FUSE & 1 and all(state["mb_busy"] and state["stage"] for state in states):
            count("read in the chain shift at a step end, fuse segment open")
        if self.burst and not self.traffic and opened & (1 << TOP | 1 << HOST):
            during = [world for world in self.worlds if "head" in world.chains]
            if during:
                count("head state read while a burst runs")
                if len(during) == len(self.worlds) and all(
                        (w.state["counters"], w.state["configured"], w.state["resync"]) != self.burst_start
                        for w in during):
                    count("head state read mid-burst after a change")

    def _explain(self, scan):
        best = min(self.worlds, key=lambda w: bin((w.captured[0] ^ scan["seen"]) & scan["seen_mask"]
                                                   & ~w.captured[1]).count("1"))
        value, unknown = best.captured
        wrong = (value ^ scan["seen"]) & scan["seen_mask"] & ~unknown
        shifted = scan["seen_mask"].bit_length()
        if scan["ir"] == IR_SNAPSHOT:
            return (f"SNAPSHOT read {scan['seen']:#010x} in {shifted} shifts, model {value:#010x} "
                    f"(unknown {unknown:#x}, {len(self.worlds)} histories), differing bits {wrong:#x}")
        layout, _ = self.chain_layout(scan["open"])
        parts = []
        for seg in range(NUM_SEGS):
            if ("seg", seg) in layout:
                offset = layout[("seg", seg)]
                diff = bits(wrong, offset, SEG_BITS[seg])
                if diff:
                    parts.append(f"{SEG_NAMES[seg]} read {bits(scan['seen'], offset, SEG_BITS[seg]):#x}, model "
                                 f"{bits(value, offset, SEG_BITS[seg]):#x}, bits {diff:#x}")
            if wrong >> layout[("sib", seg)] & 1:
                parts.append(f"insertion bit {seg}")
        return (f"SEGNET capture differs from every history ({len(self.worlds)}) in the first {shifted} of "
                f"{scan['length']} bits: " + "; ".join(parts))

    def _register(self, world):
        """The (value, unknown) of the shifted register at Update-DR in a world."""
        scan = self._scan
        length, shifts = scan["length"], scan["shifts"]
        if scan["kind"] == "worlds":
            captured, unknown = world.captured
        else:
            captured, unknown = scan["value"], 0
        value = 0
        kept = max(0, length - shifts)
        value = (captured >> shifts) & ((1 << kept) - 1)
        unknown = (unknown >> shifts) & ((1 << kept) - 1)
        for position in range(kept, length):
            value |= scan["tdi"][position - length + shifts] << position
        return value, unknown

    def _update_ir(self):
        scan = self._scan
        value, _ = self._register(None) if scan else (IR_IDCODE, 0)
        self.ir = value & ((1 << IR_BITS) - 1)
        self._scan = None

    def _update_dr(self):
        scan = self._scan
        self._prune()
        if scan is None or self.ir != IR_SEGNET or scan["kind"] != "worlds":
            self._scan = None
            return
        layout, _ = self.chain_layout(scan["open"])
        sib_positions = sum(1 << layout[("sib", seg)] for seg in range(NUM_SEGS))
        registers = [(world, self._register(world)) for world in self.worlds]
        new_open = set()
        for world, (value, unknown) in registers:
            if unknown & sib_positions:
                raise PlanRejected("an insertion bit takes an unknown bit")
            new_open.add(sum((value >> layout[("sib", seg)] & 1) << seg for seg in range(NUM_SEGS)))
        if len(new_open) != 1:
            raise PlanRejected("insertion bits differ between histories")
        segments = [seg for seg in range(NUM_SEGS) if scan["open"] >> seg & 1]
        if segments:
            meet = self.gap < self.gap_needed
            self.paced = not meet and not self.rst_low
            if meet and not self.allow_meet:
                raise GapTooShort(self.gap_needed - self.gap)
            worlds = []
            for world, (value, unknown) in registers:
                sent = []
                for seg in segments:
                    offset = layout[("seg", seg)]
                    if bits(unknown, offset, WRITE_BITS[seg]):
                        raise PlanRejected(f"{SEG_NAMES[seg]} update takes an unknown bit")
                    sent.append((seg, bits(value, offset, WRITE_BITS[seg])))
                base = world.clone(captured=None)
                if meet:
                    for after in ([base] if self.rst_low else self.reachable([base])):
                        for queue in meet_queues(after.queue, sent):
                            worlds.append(after.clone(queue=queue))
                    continue
                # the gap let every earlier update arrive; unit events may or may not have come
                for after in ([base] if self.rst_low else self.reachable([base], keep=lambda w: not w.queue)):
                    worlds.append(after.clone(queue=after.queue + tuple(sent)))
            self.worlds = self._unique(worlds)
            if not self.observe:
                self._check_plan()
            else:
                sent = registers[0][1][0]
                self.trace.append(f"TCK cycle {self.cycle}: Update-DR after {scan['shifts']} of {scan['length']} "
                                  f"shifts sends " + ", ".join(
                                      f"{SEG_NAMES[seg]} {bits(sent, layout[('seg', seg)], WRITE_BITS[seg]):#x}"
                                      for seg in segments))
            self.gap = 0
            self.update_cycle = self.cycle
            self.update_count = len(segments)
            self.gap_needed = settled_gap(max(len(world.queue) for world in self.worlds))
            self.updates_sent += len(segments)
        self.open = new_open.pop()
        self._scan = None

    def _check_plan(self):
        """Deliver everything queued in every order: an unsafe START or a host or capture update held
        behind traffic raises PlanRejected."""
        self.reachable()

    def finish_scan_checks(self):
        self._prune()


def meet_queues(queue, sent):
    """The queues an Update-DR can leave when updates of an earlier one are still on their way. The one in
    flight, if any, arrives whole. A queued update of a segment written again takes the new value, and
    every queued update then crosses lowest segment first."""
    queues = set()
    for moving, waiting in ((queue[:1], queue[1:]), ((), queue)) if queue else (((), ()),):
        slots = dict(waiting)
        slots.update(sent)
        queues.add(moving + tuple(sorted(slots.items())))
    return queues


# TMS and TDI sequences

def scan_cycles(rng, start, kind, tdi_bits, pauses=0, idle_before=0, idle_after=1):
    """(tms, tdi) pairs of an IR or DR scan from start (Run-Test/Idle or Test-Logic-Reset) back to
    Run-Test/Idle. tdi_bits are shifted in order, with up to pauses trips through Pause and Exit2; an empty
    list passes Capture to Exit1 with no shift."""
    cycles = []

    def add(tms, tdi=None):
        cycles.append((tms, rng.randint(0, 1) if tdi is None else tdi))

    if start == TLR:
        add(0)
    for _ in range(idle_before):
        add(0)
    add(1)
    if kind == "ir":
        add(1)
    add(0)
    count = len(tdi_bits)
    breaks = sorted(rng.sample(range(1, count), min(pauses, count - 1))) if count > 1 else []
    if count == 0:
        add(1)
        if pauses:
            add(0)
            for _ in range(rng.randint(0, 3)):
                add(0)
            add(1)
    else:
        add(0)
        for index, bit in enumerate(tdi_bits):
            last = index == count - 1
            leave = last or (index + 1) in breaks
            add(1 if leave else 0, bit)
            if leave and not last:
                if rng.random() < 0.8:
                    add(0)
                    for _ in range(rng.randint(0, 3)):
                        add(0)
                    add(1)
                    add(0)
                else:
                    # Exit1 straight to Pause is the only way on without an update, so take it
                    add(0)
                    add(1)
                    add(0)
        if rng.random() < 0.2:
            add(0)
            for _ in range(rng.randint(0, 2)):
                add(0)
            add(1)
    add(1)
    add(0)
    for _ in range(idle_after - 1):
        add(0)
    return cycles


def idle_cycles(count, start=RTI):
    return ([(0, 0)] if start == TLR else []) + [(0, 0)] * count


# the stress

class TapStress:
    """One seeded random run of TAP and segment network traffic on fr_tb, every TDO bit checked."""

    def __init__(self, dut, seed, operations):
        self.dut = dut
        self.seed = seed
        self.operations = operations
        self.rng = random.Random(seed * 104729 + 71)
        self.aim_rng = random.Random(seed * 7919 + 13)
        # KEEP draws have their own source, so that the other draws of a seed stay as they were
        self.keep_rng = random.Random(seed * 6151 + 29)
        self.bench = ScanBench(dut, seed=seed)
        self.jtag = None
        self.model = TapModel()
        self.log = dut._log
        self.stats = {}
        self.problems = []
        self.history = []
        self.faults = [{} for _ in range(NUM_MEMS)]
        self.fuses_burned = 0
        self.chain_rises = []
        self.runs_tallied = 0
        self.burst_timing = None
        self.capture_timing = None
        self.run_results = {name: 0 for name in memory.mm.STATUS_NAMES.values()}

    def count(self, name):
        self.stats[name] = self.stats.get(name, 0) + 1
        self.history.append(f"TCK cycle {self.model.cycle}: {name}, {len(self.model.worlds)} histories")

    # driving

    async def start(self):
        # both resets are low from time zero, so the model starts in reset on both sides
        self.model.trst_low = True
        self.model.rst_low = True
        await self.bench.start()
        await RisingEdge(self.dut.clk)
        self.clk_ref = get_sim_time("ps")
        self.model.rst_rise()
        self.jtag = FrJtag(self.dut, period_ns=TCK_NS)
        # The driver's receive state machine follows TMS alone and would misread TDO after trst_n, so it
        # is kept still; every bit is checked against the model here instead.
        self.jtag.driver.rx_fsm.update_state = lambda: None
        self.jtag.driver.dr_val = None
        self.dut.trst_n.value = 1
        self.model.trst_rise()
        self.start_state = TLR
        cocotb.start_soon(self.watch_chain())
        await self.run_cycles(idle_cycles(4, TLR))
        self.start_state = self.model.tap
        await self.wait_settled()

    async def run_cycles(self, cycles, events=()):
        """Drive (tms, tdi) per TCK cycle with TCK running and feed the model. events are (cycle, offset ns
        after that cycle's falling edge, name, callback); the model learns of each at its place."""
        dut = self.dut
        pads = self.bench.pads
        driver = self.jtag.driver
        driver.dr_val = None
        if self.model.tap not in (RTI, TLR):
            raise TestbenchError(f"an operation starts in {STATE_NAMES[self.model.tap]}")
        # TCK restarts with one rising edge before the first falling edge; TMS keeps the TAP where it is
        dut.tms.value = int(self.model.tap == TLR)
        driver.clock_gated = True
        await FallingEdge(dut.tck)
        by_cycle = {}
        for event in events:
            by_cycle.setdefault(event[0], []).append(event)
        seen = []
        for index, (tms, tdi) in enumerate(cycles):
            fired = []
            elapsed = 0
            for _, offset, name, callback in sorted(by_cycle.get(index, []), key=lambda e: e[1]):
                wait = round(offset * 1000) - elapsed
                if name.startswith("rst"):
                    # a reset edge in the same step as a clk edge races the pad model's checks
                    phase = (get_sim_time("ps") + wait - self.clk_ref) % (CLK_PS // 2)
                    if phase < 100 or phase > CLK_PS // 2 - 100:
                        wait += 200
                if wait > 0:
                    await Timer(wait, unit="ps")
                    elapsed += wait
                callback()
                fired.append((offset, name))
            dut.tms.value = tms
            dut.tdi.value = tdi
            await ReadOnly()
            seen.append((to_int(dut.tdo), to_int(dut.tdo_en), fired, int(pads.cycle.value)))
            await RisingEdge(dut.tck)
            await FallingEdge(dut.tck)
        driver.clock_gated = False
        try:
            self.feed(cycles, seen)
        except (PlanRejected, GapTooShort) as error:
            raise TestbenchError(f"a checked plan broke the stress's rules when run: {error}") from None
        if self.model.failures:
            self.report()

    def feed(self, cycles, seen):
        model = self.model
        self.set_windows()
        for (tms, tdi), (tdo, tdo_en, fired, clk_cycle) in zip(cycles, seen):
            # events fire in the first half of the cycle, before the rising edge the cycle ends with
            for _, name in fired:
                getattr(model, name)()
            model.clk_now = clk_cycle
            model.step(tms, tdi, tdo, tdo_en)
        model.clk_now = None
        model.finish_scan_checks()

    def set_windows(self):
        """Timing of the burst's head states and of the capture events from the pads' logs, read once the
        cycles have run. An event whose cause the pads have not logged yet gets no window."""
        model = self.model
        burst = self.burst_timing
        if burst is not None and "head" in model.chain_added:
            base, spans = burst
            taken = len(self.bench.accepted)
            for index, (first, last) in enumerate(spans):
                if base + first < taken:
                    earliest = self.bench.accepted[base + first]
                    latest = self.bench.accepted[base + last] + HEAD_LATE_CYCLES if base + last < taken \
                        else math.inf
                    model.set_window("head", index, earliest, latest)
        timing = self.capture_timing
        if timing is not None and "capture" in model.chain_added:
            base_request, offsets = timing
            if len(self.bench.request_log) > base_request:
                request = self.bench.request_log[base_request][0]
                for index, offset in offsets.items():
                    cycle = request + offset
                    model.set_window("capture", index, cycle - CAPTURE_SLACK,
                                     cycle + CAPTURE_SLACK + STATUS_LAG_CYCLES)

    def report(self):
        self.log.info("the last operations, oldest first:\n  " + "\n  ".join(self.history[-16:]))
        self.log.info("the last updates, oldest first:\n  " + "\n  ".join(self.model.trace[-8:]))
        text = "\n  ".join(self.model.failures[:12])
        raise AssertionError(f"seed {self.seed}: TAP stress differs from the model:\n  {text}")

    def plan(self, cycles, events=()):
        """Check on a copy of the model that the sequence keeps the stress's rules; returns the cycles with
        enough Run-Test/Idle in front, or None when the sequence must be drawn again."""
        for _ in range(4):
            trial = copy.deepcopy(self.model)
            trial.observe = False
            try:
                by_cycle = {}
                for event in events:
                    by_cycle.setdefault(event[0], []).append(event)
                for index, (tms, tdi) in enumerate(cycles):
                    for _, _, name, _ in sorted(by_cycle.get(index, []), key=lambda e: e[1]):
                        getattr(trial, name)()
                    trial.step(tms, tdi)
                return cycles
            except GapTooShort as gap:
                if self.start_state == TLR:
                    cycles = [cycles[0]] + [(0, 0)] * (gap.needed + 2) + cycles[1:]
                else:
                    cycles = [(0, 0)] * (gap.needed + 2) + cycles
                events = [(c + gap.needed + 2, o, n, f) for c, o, n, f in events]
            except PlanRejected:
                self.count("plan drawn again")
                return None
        return None

    async def perform(self, cycles, events=()):
        planned = self.plan(cycles, events)
        if planned is None:
            return False
        shift = len(planned) - len(cycles)
        events = [(c + shift, o, n, f) for c, o, n, f in events]
        await self.run_cycles(planned, events)
        self.start_state = self.model.tap
        return True

    async def idle(self, count):
        await self.run_cycles(idle_cycles(count, self.start_state))
        self.start_state = self.model.tap

    async def wait_settled(self):
        """Run-Test/Idle until every update and unit event has surely happened, then settle the model."""
        queued = max(len(world.queue) for world in self.model.worlds)
        if queued:
            await self.idle(delivery_cycles(queued))
            self.model.drain()
        longest = STATUS_LAG
        for world in self.model.worlds:
            for chain in world.chains.values():
                longest = max(longest, sum(self.event_bound(world.state, event) for event in chain))
        await self.idle(longest + 16)
        self.model.settle()

    def event_bound(self, state, event):
        """Generous TCK cycles for a unit event, from the operations it takes."""
        event = event[0] if isinstance(event, tuple) else event
        if event in ("head", "cap_timeout", "cap_dead", "cap_handshake_done", "reload_start"):
            return 0
        if event == "step_end":
            cycles = program_operations(state["store"]) * MEM_ROWS * MEM_COLS + 1000
        elif event == "cap_release":
            fields = state["cap_fields"]
            cycles = 2 * max(1, bits(fields, 0, 8)) + max(1, bits(fields, 8, 8)) + bits(fields, 16, 12) \
                + bits(fields, 28, 12) + 400
        elif event == "reload_end":
            cycles = FUSE_WORDS * (max(2, state["sense"]) + RELOAD_WORD_CYCLES) \
                + RELOAD_SLOT_CYCLES * (NUM_MEMS + 2) + REPAIR_BITS_MAX * NUM_MEMS + 10
            return math.ceil(cycles * CLK_NS / TCK_NS) + STATUS_LAG + 1
        elif event == "program_end":
            burns = 0
            if state["prog_next"] is not None:
                burns = bin(state["prog_next"][0] ^ state["array"]).count("1")
            cycles = burns * (max(2, state["sense"]) + state["pulse"] + 16) \
                + 128 * (max(2, state["sense"]) + 45) + 2000
        else:
            cycles = 1000
        return int(cycles * CLK_NS / TCK_NS * 1.5) + STATUS_LAG

    # segment scans

    def any_world(self):
        return self.rng.choice(self.model.worlds)

    def random_write(self, seg, state):
        """A write value for one segment: its fields as they read, some changed, some actions."""
        rng = self.rng
        value = write_fields(state, seg)
        if rng.random() < 0.35:
            return value
        if seg == TOP:
            value = int(rng.random() < 0.5)
        elif seg == HOST:
            value = rng.choice([0, 1, 1, 2, 3]) | self.host_settings(state)
        elif seg == CAP:
            for name, (lsb, width, _) in CAP_FIELDS.items():
                if rng.random() < 0.4:
                    value = put(value, lsb, width, rng.getrandbits(width))
            value |= int(rng.random() < 0.2) << CAP_CLEAR
        elif seg == MBIST:
            if rng.random() < 0.5:
                value = put(value, 6, 4, rng.randrange(16))
            if rng.random() < 0.3:
                value = put(value, 10, 16, rng.getrandbits(15))
                value |= 1 << MB_INS_WRITE
            if rng.random() < 0.4:
                value = put(value, 27, 3, rng.randrange(8))
            if rng.random() < 0.3:
                value = put(value, 30, 32, rng.getrandbits(32))
                value |= 1 << MB_BG_WRITE
            if rng.random() < 0.05:
                value = put(value, 1, 4, rng.getrandbits(4))
        elif seg == BIRA:
            value = rng.randrange(16)
        elif seg == FUSE:
            if rng.random() < 0.5:
                value = put(value, 2, 8, rng.getrandbits(8))
            if rng.random() < 0.5:
                value = put(value, 10, 4, rng.getrandbits(4))
            value |= int(rng.random() < 0.15) | int(rng.random() < 0.15) << 1
            if value & 1 and any(state["changed"]) and bits(value, 2, 8) not in memory.PULSE_BURNS:
                value = put(value, 2, 8, rng.choice(memory.PULSE_BURNS))
        elif seg == LBIST:
            for lsb, width in (LB_PATTERNS, LB_SEED, LB_EXPECTED):
                if rng.random() < 0.4:
                    value = put(value, lsb, width, rng.choice([0, rng.getrandbits(width)]))
            draw = rng.random()
            if draw < 0.15:
                value |= 1 << LB_ABORT
            elif draw < 0.35:
                # a START that is refused as it arrives
                zeroed = rng.choice([LB_PATTERNS, LB_SEED])
                value = put(value, *zeroed, 0) | 1 << LB_START
        return value

    def host_settings(self, state):
        """SOURCE as last written (0 outside the source case) and KEEP now and then changed. KEEP alone
        keeps nothing while SOURCE is 0, so it leaves the pads as they are."""
        settings = state["host_shadow"]
        if self.keep_rng.random() < 0.25:
            settings ^= 2
        return settings << HOST_SOURCE

    def segnet_vector(self, writes, next_open):
        layout, length = self.model.chain_layout(self.model.open)
        vector = 0
        for seg in range(NUM_SEGS):
            vector |= (next_open >> seg & 1) << layout[("sib", seg)]
            if ("seg", seg) in layout:
                # the read-only bits shifted in are random; the segment ignores them
                filler = self.rng.getrandbits(SEG_BITS[seg]) & ~((1 << WRITE_BITS[seg]) - 1)
                vector |= (writes[seg] | filler) << layout[("seg", seg)]
        return vector, length

    def shift_bits(self, vector, length):
        """TDI bits for a scan that should leave vector in a register of length bits; sometimes more or
        fewer shifts, which the model follows bit by bit."""
        rng = self.rng
        draw = rng.random()
        if draw < 0.7 or length == 0:
            count = length
        elif draw < 0.85:
            count = length + rng.randint(1, 12)
        else:
            count = rng.randint(0, max(0, length - 1))
        if count >= length:
            extra = [rng.randint(0, 1) for _ in range(count - length)]
            return extra + [vector >> p & 1 for p in range(length)]
        return [vector >> p & 1 for p in range(length - count, length)]

    def random_open(self):
        rng = self.rng
        draw = rng.random()
        if draw < 0.1:
            return 0
        if draw < 0.2:
            return (1 << NUM_SEGS) - 1
        mask = 0
        for seg in rng.sample(range(NUM_SEGS), rng.randint(1, 3)):
            mask |= 1 << seg
        return mask

    def ir_cycles(self, ir):
        rng = self.rng
        tdi = [ir >> b & 1 for b in range(IR_BITS)]
        if rng.random() < 0.15:
            tdi = [rng.randint(0, 1) for _ in range(rng.randint(1, 3))] + tdi
        return scan_cycles(rng, self.start_state, "ir", tdi, pauses=int(rng.random() < 0.2),
                           idle_before=rng.randint(0, 2))

    async def segnet_scan(self, writes=None, next_open=None, select_ir=None, exact=False, idle_before=None):
        """IR scan when needed, then one SEGNET DR scan with random walks through Pause-DR."""
        rng = self.rng
        model = self.model
        state = self.any_world().state
        if next_open is None:
            next_open = self.random_open() if rng.random() < 0.4 else model.open
        values = {}
        for seg in range(NUM_SEGS):
            if model.open >> seg & 1:
                values[seg] = (writes or {}).get(seg, self.random_write(seg, state) if writes is None
                                                 else write_fields(state, seg))
        cycles = []
        start_state = self.start_state
        needed = model.ir != IR_SEGNET
        if needed or select_ir or (select_ir is None and rng.random() < 0.2):
            cycles = self.ir_cycles(IR_SEGNET)
            start_state = RTI
        vector, length = self.segnet_vector(values, next_open)
        tdi = [vector >> p & 1 for p in range(length)] if exact else self.shift_bits(vector, length)
        pauses, drawn = rng.choice([0, 0, 0, 1, 2]), rng.randint(0, 3)
        cycles += scan_cycles(rng, start_state, "dr", tdi, pauses=pauses,
                              idle_before=drawn if idle_before is None else idle_before, idle_after=rng.randint(1, 4))
        if model.ir != IR_SEGNET and not cycles[:1]:
            raise TestbenchError("SEGNET scan without its instruction")
        done = await self.perform(cycles)
        if done:
            self.count("SEGNET scan")
        return done

    # operations

    async def op_instruction(self):
        """An IR scan of any code, then a DR scan under it of a random length."""
        rng = self.rng
        ir = rng.choice([IR_IDCODE, IR_SNAPSHOT, 0b1111, rng.randrange(16), rng.randrange(16)])
        if ir == IR_SEGNET:
            ir = 0b1111
        cycles = self.ir_cycles(ir)
        length = {IR_IDCODE: 32, IR_SNAPSHOT: 32}.get(ir, 1)
        count = rng.choice([length, length, length + rng.randint(1, 20), rng.randint(0, length)])
        tdi = [rng.randint(0, 1) for _ in range(count)]
        cycles += scan_cycles(rng, RTI, "dr", tdi, pauses=rng.choice([0, 1, 2]), idle_after=rng.randint(1, 3))
        if await self.perform(cycles):
            self.count(f"IR {ir:04b} scan")

    async def op_snapshot(self):
        """SNAPSHOT straight away, the IR scan with no idle cycles in front."""
        cycles = scan_cycles(self.rng, self.start_state, "ir", [IR_SNAPSHOT >> b & 1 for b in range(IR_BITS)])
        cycles += scan_cycles(self.rng, RTI, "dr", [self.rng.randint(0, 1) for _ in range(32)], idle_after=1)
        if await self.perform(cycles):
            self.count("SNAPSHOT")

    async def op_tms_reset(self):
        """A scan cut anywhere by five or more TMS ones, then a read of the register IDCODE selects."""
        rng = self.rng
        ir = rng.choice([IR_SEGNET, IR_SNAPSHOT, 0b1111])
        cycles = self.ir_cycles(ir)
        length = self.model.chain_layout(self.model.open)[1] if ir == IR_SEGNET else 32
        cycles += scan_cycles(rng, RTI, "dr", [rng.randint(0, 1) for _ in range(rng.randint(0, length + 4))],
                              pauses=rng.choice([0, 1]))
        cut = rng.randint(1, len(cycles))
        cycles = cycles[:cut] + [(1, rng.randint(0, 1))] * rng.randint(5, 8)
        cycles += scan_cycles(rng, TLR, "dr", [rng.randint(0, 1) for _ in range(32)], idle_after=2)
        if await self.perform(cycles):
            self.count("TMS reset")

    async def op_trst(self):
        """trst_n falls anywhere in a scan, in the low half of a TCK cycle, and rises on a falling edge; the
        first rising edge after it starts a DR scan of IDCODE."""
        rng = self.rng
        body = self.ir_cycles(IR_SEGNET) if rng.random() < 0.5 else []
        body += scan_cycles(rng, RTI if body else self.start_state, "dr",
                            [rng.randint(0, 1) for _ in range(rng.randint(0, 60))])
        cut = rng.randint(0, len(body) - 1)
        low = rng.randint(1, 6)
        cycles = body[:cut + 1] + [(1, rng.randint(0, 1))] * low
        release = len(cycles)
        cycles += scan_cycles(rng, TLR, "dr", [rng.randint(0, 1) for _ in range(32)], idle_after=2)
        dut = self.dut
        offset = rng.choice([0.5, 5.0, rng.uniform(0.5, 9.5)])

        def fall():
            dut.trst_n.value = 0

        def rise():
            dut.trst_n.value = 1

        events = [(cut, offset, "trst_fall", fall), (release, 0.0, "trst_rise", rise)]
        if await self.perform(cycles, events):
            self.count("trst_n")

    def rst_events(self, cycles):
        """rst_n falls at a random point and rises a random time later, sometimes just before a Capture-DR
        or Update-DR edge; the pads restart with the clk side, and a STATUS is offered from the first
        cycle after the release now and then."""
        rng = self.rng
        bench = self.bench
        state = self.model.tap
        edges = []
        for index, (tms, _) in enumerate(cycles):
            # the rising edge that ends this cycle captures a DR or enters Update-DR
            if index and (state == CAPDR or state in (EX1DR, EX2DR) and tms):
                edges.append(index)
            state = NEXT[state][tms]
        if edges and rng.random() < 0.5:
            rise_cycle = rng.choice(edges)
            fall_cycle = rng.randint(max(0, rise_cycle - 8), rise_cycle - 1)
            self.count("rst_n released just before a Capture-DR or Update-DR edge")
            return self.rst_callbacks(fall_cycle, rng.uniform(0.5, 9.5), rise_cycle, rng.uniform(0.5, 9.5))
        fall_cycle = rng.randint(0, max(0, len(cycles) - 2))
        fall_offset = rng.uniform(0.5, 9.5)
        low_ns = rng.choice([rng.uniform(2.0, 12.0), rng.uniform(12.0, 120.0), rng.uniform(2.0, 40.0)])
        rise_at = fall_cycle * TCK_NS + fall_offset + low_ns
        rise_cycle = int(rise_at // TCK_NS)
        rise_offset = rise_at - rise_cycle * TCK_NS
        if rise_offset > 9.5:
            rise_cycle += 1
            rise_offset = rng.uniform(0.5, 9.5)
        rise_cycle = min(rise_cycle, len(cycles) - 1)
        if rise_cycle <= fall_cycle:
            rise_cycle = fall_cycle + 1
            if rise_cycle >= len(cycles):
                return None
        return self.rst_callbacks(fall_cycle, fall_offset, rise_cycle, rise_offset)

    def rst_callbacks(self, fall_cycle, fall_offset, rise_cycle, rise_offset):
        rng = self.rng
        bench = self.bench
        status_after = rng.random() < 0.5

        def fall():
            bench.assert_reset()

        def rise():
            bench.reset_released()
            if status_after:
                bench.submit(packet(STATUS, 0, [rng.getrandbits(32) for _ in range(bench.num_nodes)]))
        return [(fall_cycle, fall_offset, "rst_fall", fall), (rise_cycle, rise_offset, "rst_rise", rise)]

    async def op_clk_reset(self):
        """rst_n alone around a SEGNET scan; the head state is compared again once the pads are quiet."""
        rng = self.rng
        cycles = self.ir_cycles(IR_SEGNET) if self.model.ir != IR_SEGNET and rng.random() < 0.7 else []
        state = self.any_world().state
        values = {seg: self.random_write(seg, state) for seg in range(NUM_SEGS) if self.model.open >> seg & 1}
        values = {seg: (v & ~1 if seg == MBIST else v) for seg, v in values.items()}
        next_open = self.random_open() if rng.random() < 0.3 else self.model.open
        if self.model.ir == IR_SEGNET or cycles:
            vector, length = self.segnet_vector(values, next_open)
            cycles += scan_cycles(rng, RTI if cycles else self.start_state, "dr", self.shift_bits(vector, length),
                                  pauses=rng.choice([0, 1]), idle_after=rng.randint(2, 10))
        else:
            cycles += idle_cycles(20, self.start_state)
        events = self.rst_events(cycles)
        if events is None:
            return
        # The pads' model knows the head only from this reset on, so the register model takes the head
        # state from it only when the reset came.
        self.model.traffic = True
        if await self.perform(cycles, events):
            self.count("rst_n")
            await self.quiet_pads()
        else:
            self.model.traffic = False

    async def quiet_pads(self):
        bench = self.bench
        await bench.quiet(cycles=24, timeout=20000)
        bench.check_cores()
        bench.check_timing()
        await self.wait_settled()
        model = bench.model
        bench.gaps = 0.0
        self.model.traffic = False
        self.model.burst = False
        self.model.set_host(model.counters, model.configured, model.resync)

    async def sync_scan_model(self):
        """Give the scan model the head state of the clk side, reading the host segment first when the
        histories disagree on it."""
        names = ("counters", "configured", "resync", "host_pending")
        if any(len({w.state[n] for w in self.model.worlds}) > 1 for n in names):
            await self.segnet_scan(writes={}, next_open=self.model.open | 1 << HOST | 1 << TOP)
            if not self.model.open >> HOST & 1:
                raise TestbenchError("host segment not open")
            await self.segnet_scan(writes={}, next_open=self.model.open)
        model = self.bench.model
        model.counters = list(self.model.common("counters"))
        model.configured = self.model.common("configured")
        model.resync = self.model.common("resync")

    def random_packets(self):
        """Random packets, each as its list of words, fed to the pads' model."""
        rng = self.rng
        bench = self.bench
        model = bench.model
        packets = []
        for _ in range(rng.randint(1, 5) if rng.random() < 0.5 else rng.randint(6, 14)):
            draw = rng.random()
            if draw < 0.2 or not model.configured and draw < 0.45:
                configs = random_configs(rng, bench.num_nodes, shifts=rng.randint(1, 20), warmup=rng.randint(0, 3),
                                         enable=0.8)
                packets.append(model_feed(bench, model.config_packet(configs)))
                if model.configured:
                    packets.append(model_feed(bench, model.mask_packet(x_free_masks(model))))
            elif draw < 0.55 and model.configured:
                packets.append(model_feed(bench, model.random_pattern(rng, rng.choice([0, 0, FLAG_DISCARD]))))
            elif draw < 0.75:
                payload = [rng.getrandbits(32) for _ in range(bench.num_nodes)]
                packets.append(model_feed(bench, packet(STATUS, 0, payload)))
            elif draw < 0.85:
                packets.append(model_feed(bench, packet(CLEAR)))
            elif draw < 0.93:
                bad = packet(STATUS, 0, [0] * bench.num_nodes)
                bad[-1] ^= 1 << rng.randrange(16)
                packets.append(model_feed(bench, bad))
            else:
                upper = rng.getrandbits(24)
                packets.append(model_feed(bench, [upper << 8 | (crc8(upper) ^ rng.randint(1, 255))]))
        return packets

    async def op_traffic(self):
        """Packets on the pads, errored ones among them, while the TAP runs scans that update no host or
        capture field, and now and then rst_n in the middle. The pads' gaps stretch the burst over several
        scans, and every read of the head state must show one of the states the pads' model passes through,
        never going back."""
        rng = self.rng
        bench = self.bench
        await self.wait_settled()
        await self.sync_scan_model()
        model = bench.model
        start = (tuple(model.counters), model.configured, model.resync)
        self.model.forbid_deferred = True
        scratch = copy.deepcopy(model)
        packets = self.random_packets()
        words = [word for words in packets for word in words]
        trajectory, spans = self.head_trajectory_from(scratch, packets)
        final = (tuple(model.counters), model.configured, model.resync)
        if (trajectory[-1] if trajectory else start) != final:
            raise TestbenchError(f"word by word the pads' model ends in {trajectory[-1:]}, whole in {final}")
        watched = 1 << TOP | 1 << HOST
        if self.model.open != watched and rng.random() < 0.8:
            await self.segnet_scan(writes={}, next_open=watched, exact=True)
        self.model.begin_burst(start, trajectory)
        bench.gaps = rng.choice([0.0, 0.9, 0.97, 0.98])
        self.burst_timing = (len(bench.accepted), spans)
        bench.submit(words, model=False)
        self.count("traffic burst")
        if len(set(trajectory)) > 1:
            self.count("traffic burst that moves the head state more than once")
        before = self.model.seen.get("head state read while a burst runs", 0)
        for _ in range(rng.randint(2, 4)):
            if rng.random() < 0.3:
                cycles = self.ir_cycles(IR_SEGNET) if self.model.ir != IR_SEGNET else []
                state = self.any_world().state
                values = {seg: self.random_write(seg, state) & (~1 if seg == MBIST else ~0)
                          for seg in range(NUM_SEGS) if self.model.open >> seg & 1}
                vector, length = self.segnet_vector(values, self.model.open)
                cycles += scan_cycles(rng, RTI if cycles else self.start_state, "dr", self.shift_bits(vector, length),
                                      idle_after=rng.randint(2, 12))
                events = self.rst_events(cycles)
                if events and await self.perform(cycles, events):
                    self.count("rst_n in traffic")
                    break
            elif rng.random() < 0.8:
                # the head state is in the top and host segments
                await self.segnet_scan(writes={}, next_open=self.model.open | rng.choice([1 << HOST, 1 << TOP, 0]),
                                       select_ir=False)
            else:
                await self.op_instruction()
        # Reads aimed into the rest of the burst draw from their own source, so that the seed's other
        # operations stay as they were.
        self.rng = self.aim_rng
        try:
            for _ in range(BURST_READS):
                if self.model.traffic or not len(bench.queue):
                    break
                await self.segnet_scan(writes={}, next_open=self.model.open | 1 << TOP | 1 << HOST, select_ir=False)
        finally:
            self.rng = rng
        if self.model.seen.get("head state read while a burst runs", 0) > before:
            self.count("burst with the head state compared while it runs")
        self.model.forbid_deferred = False
        await self.quiet_pads()
        self.burst_timing = None

    def head_trajectory_from(self, scratch, packets):
        """The head states that the packets pass through, word by word, and for each the first and last
        word (counted over the burst) of the packet that moves the head into it."""
        states = []
        spans = []
        last = (tuple(scratch.counters), scratch.configured, scratch.resync)
        first = 0
        for words in packets:
            for word in words:
                scratch.feed([word])
                state = (tuple(scratch.counters), scratch.configured, scratch.resync)
                if state != last:
                    states.append(state)
                    spans.append((first, first + len(words) - 1))
                    last = state
            first += len(words)
        return states, spans

    async def op_deferred(self):
        """A packet cut on the pads holds host and capture updates: PENDING reads 1 until the rest of the
        packet is taken, and then the updates are applied."""
        rng = self.rng
        bench = self.bench
        await self.wait_settled()
        await self.sync_scan_model()
        model = bench.model
        kind = rng.choice(["status", "clear", "config"])
        if kind == "status":
            words = packet(STATUS, 0, [rng.getrandbits(32) for _ in range(bench.num_nodes)])
        elif kind == "clear":
            words = packet(CLEAR)
        else:
            words = model.config_packet(random_configs(rng, bench.num_nodes, shifts=rng.randint(1, 20), enable=0.8))
        keep = rng.randint(1, len(words) - 1)
        bench.submit(words[:keep], model=False)
        await bench.wait_sent(timeout=20000)
        scratch = copy.deepcopy(model)
        scratch.feed(words[:keep])
        self.model.set_host(scratch.counters, scratch.configured, scratch.resync)
        self.model.in_flight = True
        self.count(f"deferred behind a cut {kind}")
        watched = 1 << TOP | 1 << HOST | 1 << CAP
        if self.model.open & watched != watched:
            if not await self.segnet_scan(writes={}, next_open=self.model.open | watched):
                return
        for _ in range(rng.randint(1, 3)):
            draw = rng.random()
            state = self.any_world().state
            if draw < 0.6:
                writes = {seg: write_fields(state, seg) for seg in range(NUM_SEGS) if self.model.open >> seg & 1}
                if rng.random() < 0.6:
                    writes[HOST] = rng.choice([1, 2, 3]) | self.host_settings(state)
                if rng.random() < 0.2:
                    # back to the values in effect: under the shadow rule this replaces the pending change
                    writes[CAP] = state["cap_fields"]
                else:
                    writes[CAP] = self.random_write(CAP, state) ^ 1 << rng.randrange(52)
                for seg in (MBIST, BIRA, FUSE):
                    if seg in writes and rng.random() < 0.3:
                        writes[seg] = self.random_write(seg, state)
                if await self.segnet_scan(writes=writes, next_open=self.model.open | watched, exact=True):
                    self.count("host or capture update behind a packet")
            elif draw < 0.75:
                await self.op_trst()
            else:
                await self.op_instruction()
            # read back once the updates have crossed; PENDING and the fields are checked
            await self.idle(settled_gap(NUM_SEGS))
            await self.segnet_scan(writes={}, next_open=self.model.open | watched)
        await self.wait_settled()
        # the rest of the packet, then the updates held behind it
        bench.submit(words[keep:], model=False)
        bench.expected += model.feed(words)
        self.model.set_host(model.counters, model.configured, model.resync)
        self.model.release_in_flight()
        await bench.quiet(cycles=24, timeout=20000)
        bench.check_timing()
        await self.wait_settled()
        await self.sync_scan_model()

    async def op_source(self):
        """SOURCE 1 shifted in while a packet is cut on the pads: the host segment reads SOURCE 1 and
        PENDING, read-back scans leave the change pending, and the quiet point after the packet applies
        it. Pad words offered then wait with in_ready low until SOURCE 0 is applied, and are then taken."""
        rng = self.rng
        bench = self.bench
        await self.wait_settled()
        await self.sync_scan_model()
        model = bench.model
        words = packet(STATUS, 0, [rng.getrandbits(32) for _ in range(bench.num_nodes)])
        keep = rng.randint(1, len(words) - 1)
        bench.submit(words[:keep], model=False)
        await bench.wait_sent(timeout=20000)
        scratch = copy.deepcopy(model)
        scratch.feed(words[:keep])
        self.model.set_host(scratch.counters, scratch.configured, scratch.resync)
        self.model.in_flight = True
        self.model.allow_source = True
        try:
            watched = 1 << TOP | 1 << HOST
            if self.model.open & watched != watched:
                if not await self.segnet_scan(writes={}, next_open=self.model.open | watched, exact=True):
                    raise TestbenchError("the host segment could not be opened")
            state = self.any_world().state
            writes = {seg: write_fields(state, seg) for seg in range(NUM_SEGS) if self.model.open >> seg & 1}
            writes[HOST] = 1 << HOST_SOURCE | self.keep_rng.getrandbits(1) << HOST_KEEP | rng.choice([0, 0, 1])
            if not await self.segnet_scan(writes=writes, next_open=self.model.open, exact=True):
                raise TestbenchError("the SOURCE update was not sent")
            self.count("SOURCE 1 behind a cut packet")
            # read-back scans write SOURCE and KEEP as they read, so they are ignored; the model settles
            # first, so that the values it writes back are those the scan captures
            for _ in range(rng.randint(1, 3)):
                await self.wait_settled()
                await self.segnet_scan(writes={}, next_open=self.model.open | watched, exact=True)
            if any(world.state["host_pending"] is None for world in self.model.worlds):
                raise TestbenchError("the SOURCE change is not pending in every history")
            bench.submit(words[keep:], model=False)
            bench.expected += model.feed(words)
            self.model.set_host(model.counters, model.configured, model.resync)
            self.model.release_in_flight()
            await bench.quiet(cycles=24, timeout=20000)
            await self.wait_settled()
            await self.sync_scan_model()
            await self.segnet_scan(writes={}, next_open=self.model.open | watched, exact=True)
            if any(not world.state["host_active"] & 1 for world in self.model.worlds):
                raise TestbenchError("SOURCE 1 is not in effect in every history")

            # pads offered while SOURCE is 1 wait
            offered = packet(STATUS, 0, [rng.getrandbits(32) for _ in range(bench.num_nodes)])
            taken = len(bench.accepted)
            bench.submit(offered, model=False)
            await self.idle(rng.randint(10, 40))
            if len(bench.accepted) != taken:
                self.problems.append(f"the pads took {len(bench.accepted) - taken} words while SOURCE was 1")
            self.count("pad words offered with SOURCE 1")
            state = self.any_world().state
            writes = {seg: write_fields(state, seg) for seg in range(NUM_SEGS) if self.model.open >> seg & 1}
            writes[HOST] = self.keep_rng.getrandbits(1) << HOST_KEEP
            # the head takes the offered words once SOURCE 0 is applied
            self.model.traffic = True
            if not await self.segnet_scan(writes=writes, next_open=self.model.open, exact=True):
                raise TestbenchError("the SOURCE 0 update was not sent")
            # the update crosses on TCK edges
            await self.idle(settled_gap(NUM_SEGS))
            bench.expected += model.feed(offered)
            await self.quiet_pads()
            await self.segnet_scan(writes={}, next_open=self.model.open | watched, exact=True)
        finally:
            self.model.in_flight = False
            self.model.allow_source = False

    async def op_mbist_run(self):
        """A safe March program written instruction by instruction, START, then scans while the run lasts:
        MBIST and fuse updates are refused."""
        rng = self.rng
        await self.wait_settled()
        if not self.model.common("repair_done"):
            return
        long_run = rng.random() < 0.7
        words = random_program(rng, rng.randint(14, 16) if long_run else rng.randint(1, 9), long_run)
        if not self.model.open >> MBIST & 1:
            if not await self.segnet_scan(writes={}, next_open=self.model.open | 1 << MBIST):
                return
        for address, word in enumerate(words):
            state = self.any_world().state
            value = write_fields(state, MBIST)
            value = put(put(value, 6, 4, address), 10, 16, word) | 1 << MB_INS_WRITE
            writes = {seg: write_fields(state, seg) for seg in range(NUM_SEGS) if self.model.open >> seg & 1}
            writes[MBIST] = value
            if not await self.segnet_scan(writes=writes, next_open=self.model.open | 1 << MBIST, exact=True):
                return
        await self.wait_settled()
        if not memory.program_reads_written(self.model.common("store")):
            return
        state = self.any_world().state
        writes = {seg: write_fields(state, seg) for seg in range(NUM_SEGS) if self.model.open >> seg & 1}
        writes[MBIST] = write_fields(state, MBIST) | 1 << MB_START
        # a short chain behind START, so that the next update comes while the run lasts
        if not await self.segnet_scan(writes=writes, next_open=rng.choice([1 << MBIST, 1 << FUSE]), exact=True):
            return
        self.count("MBIST run")
        if rng.random() < 0.5:
            await self.op_snapshot()
        for _ in range(rng.randint(1, 4)):
            draw = rng.random()
            if draw < 0.6:
                await self.segnet_scan(next_open=self.model.open | rng.choice([1 << MBIST, 1 << FUSE, 0]),
                                       select_ir=False)
            elif draw < 0.75:
                await self.op_instruction()
            elif draw < 0.85:
                await self.op_trst()
            else:
                await self.op_clk_reset()
                break

    async def op_reload(self):
        """RELOAD with a long sense width keeps the fuse controller busy: fuse updates and START are
        refused until repair-done rises again."""
        rng = self.rng
        await self.wait_settled()
        if self.model.common("mb_busy"):
            return
        if not self.model.open >> FUSE & 1:
            if not await self.segnet_scan(writes={}, next_open=self.model.open | 1 << FUSE | 1 << MBIST):
                return
        state = self.any_world().state
        writes = {seg: write_fields(state, seg) for seg in range(NUM_SEGS) if self.model.open >> seg & 1}
        writes[FUSE] = put(state["pulse"] << 2, 10, 4, rng.randint(10, 15)) | 2 | int(rng.random() < 0.3)
        if not await self.segnet_scan(writes=writes, next_open=self.model.open, exact=True):
            return
        self.count("RELOAD")
        if rng.random() < 0.5:
            await self.op_snapshot()
        if self.model.open >> MBIST & 1 and rng.random() < 0.5 and all(
                memory.program_reads_written(world.state["store"]) for world in self.model.worlds):
            # START before repair-done is refused, and runs if the reload has ended first
            state = self.any_world().state
            writes = {seg: write_fields(state, seg) for seg in range(NUM_SEGS) if self.model.open >> seg & 1}
            writes[MBIST] = write_fields(state, MBIST) | 1 << MB_START
            if await self.segnet_scan(writes=writes, exact=True, select_ir=False):
                self.count("START during a reload")
        for _ in range(rng.randint(1, 4)):
            if rng.random() < 0.7:
                await self.segnet_scan(next_open=self.model.open | rng.choice([1 << MBIST, 1 << FUSE, 0]))
            else:
                await self.op_instruction()

    # memories, fuses and the repair chain

    def ram_array(self, m):
        return self.dut.g_top.u_dut.g_mem[m].u_coll.u_ram.u_array

    def set_faults(self, faults):
        """Stuck-at cells into the RAM models and the register model, while no run can start."""
        for m, cells in enumerate(faults):
            array = self.ram_array(m)
            enable = values = 0
            for slot, ((prow, col, pbit), value) in enumerate(sorted(cells.items())):
                array.fault_addr[slot].value = prow * memory.MEMS[m].cols + col
                array.fault_bit[slot].value = pbit
                enable |= 1 << slot
                values |= value << slot
            array.fault_value.value = values
            array.fault_enable.value = enable
        self.faults = [dict(cells) for cells in faults]
        self.model.faults = memory.freeze(self.faults)

    async def watch_chain(self):
        """Times of every rise of the repair-chain shift, which the chain-shift reads aim at."""
        shift = self.dut.g_top.u_dut.rc_shift
        while True:
            await RisingEdge(shift)
            self.chain_rises.append(get_sim_time("ps"))

    def idle_world(self):
        """A world of the settled model in which no run, reload or pass can start unseen, or None."""
        if any(world.queue or world.chains for world in self.model.worlds):
            return None
        state = self.any_world().state
        if state["mb_busy"] or state["fuse_busy"] or not state["repair_done"]:
            return None
        return state

    async def op_faults(self):
        """New stuck-at cells in some memories, placed through their current repairs."""
        await self.wait_settled()
        if self.idle_world() is None:
            return
        repairs = {world.state["repairs"] for world in self.model.worlds}
        if len(repairs) != 1:
            return
        self.set_faults(memory.new_faults(self.rng, self.faults, repairs.pop(), unrepairable=self.rng.random() < 0.4))
        self.count("stuck-at cells added")

    async def load_program(self, words):
        """Instruction writes for the words that differ from the store, one scan each."""
        for address, word in enumerate(words):
            state = self.any_world().state
            if state["store"][address] == word:
                continue
            value = put(put(write_fields(state, MBIST), 6, 4, address), 10, 16, word) | 1 << MB_INS_WRITE
            writes = {seg: write_fields(state, seg) for seg in range(NUM_SEGS) if self.model.open >> seg & 1}
            writes[MBIST] = value
            if not await self.segnet_scan(writes=writes, next_open=self.model.open | 1 << MBIST, exact=True):
                return False
        await self.wait_settled()
        return True

    def visible_change(self, state, result):
        """A memory whose step end changes what the BIRA segment shows, the selected one first."""
        status, repairs, changed, _ = result
        for m in [state["mem_sel"]] + list(range(NUM_MEMS)):
            if m < NUM_MEMS and (status[m], repairs[m], changed[m]) != (state["status"][m], state["repairs"][m],
                                                                         state["changed"][m]):
                return m
        return None

    async def op_chain_read(self, repair=False):
        """A March run whose step end changes the BIRA segment, and a read whose Capture-DR comes a few TCK
        cycles after the repair chain starts to shift. A read that shows the new results with MBIST busy
        was taken between the step end and the end of the run, where the fuse segment must not show
        BUSY. With repair, the run must leave a new repair for PROGRAM to burn."""
        rng = self.rng
        await self.wait_settled()
        if self.idle_world() is None:
            return
        # one element that writes and reads both values, so every stuck-at cell in reach fails
        first = rng.getrandbits(1)
        element = memory.mm.Instruction([(False, bool(first)), (True, bool(first)), (False, not first),
                                         (True, not first)], down=bool(rng.getrandbits(1)),
                                        col_fast=bool(rng.getrandbits(1)), background=rng.randrange(4), last=True)
        words = [element.encode()]
        if not await self.load_program(words):
            return
        state = self.idle_world()
        if state is None or not memory.program_reads_written(state["store"]):
            return
        result = memory.run_result(state["store"], state["background"], state["repairs"], state["changed"],
                                   self.model.faults)
        for _ in range(FAULT_DRAWS if repair else 3):
            if self.visible_change(state, result) is not None and (not repair or new_repair(state, result)):
                break
            worn = [m for m in range(NUM_MEMS) if result[0][m] == memory.mm.UNREPAIRABLE] if repair else []
            self.set_faults(memory.new_faults(rng, self.faults, state["repairs"],
                                              unrepairable=not repair and rng.random() < 0.3, fresh=worn))
            result = memory.run_result(state["store"], state["background"], state["repairs"], state["changed"],
                                       self.model.faults)
        selected = self.visible_change(state, result)
        if selected is None:
            self.count("chain read without a visible step end")
            return
        if repair and not new_repair(state, result):
            self.count("chain read without a new repair")
        wanted = 1 << TOP | 1 << BIRA | 1 << FUSE
        writes = {seg: write_fields(state, seg) for seg in range(NUM_SEGS) if self.model.open >> seg & 1}
        if BIRA in writes:
            writes[BIRA] = selected
        if not await self.segnet_scan(writes=writes, next_open=self.model.open | wanted | 1 << MBIST, exact=True):
            return
        if BIRA not in writes:
            state = self.any_world().state
            writes = {seg: write_fields(state, seg) for seg in range(NUM_SEGS) if self.model.open >> seg & 1}
            writes[BIRA] = selected
            if not await self.segnet_scan(writes=writes, next_open=self.model.open, exact=True):
                return
        await self.wait_settled()
        state = self.any_world().state
        writes = {seg: write_fields(state, seg) for seg in range(NUM_SEGS) if self.model.open >> seg & 1}
        writes[MBIST] = write_fields(state, MBIST) | 1 << MB_START
        rises = len(self.chain_rises)
        if not await self.segnet_scan(writes=writes, next_open=wanted, exact=True):
            return
        self.count("MBIST run aimed at")
        limit = self.event_bound(state, "step_end") + 200
        waited = 0
        while len(self.chain_rises) == rises and waited < limit:
            await self.idle(1)
            waited += 1
        if len(self.chain_rises) == rises:
            self.problems.append(f"the repair chain never shifted within {limit} TCK cycles of START")
            return
        delay = rng.randint(1, 5)
        before = self.model.seen.get("read in the chain shift at a step end, fuse segment open", 0)
        if delay:
            await self.idle(delay)
        await self.segnet_scan(writes={}, next_open=wanted, select_ir=False, exact=True)
        landed = self.model.seen.get("read in the chain shift at a step end, fuse segment open", 0) > before
        self.count(f"chain read {delay} TCK after the shift rose: {'inside' if landed else 'outside'}")
        await self.wait_settled()

    async def op_program(self):
        """PROGRAM of the changed repairs, sometimes with RELOAD, reads while it runs, then the OTP array and
        its error counters against the memory model."""
        rng = self.rng
        await self.wait_settled()
        state = self.idle_world()
        if state is None:
            return
        if not any(state["changed"]) and (rng.random() < 0.8 or not self.stats.get("PROGRAM that burned fuses")):
            # a run first, so that the pass has repairs to burn; unrepairable memories start again
            worn = [m for m in range(NUM_MEMS) if state["status"][m] == memory.mm.UNREPAIRABLE]
            self.set_faults(memory.new_faults(rng, self.faults, state["repairs"], fresh=worn))
            for _ in range(3):
                await self.op_chain_read(repair=True)
                state = self.idle_world()
                if state is None:
                    return
                if any(state["changed"]) or self.stats.get("PROGRAM that burned fuses"):
                    break
        if not self.model.open >> FUSE & 1:
            if not await self.segnet_scan(writes={}, next_open=self.model.open | 1 << FUSE, exact=True):
                return
            await self.wait_settled()
            state = self.idle_world()
            if state is None:
                return
        before = state["array"]
        writes = {seg: write_fields(state, seg) for seg in range(NUM_SEGS) if self.model.open >> seg & 1}
        value = put(put(0, 2, 8, rng.choice(memory.PULSE_BURNS)), 10, 4, rng.randint(0, 5)) | 1
        if rng.random() < 0.25:
            value |= 2
        writes[FUSE] = value
        if not await self.segnet_scan(writes=writes, next_open=self.model.open, exact=True):
            return
        members = sum(state["changed"])
        self.count("PROGRAM" + (" with RELOAD" if value & 2 else "") + (" of no repair" if not members else ""))
        for _ in range(rng.randint(1, 3)):
            await self.segnet_scan(writes={}, next_open=self.model.open | 1 << FUSE | rng.choice([0, 1 << BIRA]))
        await self.wait_settled()
        arrays = {world.state["array"] for world in self.model.worlds}
        if len(arrays) != 1:
            raise TestbenchError(f"{len(arrays)} fuse arrays after a PROGRAM")
        expected = arrays.pop()
        otp = self.dut.u_otp
        seen = memory.mm.words_to_array([int(otp.fuse[w].value) for w in range(128)])
        if seen != expected:
            wrong = seen ^ expected
            self.problems.append(f"OTP array after PROGRAM differs from the model in {bin(wrong).count('1')} "
                                 f"bits, the first at array bit {(wrong & -wrong).bit_length() - 1}")
        burned = bin(expected ^ before).count("1")
        self.fuses_burned = bin(expected).count("1")
        if burned:
            self.count("PROGRAM that burned fuses")
        errors = {name: int(getattr(otp, name).value) for name in ("err_repulse", "err_pulse_width", "err_both",
                                                                    "err_addr_change", "err_no_idle",
                                                                    "err_sense_width")}
        if any(errors.values()):
            self.problems.append(f"OTP model errors after PROGRAM: {errors}")
        if int(otp.burn_count.value) != self.fuses_burned:
            # every burn since time zero, PROGRAMs of the random scans included
            self.problems.append(f"OTP model burned {int(otp.burn_count.value)} bits, the model's passes "
                                 f"{self.fuses_burned}")

    # captures

    async def write_capture(self, value):
        """One capture-segment update, applied at once because the pads are quiet."""
        watched = 1 << TOP | 1 << HOST | 1 << CAP
        state = self.any_world().state
        if self.model.open & watched != watched:
            if not await self.segnet_scan(writes={}, next_open=self.model.open | watched, exact=True):
                return False
            state = self.any_world().state
        writes = {seg: write_fields(state, seg) for seg in range(NUM_SEGS) if self.model.open >> seg & 1}
        writes[CAP] = value
        if not await self.segnet_scan(writes=writes, next_open=self.model.open, exact=True):
            return False
        await self.wait_settled()
        return True

    async def op_capture(self):
        """Capture PATTERNs with a domain whose controller never acknowledges among the enabled ones: BUSY,
        TIMEOUT, DEAD and CAP_FAULT read while the sequence runs and after, then the domain taken back by a
        late acknowledge and a capture-segment CLEAR in either order."""
        rng = self.rng
        bench = self.bench
        await self.wait_settled()
        await self.sync_scan_model()
        model = bench.model
        if not model.configured or model.resync:
            configs = random_configs(rng, bench.num_nodes, shifts=rng.randint(1, 20), warmup=rng.randint(0, 3),
                                     enable=0.8)
            words = model_feed(bench, model.config_packet(configs))
            words += model_feed(bench, model.mask_packet(x_free_masks(model)))
            bench.submit(words, model=False)
            self.model.traffic = True
            await self.quiet_pads()
        # a domain with no core, so that its late pulses capture nothing
        never = rng.randrange(bench.num_nodes, NUM_DOMAINS)
        state = self.any_world().state
        timeout, release = rng.randint(400, 1200), rng.randint(400, 1200)
        enable = rng.getrandbits(NUM_DOMAINS) | 1 << never
        pulses = [rng.randint(1, 4) for _ in range(NUM_DOMAINS)]
        value = put(write_fields(state, CAP), 0, 8, rng.randint(1, 4))
        value = put(value, 8, 8, rng.randint(1, 4))
        value = put(put(value, 16, 12, timeout), 28, 12, release)
        value = put(value, 40, 4, enable)
        value = put(value, 44, 8, sum((p - 1) << (2 * d) for d, p in enumerate(pulses)))
        if not await self.write_capture(value):
            return
        state = self.any_world().state
        if state["cap_pending"] is not None or state["cap_fields"] != value & CAP_FIELD_MASK:
            raise TestbenchError("capture fields not applied on quiet pads")
        bench.clkctl(never).mode.value = 1
        dead = state["cap_dead"]
        settle, window = max(1, bits(value, 0, 8)), max(1, bits(value, 8, 8))
        if not dead >> never & 1:
            # the first sequence from its requests rising together: cap_start, TIMEOUT, DEAD and the release
            self.capture_timing = (len(bench.request_log), {
                0: -1 - settle, 1: timeout, 2: 2 + timeout + release, 3: 2 + settle + timeout + release + window})
        model.domain_pulses = pulses
        model.domain_captures = [bool(enable >> d & 1 and not dead >> d & 1) for d in range(NUM_DOMAINS)]
        words = []
        events = []
        for number in range(rng.randint(1, 2)):
            words += model_feed(bench, model.random_pattern(rng, FLAG_CAPTURE))
            events.append(("cap_start",))
            if not dead >> never & 1:
                events += [("cap_timeout",), ("cap_dead", 1 << never)]
                dead |= 1 << never
                model.note_cap_fault()
            events.append(("cap_release",))
            words += model_feed(bench, model.random_pattern(rng))
        words += model_feed(bench, packet(STATUS, 0, [rng.getrandbits(32) for _ in range(bench.num_nodes)]))
        self.model.add_events("capture", events)
        self.model.capture_traffic = True
        self.model.forbid_deferred = True
        watched = 1 << CAP | 1 << TOP
        if self.model.open != watched:
            await self.segnet_scan(writes={}, next_open=watched, exact=True)
        bench.submit(words, model=False)
        self.count("capture PATTERNs with a domain that never acknowledges")
        for _ in range(rng.randint(2, 4)):
            await self.segnet_scan(writes={}, next_open=watched, select_ir=False, exact=True)
        self.model.forbid_deferred = False
        await self.quiet_pads()
        self.capture_timing = None
        self.model.capture_traffic = False
        self.check_status_pins()
        # take the domain back: the held request meets a late acknowledge, before or after a CLEAR
        clear_first = rng.random() < 0.5
        state = self.any_world().state
        if clear_first and await self.write_capture(write_fields(state, CAP) | 1 << CAP_CLEAR):
            self.count("capture CLEAR while a dead domain holds its request")
            await self.segnet_scan(writes={}, next_open=self.model.open | 1 << CAP | 1 << TOP)
        bench.clkctl(never).mode.value = 0
        self.model.add_events("capture", [("cap_handshake_done", 1 << never)])
        await self.wait_settled()
        self.check_status_pins()
        if not clear_first and rng.random() < 0.7:
            state = self.any_world().state
            if await self.write_capture(write_fields(state, CAP) | 1 << CAP_CLEAR):
                self.count("capture CLEAR after the late acknowledge")
        state = self.any_world().state
        model.domain_captures = [bool(enable >> d & 1 and not state["cap_dead"] >> d & 1)
                                 for d in range(NUM_DOMAINS)]
        await self.segnet_scan(writes={}, next_open=self.model.open | 1 << CAP | 1 << TOP)
        self.check_status_pins()


    async def op_queue_meet(self):
        """A scan that writes several segments, then at once Select-DR, Capture-DR, Exit1-DR and Update-DR
        with no shift, which writes back what it captured while the first updates are still queued."""
        rng = self.rng
        model = self.model
        want = (1 << NUM_SEGS) - 1 if rng.random() < 0.5 else self.random_open() | 1 << TOP | 1 << MBIST | 1 << BIRA
        if model.open != want:
            if not await self.segnet_scan(writes={}, next_open=want, exact=True):
                return
        await self.wait_settled()
        state = self.any_world().state
        values = {seg: self.random_write(seg, state) for seg in range(NUM_SEGS) if model.open >> seg & 1}
        cycles = self.ir_cycles(IR_SEGNET) if model.ir != IR_SEGNET else []
        vector, length = self.segnet_vector(values, model.open)
        first = scan_cycles(rng, RTI if cycles else self.start_state, "dr", [vector >> p & 1 for p in range(length)],
                            idle_before=settled_gap(NUM_SEGS), idle_after=1)
        # from Update-DR straight on: Select-DR, Capture-DR, Exit1-DR, Update-DR, Run-Test/Idle
        cycles += first[:-1] + [(1, 0), (0, 0), (1, 0), (1, 0), (0, 0)]
        sent = 2 * bin(model.open).count("1")
        before = {world.state["delivered"] for world in model.worlds}
        model.allow_meet = True
        try:
            done = await self.perform(cycles)
        finally:
            model.allow_meet = False
        if done:
            self.count("Update-DR meets queued updates")
            await self.wait_settled()
            reads = bin(model.open).count("1")
            if not await self.segnet_scan(writes={}, next_open=model.open | 1 << TOP, exact=True):
                return
            await self.segnet_scan(writes={}, next_open=model.open, exact=True)
            # the first read's updates have crossed by the second read's Update-DR; the second's still wait
            after = {world.state["delivered"] for world in model.worlds}
            delivered = {a - b for a in after for b in before}
            if len(delivered) == 1:
                self.count(f"queued updates replaced: {sent + reads - delivered.pop()}")

    async def op_lbist(self):
        """New LBIST fields, then a START with PATTERNS or SEED at zero, which is refused as it arrives and
        stores nothing, then ABORT or a field write, either of which clears REFUSED; each read back."""
        rng = self.rng
        await self.wait_settled()
        want = self.model.open | 1 << LBIST | (1 << TOP if rng.random() < 0.5 else 0)
        if self.model.open != want:
            if not await self.segnet_scan(writes={}, next_open=want, exact=True):
                return
        state = self.any_world().state
        writes = {seg: write_fields(state, seg) for seg in range(NUM_SEGS) if self.model.open >> seg & 1}
        for lsb, width in (LB_PATTERNS, LB_SEED, LB_EXPECTED):
            writes[LBIST] = put(writes[LBIST], lsb, width, rng.getrandbits(width))
        if not await self.segnet_scan(writes=writes, next_open=self.model.open, exact=True):
            return
        await self.wait_settled()
        state = self.any_world().state
        writes = {seg: write_fields(state, seg) for seg in range(NUM_SEGS) if self.model.open >> seg & 1}
        value = put(writes[LBIST], *rng.choice([LB_PATTERNS, LB_SEED]), 0)
        writes[LBIST] = put(value, *LB_EXPECTED, rng.getrandbits(32)) | 1 << LB_START
        if not await self.segnet_scan(writes=writes, next_open=self.model.open, exact=True):
            return
        self.count("LBIST START refused as it arrives")
        await self.wait_settled()
        state = self.any_world().state
        writes = {seg: write_fields(state, seg) for seg in range(NUM_SEGS) if self.model.open >> seg & 1}
        if rng.random() < 0.5:
            writes[LBIST] |= 1 << LB_ABORT
        else:
            writes[LBIST] = put(writes[LBIST], *LB_EXPECTED, rng.getrandbits(32))
        if await self.segnet_scan(writes=writes, next_open=self.model.open, exact=True):
            await self.wait_settled()
            await self.segnet_scan(writes={}, next_open=self.model.open, exact=True)

    async def op_check(self):
        """Everything settled, then a scan of every segment reads exactly the model."""
        await self.wait_settled()
        await self.segnet_scan(writes={}, next_open=(1 << NUM_SEGS) - 1)
        await self.segnet_scan(writes={}, next_open=self.random_open())
        if len(self.model.worlds) != 1:
            self.log.info(f"{len(self.model.worlds)} histories after a full read")
        self.check_status_pins()
        self.count("full read")

    def tally_runs(self):
        """Memory results of the runs that ended since the last tally, when every history agrees on them."""
        states = [world.state for world in self.model.worlds]
        if len({(state["runs"], state["status"]) for state in states}) != 1 or states[0]["run_next"] is not None:
            return
        if states[0]["runs"] > self.runs_tallied:
            self.runs_tallied = states[0]["runs"]
            for status in states[0]["status"]:
                self.run_results[memory.mm.STATUS_NAMES[status]] += 1

    def check_status_pins(self):
        dut = self.dut
        pins = (("sts_repair_done", lambda s: s["repair_done"]), ("sts_mbist_busy", lambda s: s["mb_busy"]),
                ("sts_mbist_fail", lambda s: s["mb_fail"]),
                ("sts_cap_fault", lambda s: int(bool(s["cap_timeout"] or s["cap_dead"]))),
                ("sts_lbist_busy", lambda s: 0), ("sts_lbist_fail", lambda s: 0))
        for name, get in pins:
            values = {get(world.state) for world in self.model.worlds}
            seen = to_int(getattr(dut, name))
            if seen not in values:
                self.problems.append(f"{name} {seen}, model {values}")
        if to_int(dut.sts_scan_fail) != 0:
            self.problems.append("sts_scan_fail reads 1 with no failing compare")

    async def run(self):
        await self.start()
        rng = self.rng
        operations = [
            (self.op_instruction, 16), (self.segnet_scan, 30), (self.op_tms_reset, 5), (self.op_trst, 6),
            (self.op_clk_reset, 6), (self.op_traffic, 6), (self.op_deferred, 6), (self.op_mbist_run, 8),
            (self.op_reload, 4), (self.op_check, 6), (self.op_queue_meet, 5),
        ]
        operations += [(self.op_faults, 2), (self.op_capture, 1), (self.op_chain_read, 2), (self.op_program, 2),
                       (self.op_lbist, 2)]
        # every seed runs the memory, capture and burst cases at least this often
        forced = {2: self.op_faults, 4: self.op_lbist, 6: self.op_traffic, 9: self.op_capture,
                  13: self.op_chain_read, 18: self.op_program, 20: self.op_lbist, 22: self.op_traffic,
                  24: self.op_chain_read, 27: self.op_faults, 30: self.op_capture, 33: self.op_chain_read,
                  36: self.op_program, 40: self.op_traffic}
        weights = [w for _, w in operations]
        for number in range(self.operations):
            operation = forced.get(number) or rng.choices([o for o, _ in operations], weights)[0]
            await operation()
            self.tally_runs()
            if self.problems:
                break
        if not self.problems:
            await self.op_source()
        await self.op_check()
        self.tally_runs()
        self.fuses_burned = bin(self.any_world().state["array"]).count("1")
        burns = self.stats.get("PROGRAM that burned fuses", 0)
        if burns < BURN_FLOOR:
            self.problems.append(f"{burns} PROGRAMs burned fuses, fewer than {BURN_FLOOR}")
        values = {name: sorted(found) for name, found in sorted(self.model.values.items())}
        self.log.info(f"seed {self.seed}: {self.model.cycle} TCK cycles, {self.model.updates_sent} segment updates, "
                      f"resets {self.model.reset_counts}; "
                      f"{dict(sorted(self.stats.items()))}; reads {dict(sorted(self.model.seen.items()))}; "
                      f"values read {values}; run results {self.run_results}; fuses burned {self.fuses_burned}")
        assert not self.problems, f"seed {self.seed}:\n  " + "\n  ".join(self.problems[:12])


def new_repair(state, result):
    """Some memory gets a repair that is not yet in the fuses."""
    return any(after and not before for before, after in zip(state["changed"], result[2]))


def model_feed(bench, words):
    bench.expected += bench.model.feed(words)
    return list(words)
