"""Self-checks of the memory test and repair model."""
import random
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import fr_mem_model as mm  # noqa: E402


def random_faults(rng, mem, count, hot_rows=3, hot_bits=3):
    """Stuck-at cells clustered on a few rows and IO bits."""
    rows = [rng.randrange(mem.rows) for _ in range(hot_rows)]
    bits = [rng.randrange(mem.width) for _ in range(hot_bits)]
    faults = {}
    for _ in range(count):
        kind = rng.random()
        row = rng.choice(rows) if kind < 0.7 else rng.randrange(mem.rows)
        bit = rng.choice(bits) if kind > 0.3 else rng.randrange(mem.width)
        faults[(row, rng.randrange(mem.cols), bit)] = rng.getrandbits(1)
    return faults


def test_instruction_round_trip():
    for ins in mm.march_c_minus() + mm.checkerboard():
        assert mm.Instruction.decode(ins.encode()) == ins
    words = [ins.encode() for ins in mm.march_c_minus()]
    assert words == [0x0000, 0x0025, 0x000D, 0x0425, 0x040D, 0x4004]


def test_default_list():
    mems = mm.parse_mem_list(mm.DEFAULT_MEM_LIST)
    shapes = [(m.rows, m.cols, m.width, m.latency, m.group, m.step) for m in mems]
    assert shapes == [
        (256, 4, 64, 1, 0, 0), (16, 4, 32, 2, 0, 1), (1024, 8, 32, 2, 1, 0), (128, 4, 144, 1, 1, 1),
        (512, 4, 32, 1, 2, 0), (64, 4, 72, 2, 2, 1), (256, 16, 16, 2, 3, 0), (32, 4, 8, 1, 3, 1),
    ]
    assert mm.step_range(mems, 0) == (1024, 16)
    cycles = mm.run_cycles(mems, mm.march_c_minus())
    assert 160_000 < cycles < 180_000


def test_fast_log_matches_simulation():
    rng = random.Random(5)
    mems = mm.parse_mem_list(mm.DEFAULT_MEM_LIST)
    for trial in range(40):
        mem = mems[rng.choice([1, 5, 7])]
        faults = random_faults(rng, mem, rng.randint(1, 6))
        # spare cells too
        faults[(mem.rows + rng.getrandbits(1), rng.randrange(mem.cols), rng.randrange(mem.width + 2))] = 1
        repair = mm.Repair()
        if trial % 2:
            repair = mm.Repair(1, rng.randrange(mem.width + 2), 0, 0, 1, rng.randrange(mem.rows), 1,
                               rng.randrange(mem.rows))
        for elements, background in [(mm.march_c_minus(), 0x5A5A5A5A5A5A5A5A5A),
                                     (mm.checkerboard(), 0),
                                     (mm.march_c_minus(col_fast=True, background=mm.ROW_STRIPE), 3)]:
            rows, cols = mem.rows * 2, mem.cols * 2
            slow = mm.FaultyMemory(mem, faults).run_step(elements, background, rows, cols, repair)
            fast = mm.FaultyMemory(mem, faults).fast_fail_log(elements, background, rows, cols, repair)
            assert slow == fast


def test_record_codes():
    record = mm.encode_record(1, 3, 0x2ABCDEF0123, 5)
    assert mm.header_good(record)
    assert mm.record_crc_good(record, 5)
    assert not mm.record_crc_good(record, 6)
    for bit in range(68):
        flipped = record ^ (1 << bit)
        assert not (mm.header_good(flipped) and mm.record_crc_good(flipped, 5))


def test_reload_two_passes_and_flips():
    count = 8
    first = [0] * count
    first[2], first[5] = 0x11, 0x22
    array, full = mm.program_pass(0, first, [0, 0, 1, 0, 0, 1, 0, 0])
    assert not full
    second = list(first)
    second[3], second[5], second[6] = 0x33, 0x44, 0x55
    array, full = mm.program_pass(array, second, [0, 0, 0, 1, 0, 1, 1, 0])
    result = mm.reload(array, count)
    assert result.repairs == second and result.flags == [0] * count and result.records == 5

    # payload bit of memory 5's second record
    bad = array ^ (1 << (mm.REC_W * 3 + 20))
    result = mm.reload(bad, count)
    assert result.flags == [0, 0, 0, 0, 0, 1, 0, 0]
    assert result.repairs[5] == 0x22 and result.repairs[6] == 0x55

    # skip bit of memory 3's record: header fails, memory 5 is found by its CRC
    bad = array ^ (1 << (mm.REC_W * 2 + 2))
    result = mm.reload(bad, count)
    assert result.repairs[5] == 0x44 and result.repairs[6] == 0x55
    assert result.flags[3] == 1 and result.repairs[3] == 0

    # pass-start bit of pass 2: memory 3 must be flagged
    bad = array ^ (1 << (mm.REC_W * 2 + 1))
    result = mm.reload(bad, count)
    assert result.flags[3] == 1

    # weak start bit of the last record
    bad = array & ~(1 << (mm.REC_W * 4))
    result = mm.reload(bad, count)
    assert result.flags[6] == 1 and result.repairs[6] == 0


def test_full_array():
    count = 8
    array = 0
    passes = 0
    while True:
        repairs = [passes + m for m in range(count)]
        array, full = mm.program_pass(array, repairs, [1] * count)
        if full:
            break
        passes += 1
    assert passes == mm.REC_SLOTS // count
    assert mm.used_slots(array) == passes * count


@pytest.mark.xfail(strict=True, reason="known issue: the specified algorithm agrees with the exhaustive "
                   "allocator on 95.3 percent of these maps, 99 required")
def test_bira_agreement():
    """2,000 random defect maps: never optimistic, at least 99 percent agreement."""
    rng = random.Random(2000)
    mems = mm.parse_mem_list(mm.DEFAULT_MEM_LIST)
    mem = mems[0]
    program = mm.march_c_minus()
    agree = 0
    misses = []
    for trial in range(2000):
        faults = mm.random_defects(rng, mem)
        records = mm.FaultyMemory(mem, faults).fast_fail_log(program, 0, mem.rows, mem.cols, mm.Repair())
        status, repair = mm.bira_reference(mem, mm.Repair(), records)
        cells = {(r.row, b) for r in records for b in range(mem.width) if r.bits >> b & 1}
        possible = mm.exhaustive_repairable(cells)
        repairable = status != mm.UNREPAIRABLE
        if repairable:
            assert possible, f"map {trial}: BIRA repaired an unrepairable map {sorted(cells)}"
            assert mm.repair_covers(mem, repair, cells), f"map {trial}: repair leaves fails"
        if repairable == possible:
            agree += 1
        else:
            misses.append((trial, sorted(cells)))
    print(f"BIRA reference agrees with the exhaustive allocator on {agree} of 2000 maps")
    for trial, cells in misses:
        print(f"  miss {trial}: {cells}")
    assert agree >= 1980
