# Logic BIST control at the top: start decision, refusals, ABORT, traffic and resets around a run
import copy
import random

import cocotb
import pytest
from cocotb.triggers import FallingEdge, ReadOnly, Timer

from fr_jtag import (
    IDCODE_DEFAULT, IR_SEGNET, LBIST_COMPLETED, LBIST_EXPECTED, LBIST_FIELDS, LBIST_FLAGS, LBIST_FLAGS_LSB,
    LBIST_PATTERNS, LBIST_SIGNATURE, SEG_BIRA, SEG_CAP, SEG_HOST, SEG_LBIST, SEG_TOP,
    TOP_LBIST_BUSY, TOP_LBIST_FAIL, FrJtag, field, lbist_status, lbist_value, set_field)
from fr_pads import CLK_PS, NUM_DOMAINS, ScanBench, cocotb_tests, run_cocotb, run_known_failure, to_int
from fr_scan_stimulus import compare_configs, random_configs
import model.fr_lbist_model as lbist
from model.fr_scan_model import (
    CHAIN_MASK, CHAINS, DROP_CAUSES, FLAG_CAPTURE, FLAG_DISCARD, ST_CAP_FAULT, ST_UNCONFIGURED, STATUS,
    decode_header, packet)

# top segment
TOP_UPD_COUNT = (4, 4)
TOP_HOST_UNCONFIGURED = 19
TOP_PENDING = 22

# host segment
CLEAR_COUNTERS = 1 << 0
FORCE_UNCONFIGURED = 1 << 1
HOST_PENDING = 56
HOST_UNCONFIGURED = 57

# capture segment
SETTLE = (0, 8)
WINDOW = (8, 8)
TIMEOUT = (16, 12)
RELEASE = (28, 12)
PULSES = (44, 8)
CAP_CLEAR = 1 << 52
CAP_DEAD = (56, 4)
CAP_TIMEOUT = 60
CAP_PENDING = 61

# clock controller model modes
MODE_NORMAL = 0
MODE_NEVER = 1

# clk cycles a pattern of the 2-node build takes beyond its paced words: drain, capture and hold
PATTERN_OVERHEAD = 60

# A run or decision must come within this many clk cycles of its cause, or the test fails as a hang.
WATCHDOG = 200000


# expected values of a run

class RunPlan:
    """A run of patterns from seed on a copy of the scan model, kept for its expected values."""

    def __init__(self, model, seed, patterns):
        self.seed = seed
        self.patterns = patterns
        self.model = copy.deepcopy(model)
        self.outcome = lbist.run(self.model, seed, patterns)
        assert not self.outcome.unknown, f"stimulus: signature bits {self.outcome.unknown:08x} are unknown"
        self.signature = self.outcome.signature
        self.packets = len(self.outcome.returned)

    def start(self, expected=None):
        return lbist_value(self.patterns, self.seed, self.signature if expected is None else expected, start=True)


def commit(bench, plan, count=None, loose_cap_fault=False):
    """The run returned its first count packets (all by default): the bench's model and expected stream
    follow them. Returns the model's outcome of those packets."""
    if count is None or count == plan.packets:
        bench.model = plan.model
        outcome = plan.outcome
    else:
        outcome = lbist.run(bench.model, plan.seed, plan.patterns, packets=count)
    returned = copy.deepcopy(outcome.returned)
    if loose_cap_fault:
        for entry in returned:
            entry.unknown[-1] |= ST_CAP_FAULT << 16
    bench.expected += returned
    return outcome


def run_masks(model, pulses):
    """Chain masks that block every chain whose response can hold an X after the pulse counts of each
    domain. A second pulse spreads an X cell of chain c to chains c - 1, c - 5 and c - 17."""
    masks = []
    for n in model.geometry.enabled:
        unknown = {chain for chain, _ in model.cores[n].x_sources}
        for _ in range(pulses[n % NUM_DOMAINS] - 1):
            unknown |= {(chain - step) % CHAINS for chain in unknown for step in (0, 1, 5, 17)}
        masks.append(CHAIN_MASK & ~sum(1 << chain for chain in unknown))
    return masks


def patterns_for(bench, cycles):
    """Patterns enough for a run of at least cycles clk cycles."""
    geometry = bench.model.geometry
    ring_words = -(-geometry.frame // 32)
    per_pattern = max(geometry.pattern_words, 4 * geometry.frames * ring_words) + PATTERN_OVERHEAD
    return cycles // per_pattern + 1


def returned_packets(words):
    """Split a returned stream into packets by header length."""
    packets = []
    position = 0
    while position < len(words):
        length = decode_header(words[position]).length + 2
        packets.append(words[position:position + length])
        position += length
    return packets


# bench

class RunWatch:
    """Rises and falls of sts_lbist_busy in pad-model cycles, and every cycle of a run that ends with
    in_ready high. A run is busy from the cycle in rises up to the one before its fall."""

    def __init__(self, bench):
        self.bench = bench
        self.rises = []
        self.falls = []
        self.ready_in_run = []
        cocotb.start_soon(self._busy())
        cocotb.start_soon(self._ready())

    async def _busy(self):
        dut = self.bench.dut
        while True:
            await dut.sts_lbist_busy.value_change
            await ReadOnly()
            busy = to_int(dut.sts_lbist_busy)
            if busy == 1 and len(self.rises) == len(self.falls):
                self.rises.append(self.bench.cycle)
                if to_int(dut.in_ready) != 0:
                    self.ready_in_run.append(self.bench.cycle)
            elif busy == 0 and len(self.falls) < len(self.rises):
                self.falls.append(self.bench.cycle)

    async def _ready(self):
        dut = self.bench.dut
        while True:
            await dut.in_ready.value_change
            await ReadOnly()
            if to_int(dut.in_ready) != 0 and to_int(dut.sts_lbist_busy) == 1:
                self.ready_in_run.append(self.bench.cycle)

    @property
    def busy(self):
        return len(self.rises) > len(self.falls)

    async def wait(self, events, count, what, timeout=WATCHDOG):
        waited = 0
        while len(events) < count:
            if waited >= timeout:
                raise AssertionError(f"{what}: not within {timeout} cycles")
            await Timer(100 * CLK_PS, unit="ps")
            waited += 100

    async def begun(self, runs):
        await self.wait(self.rises, runs, f"run {runs} never began")

    async def ended(self, runs):
        await self.wait(self.falls, runs, f"run {runs} never ended")

    def taken_in_run(self, run):
        """Pad words taken in the cycles of a run."""
        first, last = self.rises[run - 1], self.falls[run - 1]
        return [cycle for cycle in self.bench.accepted[:] if first <= cycle < last]


async def setup(dut, seed, pulses=(1,) * NUM_DOMAINS, configure=True):
    bench = ScanBench(dut, seed=seed)
    await bench.start()
    jtag = FrJtag(dut)
    await jtag.trst()
    rng = random.Random(seed)
    if configure:
        await configure_head(bench, rng, pulses)
    return bench, jtag, rng, RunWatch(bench)


def lbist_configs(rng, bench):
    """Normal mode on every node, with shift counts that cover the chains."""
    return random_configs(rng, bench.num_nodes, shifts=rng.randint(bench.chain_len, bench.chain_len + 4),
                          warmup=rng.randint(0, 3), enable=1.0)


async def configure_head(bench, rng, pulses=(1,) * NUM_DOMAINS, configs=None):
    model = bench.model
    bench.submit(model.config_packet(configs or lbist_configs(rng, bench)))
    bench.submit(model.mask_packet(run_masks(model, pulses)))
    await bench.quiet()


def random_seed(rng):
    return rng.getrandbits(64) | 1 << rng.randrange(64)


async def read_lbist(jtag, settle=16):
    return lbist_status(await jtag.read_seg(SEG_LBIST, settle))


def crossing(jtag):
    """TCK cycles after a scan's Update-DR by which all of its updates have reached clk. The crossing moves
    on TCK edges only, so TCK must run that long."""
    return 6 * bin(jtag.open_mask).count("1")


async def write_lbist(jtag, value, stored=True):
    """One LBIST update, crossed to clk on return. stored is False for an update that must store no field,
    so the shadow keeps the fields that the segment holds."""
    fields = jtag.shadow[SEG_LBIST]
    if not jtag.open_mask >> SEG_LBIST & 1:
        await jtag.open(jtag.open_mask | 1 << SEG_LBIST)
    captured = await jtag.write_seg(SEG_LBIST, value, crossing(jtag))
    if not stored:
        jtag.shadow[SEG_LBIST] = fields
    return captured


def flag_problems(status, label, **want):
    wrong = [f"{name} {status[name]:#x} (expected {value:#x})" for name, value in want.items()
             if status[name] != value]
    return [f"{label}: LBIST reads " + ", ".join(wrong)] if wrong else []


def done_problems(status, plan, label):
    return flag_problems(status, label, BUSY=0, PENDING=0, DONE=1, PASS=1, FAIL=0, ABORTED=0,
                         COMPLETED=plan.patterns, SIGNATURE=plan.signature)


def run_problems(watch, run, label):
    problems = []
    if watch.ready_in_run:
        problems.append(f"{label}: in_ready high in run cycles {watch.ready_in_run[:6]}")
    taken = watch.taken_in_run(run)
    if taken:
        problems.append(f"{label}: pad words taken in run cycles {taken[:6]}")
    return problems


def cut_status(bench, rng, keep=3):
    """A STATUS of which only the first keep words are offered, so that a start waits behind it; returns the
    rest of its words."""
    words = packet(STATUS, 0, [rng.getrandbits(32) for _ in range(bench.num_nodes)])
    bench.expected += bench.model.feed(words)
    bench.submit(words[:keep], model=False)
    return words[keep:]


async def run_to_end(bench, jtag, watch, plan, label, run):
    """START on quiet pads, then the end of the run and its status."""
    await write_lbist(jtag, plan.start())
    await watch.begun(run)
    await watch.ended(run)
    commit(bench, plan)
    status = await read_lbist(jtag)
    problems = done_problems(status, plan, label) + run_problems(watch, run, label)
    dut = bench.dut
    if (to_int(dut.sts_lbist_busy), to_int(dut.sts_lbist_fail)) != (0, 0):
        problems.append(f"{label}: sts_lbist_busy and sts_lbist_fail read "
                        f"{to_int(dut.sts_lbist_busy)}, {to_int(dut.sts_lbist_fail)} after a passing run")
    await bench.quiet()
    return problems


# start decision

@cocotb.test()
async def test_start_during_config(dut):
    """START while a CONFIG streams on the pads. The CONFIG is taken whole and decided first: with a bad
    CRC-16 it leaves the head unconfigured, and with a node in compare mode it is accepted. The start is
    refused at the decision either way, no packet is generated, and the pads are taken again."""
    bench, jtag, rng, watch = await setup(dut, 201)
    await jtag.open(1 << SEG_TOP | 1 << SEG_LBIST)
    problems = []
    cases = [("CONFIG with a bad CRC-16", lbist_configs(rng, bench), True),
             ("CONFIG in compare mode", compare_configs(rng, bench.num_nodes), False)]
    for label, configs, corrupt in cases:
        words = bench.model.config_packet(configs)
        if corrupt:
            words[1 + rng.randrange(bench.num_nodes)] ^= 1 << rng.randrange(32)
        bench.expected += bench.model.feed(words)
        keep = rng.randint(1, len(words) - 1)
        bench.submit(words[:keep], model=False)
        value = lbist_value(rng.randint(1, 20), random_seed(rng), rng.getrandbits(32), start=True)
        await write_lbist(jtag, value)
        status = await read_lbist(jtag)
        problems += flag_problems(status, f"{label}, {keep} words taken", PENDING=1, BUSY=0, REFUSED=0,
                                  fields=value & LBIST_FIELDS)
        bench.submit(words[keep:], model=False)
        await bench.quiet()
        status = await read_lbist(jtag)
        problems += flag_problems(status, f"{label}, once decided", PENDING=0, BUSY=0, DONE=0, REFUSED=1,
                                  ABORTED=0, fields=value & LBIST_FIELDS)
        top = (await jtag.segnet())[SEG_TOP]
        unconfigured = int(not bench.model.configured)
        if field(top, TOP_HOST_UNCONFIGURED, 1) != unconfigured or unconfigured != int(corrupt):
            problems.append(f"{label}: HOST_UNCONFIGURED reads {field(top, TOP_HOST_UNCONFIGURED, 1)}, model "
                            f"{unconfigured}")
        # the pads are taken again
        bench.submit(packet(STATUS, 0, [rng.getrandbits(32) for _ in range(bench.num_nodes)]))
        await bench.quiet()
    if watch.rises:
        problems.append(f"sts_lbist_busy rose in cycles {watch.rises} although every start was refused")
    bench.check_returned()

    # a normal CONFIG and MASK, and the next start runs
    await configure_head(bench, rng)
    plan = RunPlan(bench.model, random_seed(rng), rng.randint(2, 6))
    problems += await run_to_end(bench, jtag, watch, plan, "run after the refusals", 1)
    bench.check_returned()
    bench.check_cores()
    bench.check_timing()
    assert not problems, "START during a CONFIG:\n  " + "\n  ".join(problems)


@cocotb.test()
async def test_start_meets_config_header(dut):
    """A START crossing to clk while the header of a CONFIG with a bad CRC-16 is offered on the pads, swept
    over the cycles around the crossing. A header taken before the decision is decided first, so the start
    is refused; a header held back waits for the run, which goes on the old configuration. Every trial must
    be one or the other, the sweep must see both, and a good CONFIG and MASK behind each trial restore the
    head."""
    bench, jtag, rng, watch = await setup(dut, 211)
    configs = list(bench.model.geometry.configs)
    await jtag.open(1 << SEG_LBIST)
    layout_offset = 7
    problems = []
    outcomes = []
    previous = None
    for delay in list(range(12, 40)) + [rng.randint(0, 47) for _ in range(4)]:
        model = bench.model
        plan = RunPlan(model, random_seed(rng), 1)
        bad = model.config_packet(configs)
        bad[1] ^= 1 << rng.randrange(32)
        first = bench.queue.stop
        vector, length = jtag.segnet_vector({SEG_LBIST: plan.start()})
        tms, tdi = jtag.ir_sequence(IR_SEGNET)
        dr_tms, dr_tdi, shift_edge, update_edge = jtag.dr_sequence(length, vector)
        shift_edge += len(tms)
        update_edge += len(tms)
        tms += dr_tms + [0] * 16
        tdi += dr_tdi + [0] * 16

        async def offer(wait_ps):
            await Timer(wait_ps, unit="ps")
            bench.submit(bad, model=False)

        def at_rise(index):
            if index == update_edge:
                cocotb.start_soon(offer(delay * CLK_PS + rng.randrange(1, CLK_PS)))

        runs = len(watch.rises)
        tdo = await jtag.bitbang(tms, tdi, at_rise)
        jtag.synced_idle()
        captured = sum((tdo[shift_edge + k] or 0) << k for k in range(length))
        if previous is not None:
            status = lbist_status(captured >> layout_offset)
            want = dict(DONE=1, PASS=1, REFUSED=0) if previous else dict(DONE=0, PASS=0, REFUSED=1)
            problems += flag_problems(status, f"delay {outcomes[-1][0]} read in the next trial", BUSY=0,
                                      PENDING=0, **want)
        await bench.quiet(check=False)
        granted = len(watch.rises) > runs
        header = bench.accepted[first]
        if granted:
            if watch.falls[-1] > header:
                problems.append(f"delay {delay}: the CONFIG header was taken in cycle {header}, inside the run "
                                f"from {watch.rises[-1]} to {watch.falls[-1]}")
            commit(bench, plan)
        bench.expected += bench.model.feed(bad)
        outcomes.append((delay, granted))
        previous = granted
        await configure_head(bench, rng, configs=configs)
    bench.check_returned()
    seen = lbist_status((await jtag.segnet())[SEG_LBIST])
    problems += flag_problems(seen, "after the last trial", BUSY=0, PENDING=0, REFUSED=int(not previous))
    dut._log.info(f"(delay, granted) per trial: {outcomes}")
    refused = [delay for delay, granted in outcomes if not granted]
    granted = [delay for delay, granted in outcomes if granted]
    if not refused or not granted:
        problems.append("stimulus: the sweep did not reach both orders")
    elif max(refused) > min(granted) + 1:
        problems.append(f"headers offered up to delay {max(refused)} were decided before the start, but one at "
                        f"delay {min(granted)} waited for the run")
    bench.check_cores()
    bench.check_timing()
    assert not problems, "START meeting a CONFIG header:\n  " + "\n  ".join(problems[:12])


@cocotb.test()
async def test_start_with_force_unconfigured(dut):
    """START and FORCE_UNCONFIGURED in one scan: the host update is applied first and the start is refused
    at the decision."""
    bench, jtag, rng, watch = await setup(dut, 202)
    await jtag.open(1 << SEG_TOP | 1 << SEG_HOST | 1 << SEG_LBIST)
    value = lbist_value(rng.randint(1, 20), random_seed(rng), rng.getrandbits(32), start=True)
    await jtag.segnet({SEG_HOST: FORCE_UNCONFIGURED, SEG_LBIST: value})
    await jtag.idle(60)
    bench.model.configured = False
    seen = await jtag.segnet()
    status = lbist_status(seen[SEG_LBIST])
    problems = flag_problems(status, "START with FORCE_UNCONFIGURED", PENDING=0, BUSY=0, DONE=0, REFUSED=1,
                             fields=value & LBIST_FIELDS)
    if (field(seen[SEG_HOST], HOST_UNCONFIGURED, 1), field(seen[SEG_TOP], TOP_HOST_UNCONFIGURED, 1)) != (1, 1):
        problems.append(f"host and top UNCONFIGURED read {field(seen[SEG_HOST], HOST_UNCONFIGURED, 1)}, "
                        f"{field(seen[SEG_TOP], TOP_HOST_UNCONFIGURED, 1)} after FORCE_UNCONFIGURED")
    await bench.cycles(400)
    if watch.rises:
        problems.append(f"sts_lbist_busy rose in cycles {watch.rises} although the start was refused")
    await configure_head(bench, rng)
    plan = RunPlan(bench.model, random_seed(rng), rng.randint(2, 6))
    problems += await run_to_end(bench, jtag, watch, plan, "run after CONFIG", 1)
    bench.check_returned()
    bench.check_cores()
    bench.check_timing()
    assert not problems, "START with FORCE_UNCONFIGURED:\n  " + "\n  ".join(problems)


@cocotb.test()
async def test_capture_update_before_start(dut):
    """A capture PATTERN, then in one scan new capture settings and START, both arriving while the pattern's
    capture waits for a late acknowledge. The settings are applied at the quiet point before the start is
    decided, so every capture of the run uses them and the signature is the model's under them."""
    rng = random.Random(203)
    new_pulses = [rng.randint(2, 4) for _ in range(NUM_DOMAINS)]
    bench, jtag, _, watch = await setup(dut, 203, pulses=new_pulses)
    model = bench.model
    await jtag.open(1 << SEG_CAP | 1 << SEG_LBIST)
    await jtag.write_fields(SEG_CAP, [(*TIMEOUT, 4095), (*RELEASE, 4095)], crossing(jtag))
    await bench.quiet()
    cap = (await jtag.segnet())[SEG_CAP]
    assert (field(cap, *TIMEOUT), field(cap, *RELEASE)) == (4095, 4095), f"stimulus: capture segment {cap:#x}"
    problems = []

    # The pad pattern's acknowledges come about 4,000 cycles after its requests, within TIMEOUT and well
    # after the scan below; the run's come after 40.
    for d in range(NUM_DOMAINS):
        bench.clkctl(d).delay.value = 4000
    first_request = len(bench.request_log)
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    for _ in range(100):
        if len(bench.request_log) > first_request:
            break
        await bench.cycles(20)
    assert len(bench.request_log) > first_request, "stimulus: the pad pattern raised no capture request"
    for d in range(NUM_DOMAINS):
        bench.clkctl(d).delay.value = 40
    settle, window = rng.randint(1, 4), rng.randint(1, 4)
    pulse_field = sum((count - 1) << (2 * d) for d, count in enumerate(new_pulses))
    cap_value = set_field(set_field(set_field(jtag.shadow[SEG_CAP], *PULSES, pulse_field), *SETTLE, settle),
                          *WINDOW, window)
    model.domain_pulses = list(new_pulses)
    plan = RunPlan(model, random_seed(rng), rng.randint(3, 5))
    await jtag.segnet({SEG_CAP: cap_value, SEG_LBIST: plan.start()})
    await jtag.idle(crossing(jtag))
    if to_int(dut.cap_ack) != 0 or len(bench.request_log) != first_request + NUM_DOMAINS:
        problems.append(f"stimulus: the pad pattern's capture ended before both updates had crossed "
                        f"(cap_ack {to_int(dut.cap_ack)}, {len(bench.request_log) - first_request} requests)")
    await watch.begun(1)
    await watch.ended(1)
    commit(bench, plan)
    status = await read_lbist(jtag)
    problems += done_problems(status, plan, "run after the capture update") + run_problems(watch, 1, "run")
    cap = (await jtag.segnet())[SEG_CAP]
    if field(cap, CAP_PENDING, 1) or field(cap, *PULSES) != pulse_field:
        problems.append(f"capture segment reads {cap:#x} after the run, expected PULSES {pulse_field:#x} applied")
    requests = bench.request_log[first_request:]
    old = [count for _, _, count in requests[:NUM_DOMAINS]]
    if old != [1] * NUM_DOMAINS:
        problems.append(f"the pad pattern's capture used pulse counts {old}, expected the old ones")
    later = sorted({(domain, count) for cycle, domain, count in requests[NUM_DOMAINS:]})
    if later != [(d, new_pulses[d]) for d in range(NUM_DOMAINS)]:
        problems.append(f"the run's captures used (domain, pulses) {later}, expected {new_pulses}")
    if len(requests) != NUM_DOMAINS * (plan.patterns + 1):
        problems.append(f"{len(requests)} capture requests for the pad pattern and {plan.patterns} patterns")
    await bench.quiet()
    bench.check_returned()
    bench.check_cores()
    bench.check_timing()
    assert not problems, "capture update before START:\n  " + "\n  ".join(problems)


@cocotb.test()
async def test_start_after_reset(dut):
    """The LBIST segment reads zero after the rst_n from power-up. The head is unconfigured then, so START is
    refused at the decision. After a CONFIG and a MASK a run passes."""
    bench, jtag, rng, watch = await setup(dut, 204, configure=False)
    problems = []
    seen = await jtag.read_seg(SEG_LBIST)
    if seen:
        problems.append(f"LBIST segment reads {seen:#x} after the first rst_n, {lbist_status(seen)}")
    value = lbist_value(rng.randint(1, 20), random_seed(rng), rng.getrandbits(32), start=True)
    await write_lbist(jtag, value)
    await jtag.idle(40)
    status = await read_lbist(jtag)
    problems += flag_problems(status, "START after rst_n", PENDING=0, BUSY=0, DONE=0, REFUSED=1,
                              fields=value & LBIST_FIELDS)
    if watch.rises:
        problems.append(f"sts_lbist_busy rose in cycles {watch.rises} with the head unconfigured")
    await configure_head(bench, rng)
    plan = RunPlan(bench.model, random_seed(rng), rng.randint(4, 10))
    problems += await run_to_end(bench, jtag, watch, plan, "run after CONFIG and MASK", 1)
    bench.check_returned()
    bench.check_cores()
    bench.check_timing()
    assert not problems, "START after rst_n:\n  " + "\n  ".join(problems)


# refusals and ABORT

@cocotb.test()
async def test_refused_on_arrival(dut):
    """START with PATTERNS or SEED at zero, a START while one is pending and while a run goes, and a field
    change during a run are refused whole as they arrive; ABORT with nothing pending and a field change
    with none clear REFUSED; polls that write back what they read are ignored and leave it as it was."""
    bench, jtag, rng, watch = await setup(dut, 205)
    await jtag.open(1 << SEG_TOP | 1 << SEG_LBIST)
    problems = []

    async def check(label, **want):
        nonlocal problems
        problems += flag_problems(await read_lbist(jtag), label, **want)

    # idle segment
    stored = lbist_value(rng.randint(1, 99), random_seed(rng), rng.getrandbits(32))
    await write_lbist(jtag, stored)
    await check("field write", REFUSED=0, PENDING=0, fields=stored)
    await write_lbist(jtag, lbist_value(0, random_seed(rng), rng.getrandbits(32), start=True), stored=False)
    await check("START with PATTERNS 0", REFUSED=1, PENDING=0, BUSY=0, fields=stored)
    await check("write-back after a refusal", REFUSED=1, fields=stored)
    stored = set_field(stored, *LBIST_EXPECTED, rng.getrandbits(32))
    await write_lbist(jtag, stored)
    await check("field change", REFUSED=0, fields=stored)
    await write_lbist(jtag, lbist_value(rng.randint(1, 99), 0, rng.getrandbits(32), start=True), stored=False)
    await check("START with SEED 0", REFUSED=1, PENDING=0, BUSY=0, fields=stored)
    await write_lbist(jtag, lbist_value(rng.randint(1, 99), random_seed(rng), 0, abort=True), stored=False)
    await check("ABORT with nothing pending", REFUSED=0, PENDING=0, ABORTED=0, fields=stored)
    if watch.rises:
        problems.append(f"sts_lbist_busy rose in cycles {watch.rises} on an idle segment")

    # a second START while the first waits behind a cut STATUS
    rest = cut_status(bench, rng)
    await bench.wait_sent()
    plan = RunPlan(bench.model, random_seed(rng), patterns_for(bench, 3000))
    await write_lbist(jtag, plan.start())
    await check("pending start, polled", PENDING=1, REFUSED=0, BUSY=0)
    second = lbist_value(rng.randint(1, 99), random_seed(rng), rng.getrandbits(32), start=True)
    await write_lbist(jtag, second, stored=False)
    await check("START while pending", PENDING=1, REFUSED=1, BUSY=0, fields=plan.start() & LBIST_FIELDS)
    bench.submit(rest, model=False)
    await watch.begun(1)
    await watch.ended(1)
    commit(bench, plan)
    status = await read_lbist(jtag)
    problems += flag_problems(status, "run after a START while pending", BUSY=0, DONE=1, PASS=1, REFUSED=1,
                              COMPLETED=plan.patterns, SIGNATURE=plan.signature)
    problems += run_problems(watch, 1, "first run")

    # during a run: polls, then a START; then in the next run a field change
    for run, label in ((2, "START while running"), (3, "field change while running")):
        await bench.quiet()
        plan = RunPlan(bench.model, random_seed(rng), patterns_for(bench, 14000))
        await write_lbist(jtag, plan.start())
        await watch.begun(run)
        await check(f"run {run}, polled", BUSY=1, REFUSED=0, fields=plan.start() & LBIST_FIELDS)
        if run == 2:
            changed = lbist_value(rng.randint(1, 99), random_seed(rng), rng.getrandbits(32), start=True)
        else:
            changed = set_field(plan.start() & LBIST_FIELDS, *LBIST_EXPECTED, plan.signature ^ 1 << rng.randrange(32))
        await write_lbist(jtag, changed, stored=False)
        await check(label, BUSY=1, REFUSED=1, fields=plan.start() & LBIST_FIELDS)
        if not watch.busy:
            problems.append(f"stimulus: run {run} ended before the reads")
        await watch.ended(run)
        commit(bench, plan)
        status = await read_lbist(jtag)
        problems += flag_problems(status, f"after the {label}", BUSY=0, DONE=1, PASS=1, FAIL=0, REFUSED=1,
                                  COMPLETED=plan.patterns, SIGNATURE=plan.signature)
        problems += run_problems(watch, run, f"run {run}")
    await bench.quiet()
    bench.check_returned()
    bench.check_cores()
    bench.check_timing()
    assert not problems, "refusals on arrival:\n  " + "\n  ".join(problems)


@cocotb.test()
async def test_abort(dut):
    """ABORT of a pending start withdraws it. ABORT in mid-run ends the run after the packet being sent, with
    ABORTED set and no PASS, FAIL or DONE, and what returned is a prefix of the run. A tester pattern set
    that starts with a discard-unload PATTERN then passes against the scan model."""
    bench, jtag, rng, watch = await setup(dut, 206)
    await jtag.open(1 << SEG_TOP | 1 << SEG_LBIST)
    problems = []

    # pending
    rest = cut_status(bench, rng)
    await bench.wait_sent()
    value = lbist_value(rng.randint(1, 50), random_seed(rng), rng.getrandbits(32), start=True)
    await write_lbist(jtag, value)
    problems += flag_problems(await read_lbist(jtag), "pending start", PENDING=1, BUSY=0)
    await write_lbist(jtag, lbist_value(rng.randint(1, 50), random_seed(rng), rng.getrandbits(32), abort=True),
                      stored=False)
    problems += flag_problems(await read_lbist(jtag), "ABORT of a pending start", PENDING=0, BUSY=0, DONE=0,
                              PASS=0, FAIL=0, ABORTED=1, REFUSED=0, fields=value & LBIST_FIELDS)
    bench.submit(rest, model=False)
    await bench.quiet()
    await bench.cycles(200)
    if watch.rises:
        problems.append(f"sts_lbist_busy rose in cycles {watch.rises} after the pending start was withdrawn")
    bench.check_returned()

    # mid-run
    plan = RunPlan(bench.model, random_seed(rng), patterns_for(bench, 40000))
    base = len(bench.out)
    await write_lbist(jtag, plan.start())
    await watch.begun(1)
    await bench.cycles(rng.randint(200, 3000))
    await write_lbist(jtag, plan.start() & ~1 | 2, stored=False)
    # the ABORT has reached clk by now
    arrived = len(bench.out) - base
    await watch.ended(1)
    await bench.quiet(check=False)
    returned = returned_packets(bench.out[base:])
    count = len(returned)
    status = await read_lbist(jtag)
    if not 1 <= count < plan.packets:
        problems.append(f"the aborted run returned {count} of its {plan.packets} packets")
        count = max(1, min(count, plan.packets))
    ends = [sum(map(len, returned[:index + 1])) for index in range(len(returned))]
    after = sum(1 for end in ends if end > arrived)
    if after > 2:
        problems.append(f"{after} trailers of the run returned after the ABORT reached clk, expected at most the "
                        f"packet returning and the one being sent")
    outcome = commit(bench, plan, count)
    problems += flag_problems(status, "ABORT in mid-run", BUSY=0, PENDING=0, DONE=0, PASS=0, FAIL=0, ABORTED=1,
                              COMPLETED=outcome.completed, SIGNATURE=outcome.signature)
    problems += run_problems(watch, 1, "aborted run")
    dut._log.info(f"ABORT after {arrived} returned words: {count} of {plan.packets} packets returned")
    bench.check_returned()

    # the tester's next set starts with a discard-unload PATTERN
    model = bench.model
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE | FLAG_DISCARD))
    for _ in range(3):
        bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    bench.submit(model.random_pattern(rng))
    bench.submit(model.flush_packet())
    await bench.quiet()
    bench.check_returned()
    bench.check_cores()
    bench.check_timing()
    assert not problems, "ABORT:\n  " + "\n  ".join(problems)


@cocotb.test()
async def test_field_update_after_run(dut):
    """After a run of 3 patterns, an update without an action bit that changes the fields is stored and clears
    REFUSED, while DONE, PASS, COMPLETED and SIGNATURE keep the run's values, also with PATTERNS below
    COMPLETED. It comes once as a scan of zeros that closes the network, once as PATTERNS 2 over the stored
    fields, and each time a START of 2 patterns then runs to COMPLETED 2."""
    bench, jtag, rng, watch = await setup(dut, 212)
    watched = 1 << SEG_TOP | 1 << SEG_LBIST
    await jtag.open(watched)
    problems = []
    runs = 0
    for label in ("scan of zeros", "PATTERNS 2"):
        plan = RunPlan(bench.model, random_seed(rng), 3)
        assert plan.outcome.completed == 3, f"model: a run of 3 patterns completes {plan.outcome.completed}"
        runs += 1
        problems += await run_to_end(bench, jtag, watch, plan, f"{label}: run of 3", runs)

        if label == "scan of zeros":
            # zeros through the whole chain, so every insertion bit closes and both open segments take 0
            settle = crossing(jtag)
            await jtag.segnet({SEG_TOP: 0, SEG_LBIST: 0}, next_open=0)
            await jtag.idle(settle)
            written = 0
        else:
            written = set_field(jtag.shadow[SEG_LBIST], *LBIST_PATTERNS, 2)
            await write_lbist(jtag, written)

        # whole read view: new fields, the run's DONE, PASS, COMPLETED and SIGNATURE, and nothing else
        seen = await jtag.read_seg(SEG_LBIST)
        want = written | sum(1 << (LBIST_FLAGS_LSB + LBIST_FLAGS.index(name)) for name in ("DONE", "PASS"))
        want = set_field(want, *LBIST_COMPLETED, plan.outcome.completed)
        want = set_field(want, *LBIST_SIGNATURE, plan.signature)
        if seen != want:
            problems.append(f"{label}: LBIST segment reads {seen:#046x}, expected {want:#046x}")
            problems += flag_problems(lbist_status(seen), label, **lbist_status(want))
        if len(watch.rises) != runs:
            problems.append(f"{label}: sts_lbist_busy rose after an update without START")
        pins = (to_int(dut.sts_lbist_busy), to_int(dut.sts_lbist_fail))
        if pins != (0, 0):
            problems.append(f"{label}: sts_lbist_busy and sts_lbist_fail read {pins} after the update")

        # the next START is accepted, and its own K is what COMPLETED reads at DONE
        await jtag.open(watched)
        follow = RunPlan(bench.model, random_seed(rng), 2)
        runs += 1
        problems += await run_to_end(bench, jtag, watch, follow, f"{label}: run of 2 after the update", runs)
        problems += flag_problems(await read_lbist(jtag), f"{label}: run of 2 after the update", REFUSED=0,
                                  CAP_FAULT=0, fields=follow.start() & LBIST_FIELDS)
    bench.check_returned()
    bench.check_cores()
    bench.check_timing()
    assert not problems, "field update after a run:\n  " + "\n  ".join(problems)


# traffic during a run

@cocotb.test()
async def test_updates_and_pads_wait_for_run(dut):
    """Host and capture updates written during a run show PENDING and are applied after it, and pad packets
    offered during it wait with in_ready low in every cycle of the run and are taken after the updates."""
    rng = random.Random(207)
    new_pulses = [rng.randint(2, 4) for _ in range(NUM_DOMAINS)]
    bench, jtag, _, watch = await setup(dut, 207, pulses=new_pulses)
    model = bench.model
    watched = 1 << SEG_TOP | 1 << SEG_HOST | 1 << SEG_CAP | 1 << SEG_LBIST
    await jtag.open(watched)
    # a drop to clear
    bad = packet(STATUS, 0, [0] * bench.num_nodes)
    bad[-1] ^= 1
    bench.submit(bad)
    await bench.quiet()
    problems = []

    plan = RunPlan(model, random_seed(rng), patterns_for(bench, 20000))
    await write_lbist(jtag, plan.start())
    await watch.begun(1)
    pad_packets = [packet(STATUS, 0, [rng.getrandbits(32) for _ in range(bench.num_nodes)])]
    first_word = bench.queue.stop
    for words in pad_packets:
        bench.submit(words, model=False)
    pulse_field = sum((count - 1) << (2 * d) for d, count in enumerate(new_pulses))
    cap_value = set_field(jtag.shadow[SEG_CAP], *PULSES, pulse_field)
    await jtag.segnet({SEG_HOST: CLEAR_COUNTERS, SEG_CAP: cap_value})
    await jtag.idle(60)
    seen = await jtag.segnet()
    pending = (field(seen[SEG_TOP], TOP_PENDING, 1), field(seen[SEG_HOST], HOST_PENDING, 1),
               field(seen[SEG_CAP], CAP_PENDING, 1))
    if pending != (1, 1, 1):
        problems.append(f"top, host, capture PENDING read {pending} during the run")
    problems += flag_problems(lbist_status(seen[SEG_LBIST]), "polled with the updates pending", BUSY=1, REFUSED=0)
    if not watch.busy:
        problems.append("stimulus: the run ended before the updates were read")
    await watch.ended(1)
    commit(bench, plan)

    # the updates are applied, then the pad packets are taken
    model = bench.model
    model.counters = [0] * DROP_CAUSES
    model.domain_pulses = list(new_pulses)
    for words in pad_packets:
        bench.expected += model.feed(words)
    first_request = len(bench.request_log)
    more = [model.random_pattern(rng, FLAG_CAPTURE), model.random_pattern(rng, FLAG_CAPTURE)]
    for words in more:
        bench.submit(words)
    await bench.quiet()
    status = await read_lbist(jtag)
    problems += done_problems(status, plan, "run with updates waiting") + run_problems(watch, 1, "run")
    if bench.offer_cycle(first_word) >= watch.falls[0]:
        problems.append("stimulus: the pad words were first offered after the run")
    taken = bench.accepted[-sum(map(len, pad_packets + more))]
    dut._log.info(f"run from cycle {watch.rises[0]} to {watch.falls[0]}, pad words offered from "
                  f"{bench.offer_cycle(first_word)}, first taken in {taken}")
    seen = await jtag.segnet()
    if [field(seen[SEG_HOST], 8 + 8 * cause, 8) for cause in range(DROP_CAUSES)] != model.counters:
        problems.append(f"host counters read {seen[SEG_HOST]:#x} after the run, model {model.counters}")
    if (field(seen[SEG_TOP], TOP_PENDING, 1), field(seen[SEG_HOST], HOST_PENDING, 1),
            field(seen[SEG_CAP], CAP_PENDING, 1)) != (0, 0, 0):
        problems.append("PENDING still set after the run")
    during = sorted({count for cycle, _, count in bench.request_log[:first_request]
                     if watch.rises[0] <= cycle < watch.falls[0]})
    if during != [1]:
        problems.append(f"captures of the run used pulse counts {during}, expected the old count 1")
    later = sorted({(domain, count) for _, domain, count in bench.request_log[first_request:]})
    if later != [(d, new_pulses[d]) for d in range(NUM_DOMAINS)]:
        problems.append(f"captures after the run used (domain, pulses) {later}, expected {new_pulses}")
    bench.check_returned()
    bench.check_cores()
    bench.check_timing()
    assert not problems, "updates and pad words during a run:\n  " + "\n  ".join(problems)


@cocotb.test()
async def test_capture_faults_in_run(dut):
    """A domain that acknowledges past TIMEOUT, and in a second run one that never does and goes dead: each
    run completes with the model's signature and sets CAP_FAULT. A later START clears it."""
    bench, jtag, rng, watch = await setup(dut, 208)
    await jtag.open(1 << SEG_TOP | 1 << SEG_CAP | 1 << SEG_LBIST)
    problems = []
    label = "late acknowledge"
    bench.clkctl(0).delay.value = 140
    plan = RunPlan(bench.model, random_seed(rng), rng.randint(3, 6))
    await write_lbist(jtag, plan.start())
    await watch.begun(1)
    await watch.ended(1)
    commit(bench, plan, loose_cap_fault=True)
    problems += flag_problems(await read_lbist(jtag), label, BUSY=0, DONE=1, PASS=1, CAP_FAULT=1,
                              COMPLETED=plan.patterns, SIGNATURE=plan.signature)
    cap = (await jtag.segnet())[SEG_CAP]
    if (field(cap, CAP_TIMEOUT, 1), field(cap, *CAP_DEAD)) != (1, 0):
        problems.append(f"{label}: capture TIMEOUT and DEAD read {field(cap, CAP_TIMEOUT, 1)}, "
                        f"{field(cap, *CAP_DEAD):#x}")
    bench.clkctl(0).delay.value = 0
    await jtag.write_seg(SEG_CAP, jtag.shadow[SEG_CAP] | CAP_CLEAR, crossing(jtag))

    label = "dead domain"
    never = 1
    bench.clkctl(never).mode.value = MODE_NEVER
    bench.model.domain_captures[never] = False
    plan = RunPlan(bench.model, random_seed(rng), rng.randint(3, 6))
    await write_lbist(jtag, plan.start())
    await watch.begun(2)
    await watch.ended(2)
    commit(bench, plan, loose_cap_fault=True)
    problems += flag_problems(await read_lbist(jtag), label, BUSY=0, DONE=1, PASS=1, CAP_FAULT=1,
                              COMPLETED=plan.patterns, SIGNATURE=plan.signature)
    cap = (await jtag.segnet())[SEG_CAP]
    if field(cap, *CAP_DEAD) != 1 << never:
        problems.append(f"{label}: capture DEAD reads {field(cap, *CAP_DEAD):#x}")
    if to_int(dut.sts_cap_fault) != 1:
        problems.append(f"{label}: sts_cap_fault reads {to_int(dut.sts_cap_fault)}")
    await bench.quiet(check=False)
    bench.check_returned()
    # the held request meets the acknowledge now, which gives the core one late capture
    requests = bench.counter(f"d{never}", "pulse_total")
    bench.clkctl(never).mode.value = MODE_NORMAL
    await bench.cycles(100)
    for _ in range(bench.counter(f"d{never}", "pulse_total") - requests):
        bench.model.cores[never].capture()
    bench.model.domain_captures[never] = True
    await jtag.write_seg(SEG_CAP, jtag.shadow[SEG_CAP] | CAP_CLEAR, crossing(jtag))

    plan = RunPlan(bench.model, random_seed(rng), rng.randint(2, 4))
    problems += await run_to_end(bench, jtag, watch, plan, "run after the capture CLEAR", 3)
    problems += flag_problems(await read_lbist(jtag), "run after the capture CLEAR", CAP_FAULT=0)
    bench.check_returned()
    bench.check_cores()
    bench.check_timing()
    assert not problems, "capture faults in a run:\n  " + "\n  ".join(problems)


# resets

@cocotb.test()
async def test_resets_in_run(dut):
    """trst_n alone in mid-run leaves the run going to its signature, and a DR scan from the first TCK edge
    after it reads IDCODE. A START still queued on the TCK side when trst_n falls is lost. rst_n alone in
    mid-run ends the run and clears the segment, and a STATUS offered in the first cycle after it is taken
    in the first cycle in_ready is high."""
    bench, jtag, rng, watch = await setup(dut, 209)
    await jtag.open(1 << SEG_TOP | 1 << SEG_LBIST)
    problems = []

    # trst_n in mid-run
    plan = RunPlan(bench.model, random_seed(rng), patterns_for(bench, 8000))
    await write_lbist(jtag, plan.start())
    await watch.begun(1)
    await bench.cycles(rng.randint(100, 1500))
    idcode, tdo_en_low = await jtag.trst_then_dr(32)
    jtag.synced_idle()
    if idcode != IDCODE_DEFAULT or not tdo_en_low:
        problems.append(f"DR scan right after trst_n read {idcode:#x}, tdo_en low in the pulse {tdo_en_low}")
    if not watch.busy:
        problems.append("stimulus: the run ended before trst_n")
    await watch.ended(1)
    commit(bench, plan)
    problems += done_problems(await read_lbist(jtag), plan, "run through trst_n")

    # a START queued behind four other segments when trst_n falls
    await bench.quiet()
    await jtag.open(1 << SEG_TOP | 1 << SEG_HOST | 1 << SEG_CAP | 1 << SEG_BIRA | 1 << SEG_LBIST)
    await jtag.idle(40)
    before = field(await jtag.snapshot(), *TOP_UPD_COUNT)
    kept = jtag.shadow[SEG_LBIST]
    lost = RunPlan(bench.model, random_seed(rng), 3)
    vector, length = jtag.segnet_vector({SEG_LBIST: lost.start()})
    tms, tdi = jtag.ir_sequence(IR_SEGNET)
    dr_tms, dr_tdi, _, update_edge = jtag.dr_sequence(length, vector)
    update_edge += len(tms)
    tms += dr_tms + [0] * 12
    tdi += dr_tdi + [0] * 12

    def at_rise(index):
        if index == update_edge + 8:
            dut.trst_n.value = 0

    await jtag.bitbang(tms, tdi, at_rise)
    dut.trst_n.value = 1
    jtag.after_tap_reset()
    await Timer(40, unit="ns")
    await jtag.idle(40)
    crossed = (field(await jtag.snapshot(), *TOP_UPD_COUNT) - before) % 16
    if crossed not in (1, 2):
        problems.append(f"{crossed} updates of the scan cut by trst_n crossed, expected the first one or two")
    await jtag.open(1 << SEG_TOP | 1 << SEG_LBIST)
    problems += flag_problems(await read_lbist(jtag), "START dropped by trst_n", PENDING=0, BUSY=0, fields=kept)
    await bench.cycles(300)
    if len(watch.rises) != 1:
        problems.append("a run began from a START that trst_n dropped")

    # rst_n in mid-run, then a STATUS offered from the first cycle after it
    plan = RunPlan(bench.model, random_seed(rng), patterns_for(bench, 8000))
    await write_lbist(jtag, plan.start())
    await watch.begun(2)
    await bench.cycles(rng.randint(200, 2000))
    await FallingEdge(dut.clk)
    if not watch.busy:
        problems.append("stimulus: the run ended before rst_n")
    bench.assert_reset()
    await Timer(CLK_PS // 4, unit="ps")
    await ReadOnly()
    pins = (to_int(dut.sts_lbist_busy), to_int(dut.sts_lbist_fail))
    if pins != (0, 0):
        problems.append(f"sts_lbist_busy and sts_lbist_fail read {pins} while rst_n is low")
    await bench.release_reset(3)
    first_sample = bench.cycle
    await FallingEdge(dut.clk)
    header = bench.queue.stop
    before_taken = len(bench.accepted)
    returned = bench.submit(packet(STATUS, 0, [rng.getrandbits(32) for _ in range(bench.num_nodes)]))
    jtag.after_clk_reset()
    await bench.quiet()
    offered = bench.offer_cycle(header) - first_sample + 1
    taken = bench.accepted[before_taken] - first_sample + 1
    ready = bench.ready_seen_after_reset
    if offered != 3 or ready is None or ready < 3 or taken != ready:
        problems.append(f"STATUS after rst_n first offered in sample {offered}, taken in sample {taken}, in_ready "
                        f"first high in sample {ready}")
    if not returned[0].status & ST_UNCONFIGURED:
        problems.append("model: the head is configured after rst_n")
    if len(watch.falls) != 2:
        problems.append("sts_lbist_busy did not fall at rst_n")
    seen = await jtag.segnet()
    status = lbist_status(seen[SEG_LBIST])
    if seen[SEG_LBIST] != 0:
        problems.append(f"LBIST segment reads {seen[SEG_LBIST]:#x} after rst_n in mid-run, {status}")
    if field(seen[SEG_TOP], TOP_LBIST_BUSY, 2):
        problems.append(f"top segment reads {seen[SEG_TOP]:#x} after rst_n in mid-run")
    bench.check_returned()
    bench.check_timing()
    assert not problems, "resets in a run:\n  " + "\n  ".join(problems)


# status

@cocotb.test()
async def test_status_follows_segment(dut):
    """LBIST_BUSY and LBIST_FAIL in the top segment and its SNAPSHOT copy, and sts_lbist_busy and
    sts_lbist_fail, follow BUSY and FAIL of the LBIST segment through a passing run, a run failing on a
    planted core defect with the signature the model predicts, and the START after it."""
    bench, jtag, rng, watch = await setup(dut, 210)
    await jtag.open(1 << SEG_TOP | 1 << SEG_LBIST)
    problems = []

    async def compare(label, busy, fail):
        snapshot = await jtag.snapshot()
        pins = (to_int(dut.sts_lbist_busy), to_int(dut.sts_lbist_fail))
        seen = await jtag.segnet()
        status = lbist_status(seen[SEG_LBIST])
        views = {"LBIST segment": (status["BUSY"], status["FAIL"]),
                 "top segment": (field(seen[SEG_TOP], TOP_LBIST_BUSY, 1), field(seen[SEG_TOP], TOP_LBIST_FAIL, 1)),
                 "SNAPSHOT": (field(snapshot, TOP_LBIST_BUSY, 1), field(snapshot, TOP_LBIST_FAIL, 1)),
                 "status outputs": pins}
        wrong = {name: value for name, value in views.items() if value != (busy, fail)}
        if wrong:
            problems.append(f"{label}: BUSY and FAIL read {wrong}, expected {(busy, fail)}")

    # passing run
    plan = RunPlan(bench.model, random_seed(rng), patterns_for(bench, 12000))
    await write_lbist(jtag, plan.start())
    await watch.begun(1)
    await compare("passing run", 1, 0)
    if not watch.busy:
        problems.append("stimulus: the passing run ended before the reads")
    await watch.ended(1)
    commit(bench, plan)
    await compare("after the passing run", 0, 0)

    # a defect in core 0, on a chain the mask keeps
    core = 0
    rank = bench.model.geometry.enabled.index(core)
    chain = next(c for c in rng.sample(range(CHAINS), CHAINS) if bench.model.nodes[core].mask >> c & 1)
    position = rng.randrange(bench.chain_len)
    good = RunPlan(bench.model, random_seed(rng), patterns_for(bench, 12000))
    bench.model.cores[core].defects = [(chain, position)]
    bad = RunPlan(bench.model, good.seed, good.patterns)
    assert bad.signature != good.signature, f"stimulus: the defect at core {core} rank {rank} leaves the signature"
    bench.core(core).defect_chain.value = chain
    bench.core(core).defect_position.value = position
    bench.core(core).defect.value = 1
    await write_lbist(jtag, good.start())
    await watch.begun(2)
    await compare("failing run", 1, 0)
    await watch.ended(2)
    commit(bench, bad)
    problems += flag_problems(await read_lbist(jtag), "failing run", BUSY=0, DONE=1, PASS=0, FAIL=1,
                              COMPLETED=bad.patterns, SIGNATURE=bad.signature)
    await compare("after the failing run", 0, 1)

    # the next START clears FAIL as it is accepted
    bench.core(core).defect.value = 0
    bench.model.cores[core].defects = []
    plan = RunPlan(bench.model, random_seed(rng), patterns_for(bench, 12000))
    await write_lbist(jtag, plan.start())
    await watch.begun(3)
    await compare("run after the failing one", 1, 0)
    await watch.ended(3)
    commit(bench, plan)
    problems += done_problems(await read_lbist(jtag), plan, "run after the failing one")
    await compare("after the last run", 0, 0)
    await bench.quiet()
    bench.check_returned()
    bench.check_cores()
    bench.check_timing()
    assert not problems, "status following the LBIST segment:\n  " + "\n  ".join(problems)


# cocotb tests that fail on the current design, with the reason
KNOWN_FAILURES = {}


@pytest.mark.parametrize("num_nodes", [2])
def test_lbist_control(num_nodes):
    run_cocotb("test_lbist_control", f"tb_n{num_nodes}", num_nodes=num_nodes,
               testcase=cocotb_tests(globals(), leave_out=KNOWN_FAILURES))


if KNOWN_FAILURES:
    @pytest.mark.parametrize("case", [
        pytest.param(case, marks=pytest.mark.xfail(strict=True, raises=AssertionError, reason=reason))
        for case, reason in KNOWN_FAILURES.items()])
    def test_lbist_control_known(case):
        run_known_failure("test_lbist_control", "tb_n2", case, num_nodes=2)
