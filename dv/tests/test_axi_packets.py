# Packets through the AXI PKT_IN and PKT_OUT windows, checked against the scan and LBIST models
import os
import random
from collections import deque

import cocotb
import pytest
from cocotb.triggers import Event, FallingEdge, First, RisingEdge, Timer

import fr_axi
from fr_axi import (
    FIXED, HOST_CREDIT_WAIT, HOST_KEEP, HOST_KEEP_ACTIVE, HOST_PENDING, HOST_SOURCE, HOST_SOURCE_ACTIVE, IN_DEPTH,
    INCR, OKAY, PKT_IN, PKT_OUT, RET_DEPTH, SEG_CAP, SEG_HOST, SEG_LBIST, SEG_TOP, SLVERR, AxiBench)
from fr_jtag import FrJtag, field, lbist_value, set_field
from fr_pads import CLK_PS, NUM_DOMAINS, ScanBench, build_path, run_cocotb
from fr_scan_stimulus import x_free_masks
from fr_scan_stress import WATCHDOG, Stress, frame_ranges, make_plan, quick_copy, random_configs
from model.fr_lbist_model import expected_signature, run
from model.fr_scan_model import (
    CLEAR, DISABLED, FLAG_CAPTURE, LAG, STATUS, WORD_MASK, Geometry, crc16, normal, packet)
from test_scan_efficiency import PATTERNS as EFFICIENCY_PATTERNS
from test_scan_efficiency import SEEDS as EFFICIENCY_SEEDS
from test_scan_efficiency import seed_configs

# beats of the PKT_IN and PKT_OUT windows
WINDOW_WORDS = (fr_axi.PKT_IN_LAST - PKT_IN) // 4 + 1

# the PKT_IN figure may be this far below the pad figure
EFFICIENCY_MARGIN = 0.01

# host segment action bits and read bits past those of the port
HOST_CLEAR_COUNTERS = 1 << 0
HOST_FORCE_UNCONFIGURED = 1 << 1
HOST_UNCONFIGURED = 57
HOST_RESYNC = 58

# top segment
TOP_SCAN_FAIL = 17
TOP_CAP_FAULT = 18
TOP_UNCONFIGURED = 19
TOP_RESYNC = 20
TOP_PENDING = 22

# capture segment
CAP_WRITE_BITS = fr_axi.SEG_BITS[SEG_CAP][1]
CAP_SETTLE = (0, 8)
CAP_WINDOW = (8, 8)
CAP_DOMAIN_EN = (40, 4)
CAP_PULSES = (44, 8)
CAP_PENDING = 61

# LBIST segment read bits
LBIST_FLAGS = ("BUSY", "PENDING", "DONE", "PASS", "FAIL", "REFUSED", "ABORTED", "CAP_FAULT")
LBIST_FLAGS_LSB = 114
LBIST_COMPLETED = (122, 16)
LBIST_SIGNATURE = (138, 32)

# IDs: register accesses, PKT_IN bursts and PKT_OUT reads
REG_ID = 0
IN_ID = 1
OUT_ID = 2


def status_fields(status):
    return {"IN_FREE": status.in_free, "OUT_HELD": status.out_held, "SOURCE": status.source, "KEEP": status.keep,
            "PENDING": status.pending, "LBIST_BUSY": status.lbist_busy, "CREDIT_WAIT": status.credit_wait}


def lbist_fields(value):
    view = {name: value >> (LBIST_FLAGS_LSB + index) & 1 for index, name in enumerate(LBIST_FLAGS)}
    view["COMPLETED"] = field(value, *LBIST_COMPLETED)
    view["SIGNATURE"] = field(value, *LBIST_SIGNATURE)
    return view


def drop_counters(host):
    return [field(host, 8 + 8 * cause, 8) for cause in range(6)]


def stream_problems(label, expected, seen):
    """Differences of a returned word stream from the model's packets, as ScanBench reports them."""
    words = [word for entry in expected for word in entry.words]
    unknown = [mask for entry in expected for mask in entry.unknown]
    problems = []
    for index, (word, mask) in enumerate(zip(words, unknown)):
        if index >= len(seen):
            break
        if (seen[index] ^ word) & ~mask & WORD_MASK:
            problems.append(f"{label} word {index}: expected {word:08x} (unknown {mask:08x}), seen {seen[index]:08x}")
    position = 0
    for entry in expected:
        length = len(entry.words)
        part = seen[position:position + length]
        position += length
        if len(part) == length and crc16(part[:-1]) != part[-1] & 0xFFFF:
            problems.append(f"{label} packet {part[0]:08x}: trailer CRC {part[-1] & 0xFFFF:04x}, its words give "
                            f"{crc16(part[:-1]):04x}")
    if len(seen) != len(words):
        problems.append(f"{label}: {len(seen)} words, expected {len(words)}")
    return problems


class PacketBench(ScanBench):
    """fr_tb driven through the AXI port: PKT_IN bursts from a writer task, PKT_OUT read by a reader task, the
    pads still logging every returned word. The returned stream is checked on the pads and in PKT_OUT."""

    def __init__(self, dut, seed=1, **kwargs):
        super().__init__(dut, seed=seed, **kwargs)
        self.axi_rng = random.Random(seed * 7331 + 17)
        self.axi = None
        self.problems = []
        # PKT_IN words queued, handed to the port, and answered
        self.in_words = []
        self.in_issued = 0
        self.in_answered = 0
        self.in_bursts = []
        # words that the head took from bursts outside the writer
        self.taken_extra = 0
        self.write_mode = "random"
        self.write_wake = Event()
        # PKT_OUT words read with OKAY, and the packets expected there
        self.kept = []
        self.kept_expected = []
        self.keep = False
        self.keep_active = 0
        self.source = 0
        self.read_mode = None
        self.stalls = 0.0
        self.write_stalls = 0.0
        self.read_wake = Event()
        self.reads_idle = Event()
        self.reads_idle.set()
        self.empty_beats = 0
        # pad words wait while PKT_IN is the source, so the pads are not waited for
        self.pads_waiting = False

    # setup
    async def start(self):
        for n in range(self.num_nodes):
            self.core(n).stuck.value = 0
        if self.axi is None:
            self.axi = AxiBench(self.dut)
        await super().start()
        await self.axi.start()
        cocotb.start_soon(self._writer())
        cocotb.start_soon(self._reader())

    # register access
    async def read_words(self, offset, count=1):
        record = await self.axi.read(offset, count, arid=REG_ID)
        return record.words, record.resp

    async def in_taken(self):
        return (await self.axi.in_taken()) & 0xFFFF

    async def update(self, segment, value):
        """IMAGE written whole, then one UPDATE of segment."""
        await self.axi.send_update(segment, value)

    async def view(self, segment):
        return await self.axi.read_view(segment)

    async def status(self):
        fields = status_fields(await self.axi.status())
        if fields["OUT_HELD"] > RET_DEPTH or fields["IN_FREE"] > IN_DEPTH:
            self.problems.append(f"STATUS reads OUT_HELD {fields['OUT_HELD']} and IN_FREE {fields['IN_FREE']}")
        return fields

    async def poll_status(self, name, value, timeout=20000, label=""):
        """Poll STATUS until a field reads value; fails after timeout cycles."""
        end = self.cycle + timeout
        while True:
            fields = await self.status()
            if fields[name] == value:
                return fields
            if self.cycle > end:
                raise AssertionError(f"{label}: STATUS {name} still reads {fields[name]} after {timeout} cycles "
                                     f"({fields})")
            await self.cycles(16)

    async def select(self, source, keep):
        """A host update with SOURCE and KEEP, and the wait until STATUS shows them in effect."""
        await self.update(SEG_HOST, source << HOST_SOURCE | keep << HOST_KEEP)
        await self.poll_status("SOURCE", source, label=f"SOURCE {source}")
        await self.poll_status("KEEP", keep, label=f"KEEP {keep}")
        self.applied(source, keep)

    def applied(self, source, keep):
        """SOURCE and KEEP are in effect from here on."""
        self.source = source
        self.keep_active = keep
        # returned words go to PKT_OUT only while both are in effect
        self.keep = bool(source and keep)

    def set_stalls(self, read=None, write=None):
        """RREADY low and WVALID low in a cycle with these chances."""
        self.stalls = self.stalls if read is None else read
        self.write_stalls = self.write_stalls if write is None else write
        self.axi.stalls(random.Random(self.axi_rng.getrandbits(32)), read=self.stalls, write=self.write_stalls)
        if not self.stalls:
            self.axi.read_if.r_channel.pause = False
        if not self.write_stalls:
            self.axi.write_if.w_channel.pause = False

    # PKT_IN
    def submit(self, words, model=True):
        """Queue words for PKT_IN and the packets that the model returns for them."""
        returned = self.model.feed(words) if model else []
        self.expect(returned)
        self.in_words += [w & WORD_MASK for w in words]
        self.write_wake.set()
        return returned

    def submit_pads(self, words, model=True):
        return ScanBench.submit(self, words, model)

    def expect(self, returned, kept=None):
        self.expected += returned
        if self.keep if kept is None else kept:
            self.kept_expected += returned

    def _burst(self, remaining):
        rng = self.axi_rng
        if self.write_mode == "full":
            return min(remaining, WINDOW_WORDS), PKT_IN, INCR
        count = min(remaining, rng.choice([rng.randint(1, 4), rng.randint(5, 40), rng.randint(41, WINDOW_WORDS)]))
        if rng.random() < 0.4:
            return count, PKT_IN + 4 * rng.randrange(WINDOW_WORDS), FIXED
        return count, PKT_IN + 4 * rng.randint(0, WINDOW_WORDS - count), INCR

    def _answered(self, record, first):
        if record.lost or record.resp != OKAY:
            self.problems.append(f"PKT_IN burst of words {first} to {first + record.length - 1} answered "
                                 f"{fr_axi.RESP_NAMES[None if record.lost else record.resp]}")
        self.in_answered = first + record.length

    async def _writer(self):
        pending = deque()
        while True:
            if self.in_issued < len(self.in_words):
                count, address, burst = self._burst(len(self.in_words) - self.in_issued)
                words = self.in_words[self.in_issued:self.in_issued + count]
                record = await self.axi.write(address, words, burst=burst, awid=IN_ID, wait=False)
                self.in_bursts.append(record)
                pending.append((record, self.in_issued))
                self.in_issued += count
            while pending and (pending[0][0].ended.is_set() or len(pending) >= 2
                               or self.in_issued == len(self.in_words)):
                record, first = pending.popleft()
                await self.axi.result(record)
                self._answered(record, first)
            if self.in_issued == len(self.in_words) and not pending:
                self.write_wake.clear()
                await self.write_wake.wait()

    async def burst(self, words, strobes=None, address=PKT_IN, burst=INCR):
        """One PKT_IN burst outside the writer task, which must be idle; returns BRESP."""
        assert self.in_answered == len(self.in_words), "PKT_IN burst beside the writer"
        record = await self.axi.write(address, words, strobes, burst=burst, awid=IN_ID)
        return None if record.lost else record.resp

    # PKT_OUT
    def set_read_mode(self, mode, stalls=0.0):
        """None stops reading, "random" reads bursts of random length with gaps, "every" keeps a read beat on
        offer every cycle. stalls is the chance that RREADY is low in a cycle."""
        self.read_mode = mode
        self.set_stalls(read=stalls)
        self.read_wake.set()

    async def stop_reads(self):
        self.read_mode = None
        self.read_wake.set()
        await self.reads_idle.wait()

    def _collect(self, record):
        for beat in record.beats:
            if beat.resp == OKAY:
                self.kept.append(beat.data)
            else:
                self.empty_beats += 1
                if beat.data:
                    self.problems.append(f"a PKT_OUT beat on an empty queue reads {beat.data:08x}, not zero")

    async def _reader(self):
        rng = self.axi_rng
        pending = deque()
        while True:
            mode = self.read_mode
            limit = 2 if mode == "every" else 1 if mode == "random" else 0
            while len(pending) > limit or (pending and pending[0].ended.is_set()):
                self._collect(await self.axi.result(pending.popleft()))
            if mode is None:
                self.reads_idle.set()
                self.read_wake.clear()
                await self.read_wake.wait()
                continue
            self.reads_idle.clear()
            if len(pending) == limit:
                self.read_wake.clear()
                await First(pending[0].ended.wait(), self.read_wake.wait())
                continue
            if mode == "every":
                pending.append(await self.axi.read(PKT_OUT, WINDOW_WORDS, burst=FIXED, arid=OUT_ID, wait=False))
                continue
            count = rng.choice([1, rng.randint(2, 8), rng.randint(9, 40), rng.randint(41, WINDOW_WORDS)])
            if rng.random() < 0.5:
                address, burst = PKT_OUT + 4 * rng.randrange(WINDOW_WORDS), FIXED
            else:
                address, burst = PKT_OUT + 4 * rng.randint(0, WINDOW_WORDS - count), INCR
            pending.append(await self.axi.read(address, count, burst=burst, arid=OUT_ID, wait=False))
            self._collect(await self.axi.result(pending.popleft()))
            gap = rng.choice([0, 0, 1, 2, 5, 20, 60])
            if gap:
                await self.cycles(gap)

    # waits
    async def _wait_for(self, condition, timeout, step=16):
        end = self.cycle + timeout
        while not condition():
            if self.cycle > end:
                return False
            await self.cycles(step)
        return True

    async def wait_sent(self, timeout=20000):
        if self.pads_waiting:
            await RisingEdge(self.dut.clk)
        else:
            await ScanBench.wait_sent(self, timeout)
        if not await self._wait_for(lambda: self.in_answered >= len(self.in_words), timeout):
            raise AssertionError(f"PKT_IN: {len(self.in_words) - self.in_answered} words not written after "
                                 f"{timeout} cycles")
        await self.poll_status("IN_FREE", IN_DEPTH, timeout, "PKT_IN queue not taken")

    async def wait_returned(self, timeout=4000):
        """Wait until every expected word has returned on the pads and, while reads go on, in PKT_OUT, at
        most timeout cycles each; then compare both streams."""
        target = self._rx_base + sum(len(p.words) for p in self.expected)
        await RisingEdge(self.dut.clk)
        end = self.cycle + timeout
        while int(self.pads.rx_count.value) < target and self.cycle < end:
            await First(self.pads.rx_count.value_change, Timer((end - self.cycle) * CLK_PS, unit="ps"))
        kept = sum(len(p.words) for p in self.kept_expected)
        if self.read_mode is not None:
            await self._wait_for(lambda: len(self.kept) >= kept, timeout)
        self.check_returned()

    def check_returned(self):
        ScanBench.check_returned(self)
        problems = stream_problems("PKT_OUT", self.kept_expected, self.kept)
        if problems:
            self.dump()
        assert not problems, "PKT_OUT differs from the model:\n  " + "\n  ".join(problems[:12])
        self.axi.check()

    @property
    def taken(self):
        """Words that the head has taken from PKT_IN since the reset, as the tests count them."""
        return len(self.in_words) + self.taken_extra

    async def check_idle_registers(self, label):
        """With the stream quiet: PKT_IN empty, PKT_OUT empty, no credit wait, IN_TAKEN as counted."""
        fields = await self.status()
        want = {"IN_FREE": IN_DEPTH, "OUT_HELD": 0, "CREDIT_WAIT": 0, "SOURCE": self.source, "KEEP": self.keep_active}
        for name, value in want.items():
            if fields[name] != value:
                self.problems.append(f"{label}: STATUS {name} reads {fields[name]}, expected {value}")
        seen = await self.in_taken()
        if seen != self.taken & 0xFFFF:
            self.problems.append(f"{label}: IN_TAKEN reads {seen}, expected {self.taken & 0xFFFF}")

    def write_cycles(self, first):
        """W handshake cycles of PKT_IN words first onwards, from the bench's per-beat log."""
        cycles = []
        position = 0
        for record in self.in_bursts:
            end = position + record.length
            if end > first:
                cycles += record.w_cycles[max(0, first - position):]
            position = end
        return cycles

    async def long_pause(self, cycles, label):
        """Stop reading PKT_OUT for cycles cycles while the writer goes on. Returns the words not yet taken at
        the start, CREDIT_WAIT in STATUS and in the host view at the end, and the most words held."""
        mode, stalls = self.read_mode, self.stalls
        await self.stop_reads()
        backlog = (self.taken - await self.in_taken()) % 65536
        held = 0
        end = self.cycle + cycles
        while self.cycle < end:
            await self.cycles(200)
            held = max(held, (await self.status())["OUT_HELD"])
        fields = await self.status()
        host = await self.view(SEG_HOST)
        self.set_read_mode(mode, stalls)
        pause = {"backlog": backlog, "status": fields["CREDIT_WAIT"], "host": field(host, HOST_CREDIT_WAIT, 1),
                 "held": max(held, fields["OUT_HELD"])}
        self.dut._log.info(f"{label}: read pause of {cycles} cycles, {pause}")
        return pause

    async def lbist_done(self, timeout, label):
        """Poll the LBIST view until the run has ended; returns its fields."""
        end = self.cycle + timeout
        while True:
            view = lbist_fields(await self.view(SEG_LBIST))
            if not view["BUSY"] and not view["PENDING"]:
                return view
            if self.cycle > end:
                raise AssertionError(f"{label}: the LBIST run has not ended after {timeout} cycles ({view})")
            await self.cycles(64)


def status_packet(bench):
    return packet(STATUS, 0, [0] * bench.num_nodes)


def pattern_stream(model, rng, count):
    """count capture PATTERNs and a FLUSH, without feeding the model."""
    return [model.random_pattern(rng, FLAG_CAPTURE) for _ in range(count)] + [model.flush_packet()]


def concat(packets):
    return [word for words in packets for word in words]


def boundaries(packets):
    ends = [0]
    for words in packets:
        ends.append(ends[-1] + len(words))
    return ends


def run_timeout(model, patterns):
    """A bound in clk cycles on an LBIST run: every frame paced at one per 4 cycles, and 120 cycles per
    packet."""
    geometry = model.geometry
    frames = (patterns + 1) * geometry.frames + LAG
    return 4 * frames * geometry.ring_frame_words + 120 * (patterns + 2) + 4000


def lbist_configs(rng, num_nodes, shifts=(16, 18)):
    """Normal-mode nodes whose shift count covers the 16-bit chains, a quarter of them bypassed."""
    configs = []
    for n in range(num_nodes):
        if n and rng.random() < 0.25:
            configs.append(DISABLED)
            continue
        configs.append(normal(rng.randint(1, 16), rng.randint(*shifts), rng.randint(0, 3)))
    return configs


async def host_checks(bench, label):
    """Head state, drop counters, fail status and the packet path in the segment views against the model."""
    model = bench.model
    top = await bench.view(SEG_TOP)
    host = await bench.view(SEG_HOST)
    fail = any(node.fail for node in model.nodes)
    checks = [
        ("drop counters", drop_counters(host), model.counters),
        ("host UNCONFIGURED", field(host, HOST_UNCONFIGURED, 1), int(not model.configured)),
        ("host RESYNC", field(host, HOST_RESYNC, 1), int(model.resync)),
        ("host PENDING", field(host, HOST_PENDING, 1), 0),
        ("host SOURCE_ACTIVE", field(host, HOST_SOURCE_ACTIVE, 1), bench.source),
        ("host KEEP_ACTIVE", field(host, HOST_KEEP_ACTIVE, 1), bench.keep_active),
        ("host CREDIT_WAIT", field(host, HOST_CREDIT_WAIT, 1), 0),
        ("top SCAN_FAIL", field(top, TOP_SCAN_FAIL, 1), int(fail)),
        ("top CAP_FAULT", field(top, TOP_CAP_FAULT, 1), 0),
        ("top HOST_UNCONFIGURED", field(top, TOP_UNCONFIGURED, 1), int(not model.configured)),
        ("top HOST_RESYNC", field(top, TOP_RESYNC, 1), int(model.resync)),
        ("top PENDING", field(top, TOP_PENDING, 1), 0),
        ("sts_scan_fail", int(bench.dut.sts_scan_fail.value), int(fail)),
    ]
    for name, seen, want in checks:
        if seen != want:
            bench.problems.append(f"{label}: {name} reads {seen}, model {want}")
    await bench.check_idle_registers(label)


@cocotb.test()
async def test_random_sets(dut):
    """Random pattern sets from PKT_IN with KEEP, read from PKT_OUT under RREADY stalls, gaps between read
    bursts and long read pauses. Both PKT_OUT and the pads carry the model's returned stream word for word,
    and CREDIT_WAIT shows in every long pause with enough words behind it."""
    seed = int(os.environ.get("FR_AXI_SEED", "1"))
    sets = int(os.environ.get("FR_AXI_SETS", "4"))
    bench = PacketBench(dut, seed=seed)
    await bench.start()
    rng = random.Random(seed * 101 + 3)
    model = bench.model
    await bench.select(1, 1)
    pauses = []
    for number in range(sets):
        bench.set_read_mode("random", rng.choice([0.0, 0.2, 0.5, 0.8]))
        bench.write_mode = rng.choice(["random", "random", "full"])
        compare_mode = number % 3 == 1 or rng.random() < 0.3
        frame_range = rng.choice(frame_ranges(bench.num_nodes))
        configs = None
        while configs is None:
            configs = random_configs(rng, bench.num_nodes, compare_mode, frame_range)
        compare_mode = any(c.compare for c in configs)
        patterns = rng.randint(2, 4) if bench.num_nodes <= 16 else 2
        plan = make_plan(model, rng, configs, patterns, compare_mode, fail_chance=0.3)
        geometry = Geometry(configs)
        dut._log.info(f"set {number}: F {geometry.frame}, N {geometry.frames}, {len(geometry.enabled)} nodes, "
                      f"compare {compare_mode}, {patterns} patterns, RREADY stalls {bench.stalls}, writes "
                      f"{bench.write_mode}")
        packets = [item.words for item in plan.items] + [status_packet(bench)]
        pause_after = rng.choice([len(packets) - 1, rng.randrange(len(packets))])
        for index, words in enumerate(packets):
            bench.submit(words)
            if index == pause_after:
                pauses.append(await bench.long_pause(rng.randint(2000, 4000), f"set {number}"))
            elif rng.random() < 0.3:
                await bench.cycles(rng.randint(1, 400))
        await bench.quiet(timeout=40000)
        bench.check_cores()
        await host_checks(bench, f"set {number}")
        if rng.random() < 0.5:
            bench.submit(packet(CLEAR))
    bench.check_timing()
    # a pause with more words behind it than PKT_OUT, the ring and the PKT_IN queue hold must fill PKT_OUT
    enough = RET_DEPTH + IN_DEPTH + bench.num_nodes + 8
    waited = [p for p in pauses if p["backlog"] >= enough]
    for pause in waited:
        if not (pause["status"] and pause["host"]):
            bench.problems.append(f"a read pause with {pause['backlog']} words behind it ends with CREDIT_WAIT "
                                  f"{pause['status']} in STATUS and {pause['host']} in the host view")
    if not waited:
        bench.problems.append(f"stimulus: no read pause had {enough} words behind it")
    dut._log.info(f"{len(bench.kept)} PKT_OUT words and {len(bench.out)} pad words checked, {bench.empty_beats} "
                  f"PKT_OUT beats on an empty queue, pauses {pauses}")
    assert not bench.problems, "\n  ".join(bench.problems[:16])


@cocotb.test()
async def test_compare_full_rate(dut):
    """Compare-mode sets from PKT_IN with KEEP at 0 and a write beat offered every cycle. No credit holds the
    head and PKT_OUT stays empty. The results are read in the segment views (SCAN_FAIL in the top view) and
    the node STATUS words through PKT_OUT with KEEP set for that one packet."""
    bench = PacketBench(dut, seed=11)
    await bench.start()
    rng = random.Random(11)
    model = bench.model
    await bench.select(1, 0)
    bench.write_mode = "full"
    fails = 0
    for number in range(int(os.environ.get("FR_AXI_SETS", "4"))):
        configs = None
        while configs is None or not any(c.enabled and c.compare for c in configs):
            configs = random_configs(rng, bench.num_nodes, True, rng.choice(frame_ranges(bench.num_nodes)))
        plan = make_plan(model, rng, configs, rng.randint(3, 5), True, fail_chance=0.6 if number % 2 else 0.0)
        bench.submit(packet(CLEAR))
        first = len(bench.in_words)
        for item in plan.items:
            bench.submit(item.words)
        while bench.in_answered < len(bench.in_words):
            fields = await bench.status()
            if fields["CREDIT_WAIT"] or fields["OUT_HELD"]:
                bench.problems.append(f"set {number}: KEEP 0 reads CREDIT_WAIT {fields['CREDIT_WAIT']} and "
                                      f"OUT_HELD {fields['OUT_HELD']} while PKT_IN streams")
            await bench.cycles(50)
        await bench.quiet(timeout=40000)
        log = bench.write_cycles(first)
        span = log[-1] - log[0] + 1
        failing = sorted(n for n, node in enumerate(model.nodes) if node.fail)
        fails += bool(failing)
        dut._log.info(f"set {number}: {len(bench.in_words) - first} words in {span} cycles, failing nodes {failing}, "
                      f"planted {sorted(plan.planted)}")
        bench.check_cores()
        await host_checks(bench, f"set {number}")
        # node STATUS words through PKT_OUT
        await bench.select(1, 1)
        bench.set_read_mode("random", 0.3)
        bench.submit(status_packet(bench))
        await bench.quiet()
        await bench.stop_reads()
        await bench.select(1, 0)
        data, resp = await bench.read_words(PKT_OUT)
        if resp != SLVERR or data != [0]:
            bench.problems.append(f"set {number}: a PKT_OUT read with KEEP 0 answers {resp} with {data}")
    if not fails:
        bench.problems.append("stimulus: no set ends with a failing node")
    assert not bench.problems, "\n  ".join(bench.problems[:16])


class PacketStress(Stress):
    """The seeded fault streams of the pad stress, sent from PKT_IN with KEEP and read from PKT_OUT. Host
    and capture updates go through UPDATE while PKT_IN is inside a packet, and the checks read the views."""

    def __init__(self, dut, seed, episodes):
        super().__init__(dut, seed, episodes)
        self.bench = PacketBench(dut, seed=seed)
        self.capture_reset = None

    async def start(self):
        bench = self.bench
        await bench.start()
        bench.rng = random.Random(self.seed)
        await bench.select(1, 1)
        bench.set_read_mode("random", 0.3)
        self.capture_reset = (await bench.view(SEG_CAP)) & ((1 << CAP_WRITE_BITS) - 1)

    async def tap_write(self, item, compare_mode):
        """A host update that keeps SOURCE and KEEP, or a capture update, written while PKT_IN has given the
        first words of item: PENDING reads 1 while the rest waits, and the queued words go on after it."""
        bench, rng, model = self.bench, self.rng, self.model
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
            await bench.update(SEG_HOST, action | 1 << HOST_SOURCE | 1 << HOST_KEEP)
            what = "clear counters" if action == HOST_CLEAR_COUNTERS else "force unconfigured"
        else:
            value = (await bench.view(SEG_CAP)) & ((1 << CAP_WRITE_BITS) - 1)
            new = set_field(set_field(value, *CAP_SETTLE, rng.randint(0, 6)), *CAP_WINDOW, rng.randint(0, 6))
            pulses = list(model.domain_pulses)
            domains = [int(c) for c in model.domain_captures]
            if not compare_mode and rng.random() < 0.6:
                pulses = [rng.randint(1, 4) for _ in range(NUM_DOMAINS)]
                new = set_field(new, *CAP_PULSES, sum((p - 1) << (2 * d) for d, p in enumerate(pulses)))
                if rng.random() < 0.3:
                    domains = [int(rng.random() < 0.75) for _ in range(NUM_DOMAINS)]
                    new = set_field(new, *CAP_DOMAIN_EN, sum(e << d for d, e in enumerate(domains)))
            if new == value:
                new = set_field(new, *CAP_SETTLE, (field(value, *CAP_SETTLE) + 1) % 7)
            await bench.update(SEG_CAP, new)
            what = f"capture fields {new:014x}"
        self.count(f"axi update {'host' if host else 'capture'}")
        top = await bench.view(SEG_TOP)
        host_view = await bench.view(SEG_HOST)
        capture = await bench.view(SEG_CAP)
        pending = (field(top, TOP_PENDING, 1), field(host_view, HOST_PENDING, 1), field(capture, CAP_PENDING, 1))
        want = (1, 1, 0) if host else (1, 0, 1)
        label = f"UPDATE in item {item.kind} after word {keep} of {len(words)}"
        self.log.info(f"{label}: {what}, {len(bench.expected)} packets returned before it")
        self.history.append(f"{label}: {what}")
        if pending != want:
            self.problems.append(f"{label}: top, host, capture PENDING read {pending}, expected {want}")
        if drop_counters(host_view) != waiting_counters:
            self.problems.append(f"{label}: drop counters {drop_counters(host_view)} while the update waits, model "
                                 f"{waiting_counters}")
        bench.submit(words[keep:], model=False)
        bench.expect(model.feed(words))
        if host and action == HOST_CLEAR_COUNTERS:
            model.counters = [0] * 6
        elif host:
            model.configured = False
            loss = {"pattern": item.index + 1, "flush": None}.get(item.kind, item.loss)
            self.clean_since_fault = False
        else:
            if pulses != model.domain_pulses or domains != [int(c) for c in model.domain_captures]:
                self.capture_changed = True
            model.domain_pulses = pulses
            model.domain_captures = [bool(e) for e in domains]
        return loss

    async def check_quiet(self, label):
        bench = self.bench
        await self.settle()
        bench.check_cores()
        await host_checks(bench, label)
        self.problems += bench.problems
        bench.problems = []

    async def restore_capture(self):
        """Capture settings and clock controllers as after reset, so that a stretch times as it did then."""
        bench, model = self.bench, self.model
        for d in range(NUM_DOMAINS):
            bench.clkctl(d).delay.value = 0
        await bench.update(SEG_CAP, self.capture_reset)
        model.domain_pulses = [1] * NUM_DOMAINS
        model.domain_captures = [True] * NUM_DOMAINS
        await bench.quiet()


# a stretch that times the credit: 16 nodes of random width, 48 shifts
PROBE_SEED = 5
PROBE_SHIFTS = 48


async def credit_probe(bench, label):
    """A fixed stretch from PKT_IN at full rate with KEEP and a read every cycle, then a PATTERN sent with
    PKT_OUT unread. Returns the W-beat cycles from the first PATTERN header to the last trailer, and OUT_HELD
    once the credit holds the head."""
    rng = random.Random(PROBE_SEED)
    model = bench.model
    configs = [normal(rng.randint(1, 16), PROBE_SHIFTS, 2) for _ in range(bench.num_nodes)]
    mode, stalls = bench.read_mode, bench.stalls
    bench.write_mode = "full"
    bench.set_read_mode("every")
    bench.submit(model.config_packet(configs))
    bench.submit(model.mask_packet(x_free_masks(model)))
    await bench.quiet()
    first = len(bench.in_words)
    for words in [model.random_pattern(rng, FLAG_CAPTURE) for _ in range(3)]:
        bench.submit(words)
    last = len(bench.in_words) - 1
    bench.submit(model.flush_packet())
    await bench.quiet(timeout=40000)
    log = bench.write_cycles(first)
    span = log[last - first] - log[0] + 1
    await bench.stop_reads()
    bench.submit(model.random_pattern(rng, FLAG_CAPTURE))
    await bench.poll_status("CREDIT_WAIT", 1, label=f"{label}: PKT_OUT unread")
    await bench.cycles(400)
    fields = await bench.status()
    bench.set_read_mode("every")
    await bench.quiet(timeout=40000)
    bench.set_read_mode(mode, stalls)
    bench.write_mode = "random"
    bench.dut._log.info(f"{label}: stretch of {last - first + 1} words in {span} cycles, OUT_HELD {fields['OUT_HELD']} "
                        f"with CREDIT_WAIT {fields['CREDIT_WAIT']} while PKT_OUT is unread")
    return span, fields["OUT_HELD"], fields["CREDIT_WAIT"]


@cocotb.test()
async def test_corrupted_stream(dut):
    """Long seeded streams from PKT_IN with bad header CRC-8, bad CRC-16, wrong lengths, format errors, cut
    packets and aliases, recovered by the tester as on the pads, with PKT_OUT read under stalls. Drop
    counters and head state match the model. A stretch at full rate with a read every cycle, and the words
    PKT_OUT holds when the credit stops the head, are the same before and after, so no credit has leaked."""
    seed = int(os.environ.get("FR_AXI_SEED", "1"))
    episodes = int(os.environ.get("FR_AXI_SETS", "4"))
    stress = PacketStress(dut, seed, episodes)
    await stress.start()
    bench = stress.bench
    before = await credit_probe(bench, "before the faults")
    for number in range(episodes):
        await stress.episode(number)
        assert not stress.problems, f"seed {seed}:\n  " + "\n  ".join(stress.problems[:16])
    faults = {name: count for name, count in stress.stats.items() if name.startswith("fault")}
    await stress.restore_capture()
    after = await credit_probe(bench, "after the faults")
    bench.check_timing()
    problems = list(bench.problems)
    if after[0] != before[0]:
        problems.append(f"the full-rate stretch takes {after[0]} cycles after the faults, {before[0]} before")
    if after[1:] != before[1:] or not before[2]:
        problems.append(f"with PKT_OUT unread, OUT_HELD and CREDIT_WAIT read {after[1:]} after the faults, "
                        f"{before[1:]} before")
    if sum(faults.values()) < 2 * episodes:
        problems.append(f"stimulus: {sum(faults.values())} faults in {episodes} sets")
    dut._log.info(f"seed {seed}: faults {faults}, {len(bench.kept)} PKT_OUT words checked, events "
                  f"{dict(sorted(stress.stats.items()))}")
    assert not problems, "\n  ".join(problems[:16])


async def configure(bench, rng, configs=None, pads=False):
    """CONFIG and a MASK that hides the X chains, from PKT_IN or the pads, and the wait until they return."""
    model = bench.model
    configs = configs or lbist_configs(rng, bench.num_nodes)
    submit = bench.submit_pads if pads else bench.submit
    submit(model.config_packet(configs))
    submit(model.mask_packet(x_free_masks(model)))
    await bench.quiet()
    return configs


class ReadyWatch:
    """Counts the cycles with in_ready high while it runs."""

    def __init__(self, dut):
        self.dut = dut
        self.high = 0
        self.first = None
        self.task = cocotb.start_soon(self._watch())

    async def _watch(self):
        while True:
            await FallingEdge(self.dut.clk)
            if self.dut.in_ready.value == 1:
                self.high += 1
                if self.first is None:
                    self.first = int(self.dut.u_pads.cycle.value)

    def stop(self):
        self.task.cancel()


@cocotb.test()
async def test_source_from_pads(dut):
    """SOURCE set to PKT_IN by UPDATE while a PATTERN streams on slow pads. The pad packet in flight is taken
    whole, in_ready stays low while PKT_IN is the source and the next pad packets wait, PKT_IN packets go
    through, and the pad packets follow once SOURCE is back to the pads."""
    bench = PacketBench(dut, seed=23)
    await bench.start()
    rng = random.Random(23)
    model = bench.model
    problems = bench.problems
    await configure(bench, rng, [normal(rng.randint(8, 16), rng.randint(18, 24), 1) for _ in range(bench.num_nodes)],
                    pads=True)
    bench.gaps = 0.6
    flight, waiting, later = pattern_stream(model, rng, 2)
    start = len(bench.accepted)
    for words in (flight, waiting, later):
        bench.submit_pads(words, model=False)
    while len(bench.accepted) < start + 8:
        await bench.cycles(4)
    await bench.update(SEG_HOST, 1 << HOST_SOURCE | 1 << HOST_KEEP)
    host = await bench.view(SEG_HOST)
    seen = (field(host, HOST_PENDING, 1), field(host, HOST_SOURCE, 1), field(host, HOST_KEEP, 1),
            field(host, HOST_SOURCE_ACTIVE, 1))
    if seen != (1, 1, 1, 0):
        problems.append(f"host PENDING, SOURCE, KEEP, SOURCE_ACTIVE read {seen} while the pad PATTERN is in "
                        f"flight, expected (1, 1, 1, 0)")
    await bench.poll_status("SOURCE", 1, label="SOURCE 1 behind a pad PATTERN")
    bench.applied(1, 1)
    watch = ReadyWatch(dut)
    taken = len(bench.accepted) - start
    if taken != len(flight):
        problems.append(f"the pads gave {taken} words up to the switch, the PATTERN in flight has {len(flight)}")
    bench.expect(model.feed(flight), kept=False)
    bench.set_read_mode("random", 0.3)
    for words in pattern_stream(model, rng, 2) + [status_packet(bench)]:
        bench.submit(words)
    bench.pads_waiting = True
    await bench.quiet()
    if len(bench.accepted) - start != len(flight) or watch.high:
        problems.append(f"while PKT_IN is the source the pads gave {len(bench.accepted) - start - len(flight)} "
                        f"more words, in_ready high in {watch.high} cycles from cycle {watch.first}")
    watch.stop()
    await bench.select(0, 1)
    bench.pads_waiting = False
    bench.expect(model.feed(waiting + later))
    await bench.quiet()
    bench.check_cores()
    await host_checks(bench, "after the pads resume")
    bench.check_timing()
    assert not problems, "\n  ".join(problems[:16])


@cocotb.test()
async def test_source_to_pads(dut):
    """SOURCE set back to the pads by UPDATE between two PKT_IN bursts that split a PATTERN. The burst that
    brings the rest is accepted, the head takes the PATTERN whole, and the quiet point cuts the burst with
    SLVERR. IN_TAKEN ends at the trailer and the rest is sent again from the pads."""
    bench = PacketBench(dut, seed=29)
    await bench.start()
    rng = random.Random(29)
    model = bench.model
    problems = bench.problems
    await bench.select(1, 1)
    bench.set_read_mode("random", 0.3)
    await configure(bench, rng)
    packets = pattern_stream(model, rng, 2)
    words = concat(packets)
    split = rng.randint(2, len(packets[0]) - 2)
    base = await bench.in_taken()
    response = await bench.burst(words[:split])
    await bench.poll_status("IN_FREE", IN_DEPTH, label="first part of the PATTERN")
    await bench.update(SEG_HOST, 1 << HOST_KEEP)
    host = await bench.view(SEG_HOST)
    seen = (field(host, HOST_PENDING, 1), field(host, HOST_SOURCE, 1), field(host, HOST_SOURCE_ACTIVE, 1))
    if seen != (1, 0, 1):
        problems.append(f"host PENDING, SOURCE, SOURCE_ACTIVE read {seen} inside the PATTERN, expected (1, 0, 1)")
    cut = await bench.burst(words[split:])
    await bench.poll_status("SOURCE", 0, label="SOURCE 0 behind the PATTERN")
    taken = (await bench.in_taken() - base) % 65536
    if (response, cut, taken) != (OKAY, SLVERR, len(packets[0])):
        problems.append(f"split PATTERN of {len(packets[0])} words: bursts answered {response} and {cut}, IN_TAKEN "
                        f"grew by {taken}; expected OKAY, SLVERR and the PATTERN")
    bench.taken_extra += taken
    bench.expect(model.feed(words[:taken]), kept=True)
    bench.applied(0, 1)
    bench.submit_pads(words[taken:])
    await bench.quiet()
    bench.check_cores()
    await host_checks(bench, "after the cut")
    assert not problems, "\n  ".join(problems[:16])


async def slow_burst(bench, words, hold=0.95):
    """A PKT_IN burst whose W beats come about one in 1 / (1 - hold) cycles, started as a task."""
    bench.set_stalls(write=hold)
    return cocotb.start_soon(bench.burst(words))


async def end_slow_burst(bench, task):
    response = await task
    bench.set_stalls(write=0.0)
    return response


def burst_packets(model, rng, room=WINDOW_WORDS):
    """PATTERNs, FLUSH and STATUS packets that fill at most room words, at least four of them."""
    packets = []
    while True:
        choice = rng.random()
        words = (model.random_pattern(rng, FLAG_CAPTURE) if choice < 0.6 else model.flush_packet() if choice < 0.8
                 else packet(STATUS, 0, [0] * model.num_nodes))
        if sum(map(len, packets)) + len(words) > room:
            break
        packets.append(words)
    assert len(packets) >= 4, "stimulus: the geometry leaves fewer than four packets in one burst"
    return packets


@cocotb.test()
async def test_source_to_pads_tap(dut):
    """A TAP write of SOURCE 0 while a slow 256-beat PKT_IN burst streams. The head ends at a packet trailer,
    the quiet point cuts the burst with SLVERR, and the rest goes again from the pads from IN_TAKEN."""
    bench = PacketBench(dut, seed=31)
    await bench.start()
    rng = random.Random(31)
    model = bench.model
    problems = bench.problems
    jtag = FrJtag(dut)
    await jtag.trst()
    await jtag.open(1 << SEG_HOST)
    await bench.select(1, 1)
    bench.set_read_mode("random", 0.3)
    await configure(bench, rng, [normal(rng.randint(2, 6), 16, 1) for _ in range(bench.num_nodes)])
    packets = burst_packets(model, rng)
    words = concat(packets)
    base = await bench.in_taken()
    task = await slow_burst(bench, words)
    await bench.cycles(600)
    await jtag.segnet({SEG_HOST: 1 << HOST_KEEP}, next_open=0)
    # the update crosses on TCK edges
    await jtag.idle(16)
    response = await end_slow_burst(bench, task)
    await bench.poll_status("SOURCE", 0, label="SOURCE 0 from the TAP")
    taken = (await bench.in_taken() - base) % 65536
    ends = boundaries(packets)
    if response != SLVERR or taken not in ends[1:-1]:
        problems.append(f"TAP write of SOURCE 0 in a burst of {len(words)} words: answered {response}, IN_TAKEN grew "
                        f"by {taken}; expected SLVERR and one of the inner packet ends {ends[1:-1]}")
    dut._log.info(f"burst of {len(packets)} packets cut after {taken} words")
    bench.taken_extra += taken
    bench.expect(model.feed(words[:taken]), kept=True)
    bench.applied(0, 1)
    bench.submit_pads(words[taken:])
    await bench.quiet()
    bench.check_cores()
    await host_checks(bench, "after the cut")
    assert not problems, "\n  ".join(problems[:16])


async def lbist_checks(bench, view, outcome, patterns, expected, label):
    want = dict.fromkeys(LBIST_FLAGS, 0)
    want.update(DONE=1, PASS=int(expected == outcome.signature), FAIL=int(expected != outcome.signature),
                COMPLETED=patterns, SIGNATURE=outcome.signature)
    for name, value in want.items():
        if view[name] != value:
            bench.problems.append(f"{label}: LBIST {name} reads {view[name]:#x}, model {value:#x}")


async def start_pending(bench, seed, patterns, expected, label):
    """LBIST START by UPDATE with the head inside a packet: PENDING reads 1 at the write response."""
    await bench.update(SEG_LBIST, lbist_value(patterns, seed, expected, start=True))
    view = lbist_fields(await bench.view(SEG_LBIST))
    if (view["PENDING"], view["BUSY"], view["REFUSED"]) != (1, 0, 0):
        bench.problems.append(f"{label}: LBIST PENDING, BUSY, REFUSED read {view['PENDING']}, {view['BUSY']}, "
                              f"{view['REFUSED']} at the START response with the head inside a packet")


@cocotb.test()
async def test_cut_lbist(dut):
    """An LBIST START written between two PKT_IN bursts that split a PATTERN. The second burst is accepted
    because no run is in progress yet, the head takes the PATTERN whole, and the grant cuts the burst with
    SLVERR. Then the same with a short second burst that ends in the queue with OKAY, whose words the grant
    empties. The run is the model's, its packets leave on the pads and never in PKT_OUT, and the words after
    IN_TAKEN go again from PKT_IN."""
    bench = PacketBench(dut, seed=37)
    await bench.start()
    rng = random.Random(37)
    model = bench.model
    problems = bench.problems
    await bench.select(1, 1)
    bench.set_read_mode("random", 0.3)
    await configure(bench, rng)
    for case, tail_words in (("burst in progress", None), ("burst ended in the queue", 3)):
        packets = pattern_stream(model, rng, 2)
        words = concat(packets)
        split = rng.randint(2, len(packets[0]) - 2)
        second = len(packets[0]) + tail_words if tail_words else len(words)
        base = await bench.in_taken()
        response = await bench.burst(words[:split])
        await bench.poll_status("IN_FREE", IN_DEPTH, label=f"{case}: first part of the PATTERN")
        seed = rng.getrandbits(64) | 1
        patterns = rng.randint(1, 3)
        scratch = quick_copy(model)
        scratch.feed(packets[0])
        expected = expected_signature(scratch, seed, patterns)
        await start_pending(bench, seed, patterns, expected, case)
        cut = await bench.burst(words[split:second])
        view = await bench.lbist_done(run_timeout(scratch, patterns) + 4000, case)
        taken = (await bench.in_taken() - base) % 65536
        fields = await bench.status()
        want = (OKAY, OKAY if tail_words else SLVERR, len(packets[0]), IN_DEPTH)
        if (response, cut, taken, fields["IN_FREE"]) != want:
            problems.append(f"{case}: bursts answered {response} and {cut}, IN_TAKEN grew by {taken}, IN_FREE "
                            f"{fields['IN_FREE']}; expected {want}")
        bench.taken_extra += taken
        bench.expect(model.feed(words[:taken]))
        outcome = run(model, seed, patterns)
        bench.expect(outcome.returned, kept=False)
        await lbist_checks(bench, view, outcome, patterns, expected, case)
        bench.submit(words[taken:])
        await bench.quiet()
        bench.check_cores()
        await host_checks(bench, case)
    assert not problems, "\n  ".join(problems[:16])


@cocotb.test()
async def test_cut_lbist_tap(dut):
    """An LBIST START from the TAP while a slow 256-beat PKT_IN burst streams: the grant at the next packet
    trailer cuts the burst, the run is the model's, and the rest goes again from PKT_IN from IN_TAKEN."""
    bench = PacketBench(dut, seed=41)
    await bench.start()
    rng = random.Random(41)
    model = bench.model
    problems = bench.problems
    jtag = FrJtag(dut)
    await jtag.trst()
    await jtag.open(1 << SEG_LBIST)
    await bench.select(1, 1)
    bench.set_read_mode("random", 0.3)
    await configure(bench, rng, lbist_configs(rng, bench.num_nodes, shifts=(16, 17)))
    packets = burst_packets(model, rng)
    words = concat(packets)
    seed = rng.getrandbits(64) | 1
    patterns = 2
    expected = expected_signature(model, seed, patterns)
    base = await bench.in_taken()
    task = await slow_burst(bench, words)
    await bench.cycles(600)
    await jtag.segnet({SEG_LBIST: lbist_value(patterns, seed, expected, start=True)}, next_open=0)
    await jtag.idle(16)
    response = await end_slow_burst(bench, task)
    view = await bench.lbist_done(run_timeout(model, patterns) + 8000, "TAP START")
    taken = (await bench.in_taken() - base) % 65536
    ends = boundaries(packets)
    if response != SLVERR or taken not in ends[1:-1]:
        problems.append(f"TAP START in a burst of {len(words)} words: answered {response}, IN_TAKEN grew by {taken}; "
                        f"expected SLVERR and one of the inner packet ends {ends[1:-1]}")
    dut._log.info(f"burst of {len(packets)} packets cut after {taken} words")
    bench.taken_extra += taken
    bench.expect(model.feed(words[:taken]))
    outcome = run(model, seed, patterns)
    bench.expect(outcome.returned, kept=False)
    await lbist_checks(bench, view, outcome, patterns, expected, "TAP START")
    bench.submit(words[taken:])
    await bench.quiet()
    bench.check_cores()
    await host_checks(bench, "after the run")
    assert not problems, "\n  ".join(problems[:16])


@cocotb.test()
async def test_cut_strobe(dut):
    """A PKT_IN beat with partial strobes inside a packet, on a header and on the first beat of a burst. The
    burst is cut with SLVERR and the queue emptied, IN_TAKEN shows where the head stopped, possibly inside a
    packet, and sending again from there gives the model's stream."""
    bench = PacketBench(dut, seed=43)
    await bench.start()
    rng = random.Random(43)
    model = bench.model
    problems = bench.problems
    await bench.select(1, 1)
    bench.set_read_mode("random", 0.3)
    await configure(bench, rng)
    for case in ("inside a packet", "on a header", "on the first beat"):
        packets = pattern_stream(model, rng, 2)
        words = concat(packets)
        at = {"inside a packet": rng.randint(len(packets[0]) + 2, len(packets[0]) + len(packets[1]) - 2),
              "on a header": len(packets[0]), "on the first beat": 0}[case]
        strobe = rng.choice([0x0, 0x1, 0x3, 0x6, 0x7, 0x8, 0xC, 0xE])
        strobes = [0xF] * len(words)
        strobes[at] = strobe
        base = await bench.in_taken()
        response = await bench.burst(words, strobes)
        taken = (await bench.in_taken() - base) % 65536
        fields = await bench.status()
        if response != SLVERR or taken > at or fields["IN_FREE"] != IN_DEPTH:
            problems.append(f"strobe {strobe:x} {case} (beat {at}): answered {response}, IN_TAKEN grew by {taken}, "
                            f"IN_FREE {fields['IN_FREE']}; expected SLVERR, at most {at} and {IN_DEPTH}")
        dut._log.info(f"strobe {strobe:x} {case} at beat {at}: {taken} words taken")
        bench.taken_extra += min(taken, at)
        bench.submit(words[min(taken, at):], model=False)
        bench.expect(model.feed(words))
        await bench.quiet()
        bench.check_cores()
        await host_checks(bench, case)
    assert not problems, "\n  ".join(problems[:16])


@cocotb.test()
async def test_keep_start(dut):
    """KEEP set, CONFIG and MASK sent and LBIST START written with PKT_OUT unread: PKT_OUT fills, the credit
    holds the head inside the MASK with CREDIT_WAIT set, and START stays PENDING. Once PKT_OUT is read the
    MASK ends, the run is granted and ends with the model's signature, and PKT_OUT holds only the CONFIG and
    MASK."""
    bench = PacketBench(dut, seed=47)
    await bench.start()
    rng = random.Random(47)
    model = bench.model
    problems = bench.problems
    await bench.select(1, 1)
    bench.write_mode = "full"
    # The returned CONFIG and the MASK words that the credit lets through fill PKT_OUT. The rest of the
    # MASK must fit the PKT_IN queue, or its burst would hold the write channel and START could not be sent,
    # so the MASK is two words longer than the room that the CONFIG leaves.
    config_words = bench.num_nodes + 2
    enabled = (RET_DEPTH - config_words) // 2
    nodes = sorted(rng.sample(range(bench.num_nodes), enabled))
    configs = [normal(rng.randint(4, 16), rng.randint(16, 18), rng.randint(0, 3)) if n in nodes else DISABLED
               for n in range(bench.num_nodes)]
    bench.submit(model.config_packet(configs))
    bench.submit(model.mask_packet(x_free_masks(model)))
    rest = 2 * enabled + 2 - (RET_DEPTH - config_words)
    if not 0 < rest <= IN_DEPTH:
        problems.append(f"stimulus: {rest} MASK words left behind PKT_OUT, expected 1 to {IN_DEPTH}")
    if not await bench._wait_for(lambda: bench.in_answered == len(bench.in_words), 4000):
        raise AssertionError(f"the CONFIG and MASK bursts are not answered with PKT_OUT unread and {rest} MASK "
                             f"words left; START could not be written")
    await bench.poll_status("CREDIT_WAIT", 1, label="CONFIG and MASK with PKT_OUT unread")
    seed = rng.getrandbits(64) | 1
    patterns = 3
    expected = expected_signature(model, seed, patterns)
    await start_pending(bench, seed, patterns, expected, "START with PKT_OUT full")
    held = set()
    for _ in range(8):
        await bench.cycles(400)
        view = lbist_fields(await bench.view(SEG_LBIST))
        fields = await bench.status()
        host = await bench.view(SEG_HOST)
        held.add(fields["OUT_HELD"])
        seen = (view["PENDING"], view["BUSY"], fields["CREDIT_WAIT"], field(host, HOST_CREDIT_WAIT, 1),
                fields["LBIST_BUSY"])
        if seen != (1, 0, 1, 1, 0):
            problems.append(f"PKT_OUT unread: LBIST PENDING, BUSY, STATUS CREDIT_WAIT, host CREDIT_WAIT, STATUS "
                            f"LBIST_BUSY read {seen}, expected (1, 0, 1, 1, 0)")
            break
    if len(held) != 1 or max(held) > RET_DEPTH:
        problems.append(f"OUT_HELD reads {sorted(held)} while the head is held")
    outcome = run(model, seed, patterns)
    bench.expect(outcome.returned, kept=False)
    bench.set_read_mode("random", 0.3)
    view = await bench.lbist_done(run_timeout(model, patterns) + 8000, "START after PKT_OUT is read")
    await lbist_checks(bench, view, outcome, patterns, expected, "START after PKT_OUT is read")
    await bench.quiet()
    await host_checks(bench, "after the run")
    await bench.stop_reads()
    data, resp = await bench.read_words(PKT_OUT)
    if resp != SLVERR or data != [0]:
        problems.append(f"a PKT_OUT read after the run answers {resp} with {data}")
    assert not problems, "\n  ".join(problems[:16])


@cocotb.test()
async def test_efficiency(dut):
    """Bus efficiency at the head on the top-level efficiency pattern set, from the pads and from PKT_IN with a
    write beat every cycle, with KEEP and a read every cycle and without KEEP. Each PKT_IN figure counts from
    the W beat of the first PATTERN header to the beat five words past the last trailer: the PKT_IN queue
    holds four words and the W register one more, so the head has taken a word by the time the beat five
    words behind it is accepted. Each must be within one point of the pad figure."""
    bench = PacketBench(dut, seed=1)
    await bench.start()
    model = bench.model
    results = os.environ.get("FR_AXI_EFF_RESULTS")
    seeds = [int(s) for s in os.environ.get("FR_AXI_EFF_SEEDS", ",".join(map(str, EFFICIENCY_SEEDS))).split(",")]
    bench.write_mode = "full"
    records = []
    for seed in seeds:
        record = {"seed": seed}
        for label, source, keep in (("pads", 0, 0), ("keep", 1, 1), ("no keep", 1, 0)):
            rng = random.Random(seed)
            configs = seed_configs(rng)
            if (bench.source, bench.keep) != (source, bool(keep)):
                await bench.select(source, keep)
            bench.set_read_mode("every" if keep else None)
            submit = bench.submit if source else bench.submit_pads
            submit(model.config_packet(configs))
            submit(model.mask_packet(x_free_masks(model)))
            await bench.quiet()
            first_word = len(bench.in_words)
            first_pattern = len(bench.accepted) + len(bench.queue)
            for _ in range(EFFICIENCY_PATTERNS):
                submit(model.random_pattern(rng, FLAG_CAPTURE))
            last_word = len(bench.in_words) - 1
            last_pattern = len(bench.accepted) + len(bench.queue) - 1
            submit(model.flush_packet())
            await bench.quiet(timeout=40000)
            bench.check_cores()
            log = bench.write_cycles(first_word)
            bits = EFFICIENCY_PATTERNS * model.geometry.payload_bits()
            record["frame"] = model.geometry.frame
            if source:
                last = last_word - first_word
                record[label] = bits / (32 * (log[last] - log[0] + 1))
                record[f"{label} bound"] = bits / (32 * (log[last + IN_DEPTH + 1] - log[0] + 1))
            else:
                record[label] = bench.efficiency(bits, first_pattern, last_pattern)
        line = (f"seed {seed}: F = {record['frame']}, pads {100 * record['pads']:.2f}, PKT_IN with KEEP "
                f"{100 * record['keep']:.2f} (at least {100 * record['keep bound']:.2f}), without KEEP "
                f"{100 * record['no keep']:.2f} (at least {100 * record['no keep bound']:.2f}) percent")
        dut._log.info(line)
        records.append(record)
        if results:
            with open(results, "a") as handle:
                handle.write(line + "\n")
    bench.check_timing()
    misses = [f"seed {r['seed']}: {name} {100 * r[f'{name} bound']:.2f} against pads {100 * r['pads']:.2f}"
              for r in records for name in ("keep", "no keep") if r[f"{name} bound"] < r["pads"] - EFFICIENCY_MARGIN]
    assert not bench.problems, "\n  ".join(bench.problems[:16])
    assert not misses, "PKT_IN more than one point below the pads:\n  " + "\n  ".join(misses)


def run_case(case, num_nodes=16, env=None):
    """One cocotb test of this module on the shared tb_n<nodes> build."""
    saved = {name: os.environ.get(name) for name in (env or {})}
    os.environ.update(env or {})
    try:
        run_cocotb("test_axi_packets", f"tb_n{num_nodes}", num_nodes=num_nodes, testcase=case)
    finally:
        for name, value in saved.items():
            if value is None:
                os.environ.pop(name, None)
            else:
                os.environ[name] = value


@pytest.mark.parametrize("num_nodes,sets", [(16, 12), (32, 3)], ids=["n16", "n32"])
def test_axi_packets_random(num_nodes, sets):
    run_case("test_random_sets", num_nodes, {"FR_AXI_SETS": str(sets)})


def test_axi_packets_compare():
    run_case("test_compare_full_rate", env={"FR_AXI_SETS": "6"})


def test_axi_packets_corrupted():
    run_case("test_corrupted_stream", env={"FR_AXI_SETS": "16"})


@pytest.mark.parametrize("case", ["test_source_from_pads", "test_source_to_pads", "test_source_to_pads_tap"])
def test_axi_packets_source(case):
    run_case(case)


@pytest.mark.parametrize("case", ["test_cut_lbist", "test_cut_lbist_tap", "test_cut_strobe"])
def test_axi_packets_cut(case):
    run_case(case)


def test_axi_packets_keep_start():
    run_case("test_keep_start")


def test_axi_packets_efficiency():
    results = build_path("tb_n16") / "axi_efficiency.txt"
    results.unlink(missing_ok=True)
    try:
        run_case("test_efficiency", env={"FR_AXI_EFF_RESULTS": str(results)})
    finally:
        if results.exists():
            print(results.read_text())
