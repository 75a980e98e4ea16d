# AXI register and queue access on fr_tb through the cocotbext-axi master
import logging
import re
from collections import deque
from dataclasses import dataclass, field as dataclass_field
from pathlib import Path

import cocotb
from cocotb.handle import Immediate
from cocotb.triggers import Event, FallingEdge, First, Lock, RisingEdge, Timer
from cocotbext.axi import AxiBus, AxiMaster
from cocotbext.axi.axi_master import AxiReadRespCmd, AxiWriteRespCmd
from cocotbext.axi.constants import AxiProt

ROOT = Path(__file__).resolve().parents[2]
CLK_PS = 1876


def read_localparams(path):
    """{name: value} of the plain localparams of an include file (decimal or sized hex and binary)."""
    values = {}
    pattern = re.compile(r"^\s*localparam\s+(?:\[[^\]]*\]\s*)?(\w+)\s*=\s*([^;]+);")
    for line in Path(path).read_text().splitlines():
        match = pattern.match(line)
        if not match:
            continue
        text = match.group(2).strip().replace("_", "")
        sized = re.fullmatch(r"(\d*)'([hbd])([0-9a-fA-F]+)", text)
        if sized:
            values[match.group(1)] = int(sized.group(3), {"h": 16, "b": 2, "d": 10}[sized.group(2)])
        elif re.fullmatch(r"\d+", text):
            values[match.group(1)] = int(text)
    return values


AXI_PARAMS = read_localparams(ROOT / "rtl/include/fr_axi.vh")
SEG_PARAMS = read_localparams(ROOT / "rtl/include/fr_seg.vh")

# register map
ID = AXI_PARAMS["FR_AXI_ID"]
STATUS = AXI_PARAMS["FR_AXI_STATUS"]
IN_TAKEN = AXI_PARAMS["FR_AXI_IN_TAKEN"]
IMAGE = AXI_PARAMS["FR_AXI_IMAGE"]
IMAGE_WORDS = AXI_PARAMS["FR_AXI_IMAGE_WORDS"]
UPDATE = AXI_PARAMS["FR_AXI_UPDATE"]
SEG_VIEW = AXI_PARAMS["FR_AXI_SEG_VIEW"]
SEG_STRIDE = AXI_PARAMS["FR_AXI_SEG_STRIDE"]
SEG_WORDS = AXI_PARAMS["FR_AXI_SEG_WORDS"]
PKT_IN = AXI_PARAMS["FR_AXI_PKT_IN"]
PKT_IN_LAST = AXI_PARAMS["FR_AXI_PKT_IN_LAST"]
PKT_OUT = AXI_PARAMS["FR_AXI_PKT_OUT"]
PKT_OUT_LAST = AXI_PARAMS["FR_AXI_PKT_OUT_LAST"]
IN_TAKEN_W = AXI_PARAMS["FR_AXI_IN_TAKEN_W"]
IN_DEPTH = AXI_PARAMS["FR_AXI_IN_DEPTH"]
RET_DEPTH = AXI_PARAMS["FR_AXI_RET_DEPTH"]
UPD_GAP = AXI_PARAMS["FR_UPD_GAP"]

# STATUS fields
ST_IN_FREE = (AXI_PARAMS["FR_AXI_ST_IN_FREE_LSB"], AXI_PARAMS["FR_AXI_ST_IN_FREE_W"])
ST_OUT_HELD = (AXI_PARAMS["FR_AXI_ST_OUT_HELD_LSB"], AXI_PARAMS["FR_AXI_ST_OUT_HELD_W"])
ST_SOURCE = AXI_PARAMS["FR_AXI_ST_SOURCE"]
ST_KEEP = AXI_PARAMS["FR_AXI_ST_KEEP"]
ST_PENDING = AXI_PARAMS["FR_AXI_ST_PENDING"]
ST_LBIST_BUSY = AXI_PARAMS["FR_AXI_ST_LBIST_BUSY"]
ST_CREDIT_WAIT = AXI_PARAMS["FR_AXI_ST_CREDIT_WAIT"]

# bursts and responses
FIXED = AXI_PARAMS["FR_AXI_BURST_FIXED"]
INCR = AXI_PARAMS["FR_AXI_BURST_INCR"]
WRAP = AXI_PARAMS["FR_AXI_BURST_WRAP"]
SIZE_WORD = AXI_PARAMS["FR_AXI_SIZE_WORD"]
OKAY = AXI_PARAMS["FR_AXI_RESP_OKAY"]
SLVERR = AXI_PARAMS["FR_AXI_RESP_SLVERR"]
RESP_NAMES = {0: "OKAY", 1: "EXOKAY", 2: "SLVERR", 3: "DECERR", None: "none"}

# segments: index, (length, write width), and the host fields the port uses
SEG_NAMES = ("TOP", "HOST", "CAP", "MBIST", "BIRA", "FUSE", "LBIST")
NUM_SEGS = SEG_PARAMS["FR_NUM_SEGS"]
SEG_BITS = {index: (SEG_PARAMS[f"FR_SEG_{name}_W"], SEG_PARAMS[f"FR_SEG_{name}_WR_W"])
            for index, name in enumerate(SEG_NAMES)}
SEG_TOP, SEG_HOST, SEG_CAP, SEG_MBIST, SEG_BIRA, SEG_FUSE, SEG_LBIST = range(7)
HOST_SOURCE = SEG_PARAMS["FR_HOST_SOURCE"]
HOST_KEEP = SEG_PARAMS["FR_HOST_KEEP"]
HOST_PENDING = SEG_PARAMS["FR_HOST_PENDING"]
HOST_SOURCE_ACTIVE = SEG_PARAMS["FR_HOST_SOURCE_ACTIVE"]
HOST_KEEP_ACTIVE = SEG_PARAMS["FR_HOST_KEEP_ACTIVE"]
HOST_CREDIT_WAIT = SEG_PARAMS["FR_HOST_CREDIT_WAIT"]


def view_address(seg, word=0):
    return SEG_VIEW + SEG_STRIDE * seg + 4 * word


def view_words(seg):
    return (SEG_BITS[seg][0] + 31) // 32


def bits(value, lsb, width=1):
    return (value >> lsb) & ((1 << width) - 1)


@dataclass
class Status:
    raw: int
    in_free: int
    out_held: int
    source: int
    keep: int
    pending: int
    lbist_busy: int
    credit_wait: int

    @classmethod
    def decode(cls, word):
        return cls(word, bits(word, *ST_IN_FREE), bits(word, *ST_OUT_HELD), bits(word, ST_SOURCE),
                   bits(word, ST_KEEP), bits(word, ST_PENDING), bits(word, ST_LBIST_BUSY),
                   bits(word, ST_CREDIT_WAIT))


@dataclass
class Beat:
    data: int
    resp: int
    id: int
    last: int
    cycle: int


@dataclass
class Burst:
    """One burst as the bench issued it and as the port answered it.

    ended is set when the burst is over: with a response (resp, or beats for a read), or without one when
    axi_rst_n cut it (resp None, lost True)."""
    write: bool
    address: int
    length: int
    burst: int
    size: int
    id: int
    lock: int
    data: list = dataclass_field(default_factory=list)
    strobes: list = dataclass_field(default_factory=list)
    beats: list = dataclass_field(default_factory=list)
    address_cycle: int = None
    w_cycles: list = dataclass_field(default_factory=list)
    resp: int = None
    resp_cycle: int = None
    lost: bool = False
    ended: Event = dataclass_field(default_factory=Event)
    # fetch edge of each read beat delivered so far
    fetches: list = dataclass_field(default_factory=list)

    @property
    def words(self):
        return [beat.data for beat in self.beats]

    @property
    def resps(self):
        return [beat.resp for beat in self.beats]


def handshake_edge(cycle):
    """The rising clk edge of a handshake that the monitor logged in cycle: edge n is the one after which the
    testbench's cycle count reads n."""
    return cycle + 1


def fetch_edges(record, until=None):
    """The edges on which the port fetches the beats of a read burst. The first beat is fetched on the edge
    after the AR handshake, and each later one on the next edge before which fewer than four fetched beats
    wait for their R handshake, a handshake on that edge still counting as waiting. Beats whose turn depends
    on an R handshake that has not come are left out; with until, so are beats fetched after that edge."""
    address = handshake_edge(record.address_cycle)
    taken = [handshake_edge(beat.cycle) for beat in record.beats]
    edges = []
    while len(edges) < record.length:
        index = len(edges)
        edge = address + 1 if index == 0 else edges[-1] + 1
        if index >= 4:
            if index - 4 >= len(taken):
                break
            edge = max(edge, taken[index - 4] + 1)
        if until is not None and edge > until:
            break
        edges.append(edge)
    return edges


def lost_bounds(record, fall):
    """Fewest and most beats of a read that the port had fetched and no R handshake delivered when axi_rst_n
    fell after edge fall. The port goes on fetching on the two edges after the fall, where the master takes
    no beat."""
    if record.address_cycle is None:
        return 0, 0
    delivered = len(record.beats)
    return (max(0, len(fetch_edges(record, fall)) - delivered),
            max(0, len(fetch_edges(record, fall + 2)) - delivered))


def reset_read_problems(record, expected, first_edge, either=False, label="read"):
    """Beats of a read burst that rst_n met, against the words expected[i] they hold without the reset. A beat
    fetched before first_edge, the first clk edge after rst_n fell, keeps its whole word with OKAY, and one
    fetched on that edge or later reads zero with SLVERR. With either (rst_n fell just before that edge), the
    beat fetched on it may fall on either side, whole either way. An expected word of None is a beat that fails
    without the reset too (a PKT_OUT beat on an empty queue)."""
    problems = []
    failed = False
    for index, (beat, fetch) in enumerate(zip(record.beats, fetch_edges(record))):
        whole = expected[index] is not None and (beat.data, beat.resp) == (expected[index], OKAY)
        zero = (beat.data, beat.resp) == (0, SLVERR)
        if expected[index] is None:
            good = zero
        elif fetch < first_edge:
            good = whole
        elif fetch >= first_edge + int(either):
            good = zero
        else:
            good = whole or zero
        # the fetches come in order, so no whole word follows a beat that the reset failed
        good = good and not (whole and failed)
        failed = failed or (zero and expected[index] is not None)
        if not good:
            problems.append(f"{label}: beat {index} fetched on edge {fetch}, rst_n before edge {first_edge}: "
                            f"{beat.data:#010x} {RESP_NAMES[beat.resp]}, whole word "
                            f"{'none' if expected[index] is None else hex(expected[index])}")
    if record.lost or len(record.beats) != record.length:
        problems.append(f"{label}: burst of {record.length} beats ended after {len(record.beats)}")
    return problems[:4]


class AxiBench:
    """The cocotbext-axi master on fr_tb's axi_ ports, with per-beat logs, protocol checks and the register
    map. Create it before the clock starts (it drives axi_rst_n low and axi_en low), then call start() once
    the clock runs. Every burst goes out through the master's own channels and response tracking; the bench
    issues the address and data beats itself so that each beat can carry its own WSTRB."""

    def __init__(self, dut, timeout=200000):
        self.dut = dut
        self.clk = dut.clk
        self.timeout = timeout
        dut.axi_rst_n.value = Immediate(0)
        dut.axi_en.value = Immediate(0)
        # The testbench tops hold fr_top's AXI inputs idle until a master is attached. The attach is
        # written after the first time step, because the testbench's own initial value is set at time 0.
        if hasattr(dut, "axi_attach"):
            cocotb.start_soon(self._attach())
        # the master and its channels log every burst and reset edge at INFO
        logging.getLogger(f"cocotb.{dut._name}.axi").setLevel(logging.WARNING)
        self.master = AxiMaster(AxiBus.from_prefix(dut, "axi"), dut.clk, dut.axi_rst_n, reset_active_level=False)
        for name in ("axi_awlock", "axi_awcache", "axi_awprot", "axi_awqos", "axi_arlock", "axi_arcache",
                     "axi_arprot", "axi_arqos"):
            getattr(dut, name).value = Immediate(0)
        self.write_if = self.master.write_if
        self.read_if = self.master.read_if
        self._write_lock = Lock()
        self._read_lock = Lock()
        # bursts issued and not yet answered, in issue order
        self._writes = deque()
        self._reads = deque()
        self.bursts = []
        self.violations = []
        self.epoch = 0
        self.in_reset = True
        self.release_cycle = None
        # handshakes logged at the last falling clk edge, void if axi_rst_n falls before the next rising one
        self._logged_cycle = None
        self._logged = []
        cocotb.start_soon(self._monitor())
        cocotb.start_soon(self._reset_watch())

    # setup and resets

    @property
    def cycle(self):
        return int(self.dut.cycle.value)

    async def _attach(self):
        await Timer(1, unit="step")
        self.dut.axi_attach.value = 1
        await Timer(1, unit="step")
        assert int(self.dut.axi_attach.value) == 1, "the testbench did not take axi_attach"

    async def start(self, cycles=4, enable=True):
        """Release axi_rst_n on a falling clk edge cycles edges from now, and raise axi_en."""
        for _ in range(cycles):
            await FallingEdge(self.clk)
        self.dut.axi_rst_n.value = 1
        self.release_cycle = self.cycle
        self.in_reset = False
        if enable:
            await self.set_enable(1)
        else:
            await self.cycles(4)

    async def set_enable(self, level, settle=4):
        """Drive axi_en and wait settle cycles, past its two-flop synchronizer."""
        self.dut.axi_en.value = level
        await self.cycles(settle)

    async def assert_axi_reset(self, offset=100, scramble=None):
        """axi_rst_n falls offset ps after the next rising clk edge. The master drops its VALIDs and READYs at
        that instant, and with scramble (a random.Random) it drives new WDATA and WSTRB there too."""
        await RisingEdge(self.clk)
        await Timer(offset, unit="ps")
        dut = self.dut
        dut.axi_rst_n.value = 0
        for name in ("axi_awvalid", "axi_wvalid", "axi_bready", "axi_arvalid", "axi_rready"):
            getattr(dut, name).value = 0
        if scramble is not None:
            dut.axi_wdata.value = scramble.getrandbits(32)
            dut.axi_wstrb.value = scramble.choice([0x0, 0x1, 0x3, 0x7, 0x8, 0xC, 0xE])
        self.in_reset = True

    async def release_axi_reset(self):
        await FallingEdge(self.clk)
        self.dut.axi_rst_n.value = 1
        self.release_cycle = self.cycle
        self.in_reset = False

    async def axi_reset(self, cycles=4):
        """A pulse of axi_rst_n alone; returns the port outputs (VALID or READY) seen high during it."""
        await self.assert_axi_reset()
        seen = set()
        for _ in range(cycles):
            await FallingEdge(self.clk)
            seen |= self.port_outputs_high()
        await self.release_axi_reset()
        return seen

    def port_outputs_high(self):
        dut = self.dut
        names = ("axi_awready", "axi_wready", "axi_bvalid", "axi_arready", "axi_rvalid", "axi_rlast")
        return {name for name in names if getattr(dut, name).value != 0}

    async def cycles(self, count):
        await Timer(count * CLK_PS, unit="ps")

    # monitors

    async def _reset_watch(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.axi_rst_n)
            self.epoch += 1
            if self.clk.value == 0 and self._logged_cycle == self.cycle:
                self._void_logged()
            # bursts in flight end with no response, and the master flushes its own state on the same edge
            for queue in (self._writes, self._reads):
                while queue:
                    burst = queue.popleft()
                    burst.lost = True
                    burst.ended.set()

    def _void_logged(self):
        """axi_rst_n fell after the falling clk edge at which the monitor logged these handshakes, so the port
        never took them."""
        for kind, burst in reversed(self._logged):
            if kind in ("aw", "ar"):
                burst.address_cycle = None
            elif kind == "w":
                burst.w_cycles.pop()
            elif kind == "r":
                burst.beats.pop()
                burst.fetches.pop()
            if kind in ("b", "r") and burst.resp_cycle is not None:
                burst.resp, burst.resp_cycle, burst.lost = None, None, True
        self._logged = []

    def _violation(self, text):
        self.violations.append(f"cycle {self.cycle}: {text}")

    async def _monitor(self):
        """Every handshake of the five channels, sampled between clk edges where the next rising edge's
        inputs are settled; Python sleeps while no VALID is high."""
        dut = self.dut
        valids = [dut.axi_awvalid, dut.axi_wvalid, dut.axi_bvalid, dut.axi_arvalid, dut.axi_rvalid]
        while True:
            await FallingEdge(self.clk)
            if not any(v.value == 1 for v in valids):
                await First(*[RisingEdge(v) for v in valids])
                continue
            if dut.axi_rst_n.value != 1:
                for name in ("axi_bvalid", "axi_rvalid"):
                    if getattr(dut, name).value == 1:
                        self._violation(f"{name} high while axi_rst_n is low")
                continue
            cycle = self.cycle
            self._logged_cycle = cycle
            self._logged = []
            if dut.axi_awvalid.value == 1 and dut.axi_awready.value == 1:
                self._aw_handshake(cycle)
            if dut.axi_wvalid.value == 1 and dut.axi_wready.value == 1:
                self._w_handshake(cycle)
            if dut.axi_bvalid.value == 1 and dut.axi_bready.value == 1:
                self._b_handshake(cycle)
            if dut.axi_arvalid.value == 1 and dut.axi_arready.value == 1:
                self._ar_handshake(cycle)
            if dut.axi_rvalid.value == 1 and dut.axi_rready.value == 1:
                self._r_handshake(cycle)

    def _aw_handshake(self, cycle):
        burst = next((b for b in self._writes if b.address_cycle is None), None)
        if burst is None:
            self._violation("AW handshake with no write issued")
            return
        burst.address_cycle = cycle
        self._logged.append(("aw", burst))

    def _w_handshake(self, cycle):
        burst = next((b for b in self._writes if len(b.w_cycles) < b.length), None)
        if burst is None:
            self._violation("W handshake with no write beat issued")
            return
        burst.w_cycles.append(cycle)
        self._logged.append(("w", burst))

    def _b_handshake(self, cycle):
        dut = self.dut
        bid, bresp = int(dut.axi_bid.value), int(dut.axi_bresp.value)
        if not self._writes:
            self._violation(f"B (id {bid}) with no write outstanding")
            return
        burst = self._writes[0]
        if burst.address_cycle is None or len(burst.w_cycles) < burst.length:
            self._violation(f"B for the write at {burst.address:#05x} before its address and last data beat")
        elif cycle < burst.w_cycles[-1] + 2:
            # the last beat waits in the W register for one edge at least, and BVALID rises when it leaves
            self._violation(f"B of the write at {burst.address:#05x} on edge {handshake_edge(cycle)}, its last W "
                            f"beat on edge {handshake_edge(burst.w_cycles[-1])}")
        if bid != burst.id:
            self._violation(f"BID {bid}, the write at {burst.address:#05x} has AWID {burst.id}")
        self._writes.popleft()
        burst.resp, burst.resp_cycle = bresp, cycle
        burst.ended.set()
        self._logged.append(("b", burst))

    def _ar_handshake(self, cycle):
        burst = next((b for b in self._reads if b.address_cycle is None), None)
        if burst is None:
            self._violation("AR handshake with no read issued")
            return
        burst.address_cycle = cycle
        self._logged.append(("ar", burst))

    def _r_handshake(self, cycle):
        dut = self.dut
        beat = Beat(int(dut.axi_rdata.value), int(dut.axi_rresp.value), int(dut.axi_rid.value),
                    int(dut.axi_rlast.value), cycle)
        if not self._reads or self._reads[0].address_cycle is None:
            self._violation(f"R beat (id {beat.id}) with no read accepted")
            return
        burst = self._reads[0]
        burst.beats.append(beat)
        self._logged.append(("r", burst))
        index = len(burst.beats) - 1
        fetch = handshake_edge(burst.address_cycle) + 1 if index == 0 else burst.fetches[-1] + 1
        if index >= 4:
            fetch = max(fetch, handshake_edge(burst.beats[index - 4].cycle) + 1)
        burst.fetches.append(fetch)
        if handshake_edge(cycle) < fetch + 3:
            self._violation(f"R beat {index} of the read at {burst.address:#05x} taken on edge "
                            f"{handshake_edge(cycle)}, but fetched on edge {fetch} (AR on edge "
                            f"{handshake_edge(burst.address_cycle)}) and offered from the second edge after it")
        if beat.id != burst.id:
            self._violation(f"RID {beat.id}, the read at {burst.address:#05x} has ARID {burst.id}")
        last = len(burst.beats) == burst.length
        if beat.last != last:
            self._violation(f"RLAST {beat.last} on beat {len(burst.beats) - 1} of {burst.length} of the read at "
                            f"{burst.address:#05x}")
        if last:
            self._reads.popleft()
            burst.resp = max(b.resp for b in burst.beats)
            burst.resp_cycle = cycle
            burst.ended.set()

    def check(self):
        """Fail on any protocol violation seen so far."""
        assert not self.violations, "AXI protocol: " + "; ".join(self.violations[:8])

    # raw bursts

    async def write(self, address, data, strobes=None, burst=INCR, size=SIZE_WORD, awid=0, lock=0, wait=True,
                    timeout=None):
        """One write burst of len(data) beats, beat i carrying data[i] with WSTRB strobes[i] (0xF unless
        given). Returns the Burst: resp is BRESP, or None with lost set when axi_rst_n ended it. With wait
        False it returns once the address and data are queued, and the caller awaits result()."""
        length = len(data)
        assert 1 <= length <= 256, f"a burst of {length} beats"
        strobes = list(strobes) if strobes is not None else [0xF] * length
        record = Burst(True, address, length, burst, size, awid, lock, list(data), strobes)
        wif = self.write_if
        epoch = self.epoch
        async with self._write_lock:
            if epoch != self.epoch or self.in_reset:
                record.lost = True
                record.ended.set()
                return record
            event = Event()
            wif.in_flight_operations += 1
            wif._idle.clear()
            self._writes.append(record)
            self.bursts.append(record)
            aw = wif.aw_channel._transaction_obj()
            aw.awid, aw.awaddr, aw.awlen, aw.awsize, aw.awburst = awid, address, length - 1, size, burst
            aw.awlock, aw.awcache, aw.awprot, aw.awqos = lock, 0b0011, int(AxiProt.NONSECURE), 0
            wif.active_id[awid] += 1
            await wif.aw_channel.send(aw)
            for index, (word, strobe) in enumerate(zip(data, strobes)):
                if epoch != self.epoch:
                    break
                w = wif.w_channel._transaction_obj()
                w.wdata, w.wstrb, w.wlast = word & 0xFFFF_FFFF, strobe, int(index == length - 1)
                await wif.w_channel.send(w)
            if epoch != self.epoch:
                # a send that axi_rst_n woke can have queued its beat after the master's flush
                wif.aw_channel.clear()
                wif.w_channel.clear()
            else:
                wif.tag_context_manager.start_cmd(awid, AxiWriteRespCmd(
                    address, 4 * length, size, length, AxiProt.NONSECURE, [1], event))
        if wait:
            await self.result(record, timeout)
        return record

    async def read(self, address, length=1, burst=INCR, size=SIZE_WORD, arid=0, lock=0, wait=True, timeout=None):
        """One read burst of length beats; returns the Burst with its beats (data, resp, id, last, cycle)."""
        assert 1 <= length <= 256, f"a burst of {length} beats"
        record = Burst(False, address, length, burst, size, arid, lock)
        rif = self.read_if
        epoch = self.epoch
        async with self._read_lock:
            if epoch != self.epoch or self.in_reset:
                record.lost = True
                record.ended.set()
                return record
            event = Event()
            rif.in_flight_operations += 1
            rif._idle.clear()
            self._reads.append(record)
            self.bursts.append(record)
            ar = rif.ar_channel._transaction_obj()
            ar.arid, ar.araddr, ar.arlen, ar.arsize, ar.arburst = arid, address, length - 1, size, burst
            ar.arlock, ar.arcache, ar.arprot, ar.arqos = lock, 0b0011, int(AxiProt.NONSECURE), 0
            rif.active_id[arid] += 1
            await rif.ar_channel.send(ar)
            if epoch != self.epoch:
                rif.ar_channel.clear()
            else:
                rif.tag_context_manager.start_cmd(arid, AxiReadRespCmd(
                    address, 4 * length, SIZE_WORD, length, AxiProt.NONSECURE, [length], event))
        if wait:
            await self.result(record, timeout)
        return record

    async def result(self, record, timeout=None):
        """Wait for a burst to end; a burst that gets no response within timeout cycles fails the test."""
        timeout = timeout or self.timeout
        if not record.ended.is_set():
            await First(record.ended.wait(), Timer(timeout * CLK_PS, unit="ps"))
        assert record.ended.is_set(), \
            f"{'write' if record.write else 'read'} at {record.address:#05x} (id {record.id}, " \
            f"{record.length} beats) has no response after {timeout} cycles"
        return record

    def stalls(self, rng, read=0.0, write=0.0, response=0.0):
        """Random RREADY and BREADY gaps and WVALID gaps, each cycle with the given probability."""

        def pauses(probability):
            while True:
                yield rng.random() < probability

        for channel, probability in ((self.read_if.r_channel, read), (self.write_if.w_channel, write),
                                     (self.write_if.b_channel, response)):
            if probability:
                channel.set_pause_generator(pauses(probability))
            else:
                # the generator's last draw stays in force until pause is cleared
                channel.clear_pause_generator()
                channel.pause = False

    # registers

    async def read_reg(self, offset, arid=0):
        """(data, resp) of a one-beat read."""
        record = await self.read(offset, 1, arid=arid)
        assert not record.lost, f"read of {offset:#05x} lost in an AXI reset"
        return record.beats[0].data, record.beats[0].resp

    async def write_reg(self, offset, value, strobe=0xF, awid=0):
        """BRESP of a one-beat write."""
        record = await self.write(offset, [value], [strobe], awid=awid)
        assert not record.lost, f"write of {offset:#05x} lost in an AXI reset"
        return record.resp

    async def read_ok(self, offset):
        data, resp = await self.read_reg(offset)
        assert resp == OKAY, f"read of {offset:#05x} answered {RESP_NAMES[resp]}"
        return data

    async def status(self):
        return Status.decode(await self.read_ok(STATUS))

    async def in_taken(self):
        return await self.read_ok(IN_TAKEN)

    async def idcode(self):
        return await self.read_ok(ID)

    async def read_view(self, seg, words=None):
        """A segment's read view as one integer, from one INCR burst over its words (all answered OKAY)."""
        count = words or view_words(seg)
        record = await self.read(view_address(seg), count)
        assert not record.lost and all(r == OKAY for r in record.resps), \
            f"view of segment {seg} answered {[RESP_NAMES[r] for r in record.resps]}"
        return sum(word << (32 * i) for i, word in enumerate(record.words))

    async def read_image(self):
        record = await self.read(IMAGE, IMAGE_WORDS)
        assert not record.lost and all(r == OKAY for r in record.resps), \
            f"IMAGE read answered {[RESP_NAMES[r] for r in record.resps]}"
        return sum(word << (32 * i) for i, word in enumerate(record.words))

    async def write_image(self, value, strobes=None):
        """The 128-bit image in one 4-beat INCR burst; returns BRESP."""
        words = [(value >> (32 * i)) & 0xFFFF_FFFF for i in range(IMAGE_WORDS)]
        record = await self.write(IMAGE, words, strobes)
        return record.resp

    async def update(self, seg, value=None, awid=0):
        """UPDATE of seg, after writing the image with value when given; returns the UPDATE's BRESP."""
        if value is not None:
            resp = await self.write_image(value)
            assert resp == OKAY, f"IMAGE write answered {RESP_NAMES[resp]}"
        return await self.write_reg(UPDATE, seg, awid=awid)

    async def send_update(self, seg, value):
        resp = await self.update(seg, value)
        assert resp == OKAY, f"UPDATE of segment {seg} answered {RESP_NAMES[resp]}"

    # packet queues

    async def pkt_in(self, words, strobes=None, burst=INCR, offset=0, awid=0, wait=True, timeout=None):
        """One PKT_IN write burst starting offset bytes into the window; returns the Burst (resp is BRESP)."""
        return await self.write(PKT_IN + offset, words, strobes, burst=burst, awid=awid, wait=wait, timeout=timeout)

    async def send(self, words, chunk=256, awid=0, timeout=None):
        """words through PKT_IN in bursts of up to chunk beats; returns the BRESPs."""
        resps = []
        for first in range(0, len(words), chunk):
            record = await self.pkt_in(words[first:first + chunk], awid=awid, timeout=timeout)
            resps.append(None if record.lost else record.resp)
        return resps

    async def pkt_out(self, count, burst=INCR, arid=0, timeout=None):
        """count PKT_OUT beats in one read burst; returns (words, resps)."""
        record = await self.read(PKT_OUT, count, burst=burst, arid=arid, timeout=timeout)
        return record.words, record.resps

    async def drain(self, count, timeout=None, poll=64):
        """Read count returned words from PKT_OUT, each burst no longer than OUT_HELD; returns the words."""
        words = []
        limit = self.cycle + (timeout or self.timeout)
        while len(words) < count:
            held = (await self.status()).out_held
            if not held:
                assert self.cycle < limit, f"PKT_OUT gave {len(words)} of {count} words"
                await self.cycles(poll)
                continue
            batch, resps = await self.pkt_out(min(held, count - len(words), 256))
            assert all(r == OKAY for r in resps), f"PKT_OUT read of {len(batch)} held words answered {resps}"
            words += batch
        return words

    async def wait_status(self, predicate, timeout=None, poll=32, what="STATUS condition"):
        """Poll STATUS until predicate(Status) holds; returns that Status."""
        limit = self.cycle + (timeout or self.timeout)
        while True:
            status = await self.status()
            if predicate(status):
                return status
            assert self.cycle < limit, f"{what} not reached, STATUS {status.raw:#010x}"
            await self.cycles(poll)

    async def wait_view(self, seg, predicate, timeout=None, poll=32, what=None):
        """Poll a segment view until predicate(value) holds; returns the value."""
        limit = self.cycle + (timeout or self.timeout)
        while True:
            value = await self.read_view(seg)
            if predicate(value):
                return value
            assert self.cycle < limit, f"{what or 'view condition'} not reached, segment {seg} {value:#x}"
            await self.cycles(poll)

    async def set_source(self, source, keep=0, wait=True):
        """Host update with SOURCE and KEEP (no action bit) by UPDATE; with wait, until STATUS shows both."""
        value = (source & 1) << HOST_SOURCE | (keep & 1) << HOST_KEEP
        await self.send_update(SEG_HOST, value)
        if wait:
            return await self.wait_status(lambda s: s.source == source and s.keep == keep,
                                          what=f"SOURCE {source} and KEEP {keep}")
