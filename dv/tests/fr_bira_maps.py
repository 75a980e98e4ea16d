"""Random repair maps, the exhaustive 2R2C allocator and the repair checks for BIRA."""
import hashlib
import itertools
import random
import sys
from dataclasses import dataclass, field
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import fr_mem_model as mm  # noqa: E402

MAP_COUNT = 2000
MAP_SEED = 7919

# generator tables, frozen (see the repair maps page)
DEFECT_COUNTS = [(0, 0.20), (1, 0.32), (2, 0.26), (3, 0.14), (4, 0.08)]
DEFECT_KINDS = [
    ("cell", 0.30),
    ("row_pair", 0.14),
    ("short_column", 0.18),
    ("whole_row", 0.08),
    ("whole_column", 0.14),
    ("cluster", 0.16),
]
OLD_REPAIR_SHARE = 0.5
OLD_SKIPS = [(0, 0.40), (1, 0.35), (2, 0.25)]
OLD_ROWS = [(0, 0.35), (1, 0.40), (2, 0.25)]
SPARE_ROW_FAIL = 0.30
REPLACEMENT_FAIL = 0.30

CLASSES = ["clean", "rows", "columns", "both", "unrepairable"]


def pick(rng, table):
    """Draw one value from a list of (value, probability)."""
    draw = rng.random()
    total = 0.0
    for value, share in table:
        total += share
        if draw < total:
            return value
    return table[-1][0]


@dataclass
class RepairMap:
    number: int
    mem: mm.Memory
    old: mm.Repair
    # (physical row, column address, physical IO bit) -> stuck value
    faults: dict
    kinds: list = field(default_factory=list)
    records: list = field(default_factory=list)
    lead: int = 2
    tail: int = 1
    gaps: list = field(default_factory=list)
    # step sent to the engine when it is not the memory's own
    step: int = None

    @property
    def engine_step(self):
        return self.mem.step if self.step is None else self.step


# old repair and the logical to physical view under it

def old_repair(rng, mem, row_repair):
    repair = mm.Repair()
    if rng.random() >= OLD_REPAIR_SHARE:
        return repair
    skips = sorted(rng.sample(range(mem.width), pick(rng, OLD_SKIPS)))
    if skips:
        repair.c0v, repair.c0 = 1, skips[0]
    if len(skips) > 1:
        repair.c1v, repair.c1 = 1, skips[1]
    if row_repair:
        count = pick(rng, OLD_ROWS)
        rows = rng.sample(range(mem.rows), 2)
        spares = rng.sample([0, 1], count)
        if 0 in spares:
            repair.r0v, repair.r0 = 1, rows[0]
        if 1 in spares:
            repair.r1v, repair.r1 = 1, rows[1]
    return repair


def physical_row(repair, mem, row):
    if repair.r1v and repair.r1 == row:
        return mem.rows + 1
    if repair.r0v and repair.r0 == row:
        return mem.rows
    return row


def physical_column(repair, bit):
    j = bit + (1 if repair.c0v and bit >= repair.c0 else 0)
    return j + (1 if repair.c1v and j >= repair.c1 else 0)


# defects, drawn in logical coordinates and placed where the old repair puts them

def defect_cells(rng, mem, kind):
    """Logical (row, column address, bit) cells of one defect."""
    row = rng.randrange(mem.rows)
    col = rng.randrange(mem.cols)
    bit = rng.randrange(mem.width)
    if kind == "cell":
        return [(row, col, bit)]
    if kind == "row_pair":
        bits = rng.sample(range(mem.width), 2)
        return [(row, rng.randrange(mem.cols), b) for b in bits]
    if kind == "short_column":
        length = rng.choice([2, 3])
        first = rng.randrange(mem.rows - length + 1)
        return [(r, col, bit) for r in range(first, first + length)]
    if kind == "whole_row":
        return [(row, c, b) for c in range(mem.cols) for b in range(mem.width)]
    if kind == "whole_column":
        return [(r, col, bit) for r in range(mem.rows)]
    # cluster: a block of 2 or 3 rows by 2 or 3 neighbouring bits in one word column
    height, span = rng.choice([2, 3]), rng.choice([2, 3])
    first = rng.randrange(mem.rows - height + 1)
    low = rng.randrange(max(1, mem.width - span + 1))
    return [(r, col, b) for r in range(first, first + height) for b in range(low, min(mem.width, low + span))]


def place(rng, faults, repair, mem, cells):
    for row, col, bit in cells:
        faults[(physical_row(repair, mem, row), col, physical_column(repair, bit))] = rng.getrandbits(1)


def replacement_columns(repair, mem):
    """Physical columns W and W + 1 when the old skips bring them into use."""
    used = {physical_column(repair, bit) for bit in range(mem.width)}
    return [column for column in (mem.width, mem.width + 1) if column in used]


def generate_map(rng, number, mem, row_repair=True):
    old = old_repair(rng, mem, row_repair)
    faults = {}
    kinds = []

    # the defects behind the old repair, hidden by it
    for column in old.skips():
        first = rng.randrange(mem.rows - 1)
        for row in (first, first + 1):
            faults[(row, rng.randrange(mem.cols), column)] = rng.getrandbits(1)
    for spare in (0, 1):
        valid, row = old.spare_row(spare)
        if valid:
            for bit in rng.sample(range(mem.width + 2), 2):
                faults[(row, rng.randrange(mem.cols), bit)] = rng.getrandbits(1)

    # fails on the spares in use
    for spare in (0, 1):
        valid, row = old.spare_row(spare)
        if valid and rng.random() < SPARE_ROW_FAIL:
            count = rng.choice([1, 2])
            cells = [(row, rng.randrange(mem.cols), b) for b in rng.sample(range(mem.width), count)]
            place(rng, faults, old, mem, cells)
            kinds.append("spare_row")
    for column in replacement_columns(old, mem):
        if rng.random() < REPLACEMENT_FAIL:
            bit = next(b for b in range(mem.width) if physical_column(old, b) == column)
            length = rng.choice([1, 2, 3])
            first = rng.randrange(mem.rows - length + 1)
            col = rng.randrange(mem.cols)
            place(rng, faults, old, mem, [(r, col, bit) for r in range(first, first + length)])
            kinds.append("replacement_column")

    for _ in range(pick(rng, DEFECT_COUNTS)):
        kind = pick(rng, DEFECT_KINDS)
        place(rng, faults, old, mem, defect_cells(rng, mem, kind))
        kinds.append(kind)

    repair_map = RepairMap(number, mem, old, faults, kinds)
    mems = mm.parse_mem_list(mm.DEFAULT_MEM_LIST)
    rows, cols = mm.step_range(mems, mem.step)
    repair_map.records = mm.FaultyMemory(mem, faults).fast_fail_log(mm.march_c_minus(), 0, rows, cols, old)

    # record timing: back to back or with gaps, first record early or late, end right after the last
    repair_map.lead = rng.choice([1, 2, 5])
    repair_map.tail = rng.choice([1, 3])
    if rng.random() < 0.5:
        repair_map.gaps = [0] * len(repair_map.records)
    else:
        repair_map.gaps = [rng.choice([0, 0, 1, 2, 5]) for _ in repair_map.records]
    return repair_map


def generate_maps(group, row_repair=True, count=MAP_COUNT, seed=MAP_SEED):
    """The frozen map set of one group and build."""
    mems = [m for m in mm.parse_mem_list(mm.DEFAULT_MEM_LIST) if m.group == group]
    rng = random.Random(seed * 16 + group * 2 + int(row_repair))
    return [generate_map(rng, number, rng.choice(mems), row_repair) for number in range(count)]


# exhaustive 2R2C allocator, written apart from the reference algorithm

def failing_cells(mem, old, records):
    """Failing (row, physical column) pairs seen in a fail log under the old repair."""
    cells = set()
    for row, bits in {(record.row, record.bits) for record in records}:
        while bits:
            low = bits & -bits
            cells.add((row, physical_column(old, low.bit_length() - 1)))
            bits ^= low
    return cells


def free_resources(old, row_repair):
    """Spare rows with no entry and no bad bit in the old repair, and spare columns not yet skipped."""
    rows = 0
    if row_repair:
        rows = sum(1 for spare in (0, 1) if not old.spare_row(spare)[0] and not old.spare_bad(spare))
    return rows, 2 - len(old.skips())


def exhaustive(mem, old, records, row_repair=True):
    """Every allocation of the free spares; returns the map's class and one covering choice.

    A row whose old spare row failed is covered only by a new spare row (a free one) or by
    skipping its failing columns, exactly like a row with fails in the array, so the spare
    hit needs no case of its own here.
    """
    if not records:
        return "clean", ([], [])
    cells = failing_cells(mem, old, records)
    rows_free, cols_free = free_resources(old, row_repair)
    columns_of = {}
    for row, col in cells:
        columns_of.setdefault(row, set()).add(col)

    # A row failing in more columns than can be skipped is left whatever is chosen, so only
    # the columns of the other rows change the outcome of a choice.
    wide = [row for row, cols in columns_of.items() if len(cols) > cols_free]
    narrow = {row: cols for row, cols in columns_of.items() if len(cols) <= cols_free}
    candidates = sorted(set().union(*narrow.values())) if narrow else []
    every_column = {col for _, col in cells}

    found = {}
    for count in range(min(cols_free, len(candidates)) + 1):
        for chosen in itertools.combinations(candidates, count):
            left = wide + [row for row, cols in narrow.items() if not cols <= set(chosen)]
            if len(left) <= rows_free:
                kind = "rows" if not chosen else ("columns" if not left else "both")
                found.setdefault(kind, (sorted(left), list(chosen)))
    if "rows" in found:
        return "rows", found["rows"]
    if len(every_column) <= cols_free:
        return "columns", ([], sorted(every_column))
    if found:
        return "both", next(iter(found.values()))
    return "unrepairable", None


# checks of a repair the engine returns

def repair_problems(mem, old, new, records, row_repair=True):
    """Why a repair is not a legal extension of the old one covering every fail, or []."""
    problems = []
    if not row_repair and (new.r0v or new.r1v):
        problems.append("row entry in the no-row build")
    skips = new.skips()
    if new.c1v and not new.c0v:
        problems.append("c1 valid without c0")
    if new.c0v and new.c1v and not new.c0 < new.c1:
        problems.append("skips not sorted")
    if any(col >= mem.width + 2 for col in skips):
        problems.append("skip beyond the physical columns")
    if not set(old.skips()) <= set(skips):
        problems.append("old skip dropped")

    bad = {hit - 1 for hit in (record.hit for record in records) if hit}
    if row_repair:
        bad |= {spare for spare in (0, 1) if old.spare_bad(spare)}
        marked = {spare for spare in (0, 1) if new.spare_bad(spare)}
        if marked != bad:
            problems.append(f"bad bits {sorted(marked)}, failed spare rows {sorted(bad)}")
    elif new.bad0 or new.bad1:
        problems.append("bad bit in the no-row build")
    for spare in (0, 1):
        valid, row = old.spare_row(spare)
        if valid and spare not in bad and new.spare_row(spare) != (1, row):
            problems.append(f"good spare row {spare} changed")
        new_valid, new_row = new.spare_row(spare)
        if new_valid and spare in bad and (not valid or new_row != row):
            problems.append(f"bad spare row {spare} given a new row")
        if new_valid and new_row >= mem.rows:
            problems.append(f"spare row {spare} entry beyond the rows")

    # a replaced row stays replaced
    for spare in (0, 1):
        valid, row = old.spare_row(spare)
        if valid and physical_row(new, mem, row) == row:
            problems.append(f"row {row} lost its spare row")

    uncovered = []
    for record in records:
        spare_now = physical_row(new, mem, record.row) - mem.rows
        for bit in range(mem.width):
            if not record.bits >> bit & 1:
                continue
            column = physical_column(old, bit)
            if column in skips:
                continue
            if spare_now >= 0 and spare_now not in bad and spare_now != record.hit - 1:
                continue
            uncovered.append((record.row, column))
    if uncovered:
        problems.append(f"fails left at {sorted(set(uncovered))[:6]}")
    return problems


def retest_records(repair_map, new):
    """The fail log of a retest with the new repair on the same physical faults."""
    mem = repair_map.mem
    mems = mm.parse_mem_list(mm.DEFAULT_MEM_LIST)
    rows, cols = mm.step_range(mems, mem.step)
    return mm.FaultyMemory(mem, repair_map.faults).fast_fail_log(mm.march_c_minus(), 0, rows, cols, new)


# record files for the testbench

MAP_WORD_HEX = 32
RECORD_WORD_HEX = 42


def stimulus(maps):
    """One map word per map and one record word per fail record, as $readmemh reads them."""
    map_lines = []
    record_lines = []
    for repair_map in maps:
        count = len(repair_map.records)
        word = (repair_map.tail | repair_map.lead << 4 | count << 8 | len(record_lines) << 32
                | repair_map.engine_step << 56 | repair_map.old.encode() << 60)
        map_lines.append(f"{word:0{MAP_WORD_HEX}x}\n")
        for record, gap in zip(repair_map.records, repair_map.gaps):
            word = record.bits | record.row << 144 | record.hit << 155 | gap << 157
            record_lines.append(f"{word:0{RECORD_WORD_HEX}x}\n")
    return "".join(map_lines), "".join(record_lines), len(record_lines)


@dataclass
class Seen:
    status: int
    repair: mm.Repair
    changed: int
    cycles: int


def read_results(result_file):
    """Lines of map position, status, repair, changed and cycles from step end to done, then stray results."""
    seen = {}
    for line in Path(result_file).read_text().split("\n"):
        parts = line.split()
        if len(parts) == 2 and parts[0] == "stray":
            seen["stray"] = int(parts[1])
        if len(parts) != 5:
            continue
        number, status, repair, changed, cycles = (int(p, 16) for p in parts)
        seen[number] = Seen(status, mm.Repair.decode(repair), changed, cycles)
    return seen


def describe(repair_map, row_repair=True, limit=16):
    mem = repair_map.mem
    lines = [f"map {repair_map.number}: memory {mem.index} ({mem.rows} rows x {mem.width} bits), "
             f"old repair {repair_map.old}, defects {repair_map.kinds}, {len(repair_map.records)} records"]
    cells = failing_cells(mem, repair_map.old, repair_map.records)
    hits = sorted({(r.row, r.hit) for r in repair_map.records if r.hit})
    lines.append(f"  failing (row, physical column): {sorted(cells)[:40]}{' ...' if len(cells) > 40 else ''}")
    if hits:
        lines.append(f"  spare hits (row, hit): {hits}")
    for record in repair_map.records[:limit]:
        lines.append(f"  record row {record.row} bits {record.bits:#x} hit {record.hit}")
    if len(repair_map.records) > limit:
        lines.append(f"  ... {len(repair_map.records) - limit} more records")
    return "\n".join(lines)


def map_digest(maps):
    """SHA-256 of everything the engine sees of a map set, to keep the generator frozen."""
    digest = hashlib.sha256()
    for repair_map in maps:
        digest.update(f"{repair_map.mem.index} {repair_map.old.encode()} {repair_map.lead} {repair_map.tail}".encode())
        for record, gap in zip(repair_map.records, repair_map.gaps):
            digest.update(f" {record.row} {record.bits} {record.hit} {gap}".encode())
    return digest.hexdigest()


def class_shares(maps, row_repair=True):
    counts = dict.fromkeys(CLASSES, 0)
    for repair_map in maps:
        kind, _ = exhaustive(repair_map.mem, repair_map.old, repair_map.records, row_repair)
        counts[kind] += 1
    return counts


# figures

def score(maps, results, row_repair):
    """Agreement with the exhaustive allocator, optimistic results and misses."""
    agree = 0
    optimistic = []
    misses = []
    for repair_map in maps:
        status, repair = results[repair_map.number]
        kind, _ = exhaustive(repair_map.mem, repair_map.old, repair_map.records, row_repair)
        possible = kind != "unrepairable"
        repairable = status != mm.UNREPAIRABLE
        if repairable:
            problems = repair_problems(repair_map.mem, repair_map.old, repair, repair_map.records, row_repair)
            retest = retest_records(repair_map, repair)
            if retest:
                problems.append(f"retest fails {len(retest)} times, first on row {retest[0].row}")
            if not possible:
                problems.append("the exhaustive allocator finds no repair")
            if problems:
                optimistic.append(describe(repair_map) + "\n  " + "\n  ".join(problems))
        if repairable == possible:
            agree += 1
        else:
            misses.append(f"{describe(repair_map, limit=6)}\n  class {kind}, engine says "
                          f"{mm.STATUS_NAMES[status]}")
    return agree, optimistic, misses


def print_score(label, maps, agree, optimistic, misses):
    print(f"{label}: agreement with the exhaustive allocator {agree} of {len(maps)} maps "
          f"({100.0 * agree / len(maps):.2f} percent), {len(optimistic)} optimistic, {len(misses)} misses")
    for text in misses:
        print("  miss " + text.replace("\n", "\n    "))
    for text in optimistic[:10]:
        print("  optimistic " + text.replace("\n", "\n    "))
