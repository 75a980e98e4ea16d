"""Self-checks of the memory test and repair model."""
import itertools
import random
import sys
from pathlib import Path

import pytest

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))
sys.path.insert(0, str(Path(__file__).resolve().parent))

import fr_bira_cases as cases  # noqa: E402
import fr_bira_maps as bm  # noqa: E402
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
    record = mm.encode_record(1, 3, 0xEABCDEF0123, 5)
    assert record >> mm.REC_W == 0 and record >> mm.REC_REP_LSB & (1 << mm.REP_W) - 1 == 0xEABCDEF0123
    assert mm.header_good(record)
    assert mm.record_crc_good(record, 5)
    assert not mm.record_crc_good(record, 6)
    for bit in range(mm.REC_W):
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


def test_record_layout():
    """Field positions of the specification's record and repair tables, from a hand-built record."""
    assert (mm.REC_W, mm.REC_SLOTS, mm.REP_W) == (70, 58, 44)
    assert mm.REC_W * mm.REC_SLOTS <= mm.FUSE_BITS < mm.REC_W * (mm.REC_SLOTS + 1)
    repair = mm.Repair(1, 0x81, 1, 0x8F, 1, 0x401, 1, 0x7FE, 1, 1)
    value = repair.encode()
    assert value == (1 | 0x81 << 1 | 1 << 9 | 0x8F << 10 | 1 << 18 | 0x401 << 19 | 1 << 30 | 0x7FE << 31
                     | 1 << 42 | 1 << 43)
    assert mm.Repair.decode(value) == repair
    assert mm.Repair.decode(1 << 42) == mm.Repair(bad0=1) and mm.Repair.decode(1 << 43) == mm.Repair(bad1=1)

    # record bits: start, pass start, skip, CRC-4 over bits 0 to 5, repair, CRC-16 over bits 0 to 53 and the index
    header = 1 | 1 << 1 | 9 << 2
    check = 0
    for bit in [header >> b & 1 for b in range(6)]:
        check = ((check << 1) ^ (0x3 if (check >> 3 & 1) ^ bit else 0)) & 0xF
    body = header | check << 6 | value << 10
    crc = 0xFFFF
    for bit in [body >> b & 1 for b in range(54)] + [13 >> b & 1 for b in range(4)]:
        crc = ((crc << 1) ^ (0x1021 if (crc >> 15 & 1) ^ bit else 0)) & 0xFFFF
    assert mm.encode_record(1, 9, value, 13) == body | crc << 54


def test_bad_bits_across_passes():
    """Design review C2: row 5 on spare row 0, spare row 0 fails, row 5 moves to spare row 1, then row 9
    fails and must not get spare row 0; the bad bit goes through the fuses and the reload."""
    mem = mm.parse_mem_list(mm.DEFAULT_MEM_LIST)[7]
    status, first = mm.bira_reference(mem, mm.Repair(), [mm.FailRecord(5, 0b111, 0)])
    assert (status, first) == (mm.REPAIRED, mm.Repair(r0v=1, r0=5))
    status, second = mm.bira_reference(mem, first, [mm.FailRecord(5, 0b1, 1)])
    assert (status, second) == (mm.REPAIRED, mm.Repair(r1v=1, r1=5, bad0=1))
    status, third = mm.bira_reference(mem, second, [mm.FailRecord(9, 0b100, 0)])
    assert (status, third) == (mm.REPAIRED, mm.Repair(c0v=1, c0=2, r1v=1, r1=5, bad0=1))
    # a wide row 9 would need spare row 0, so the memory is unrepairable
    assert mm.bira_reference(mem, second, [mm.FailRecord(9, 0b111, 0)]) == (mm.UNREPAIRABLE, second)
    # the same without the bad bit, as an old repair without it would wrongly allow
    assert mm.bira_reference(mem, mm.Repair(r1v=1, r1=5), [mm.FailRecord(9, 0b111, 0)]) == \
        (mm.REPAIRED, mm.Repair(r0v=1, r0=9, r1v=1, r1=5))
    # spare row 1 fails too: logical bit 3 is physical column 4 behind the skip of column 2, and the
    # column covers it, so row 5 keeps spare row 1 and both bad bits are set
    status, repair = mm.bira_reference(mem, third, [mm.FailRecord(5, 0b1000, 2)])
    assert (status, repair) == (mm.REPAIRED, mm.Repair(c0v=1, c0=2, c1v=1, c1=4, r1v=1, r1=5, bad0=1, bad1=1))
    # no fail keeps the old bad bits
    assert mm.bira_reference(mem, third, []) == (mm.CLEAN, third)
    # without row repair the bad bits and row entries pass through
    assert mm.bira_reference(mem, second, [mm.FailRecord(9, 0b100, 0)], row_repair=False) == \
        (mm.REPAIRED, mm.Repair(c0v=1, c0=2, r1v=1, r1=5, bad0=1))

    # three passes into the fuses, one reload
    repairs = [0] * 8
    array = 0
    for repair in (first, second, third):
        repairs[7] = repair.encode()
        array, full = mm.program_pass(array, repairs, [0] * 7 + [1])
        assert not full
    result = mm.reload(array, 8)
    assert result.repairs[7] == third.encode() and result.flags == [0] * 8 and result.records == 3
    # a bad bit that reads 0 fails the CRC, so the memory is flagged and keeps its pass-2 repair
    damaged = mm.reload(array & ~(1 << (2 * mm.REC_W + mm.REC_REP_LSB + 42)), 8)
    assert damaged.flags[7] == 1 and damaged.repairs[7] == second.encode()
    # the repair chain carries no bad bit
    assert mm.Repair(bad0=1, bad1=1).chain_bits(mem) == mm.Repair().chain_bits(mem)


def test_bira_example():
    """The worked example of the specification: overflow gives column 5, then RRCC."""
    mem = mm.parse_mem_list(mm.DEFAULT_MEM_LIST)[0]
    cells = [(10, 5), (11, 5), (20, 9), (21, 9), (30, 2)]
    records = [mm.FailRecord(row, 1 << col, 0) for row, col in cells]
    engine = mm.BiraReference(mem, mm.Repair())
    for record in records[:4]:
        engine.fail(record.row, record.bits, record.hit)
    assert [row for row, _ in engine.table] == [10, 11, 20, 21] and not engine.new_skips
    engine.fail(records[4].row, records[4].bits, records[4].hit)
    assert engine.new_skips == [5] and [row for row, _ in engine.table] == [20, 21, 30]
    status, repair = engine.finish()
    assert engine.final_order == "RRCC"
    assert status == mm.REPAIRED
    assert repair == mm.Repair(c0v=1, c0=2, c1v=1, c1=5, r0v=1, r0=20, r1v=1, r1=21)


def test_bira_rules_one_record_late():
    """A row over the column limit takes its spare row in the round of the next record."""
    mem = mm.parse_mem_list(mm.DEFAULT_MEM_LIST)[0]
    engine = mm.BiraReference(mem, mm.Repair())
    engine.fail(7, 0b111, 0)
    assert engine.new_rows == [None, None] and engine.table == [[7, {0, 1, 2}]]
    engine.fail(9, 0b1, 0)
    assert engine.new_rows == [7, None] and engine.table == [[9, {0}]]
    # a later record of row 7 is dropped
    engine.fail(7, 0b1000, 0)
    assert engine.table == [[9, {0}]]
    assert engine.finish() == (mm.REPAIRED, mm.Repair(r0v=1, r0=7, r1v=1, r1=9))


def test_bira_spare_hits():
    mem = mm.parse_mem_list(mm.DEFAULT_MEM_LIST)[7]
    # spare row 0 fails under row 3 and spare row 1 is free: row 3 moves to spare row 1
    old = mm.Repair(r0v=1, r0=3)
    status, repair = mm.bira_reference(mem, old, [mm.FailRecord(3, 0x1, 1)])
    assert (status, repair) == (mm.REPAIRED, mm.Repair(r0v=0, r0=0, r1v=1, r1=3, bad0=1))
    # both spare rows used: the fail takes a column and spare row 0 keeps its row, marked bad
    old = mm.Repair(r0v=1, r0=3, r1v=1, r1=9)
    status, repair = mm.bira_reference(mem, old, [mm.FailRecord(3, 0x4, 1)])
    assert (status, repair) == (mm.REPAIRED, mm.Repair(c0v=1, c0=2, r0v=1, r0=3, r1v=1, r1=9, bad0=1))
    # three bits on a used spare row with the other one used too
    status, repair = mm.bira_reference(mem, old, [mm.FailRecord(9, 0x7, 2)])
    assert (status, repair) == (mm.UNREPAIRABLE, old)
    # without row repair hits and row entries are ignored
    status, repair = mm.bira_reference(mem, mm.Repair(c0v=1, c0=7), [mm.FailRecord(3, 0x40, 0)], row_repair=False)
    assert (status, repair) == (mm.REPAIRED, mm.Repair(c0v=1, c0=6, c1v=1, c1=7))


def brute_force(cells, rows_free, cols_free):
    """Every subset of failing rows and columns within the free spares."""
    rows = sorted({row for row, _ in cells})
    cols = sorted({col for _, col in cells})
    for row_count in range(min(rows_free, len(rows)) + 1):
        for chosen_rows in itertools.combinations(rows, row_count):
            for col_count in range(min(cols_free, len(cols)) + 1):
                for chosen_cols in itertools.combinations(cols, col_count):
                    if all(row in chosen_rows or col in chosen_cols for row, col in cells):
                        return True
    return False


def test_exhaustive_allocator():
    """The pruned search against a plain search over every subset, with old repairs and without rows."""
    rng = random.Random(17)
    mems = mm.parse_mem_list(mm.DEFAULT_MEM_LIST)
    seen = set()
    for trial in range(3000):
        mem = mems[rng.choice([1, 7])]
        row_repair = trial % 3 != 0
        old = bm.old_repair(rng, mem, row_repair)
        records = []
        for _ in range(rng.randint(0, 7)):
            row = rng.randrange(mem.rows)
            bits = 0
            for _ in range(rng.choice([1, 1, 2, 3])):
                bits |= 1 << rng.randrange(mem.width)
            records.append(mm.FailRecord(row, bits, old.row_map(row, mem.rows)[1]))
        kind, choice = bm.exhaustive(mem, old, records, row_repair)
        cells = bm.failing_cells(mem, old, records)
        rows_free, cols_free = bm.free_resources(old, row_repair)
        assert (kind != "unrepairable") == brute_force(cells, rows_free, cols_free), (trial, old, records)
        if choice is not None and records:
            rows, cols = choice
            assert len(rows) <= rows_free and len(cols) <= cols_free
            assert all(row in rows or col in cols for row, col in cells)
        seen.add(kind)
    assert seen == set(bm.CLASSES)
    # a used spare row that fails with the other spare row used as well needs a column
    mem = mems[7]
    old = mm.Repair(r0v=1, r0=3, r1v=1, r1=9)
    assert bm.exhaustive(mem, old, [mm.FailRecord(3, 0x1, 1)])[0] == "columns"
    assert bm.exhaustive(mem, old, [mm.FailRecord(3, 0x7, 1)])[0] == "unrepairable"
    assert bm.exhaustive(mem, mm.Repair(r0v=1, r0=3), [mm.FailRecord(3, 0x7, 1)])[0] == "rows"
    assert bm.exhaustive(mem, mm.Repair(), [mm.FailRecord(3, 0x3, 0)], row_repair=False)[0] == "columns"
    assert bm.exhaustive(mem, mm.Repair(), [mm.FailRecord(3, 0x7, 0)], row_repair=False)[0] == "unrepairable"


MAP_DIGESTS = [
    "0eddff82d675017ce7ebe2fc519dbed1f9d9fd1a7216d53d1a508510ca7d68c5",
    "3251426731794bc783d14c0ac55a6eb1e293c6b9c63e5d97ff0b57ab3fc6fb81",
    "163511eb66a0ff348ce532b780b0f5721f9c949476fd386e0f0bd9093982a52c",
    "87f41405d09d17617f46c1b3a4b62f029b47397f528c1b9a9b7d9c2c249ad221",
]


def test_map_generator_frozen():
    """Every class holds at least 10 percent of each group's maps, and the maps never change."""
    for group in range(4):
        maps = bm.generate_maps(group, True)
        shares = bm.class_shares(maps, True)
        print(f"group {group} class shares: {shares}")
        assert all(count >= 200 for count in shares.values()), (group, shares)
        assert bm.map_digest(maps) == MAP_DIGESTS[group], f"the maps of group {group} changed"


class AgreementBelowTarget(AssertionError):
    """The agreement figure misses the requirement; every other check still fails hard."""


# groups and builds whose model figure is below the requirement
KNOWN_SHORT = {}


def agreement_params():
    params = []
    for build in ("default", "norow"):
        for group in range(4):
            marks = []
            if (group, build) in KNOWN_SHORT:
                marks = pytest.mark.xfail(strict=True, raises=AgreementBelowTarget, reason=KNOWN_SHORT[(group, build)])
            params.append(pytest.param(group, build, id=f"g{group}-{build}", marks=marks))
    return params


@pytest.mark.parametrize("group,build", agreement_params())
def test_bira_agreement(group, build):
    """The model on the frozen maps: never optimistic, at least 99 percent agreement."""
    row_repair = build != "norow"
    maps = bm.generate_maps(group, row_repair)
    results = {m.number: mm.bira_reference(m.mem, m.old, m.records, row_repair) for m in maps}
    agree, optimistic, misses = bm.score(maps, results, row_repair)
    bm.print_score(f"BIRA model, group {group}, {build} build", maps, agree, optimistic, misses)
    assert not optimistic, f"{len(optimistic)} optimistic results"
    if agree < 0.99 * len(maps):
        raise AgreementBelowTarget(f"agreement {100.0 * agree / len(maps):.2f} percent, 99 required")


@pytest.mark.parametrize("build", ["default", "norow"])
def test_bira_directed(build):
    """Directed cases on every memory: of their intended class, never optimistic, none missed."""
    row_repair = build != "norow"
    directed = []
    for group in range(4):
        directed += cases.directed_maps(group, row_repair)
    wrong = [f"{m.kinds[0]} on memory {m.mem.index}" for m in directed
             if bm.exhaustive(m.mem, m.old, m.records, row_repair)[0] != m.expect]
    assert not wrong, f"cases not of their intended class: {wrong}"
    mems = mm.parse_mem_list(mm.DEFAULT_MEM_LIST)
    results = {m.number: mm.bira_step(mems, m.mem.group, m.engine_step, m.old, m.records, row_repair)
               for m in directed}
    assert [results[m.number][0] for m in directed if m.step is not None] == [mm.UNTESTED] * 4
    agree, optimistic, misses = bm.score(directed, results, row_repair)
    bm.print_score(f"BIRA model, {build} build, directed", directed, agree, optimistic, misses)
    assert not optimistic and not misses
