"""fr_tap alone: TAP instructions, segment network and the clk-side update port."""
import random

import cocotb
from cocotb.clock import Clock
from cocotb.triggers import ClockCycles, FallingEdge, First, RisingEdge, Timer

import fr_runner
from fr_jtag import (
    ACTION_BITS,
    IDCODE_DEFAULT,
    IR_BYPASS,
    IR_CAPTURE,
    NUM_SEGS,
    SEG_CAP,
    SEG_FUSE,
    SEG_MBIST,
    SEG_TOP,
    SEGMENTS,
    FrJtag,
    reset_write_fields,
)

READ_PORTS = ["seg_top_rd", "seg_host_rd", "seg_cap_rd", "seg_mbist_rd", "seg_bira_rd", "seg_fuse_rd"]
WR_MAX = 62


class ClkSide:
    """Stands for the clk-side units: keeps write fields and records every update."""

    def __init__(self, dut, rng):
        self.dut = dut
        self.rng = rng
        self.fields = [reset_write_fields(seg) for seg in range(NUM_SEGS)]
        self.status = [0] * NUM_SEGS
        self.updates = []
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
    assert length == 6, f"closed network is {length} bits"

    for mask in [1 << SEG_MBIST, 0b100001, 0b111111, 0b010100, 0]:
        await jtag.open(mask)
        length = await jtag.probe_length()
        expected = 6 + sum(SEGMENTS[s][0] for s in range(NUM_SEGS) if mask >> s & 1)
        assert length == expected, f"open mask {mask:06b}: chain {length} bits, expected {expected}"
    assert not errors, errors[:5]


@cocotb.test()
async def test_segment_write_read(dut):
    jtag, side, rng, errors = await setup(dut, 5)
    await jtag.open(0b111111)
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
    assert (await jtag.probe_length()) == 6, "insertion bits not closed by trst_n"

    # an access whose first TCK edge comes half a period after trst_n rises, with TMS already low
    await jtag.open(0b000100)
    value, tdo_en_low = await jtag.trst_then_dr(32)
    assert tdo_en_low, "tdo_en high while trst_n is low"
    assert value == IDCODE_DEFAULT, f"DR scan from the first TCK edge after trst_n: {value:#x}"
    assert (await jtag.probe_length()) == 6, "insertion bits not closed by trst_n"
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


def test_tap_unit():
    build_dir = fr_runner.build("vmem/tap_unit", "fr_tap", tb_models=False, bind_checkers=True)
    fr_runner.run_checked(build_dir, "fr_tap", "test_tap_unit", seed=11)
