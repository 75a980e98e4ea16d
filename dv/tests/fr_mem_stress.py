"""Random March programs, fault maps, fuse images and run probes for the memory stress tests."""
import sys
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import fr_mem_model as mm  # noqa: E402

MAX_INSTRUCTIONS = 16

# A request sent after START needs a run with more than REQUEST_MARGIN cycles left, enough for one scan of
# the open MBIST segment and its settle (about 1,600 cycles). A fuse request takes two scans there, the
# first to open its segment (about 2,500 cycles), so in a run of at most FUSE_REQUEST_MARGIN cycles it goes
# into START's own scan.
REQUEST_MARGIN = 1800
FUSE_REQUEST_MARGIN = 3200


# March programs

def random_program(rng, length=None):
    """A random March program of 1 to 16 instructions and a 144-bit background.

    Every read expects the value the address holds from the last write, and some background kind is read
    with both polarities, so every stuck-at cell in use fails and nothing else does. A program of 16
    instructions may leave the last bit clear and run through instruction 15.
    """
    if length is None:
        length = rng.choice([1, 2, 3, 4, 5, 6, 8, 10, 12, 14, 15, 16, 16])
    elements = []
    held = None
    read_values = set()
    for _ in range(length):
        kind = held[0] if held is not None and rng.random() < 0.7 else rng.randrange(4)
        value = held if held is not None and held[0] == kind else None
        ops = []
        for _ in range(rng.randint(1, 4)):
            if value is not None and rng.random() < 0.5:
                ops.append((True, bool(value[1])))
                read_values.add(value)
            else:
                inverted = rng.getrandbits(1)
                ops.append((False, bool(inverted)))
                value = (kind, inverted)
        elements.append(mm.Instruction(ops, down=bool(rng.getrandbits(1)), col_fast=bool(rng.getrandbits(1)),
                                       background=kind))
        held = value

    # a closing element that reads both values, when the program has none
    if not any((kind, 0) in read_values and (kind, 1) in read_values for kind in range(4)):
        first = rng.getrandbits(1)
        ops = [(False, bool(first)), (True, bool(first)), (False, not first), (True, not first)]
        elements[-1] = mm.Instruction(ops, down=bool(rng.getrandbits(1)), col_fast=bool(rng.getrandbits(1)),
                                      background=rng.randrange(4))
    if len(elements) < MAX_INSTRUCTIONS or rng.random() < 0.5:
        elements[-1].last = True

    background = rng.choice([0, (1 << 144) - 1, rng.getrandbits(144), rng.getrandbits(144)])
    return elements, background


def request_fits(intrusion, mems, elements):
    """The request planned for a run can land inside it. A START or INS_WRITE needs a scan of its own after
    START, while a fuse request rides in START's scan and a status read fits the shortest run."""
    return intrusion not in ("start", "ins_write") or mm.run_cycles(mems, elements) > REQUEST_MARGIN


def program_for(rng, mems, intrusion, length=None, tries=100):
    """A random program whose run takes the request planned for it."""
    for _ in range(tries):
        elements, background = random_program(rng, length)
        if request_fits(intrusion, mems, elements):
            return elements, background
    raise AssertionError(f"scenario: no program of {tries} drawn is long enough for a {intrusion} request")


def program_text(elements):
    names = {(False, False): "w0", (False, True): "w1", (True, False): "r0", (True, True): "r1"}
    kinds = "SCRK"
    parts = []
    for ins in elements:
        order = ("d" if ins.down else "u") + ("c" if ins.col_fast else "r")
        parts.append(f"{order}{kinds[ins.background]}({','.join(names[op] for op in ins.ops)})")
    return " ".join(parts) + ("" if elements[-1].last else " (no last bit)")


# fault maps

def visible_faults(mem, repair_value, faults):
    """Stuck-at cells that a logical access reaches through the repair: on a row the CAM maps to and in a
    physical column that the shift uses."""
    repair = mm.Repair.decode(repair_value)
    rows = {repair.row_map(row, mem.rows)[0] for row in range(mem.rows)}
    columns = {repair.phys_col(bit) for bit in range(mem.width)}
    return sorted(cell for cell in faults if cell[0] in rows and cell[2] in columns and cell[1] < mem.cols)


def pass_faults(rng, mem, repair_value, spares=True, first=True):
    """Stuck-at cells of one memory for one pass: a logical defect placed through the current repair, and
    cells in the spare rows and spare IO bits, whether the repair uses them or not. Later passes add fewer,
    so that most memories stay repairable."""
    repair = mm.Repair.decode(repair_value)
    kinds = ["clean", "clean", "cells", "cells", "row", "column", "cluster", "unrepairable"]
    if not first:
        kinds = ["clean"] * 6 + ["cells", "cells", "row", "column", "cluster"]
    kind = rng.choice(kinds)
    row, col, bit = rng.randrange(mem.rows), rng.randrange(mem.cols), rng.randrange(mem.width)
    cells = []
    if kind == "cells":
        cells = [(rng.randrange(mem.rows), rng.randrange(mem.cols), rng.randrange(mem.width))
                 for _ in range(rng.randint(1, 3))]
    elif kind == "row":
        cells = [(row, rng.randrange(mem.cols), b) for b in rng.sample(range(mem.width), 3)]
    elif kind == "column":
        cells = [(r, rng.randrange(mem.cols), bit) for r in rng.sample(range(mem.rows), rng.randint(2, 4))]
    elif kind == "cluster":
        first = rng.randrange(mem.rows - 2)
        low = rng.randrange(mem.width - 2)
        cells = [(r, col, b) for r in range(first, first + rng.choice([2, 3]))
                 for b in range(low, low + rng.choice([2, 3]))]
    elif kind == "unrepairable":
        rows = rng.sample(range(mem.rows), 5)
        bits = rng.sample(range(mem.width), 5)
        cells = [(r, rng.randrange(mem.cols), b) for r, b in zip(rows, bits)]
    faults = {}
    for r, c, b in cells:
        faults[(repair.row_map(r, mem.rows)[0], c, repair.phys_col(b))] = rng.getrandbits(1)
    if spares and rng.random() < (0.4 if first else 0.25):
        for _ in range(rng.randint(1, 2)):
            faults[(mem.rows + rng.getrandbits(1), rng.randrange(mem.cols), rng.randrange(mem.width + 2))] = \
                rng.getrandbits(1)
        kind += ", spare row"
    if spares and rng.random() < (0.3 if first else 0.15):
        faults[(rng.randrange(mem.rows + 2), rng.randrange(mem.cols), mem.width + rng.getrandbits(1))] = \
            rng.getrandbits(1)
        kind += ", spare IO bit"
    return faults, kind


def logical_cells(rng, mem, repair_value, count, value=1):
    """count stuck cells at random logical positions of the main array, placed where the repair puts them."""
    repair = mm.Repair.decode(repair_value)
    faults = {}
    for _ in range(count):
        row, col, bit = rng.randrange(mem.rows), rng.randrange(mem.cols), rng.randrange(mem.width)
        faults[(repair.row_map(row, mem.rows)[0], col, repair.phys_col(bit))] = value
    return faults


def takes_repair(repair_value, row_repair=True):
    """The repair still has a free spare column, or a spare row that is free and not bad, so one more stuck
    cell in the main array is repaired."""
    repair = mm.Repair.decode(repair_value)
    if repair.c0v + repair.c1v < 2:
        return True
    return row_repair and any(not valid and not bad for valid, bad in ((repair.r0v, repair.bad0),
                                                                        (repair.r1v, repair.bad1)))


def fail_log_agrees(mems, faults, repairs, elements, background):
    """The model's two fail logs (operation by operation and the stuck-at shortcut) agree on every memory."""
    wrong = []
    for step in range(mm.num_steps(mems)):
        rows, cols = mm.step_range(mems, step)
        for mem in mm.step_mems(mems, step):
            repair = mm.Repair.decode(repairs[mem.index])
            slow = mm.FaultyMemory(mem, faults[mem.index]).run_step(elements, background, rows, cols, repair)
            fast = mm.FaultyMemory(mem, faults[mem.index]).fast_fail_log(elements, background, rows, cols, repair)
            if slow != fast:
                wrong.append(mem.index)
    return wrong


# fuse images

def legal_repair(rng, mem, light=False):
    """A repair that a pass could have written: sorted column skips, rows in range, any bad bits. A light
    repair has at most one skip and no rows, so the memory can still take new repairs."""
    repair = mm.Repair()
    if light:
        if rng.random() < 0.5:
            repair.c0v, repair.c0 = 1, rng.randrange(mem.width + 2)
        return repair.encode()
    cols = sorted(rng.sample(range(mem.width + 2), rng.randint(0, 2)))
    if cols:
        repair.c0v, repair.c0 = 1, cols[0]
    if len(cols) > 1:
        repair.c1v, repair.c1 = 1, cols[1]
    rows = rng.sample(range(mem.rows), 2)
    if rng.random() < 0.6:
        repair.r0v, repair.r0 = 1, rows[0]
    if rng.random() < 0.5:
        repair.r1v, repair.r1 = 1, rows[1]
    repair.bad0 = int(rng.random() < 0.2)
    repair.bad1 = int(rng.random() < 0.2)
    return repair.encode()


def random_image(rng, mems, slots, members_max=8, light=False):
    """An array of programming passes that fills exactly slots record slots."""
    array = 0
    repairs = [0] * len(mems)
    while mm.used_slots(array) < slots:
        room = slots - mm.used_slots(array)
        count = rng.randint(1, min(members_max, room, len(mems)))
        members = sorted(rng.sample(range(len(mems)), count))
        for m in members:
            repairs[m] = legal_repair(rng, mems[m], light)
        array, full = mm.program_pass(array, repairs, [int(m in members) for m in range(len(mems))])
        assert not full
    return array


FIELDS = {
    "start": (0, 1),
    "pass start": (1, 1),
    "skip": (2, 4),
    "header check": (6, 4),
    "repair": (10, 44),
    "crc": (54, 16),
}


def damage(rng, array):
    """One random damage of a programmed image: (label, array as burned, weak bits that read 0)."""
    used = mm.used_slots(array)
    weak = 0
    # later passes supersede earlier records, so damage goes mostly into the last slots, where it shows
    recent = range(max(0, used - 8), used)

    def pick_slot():
        return rng.choice(recent) if rng.random() < 0.8 else rng.randrange(used)

    kind = rng.choice(["field", "field", "field", "weak", "blank slot", "after image", "random", "two fields"])
    if kind in ("field", "two fields"):
        labels = []
        for _ in range(1 if kind == "field" else 2):
            slot = pick_slot()
            name = rng.choice(list(FIELDS))
            lsb, width = FIELDS[name]
            bit = mm.REC_W * slot + lsb + rng.randrange(width)
            array ^= 1 << bit
            labels.append(f"{name} of slot {slot}")
        return "flipped " + " and ".join(labels), array, weak
    if kind == "weak":
        ones = [bit for bit in range(mm.REC_W * recent[0], used * mm.REC_W) if array >> bit & 1]
        chosen = rng.sample(ones, rng.randint(1, 2))
        for bit in chosen:
            weak |= 1 << bit
        return f"weak bits {[(b // mm.REC_W, b % mm.REC_W) for b in chosen]}", array, weak
    if kind in ("blank slot", "after image"):
        if used >= mm.REC_SLOTS - 1:
            kind = "random"
        else:
            # one stray bit in a blank slot: directly after the image, or one slot further, which leaves a
            # blank slot inside the image
            slot = used if kind == "after image" else used + 1
            bit = rng.randrange(mm.REC_W)
            array |= 1 << (mm.REC_W * slot + bit)
            return f"stray bit {bit} in blank slot {slot}", array, weak
    bits = [mm.REC_W * pick_slot() + rng.randrange(mm.REC_W) for _ in range(rng.randint(1, 3))]
    for bit in bits:
        array ^= 1 << bit
    return f"random flips {[(b // mm.REC_W, b % mm.REC_W) for b in bits]}", array, weak


def functional_expect(mem, repair_value, faults, address, data):
    """What a functional read of address returns after a write of data: the stuck cells that the repair
    maps the word onto override it."""
    repair = mm.Repair.decode(repair_value)
    row, col = divmod(address, mem.cols)
    prow = repair.row_map(row, mem.rows)[0]
    logical_of = {repair.phys_col(bit): bit for bit in range(mem.width)}
    for (frow, fcol, fbit), value in faults.items():
        if frow == prow and fcol == col and fbit in logical_of:
            bit = logical_of[fbit]
            data = (data & ~(1 << bit)) | (value << bit)
    return data
