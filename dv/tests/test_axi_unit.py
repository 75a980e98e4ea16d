"""fr_axi alone: register map, update bus, packet queues and resets, checked against the AXI access
specification with the cocotbext-axi master."""
import logging
import random
from collections import deque

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import FallingEdge, RisingEdge
from cocotbext.axi import AxiBurstType, AxiBus, AxiMaster

import fr_runner

# figures from the specification
OKAY = 0
SLVERR = 2
UPD_GAP = 4
IN_DEPTH = 4
IDCODE = 0x1F0DF001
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
    """

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.cycle = 0
        self.hooks = []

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
                seg, data = self.tap_now
                self.tap_data = data
                dut.tap_wr_data.value = data
                dut.tap_wr_valid.value = 1 << seg
                self.tap_arrivals.append((cycle, seg, data & mask(SEG_BITS[seg][1])))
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


async def start(dut, seed=1):
    rng = random.Random(seed)
    cocotb.start_soon(Clock(dut.clk, CLK_NS, unit="ns").start())
    dut.rst_n.value = 0
    dut.axi_rst_n.value = 0
    dut.axi_en.value = 1
    env = Env(dut, rng)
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


@cocotb.test(timeout_time=TIMEOUT_US, timeout_unit="us")
async def test_tap_merge(dut):
    """TAP updates on the bus: straight through when it is free, through the slot inside the gap and
    ahead of a waiting UPDATE, and first on a tie."""
    env, port, rng = await start(dut, seed=6)

    # a lone TAP update goes out in the next cycle
    for seg in range(NUM_SEGS):
        data = rng.getrandbits(114)
        env.tap_now = (seg, data)
        await env.cycles(UPD_GAP + 2)
        arrival = env.tap_arrivals[-1]
        assert env.pulses[-1] == (arrival[0] + 1, seg, data & mask(SEG_BITS[seg][1]))

    # two TAP updates inside the gap: the second waits and goes when the gap ends
    env.tap_now = (2, rng.getrandbits(114))
    await env.cycles(2)
    env.tap_now = (4, rng.getrandbits(114))
    await env.cycles(UPD_GAP + 3)
    first, second = env.tap_arrivals[-2:]
    assert [p[:2] for p in env.pulses[-2:]] == [(first[0] + 1, 2), (first[0] + 1 + UPD_GAP, 4)]
    assert env.pulses[-1][2] == second[2]

    # A TAP update inside the gap after an UPDATE pulse goes ahead of the next UPDATE beat.
    image = [rng.getrandbits(32) for _ in range(4)]
    assert await port.write(IMAGE, image) == OKAY
    value = sum(w << 32 * i for i, w in enumerate(image))
    count = len(env.pulses)
    tap_data = rng.getrandbits(114)

    def tap_after_first_pulse(e):
        if len(e.pulses) > count:
            e.tap_now = (6, tap_data)
            return True
        return False

    env.hooks.append(tap_after_first_pulse)
    assert await port.write(UPDATE, [3, 1], burst=FIXED) == OKAY
    pulses = env.pulses[count:]
    assert [p[1] for p in pulses] == [3, 6, 1]
    assert pulses[1][2] == tap_data & mask(SEG_BITS[6][1])
    assert pulses[2][2] == value & mask(SEG_BITS[1][1])
    assert pulses[1][0] == pulses[0][0] + UPD_GAP and pulses[2][0] == pulses[1][0] + UPD_GAP

    # A TAP update arriving in the cycle the UPDATE becomes ready goes first.
    count = len(env.pulses)
    w_count = len(env.w_beats)
    tap_data = rng.getrandbits(114)

    def tap_on_ready(e):
        if len(e.w_beats) > w_count:
            if e.cycle == e.w_beats[w_count][0] + 1:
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

    # random TAP traffic at the crossing's pace under back-to-back UPDATE writes
    count = len(env.pulses)
    taps = len(env.tap_arrivals)
    sent = []

    async def tap_traffic():
        for _ in range(12):
            await env.cycles(rng.randint(6, 20))
            env.tap_now = (rng.randrange(NUM_SEGS), rng.getrandbits(114))

    traffic = cocotb.start_soon(tap_traffic())
    for _ in range(12):
        seg = rng.randrange(NUM_SEGS)
        sent.append(seg)
        await port.update(seg)
    await traffic
    await env.cycles(10)
    pulses = env.pulses[count:]
    arrivals = env.tap_arrivals[taps:]
    assert all(b[0] - a[0] >= UPD_GAP for a, b in zip(pulses, pulses[1:]))
    assert len(pulses) == len(sent) + len(arrivals)
    # every TAP update is sent within UPD_GAP cycles of its arrival, in order
    tap_pulses = []
    for cycle, seg, data in arrivals:
        match = [p for p in pulses if cycle < p[0] <= cycle + UPD_GAP and p[1] == seg and p[2] == data]
        assert match, f"TAP update to segment {seg} at {cycle} not sent in time"
        tap_pulses.append(match[0])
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
    write = cocotb.start_soon(port.write(PKT_IN, [rng.getrandbits(32) for _ in range(6)]))
    await env.cycles(30)
    assert not write.done(), "WREADY must stay low while PKT_IN is full"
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


def wait_update(seg, data=0):
    """A hook that keeps the update bus busy with TAP updates for a while, so an UPDATE write waits."""
    state = {"left": 8}

    def hook(e):
        if e.cycle % UPD_GAP == 0:
            e.tap_now = (seg, data)
            state["left"] -= 1
        return state["left"] == 0

    return hook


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
    # a beat of the cycles before the port sees rst_n can read any mix of the old word and the reset zero
    cycles = [b[0] for b in env.r_beats if b[1] == 5][-64:]
    assert all(d == 1 or (d == 0 and cycle >= fall) for (d, _), cycle in zip(okay, cycles))
    assert [d for d, _ in await port.read(IMAGE, 4)] == [0, 0, 0, 0], "no beat after the reset is written"
    expect_beats(await port.read(ID, 1, arid=5), [(IDCODE, OKAY)], "next read on the same ID")

    # an UPDATE waiting for its pulse behind TAP traffic, and one waiting for its response
    for wait_pulse in (True, False):
        await env.cycles(10)
        count = len(env.pulses)
        beats = len(env.w_beats)
        if wait_pulse:
            env.hooks.append(wait_update(0))
            await env.cycles(2)
        write = cocotb.start_soon(port.update(2, expect=SLVERR))
        await env.wait_for(lambda: len(env.w_beats) > beats)
        if wait_pulse:
            await env.cycles(3)
        else:
            await env.wait_for(lambda: any(p[1] == 2 for p in env.pulses[count:]))
        await core_reset(2)
        await write
        await env.cycles(UPD_GAP * 10)
        axi = [p for p in env.pulses[count:] if p[1] == 2]
        assert len(axi) == int(not wait_pulse)

    # the TAP update waiting in the slot is dropped
    count = len(env.pulses)
    plan = deque([lambda e: setattr(e, "tap_now", (3, 1)), lambda e: setattr(e, "tap_now", (4, 1)),
                  assert_core_reset])

    def run_plan(e):
        plan.popleft()(e)
        return not plan

    env.hooks.append(run_plan)
    await env.cycles(4)
    await release_core_reset(2)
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
    assert len(env.w_beats) == IN_DEPTH
    await port_reset()
    env.ready_prob = 1.0
    await env.cycles(10)
    assert env.head_words == words[:IN_DEPTH]
    assert await port.read_word(IN_TAKEN) == IN_DEPTH

    # PKT_OUT words stay, less at most the one a read beat had fetched
    words = [rng.getrandbits(32) for _ in range(10)]
    env.ret_words.extend(words)
    await env.wait_for(lambda: not env.ret_words)
    set_r_stalls(port, iter(lambda: True, None))
    port.master.init_read(PKT_OUT, 4)
    await env.cycles(8)
    assert int(dut.axi_rvalid.value) == 1
    await port_reset()
    set_r_stalls(port, None)
    beats = await port.read(PKT_OUT, 10)
    assert [d for d, r in beats if r == OKAY] in (words, words[1:])

    # an UPDATE whose pulse waits is dropped
    count = len(env.pulses)
    beats = len(env.w_beats)
    env.hooks.append(wait_update(0))
    await env.cycles(2)
    port.master.init_write(UPDATE, words_to_bytes([4]))
    await env.wait_for(lambda: len(env.w_beats) > beats)
    await env.cycles(2)
    await port_reset(2)
    await env.cycles(UPD_GAP * 10)
    assert all(p[1] == 0 for p in env.pulses[count:])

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
        # a burst with no UPDATE beat is answered in the cycle after its last beat
        assert env.b_beats[-1][0] == env.w_beats[-1][0] + 1, \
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


def test_axi_unit():
    build_dir = fr_runner.build("axi_unit", "fr_axi", tb_models=False)
    fr_runner.run_checked(build_dir, "fr_axi", "test_axi_unit", seed=21)


def test_axi_unit_small_out():
    """A PKT_OUT of 5 words, whose pointers wrap at a depth that is no power of two."""
    build_dir = fr_runner.build("axi_unit_ret5", "fr_axi", tb_models=False, parameters={"RET_DEPTH": 5})
    fr_runner.run_checked(build_dir, "fr_axi", "test_axi_unit", seed=22, testcase=["test_pkt_out"])
