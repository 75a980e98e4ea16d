"""fr_tap alone: TAP instructions, segment network and the clk-side update port."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, First, RisingEdge, Timer
from cocotb.utils import get_sim_time

import fr_runner
from fr_jtag import (
    ACTION_BITS,
    IDCODE_DEFAULT,
    IR_BYPASS,
    IR_CAPTURE,
    IR_SEGNET,
    NUM_SEGS,
    SEG_CAP,
    SEG_FUSE,
    SEG_HOST,
    SEG_LBIST,
    SEG_MBIST,
    SEG_TOP,
    SEGMENTS,
    FrJtag,
    reset_write_fields,
)

READ_PORTS = ["seg_top_rd", "seg_host_rd", "seg_cap_rd", "seg_mbist_rd", "seg_bira_rd", "seg_fuse_rd",
              "seg_lbist_rd"]
ALL_OPEN = (1 << NUM_SEGS) - 1
# update crossing pace with clk at 533 MHz: the i-th queued update of a scan is taken on TCK edge 6i - 4
PACE = 6


class ClkSide:
    """Stands for the clk-side units: keeps write fields and records every update."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.fields = [reset_write_fields(seg) for seg in range(NUM_SEGS)]
        self.status = [0] * NUM_SEGS
        self.updates = []
        self.times = []
        for seg in range(NUM_SEGS):
            self.status[seg] = rng.getrandbits(SEGMENTS[seg][0])
        self.drive()

    def read_view(self, seg):
        write_bits = SEGMENTS[seg][1]
        value = self.status[seg] & ~((1 << write_bits) - 1)
        return value | self.fields[seg]

    def drive(self):
        for seg in range(NUM_SEGS):
            getattr(self.dut, READ_PORTS[seg]).value = self.read_view(seg)

    def reset(self):
        self.fields = [reset_write_fields(seg) for seg in range(NUM_SEGS)]
        self.drive()

    async def monitor(self):
        while True:
            await RisingEdge(self.dut.clk)
            if self.dut.rst_n.value != 1:
                continue
            valid = int(self.dut.tap_wr_valid.value)
            if not valid:
                continue
            data = int(self.dut.tap_wr_data.value)
            for seg in range(NUM_SEGS):
                if valid >> seg & 1:
                    write_bits = SEGMENTS[seg][1]
                    value = data & ((1 << write_bits) - 1)
                    self.updates.append((seg, value))
                    self.times.append(get_sim_time("ps"))
                    keep = value
                    for bit in ACTION_BITS[seg]:
                        keep &= ~(1 << bit)
                    self.fields[seg] = keep
            self.drive()


async def tdo_en_monitor(dut, errors):
    """Follow the TAP state from TMS and check tdo_en against it."""
    state = "TLR"
    table = {
        "TLR": ("RTI", "TLR"), "RTI": ("RTI", "SELDR"), "SELDR": ("CAPDR", "SELIR"),
        "CAPDR": ("SHDR", "EX1DR"), "SHDR": ("SHDR", "EX1DR"), "EX1DR": ("PADR", "UPDR"),
        "PADR": ("PADR", "EX2DR"), "EX2DR": ("SHDR", "UPDR"), "UPDR": ("RTI", "SELDR"),
        "SELIR": ("CAPIR", "TLR"), "CAPIR": ("SHIR", "EX1IR"), "SHIR": ("SHIR", "EX1IR"),
        "EX1IR": ("PAIR", "UPIR"), "PAIR": ("PAIR", "EX2IR"), "EX2IR": ("SHIR", "UPIR"),
        "UPIR": ("RTI", "SELDR"),
    }
    while True:
        trst_edge = FallingEdge(dut.trst_n)
        fired = await First(RisingEdge(dut.tck), trst_edge)
        if fired is trst_edge:
            state = "TLR"
            continue
        if dut.trst_n.value != 1:
            state = "TLR"
            if dut.tdo_en.value != 0:
                errors.append("tdo_en high during trst_n")
            continue
        expected = 1 if state in ("SHDR", "SHIR") else 0
        if int(dut.tdo_en.value) != expected:
            errors.append(f"tdo_en {int(dut.tdo_en.value)} in {state}")
        state = table[state][int(dut.tms.value)]


async def setup(dut, seed):
    rng = random.Random(seed)
    # both resets start high so that their falling edge is seen
    dut.trst_n.value = 1
    dut.rst_n.value = 1
    await Timer(1, unit="ns")
    dut.trst_n.value = 0
    dut.rst_n.value = 0
    dut.tms.value = 1
    dut.tdi.value = 0
    dut.tck.value = 0
    side = ClkSide(dut, rng)
    cocotb.start_soon(Clock(dut.clk, 1876, unit="ps").start())
    jtag = FrJtag(dut)
    await ClockCycles(dut.clk, 10)
    dut.rst_n.value = 1
    await jtag.trst()
    cocotb.start_soon(side.monitor())
    errors = []
    cocotb.start_soon(tdo_en_monitor(dut, errors))
    await ClockCycles(dut.clk, 5)
    return jtag, side, rng, errors


async def settle_updates(jtag, side, quiet=32, limit=800):
    """Run TCK until no update has reached the clk side for quiet cycles."""
    seen = len(side.updates)
    still = 0
    for _ in range(limit // 8):
        await jtag.idle(8)
        if len(side.updates) == seen:
            still += 8
            if still >= quiet:
                return
        else:
            seen = len(side.updates)
            still = 0
    raise AssertionError("updates keep arriving")


def check_delivery(jtag, new, seg, value):
    """The written segment gets exactly value; other open segments only their own fields."""
    mine = [v for s, v in new if s == seg]
    assert mine == [value], f"segment {seg}: delivered {mine}, wrote {value:#x}"
    for other, delivered in new:
        if other != seg:
            assert delivered == jtag.shadow[other], (
                f"segment {other} got {delivered:#x} while its fields are {jtag.shadow[other]:#x}")


@cocotb.test()
async def test_idcode(dut):
    jtag, side, rng, errors = await setup(dut, 1)

    # instruction after trst_n is IDCODE
    value = await jtag.scan_dr_only(32)
    assert value == IDCODE_DEFAULT, f"DR after reset {value:#x}"

    value = await jtag.idcode()
    assert jtag.last_ir_capture == IR_CAPTURE, f"IR capture {jtag.last_ir_capture:#06b}"
    assert value == IDCODE_DEFAULT, f"IDCODE {value:#x}"

    # Test-Logic-Reset by TMS alone also selects IDCODE
    await jtag.bypass(0, 1)
    await jtag.tlr()
    value = await jtag.scan_dr_only(32)
    assert value == IDCODE_DEFAULT, f"DR after TMS reset {value:#x}"
    assert not errors, errors[:5]


@cocotb.test()
async def test_bypass(dut):
    jtag, side, rng, errors = await setup(dut, 2)
    for ir in [IR_BYPASS, 0b0000, 0b0010, 0b0101, 0b1110, 0b1010]:
        pattern = rng.getrandbits(24)
        captured = await jtag.bypass(pattern, 25, ir=ir)
        assert captured == (pattern << 1) & ((1 << 25) - 1), (
            f"IR {ir:04b}: shifted {pattern:#x}, got {captured:#x}")
    assert not side.updates, f"BYPASS made updates {side.updates}"
    assert not errors, errors[:5]


@cocotb.test()
async def test_snapshot(dut):
    jtag, side, rng, errors = await setup(dut, 3)
    for _ in range(4):
        side.status[SEG_TOP] = rng.getrandbits(32)
        side.drive()
        await jtag.idle(16)
        value = await jtag.snapshot()
        expected = side.read_view(SEG_TOP)
        assert value == expected, f"SNAPSHOT {value:#x}, top segment {expected:#x}"
    assert not side.updates, f"SNAPSHOT made updates {side.updates}"
    assert not errors, errors[:5]


@cocotb.test()
async def test_segment_open_close(dut):
    jtag, side, rng, errors = await setup(dut, 4)
    length = await jtag.probe_length()
    assert length == NUM_SEGS, f"closed network is {length} bits"

    masks = [1 << SEG_MBIST, 0b0100001, 0b0111111, 0b0010100, 1 << SEG_LBIST, 0b1000001, 0b1111111,
             0b1010100, 0b0111111, 0]
    for mask in masks:
        await jtag.open(mask)
        length = await jtag.probe_length()
        expected = NUM_SEGS + sum(SEGMENTS[s][0] for s in range(NUM_SEGS) if mask >> s & 1)
        assert length == expected, f"open mask {mask:07b}: chain {length} bits, expected {expected}"
    assert not errors, errors[:5]


@cocotb.test()
async def test_segment_write_read(dut):
    jtag, side, rng, errors = await setup(dut, 5)
    await jtag.open(ALL_OPEN)
    for round_index in range(2):
        for seg in range(NUM_SEGS):
            write_bits = SEGMENTS[seg][1]
            value = rng.getrandbits(write_bits)
            for bit in ACTION_BITS[seg]:
                value &= ~(1 << bit)
            if value == jtag.shadow[seg]:
                value ^= 1 << (write_bits - 1)
            count_before = int(dut.tap_upd_count.value)
            before = len(side.updates)
            await jtag.write_seg(seg, value, settle=0)
            await settle_updates(jtag, side)
            new_updates = side.updates[before:]
            check_delivery(jtag, new_updates, seg, value)
            count_after = int(dut.tap_upd_count.value)
            assert (count_after - count_before) % 16 == len(new_updates) % 16, (
                f"segment {seg}: tap_upd_count {count_before} -> {count_after}, "
                f"{len(new_updates)} updates reached the clk side")

            # read view: status bits from the unit, write fields as written
            side.status[seg] = rng.getrandbits(SEGMENTS[seg][0])
            side.drive()
            captured = await jtag.read_seg(seg, settle=16)
            await settle_updates(jtag, side)
            assert captured == side.read_view(seg), (
                f"segment {seg}: captured {captured:#x}, read view {side.read_view(seg):#x}")

    # two segments in one scan
    values = {SEG_CAP: jtag.shadow[SEG_CAP] ^ 0x3, SEG_FUSE: jtag.shadow[SEG_FUSE] ^ 0x4}
    before = len(side.updates)
    await jtag.segnet(values)
    await settle_updates(jtag, side)
    new_updates = side.updates[before:]
    for seg, value in values.items():
        assert [v for s, v in new_updates if s == seg] == [value], new_updates
    assert not errors, errors[:5]


@cocotb.test()
async def test_action_bit_alone(dut):
    jtag, side, rng, errors = await setup(dut, 6)
    await jtag.open(1 << SEG_MBIST)
    # START with every field unchanged still reaches the unit
    await jtag.write_seg(SEG_MBIST, jtag.shadow[SEG_MBIST] | 1, settle=0)
    await settle_updates(jtag, side)
    assert side.updates == [(SEG_MBIST, 1)], side.updates
    assert not errors, errors[:5]


@cocotb.test()
async def test_noop_update_counted(dut):
    """An update that changes nothing still reaches the clk side and counts in UPD_COUNT."""
    jtag, side, rng, errors = await setup(dut, 7)
    await jtag.open(1 << SEG_CAP)
    await settle_updates(jtag, side)
    count = int(dut.tap_upd_count.value)
    before = len(side.updates)
    for _ in range(3):
        await jtag.segnet()
        await settle_updates(jtag, side)
    new_updates = side.updates[before:]
    assert new_updates == [(SEG_CAP, jtag.shadow[SEG_CAP])] * 3, new_updates
    assert (int(dut.tap_upd_count.value) - count) % 16 == 3, "UPD_COUNT does not count every delivered update"
    assert not errors, errors[:5]


@cocotb.test()
async def test_trst_mid_scan(dut):
    jtag, side, rng, errors = await setup(dut, 8)
    await jtag.open(0b001100)

    # trst_n in the middle of a SEGNET shift, after the first few bits
    value = rng.getrandbits(64)
    task = cocotb.start_soon(jtag.segnet({SEG_CAP: value}))
    for _ in range(40):
        await FallingEdge(dut.tck)
    dut.trst_n.value = 0
    await Timer(1, unit="ns")
    assert int(dut.tdo_en.value) == 0, "tdo_en high while trst_n is low"
    task.cancel()
    jtag.driver.clock_gated = False
    await Timer(100, unit="ns")
    assert int(dut.tdo_en.value) == 0, "tdo_en high while trst_n is low"
    dut.trst_n.value = 1
    jtag.after_tap_reset()

    # first access after the reset: IDCODE selected, network closed
    assert (await jtag.scan_dr_only(32)) == IDCODE_DEFAULT
    await jtag.idle(16)
    assert not side.updates, f"update left the TCK side during trst_n: {side.updates}"
    assert (await jtag.probe_length()) == NUM_SEGS, "insertion bits not closed by trst_n"

    # an access whose first TCK edge comes half a period after trst_n rises, with TMS already low
    await jtag.open(0b000100)
    value, tdo_en_low = await jtag.trst_then_dr(32)
    assert tdo_en_low, "tdo_en high while trst_n is low"
    assert value == IDCODE_DEFAULT, f"DR scan from the first TCK edge after trst_n: {value:#x}"
    assert (await jtag.probe_length()) == NUM_SEGS, "insertion bits not closed by trst_n"
    assert not errors, errors[:5]


@cocotb.test()
async def test_clk_reset_mid_update(dut):
    jtag, side, rng, errors = await setup(dut, 9)
    await jtag.open(1 << SEG_CAP)
    for delay in [0, 2, 5, 9, 20]:
        before = len(side.updates)
        value = jtag.shadow[SEG_CAP] ^ (1 << (delay % 40))
        await jtag.segnet({SEG_CAP: value})
        await ClockCycles(dut.clk, delay)
        dut.rst_n.value = 0
        await ClockCycles(dut.clk, 3)
        dut.rst_n.value = 1
        side.reset()
        jtag.after_clk_reset()
        await settle_updates(jtag, side)
        # delivered whole or lost, never a partial value
        delivered = side.updates[before:]
        assert delivered in ([], [(SEG_CAP, value)]), f"delay {delay}: {delivered}"
        assert int(dut.tap_upd_count.value) in (0, 1), f"tap_upd_count {int(dut.tap_upd_count.value)}"

        # the next update goes through
        before = len(side.updates)
        value = rng.getrandbits(53) & ~(1 << 52)
        await jtag.segnet({SEG_CAP: value})
        await settle_updates(jtag, side)
        assert side.updates[before:] == [(SEG_CAP, value)], side.updates[before:]
        side.fields[SEG_CAP] = value
        side.drive()

    # an access in the first clk cycle after reset: update sent while rst_n is low
    before = len(side.updates)
    dut.rst_n.value = 0
    value = jtag.shadow[SEG_CAP] ^ 0x10
    await jtag.segnet({SEG_CAP: value})
    side.reset()
    jtag.after_clk_reset()
    await RisingEdge(dut.clk)
    dut.rst_n.value = 1
    await settle_updates(jtag, side)
    delivered = side.updates[before:]
    assert delivered in ([], [(SEG_CAP, value)]), delivered
    assert not errors, errors[:5]


def spec_reset_view(seg):
    """A segment's read view while clk is in reset: write fields at reset, CLK_RESET_SEEN and the
    UNCONFIGURED bits of the top and host segments set, every other bit 0."""
    value = reset_write_fields(seg)
    if seg == SEG_TOP:
        value |= 1 << 8 | 1 << 19
    if seg == SEG_HOST:
        value |= 1 << 57
    return value


def new_write(rng, jtag, seg):
    """Random write bits with no action bit, differing from the segment's fields."""
    write_bits = SEGMENTS[seg][1]
    value = rng.getrandbits(write_bits)
    for bit in ACTION_BITS[seg]:
        value &= ~(1 << bit)
    if value == jtag.shadow[seg]:
        value ^= 1 << (write_bits - 1)
    return value


@cocotb.test()
async def test_lbist_write_whole(dut):
    """Every one of the 114 LBIST write bits crosses in one update, alone and beside the fuse segment."""
    jtag, side, rng, errors = await setup(dut, 10)
    await jtag.open(1 << SEG_LBIST)
    write_bits = SEGMENTS[SEG_LBIST][1]
    ones = (1 << write_bits) - 1
    values = [ones, 0, int("01" * (write_bits // 2), 2), int("10" * (write_bits // 2), 2), 1 << (write_bits - 1),
              1 << 2, 1 << 81 | 1 << 82]
    values += [rng.getrandbits(write_bits) for _ in range(4)]
    for value in values:
        before = len(side.updates)
        # the register bits above the write fields are shifted in too and change nothing
        await jtag.write_seg(SEG_LBIST, value | rng.getrandbits(SEGMENTS[SEG_LBIST][0]) >> write_bits << write_bits,
                             settle=0)
        await settle_updates(jtag, side)
        assert side.updates[before:] == [(SEG_LBIST, value)], (
            f"wrote {value:#x}, delivered {[(s, hex(v)) for s, v in side.updates[before:]]}")

        side.status[SEG_LBIST] = rng.getrandbits(SEGMENTS[SEG_LBIST][0])
        side.drive()
        captured = await jtag.read_seg(SEG_LBIST, settle=16)
        await settle_updates(jtag, side)
        assert captured == side.read_view(SEG_LBIST), (
            f"LBIST captured {captured:#x}, read view {side.read_view(SEG_LBIST):#x}")

    # the fuse and LBIST segments in one scan cross in index order, each whole
    await jtag.open(1 << SEG_FUSE | 1 << SEG_LBIST)
    await settle_updates(jtag, side)
    writes = {SEG_FUSE: new_write(rng, jtag, SEG_FUSE), SEG_LBIST: ones}
    before = len(side.updates)
    await jtag.segnet(writes)
    await settle_updates(jtag, side)
    assert side.updates[before:] == [(SEG_FUSE, writes[SEG_FUSE]), (SEG_LBIST, ones)], side.updates[before:]
    assert not errors, errors[:5]


@cocotb.test()
async def test_queue_order_and_pace(dut):
    """One scan writes all seven segments: they cross lowest index first, LBIST last, the i-th taken on
    TCK edge 6i - 4 after Update-DR and delivered before edge 6i - 3, all within 39 TCK cycles."""
    jtag, side, rng, errors = await setup(dut, 11)
    await jtag.open(ALL_OPEN)
    await settle_updates(jtag, side)
    for round_index in range(2):
        writes = {seg: new_write(rng, jtag, seg) for seg in range(NUM_SEGS)}
        vector, length = jtag.segnet_vector(writes)
        tms, tdi = jtag.ir_sequence(IR_SEGNET)
        dr_tms, dr_tdi, _, update_edge = jtag.dr_sequence(length, vector)
        update_edge += len(tms)
        tms += dr_tms + [0] * (PACE * NUM_SEGS + 16)
        tdi += dr_tdi + [0] * (PACE * NUM_SEGS + 16)
        rises = []
        before = len(side.updates)
        await jtag.bitbang(tms, tdi, lambda index: rises.append(get_sim_time("ps")))
        jtag.synced_idle()
        for seg, value in writes.items():
            jtag.shadow[seg] = value
        delivered = side.updates[before:]
        times = side.times[before:]
        assert delivered == [(seg, writes[seg]) for seg in range(NUM_SEGS)], (
            f"round {round_index}: delivered {[(s, hex(v)) for s, v in delivered]}")
        for i, when in enumerate(times, 1):
            taken = rises[update_edge + PACE * i - 4]
            limit = rises[update_edge + PACE * i - 3]
            assert taken < when < limit, (
                f"round {round_index}: update {i} (segment {i - 1}) seen on clk at {when} ps, expected after "
                f"TCK edge {PACE * i - 4} ({taken} ps) and before edge {PACE * i - 3} ({limit} ps)")
    assert not errors, errors[:5]


@cocotb.test()
async def test_queue_in_clk_reset(dut):
    """Updates queued while rst_n is low wait and then cross lowest index first. An LBIST update written
    again before it crosses keeps only the newer value, which crosses last."""
    jtag, side, rng, errors = await setup(dut, 12)
    first_open = 1 << SEG_MBIST | 1 << SEG_FUSE | 1 << SEG_LBIST
    await jtag.open(first_open)
    await settle_updates(jtag, side)

    dut.rst_n.value = 0
    side.reset()
    jtag.after_clk_reset()
    in_reset = []

    async def watch():
        while True:
            await RisingEdge(dut.clk)
            if int(dut.tap_wr_valid.value):
                in_reset.append(int(dut.tap_wr_valid.value))

    watcher = cocotb.start_soon(watch())
    older = {seg: new_write(rng, jtag, seg) for seg in (SEG_MBIST, SEG_FUSE, SEG_LBIST)}
    await jtag.segnet(older, next_open=1 << SEG_CAP | 1 << SEG_LBIST)
    await jtag.idle(16)
    newer = {SEG_CAP: new_write(rng, jtag, SEG_CAP), SEG_LBIST: new_write(rng, jtag, SEG_LBIST)}
    await jtag.segnet(newer)
    await jtag.idle(16)
    watcher.cancel()
    assert not in_reset, f"tap_wr_valid {in_reset} while rst_n was low"

    before = len(side.updates)
    dut.rst_n.value = 1
    await settle_updates(jtag, side)
    expected = [(SEG_CAP, newer[SEG_CAP]), (SEG_MBIST, older[SEG_MBIST]), (SEG_FUSE, older[SEG_FUSE]),
                (SEG_LBIST, newer[SEG_LBIST])]
    assert side.updates[before:] == expected, (
        f"delivered {[(s, hex(v)) for s, v in side.updates[before:]]}, expected {[(s, hex(v)) for s, v in expected]}")
    assert int(dut.tap_upd_count.value) == len(expected), f"tap_upd_count {int(dut.tap_upd_count.value)}"
    assert not errors, errors[:5]


@cocotb.test()
async def test_reset_view(dut):
    """While rst_n is low every segment, LBIST included, reads the clk side's reset state, and after it the
    live read views again."""
    jtag, side, rng, errors = await setup(dut, 13)
    await jtag.open(ALL_OPEN)
    await settle_updates(jtag, side)
    for _ in range(2):
        for seg in range(NUM_SEGS):
            side.status[seg] = rng.getrandbits(SEGMENTS[seg][0])
        side.drive()
        await jtag.idle(16)
        captured = await jtag.segnet()
        await settle_updates(jtag, side)
        for seg in range(NUM_SEGS):
            assert captured[seg] == side.read_view(seg), (
                f"segment {seg} captured {captured[seg]:#x}, live view {side.read_view(seg):#x}")

        # the read ports keep their status through the reset, as the units' would not
        dut.rst_n.value = 0
        side.reset()
        jtag.after_clk_reset()
        await jtag.idle(2)
        captured = await jtag.segnet()
        for seg in range(NUM_SEGS):
            assert captured[seg] == spec_reset_view(seg), (
                f"segment {seg} in clk reset captured {captured[seg]:#x}, reset state {spec_reset_view(seg):#x}")
        await ClockCycles(dut.clk, 20)
        dut.rst_n.value = 1
        await settle_updates(jtag, side)
    assert not errors, errors[:5]


def test_tap_unit():
    build_dir = fr_runner.build("vmem/tap_unit", "fr_tap", tb_models=False, bind_checkers=True)
    fr_runner.run_checked(build_dir, "fr_tap", "test_tap_unit", seed=11)
