"""Directed BIRA cases for every memory of a group."""
import fr_bira_maps as bm
import fr_mem_model as mm


def record(mem, old, row, *bits):
    value = 0
    for bit in bits:
        value |= 1 << bit
    return mm.FailRecord(row, value, old.row_map(row, mem.rows)[1])


def make(number, name, mem, old, records, expect, lead=2, tail=1, gaps=None):
    """A map from explicit records; its stuck-at faults are the cells the records name."""
    faults = {}
    for rec in records:
        for bit in range(mem.width):
            if rec.bits >> bit & 1:
                faults[(bm.physical_row(old, mem, rec.row), 0, bm.physical_column(old, bit))] = 1
    repair_map = bm.RepairMap(number, mem, old, faults, [name], list(records), lead, tail,
                              gaps if gaps is not None else [0] * len(records))
    repair_map.expect = expect
    return repair_map


def from_faults(number, name, mem, old, cells, expect):
    """A map from logical cells (row, column address, bit) stuck at 1, with its March C- fail log."""
    faults = {}
    for row, col, bit in cells:
        faults[(bm.physical_row(old, mem, row), col, bm.physical_column(old, bit))] = 1
    repair_map = bm.RepairMap(number, mem, old, faults, [name])
    mems = mm.parse_mem_list(mm.DEFAULT_MEM_LIST)
    rows, cols = mm.step_range(mems, mem.step)
    repair_map.records = mm.FaultyMemory(mem, faults).fast_fail_log(mm.march_c_minus(), 0, rows, cols, old)
    repair_map.gaps = [0] * len(repair_map.records)
    repair_map.expect = expect
    return repair_map


def eight_columns(mem):
    """Four pairs of distinct IO bits, eight in all, lowest with highest first."""
    top = mem.width - 1
    bits = [0, 1, 2, 3, top - 3, top - 2, top - 1, top]
    return [(bits[i], bits[7 - i]) for i in range(4)]


def row_cases(mem, number):
    """Cases of the default build."""
    fresh = mm.Repair()
    last = mem.rows - 1
    top = mem.width - 1
    a, b, c, d, e = 3, 5, 8, 11, last
    x, y, z = 1, 4, top
    out = []

    def add(name, old, records, expect, **timing):
        out.append(make(number + len(out), name, mem, old, records, expect, **timing))

    # overflow: two columns of two fails in four rows and one cell in a fifth row
    add("overflow, cell last", fresh,
        [record(mem, fresh, a, x), record(mem, fresh, b, x), record(mem, fresh, c, y), record(mem, fresh, d, y),
         record(mem, fresh, e, z)], "both")
    add("overflow, cell first", fresh,
        [record(mem, fresh, e, z), record(mem, fresh, a, x), record(mem, fresh, c, y), record(mem, fresh, b, x),
         record(mem, fresh, d, y)], "both")
    add("overflow, cell in the middle, repeated fails", fresh,
        [record(mem, fresh, a, x), record(mem, fresh, c, y), record(mem, fresh, e, z), record(mem, fresh, b, x),
         record(mem, fresh, a, x), record(mem, fresh, d, y), record(mem, fresh, e, z)], "both")
    out.append(from_faults(number + len(out), "overflow, March C- order", mem, fresh,
                           [(a, 0, x), (b, 1, x), (c, 2, y), (d, 3, y), (e, 1, z)], "both"))
    add("overflow plus a third column", fresh,
        [record(mem, fresh, a, x), record(mem, fresh, b, x), record(mem, fresh, c, y), record(mem, fresh, d, y),
         record(mem, fresh, e, z), record(mem, fresh, e - 1, z - 1)], "both")
    add("three columns of two", fresh,
        [record(mem, fresh, a, x), record(mem, fresh, b, x), record(mem, fresh, c, y), record(mem, fresh, d, y),
         record(mem, fresh, e, z), record(mem, fresh, e - 1, z)], "both")
    add("three columns of three", fresh,
        [record(mem, fresh, r, col) for col in (x, y, z) for r in (a + col, b + col, c + col)], "unrepairable")

    # second pass: a new fail on a spare row in use
    held = mm.Repair(r0v=1, r0=a)
    add("hit on spare row 0, spare row 1 free", held, [record(mem, held, a, x)], "rows")
    add("hit on spare row 0 with three bits, spare row 1 free", held,
        [record(mem, held, a, x), record(mem, held, a, x, y, z), record(mem, held, b, y)], "both")
    both = mm.Repair(r0v=1, r0=a, r1v=1, r1=c)
    add("hit on spare row 0, both spare rows used", both, [record(mem, both, a, x)], "columns")
    add("hit on spare row 1 with three bits, both used", both, [record(mem, both, c, x, y, z)], "unrepairable")
    add("hits on both spare rows in one column", both,
        [record(mem, both, a, y), record(mem, both, c, y), record(mem, both, b, y)], "columns")
    held1 = mm.Repair(r1v=1, r1=d, c0v=1, c0=2)
    add("hit on spare row 1 with an old skip, then fails elsewhere", held1,
        [record(mem, held1, d, x), record(mem, held1, b, y), record(mem, held1, d, y)], "both")

    # second pass: a new fail in a replacement column
    skip = mm.Repair(c0v=1, c0=x)
    add("short column in replacement column W", skip,
        [record(mem, skip, r, top) for r in (a, b, c)], "columns")
    add("cell in replacement column W and a lower column", skip,
        [record(mem, skip, a, top), record(mem, skip, b, 0), record(mem, skip, c, 0), record(mem, skip, d, 0)],
        "both")
    skips = mm.Repair(c0v=1, c0=x, c1v=1, c1=y)
    add("replacement column W + 1, two rows", skips,
        [record(mem, skips, r, top) for r in (a, b)], "rows")
    add("replacement column W + 1, three rows", skips,
        [record(mem, skips, r, top) for r in (a, b, c)], "unrepairable")
    mixed = mm.Repair(c0v=1, c0=y, r0v=1, r0=e)
    add("replacement column and a spare-row hit", mixed,
        [record(mem, mixed, e, top), record(mem, mixed, a, top), record(mem, mixed, b, top)], "columns")

    # record timing: a fail in the start cycle and one in the end cycle
    add("records in the start and end cycles", fresh,
        [record(mem, fresh, a, x), record(mem, fresh, b, y), record(mem, fresh, c, y), record(mem, fresh, d, y)],
        "columns", lead=0, tail=0)
    add("one record in the end cycle only", fresh, [record(mem, fresh, b, z)], "rows", lead=3, tail=0)

    # back to back on one row and on a retiring row
    add("one row collecting columns", fresh, [record(mem, fresh, a, bit % mem.width) for bit in (0, 3, 5, 3, 7, 0)],
        "rows")
    add("retiring row while others arrive", fresh,
        [record(mem, fresh, a, 0, 1, 2), record(mem, fresh, a, 3), record(mem, fresh, 1, 4 % mem.width),
         record(mem, fresh, 2, 5 % mem.width), record(mem, fresh, b, 6 % mem.width),
         record(mem, fresh, c, 6 % mem.width), record(mem, fresh, a, 0)], "both")
    add("column retired while more rows arrive", fresh,
        [record(mem, fresh, r, 1) for r in range(6)] + [record(mem, fresh, 6, 2), record(mem, fresh, 7, 1)],
        "columns")
    add("old repair, no fail", both, [], "clean")

    # four spares given out by the rounds after the step end, the last five cycles after it
    add("four spares decided after the end cycle", fresh,
        [record(mem, fresh, 0, 3), record(mem, fresh, 2, 2, 4), record(mem, fresh, 3, 0, 3),
         record(mem, fresh, 6, 0, 5)], "both", lead=2, tail=0)

    # spare rows marked bad in an earlier pass: row 5 takes spare row 0, spare row 0 fails and row 5 moves
    # to spare row 1, then row 9 fails and must not get spare row 0
    first = mm.Repair(r0v=1, r0=5)
    add("bad spare row, pass 2: spare row 0 under row 5 fails", first, [record(mem, first, 5, x)], "rows")
    moved = mm.Repair(r1v=1, r1=5, bad0=1)
    add("bad spare row, pass 3: row 9 fails in one bit", moved, [record(mem, moved, 9, x)], "columns")
    add("bad spare row, pass 3: row 9 fails in three bits", moved, [record(mem, moved, 9, x, y, z)],
        "unrepairable")
    add("bad spare row, pass 3: rows 9 and 10, records in the start and end cycles", moved,
        [record(mem, moved, 9, x), record(mem, moved, 10, y)], "columns", lead=0, tail=0)
    add("bad spare row, pass 3: row 5 fails again on spare row 1", moved,
        [record(mem, moved, 5, y), record(mem, moved, 9, y)], "columns")

    # one spare row bad, the other free
    bad1 = mm.Repair(bad1=1)
    add("spare row 1 bad, spare row 0 free: a wide row", bad1, [record(mem, bad1, b, x, y, z)], "rows")
    add("spare row 1 bad, spare row 0 free: two wide rows", bad1,
        [record(mem, bad1, b, x, y, z), record(mem, bad1, c, x, y, z)], "unrepairable")
    bad0 = mm.Repair(bad0=1)
    add("spare row 0 bad, spare row 1 free: a wide row", bad0, [record(mem, bad0, b, x, y, z)], "rows")
    add("spare row 0 bad, spare row 1 free: a single cell", bad0, [record(mem, bad0, c, y)], "rows")
    kept1 = mm.Repair(c0v=1, c0=y, r1v=1, r1=d, bad1=1)
    add("spare row 1 bad under its row with an old skip: the row fails again in two bits", kept1,
        [record(mem, kept1, d, x, z)], "rows")

    # both spare rows bad
    both_bad = mm.Repair(bad0=1, bad1=1)
    add("both spare rows bad: a row with two bits", both_bad, [record(mem, both_bad, a, x, y)], "columns")
    add("both spare rows bad: a row with three bits", both_bad, [record(mem, both_bad, a, x, y, z)],
        "unrepairable")
    both_kept = mm.Repair(c0v=1, c0=x, r0v=1, r0=a, r1v=1, r1=c, bad0=1, bad1=1)
    add("both spare rows bad under their rows: one new cell", both_kept, [record(mem, both_kept, c, y)], "columns")
    add("both spare rows bad under their rows: two new columns", both_kept,
        [record(mem, both_kept, a, y), record(mem, both_kept, b, z)], "unrepairable")

    # a bad spare row that keeps its row because a column covers its fail
    covered = mm.Repair(c0v=1, c0=x, r0v=1, r0=a, r1v=1, r1=c, bad0=1)
    add("bad spare row 0 under its column: a new bit on its row", covered, [record(mem, covered, a, y)], "columns")
    add("bad spare row 0 under its column: two new bits on its row", covered, [record(mem, covered, a, y, z)],
        "unrepairable")
    covered_free = mm.Repair(c0v=1, c0=x, r0v=1, r0=a, bad0=1)
    add("bad spare row 0 under its column, spare row 1 free: its row fails in two bits", covered_free,
        [record(mem, covered_free, a, y, z)], "rows")
    add("bad spare row 0 under its column, spare row 1 free: a wide row elsewhere", covered_free,
        [record(mem, covered_free, b, 0, y, z)], "rows")

    # bad bits carried unchanged
    add("bad bits and entries, no fail", covered, [], "clean")
    add("bad bits only, no fail", both_bad, [], "clean")

    # the final allocation's column listing full: four entries of two columns, eight columns in all
    pairs = eight_columns(mem)
    add("four rows of two columns, eight columns", fresh,
        [record(mem, fresh, row, *pair) for row, pair in zip((a, b, c, d), pairs)], "unrepairable")
    add("four rows of two columns, one bit at a time, end cycle", fresh,
        [record(mem, fresh, row, bit) for row, pair in zip((d, c, b, a), pairs) for bit in pair],
        "unrepairable", lead=0, tail=0)
    add("three rows of two columns sharing two", fresh,
        [record(mem, fresh, a, *pairs[0]), record(mem, fresh, b, *pairs[1]),
         record(mem, fresh, c, pairs[0][0], pairs[1][1])], "both")
    return out


def column_cases(mem, number):
    """Cases of the no-row build."""
    fresh = mm.Repair()
    top = mem.width - 1
    a, b, c, d = 3, 5, 8, mem.rows - 1
    x, y, z = 1, 4, top
    out = []

    def add(name, old, records, expect, **timing):
        out.append(make(number + len(out), name, mem, old, records, expect, **timing))

    add("two columns over many rows", fresh,
        [record(mem, fresh, r, x) for r in range(6)] + [record(mem, fresh, r, y) for r in range(4)], "columns")
    add("one row with two bits", fresh, [record(mem, fresh, a, x, y)], "columns")
    add("one row with three bits", fresh, [record(mem, fresh, a, x, y, z)], "unrepairable")
    add("three columns", fresh, [record(mem, fresh, a, x), record(mem, fresh, b, y), record(mem, fresh, c, z)],
        "unrepairable")
    skip = mm.Repair(c0v=1, c0=y)
    add("old skip and a replacement column fail", skip, [record(mem, skip, r, top) for r in (a, b, d)], "columns")
    add("old skip and a lower column", skip, [record(mem, skip, a, 0), record(mem, skip, d, 0)], "columns")
    skips = mm.Repair(c0v=1, c0=x, c1v=1, c1=y)
    add("both skips used, one new cell", skips, [record(mem, skips, c, z)], "unrepairable")
    add("records in the start and end cycles", fresh,
        [record(mem, fresh, a, x), record(mem, fresh, b, x), record(mem, fresh, c, y)], "columns", lead=0, tail=0)
    add("old repair, no fail", skip, [], "clean")
    add("four rows of two columns, eight columns", fresh,
        [record(mem, fresh, row, *pair) for row, pair in zip((a, b, c, d), eight_columns(mem))], "unrepairable")
    return out


def directed_maps(group, row_repair=True):
    maps = []
    mems = [mem for mem in mm.parse_mem_list(mm.DEFAULT_MEM_LIST) if mem.group == group]
    for mem in mems:
        make_cases = row_cases if row_repair else column_cases
        maps += make_cases(mem, 10000 + 100 * mem.index)

    # a step past the group's memories: no records, UNTESTED and the old repair
    old = mm.Repair(c0v=1, c0=1, r0v=int(row_repair), r0=2 if row_repair else 0, bad1=int(row_repair))
    idle = make(19000 + group, "step with no memory", mems[0], old, [], "clean")
    idle.step = max(mem.step for mem in mems) + 1
    maps.append(idle)
    return maps
