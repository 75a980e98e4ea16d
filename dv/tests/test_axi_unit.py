"""fr_axi alone: register map, update bus, packet queues and resets, checked against the AXI access
specification with the cocotbext-axi master."""
import logging
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge, Timer
from cocotb.utils import get_sim_time
from cocotbext.axi import AxiBurstType, AxiBus, AxiMaster

import fr_runner

# figures from the specification
OKAY = 0
SLVERR = 2
UPD_GAP = 4
IN_DEPTH = 4
IDCODE = 0x1F0DF001
# 6 TCK cycles at 50 MHz in cycles of the 533 MHz clk
TAP_PACE = 64
NUM_SEGS = 7
# segment: (bits, write bits)
SEG_BITS = [(32, 1), (64, 4), (64, 53), (96, 62), (96, 4), (64, 14), (176, 114)]
VIEW_PORTS = ["seg_top_rd", "seg_host_rd", "seg_cap_rd", "seg_mbist_rd", "seg_bira_rd", "seg_fuse_rd",
              "seg_lbist_rd"]
SEG_HOST = 1
SEG_LBIST = 6
HOST_PENDING = 56
HOST_SOURCE_ACTIVE = 60
HOST_KEEP_ACTIVE = 61
HOST_CREDIT_WAIT = 62
LB_BUSY = 114

ID = 0x000
STATUS = 0x004
IN_TAKEN = 0x008
IMAGE = 0x010
UPDATE = 0x020
VIEW = 0x100
PKT_IN = 0x800
PKT_IN_LAST = 0xBFC
PKT_OUT = 0xC00

INCR = AxiBurstType.INCR
FIXED = AxiBurstType.FIXED
WRAP = AxiBurstType.WRAP

CLK_NS = 2
CLK_PS = 1000 * CLK_NS
# a hang fails the test instead of the run
TIMEOUT_US = 200


def mask(bits):
    return (1 << bits) - 1


def view_address(seg, word):
    return VIEW + 0x20 * seg + 4 * word


def words_to_bytes(words):
    return b"".join(w.to_bytes(4, "little") for w in words)


def status_word(in_held, out_held, source, keep, pending, lbist_busy, credit_wait):
    return ((IN_DEPTH - in_held) | out_held << 8 | source << 24 | keep << 25 | pending << 26 |
            lbist_busy << 27 | credit_wait << 28)


class Env:
    """The units around fr_axi, driven and sampled once a cycle at the falling clock edge.

    A sample at the falling edge of cycle k shows the flops of cycle k, and a value driven there is the
    one the next rising edge takes, so both describe cycle k.

    With edge_drive set, the units' outputs change at the rising edge instead, as flops would: a value
    decided at the falling edge of cycle k is driven from the edge that ends it. Tests that watch for
    changes between edges need this, so that only the master moves there.
    """

    def __init__(self, dut, rng, edge_drive=False):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.hooks = []
        self.edge_drive = edge_drive
        self.ready_now = False
        self.ret_now = 0
        self.ret_before = 0

        # segment views: random read bits, write fields set by updates
        self.read_bits = [rng.getrandbits(bits) & ~mask(wr) for bits, wr in SEG_BITS]
        self.fields = [0] * NUM_SEGS
        self.flags = {"source": 0, "keep": 0, "pending": 0, "credit_wait": 0, "lbist_busy": 0}
        self.effects = []
        self.effect_delay = (1, UPD_GAP)

        # update bus and TAP crossing
        self.pulses = []
        self.tap_now = None
        self.tap_data = 0
        self.tap_arrivals = []
        self.tap_last = None

        # head of PKT_IN
        self.head_words = []
        self.ready_prob = 1.0
        self.cut_now = False
        self.cuts = 0

        # returned words
        self.ret_words = deque()
        self.ret_keep = True
        self.ret_prob = 1.0
        self.kept = []

        # AXI beats seen at the port
        self.r_beats = []
        self.b_beats = []
        self.w_beats = []
        self.aw_cycles = []
        self.ar_cycles = []

        self.drive_idle()

    def view(self, seg):
        value = self.read_bits[seg] | self.fields[seg]
        if seg == SEG_HOST:
            value &= ~(1 << HOST_SOURCE_ACTIVE | 1 << HOST_KEEP_ACTIVE | 1 << HOST_PENDING | 1 << HOST_CREDIT_WAIT)
            value |= (self.flags["source"] << HOST_SOURCE_ACTIVE | self.flags["keep"] << HOST_KEEP_ACTIVE |
                      self.flags["pending"] << HOST_PENDING | self.flags["credit_wait"] << HOST_CREDIT_WAIT)
        if seg == SEG_LBIST:
            value = value & ~(1 << LB_BUSY) | self.flags["lbist_busy"] << LB_BUSY
        return value

    def drive_idle(self):
        dut = self.dut
        dut.tap_wr_valid.value = 0
        dut.tap_wr_data.value = self.tap_data
        dut.pk_in_ready.value = 0
        dut.pk_cut.value = 0
        dut.pk_keep.value = 0
        dut.pk_ret_valid.value = 0
        dut.pk_ret_data.value = 0
        self.drive_views()

    def drive_views(self):
        for seg in range(NUM_SEGS):
            getattr(self.dut, VIEW_PORTS[seg]).value = self.view(seg)

    def reset_units(self):
        """What rst_n does to the units behind the port: write fields back to zero, nothing pending."""
        self.fields = [0] * NUM_SEGS
        self.effects = []
        self.tap_now = None

    async def run(self):
        dut = self.dut
        while True:
            await FallingEdge(dut.clk)
            self.cycle += 1
            cycle = self.cycle
            core_up = int(dut.rst_n.value) == 1

            # sample
            upd_valid = int(dut.upd_valid.value)
            if upd_valid and core_up:
                seg = upd_valid.bit_length() - 1
                assert upd_valid == 1 << seg, f"update bus not one-hot: {upd_valid:#x}"
                data = int(dut.upd_data.value) & mask(SEG_BITS[seg][1])
                self.pulses.append((cycle, seg, data))
                low, high = self.effect_delay
                self.effects.append((cycle + self.rng.randint(low, high), seg, data))
            if int(dut.axi_awvalid.value) and int(dut.axi_awready.value):
                self.aw_cycles.append(cycle)
            if int(dut.axi_arvalid.value) and int(dut.axi_arready.value):
                self.ar_cycles.append(cycle)
            if int(dut.axi_wvalid.value) and int(dut.axi_wready.value):
                self.w_beats.append((cycle, int(dut.axi_wdata.value), int(dut.axi_wstrb.value)))
            if int(dut.axi_bvalid.value) and int(dut.axi_bready.value):
                self.b_beats.append((cycle, int(dut.axi_bid.value), int(dut.axi_bresp.value)))
            if int(dut.axi_rvalid.value) and int(dut.axi_rready.value):
                self.r_beats.append((cycle, int(dut.axi_rid.value), int(dut.axi_rdata.value),
                                     int(dut.axi_rresp.value), int(dut.axi_rlast.value)))
            in_valid = int(dut.pk_in_valid.value)
            in_data = int(dut.pk_in_data.value)
            out_free = int(dut.pk_out_free.value)

            # a hook may add hooks, which start in the next cycle
            current, self.hooks = self.hooks, []
            self.hooks = [hook for hook in current if not hook(self)] + self.hooks

            # units show an update's effect within UPD_GAP cycles of its pulse
            for effect in [e for e in self.effects if e[0] <= cycle]:
                self.effects.remove(effect)
                self.fields[effect[1]] = effect[2]

            if self.edge_drive:
                await self.drive_at_edge(core_up, in_valid, in_data, out_free)
                continue
            self.drive_views()

            # head of PKT_IN, and its cut
            ready = core_up and self.rng.random() < self.ready_prob
            dut.pk_in_ready.value = int(ready)
            if ready and in_valid:
                self.head_words.append(in_data)
            dut.pk_cut.value = int(self.cut_now)
            self.cuts += int(self.cut_now)
            self.cut_now = False

            # TAP crossing: a one-cycle pulse, data held until the next one
            if self.tap_now is not None and core_up:
                self.drive_tap(cycle, *self.tap_now)
            else:
                dut.tap_wr_valid.value = 0
            self.tap_now = None

            # returned words, within the head's credit while kept
            dut.pk_keep.value = int(self.ret_keep)
            send = core_up and self.ret_words and self.rng.random() < self.ret_prob
            if send and self.ret_keep and out_free == 0:
                send = False
            if send:
                word = self.ret_words.popleft()
                dut.pk_ret_valid.value = 1
                dut.pk_ret_data.value = word
                if self.ret_keep:
                    self.kept.append(word)
            else:
                dut.pk_ret_valid.value = 0
                dut.pk_ret_data.value = self.rng.getrandbits(32)

    async def drive_at_edge(self, core_up, in_valid, in_data, out_free):
        """The head, the tail and the views as flops: take with the ready of this cycle, drive the next."""
        dut = self.dut
        if self.ready_now and in_valid and core_up:
            self.head_words.append(in_data)
        ready = core_up and self.rng.random() < self.ready_prob

        # pk_out_free can lag the words written by a cycle, so the last two sent are counted as well
        send = bool(core_up and self.ret_words and self.rng.random() < self.ret_prob)
        if send and self.ret_keep and out_free <= self.ret_now + self.ret_before:
            send = False
        word = self.rng.getrandbits(32)
        if send:
            word = self.ret_words.popleft()
            if self.ret_keep:
                self.kept.append(word)
        cut_now = self.cut_now
        self.cuts += int(cut_now)
        self.cut_now = False
        tap = self.tap_now if core_up else None
        self.tap_now = None

        await RisingEdge(dut.clk)
        self.drive_views()
        dut.pk_in_ready.value = int(ready)
        self.ready_now = ready
        dut.pk_keep.value = int(self.ret_keep)
        dut.pk_ret_valid.value = int(send)
        dut.pk_ret_data.value = word
        self.ret_before, self.ret_now = self.ret_now, int(send)
        dut.pk_cut.value = int(cut_now)
        if tap is not None:
            self.drive_tap(self.cycle, *tap)
        else:
            dut.tap_wr_valid.value = 0

    def drive_tap(self, cycle, seg, data):
        assert self.tap_last is None or cycle - self.tap_last >= TAP_PACE, \
            f"TAP update at {cycle}, {cycle - self.tap_last} cycles after the last, faster than the crossing"
        self.tap_last = cycle
        self.tap_data = data
        self.dut.tap_wr_data.value = data
        self.dut.tap_wr_valid.value = 1 << seg
        self.tap_arrivals.append((cycle, seg, data & mask(SEG_BITS[seg][1])))

    async def tap_pace(self):
        """Wait until the crossing can deliver its next TAP update."""
        await self.wait_for(lambda: self.tap_now is None and
                            (self.tap_last is None or self.cycle >= self.tap_last + TAP_PACE))

    async def cycles(self, count):
        for _ in range(count):
            await FallingEdge(self.dut.clk)

    async def wait_for(self, condition, limit=5000):
        for _ in range(limit):
            if condition():
                return
            await FallingEdge(self.dut.clk)
        raise AssertionError("timed out")


class Port:
    """Word-level accesses through the cocotbext-axi master."""

    def __init__(self, dut, env):
        self.dut = dut
        self.env = env
        self.master = AxiMaster(AxiBus.from_prefix(dut, "axi"), dut.clk, dut.axi_rst_n, reset_active_level=False)
        self.master.write_if.log.setLevel(logging.WARNING)
        self.master.read_if.log.setLevel(logging.WARNING)

    async def write(self, address, words, burst=INCR, awid=0):
        resp = await self.master.write(address, words_to_bytes(words), awid=awid, burst=burst)
        return int(resp.resp)

    async def write_bytes(self, address, data, burst=INCR, awid=0, size=None):
        resp = await self.master.write(address, bytes(data), awid=awid, burst=burst, size=size)
        return int(resp.resp)

    async def read(self, address, count, burst=INCR, arid=0, size=None):
        """Return the read beats of one access as (data, resp) pairs."""
        start = len(self.env.r_beats)
        length = 4 * count if size is None else count * (1 << size)
        await self.master.read(address, length, arid=arid, burst=burst, size=size)
        await FallingEdge(self.dut.clk)
        beats = [b for b in self.env.r_beats[start:] if b[1] == arid]
        return [(data, resp) for _, _, data, resp, _ in beats]

    async def read_unaligned(self, address):
        """One beat at an address with bits 1:0 set."""
        start = len(self.env.r_beats)
        await self.master.read(address, 1)
        await FallingEdge(self.dut.clk)
        ((_, _, data, resp, _),) = self.env.r_beats[start:]
        return data, resp

    async def read_word(self, address):
        ((data, resp),) = await self.read(address, 1)
        assert resp == OKAY, f"read {address:#05x}: SLVERR"
        return data

    async def status(self):
        return await self.read_word(STATUS)

    async def update(self, seg, expect=OKAY):
        resp = await self.write(UPDATE, [seg])
        assert resp == expect, f"UPDATE {seg}: response {resp}"


async def start(dut, seed=1, raw=False):
    """Reset and start the units around the port. With raw set, the port is driven by a RawMaster, which
    is returned in place of the cocotbext-axi master, and the units drive their outputs at clock edges."""
    rng = random.Random(seed)
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
    dut.rst_n.value = 0
    dut.axi_rst_n.value = 0
    dut.axi_en.value = 1
    env = Env(dut, rng, edge_drive=raw)
    if raw:
        port = RawMaster(dut, env, random.Random(seed + 1000))
        cocotb.start_soon(port.run())
    else:
        port = Port(dut, env)
    cocotb.start_soon(env.run())
    await env.cycles(4)
    dut.rst_n.value = 1
    dut.axi_rst_n.value = 1
    await env.cycles(4)
    return env, port, rng


def expect_beats(beats, expected, what):
    assert len(beats) == len(expected), f"{what}: {len(beats)} beats, expected {len(expected)}"
    for index, (got, want) in enumerate(zip(beats, expected)):
        assert got == want, f"{what} beat {index}: got ({got[0]:#010x}, {got[1]}), expected ({want[0]:#010x}, {want[1]})"


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_registers(dut):
    """ID, STATUS, IN_TAKEN, image strobes and every segment view word."""
    env, port, rng = await start(dut, seed=2)

    assert await port.read_word(ID) == IDCODE
    assert await port.read_word(IN_TAKEN) == 0
    names = ["source", "keep", "pending", "lbist_busy", "credit_wait"]
    for bit in range(len(names)):
        for value in (1 << bit, mask(len(names)) ^ 1 << bit):
            flags = [value >> k & 1 for k in range(len(names))]
            env.flags.update(zip(names, flags))
            await env.cycles(2)
            assert await port.status() == status_word(0, 0, *flags), names[bit]

    # image after reset, whole words, then single bytes and byte pairs
    image = [0, 0, 0, 0]
    assert [d for d, _ in await port.read(IMAGE, 4)] == image
    image = [rng.getrandbits(32) for _ in range(4)]
    assert await port.write(IMAGE, image) == OKAY
    for _ in range(40):
        offset = rng.randrange(16)
        length = rng.randint(1, min(4 - offset % 4, 16 - offset))
        data = bytes(rng.getrandbits(8) for _ in range(length))
        assert await port.write_bytes(IMAGE + offset, data) == OKAY
        for k, byte in enumerate(data):
            word, lane = divmod(offset + k, 4)
            image[word] = image[word] & ~(0xFF << 8 * lane) | byte << 8 * lane
        assert [d for d, _ in await port.read(IMAGE, 4)] == image

    # a FIXED burst writes one word again and again, the last beat staying
    assert await port.write(IMAGE + 8, [1, 2, 3], burst=FIXED) == OKAY
    image[2] = 3
    assert [d for d, _ in await port.read(IMAGE, 4)] == image
    assert [d for d, _ in await port.read(IMAGE + 4, 3, burst=FIXED)] == [image[1]] * 3

    # segment views, word by word and as one INCR burst per segment
    for seg, (bits, _) in enumerate(SEG_BITS):
        value = env.view(seg)
        expected = [((value >> 32 * i) & mask(32), OKAY) for i in range(8)]
        assert all(i * 32 < bits or data == 0 for i, (data, _) in enumerate(expected))
        expect_beats(await port.read(view_address(seg, 0), 8), expected, f"segment {seg} view")
        for i in rng.sample(range(8), 3):
            assert await port.read_word(view_address(seg, i)) == expected[i][0]

    # address bits 1:0 are ignored
    assert await port.read_unaligned(ID + 3) == (IDCODE, OKAY)
    assert await port.read_unaligned(view_address(6, 5) + 2) == ((env.view(6) >> 160) & mask(32), OKAY)
    assert await port.write_bytes(IMAGE + 13, [0xA5]) == OKAY
    image[3] = image[3] & ~0xFF00 | 0xA500
    assert [d for d, _ in await port.read(IMAGE, 4)] == image


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_register_errors(dut):
    """Every register SLVERR case has no effect, and a failing read returns zero."""
    env, port, rng = await start(dut, seed=3)
    image = [rng.getrandbits(32) for _ in range(4)]
    assert await port.write(IMAGE, image) == OKAY

    async def image_unchanged():
        assert [d for d, _ in await port.read(IMAGE, 4)] == image

    # writes to read-only registers and unlisted offsets
    for address in (ID, STATUS, IN_TAKEN, 0x00C, 0x024, 0x0FC, view_address(0, 0), view_address(6, 7), 0x1E0,
                    0x7FC):
        assert await port.write(address, [rng.getrandbits(32)]) == SLVERR, f"write {address:#05x}"
    await image_unchanged()

    # reads of UPDATE, PKT_IN and unlisted offsets
    for address in (UPDATE, PKT_IN, PKT_IN_LAST, 0x00C, 0x024, 0x0FC, 0x1E0, 0x7FC):
        expect_beats(await port.read(address, 1), [(0, SLVERR)], f"read {address:#05x}")

    # UPDATE with partial strobes or a segment above 6, and a write burst starting in PKT_OUT
    count = len(env.pulses)
    assert await port.write_bytes(UPDATE, [2, 0]) == SLVERR
    assert await port.write_bytes(UPDATE + 1, [0, 0, 0]) == SLVERR
    assert await port.write(UPDATE, [7]) == SLVERR
    assert await port.write(PKT_OUT, [1, 2, 3]) == SLVERR
    assert await port.write(0xFFC, [1]) == SLVERR
    await env.cycles(8)
    assert len(env.pulses) == count, "a failing UPDATE sent an update"

    # WRAP bursts and bursts of 2-byte beats fail on every beat
    assert await port.write(IMAGE, [5, 6, 7, 8], burst=WRAP) == SLVERR
    assert await port.write_bytes(IMAGE, [9, 9, 9, 9], size=1) == SLVERR
    await image_unchanged()
    expect_beats(await port.read(IMAGE, 4, burst=WRAP), [(0, SLVERR)] * 4, "WRAP read")
    expect_beats(await port.read(ID, 2, size=1), [(0, SLVERR)] * 2, "2-byte read")

    # A register burst: each beat fails or succeeds alone, B is SLVERR if any failed.
    new = [rng.getrandbits(32) for _ in range(4)]
    assert await port.write(0x00C, [0xDEAD] + new) == SLVERR
    image = new
    await image_unchanged()
    expected = [(image[3], OKAY), (0, SLVERR), (0, SLVERR)]
    expect_beats(await port.read(IMAGE + 12, 3), expected, "read over the end of the image")
    expected = [(0, OKAY), (0, OKAY), (0, SLVERR), (0, SLVERR)]
    expect_beats(await port.read(view_address(6, 6), 4), expected, "read past the last segment")

    # a register burst that runs into PKT_IN or PKT_OUT fails there
    expect_beats(await port.read(0x7F8, 3), [(0, SLVERR)] * 3, "read into PKT_IN")
    expect_beats(await port.read(0xBF8, 3), [(0, SLVERR)] * 3, "read from PKT_IN into PKT_OUT")
    assert await port.write(0x7FC, [1, 2]) == SLVERR

    # axi_en low: every access fails, reads zero, changes nothing; one read high again
    dut.axi_en.value = 0
    await env.cycles(3)
    assert await port.write(IMAGE, [1, 2, 3, 4]) == SLVERR
    expect_beats(await port.read(ID, 2), [(0, SLVERR)] * 2, "read with axi_en low")
    assert await port.write(UPDATE, [0]) == SLVERR
    dut.axi_en.value = 1
    await env.cycles(3)
    await image_unchanged()
    await env.cycles(8)
    assert len(env.pulses) == count, "an access with axi_en low sent an update"

    # a burst accepted with axi_en high completes normally when it falls
    port.master.write_if.w_channel.set_pause_generator(iter(lambda: rng.random() < 0.8, None))
    addresses = len(env.aw_cycles)
    write = cocotb.start_soon(port.write(IMAGE, image))
    await env.wait_for(lambda: len(env.aw_cycles) > addresses)
    dut.axi_en.value = 0
    assert await write == OKAY
    port.master.write_if.w_channel.clear_pause_generator()
    port.master.write_if.w_channel.pause = False
    dut.axi_en.value = 1
    await env.cycles(3)
    await image_unchanged()

    # IDs are returned
    for ident in rng.sample(range(16), 4):
        first = len(env.b_beats)
        assert await port.write(IMAGE, image, awid=ident) == OKAY
        assert [b[1] for b in env.b_beats[first:]] == [ident]
        ((data, resp),) = await port.read(ID, 1, arid=ident)
        assert (data, resp) == (IDCODE, OKAY)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_update_writes(dut):
    """UPDATE sends the image's low write bits, answers UPD_GAP cycles after its pulse, and a read after
    the response sees the update."""
    env, port, rng = await start(dut, seed=4)
    env.effect_delay = (UPD_GAP, UPD_GAP)

    for seg in list(range(NUM_SEGS)) * 2:
        image = [rng.getrandbits(32) for _ in range(4)]
        assert await port.write(IMAGE, image) == OKAY
        value = sum(w << 32 * i for i, w in enumerate(image))
        count = len(env.pulses)
        first = len(env.b_beats)
        await port.update(seg)
        assert len(env.pulses) == count + 1, "one update per UPDATE"
        pulse_cycle, pulse_seg, data = env.pulses[-1]
        assert (pulse_seg, data) == (seg, value & mask(SEG_BITS[seg][1]))
        b_cycle = env.b_beats[first][0]
        assert b_cycle >= pulse_cycle + UPD_GAP, f"B at {b_cycle}, pulse at {pulse_cycle}"
        # the read right after the response sees the effect
        low = mask(min(32, SEG_BITS[seg][1]))
        word = await port.read_word(view_address(seg, 0))
        assert word & low == value & low
        # the image is not changed
        assert [d for d, _ in await port.read(IMAGE, 4)] == image

    # a read whose address handshake comes in the cycle of the B handshake sees the update
    for seg in range(NUM_SEGS):
        value = rng.getrandbits(128)
        assert await port.write(IMAGE, [(value >> 32 * i) & mask(32) for i in range(4)]) == OKAY
        low = mask(min(32, SEG_BITS[seg][1]))
        count = len(env.pulses)
        reads = []

        def read_at_response(e):
            if len(e.pulses) > count and e.cycle == e.pulses[count][0] + UPD_GAP - 1:
                reads.append(cocotb.start_soon(port.read(view_address(seg, 0), 1, arid=seg)))
                return True
            return False

        env.hooks.append(read_at_response)
        first = len(env.b_beats)
        await port.update(seg)
        ((data, resp),) = await reads[0]
        assert env.ar_cycles[-1] == env.b_beats[first][0], "the read was meant to meet the B handshake"
        assert resp == OKAY and data & low == value & low


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_update_response_delay(dut):
    """BVALID rises exactly UPD_GAP cycles after the pulse; a FIXED burst of UPDATE beats gives one
    update per beat, UPD_GAP apart."""
    env, port, rng = await start(dut, seed=5)
    for seg in range(NUM_SEGS):
        count = len(env.pulses)
        rises = []

        def watch(e):
            if int(e.dut.axi_bvalid.value) and not rises:
                rises.append(e.cycle)
            return bool(rises)

        env.hooks.append(watch)
        await port.update(seg)
        pulse_cycle = env.pulses[count][0]
        assert rises == [pulse_cycle + UPD_GAP], f"BVALID at {rises}, pulse at {pulse_cycle}"

    image = [rng.getrandbits(32) for _ in range(4)]
    assert await port.write(IMAGE, image) == OKAY
    count = len(env.pulses)
    assert await port.write(UPDATE, [3, 5, 3, 0], burst=FIXED) == OKAY
    pulses = env.pulses[count:]
    assert [p[1] for p in pulses] == [3, 5, 3, 0]
    value = sum(w << 32 * i for i, w in enumerate(image))
    assert all(p[2] == value & mask(SEG_BITS[p[1]][1]) for p in pulses)
    assert all(b[0] - a[0] >= UPD_GAP for a, b in zip(pulses, pulses[1:]))

    # A bad beat among the UPDATE beats fails alone.
    count = len(env.pulses)
    assert await port.write(UPDATE, [1, 7, 2], burst=FIXED) == SLVERR
    assert [p[1] for p in env.pulses[count:]] == [1, 2]


def tap_in_gap(count, update, offset=0):
    """A hook that sends a TAP update offset cycles after the first pulse past count, inside its gap."""

    def hook(e):
        if len(e.pulses) > count and e.cycle == e.pulses[count][0] + offset:
            e.tap_now = update
            return True
        return False

    return hook


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_tap_merge(dut):
    """TAP updates on the bus: straight through when it is free, through the slot inside the gap and
    ahead of a waiting UPDATE, and first on a tie."""
    env, port, rng = await start(dut, seed=6)

    # a lone TAP update goes out in the next cycle
    for seg in range(NUM_SEGS):
        await env.tap_pace()
        data = rng.getrandbits(114)
        env.tap_now = (seg, data)
        await env.cycles(UPD_GAP + 2)
        arrival = env.tap_arrivals[-1]
        assert env.pulses[-1] == (arrival[0] + 1, seg, data & mask(SEG_BITS[seg][1]))

    # A TAP update inside the gap of an UPDATE pulse waits and goes when the gap ends.
    image = [rng.getrandbits(32) for _ in range(4)]
    assert await port.write(IMAGE, image) == OKAY
    value = sum(w << 32 * i for i, w in enumerate(image))
    for offset in range(UPD_GAP):
        await env.tap_pace()
        count = len(env.pulses)
        seg = rng.randrange(NUM_SEGS)
        tap_seg, tap_data = rng.randrange(NUM_SEGS), rng.getrandbits(114)
        env.hooks.append(tap_in_gap(count, (tap_seg, tap_data), offset))
        await port.update(seg)
        await env.cycles(UPD_GAP + 2)
        pulse_cycle = env.pulses[count][0]
        arrival = env.tap_arrivals[-1]
        assert arrival[0] == pulse_cycle + offset
        expected = [(pulse_cycle, seg, value & mask(SEG_BITS[seg][1])),
                    (max(arrival[0] + 1, pulse_cycle + UPD_GAP), tap_seg, tap_data & mask(SEG_BITS[tap_seg][1]))]
        assert env.pulses[count:] == expected, f"TAP update {offset} cycles after the pulse"

    # A TAP update inside the gap after an UPDATE pulse goes ahead of the next UPDATE beat.
    await env.tap_pace()
    count = len(env.pulses)
    tap_data = rng.getrandbits(114)
    env.hooks.append(tap_in_gap(count, (6, tap_data)))
    assert await port.write(UPDATE, [3, 1], burst=FIXED) == OKAY
    pulses = env.pulses[count:]
    assert [p[1] for p in pulses] == [3, 6, 1]
    assert pulses[1][2] == tap_data & mask(SEG_BITS[6][1])
    assert pulses[2][2] == value & mask(SEG_BITS[1][1])
    assert pulses[1][0] == pulses[0][0] + UPD_GAP and pulses[2][0] == pulses[1][0] + UPD_GAP

    # A TAP update arriving in the cycle the UPDATE becomes ready goes first. The UPDATE beat sits in the
    # W register for the cycle after its handshake and reaches the UPDATE logic on the edge after that.
    await env.tap_pace()
    count = len(env.pulses)
    w_count = len(env.w_beats)
    tap_data = rng.getrandbits(114)

    def tap_on_ready(e):
        if len(e.w_beats) > w_count:
            if e.cycle == e.w_beats[w_count][0] + 2:
                e.tap_now = (5, tap_data)
                return True
        return False

    env.hooks.append(tap_on_ready)
    assert await port.write(UPDATE, [5]) == OKAY
    pulses = env.pulses[count:]
    tap_cycle = env.tap_arrivals[-1][0]
    assert [(p[0], p[1]) for p in pulses] == [(tap_cycle + 1, 5), (tap_cycle + 1 + UPD_GAP, 5)]
    assert pulses[0][2] == tap_data & mask(SEG_BITS[5][1])
    assert pulses[1][2] == value & mask(SEG_BITS[5][1]), "the UPDATE's values must be the ones that stay"

    # Random TAP traffic at the crossing's pace meets UPDATE writes and FIXED UPDATE bursts, which keep
    # the bus busy with a pulse every UPD_GAP cycles.
    await env.tap_pace()
    count = len(env.pulses)
    taps = len(env.tap_arrivals)
    sent = []

    async def tap_traffic():
        for _ in range(12):
            await env.tap_pace()
            await env.cycles(rng.randint(0, 3 * UPD_GAP))
            env.tap_now = (rng.randrange(NUM_SEGS), rng.getrandbits(114))

    traffic = cocotb.start_soon(tap_traffic())
    while not traffic.done():
        segs = [rng.randrange(NUM_SEGS) for _ in range(rng.choice([1, rng.randint(2, 16)]))]
        if len(segs) == 1:
            await port.update(segs[0])
        else:
            assert await port.write(UPDATE, segs, burst=FIXED) == OKAY
        sent += segs
    await env.cycles(10)
    pulses = env.pulses[count:]
    arrivals = env.tap_arrivals[taps:]
    assert len(arrivals) == 12
    assert all(b[0] - a[0] >= UPD_GAP for a, b in zip(pulses, pulses[1:]))
    assert len(pulses) == len(sent) + len(arrivals)
    # every TAP update goes in the next cycle, or first when the gap of the pulse before it ends
    tap_pulses = []
    waited = 0
    for cycle, seg, data in arrivals:
        last = max(p[0] for p in env.pulses if p[0] <= cycle)
        due = max(cycle + 1, last + UPD_GAP)
        waited += int(due > cycle + 1)
        match = [p for p in pulses if p == (due, seg, data)]
        assert match, f"TAP update to segment {seg} at {cycle} not sent at {due}"
        tap_pulses.append(match[0])
    assert waited, "no TAP update arrived inside a gap"
    axi_pulses = [p for p in pulses if p not in tap_pulses]
    assert [p[1] for p in axi_pulses] == sent
    assert all(p[2] == value & mask(SEG_BITS[p[1]][1]) for p in axi_pulses)


async def source_to_axi(env):
    env.flags["source"] = 1
    await env.cycles(2)


def cut(env, lbist=False):
    """A cut from the head's quiet point, with the change that causes it seen from the next cycle."""

    def hook(e):
        e.cut_now = True
        e.hooks.append(after)
        return True

    def after(e):
        if lbist:
            e.flags["lbist_busy"] = 1
        else:
            e.flags["source"] = 0
        return True

    env.hooks.append(hook)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_pkt_in_flow(dut):
    """PKT_IN words reach the head in order under a random ready pattern, IN_TAKEN counts them and
    STATUS shows the free words."""
    env, port, rng = await start(dut, seed=7)
    await source_to_axi(env)
    stream = []

    for ready_prob in (1.0, 0.6, 0.15):
        env.ready_prob = ready_prob
        for _ in range(20):
            words = [rng.getrandbits(32) for _ in range(rng.randint(1, 24))]
            burst = rng.choice([INCR, FIXED])
            address = PKT_IN + 4 * rng.randrange(256 - len(words)) if burst == INCR else rng.randrange(PKT_IN, PKT_OUT, 4)
            assert await port.write(address, words, burst=burst) == OKAY
            stream += words
        await env.wait_for(lambda: len(env.head_words) == len(stream))
        assert env.head_words == stream
        assert await port.read_word(IN_TAKEN) == len(stream) % 65536

    # with the head stalled the queue fills and STATUS shows it
    env.ready_prob = 0.0
    words = [rng.getrandbits(32) for _ in range(3)]
    assert await port.write(PKT_IN, words) == OKAY
    stream += words
    assert await port.status() & 0xFF == IN_DEPTH - 3
    beats = len(env.w_beats)
    write = cocotb.start_soon(port.write(PKT_IN, [rng.getrandbits(32) for _ in range(6)]))
    await env.cycles(30)
    assert not write.done(), "WREADY must stay low while PKT_IN is full"
    assert len(env.w_beats) - beats == 2, "one beat fills PKT_IN and one more waits in the W register"
    assert await port.status() & 0xFF == 0
    env.ready_prob = 1.0
    assert await write == OKAY
    await env.wait_for(lambda: len(env.head_words) == len(stream) + 6)
    assert env.head_words[:len(stream)] == stream
    assert await port.status() & 0xFF == IN_DEPTH

    # a full 256-beat burst
    env.ready_prob = 0.9
    before = len(env.head_words)
    words = [rng.getrandbits(32) for _ in range(256)]
    assert await port.write(PKT_IN, words) == OKAY
    await env.wait_for(lambda: len(env.head_words) == before + 256)
    assert env.head_words[before:] == words
    assert await port.read_word(IN_TAKEN) == len(env.head_words) % 65536


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_pkt_in_refused(dut):
    """A PKT_IN burst is refused whole at its address: SOURCE 0, LBIST busy, WRAP, 2-byte beats, past
    0xBFC, axi_en low."""
    env, port, rng = await start(dut, seed=8)

    async def refused(address, words, **kwargs):
        first = len(env.w_beats)
        if "size" in kwargs:
            resp = await port.write_bytes(address, words_to_bytes(words), **kwargs)
        else:
            resp = await port.write(address, words, **kwargs)
        assert resp == SLVERR
        assert len(env.w_beats) > first, "the beats are taken"
        await env.cycles(4)
        assert env.head_words == []
        assert await port.status() & 0xFF == IN_DEPTH

    await refused(PKT_IN, [1, 2, 3])
    await source_to_axi(env)
    env.flags["lbist_busy"] = 1
    await env.cycles(2)
    await refused(PKT_IN, [1, 2, 3])
    env.flags["lbist_busy"] = 0
    await env.cycles(2)
    await refused(PKT_IN, [1, 2, 3, 4], burst=WRAP)
    await refused(PKT_IN, [1, 2], size=1)
    await refused(PKT_IN_LAST - 8, [1, 2, 3, 4])
    await refused(0xB00, [0] * 65)
    dut.axi_en.value = 0
    await env.cycles(3)
    assert await port.write(PKT_IN, [1, 2, 3]) == SLVERR
    dut.axi_en.value = 1
    await env.cycles(3)
    assert env.head_words == []
    assert await port.status() & 0xFF == IN_DEPTH

    # a cut in the cycle of the address handshake refuses the burst
    def cut_at_address(e):
        if int(e.dut.axi_awvalid.value) and int(e.dut.axi_awready.value):
            e.cut_now = True
            e.hooks.append(lambda e2: e2.flags.update(source=0) or True)
            return True
        return False

    env.hooks.append(cut_at_address)
    assert await port.write(PKT_IN, [1, 2, 3]) == SLVERR
    await env.cycles(4)
    assert env.head_words == [] and await port.status() & 0xFF == IN_DEPTH
    await source_to_axi(env)

    # the largest INCR burst that ends at 0xBFC is taken, and a FIXED one anywhere
    assert await port.write(PKT_IN_LAST - 12, [1, 2, 3, 4]) == OKAY
    assert await port.write(PKT_IN_LAST, [5, 6, 7], burst=FIXED) == OKAY
    await env.wait_for(lambda: len(env.head_words) == 7)
    assert env.head_words == [1, 2, 3, 4, 5, 6, 7]


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_pkt_in_cut(dut):
    """Cuts by a source change, by an LBIST grant and by partial strobes, each followed by the resend
    from IN_TAKEN, lose no word and take none twice."""
    env, port, rng = await start(dut, seed=9)
    await source_to_axi(env)
    stream = [rng.getrandbits(32) for _ in range(2000)]
    sent = 0
    kinds = {"none": 0, "source": 0, "lbist": 0, "strobe": 0, "first": 0, "idle": 0}
    slverr = 0

    while sent < len(stream):
        env.ready_prob = rng.choice([1.0, 0.5, 0.2])
        count = min(rng.randint(1, 64), len(stream) - sent)
        words = stream[sent:sent + count]
        kind = rng.choice(list(kinds))
        kinds[kind] += 1
        cuts = env.cuts

        if kind == "idle":
            # a cut with no burst in progress empties the queue
            env.ready_prob = 0.0
            await env.cycles(2)
            words = words[:IN_DEPTH]
            assert await port.write(PKT_IN, words) == OKAY
            assert await port.status() & 0xFF == IN_DEPTH - len(words)
            cut(env)
            await env.cycles(3)
            assert await port.status() & 0xFF == IN_DEPTH
        else:
            if kind in ("source", "lbist"):
                delay = rng.randint(1, 40)

                def schedule(e, left=[delay], lbist=(kind == "lbist")):
                    left[0] -= 1
                    if left[0] == 0:
                        cut(e, lbist)
                        return True
                    return False

                env.hooks.append(schedule)
            data = words_to_bytes(words)
            if kind == "strobe":
                resp = await port.write_bytes(PKT_IN, data[:-1])
            elif kind == "first":
                resp = await port.write_bytes(PKT_IN + 1, data[1:])
            else:
                resp = await port.write(PKT_IN, words)
            await env.cycles(45)
            if kind in ("strobe", "first"):
                assert resp == SLVERR
            if kind == "none":
                assert resp == OKAY
            if kind == "none":
                await env.wait_for(lambda: len(env.head_words) == sent + count)
        slverr += int(resp == SLVERR) if kind != "idle" else 0

        # software resends from the first word that the head did not take
        if env.cuts > cuts:
            assert env.flags["source"] == 0 or env.flags["lbist_busy"] == 1
        env.flags.update(source=1, lbist_busy=0)
        env.ready_prob = 1.0
        await env.cycles(2)
        taken = await port.read_word(IN_TAKEN)
        assert taken == len(env.head_words), "IN_TAKEN"
        assert env.head_words == stream[:taken], "a word lost or taken twice"
        sent = taken

    assert env.head_words == stream
    assert all(kinds.values()) and slverr, (kinds, slverr)


def set_r_stalls(port, generator):
    channel = port.master.read_if.r_channel
    if generator is None:
        channel.clear_pause_generator()
        channel.pause = False
    else:
        channel.set_pause_generator(generator)


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_pkt_out(dut):
    """Kept words come back in order through PKT_OUT under random read stalls, an empty queue answers
    SLVERR with zero, and STATUS counts the words held."""
    env, port, rng = await start(dut, seed=10)
    depth = int(dut.pk_out_free.value)

    # empty
    expect_beats(await port.read(PKT_OUT, 2), [(0, SLVERR)] * 2, "empty PKT_OUT")

    # fill to full, then read it back in one FIXED burst while more words come
    words = [rng.getrandbits(32) for _ in range(depth + 5)]
    env.ret_words.extend(words)
    await env.wait_for(lambda: len(env.kept) == depth)
    await env.cycles(3)
    assert len(env.kept) == depth and int(dut.pk_out_free.value) == 0
    assert (await port.status() >> 8) & 0x1FF == depth
    beats = await port.read(0xFFC, depth + 1, burst=FIXED)
    await env.wait_for(lambda: not env.ret_words)
    got = [d for d, r in beats if r == OKAY]
    assert got == words[:len(got)] and len(got) >= depth
    await env.cycles(5)
    got += [d for d, r in await port.read(PKT_OUT, 8) if r == OKAY]
    assert got == words

    # returned words that are not kept stay out
    env.ret_keep = False
    env.ret_words.extend(rng.getrandbits(32) for _ in range(10))
    await env.wait_for(lambda: not env.ret_words)
    await env.cycles(2)
    expect_beats(await port.read(PKT_OUT, 1), [(0, SLVERR)], "nothing kept")
    env.ret_keep = True

    # random traffic, with R stalls, against the kept words
    set_r_stalls(port, iter(lambda: rng.random() < 0.3, None))
    base = len(env.kept)
    reads = []
    env.ret_prob = 0.5
    for _ in range(60):
        env.ret_words.extend(rng.getrandbits(32) for _ in range(rng.randint(0, 12)))
        count = rng.randint(1, 16)
        burst = rng.choice([INCR, FIXED])
        if burst == INCR:
            address = PKT_OUT + 4 * rng.randrange(256 - count)
        else:
            address = rng.randrange(PKT_OUT, 0x1000, 4)
        beats = await port.read(address, count, burst=burst)
        assert len(beats) == count
        assert all(d == 0 for d, r in beats if r == SLVERR)
        reads += [d for d, r in beats if r == OKAY]
    set_r_stalls(port, None)
    while True:
        drained = not env.ret_words
        beats = await port.read(PKT_OUT, 8)
        reads += [d for d, r in beats if r == OKAY]
        if drained and beats[-1][1] == SLVERR:
            break
    assert reads == env.kept[base:]
    assert (await port.status() >> 8) & 0x1FF == 0
    assert int(dut.pk_out_free.value) == depth


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_pkt_in_with_pkt_out(dut):
    """PKT_IN and PKT_OUT bursts at the same time are independent."""
    env, port, rng = await start(dut, seed=11)
    await source_to_axi(env)
    env.ready_prob = 0.7
    env.ret_prob = 0.6
    stream = [rng.getrandbits(32) for _ in range(300)]
    returned = [rng.getrandbits(32) for _ in range(300)]
    env.ret_words.extend(returned)
    reads = []

    async def writer():
        for k in range(0, len(stream), 30):
            assert await port.write(PKT_IN, stream[k:k + 30], awid=1) == OKAY

    async def reader():
        while len(reads) < len(returned):
            beats = await port.read(PKT_OUT, rng.randint(1, 16), arid=2)
            reads.extend(d for d, r in beats if r == OKAY)

    w = cocotb.start_soon(writer())
    r = cocotb.start_soon(reader())
    await w
    await r
    await env.wait_for(lambda: len(env.head_words) == len(stream))
    assert env.head_words == stream
    assert reads == returned


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_core_reset(dut):
    """rst_n alone: bursts in flight finish with SLVERR, queues, IN_TAKEN, image and slot are cleared,
    no address is taken while the port sees it low, and one is taken in the third cycle after it."""
    env, port, rng = await start(dut, seed=12)
    await source_to_axi(env)
    env.ret_words.extend(rng.getrandbits(32) for _ in range(6))
    assert await port.write(IMAGE, [rng.getrandbits(32) for _ in range(4)]) == OKAY
    assert await port.write(PKT_IN, [rng.getrandbits(32) for _ in range(20)]) == OKAY
    await env.cycles(20)
    assert await port.read_word(IN_TAKEN) == 20
    assert (await port.status() >> 8) & 0x1FF == 6

    def assert_core_reset(e):
        e.dut.rst_n.value = 0
        e.reset_units()
        e.flags.update(source=0, keep=0, lbist_busy=0)

    async def release_core_reset(cycles, fresh=False):
        # the port sees a fresh rst_n from the second edge after it falls
        for index in range(cycles):
            await FallingEdge(dut.clk)
            if index or not fresh:
                assert int(dut.axi_awready.value) == 0 and int(dut.axi_arready.value) == 0
        dut.rst_n.value = 1
        await FallingEdge(dut.clk)

    async def core_reset(cycles):
        assert_core_reset(env)
        await release_core_reset(cycles, fresh=True)

    # a PKT_IN burst with the head stalled, reset in the middle
    env.ready_prob = 0.0
    env.flags["source"] = 1
    await env.cycles(2)
    write = cocotb.start_soon(port.write(PKT_IN, [rng.getrandbits(32) for _ in range(40)], awid=3))
    await env.cycles(12)
    await core_reset(5)
    assert await write == SLVERR
    env.ready_prob = 1.0
    await env.cycles(5)
    assert len(env.head_words) == 20, "PKT_IN must be emptied"
    assert await port.read_word(IN_TAKEN) == 0
    assert await port.status() == status_word(0, 0, 0, 0, 0, 0, 0)
    assert [d for d, _ in await port.read(IMAGE, 4)] == [0, 0, 0, 0]
    assert await port.write(IMAGE, [1, 2, 3, 4], awid=3) == OKAY, "next access on the same ID"

    # a register write burst and a long register read burst, reset in the middle
    set_r_stalls(port, iter(lambda: rng.random() < 0.5, None))
    port.master.write_if.w_channel.set_pause_generator(iter(lambda: rng.random() < 0.7, None))
    write = cocotb.start_soon(port.write(IMAGE + 4, [5, 6, 7, 8, 9, 10, 11, 12], burst=FIXED, awid=4))
    read = cocotb.start_soon(port.read(IMAGE, 64, burst=FIXED, arid=5))
    await env.cycles(12)
    fall = env.cycle
    await core_reset(3)
    beats = await read
    assert await write == SLVERR
    set_r_stalls(port, None)
    port.master.write_if.w_channel.clear_pause_generator()
    port.master.write_if.w_channel.pause = False
    okay = [b for b in beats if b[1] == OKAY]
    assert okay and len(okay) < 64
    assert beats[len(okay):] == [(0, SLVERR)] * (64 - len(okay))
    # beats fetched before the first edge after the fall keep their word; at most four wait unread then
    assert all(d == 1 for d, _ in okay), f"a beat fetched before rst_n fell lost its word: {okay}"
    cycles = [b[0] for b in env.r_beats if b[1] == 5][-64:]
    late = sum(1 for cycle in cycles[:len(okay)] if cycle >= fall)
    assert late <= 4, f"{late} OKAY beats delivered after rst_n fell, at most four were fetched"
    assert [d for d, _ in await port.read(IMAGE, 4)] == [0, 0, 0, 0], "no beat after the reset is written"
    expect_beats(await port.read(ID, 1, arid=5), [(IDCODE, OKAY)], "next read on the same ID")

    # An UPDATE waiting for its pulse, and one waiting for its response. The waiting beat is the second
    # of a FIXED burst, held behind the first beat's pulse and a TAP update that came in its gap.
    for wait_pulse in (True, False):
        await env.cycles(10)
        await env.tap_pace()
        count = len(env.pulses)
        beats = len(env.w_beats)
        if wait_pulse:
            env.hooks.append(tap_in_gap(count, (0, rng.getrandbits(114))))
            write = cocotb.start_soon(port.write(UPDATE, [0, 2], burst=FIXED))
            await env.wait_for(lambda: len(env.pulses) > count + 1)
            assert [p[1] for p in env.pulses[count:]] == [0, 0]
            assert len(env.w_beats) == beats + 2, "the second UPDATE beat must be taken before rst_n falls"
        else:
            write = cocotb.start_soon(port.write(UPDATE, [2]))
            await env.wait_for(lambda: len(env.w_beats) > beats)
            await env.wait_for(lambda: any(p[1] == 2 for p in env.pulses[count:]))
        await core_reset(2)
        assert await write == SLVERR
        await env.cycles(UPD_GAP * 10)
        axi = [p for p in env.pulses[count:] if p[1] == 2]
        assert len(axi) == int(not wait_pulse)

    # the TAP update waiting in the slot behind an UPDATE pulse is dropped
    await env.tap_pace()
    count = len(env.pulses)
    plan = deque([lambda e: setattr(e, "tap_now", (4, 1)), assert_core_reset])

    def run_plan(e):
        if len(e.pulses) == count:
            return False
        plan.popleft()(e)
        return not plan

    env.hooks.append(run_plan)
    write = cocotb.start_soon(port.write(UPDATE, [3]))
    await env.wait_for(lambda: not plan)
    await env.cycles(1)
    await release_core_reset(2)
    assert await write == SLVERR
    await env.cycles(10)
    assert [p[1] for p in env.pulses[count:]] == [3]

    # addresses are taken in the fifth cycle after the release, once the port's reset synchronizer and the
    # fr_sync2 behind it have seen it
    dut.rst_n.value = 0
    await env.cycles(3)
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    read = cocotb.start_soon(port.read(ID, 1))
    for _ in range(4):
        await FallingEdge(dut.clk)
        assert int(dut.axi_awready.value) == 0 and int(dut.axi_arready.value) == 0
    await FallingEdge(dut.clk)
    assert int(dut.axi_awready.value) == 1 and int(dut.axi_arready.value) == 1
    expect_beats(await read, [(IDCODE, OKAY)], "first read after the release")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_port_reset(dut):
    """axi_rst_n alone: no response, queued PKT_IN words go on to the head, PKT_OUT words stay, an
    UPDATE not yet sent is dropped and one already sent stands."""
    env, port, rng = await start(dut, seed=13)
    await source_to_axi(env)

    async def port_reset(cycles=4):
        # the port's synchronized reset clears it on the second edge after the fall
        dut.axi_rst_n.value = 0
        for index in range(cycles):
            await FallingEdge(dut.clk)
            assert not index or not any(int(getattr(dut, f"axi_{n}").value)
                                        for n in ("awready", "wready", "bvalid", "arready", "rvalid"))
        dut.axi_rst_n.value = 1
        await env.cycles(4)

    # a PKT_IN burst with the head stalled
    env.ready_prob = 0.0
    words = [rng.getrandbits(32) for _ in range(30)]
    port.master.init_write(PKT_IN, words_to_bytes(words))
    await env.cycles(15)
    assert len(env.w_beats) == IN_DEPTH + 1, "PKT_IN full and one beat in the W register"
    await port_reset()
    env.ready_prob = 1.0
    await env.cycles(10)
    assert env.head_words == words[:IN_DEPTH]
    assert await port.read_word(IN_TAKEN) == IN_DEPTH

    # PKT_OUT words stay, less the four that a stalled six-beat read had fetched
    depth = int(dut.pk_out_free.value)
    words = [rng.getrandbits(32) for _ in range(10)]
    env.ret_words.extend(words)
    await env.wait_for(lambda: not env.ret_words)
    set_r_stalls(port, iter(lambda: True, None))
    port.master.init_read(PKT_OUT, 24)
    await env.cycles(8)
    assert int(dut.axi_rvalid.value) == 1
    assert int(dut.pk_out_free.value) == depth - len(words) + 4, "four beats fetched ahead"
    await port_reset()
    set_r_stalls(port, None)
    assert (await port.status() >> 8) & 0x1FF == len(words) - 4
    beats = await port.read(PKT_OUT, 10)
    expect_beats(beats, [(w, OKAY) for w in words[4:]] + [(0, SLVERR)] * 4, "PKT_OUT after axi_rst_n")

    # An UPDATE whose pulse waits is dropped. It is the second beat of a FIXED burst, held behind the
    # first beat's pulse and a TAP update that came in its gap, and the TAP update is still sent.
    await env.tap_pace()
    count = len(env.pulses)
    beats = len(env.w_beats)
    env.hooks.append(tap_in_gap(count, (3, rng.getrandbits(114))))
    port.master.init_write(UPDATE, words_to_bytes([0, 4]), burst=FIXED)
    await env.wait_for(lambda: len(env.pulses) > count)
    await env.cycles(1)
    assert len(env.w_beats) == beats + 2, "the second UPDATE beat must be taken before axi_rst_n falls"
    await port_reset(2)
    await env.cycles(UPD_GAP * 10)
    assert [p[1] for p in env.pulses[count:]] == [0, 3]

    # an UPDATE whose pulse was sent stands
    count = len(env.pulses)
    port.master.init_write(UPDATE, words_to_bytes([5]))
    await env.wait_for(lambda: len(env.pulses) > count)
    await port_reset(2)
    assert [p[1] for p in env.pulses[count:]] == [5]

    # the port works again, and nothing answers the old bursts
    b_count = len(env.b_beats)
    assert await port.write(IMAGE, [7, 7, 7, 7], awid=1) == OKAY
    assert [b[1:] for b in env.b_beats[b_count:]] == [(1, OKAY)]
    assert await port.read_word(IMAGE) == 7

    # With axi_en high throughout, a read and a write offered as axi_rst_n
    # rises are answered normally. The enable must have passed its synchronizer
    # by the time the port takes their addresses.
    for step in range(3):
        dut.axi_rst_n.value = 0
        await env.cycles(3)
        await RisingEdge(dut.clk)
        dut.axi_rst_n.value = 1
        read = cocotb.start_soon(port.read(ID, 1, arid=2))
        write = cocotb.start_soon(port.write(IMAGE + 4, [0xA5A5_0000 + step], awid=3))
        expect_beats(await read, [(IDCODE, OKAY)], f"read offered as axi_rst_n rises ({step})")
        assert await write == OKAY, f"write offered as axi_rst_n rises ({step})"
        # a burst with no UPDATE beat is answered on the edge that passes its last beat on
        assert env.b_beats[-1][0] == env.w_beats[-1][0] + 2, \
            f"B at cycle {env.b_beats[-1][0]} after the last W beat at {env.w_beats[-1][0]} ({step})"
        assert int(dut.axi_rlast.value) == 0 or int(dut.axi_rvalid.value) == 1, "RLAST high with RVALID low"
        assert await port.read_word(IMAGE + 4) == 0xA5A5_0000 + step

    # and with axi_en low across the reset, such an access is refused
    dut.axi_en.value = 0
    dut.axi_rst_n.value = 0
    await env.cycles(3)
    await RisingEdge(dut.clk)
    dut.axi_rst_n.value = 1
    expect_beats(await port.read(ID, 1, arid=2), [(0, SLVERR)], "read with axi_en low")
    assert await port.write(IMAGE + 4, [1], awid=3) == SLVERR
    dut.axi_en.value = 1
    await env.cycles(4)
    assert await port.read_word(IMAGE + 4) == 0xA5A5_0002


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_reset_held_low(dut):
    """rst_n held low with no falling edge still clears the image. The image bytes are made nonzero while
    rst_n is low, as a reset that is low from time zero leaves them in simulation."""
    env, port, rng = await start(dut, seed=14)
    assert await port.write(IMAGE, [rng.getrandbits(32) | 1 for _ in range(4)]) == OKAY

    # rst_n falls with the port idle, and the image is made nonzero again while it is low
    dut.rst_n.value = 0
    env.reset_units()
    await env.cycles(2)
    for byte in range(16):
        dut.u_upd.g_byte[byte].byte_q.value = rng.randrange(1, 256)
    await env.cycles(4)
    dut.rst_n.value = 1
    await env.cycles(2)
    expect_beats(await port.read(IMAGE, 4), [(0, OKAY)] * 4, "image after rst_n held low")


# offsets after a rising edge, in ps, at which the raw master changes its outputs
OFFSETS_PS = (1, 40, 250, 500, 999, 1000, 1001, 1500, 1900, 1998)

MASTER_OUTPUTS = {
    "aw": ("awid", "awaddr", "awlen", "awsize", "awburst", "awvalid"),
    "w": ("wdata", "wstrb", "wlast", "wvalid"),
    "b": ("bready",),
    "ar": ("arid", "araddr", "arlen", "arsize", "arburst", "arvalid"),
    "r": ("rready",),
}
PORT_HANDSHAKE_OUTPUTS = ("awready", "wready", "bvalid", "arready", "rvalid", "rlast")


def value_of(handle):
    try:
        return int(handle.value)
    except ValueError:
        return -1


class Burst:
    def __init__(self, write, address, count, burst, ident, words=None, strobes=None):
        self.write = write
        self.address = address
        self.count = count
        self.burst = burst
        self.ident = ident
        self.words = words
        self.strobes = strobes
        self.stage = "aw" if write else "ar"
        self.address_edge = None
        self.beats = []
        self.resp = None
        self.done = False
        self.aborted = False


class RawMaster:
    """An AXI master that moves its outputs between clock edges.

    Each cycle it plans, per channel, the values the next rising edge takes and may show other values
    earlier in the cycle (glitches). One picosecond before the edge it reads every handshake signal, so
    its records hold exactly what the port saw at each edge. events[n] holds (offset, action) pairs run
    in the cycle that starts at rising edge n.
    """

    def __init__(self, dut, env, rng):
        self.dut = dut
        self.env = env
        self.rng = rng
        self.edge = 0
        self.edge_times = []
        self.events = {}
        self.edge_hooks = []
        self.glitch = True
        self.wvalid_prob = 0.8
        self.bready_prob = 0.7
        self.rready_prob = 0.85
        self.writes = deque()
        self.reads = deque()
        self.write_now = None
        self.read_now = None
        self.w_next = 0
        self.w_holding = False
        self.w_offer = False
        self.port_down = False
        self.fall_edge = None
        self.junk_while_down = False
        self.violations = []
        for name in sum(MASTER_OUTPUTS.values(), ()):
            getattr(dut, f"axi_{name}").setimmediatevalue(0)

    # bursts

    def start_write(self, address, words, strobes=None, burst=INCR, ident=0):
        strobes = strobes or [0xF] * len(words)
        item = Burst(True, address, len(words), burst, ident, list(words), list(strobes))
        self.writes.append(item)
        return item

    def start_read(self, address, count, burst=INCR, ident=0):
        item = Burst(False, address, count, burst, ident)
        self.reads.append(item)
        return item

    async def finish(self, item, limit=3000):
        for _ in range(limit):
            if item.done:
                return item
            await RisingEdge(self.dut.clk)
        raise AssertionError(f"{'write' if item.write else 'read'} at {item.address:#05x} hung")

    async def write(self, address, words, strobes=None, burst=INCR, ident=0):
        item = await self.finish(self.start_write(address, words, strobes, burst, ident))
        return item.resp

    async def read(self, address, count, burst=INCR, ident=0):
        item = await self.finish(self.start_read(address, count, burst, ident))
        return [(data, resp) for _, _, data, resp, _ in item.beats]

    async def read_word(self, address):
        ((data, resp),) = await self.read(address, 1)
        assert resp == OKAY, f"read {address:#05x}: SLVERR"
        return data

    async def cycles(self, count):
        for _ in range(count):
            await RisingEdge(self.dut.clk)

    async def until(self, condition, limit=3000):
        for _ in range(limit):
            if condition():
                return
            await RisingEdge(self.dut.clk)
        raise AssertionError("timed out")

    def at(self, edge, offset, action):
        assert edge >= self.edge, "an event in the past"
        self.events.setdefault(edge, []).append((offset, action))

    def soon(self, offset, action):
        """Run action at offset into the next cycle that the master plans."""
        self.edge_hooks.append(lambda master: master.at(master.edge, offset, action) or True)

    # resets driven between edges

    def port_fall(self):
        """axi_rst_n falls, and the master drops its VALIDs and READYs at the same instant."""
        self.dut.axi_rst_n.value = 0
        self.port_down = True
        self.fall_edge = self.edge
        self.drive_idle()
        for item in [self.write_now, self.read_now] + list(self.writes) + list(self.reads):
            if item is not None:
                item.aborted = True
                item.done = True
        self.writes.clear()
        self.reads.clear()
        self.write_now = None
        self.read_now = None
        self.w_holding = False
        self.w_offer = False

    def port_rise(self):
        self.dut.axi_rst_n.value = 1
        self.port_down = False
        self.junk_while_down = False
        self.drive_idle()

    def drive_idle(self):
        for channel in ("aw", "w", "ar"):
            getattr(self.dut, f"axi_{MASTER_OUTPUTS[channel][-1]}").value = 0
        self.dut.axi_bready.value = 0
        self.dut.axi_rready.value = 0

    def check_port_quiet(self, when):
        high = [n for n in PORT_HANDSHAKE_OUTPUTS if value_of(getattr(self.dut, f"axi_{n}")) != 0]
        if high:
            self.violations.append(f"{', '.join(high)} not low {when} (edge {self.edge})")

    # the cycle loop

    def drive(self, values):
        for name, value in values.items():
            getattr(self.dut, f"axi_{name}").value = value

    def junk(self, channel):
        return {name: self.rng.getrandbits(len(getattr(self.dut, f"axi_{name}"))) for name in MASTER_OUTPUTS[channel]}

    def plan_channel(self, channel, final, plan):
        if not self.glitch:
            plan.append((1, self.guarded(final)))
            return
        offsets = sorted(self.rng.sample(OFFSETS_PS, self.rng.randint(1, 3)))
        for offset in offsets[:-1]:
            plan.append((offset, self.guarded(self.junk(channel))))
        plan.append((offsets[-1], self.guarded(final)))

    def guarded(self, values):
        # a reset in mid-cycle cancels what the master planned for the rest of it
        return lambda: None if self.port_down else self.drive(values)

    def plan_cycle(self):
        plan = []
        if self.port_down:
            if self.junk_while_down:
                for channel in MASTER_OUTPUTS:
                    values = self.junk(channel)
                    values[MASTER_OUTPUTS[channel][-1]] = 1
                    offset = self.rng.choice(OFFSETS_PS)
                    plan.append((offset, lambda v=values: self.drive(v) if self.port_down else None))
            return plan

        if self.write_now is None and self.writes:
            self.write_now = self.writes.popleft()
            self.w_next = 0
            self.w_holding = False
        if self.read_now is None and self.reads:
            self.read_now = self.reads.popleft()

        for channel, item in (("aw", self.write_now), ("ar", self.read_now)):
            if item is not None and item.stage == channel:
                final = {f"{channel}id": item.ident, f"{channel}addr": item.address, f"{channel}len": item.count - 1,
                         f"{channel}size": 2, f"{channel}burst": int(item.burst), f"{channel}valid": 1}
            else:
                final = self.junk(channel)
                final[f"{channel}valid"] = 0
            self.plan_channel(channel, final, plan)

        item = self.write_now
        self.w_offer = False
        if item is not None and item.stage == "w" and (self.w_holding or self.rng.random() < self.wvalid_prob):
            k = self.w_next
            final = {"wdata": item.words[k], "wstrb": item.strobes[k], "wlast": int(k == item.count - 1), "wvalid": 1}
            self.w_offer = True
        else:
            final = self.junk("w")
            final["wvalid"] = 0
        self.plan_channel("w", final, plan)
        self.plan_channel("b", {"bready": int(self.rng.random() < self.bready_prob)}, plan)
        self.plan_channel("r", {"rready": int(self.rng.random() < self.rready_prob)}, plan)
        return plan

    def sample(self):
        dut = self.dut
        seen = {name: value_of(getattr(dut, f"axi_{name}")) for name in
                sum(MASTER_OUTPUTS.values(), ()) + PORT_HANDSHAKE_OUTPUTS + ("bid", "bresp", "rid", "rdata", "rresp")}
        seen["axi_rst_n"] = value_of(dut.axi_rst_n)
        if seen["axi_rst_n"] != 1:
            self.check_port_quiet("while axi_rst_n is low")
        if seen["rlast"] == 1 and seen["rvalid"] != 1:
            self.violations.append(f"RLAST high with RVALID low (edge {self.edge})")
        return seen

    def complete(self, seen):
        """The handshakes of the edge that just passed."""
        edge = self.edge
        if seen["axi_rst_n"] != 1:
            if any(seen[f"{c}valid"] == 1 and seen[f"{c}ready"] == 1 for c in ("aw", "w", "ar")) or \
                    (seen["bvalid"] == 1 and seen["bready"] == 1) or (seen["rvalid"] == 1 and seen["rready"] == 1):
                self.violations.append(f"handshake with axi_rst_n low at edge {edge}")
            return

        item = self.write_now
        if seen["awvalid"] == 1 and seen["awready"] == 1:
            assert item is not None and item.stage == "aw"
            item.stage = "w"
            item.address_edge = edge
        if seen["wvalid"] == 1 and seen["wready"] == 1:
            assert item is not None and item.stage == "w" and self.w_offer
            k = self.w_next
            item.beats.append((edge, seen["wdata"], seen["wstrb"], seen["wlast"]))
            assert (seen["wdata"], seen["wstrb"]) == (item.words[k], item.strobes[k])
            self.w_next += 1
            self.w_holding = False
            if self.w_next == item.count:
                item.stage = "b"
        else:
            self.w_holding = self.w_offer
        if seen["bvalid"] == 1 and seen["bready"] == 1:
            if item is None or item.stage != "b":
                self.violations.append(f"B beat with no write waiting for it at edge {edge}")
            else:
                if seen["bid"] != item.ident:
                    self.violations.append(f"BID {seen['bid']} for AWID {item.ident}")
                item.resp = seen["bresp"]
                item.response_edge = edge
                item.done = True
                self.write_now = None

        item = self.read_now
        if seen["arvalid"] == 1 and seen["arready"] == 1:
            assert item is not None and item.stage == "ar"
            item.stage = "r"
            item.address_edge = edge
        if seen["rvalid"] == 1 and seen["rready"] == 1:
            if item is None or item.stage != "r":
                self.violations.append(f"R beat with no read waiting for it at edge {edge}")
            else:
                if seen["rid"] != item.ident:
                    self.violations.append(f"RID {seen['rid']} for ARID {item.ident}")
                item.beats.append((edge, seen["rid"], seen["rdata"], seen["rresp"], seen["rlast"]))
                if seen["rlast"] == 1 or len(item.beats) == item.count:
                    if seen["rlast"] != 1 or len(item.beats) != item.count:
                        self.violations.append(f"RLAST on beat {len(item.beats)} of {item.count}")
                    item.done = True
                    self.read_now = None

    async def run(self):
        seen = None
        while True:
            await RisingEdge(self.dut.clk)
            self.edge += 1
            self.edge_times.append(round(get_sim_time("ps")))
            if seen is not None:
                self.complete(seen)
            for hook in list(self.edge_hooks):
                if hook(self):
                    self.edge_hooks.remove(hook)
            plan = self.plan_cycle() + self.events.pop(self.edge, [])
            plan.sort(key=lambda step: step[0])
            elapsed = 0
            for offset, action in plan:
                if offset > elapsed:
                    await Timer(offset - elapsed, unit="ps")
                    elapsed = offset
                action()
            await Timer(CLK_PS - 1 - elapsed, unit="ps")
            seen = self.sample()


# strobes and words that the port hands to the units behind it
UNIT_STROBES = ("u_in.store", "u_in.push", "u_in.push_data", "u_in.flush", "u_out.pop", "u_upd.image_we",
                "u_upd.image_wdata", "u_upd.upd_req", "u_upd.upd_seg")


class EdgeWatch:
    """Notes every rising clock edge and every change of the strobes behind the port."""

    def __init__(self, dut, names=UNIT_STROBES):
        self.dut = dut
        self.edges = set()
        self.changes = []
        self.missing = []
        cocotb.start_soon(self.watch_clock())
        for name in names:
            handle = dut
            try:
                for part in name.split("."):
                    handle = getattr(handle, part)
            except AttributeError:
                self.missing.append(name)
                continue
            cocotb.start_soon(self.watch(name, handle))

    async def watch_clock(self):
        while True:
            await RisingEdge(self.dut.clk)
            self.edges.add(round(get_sim_time("ps")))

    async def watch(self, name, handle):
        while True:
            await handle.value_change
            self.changes.append((round(get_sim_time("ps")), name))

    def between_edges(self):
        return [(time, name) for time, name in self.changes if time not in self.edges]

    def check(self):
        assert not self.missing, f"unit strobes not found in the design: {', '.join(self.missing)}"
        assert self.changes, "no strobe changed at all"
        bad = self.between_edges()
        counts = {}
        for _, name in bad:
            counts[name] = counts.get(name, 0) + 1
        assert not bad, (f"strobe changes between clock edges {counts}, first "
                         + ", ".join(f"{name} at {time} ps (phase {time % CLK_PS} ps)" for time, name in bad[:4]))


def apply_image_beats(image, item):
    """The image after the handshaken beats of a write burst."""
    for index, (_, data, strobe, _) in enumerate(item.beats):
        word = (item.address - IMAGE) // 4 + (index if item.burst == INCR else 0)
        for lane in range(4):
            if strobe >> lane & 1:
                image[word] = image[word] & ~(0xFF << 8 * lane) | data & 0xFF << 8 * lane


async def drain_pkt_out(port):
    words = []
    for _ in range(40):
        beats = await port.read(PKT_OUT, 8)
        words += [d for d, r in beats if r == OKAY]
        assert all(d == 0 for d, r in beats if r == SLVERR)
        if beats[-1][1] == SLVERR:
            return words
    raise AssertionError("PKT_OUT never ran empty")


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_port_timing(dut):
    """B on the edge that passes the last beat on, RVALID from the third edge after AR, one beat per
    cycle, and four PKT_OUT words fetched ahead while R stalls."""
    env, port, rng = await start(dut, seed=15)
    depth = int(dut.pk_out_free.value)

    # write bursts with nothing waiting: one W beat per cycle, B one edge after the last
    await source_to_axi(env)
    for address, count, burst in ((IMAGE, 1, INCR), (IMAGE, 4, INCR), (IMAGE + 8, 6, FIXED), (PKT_IN, 8, INCR),
                                  (PKT_IN + 0x40, 3, FIXED)):
        first_w, first_b = len(env.w_beats), len(env.b_beats)
        assert await port.write(address, [rng.getrandbits(32) for _ in range(count)], burst=burst) == OKAY
        cycles = [b[0] for b in env.w_beats[first_w:]]
        assert cycles == list(range(cycles[0], cycles[0] + count)), f"W beats at {cycles}"
        b_cycle = env.b_beats[first_b][0]
        assert b_cycle == cycles[-1] + 2, f"{address:#05x}: B at {b_cycle}, last W beat at {cycles[-1]}"

    # read bursts: first beat on the third edge after AR, then one per cycle, RLAST on the last
    env.ret_words.extend(rng.getrandbits(32) for _ in range(14))
    await env.wait_for(lambda: not env.ret_words)
    await env.cycles(3)
    for address, count, burst in ((ID, 1, INCR), (view_address(3, 0), 8, INCR), (IMAGE, 4, FIXED),
                                  (PKT_OUT, 2, INCR)):
        first_ar, first_r = len(env.ar_cycles), len(env.r_beats)
        await port.read(address, count, burst=burst)
        ar_cycle = env.ar_cycles[first_ar]
        beats = env.r_beats[first_r:]
        assert [b[0] for b in beats] == list(range(ar_cycle + 4, ar_cycle + 4 + count)), \
            f"{address:#05x}: AR at {ar_cycle}, R at {[b[0] for b in beats]}"
        assert [b[4] for b in beats] == [0] * (count - 1) + [1]

    # stalled PKT_OUT reads take their words ahead, two of a two-beat burst and four of a longer one
    held = len(env.kept) - 2
    assert int(dut.pk_out_free.value) == depth - held
    for count, fetched in ((2, 2), (8, 4)):
        set_r_stalls(port, iter(lambda: True, None))
        first = len(env.r_beats)
        read = cocotb.start_soon(port.read(PKT_OUT, count))
        await env.cycles(12)
        assert len(env.r_beats) == first and int(dut.axi_rvalid.value) == 1
        assert int(dut.pk_out_free.value) == depth - held + fetched, f"{count}-beat read: words taken ahead"
        set_r_stalls(port, None)
        beats = await read
        expect_beats(beats, [(w, OKAY) for w in env.kept[len(env.kept) - held:][:count]], "stalled PKT_OUT read")
        cycles = [b[0] for b in env.r_beats[first:]]
        assert cycles == list(range(cycles[0], cycles[0] + count)), f"R beats at {cycles}"
        held -= count
    assert (await port.status() >> 8) & 0x1FF == held == 2


async def start_raw(dut, seed):
    env, port, rng = await start(dut, seed=seed, raw=True)
    watch = EdgeWatch(dut)
    env.ret_keep = True
    return env, port, rng, watch


@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_inputs_between_edges(dut):
    """Master inputs that move between clock edges, also as axi_rst_n falls: the strobes behind the port
    change only at edges, PKT_IN takes each beat whole or not at all, and PKT_OUT loses at most the
    words of fetched beats."""
    env, port, rng, watch = await start_raw(dut, seed=16)
    depth = int(dut.pk_out_free.value)
    image = [0] * 4
    stream = []
    read_from = 0

    env.flags["source"] = 1
    env.flags["keep"] = 1
    await port.cycles(4)

    # glitching traffic on every channel, PKT_OUT read while returned words stream in
    env.ret_prob = 0.6
    env.ready_prob = 0.7
    env.ret_words.extend(rng.getrandbits(32) for _ in range(300))
    await port.until(lambda: len(env.kept) >= depth - 4)

    async def reader():
        words = []
        for _ in range(6):
            item = await port.finish(port.start_read(PKT_OUT + 4 * rng.randrange(64), 24, ident=2))
            assert not item.aborted
            assert all(d == 0 for _, _, d, r, _ in item.beats if r == SLVERR)
            words += [d for _, _, d, r, _ in item.beats if r == OKAY]
        return words

    reading = cocotb.start_soon(reader())
    for round_index in range(2):
        words = [rng.getrandbits(32) for _ in range(40)]
        assert await port.write(PKT_IN + 4 * rng.randrange(200), words, ident=1) == OKAY
        stream += words
        for count, burst in ((4, INCR), (3, FIXED)):
            address = IMAGE + (0 if burst == INCR else 4 * rng.randrange(4))
            item = await port.finish(port.start_write(address, [rng.getrandbits(32) for _ in range(count)],
                                                      [rng.randrange(16) for _ in range(count)], burst, ident=3))
            assert item.resp == OKAY
            apply_image_beats(image, item)
        seg = rng.randrange(NUM_SEGS)
        pulses = len(env.pulses)
        assert await port.write(UPDATE, [seg], ident=4) == OKAY
        value = sum(w << 32 * i for i, w in enumerate(image))
        assert [p[1:] for p in env.pulses[pulses:]] == [(seg, value & mask(SEG_BITS[seg][1]))]
        words = [rng.getrandbits(32) for _ in range(20)]
        assert await port.write(PKT_IN + 4 * rng.randrange(256), words, burst=FIXED, ident=1) == OKAY
        stream += words
    read_words = await reading
    env.ret_prob = 0.0
    await port.cycles(4)
    read_words += await drain_pkt_out(port)
    assert read_words == env.kept, "PKT_OUT words lost, reordered or taken twice"
    read_from = len(env.kept)
    env.ready_prob = 1.0
    await port.until(lambda: len(env.head_words) == len(stream))
    assert env.head_words == stream, "PKT_IN words changed between edges reached the head"
    assert [d for d, _ in await port.read(IMAGE, 4)] == image
    watch.check()

    # axi_rst_n falls between edges during a PKT_IN burst and a PKT_OUT INCR read; a fall at an edge
    # may take or drop the beat of that edge, whole
    for offset, kind, ready in ((1, "pkt_in", 1.0), (500, "pkt_in", 0.5), (1000, "image", 1.0),
                                (1500, "pkt_in", 1.0), (1998, "pkt_in", 0.4), (999, "image", 0.4),
                                (0, "pkt_in", 1.0), (0, "image", 1.0), (250, "pkt_in", 0.0)):
        case = f"fall at {offset} ps with a {kind} burst, head ready {ready}"
        env.ready_prob = ready
        env.ret_prob = 1.0
        env.ret_words.extend(rng.getrandbits(32) for _ in range(60))
        await port.until(lambda: len(env.kept) - read_from >= depth - 2)
        if kind == "pkt_in":
            write = port.start_write(PKT_IN, [rng.getrandbits(32) for _ in range(64)], ident=5)
        else:
            write = port.start_write(IMAGE, [rng.getrandbits(32) for _ in range(16)], burst=FIXED, ident=5)
        read = port.start_read(PKT_OUT, 64, ident=6)
        # with the head stalled, four beats fill PKT_IN and the fifth waits in the W register
        least = IN_DEPTH + 1 if ready == 0.0 else 6
        await port.until(lambda: len(write.beats) >= least and len(read.beats) >= 6 or write.done or read.done)
        assert not write.done and not read.done, case

        def fall():
            port.port_fall()
            env.ret_prob = 0.0

        port.soon(offset, fall)
        if 0 < offset < CLK_PS - 2:
            port.soon(offset + 1, lambda: port.check_port_quiet("just after axi_rst_n fell"))
        await port.until(lambda: port.port_down)
        port.junk_while_down = True
        await port.cycles(3)
        port.soon(rng.choice(OFFSETS_PS), port.port_rise)
        await port.cycles(10)

        # PKT_IN and the image: every handshaken beat whole, the last one at an edge fall maybe not at all
        beats = [data for _, data, _, _ in write.beats]
        assert write.aborted and all(edge <= port.fall_edge for edge, _, _, _ in write.beats), case
        if kind == "pkt_in":
            env.ready_prob = 1.0
            await port.cycles(12)
            taken = env.head_words[len(stream):]
            allowed = [beats]
            if ready == 0.0:
                allowed = [beats[:-1]]
            elif offset == 0 or ready < 1.0:
                allowed.append(beats[:-1])
            assert taken in allowed, f"{case}: {len(beats)} beats handshaken, head took {len(taken)}"
            stream += taken
            assert env.head_words == stream
        else:
            before = list(image)
            apply_image_beats(image, write)
            got = [d for d, _ in await port.read(IMAGE, 4)]
            if offset == 0 and got != image:
                write.beats.pop()
                image = list(before)
                apply_image_beats(image, write)
            assert got == image, f"{case}: image {[hex(w) for w in got]}, expected {[hex(w) for w in image]}"

        # PKT_OUT: the words delivered, then the fetched ones lost, then the rest in order
        delivered = [d for _, _, d, r, _ in read.beats]
        assert all(r == OKAY for _, _, _, r, _ in read.beats), case
        assert delivered == env.kept[read_from:read_from + len(delivered)], case
        read_from += len(delivered)
        held = len(env.kept) - read_from
        status = await port.read_word(STATUS)
        lost = held - (status >> 8 & 0x1FF)
        if offset:
            assert lost == min(4, read.count - len(delivered)), f"{case}: {lost} PKT_OUT words lost"
        else:
            assert 0 <= lost <= 4, f"{case}: {lost} PKT_OUT words lost"
        assert int(dut.pk_out_free.value) == depth - (held - lost)
        read_from += lost
        assert await drain_pkt_out(port) == env.kept[read_from:], f"{case}: PKT_OUT words after the reset"
        read_from = len(env.kept)

        # the queues agree with their counts, and the port works again
        assert await port.read_word(IN_TAKEN) == len(env.head_words) % 65536, case
        assert (await port.read_word(STATUS)) & 0xFF == IN_DEPTH, case
        words = [rng.getrandbits(32) for _ in range(5)]
        assert await port.write(PKT_IN, words, ident=5) == OKAY, case
        stream += words
        await port.until(lambda: len(env.head_words) == len(stream))
        assert env.head_words == stream, case
        assert not port.violations, f"{case}: {port.violations[:4]}"

    watch.check()


@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_core_reset_fetch(dut):
    """rst_n falls between edges next to the edge that fetches a read beat: beats fetched before the first
    edge after the fall keep their whole word with OKAY, the rest read zero with SLVERR."""
    env, port, rng, watch = await start_raw(dut, seed=17)
    port.glitch = False
    port.rready_prob = 1.0
    port.bready_prob = 1.0
    port.wvalid_prob = 1.0
    view_seg = 3

    def core_fall():
        dut.rst_n.value = 0
        env.reset_units()
        env.flags.update(source=0, keep=0, lbist_busy=0)
        env.drive_views()

    cases = []
    for target, beats in (("view", [1, 2, 3, 5]), ("image", [1, 2])):
        for side, offset in (("before", 1900), ("before", 1000), ("before", 250), ("before", 5),
                             ("after", 5), ("after", 1000), ("after", 1995)):
            cases.append((target, side, offset, rng.choice(beats)))
    for target, side, offset, beat in cases:
        case = f"{target} read, rst_n {offset} ps {side} the fetch edge of beat {beat}"
        image = [rng.getrandbits(32) | 1 << 31 for _ in range(4)]
        assert await port.write(IMAGE, image) == OKAY
        env.fields[view_seg] = rng.getrandbits(SEG_BITS[view_seg][1]) | 1 | 1 << 40
        await port.cycles(6)
        if target == "view":
            old = [env.view(view_seg) & mask(32)] * 8
            read = port.start_read(view_address(view_seg, 0), 8, burst=FIXED, ident=1)
        else:
            old = image + [0] * 4
            read = port.start_read(IMAGE, 4, ident=1)
        count = read.count

        # the first beat is fetched on the edge after the AR handshake, and one more on each edge after
        def schedule(master, read=read):
            if read.address_edge is None:
                return False
            fetch_edge = read.address_edge + 1 + beat
            if side == "before":
                master.at(fetch_edge - 1, CLK_PS - offset, core_fall)
            else:
                master.at(fetch_edge, offset, core_fall)
            return True

        port.edge_hooks.append(schedule)
        await port.finish(read)
        await port.cycles(3)
        port.soon(rng.choice(OFFSETS_PS), lambda: setattr(dut.rst_n, "value", 1))
        await port.cycles(12)

        got = [(d, r) for _, _, d, r, _ in read.beats]
        whole = beat if side == "before" else beat + 1
        expected = [(old[k], OKAY) for k in range(whole)] + [(0, SLVERR)] * (count - whole)
        if side == "before" and offset < 100:
            # a fall just before an edge may put that edge's fetch on either side, whole
            alternative = [(old[k], OKAY) for k in range(whole + 1)] + [(0, SLVERR)] * (count - whole - 1)
            assert got in (expected, alternative), f"{case}: {[(hex(d), r) for d, r in got]}"
        else:
            assert got == expected, f"{case}: got {[(hex(d), r) for d, r in got]}, expected {[(hex(d), r) for d, r in expected]}"

        # the port works again after the release
        assert await port.read_word(ID) == IDCODE, case
        assert [d for d, _ in await port.read(IMAGE, 4)] == [0] * 4, case
        assert not port.violations, f"{case}: {port.violations[:4]}"

    watch.check()


def test_axi_unit():
    build_dir = fr_runner.build("axi_unit", "fr_axi", tb_models=False)
    fr_runner.run_checked(build_dir, "fr_axi", "test_axi_unit", seed=21)


def test_axi_unit_small_out():
    """A PKT_OUT of 5 words, whose pointers wrap at a depth that is no power of two."""
    build_dir = fr_runner.build("axi_unit_ret5", "fr_axi", tb_models=False, parameters={"RET_DEPTH": 5})
    fr_runner.run_checked(build_dir, "fr_axi", "test_axi_unit", seed=22, testcase=["test_pkt_out"])


class ReadBurst:
    def __init__(self, address, length, burst=INCR, arid=0, enabled=True):
        self.address = address
        self.length = length
        self.burst = burst
        self.arid = arid
        self.enabled = enabled

    @property
    def refused(self):
        return self.burst == WRAP or not self.enabled

    @property
    def queue(self):
        return self.address >= PKT_OUT

    def __repr__(self):
        kind = {INCR: "INCR", FIXED: "FIXED", WRAP: "WRAP"}[self.burst]
        return f"{self.address:#05x}x{self.length} {kind} id {self.arid}{'' if self.enabled else ' axi_en low'}"


class ReadTrace:
    """AR handshakes with their fields, and ARVALID, RREADY and pk_out_free in every cycle."""

    def __init__(self, env):
        self.addresses = []
        self.arvalid = {}
        self.rready = {}
        self.free = {}
        env.hooks.append(self.sample)

    def sample(self, env):
        dut = env.dut
        cycle = env.cycle
        self.arvalid[cycle] = int(dut.axi_arvalid.value)
        self.rready[cycle] = int(dut.axi_rready.value)
        self.free[cycle] = int(dut.pk_out_free.value)
        if self.arvalid[cycle] and int(dut.axi_arready.value):
            self.addresses.append((cycle, int(dut.axi_arid.value), int(dut.axi_araddr.value),
                                   int(dut.axi_arlen.value) + 1, int(dut.axi_arburst.value)))
        return False


def register_read(env, image, address, out_held):
    """(data, resp) of one register beat, with out_held words in PKT_OUT when it is fetched."""
    offset = address & 0xFFC
    if offset == ID:
        return IDCODE, OKAY
    if offset == STATUS:
        flags = [env.flags[name] for name in ("source", "keep", "pending", "lbist_busy", "credit_wait")]
        return status_word(0, out_held, *flags), OKAY
    if offset == IN_TAKEN:
        return len(env.head_words) % 65536, OKAY
    if IMAGE <= offset < IMAGE + 16:
        return image[(offset - IMAGE) // 4], OKAY
    if VIEW <= offset < view_address(NUM_SEGS, 0):
        seg, byte = divmod(offset - VIEW, 0x20)
        return (env.view(seg) >> 8 * byte) & mask(32), OKAY
    return 0, SLVERR


def expected_reads(env, image, bursts, held):
    """(RID, RDATA, RRESP, RLAST) of every beat in order, and whether it pops a PKT_OUT word, with the words
    held in PKT_OUT as the chain starts and none arriving during it."""
    queue = deque(held)
    beats = []
    for burst in bursts:
        for index in range(burst.length):
            pops = False
            if burst.refused:
                data, resp = 0, SLVERR
            elif burst.queue:
                pops = bool(queue)
                data, resp = (queue.popleft(), OKAY) if pops else (0, SLVERR)
            else:
                address = burst.address + (4 * index if burst.burst == INCR else 0)
                data, resp = register_read(env, image, address, len(queue))
            beats.append(((burst.arid, data, resp, int(index == burst.length - 1)), pops))
    return beats


def read_timing(lengths, first, trace):
    """AR, fetch and R handshake edges of read bursts that the master offers in this order, from the port
    idle at edge first, by the Port rules: the next address from the edge that fetches the last beat of
    the previous burst, a fetch on every edge before which fewer than four fetched beats wait (one taken
    on that edge still waits), and each beat offered from the second edge after its fetch, in order."""
    total = sum(lengths)
    ends = [sum(lengths[:k + 1]) for k in range(len(lengths))]
    owner = [k for k, length in enumerate(lengths) for _ in range(length)]
    ar_edges, fetches, r_edges = [], [], []
    edge = first
    while len(r_edges) < total:
        assert edge in trace.rready, f"the trace ends at edge {edge}, {len(r_edges)} of {total} beats modelled"
        if len(r_edges) < len(fetches) and fetches[len(r_edges)] + 3 <= edge and trace.rready[edge]:
            r_edges.append(edge)
        waiting = len(fetches) - sum(1 for r in r_edges if r < edge)
        if len(fetches) < total and owner[len(fetches)] < len(ar_edges) and waiting < 4:
            fetches.append(edge)
        k = len(ar_edges)
        if k < len(lengths) and trace.arvalid[edge] and (k == 0 or ar_edges[-1] < edge and len(fetches) >= ends[k - 1]):
            ar_edges.append(edge)
        edge += 1
    return ar_edges, fetches, r_edges


class ReadChain:
    """Read bursts issued back to back through the master, checked beat by beat against the register and
    queue model, edge by edge against the port's fetch rules, and against pk_out_free wherever it has
    settled. A burst with enabled False has axi_en low around its address handshake, which needs RREADY
    high, at least three beats in the burst before it and two in it."""

    def __init__(self, env, port, trace, image, bursts, held, depth):
        self.env = env
        self.trace = trace
        self.bursts = bursts
        self.depth = depth
        self.held = len(held)
        self.expected = expected_reads(env, image, bursts, held)
        self.first = env.cycle
        self.first_ar = len(trace.addresses)
        self.first_r = len(env.r_beats)
        self.window = None
        disabled = [k for k, burst in enumerate(bursts) if not burst.enabled]
        if disabled:
            env.hooks.append(self.enable_window(disabled[0]))
        self.events = [port.master.init_read(b.address, 4 * b.length, arid=b.arid, burst=b.burst) for b in bursts]

    def enable_window(self, index):
        # axi_en passes two flops, so a change driven in cycle x is seen by the handshake on edge x + 2, or
        # one edge later with a further register; the window covers one address either way
        before, length = self.bursts[index - 1].length, self.bursts[index].length
        assert index > 0 and before >= 3 and length >= 2

        def hook(env):
            if len(self.trace.addresses) < self.first_ar + index:
                return False
            previous = self.trace.addresses[self.first_ar + index - 1][0]
            low, high = previous + before - 3, previous + before + length - 3
            self.window = (index, low, high)
            if env.cycle == low:
                env.dut.axi_en.value = 0
            if env.cycle == high:
                env.dut.axi_en.value = 1
                return True
            return False

        return hook

    @property
    def pops(self):
        return sum(pops for _, pops in self.expected)

    async def finish(self, limit=4000):
        env = self.env
        for _ in range(limit):
            if all(event.is_set() for event in self.events):
                break
            await FallingEdge(env.dut.clk)
        if not all(event.is_set() for event in self.events):
            self.fail(f"read chain unanswered after {limit} cycles")
        await env.cycles(4)
        assert int(env.dut.axi_en.value) == 1, "axi_en left low"

        # addresses in issue order, then every beat against the model
        addresses = self.trace.addresses[self.first_ar:]
        issued = [(b.arid, b.address, b.length, int(b.burst)) for b in self.bursts]
        assert [a[1:] for a in addresses] == issued, f"addresses taken {addresses}, issued {issued}"
        beats = env.r_beats[self.first_r:]
        got = [b[1:] for b in beats]
        want = [beat for beat, _ in self.expected]
        for index, (seen, expected) in enumerate(zip(got, want)):
            if seen != expected:
                self.fail(f"beat {index} (RID, RDATA, RRESP, RLAST) {self.show(seen)}, expected {self.show(expected)}")
        assert len(got) == len(want), f"{len(got)} R beats, expected {len(want)}"

        # edges of the address and R handshakes
        ar_edges, fetches, r_edges = read_timing([b.length for b in self.bursts], self.first, self.trace)
        seen_ar = [a[0] for a in addresses]
        seen_r = [b[0] for b in beats]
        if seen_ar != ar_edges:
            self.fail(f"AR handshakes on edges {seen_ar}, expected {ar_edges}")
        if seen_r != r_edges:
            index = next(k for k, (s, e) in enumerate(zip(seen_r, r_edges)) if s != e)
            self.fail(f"R beat {index} on edge {seen_r[index]}, expected {r_edges[index]} "
                      f"(fetches {fetches}, R {r_edges}, seen {seen_r})")
        if self.window is not None:
            index, low, high = self.window
            assert low + 3 <= ar_edges[index] <= high + 1 and all(
                e <= low + 1 or e >= high + 3 for k, e in enumerate(ar_edges) if k != index), "axi_en window"

        # free words once no pop has come for three edges
        popping = [edge for edge, (_, pops) in zip(fetches, self.expected) if pops]
        checked = 0
        for cycle in range(self.first + 3, env.cycle):
            if any(cycle - 3 <= edge < cycle for edge in popping):
                continue
            popped = sum(1 for edge in popping if edge < cycle)
            expected = self.depth - self.held + popped
            if self.trace.free[cycle] != expected:
                self.fail(f"pk_out_free {self.trace.free[cycle]} in cycle {cycle}, expected {expected} with "
                          f"{popped} of {self.held} held words popped (pops on edges {popping})")
            checked += 1
        assert checked, "pk_out_free never settled"
        self.ar_edges, self.fetches, self.r_edges = ar_edges, fetches, r_edges
        return self

    @staticmethod
    def show(beat):
        rid, data, resp, last = beat
        return f"({rid}, {data:#010x}, {resp}, {last})"

    def fail(self, text):
        raise AssertionError(f"{text}; chain from cycle {self.first}: {self.bursts}")


def stall_pattern(pattern):
    """RREADY pauses: the given ones, then ready from there on."""
    yield from pattern
    while True:
        yield False


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_read_overlap(dut):
    """Read bursts of several IDs wait in the port together: beats in order with their own RID, one beat
    per cycle behind back-to-back addresses, four beats fetched ahead while R stalls, and refused bursts
    among them."""
    env, port, rng = await start(dut, seed=18)
    depth = int(dut.pk_out_free.value)
    trace = ReadTrace(env)
    image = [rng.getrandbits(32) for _ in range(4)]
    assert await port.write(IMAGE, image) == OKAY
    read_from = len(env.kept)

    async def fill(count):
        env.ret_words.extend(rng.getrandbits(32) for _ in range(count))
        await env.wait_for(lambda: not env.ret_words)
        await env.cycles(4)
        return env.kept[read_from:]

    async def chain(bursts, fill_to=None, stalls=None):
        nonlocal read_from
        held = await fill(fill_to - (len(env.kept) - read_from)) if fill_to else env.kept[read_from:]
        set_r_stalls(port, stalls)
        reads = ReadChain(env, port, trace, image, bursts, held, depth)
        await reads.finish()
        set_r_stalls(port, None)
        read_from += reads.pops
        return reads

    def random_burst(arid):
        length = rng.randint(1, 8)
        burst = rng.choice([INCR, FIXED])
        kind = rng.choice(["id", "status", "image", "view", "queue", "queue", "queue", "wrap"])
        if kind == "wrap":
            length = rng.choice([2, 4, 8])
            return ReadBurst(rng.choice([IMAGE, PKT_OUT, PKT_OUT + 0x100]), length, WRAP, arid)
        address = {"id": ID, "status": STATUS, "image": IMAGE + 4 * rng.randrange(4),
                   "view": view_address(rng.randrange(NUM_SEGS), rng.randrange(8)),
                   "queue": rng.randrange(PKT_OUT, 0x1000 - 4 * length, 4)}[kind]
        return ReadBurst(address, length, burst, arid)

    # random chains of every kind of read, with RREADY high and stalled at random
    for round_index in range(12):
        ids = rng.sample(range(16), 4)
        arids = ids[:3] + [rng.choice(ids) for _ in range(rng.randint(3, 9))]
        bursts = [random_burst(arid) for arid in arids]
        stall = (0.0, 0.3, 0.7)[round_index % 3]
        stalls = iter(lambda: rng.random() < stall, None) if stall else None
        await chain(bursts, fill_to=rng.randint(20, depth), stalls=stalls)

    # back-to-back single-beat reads: address k on edge a + k, its beat fetched on a + k + 1 and taken on
    # a + k + 4
    bursts = [ReadBurst(address, 1, INCR, arid) for address, arid in
              ((ID, 1), (PKT_OUT, 2), (IMAGE + 8, 3), (view_address(4, 1), 1), (PKT_OUT + 0x40, 2),
               (STATUS, 3), (PKT_OUT, 4), (IMAGE, 1), (view_address(6, 5), 2), (0xFF8, 3))]
    reads = await chain(bursts, fill_to=depth)
    start_edge = reads.ar_edges[0]
    assert trace.arvalid[start_edge - 1] == 0 and all(trace.arvalid[e] for e in range(start_edge, start_edge + 10))
    assert [a[0] for a in trace.addresses[reads.first_ar:]] == [start_edge + k for k in range(10)]
    assert [b[0] for b in env.r_beats[reads.first_r:]] == [start_edge + 4 + k for k in range(10)]

    # back-to-back 2-beat reads: address k on edge a + 2k, the last beat of burst k - 1 fetched on that edge,
    # and beat j of the chain taken on a + 4 + j
    bursts = [ReadBurst(address, 2, burst, arid) for address, burst, arid in
              ((PKT_OUT, INCR, 5), (ID, FIXED, 6), (IMAGE + 4, INCR, 7), (PKT_OUT + 0x80, FIXED, 5),
               (view_address(2, 0), INCR, 6), (PKT_OUT + 0x100, INCR, 7), (STATUS, INCR, 5), (PKT_OUT, FIXED, 6))]
    reads = await chain(bursts, fill_to=depth)
    start_edge = reads.ar_edges[0]
    assert trace.arvalid[start_edge - 1] == 0 and all(trace.arvalid[e] for e in range(start_edge, start_edge + 15))
    assert [a[0] for a in trace.addresses[reads.first_ar:]] == [start_edge + 2 * k for k in range(8)]
    assert [b[0] for b in env.r_beats[reads.first_r:]] == [start_edge + 4 + k for k in range(16)]

    # RREADY low: four beats fetched across the first burst boundary, and the third address waits for the
    # last beat of the second burst
    for bursts, queue_words in (
            ([ReadBurst(PKT_OUT, 3, INCR, 2), ReadBurst(PKT_OUT + 0x20, 2, FIXED, 7), ReadBurst(PKT_OUT, 6, INCR, 11),
              ReadBurst(0xFF0, 1, FIXED, 2), ReadBurst(PKT_OUT + 0x200, 5, INCR, 7)], 4),
            ([ReadBurst(ID, 2, FIXED, 9), ReadBurst(PKT_OUT, 3, INCR, 3), ReadBurst(view_address(3, 0), 4, INCR, 12),
              ReadBurst(PKT_OUT, 4, FIXED, 9)], 2)):
        held = await fill(depth - (len(env.kept) - read_from))
        set_r_stalls(port, iter(lambda: True, None))
        first_ar, first_r = len(trace.addresses), len(env.r_beats)
        reads = ReadChain(env, port, trace, image, bursts, held, depth)
        await env.cycles(20)
        assert len(env.r_beats) == first_r and int(dut.axi_rvalid.value) == 1
        assert len(trace.addresses) - first_ar == 2, f"{len(trace.addresses) - first_ar} addresses taken"
        free = int(dut.pk_out_free.value)
        assert free == depth - len(held) + queue_words, f"pk_out_free {free} with {len(held)} words held"
        set_r_stalls(port, stall_pattern([False, False] + [True] * 7 + [False] + [True] * 5 + [False] * 3 + [True] * 9))
        await reads.finish()
        set_r_stalls(port, None)
        read_from += reads.pops
        status = await port.status()
        assert (status >> 8) & 0x1FF == len(env.kept) - read_from

    # refused bursts amid others: axi_en low around one address, WRAP on registers and on PKT_OUT
    for bursts in (
            [ReadBurst(view_address(5, 0), 8, INCR, 3), ReadBurst(PKT_OUT, 6, INCR, 4, enabled=False),
             ReadBurst(PKT_OUT + 0x10, 5, INCR, 5), ReadBurst(IMAGE, 4, WRAP, 6), ReadBurst(PKT_OUT, 3, FIXED, 3),
             ReadBurst(ID, 1, INCR, 4), ReadBurst(PKT_OUT, 8, WRAP, 5), ReadBurst(STATUS, 2, FIXED, 6),
             ReadBurst(PKT_OUT + 0x40, 7, INCR, 3)],
            [ReadBurst(PKT_OUT + 0x40, 7, INCR, 3), ReadBurst(IMAGE + 4, 3, INCR, 4, enabled=False),
             ReadBurst(PKT_OUT + 0x80, 4, FIXED, 6), ReadBurst(IMAGE + 4, 3, INCR, 4)]):
        reads = await chain(bursts, fill_to=depth)
        beats = [b[2:4] for b in env.r_beats[reads.first_r:]]
        for burst in bursts:
            answers, beats = beats[:burst.length], beats[burst.length:]
            if burst.refused:
                assert answers == [(0, SLVERR)] * burst.length, f"refused {burst}: {answers}"
            else:
                assert all(resp == OKAY for _, resp in answers), f"{burst} beside a refused burst: {answers}"


# strobes other than 0xF that a master being reset can leave on WSTRB
PARTIAL_STROBES = (0x0, 0x1, 0x3, 0x7, 0x8, 0xC, 0xE)

# rst_n fall: ps into its cycle, the edge after the fall (first or second) that takes the AW handshake, beats,
# and whether the first W beat comes with the address
CORE_FALL_CASES = ((5, 1, 1, True), (500, 2, 3, False), (1000, 1, 3, True), (1500, 2, 1, True),
                   (1998, 1, 2, False), (5, 2, 2, False), (500, 1, 1, True), (1000, 2, 2, True),
                   (1500, 1, 3, False), (1998, 2, 3, True), (1998, 1, 1, True), (250, 1, 1, False))

# axi_rst_n fall: WSTRB, which beat meets it, ps from that beat's edge (negative is before it), ps before the
# edge at which WSTRB turns partial, head ready from the fall
PORT_FALL_CASES = (("partial", "room", 0, 2, False), ("partial", "room", 1, 2, False),
                   ("partial", "room", 500, 300, False), ("partial", "room", 1998, 2, False),
                   ("partial", "last", 0, 2, False), ("partial", "last", 250, 2, False),
                   ("partial", "last", 1998, 300, False), ("partial", "room", -2, None, False),
                   ("partial", "room", -500, None, False), ("full", "room", 0, None, False),
                   ("full", "room", 700, None, False), ("full", "last", 1, None, False),
                   ("full", "last", 1998, None, False), ("full", "room", 300, None, True),
                   ("full", "last", 1500, None, True))


def on_edge(port, edge, action):
    """Run action at rising edge edge, before the raw master plans that cycle."""
    assert edge > port.edge, "an edge in the past"

    def hook(master):
        if master.edge < edge:
            return False
        action()
        return True

    port.edge_hooks.append(hook)


def offer_with_address(port, item):
    """Drive the first W beat of a write in the cycle that offers its address, late in the cycle so that it
    overrides the raw master's own W plan, which holds beats back until the address handshake."""

    def drive():
        port.w_offer = True
        port.drive({"wdata": item.words[0], "wstrb": item.strobes[0], "wlast": int(item.count == 1), "wvalid": 1})

    port.at(port.edge, CLK_PS - 2, drive)


class ReadyLog:
    """AWREADY and ARREADY as each rising edge takes them, by the raw master's edge number."""

    def __init__(self, dut, port):
        self.seen = {}
        cocotb.start_soon(self.run(dut, port))

    async def run(self, dut, port):
        while True:
            await RisingEdge(dut.clk)
            await Timer(CLK_PS - 2, unit="ps")
            self.seen[port.edge + 1] = (value_of(dut.axi_awready), value_of(dut.axi_arready))

    def high(self, first, last):
        return [edge for edge in range(first, last + 1) if self.seen.get(edge, (1, 1)) != (0, 0)]


def queued_after_port_fall(strobe, queued, beat, taken):
    """PKT_IN words left after axi_rst_n, with queued words ahead of the burst, the head stalled, and beats
    0 to beat - 1 of the burst passed on. The beat that meets the fall reaches PKT_IN when it is passed on by
    the second edge after the fall, which needs room in the queue, and a partial strobe there cuts the burst."""
    if not taken:
        return queued + beat
    if queued + beat == IN_DEPTH:
        return IN_DEPTH
    return 0 if strobe == "partial" else queued + beat + 1


@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_reset_statements(dut):
    """A PKT_IN address taken on the two edges after rst_n falls is refused, and no address is taken later
    in the reset. A PKT_IN beat passed on after axi_rst_n falls acts as any beat, a partial one cutting the
    burst, and the resend from IN_TAKEN loses no word and repeats none."""
    env, port, rng, _ = await start_raw(dut, seed=23)
    port.rready_prob = 1.0
    port.bready_prob = 1.0
    port.wvalid_prob = 1.0
    ready_log = ReadyLog(dut, port)
    env.flags["source"] = 1
    await port.cycles(4)

    # rst_n alone, with SOURCE at AXI and words queued
    for index, (offset, handshake, length, eager) in enumerate(CORE_FALL_CASES):
        case = (f"rst_n {offset} ps into a cycle, PKT_IN address on edge {handshake} after it, {length} beats"
                f"{', the first with the address' if eager else ''}")
        port.glitch = index % 2 == 1
        env.ready_prob = 1.0
        env.flags["source"] = 1
        await port.cycles(3)
        taken = [rng.getrandbits(32) for _ in range(3)]
        count = await port.read_word(IN_TAKEN)
        head_mark = len(env.head_words)
        assert await port.write(PKT_IN, taken) == OKAY, case
        await port.until(lambda: len(env.head_words) == head_mark + len(taken))
        env.ready_prob = 0.0
        await port.cycles(3)
        assert await port.write(PKT_IN, [rng.getrandbits(32) for _ in range(2)]) == OKAY, case
        assert await port.read_word(IN_TAKEN) == count + len(taken), case

        fall_edge = port.edge + 3
        release_edge = fall_edge + 12
        bursts = {}
        marks = {}

        def core_fall():
            dut.rst_n.value = 0
            env.reset_units()
            env.flags.update(source=0, keep=0, lbist_busy=0)
            env.drive_views()
            marks["head"] = len(env.head_words)

        def core_rise():
            dut.rst_n.value = 1
            env.flags["source"] = 1
            env.ready_prob = 1.0

        def offer():
            bursts["write"] = port.start_write(PKT_IN, words, ident=7)
            if eager:
                offer_with_address(port, bursts["write"])

        words = [rng.getrandbits(32) for _ in range(length)]
        port.at(fall_edge, offset, core_fall)
        on_edge(port, fall_edge + handshake - 1, offer)
        on_edge(port, fall_edge + 2, lambda: bursts.update(read=port.start_read(IN_TAKEN, 1, ident=8)))
        port.at(release_edge, rng.choice(OFFSETS_PS), core_rise)
        await port.until(lambda: "read" in bursts)
        write = await port.finish(bursts["write"])
        read = await port.finish(bursts["read"])

        assert write.address_edge == fall_edge + handshake, \
            f"{case}: AW handshake on edge {write.address_edge}, offered for edge {fall_edge + handshake}"
        if eager:
            assert write.beats[0][0] == write.address_edge, f"{case}: first W beat on edge {write.beats[0][0]}"
        assert write.resp == SLVERR, f"{case}: the burst was answered {write.resp}, SOURCE reads 0 after the reset"
        high = ready_log.high(fall_edge + 3, release_edge + 1)
        assert not high, f"{case}: AWREADY or ARREADY high on edges {high} while the port sees rst_n low " \
                         f"(fall after edge {fall_edge}, release after edge {release_edge})"
        assert read.address_edge > release_edge + 1, case
        assert [(d, r) for _, _, d, r, _ in read.beats] == [(0, OKAY)], f"{case}: IN_TAKEN after the reset"
        await port.cycles(4)
        assert await port.read_word(STATUS) & 0x1FFFF == IN_DEPTH, f"{case}: PKT_IN or PKT_OUT holds words"
        assert env.head_words[marks["head"]:] == [], f"{case}: the head took words after the reset"

        # the port is open again once SOURCE is back at AXI
        words = [rng.getrandbits(32) for _ in range(4)]
        assert await port.write(PKT_IN, words) == OKAY, case
        await port.until(lambda: len(env.head_words) == marks["head"] + len(words))
        assert env.head_words[marks["head"]:] == words, case
        assert not port.violations, f"{case}: {port.violations[:4]}"

    # axi_rst_n alone, in a PKT_IN burst behind queued words
    port.glitch = False
    for strobe, place, offset, lead, head_at_fall in PORT_FALL_CASES:
        env.ready_prob = 1.0
        await port.cycles(3)
        image = [rng.getrandbits(32) for _ in range(4)]
        assert await port.write(IMAGE, image) == OKAY
        taken_before = await port.read_word(IN_TAKEN)
        start_words = len(env.head_words)
        env.ready_prob = 0.0
        await port.cycles(3)

        queued = rng.randint(1, IN_DEPTH - 1)
        beat = rng.randint(0, IN_DEPTH - 1 - queued) if place == "room" else IN_DEPTH - queued
        stream = [rng.getrandbits(32) for _ in range(queued + beat + rng.randint(3, 8))]
        case = (f"axi_rst_n {offset} ps from the edge of beat {beat} with {queued} words queued, WSTRB {strobe}"
                f"{', head ready from the fall' if head_at_fall else ''}")
        assert await port.write(PKT_IN, stream[:queued]) == OKAY, case
        assert await port.read_word(STATUS) & 0xFF == IN_DEPTH - queued, case
        write = port.start_write(PKT_IN, stream[queued:], ident=9)
        marks = {}

        def partial():
            word, value = rng.getrandbits(32), rng.choice(PARTIAL_STROBES)
            write.words[beat], write.strobes[beat] = word, value
            dut.axi_wdata.value = word
            dut.axi_wstrb.value = value

        def fall():
            dut.axi_wdata.value = rng.getrandbits(32)
            dut.axi_wstrb.value = rng.choice(PARTIAL_STROBES) if strobe == "partial" else 0xF
            port.port_fall()
            port.junk_while_down = True
            if head_at_fall:
                env.ready_prob = 1.0

        def arm(master):
            # the master offers the beat in the cycle that starts here, for the next edge
            if write.stage != "w" or len(write.beats) != beat:
                return False
            marks["edge"] = edge = master.edge + 1
            if offset >= 0:
                if strobe == "partial":
                    master.at(edge - 1, CLK_PS - lead, partial)
                master.at(edge, offset, fall)
                cycle, at = edge, offset
            else:
                master.at(edge - 1, CLK_PS + offset, fall)
                cycle, at = edge - 1, CLK_PS + offset
            if at + 1 <= CLK_PS - 2:
                master.at(cycle, at + 1, lambda: master.check_port_quiet("just after axi_rst_n fell"))
            return True

        port.edge_hooks.append(arm)
        await port.until(lambda: port.port_down)
        await port.cycles(3)
        port.soon(rng.choice(OFFSETS_PS), port.port_rise)
        await port.cycles(10)

        # the beat that meets the fall is taken when the fall comes after its edge, and either way at the edge
        if offset < 0:
            assert len(write.beats) == beat, f"{case}: {len(write.beats)} beats handshaken"
        else:
            assert len(write.beats) == beat + 1 and write.beats[beat][0] == marks["edge"], \
                f"{case}: beats handshaken on edges {[b[0] for b in write.beats]}, beat {beat} meant for edge " \
                f"{marks['edge']}"
        outcomes = {queued_after_port_fall(strobe, queued, beat, True),
                    queued_after_port_fall(strobe, queued, beat, False)}
        if offset:
            outcomes = {queued_after_port_fall(strobe, queued, beat, offset > 0)}
        if head_at_fall:
            # the head empties PKT_IN as it fills, so a beat waiting in the W register may find room by then
            outcomes |= {min(queued + beat + 1, len(stream))}
        else:
            status = await port.read_word(STATUS)
            assert IN_DEPTH - (status & 0xFF) in outcomes, \
                f"{case}: PKT_IN holds {IN_DEPTH - (status & 0xFF)} words, expected one of {sorted(outcomes)}"
            assert await port.read_word(IN_TAKEN) == taken_before, f"{case}: IN_TAKEN changed with the head stalled"

        # the queued words go on, then software resends from IN_TAKEN
        env.ready_prob = 1.0
        for _ in range(20):
            if await port.read_word(STATUS) & 0xFF == IN_DEPTH:
                break
        else:
            raise AssertionError(f"{case}: PKT_IN never ran empty")
        went_on = len(env.head_words) - start_words
        assert went_on in outcomes, f"{case}: {went_on} words went on to the head, expected one of {sorted(outcomes)}"
        assert env.head_words[start_words:] == stream[:went_on], f"{case}: the words that went on"
        taken = (await port.read_word(IN_TAKEN) - taken_before) % 65536
        assert taken == went_on, f"{case}: IN_TAKEN grew by {taken}, the head took {went_on}"
        assert await port.write(PKT_IN, stream[taken:]) == OKAY, case
        await port.until(lambda: len(env.head_words) >= start_words + len(stream))
        await port.cycles(4)
        assert env.head_words[start_words:] == stream, f"{case}: a word lost or taken twice after the resend"
        assert (await port.read_word(IN_TAKEN) - taken_before) % 65536 == len(stream), case
        assert [d for d, _ in await port.read(IMAGE, 4)] == image, f"{case}: the image changed"
        assert not port.violations, f"{case}: {port.violations[:4]}"


# handshake outputs of the port, and the master inputs moved between edges
READY_OUTPUTS = ("awready", "wready", "arready", "bvalid", "rvalid")
MOVED_INPUTS = ("awvalid", "wvalid", "arvalid", "bready", "rready")

# address, beats, burst, edges from the first beat's handshake to AWVALID, second beat offered meanwhile
EARLY_CASES = ((IMAGE, 4, INCR, 0, False), (IMAGE, 4, INCR, 2, True), (IMAGE + 8, 3, FIXED, 1, True),
               (PKT_IN + 0x40, 6, INCR, 0, False), (PKT_IN + 0x100, 5, INCR, 3, True),
               (PKT_IN + 0x3F0, 3, FIXED, 1, False), (IMAGE + 12, 1, INCR, 0, False), (IMAGE + 4, 1, FIXED, 2, False),
               (PKT_IN + 0x80, 1, INCR, 1, False), (UPDATE, 1, INCR, 0, False), (UPDATE, 1, INCR, 3, False))

# the burst that waits for its B, the next one, edges of BREADY low after the last W beat, and edges from the
# next burst's first beat to its AWVALID
RESPONSE_WAIT_CASES = (((IMAGE, 2, INCR), (PKT_IN, 4, INCR), 5, 1),
                       ((PKT_IN + 0x20, 3, INCR), (IMAGE + 12, 1, INCR), 3, 0),
                       ((IMAGE + 4, 1, INCR), (UPDATE, 1, INCR), 8, 2),
                       ((UPDATE, 1, INCR), (PKT_IN + 0x200, 2, FIXED), 2, 1),
                       ((IMAGE, 4, FIXED), (IMAGE, 3, INCR), 4, 3))


class PortLog:
    """The handshake outputs and upd_valid as each rising edge takes them, by the raw master's edge number,
    and the time of every change of the handshake outputs."""

    def __init__(self, dut, port):
        self.seen = {}
        self.changes = []
        cocotb.start_soon(self.sample(dut, port))
        for name in READY_OUTPUTS:
            cocotb.start_soon(self.watch(name, getattr(dut, f"axi_{name}")))

    async def sample(self, dut, port):
        while True:
            await RisingEdge(dut.clk)
            await Timer(CLK_PS - 1, unit="ps")
            values = {name: value_of(getattr(dut, f"axi_{name}")) for name in READY_OUTPUTS}
            values["upd"] = value_of(dut.upd_valid)
            self.seen[port.edge + 1] = values

    async def watch(self, name, handle):
        while True:
            await handle.value_change
            self.changes.append((round(get_sim_time("ps")), name))

    def rise(self, name, start):
        """The first edge from start on after which name is high, or None."""
        edge = start
        while edge + 1 in self.seen:
            if self.seen[edge + 1][name] != 0:
                return edge
            edge += 1
        return None

    def edges(self, name, level, first, last):
        return [edge for edge in range(first, last + 1) if self.seen[edge][name] == level]


class InputMover:
    """While on, inverts each master VALID and READY and puts it back, twice in every cycle and well clear of
    both clock edges, noting the instant of each move and the port outputs then."""

    def __init__(self, dut, port):
        self.dut = dut
        self.on = False
        self.moves = []
        port.edge_hooks.append(self.plan)

    def plan(self, master):
        if self.on:
            for index, name in enumerate(MOVED_INPUTS):
                for start in (150, 1150):
                    master.at(master.edge, start + 100 * index, lambda name=name: self.move(name))
                    master.at(master.edge, start + 500 + 60 * index, lambda name=name: self.move(name))
        return False

    def move(self, name):
        handle = getattr(self.dut, f"axi_{name}")
        handle.value = 1 - value_of(handle)
        outputs = {output: value_of(getattr(self.dut, f"axi_{output}")) for output in READY_OUTPUTS}
        self.moves.append((round(get_sim_time("ps")), name, outputs))

    def problems(self, log, edge_times):
        """Output changes at a move or anywhere between rising edges, and outputs that stayed at one level
        through every move."""
        if not self.moves:
            return ["the master inputs never moved"]
        moved = {time: name for time, name, _ in self.moves}
        edges = set(edge_times)
        found = []
        for time, output in log.changes:
            if time < self.moves[0][0]:
                continue
            if time in moved:
                found.append(f"{output.upper()} changed at {time} ps, as {moved[time].upper()} moved")
            elif time not in edges:
                found.append(f"{output.upper()} changed between edges at {time} ps")
        for output in READY_OUTPUTS:
            levels = {outputs[output] for _, _, outputs in self.moves}
            if levels != {0, 1}:
                found.append(f"{output.upper()} read only {sorted(levels)} while the inputs moved")
        return found


def offer_held_beat(port, item, index, problems, what):
    """Offer beat index of item in the coming cycle over the raw master's own W plan, to a port that must not
    take it at the next edge. With WREADY high just before that edge the beat is withdrawn and the edge
    noted, because the raw master has no place for a beat taken there."""

    def drive():
        port.w_offer = True
        port.drive({"wdata": item.words[index], "wstrb": item.strobes[index],
                    "wlast": int(index == item.count - 1), "wvalid": 1})

    def guard():
        if value_of(port.dut.axi_wready) != 0:
            problems.append(f"{what}: WREADY high for beat {index} at edge {port.edge + 1}, where it must wait")
            port.w_offer = False
            port.dut.axi_wvalid.value = 0

    port.at(port.edge, 2, drive)
    port.at(port.edge, CLK_PS - 2, guard)


def lead_with_data(port, item, wait, hold_next, problems, what):
    """Queue a write whose W beats the raw master offers ahead of its address. AWVALID follows wait edges
    after the port takes the first beat, and with hold_next the second beat is offered meanwhile and held
    over the address cycles. Returns the edges on which the write was queued and its address first offered,
    once known, and whether the master had no other write then."""
    marks = {}

    def step(master):
        if "queued" not in marks:
            marks["queued"] = master.edge
            marks["idle"] = master.write_now is None and not master.writes
            # in the data stage the master offers beats and holds the address back
            item.stage = "w"
            master.writes.append(item)
        if item.done:
            master.wvalid_prob = 1.0
            return True
        if item.address_edge is None:
            if item.beats and item.stage != "aw" and master.edge >= item.beats[0][0] + wait:
                item.stage = "aw"
                marks["address"] = master.edge
            master.wvalid_prob = 1.0 if hold_next or not item.beats else 0.0
            if item.stage == "aw" and master.w_holding:
                offer_held_beat(master, item, master.w_next, problems, what)
        else:
            master.wvalid_prob = 1.0
            if master.w_next == item.count:
                item.stage = "b"
        return False

    port.edge_hooks.append(step)
    return marks


def offer_during_response(port, first, item, hold, problems, what):
    """While first waits for its B, with BREADY low for hold edges after its last W beat, offer the first
    beat of item by hand."""

    def step(master):
        if first.done:
            return True
        if first.stage == "b":
            master.bready_prob = 1.0 if master.edge >= first.beats[-1][0] + hold else 0.0
            offer_held_beat(master, item, 0, problems, what)
        return False

    port.edge_hooks.append(step)


def last_pass_edge(item):
    """The edge on which the W register passes the last beat on: the edge after its handshake or after the
    address handshake, whichever is later, with no queue full and no UPDATE waiting."""
    return max(item.beats[-1][0], item.address_edge) + 1


def response_rise(item):
    """The edge on which BVALID rises for a write with nothing waiting. An UPDATE is ready on the edge that
    passes its beat on, its pulse goes out on the next, and its response comes UPD_GAP edges later."""
    if item.address == UPDATE:
        return last_pass_edge(item) + 1 + UPD_GAP
    return last_pass_edge(item)


def wready_problems(log, item, first, last, what):
    """WREADY at edges first to last against the Port rules for one write burst: high while the W register is
    empty and either the burst is open (address taken, WLAST not) or AWREADY is high, and while the register
    passes a beat on at the next edge before the WLAST handshake."""
    taken = [beat[0] for beat in item.beats]
    passes = [max(edge, item.address_edge) + 1 for edge in taken]
    wrong = []
    for edge in range(first, last + 1):
        before = edge - 1
        held = [k for k in range(len(taken)) if taken[k] <= before < passes[k]]
        wlast_taken = len(taken) == item.count and taken[-1] <= before
        if held:
            expected = int(passes[held[0]] == edge and not wlast_taken)
        else:
            opened = item.address_edge <= before and not wlast_taken
            expected = int(opened or log.seen[edge]["awready"] == 1)
        if log.seen[edge]["wready"] != expected:
            wrong.append(f"{edge}: {log.seen[edge]['wready']}")
    if wrong:
        return [f"{what}: WREADY against the rules (edge: seen) {', '.join(wrong[:6])}; beats on {taken}, "
                f"address on {item.address_edge}"]
    return []


def early_write_problems(log, item, marks, what):
    """The edges of a write whose first beat came before its address: the address taken on the first edge
    that offers it, WREADY low from the first beat to the address, the other beats on the edges after the
    address, WREADY by the rules throughout, BVALID and B on time, OKAY."""
    problems = []
    taken = [beat[0] for beat in item.beats]
    first, address = taken[0], item.address_edge
    if address != marks["address"] + 1:
        problems.append(f"{what}: address offered from edge {marks['address'] + 1}, taken on edge {address}")
    if address <= first:
        return problems + [f"{what}: first beat on edge {first}, address on edge {address}"]
    high = log.edges("wready", 1, first + 1, address)
    if high:
        problems.append(f"{what}: WREADY high on edges {high}, between the first beat on edge {first} and the "
                        f"address on edge {address}")
    expected = [first] + [address + k for k in range(1, item.count)]
    if taken != expected:
        problems.append(f"{what}: W beats on edges {taken}, expected {expected}")
    if item.address == UPDATE:
        pulse = log.rise("upd", address)
        if pulse != last_pass_edge(item) + 1:
            problems.append(f"{what}: update pulse on edge {pulse}, beat passed on at edge {last_pass_edge(item)}")
    rise = log.rise("bvalid", first)
    if rise != response_rise(item):
        problems.append(f"{what}: BVALID rose on edge {rise}, expected {response_rise(item)}")
    if item.response_edge != response_rise(item) + 1:
        problems.append(f"{what}: B on edge {item.response_edge} with BREADY high, expected "
                        f"{response_rise(item) + 1}")
    if item.resp != OKAY:
        problems.append(f"{what}: BRESP {item.resp}")
    return problems + wready_problems(log, item, first, item.response_edge, what)


def new_write(rng, address, count, burst, ident):
    if address == UPDATE:
        words = [rng.randrange(NUM_SEGS)]
    else:
        words = [rng.getrandbits(32) for _ in range(count)]
    strobes = [rng.randint(1, 15) for _ in range(count)] if address < UPDATE else [0xF] * count
    return Burst(True, address, count, burst, ident, words, strobes)


async def effect_problems(port, env, image, items, heads, pulses, what):
    """The image, the head's words and the update bus after the writes items, against the model, with heads
    and pulses counted before them."""
    problems = []
    sent = []
    for item in items:
        if item.address == UPDATE:
            value = sum(word << 32 * i for i, word in enumerate(image))
            seg = item.words[0]
            sent.append((seg, value & mask(SEG_BITS[seg][1])))
        elif item.address < UPDATE:
            apply_image_beats(image, item)
    await port.cycles(8)
    words = [word for item in items if item.address >= PKT_IN for word in item.words]
    if env.head_words[heads:] != words:
        problems.append(f"{what}: the head took {[hex(w) for w in env.head_words[heads:]]}, "
                        f"expected {[hex(w) for w in words]}")
    if [pulse[1:] for pulse in env.pulses[pulses:]] != sent:
        problems.append(f"{what}: updates {[(p[1], hex(p[2])) for p in env.pulses[pulses:]]}, "
                        f"expected {[(s, hex(d)) for s, d in sent]}")
    got = [data for data, _ in await port.read(IMAGE, 4)]
    if got != image:
        problems.append(f"{what}: image {[hex(w) for w in got]}, expected {[hex(w) for w in image]}")
    return problems


@cocotb.test(timeout_time=2 * TIMEOUT_US, timeout_unit="us")
async def test_w_before_address(dut):
    """The first W beat of a burst comes before its address: on an idle port it is taken at once and waits,
    WREADY low, until the address, and while a burst waits for its B it is not taken until the B handshake.
    The handshake outputs change only at rising edges while the master's VALIDs and READYs move between
    them."""
    env, port, rng, watch = await start_raw(dut, seed=24)
    port.glitch = False
    port.wvalid_prob = port.bready_prob = port.rready_prob = 1.0
    log = PortLog(dut, port)
    mover = InputMover(dut, port)
    env.flags["source"] = 1
    await port.cycles(4)
    image = [rng.getrandbits(32) for _ in range(4)]
    assert await port.write(IMAGE, image) == OKAY
    assert [data for data, _ in await port.read(IMAGE, 4)] == image
    mover.on = True
    problems = []

    # idle port
    for index, (address, count, burst, wait, hold_next) in enumerate(EARLY_CASES):
        what = f"{count}-beat write at {address:#05x}, AWVALID {wait + 1} cycles after WVALID"
        await port.cycles(3)
        heads, pulses = len(env.head_words), len(env.pulses)
        item = new_write(rng, address, count, burst, index % 16)
        marks = lead_with_data(port, item, wait, hold_next, problems, what)
        await port.finish(item)
        assert marks["idle"], f"{what}: another write was still in the master"
        if log.seen[marks["queued"] + 1]["awready"] != 1:
            problems.append(f"{what}: AWREADY low at edge {marks['queued'] + 1}, the port was meant to be idle")
        if item.beats[0][0] != marks["queued"] + 1:
            problems.append(f"{what}: first beat offered for edge {marks['queued'] + 1}, taken on edge "
                            f"{item.beats[0][0]}")
        problems += early_write_problems(log, item, marks, what)
        problems += await effect_problems(port, env, image, [item], heads, pulses, what)

    # a burst waiting for its B, BREADY low
    for index, ((address, count, burst), (next_address, next_count, next_burst), hold, wait) in \
            enumerate(RESPONSE_WAIT_CASES):
        what = (f"{next_count}-beat write at {next_address:#05x} behind a {count}-beat write at {address:#05x} "
                f"with BREADY low for {hold} edges")
        await port.cycles(3)
        heads, pulses = len(env.head_words), len(env.pulses)
        first = new_write(rng, address, count, burst, 2 * index)
        port.writes.append(first)
        item = new_write(rng, next_address, next_count, next_burst, 2 * index + 1)
        marks = lead_with_data(port, item, wait, False, problems, what)
        offer_during_response(port, first, item, hold, problems, what)
        await port.finish(first)
        await port.finish(item)
        port.bready_prob = 1.0

        last, response = first.beats[-1][0], first.response_edge
        if first.resp != OKAY or response != max(response_rise(first), last + hold) + 1:
            problems.append(f"{what}: first B on edge {response} with BRESP {first.resp}, expected OKAY on edge "
                            f"{max(response_rise(first), last + hold) + 1}")
        high = log.edges("wready", 1, last + 1, response) + log.edges("awready", 1, last + 1, response)
        if high:
            problems.append(f"{what}: WREADY or AWREADY high on edges {sorted(set(high))}, between the last W beat "
                            f"on edge {last} and the B handshake on edge {response}")
        if item.beats[0][0] <= response:
            problems.append(f"{what}: first beat of the next write on edge {item.beats[0][0]}, B on edge {response}")
        problems += wready_problems(log, first, first.address_edge, response, f"{what}, first write")
        problems += wready_problems(log, item, last + 2, item.beats[0][0] - 1, what)
        problems += early_write_problems(log, item, marks, what)
        problems += await effect_problems(port, env, image, [first, item], heads, pulses, what)

    # R and AR waiting, RREADY low
    port.rready_prob = 0.0
    read = port.start_read(view_address(3, 0), 8, ident=5)
    await port.cycles(12)
    port.rready_prob = 1.0
    await port.finish(read)
    expected = [register_read(env, image, view_address(3, k), 0) for k in range(8)]
    got = [(data, resp) for _, _, data, resp, _ in read.beats]
    if got != expected:
        problems.append(f"segment 3 view read with RREADY low: {got}, expected {expected}")
    await port.cycles(4)

    mover.on = False
    await port.cycles(2)
    problems += mover.problems(log, port.edge_times)
    problems += [f"master: {violation}" for violation in port.violations]
    assert not problems, f"{len(problems)} problems: " + "; ".join(problems[:10])
    watch.check()
