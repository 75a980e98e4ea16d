"""TAP and segment network at the top: instructions, segment reset values, updates and refusals."""
import random

import cocotb
from cocotb.triggers import ClockCycles

from fr_jtag import (
    IDCODE_DEFAULT,
    HOST_CREDIT_WAIT,
    HOST_KEEP,
    HOST_KEEP_ACTIVE,
    HOST_PENDING,
    HOST_SOURCE,
    HOST_SOURCE_ACTIVE,
    IR_CAPTURE,
    NUM_SEGS,
    SEG_BIRA,
    SEG_CAP,
    SEG_FUSE,
    SEG_HOST,
    SEG_LBIST,
    SEG_MBIST,
    SEG_TOP,
    SEGMENTS,
    field,
    reset_write_fields,
)
from test_mem_top import MemBench, finish, run_top, solid_program, wait_level


@cocotb.test()
async def test_idcode_bypass_snapshot(dut):
    bench = MemBench(dut)
    await bench.start()
    jtag = bench.jtag
    problems = []
    value = await jtag.scan_dr_only(32)
    if value != IDCODE_DEFAULT:
        problems.append(f"DR after reset {value:#x}")
    value = await jtag.idcode()
    if value != IDCODE_DEFAULT or jtag.last_ir_capture != IR_CAPTURE:
        problems.append(f"IDCODE {value:#x}, IR capture {jtag.last_ir_capture:#06b}")
    rng = random.Random(7)
    for ir in (0b1111, 0b0000, 0b0111):
        pattern = rng.getrandbits(20)
        captured = await jtag.bypass(pattern, 21, ir=ir)
        if captured != pattern << 1:
            problems.append(f"BYPASS with IR {ir:04b}: {captured:#x}, expected {pattern << 1:#x}")

    # SNAPSHOT is the top segment
    await jtag.idle(32)
    snapshot = await jtag.snapshot()
    top = await jtag.read_seg(SEG_TOP)
    if snapshot != top:
        problems.append(f"SNAPSHOT {snapshot:#x}, top segment {top:#x}")
    if field(top, 8, 1) != 1 or field(top, 9, 1) != 1:
        problems.append(f"top segment {top:#x}: CLK_RESET_SEEN and REPAIR_DONE expected after reset")
    if int(dut.sts_repair_done.value) != field(top, 9, 1):
        problems.append("sts_repair_done differs from REPAIR_DONE")
    finish(problems)


@cocotb.test()
async def test_segment_reset_values(dut):
    bench = MemBench(dut)
    await bench.start()
    jtag = bench.jtag
    problems = []
    await jtag.open((1 << NUM_SEGS) - 1)
    await jtag.idle(32)
    captured = await jtag.segnet()
    for seg in range(NUM_SEGS):
        write_bits = SEGMENTS[seg][1]
        fields = captured[seg] & ((1 << write_bits) - 1)
        if fields != reset_write_fields(seg):
            problems.append(f"segment {seg} write fields {fields:#x}, reset value {reset_write_fields(seg):#x}")
    cap = captured[SEG_CAP]
    if field(cap, 56, 4) or field(cap, 60, 3):
        problems.append(f"capture segment status {cap >> 56:#x} after reset")
    fuse = captured[SEG_FUSE]
    if field(fuse, 14, 1) or not field(fuse, 18, 1) or field(fuse, 19, 6):
        problems.append(f"fuse segment {fuse:#x}: idle, repair done and no records expected")
    if field(captured[SEG_BIRA], 4, 32):
        problems.append("BIRA status not untested after reset")
    if field(captured[SEG_HOST], 57, 1) != 1:
        problems.append("host not unconfigured after reset")
    if field(captured[SEG_HOST], HOST_SOURCE_ACTIVE, 3):
        problems.append(f"host SOURCE_ACTIVE, KEEP_ACTIVE, CREDIT_WAIT read "
                        f"{field(captured[SEG_HOST], HOST_SOURCE_ACTIVE, 3):#05b} after reset")
    if captured[SEG_LBIST]:
        problems.append(f"LBIST segment {captured[SEG_LBIST]:#x} after reset, all zero expected")
    finish(problems)


@cocotb.test()
async def test_segment_write_read(dut):
    """Write fields read back, UPD_COUNT counts, CLEAR clears CLK_RESET_SEEN."""
    bench = MemBench(dut)
    await bench.start()
    jtag = bench.jtag
    problems = []
    rng = random.Random(8)
    writes = [
        (SEG_CAP, [(0, 8, 3), (8, 8, 5), (16, 12, 200), (28, 12, 300), (40, 4, 0x5), (44, 8, 0x9C)]),
        (SEG_FUSE, [(2, 8, 25), (10, 4, 3)]),
        (SEG_BIRA, [(0, 4, 6)]),
        (SEG_MBIST, [(6, 4, 9), (27, 3, 2)]),
    ]
    for seg, fields in writes:
        await jtag.write_fields(seg, fields, settle=48)
        value = await jtag.read_seg(seg)
        for lsb, width, number in fields:
            if field(value, lsb, width) != number:
                problems.append(f"segment {seg} bits {lsb}+{width} read {field(value, lsb, width)}, wrote {number}")

    # one open segment, one update: UPD_COUNT moves by one
    await jtag.open(1 << SEG_TOP)
    await jtag.idle(32)
    before = field((await jtag.segnet())[SEG_TOP], 4, 4)
    await jtag.idle(32)
    after = field((await jtag.segnet())[SEG_TOP], 4, 4)
    if (after - before) % 16 != 1:
        problems.append(f"UPD_COUNT {before} -> {after} across one update")

    # an instruction and a background word through the MBIST segment
    word = rng.getrandbits(16) & 0x7FFF
    await jtag.write_fields(SEG_MBIST, [(5, 1, 1), (6, 4, 13), (10, 16, word)], settle=48)
    background = rng.getrandbits(32)
    await jtag.write_fields(SEG_MBIST, [(26, 1, 1), (27, 3, 4), (30, 32, background)], settle=48)
    value = await jtag.read_seg(SEG_MBIST)
    if field(value, 10, 16) != word:
        problems.append(f"instruction 13 reads {field(value, 10, 16):#x}, wrote {word:#x}")
    # word 4 holds background bits 143:128 only
    if field(value, 30, 32) != background & 0xFFFF:
        problems.append(f"background word 4 reads {field(value, 30, 32):#x}, wrote {background:#x}")

    await jtag.write_fields(SEG_TOP, [(0, 1, 1)], settle=48)
    top = await jtag.read_seg(SEG_TOP)
    if field(top, 8, 1):
        problems.append("CLEAR left CLK_RESET_SEEN set")
    # let the queued updates of the last scan cross before the reset
    await jtag.idle(64)
    await bench.clk_reset()
    await bench.wait_repair_done()
    top = await jtag.read_seg(SEG_TOP)
    if not field(top, 8, 1) or field(top, 4, 4):
        problems.append(f"after rst_n: CLK_RESET_SEEN {field(top, 8, 1)}, UPD_COUNT {field(top, 4, 4)}")
    cap = await jtag.read_seg(SEG_CAP)
    if cap & ((1 << 53) - 1) != reset_write_fields(SEG_CAP):
        problems.append(f"capture fields {cap & ((1 << 53) - 1):#x} after rst_n")
    finish(problems)


@cocotb.test()
async def test_refused_while_running(dut):
    """MBIST and fuse updates during a run are refused; an accepted update clears REFUSED."""
    bench = MemBench(dut)
    await bench.start()
    jtag = bench.jtag
    problems = []
    await bench.load_program(solid_program(), 0)
    await bench.mbist_write([(0, 1, 1)])
    await ClockCycles(dut.clk, 200)
    if dut.sts_mbist_busy.value != 1:
        problems.append("MBIST not running")
    await jtag.write_fields(SEG_MBIST, [(5, 1, 1), (6, 4, 0), (10, 16, 0x4004)], settle=48)
    mbist = await jtag.read_seg(SEG_MBIST)
    await jtag.write_fields(SEG_FUSE, [(0, 1, 1)], settle=48)
    fuse = await jtag.read_seg(SEG_FUSE)
    top = await jtag.snapshot()
    if not field(mbist, 65, 1):
        problems.append("MBIST update during a run not refused")
    if not field(fuse, 17, 1):
        problems.append("PROGRAM during a run not refused")
    if not field(top, 21, 1):
        problems.append("top REFUSED not set")
    await wait_level(dut.sts_mbist_busy, 0, 200000, "MBIST still busy")
    await jtag.write_fields(SEG_MBIST, [(6, 4, 0)], settle=48)
    mbist = await jtag.read_seg(SEG_MBIST)
    if field(mbist, 65, 1):
        problems.append("accepted MBIST update left REFUSED set")
    if field(mbist, 10, 16) != solid_program()[0].encode():
        problems.append(f"refused INS_WRITE changed instruction 0 to {field(mbist, 10, 16):#x}")
    finish(problems)


@cocotb.test()
async def test_host_source_keep(dut):
    """SOURCE and KEEP read back the last value written, and with the pads quiet the quiet point applies
    them at once, so SOURCE_ACTIVE and KEEP_ACTIVE follow. A write-back of the values read is counted by
    UPD_COUNT and changes nothing, and rst_n returns both to 0."""
    bench = MemBench(dut)
    await bench.start()
    jtag = bench.jtag
    problems = []
    await jtag.open(1 << SEG_HOST)

    async def check(label, source, keep):
        """Read the host segment, which writes it back, then UPD_COUNT once that update has crossed."""
        await jtag.idle(32)
        host = (await jtag.segnet())[SEG_HOST]
        got = (field(host, HOST_SOURCE, 1), field(host, HOST_KEEP, 1), field(host, HOST_SOURCE_ACTIVE, 1),
               field(host, HOST_KEEP_ACTIVE, 1), field(host, HOST_PENDING, 1), field(host, HOST_CREDIT_WAIT, 1))
        if got != (source, keep, source, keep, 0, 0):
            problems.append(f"{label}: SOURCE, KEEP, SOURCE_ACTIVE, KEEP_ACTIVE, PENDING, CREDIT_WAIT read {got}, "
                            f"expected {(source, keep, source, keep, 0, 0)}")
        await jtag.idle(16)
        return field(await jtag.snapshot(), 4, 4)

    count = await check("after reset", 0, 0)
    for source, keep in ((0, 1), (1, 1), (1, 0), (0, 0)):
        await jtag.segnet({SEG_HOST: source << HOST_SOURCE | keep << HOST_KEEP})
        after = await check(f"SOURCE {source} KEEP {keep} written", source, keep)
        again = await check(f"SOURCE {source} KEEP {keep} written back", source, keep)
        moved = ((after - count) % 16, (again - after) % 16)
        if moved != (2, 1):
            problems.append(f"SOURCE {source} KEEP {keep}: UPD_COUNT moved by {moved} over the write and its "
                            f"read-back, then over a second read-back, expected (2, 1)")
        count = again

    await jtag.segnet({SEG_HOST: 1 << HOST_SOURCE | 1 << HOST_KEEP})
    await check("SOURCE and KEEP 1 before rst_n", 1, 1)
    await jtag.idle(64)
    await bench.clk_reset()
    await bench.wait_repair_done()
    await check("after rst_n", 0, 0)
    finish(problems)


MBIST_FIELDS = [
    ("START", 0, 1), ("INS_WRITE", 5, 1), ("INS_ADDR", 6, 4), ("INS_DATA", 10, 16), ("BG_WRITE", 26, 1),
    ("BG_INDEX", 27, 3), ("BG_DATA", 30, 32), ("BUSY", 62, 1), ("DONE", 63, 1), ("FAIL", 64, 1),
    ("REFUSED", 65, 1), ("STEP", 66, 4), ("MEM_FAIL", 70, 16),
]


@cocotb.test()
async def test_mbist_segment_after_reset(dut):
    """Every field of the MBIST segment, read before any update after a reset, has its reset value (all
    zero): after power-up, and after an rst_n that follows writes to instruction 0 and background word 0."""
    bench = MemBench(dut)
    await bench.start()
    jtag = bench.jtag
    problems = []

    async def read_all(label):
        if not jtag.open_mask >> SEG_MBIST & 1:
            await jtag.open(1 << SEG_MBIST)
        await jtag.idle(32)
        # the read writes the reset fields back, so it changes nothing
        jtag.shadow[SEG_MBIST] = 0
        value = (await jtag.segnet())[SEG_MBIST]
        for name, lsb, width in MBIST_FIELDS:
            if field(value, lsb, width):
                problems.append(f"{label}: {name} reads {field(value, lsb, width):#x}")
        return value

    await read_all("after power-up")
    await jtag.write_fields(SEG_MBIST, [(5, 1, 1), (6, 4, 0), (10, 16, 0x1234)], settle=48)
    await jtag.write_fields(SEG_MBIST, [(26, 1, 1), (27, 3, 0), (30, 32, 0x89ABCDEF)], settle=48)
    value = await jtag.read_seg(SEG_MBIST)
    if (field(value, 10, 16), field(value, 30, 32)) != (0x1234, 0x89ABCDEF):
        problems.append(f"instruction 0 and background word 0 read {field(value, 10, 16):#x}, "
                        f"{field(value, 30, 32):#x} after writing them")
    await jtag.idle(64)
    await bench.clk_reset()
    await bench.wait_repair_done()
    await read_all("after rst_n")
    finish(problems)


LB_PATTERNS = (2, 16)
LB_SEED = (18, 64)
LB_EXPECTED = (82, 32)


@cocotb.test()
async def test_lbist_segment_fields(dut):
    """The LBIST segment reads zero after reset. PATTERNS, SEED and EXPECTED, every bit of them, cross in
    one update without an action bit, are stored with no run pending and read back with every status bit
    low, and rst_n clears them again."""
    bench = MemBench(dut)
    await bench.start()
    jtag = bench.jtag
    problems = []
    rng = random.Random(9)

    await jtag.open(1 << SEG_LBIST)
    await jtag.idle(32)
    value = (await jtag.segnet())[SEG_LBIST]
    if value:
        problems.append(f"LBIST segment {value:#x} after reset")

    settings = [
        ((1 << 16) - 1, (1 << 64) - 1, (1 << 32) - 1),
        (0x5A5A, 0x5555_5555_5555_5555, 0xAAAA_AAAA),
        (0xA5A5, 0xAAAA_AAAA_AAAA_AAAA, 0x5555_5555),
        (1, 1 << 63, 1),
    ]
    settings += [(rng.getrandbits(16) | 1, rng.getrandbits(64) | 1, rng.getrandbits(32)) for _ in range(2)]
    for patterns, seed, expected in settings:
        count = field(await jtag.snapshot(), 4, 4)
        await jtag.write_fields(SEG_LBIST, [(*LB_PATTERNS, patterns), (*LB_SEED, seed), (*LB_EXPECTED, expected)],
                                settle=48)
        moved = (field(await jtag.snapshot(), 4, 4) - count) % 16
        if moved != 1:
            problems.append(f"UPD_COUNT moved by {moved} for one LBIST update")
        value = await jtag.read_seg(SEG_LBIST)
        wanted = (patterns << LB_PATTERNS[0]) | (seed << LB_SEED[0]) | (expected << LB_EXPECTED[0])
        if value != wanted:
            problems.append(f"LBIST segment reads {value:#x} after writing PATTERNS {patterns:#x}, SEED {seed:#x}, "
                            f"EXPECTED {expected:#x}; expected {wanted:#x}")

    await jtag.idle(64)
    await bench.clk_reset()
    await bench.wait_repair_done()
    await jtag.idle(32)
    value = (await jtag.segnet())[SEG_LBIST]
    if value:
        problems.append(f"LBIST segment {value:#x} after rst_n")
    finish(problems)


def test_tap_top():
    # the default memory list keeps MBIST busy through the refused updates
    run_top(None, seed=2, mem_list=None, module="test_tap_top")
