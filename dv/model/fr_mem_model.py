"""Transaction model of memory test and repair: March runs, fail logs, BIRA, fuses, repair chain."""
import itertools
from dataclasses import dataclass, field

# memory list entries of the default build, memory 0 first
DEFAULT_MEM_LIST = [
    0x0040_2100,
    0x0120_2010,
    0x0320_3400,
    0x0290_2080,
    0x0420_2200,
    0x0548_2040,
    0x0710_4100,
    0x0608_2020,
]

NUM_GROUPS = 4
DATA_MAX = 144
REP_W = 44

UNTESTED, CLEAN, REPAIRED, UNREPAIRABLE = 0, 1, 2, 3
STATUS_NAMES = {UNTESTED: "untested", CLEAN: "clean", REPAIRED: "repaired", UNREPAIRABLE: "unrepairable"}

SOLID, CHECKER, ROW_STRIPE, COL_STRIPE = 0, 1, 2, 3

REC_W = 70
REC_SLOTS = 58
REC_REP_LSB = 10
REC_CRC_LSB = 54
FUSE_BITS = 4096


def clog2(value):
    bits = 0
    value -= 1
    while value > 0:
        bits += 1
        value >>= 1
    return bits


# memory list

@dataclass
class Memory:
    index: int
    rows: int
    col_bits: int
    width: int
    latency: int
    group: int
    step: int = 0

    @property
    def cols(self):
        return 1 << self.col_bits

    @property
    def words(self):
        return self.rows * self.cols

    @property
    def row_w(self):
        return clog2(self.rows)

    @property
    def pcol_w(self):
        return clog2(self.width + 2)

    def repair_len(self, row_repair=True):
        return 2 * (1 + self.pcol_w) + (2 * (1 + self.row_w) if row_repair else 0)


def parse_mem_list(entries):
    mems = []
    for index, entry in enumerate(entries):
        mems.append(Memory(
            index=index,
            rows=entry & 0xFFF,
            col_bits=entry >> 12 & 0x7,
            width=entry >> 16 & 0xFF,
            latency=2 if entry >> 24 & 1 else 1,
            group=entry >> 25 & 0x3,
        ))
    for mem in mems:
        mem.step = sum(1 for other in mems[:mem.index] if other.group == mem.group)
    return mems


def mem_list_param(entries):
    value = 0
    for index, entry in enumerate(entries):
        value |= entry << (32 * index)
    return value


def num_steps(mems):
    return max(mem.step for mem in mems) + 1


def step_mems(mems, step):
    return [mem for mem in mems if mem.step == step]


def step_range(mems, step):
    """Row and column range of a step: the largest of each over its memories."""
    members = step_mems(mems, step)
    return max(mem.rows for mem in members), max(mem.cols for mem in members)


# March programs

@dataclass
class Instruction:
    ops: list  # (read, inverted) pairs
    down: bool = False
    col_fast: bool = False
    background: int = SOLID
    last: bool = False

    def encode(self):
        word = len(self.ops) - 1
        for number, (read, inverted) in enumerate(self.ops):
            word |= int(read) << (2 + 2 * number)
            word |= int(inverted) << (3 + 2 * number)
        word |= int(self.down) << 10
        word |= int(self.col_fast) << 11
        word |= self.background << 12
        word |= int(self.last) << 14
        return word

    @staticmethod
    def decode(word):
        count = (word & 3) + 1
        ops = [(bool(word >> (2 + 2 * n) & 1), bool(word >> (3 + 2 * n) & 1)) for n in range(count)]
        return Instruction(ops, bool(word >> 10 & 1), bool(word >> 11 & 1), word >> 12 & 3, bool(word >> 14 & 1))


W0, W1, R0, R1 = (False, False), (False, True), (True, False), (True, True)


def march_c_minus(col_fast=False, background=SOLID):
    elements = [
        ([W0], False), ([R0, W1], False), ([R1, W0], False),
        ([R0, W1], True), ([R1, W0], True), ([R0], False),
    ]
    program = [Instruction(ops, down, col_fast, background) for ops, down in elements]
    program[-1].last = True
    return program


def checkerboard():
    program = [
        Instruction([W0], background=CHECKER),
        Instruction([R0], background=CHECKER),
        Instruction([W1], background=CHECKER),
        Instruction([R1], background=CHECKER, last=True),
    ]
    return program


def program_elements(words):
    """Instructions that run: 0 to the first with the last bit, or all 16."""
    elements = []
    for word in words[:16]:
        ins = Instruction.decode(word)
        elements.append(ins)
        if ins.last:
            break
    return elements


def addresses(rows, cols, down, col_fast):
    if col_fast:
        order = [(r, c) for r in range(rows) for c in range(cols)]
    else:
        order = [(r, c) for c in range(cols) for r in range(rows)]
    if down:
        order.reverse()
    return order


def op_data(background, width, kind, row, col, inverted):
    if kind == SOLID:
        flip = 0
    elif kind == CHECKER:
        flip = (row ^ col) & 1
    elif kind == ROW_STRIPE:
        flip = row & 1
    else:
        flip = col & 1
    mask = (1 << width) - 1
    data = background & mask
    if flip ^ int(inverted):
        data ^= mask
    return data


def program_ops_per_address(elements):
    return sum(len(ins.ops) for ins in elements)


def run_cycles(mems, elements):
    """Operations the sequencer issues for one START, one per cycle."""
    per_address = program_ops_per_address(elements)
    total = 0
    for step in range(num_steps(mems)):
        rows, cols = step_range(mems, step)
        total += rows * cols * per_address
    return total


# repair of one memory

@dataclass
class Repair:
    c0v: int = 0
    c0: int = 0
    c1v: int = 0
    c1: int = 0
    r0v: int = 0
    r0: int = 0
    r1v: int = 0
    r1: int = 0
    # spare row 0 and 1 bad: image and fuses only, never in the collar's register
    bad0: int = 0
    bad1: int = 0

    def encode(self):
        return (self.c0v | self.c0 << 1 | self.c1v << 9 | self.c1 << 10
                | self.r0v << 18 | self.r0 << 19 | self.r1v << 30 | self.r1 << 31
                | self.bad0 << 42 | self.bad1 << 43)

    @staticmethod
    def decode(value):
        return Repair(value & 1, value >> 1 & 0xFF, value >> 9 & 1, value >> 10 & 0xFF,
                      value >> 18 & 1, value >> 19 & 0x7FF, value >> 30 & 1, value >> 31 & 0x7FF,
                      value >> 42 & 1, value >> 43 & 1)

    def spare_bad(self, spare):
        return self.bad0 if spare == 0 else self.bad1

    def skips(self):
        return [c for valid, c in ((self.c0v, self.c0), (self.c1v, self.c1)) if valid]

    def spare_row(self, spare):
        return (self.r0v, self.r0) if spare == 0 else (self.r1v, self.r1)

    def row_map(self, row, rows):
        """Physical row and spare hit (1 for spare row 0, 2 for spare row 1)."""
        if self.r1v and self.r1 == row:
            return rows + 1, 2
        if self.r0v and self.r0 == row:
            return rows, 1
        return row, 0

    def phys_col(self, bit):
        j = bit + (1 if self.c0v and bit >= self.c0 else 0)
        return j + (1 if self.c1v and j >= self.c1 else 0)

    def chain_bits(self, mem, row_repair=True):
        """The collar's repair register, bit 0 first."""
        bits = []

        def put(value, width):
            bits.extend((value >> b) & 1 for b in range(width))

        put(self.c0v, 1)
        put(self.c0, mem.pcol_w)
        put(self.c1v, 1)
        put(self.c1, mem.pcol_w)
        if row_repair:
            put(self.r0v, 1)
            put(self.r0, mem.row_w)
            put(self.r1v, 1)
            put(self.r1, mem.row_w)
        return bits


def scatter(data, repair, width):
    """Logical word to physical word (W + 2 columns); skipped columns get 0."""
    physical = 0
    for bit in range(width):
        if data >> bit & 1:
            physical |= 1 << repair.phys_col(bit)
    return physical


def gather(physical, repair, width):
    data = 0
    for bit in range(width):
        if physical >> repair.phys_col(bit) & 1:
            data |= 1 << bit
    return data


# faulty memory and the fail log of a step

@dataclass
class FailRecord:
    row: int
    bits: int
    hit: int


class FaultyMemory:
    """Physical array of (rows + 2) x cols words of W + 2 bits with stuck-at cells."""

    def __init__(self, mem, faults=None):
        self.mem = mem
        # (physical row, column, physical bit) -> stuck value
        self.faults = dict(faults or {})
        self.words = {}

    def address(self, prow, col):
        return prow * self.mem.cols + col

    def read_physical(self, prow, col):
        value = self.words.get((prow, col), 0)
        for (frow, fcol, fbit), stuck in self.faults.items():
            if frow == prow and fcol == col:
                value = (value & ~(1 << fbit)) | (stuck << fbit)
        return value

    def run_step(self, elements, background, step_rows, step_cols, repair):
        """Every operation of a step in order; returns the fail records."""
        mem = self.mem
        records = []
        for ins in elements:
            for row, col in addresses(step_rows, step_cols, ins.down, ins.col_fast):
                if row >= mem.rows or col >= mem.cols:
                    continue
                prow, hit = repair.row_map(row, mem.rows)
                for read, inverted in ins.ops:
                    data = op_data(background, mem.width, ins.background, row, col, inverted)
                    if read:
                        got = gather(self.read_physical(prow, col), repair, mem.width)
                        if got != data:
                            records.append(FailRecord(row, got ^ data, hit))
                    else:
                        self.words[(prow, col)] = scatter(data, repair, mem.width)
        return records

    def fast_fail_log(self, elements, background, step_rows, step_cols, repair):
        """Same fail log for stuck-at faults and a program that reads what it wrote."""
        mem = self.mem
        inverse = {}
        for spare, prow in ((0, mem.rows), (1, mem.rows + 1)):
            valid, row = repair.spare_row(spare)
            if valid and (spare == 1 or not (repair.r1v and repair.r1 == row)):
                inverse[prow] = (row, spare + 1)
        logical_of = {repair.phys_col(bit): bit for bit in range(mem.width)}
        # per word: stuck-at-0 mask, stuck-at-1 mask and spare hit
        words = {}
        for (prow, col, pbit), stuck in self.faults.items():
            if pbit not in logical_of or col >= mem.cols:
                continue
            if prow >= mem.rows:
                if prow not in inverse:
                    continue
                row, hit = inverse[prow]
            else:
                row, hit = prow, 0
                if repair.row_map(row, mem.rows)[1]:
                    continue
            masks = words.setdefault((row, col), [0, 0, hit])
            masks[stuck] |= 1 << logical_of[pbit]
        orders = {
            False: sorted(words, key=lambda rc: rc[1] * step_rows + rc[0]),
            True: sorted(words, key=lambda rc: rc[0] * step_cols + rc[1]),
        }
        records = []
        for ins in elements:
            order = orders[ins.col_fast]
            reads = [inverted for read, inverted in ins.ops if read]
            if not reads:
                continue
            # a solid background reads the same data at every address
            solid = [op_data(background, mem.width, SOLID, 0, 0, inverted) for inverted in reads]
            for row, col in (reversed(order) if ins.down else order):
                stuck0, stuck1, hit = words[(row, col)]
                for number, inverted in enumerate(reads):
                    if ins.background == SOLID:
                        data = solid[number]
                    else:
                        data = op_data(background, mem.width, ins.background, row, col, inverted)
                    bits = (data & stuck0) | (~data & stuck1)
                    if bits:
                        records.append(FailRecord(row, bits, hit))
        return records


# BIRA, the one-fail-at-a-time reference

ORDERS = ["RRCC", "RCRC", "RCCR", "CRRC", "CRCR", "CCRR"]


class BiraReference:
    """The specified algorithm: a decision round on the state left by the previous record, then the record."""

    def __init__(self, mem, repair, row_repair=True):
        self.mem = mem
        self.old = repair
        self.row_repair = row_repair
        self.old_skips = repair.skips()
        self.new_skips = []
        # spare row s: row it holds at step start (None when free), new row, bad flag
        if row_repair:
            self.old_rows = [repair.r0 if repair.r0v else None, repair.r1 if repair.r1v else None]
        else:
            self.old_rows = [None, None]
        self.new_rows = [None, None]
        # a spare row marked bad in an earlier pass never takes a row again
        self.bad = [bool(repair.bad0), bool(repair.bad1)] if row_repair else [False, False]
        self.table = []  # [row, set of physical columns], table order
        self.unrepairable = False
        self.records = 0
        self.final_order = None

    def free_cols(self):
        return 2 - len(self.old_skips) - len(self.new_skips)

    def free_rows(self):
        """Free good spare rows, lowest first."""
        if not self.row_repair:
            return []
        return [s for s in (0, 1) if self.old_rows[s] is None and not self.bad[s] and self.new_rows[s] is None]

    def decide(self):
        """One decision round; nothing changes until the decision is applied."""
        free_cols = self.free_cols()
        free_rows = self.free_rows()

        over = [row for row, columns in self.table if len(columns) > free_cols]
        if over:
            if len(over) > len(free_rows):
                return ("unrepairable",)
            return ("rows", list(zip(over, free_rows)))

        counts = {}
        for _, columns in self.table:
            for col in columns:
                counts[col] = counts.get(col, 0) + 1
        hot = sorted(col for col, count in counts.items() if count > len(free_rows))
        if hot:
            if free_cols == 0:
                return ("unrepairable",)
            return ("column", hot[0])

        if len(self.table) >= 4 and free_cols > 0:
            shared = sorted(col for col, count in counts.items() if count >= 2)
            if shared:
                return ("column", shared[0])

        if len(self.table) >= 5:
            return ("unrepairable",)
        return None

    def apply(self, decision):
        if decision is None:
            return
        if decision[0] == "unrepairable":
            self.unrepairable = True
            return
        if decision[0] == "rows":
            for row, spare in decision[1]:
                self.new_rows[spare] = row
            given = {row for row, _ in decision[1]}
            self.table = [entry for entry in self.table if entry[0] not in given]
        else:
            col = decision[1]
            self.new_skips.append(col)
            for entry in self.table:
                entry[1].discard(col)
            self.table = [entry for entry in self.table if entry[1]]

    def fail(self, row, bits, hit):
        if self.unrepairable:
            return
        self.records += 1
        decision = self.decide()

        if self.row_repair and hit in (1, 2):
            self.bad[hit - 1] = True

        columns = {self.old.phys_col(bit) for bit in range(self.mem.width) if bits >> bit & 1}
        columns -= set(self.new_skips)
        if row not in self.new_rows and columns:
            entry = next((entry for entry in self.table if entry[0] == row), None)
            if entry is not None:
                entry[1].update(columns)
            elif len(self.table) < 5:
                self.table.append([row, columns])
            elif not (decision is not None and decision[0] == "column" and columns == {decision[1]}):
                self.unrepairable = True
                return

        self.apply(decision)

    def drain(self):
        """Rounds with no record after step end, each applied, until one decides nothing."""
        while not self.unrepairable:
            decision = self.decide()
            if decision is None:
                return
            self.apply(decision)

    def final_allocation(self):
        orders = ORDERS if self.row_repair else ["CC"]
        for order in orders:
            rows_left = len(self.free_rows())
            cols_left = self.free_cols()
            letters = []
            for letter in order:
                if letter == "R" and rows_left > 0:
                    letters.append(letter)
                    rows_left -= 1
                elif letter == "C" and cols_left > 0:
                    letters.append(letter)
                    cols_left -= 1
            rows_taken, cols_taken = [], []
            for letter in letters:
                target = None
                for row, columns in self.table:
                    if row not in rows_taken and columns - set(cols_taken):
                        target = (row, columns - set(cols_taken))
                        break
                if target is None:
                    break
                if letter == "R":
                    rows_taken.append(target[0])
                else:
                    cols_taken.append(min(target[1]))
            if all(row in rows_taken or not columns - set(cols_taken) for row, columns in self.table):
                self.final_order = order
                self.apply(("rows", list(zip(rows_taken, self.free_rows()))) if rows_taken else None)
                for col in cols_taken:
                    self.apply(("column", col))
                return
        self.unrepairable = True

    def finish(self):
        """Status and new repair at step end."""
        if self.records == 0:
            return CLEAN, self.old
        self.drain()
        if not self.unrepairable:
            self.final_allocation()
        if self.unrepairable:
            return UNREPAIRABLE, self.old
        new = Repair.decode(self.old.encode())
        skips = sorted(self.old_skips + self.new_skips)
        new.c0v, new.c0, new.c1v, new.c1 = 0, 0, 0, 0
        if skips:
            new.c0v, new.c0 = 1, skips[0]
        if len(skips) > 1:
            new.c1v, new.c1 = 1, skips[1]
        # without row repair the row entries and bad bits are ignored and left as they were
        if self.row_repair:
            entries = []
            for spare in (0, 1):
                old_row = self.old_rows[spare]
                if self.new_rows[spare] is not None:
                    entries.append((1, self.new_rows[spare]))
                elif old_row is not None and not (self.bad[spare] and self.new_rows[1 - spare] == old_row):
                    entries.append((1, old_row))
                else:
                    entries.append((0, 0))
            (new.r0v, new.r0), (new.r1v, new.r1) = entries
            new.bad0, new.bad1 = int(self.bad[0]), int(self.bad[1])
        status = REPAIRED if new.encode() != self.old.encode() else CLEAN
        return status, new


def bira_reference(mem, repair, records, row_repair=True):
    engine = BiraReference(mem, repair, row_repair)
    for record in records:
        engine.fail(record.row, record.bits, record.hit)
    return engine.finish()


def bira_step(mems, group, step, repair, records, row_repair=True):
    """A group's engine in one step; a group with no memory in the step returns UNTESTED."""
    mem = next((m for m in mems if m.group == group and m.step == step), None)
    if mem is None:
        return UNTESTED, repair
    return bira_reference(mem, repair, records, row_repair)


# fuse records

def crc4(bits):
    crc = 0
    for bit in bits:
        feedback = (crc >> 3 & 1) ^ bit
        crc = (crc << 1) & 0xF
        if feedback:
            crc ^= 0x3
    return crc


def crc16(bits, init=0xFFFF):
    crc = init
    for bit in bits:
        feedback = (crc >> 15 & 1) ^ bit
        crc = (crc << 1) & 0xFFFF
        if feedback:
            crc ^= 0x1021
    return crc


def to_bits(value, width):
    return [(value >> b) & 1 for b in range(width)]


def encode_record(pass_start, skip, repair_value, index):
    record = 1 | int(pass_start) << 1 | skip << 2
    record |= crc4(to_bits(record, 6)) << 6
    record |= repair_value << REC_REP_LSB
    record |= crc16(to_bits(record, REC_CRC_LSB) + to_bits(index, 4)) << REC_CRC_LSB
    return record


def header_good(record):
    return record & 1 and crc4(to_bits(record, 6)) == (record >> 6 & 0xF)


def record_crc_good(record, index):
    return crc16(to_bits(record, REC_CRC_LSB) + to_bits(index, 4)) == (record >> REC_CRC_LSB & 0xFFFF)


def array_slot(array, slot):
    return array >> (REC_W * slot) & ((1 << REC_W) - 1)


def used_slots(array):
    """Slots up to and including the last non-blank one."""
    used = 0
    for slot in range(REC_SLOTS):
        if array_slot(array, slot):
            used = slot + 1
    return used


def array_to_words(array):
    return [(array >> (32 * w)) & 0xFFFFFFFF for w in range(FUSE_BITS // 32)]


def words_to_array(words):
    array = 0
    for index, word in enumerate(words):
        array |= (word & 0xFFFFFFFF) << (32 * index)
    return array


def program_pass(array, repairs, changed):
    """Append one pass: a record for every changed memory. Returns (array, full)."""
    members = [m for m in range(len(repairs)) if changed[m]]
    if not members:
        return array, False
    start = used_slots(array)
    if start + len(members) > REC_SLOTS:
        return array, True
    previous = -1
    for number, mem in enumerate(members):
        skip = mem - previous - 1
        record = encode_record(number == 0, skip, repairs[mem], mem)
        array |= record << (REC_W * (start + number))
        previous = mem
    return array, False


@dataclass
class ReloadResult:
    repairs: list
    flags: list
    records: int
    trace: list = field(default_factory=list)


def reload(array, num_mems):
    """Rebuild the repair image from the array, record by record."""
    repairs = [0] * num_mems
    flags = [0] * num_mems
    used = used_slots(array)
    trace = []
    known = True
    last = -1
    since = 0
    # memories with a good record since the position was last lost
    good_since_loss = set()

    # A lost pass start hides which memories the pass touched, so every memory
    # without a good record since the loss is flagged, not only those after the
    # last resolved index.
    def end_of_lost_pass():
        for mem in range(num_mems):
            if mem not in good_since_loss:
                flags[mem] = 1

    # records after the latest failed header, which may have been a pass start
    since_failed = 0

    for slot in range(used):
        record = array_slot(array, slot)
        if not header_good(record):
            if known:
                good_since_loss = set()
            known = False
            since += 1
            since_failed = 0
            trace.append((slot, "header"))
            continue
        pass_start = record >> 1 & 1
        skip = record >> 2 & 0xF
        repair_value = record >> REC_REP_LSB & ((1 << REP_W) - 1)
        if pass_start:
            if not known:
                end_of_lost_pass()
            known = True
            index = skip
        elif known:
            index = last + 1 + skip
        else:
            index = None
        if known and index >= num_mems:
            good_since_loss = set()
            known = False
            since += 1
            since_failed = 0
            trace.append((slot, "beyond"))
            continue
        if known:
            if record_crc_good(record, index):
                repairs[index] = repair_value
                flags[index] = 0
                good_since_loss.add(index)
                trace.append((slot, "good", index))
            else:
                flags[index] = 1
                trace.append((slot, "crc", index))
            last = index
            since = 0
            continue
        least = min(last + 1 + since + skip, since_failed + 1 + skip)
        for candidate in range(least, num_mems):
            if record_crc_good(record, candidate):
                # below the last index the lost record started a new pass
                first_unknown = last + 1 if candidate > last else 0
                for mem in range(first_unknown, candidate):
                    flags[mem] = 1
                repairs[candidate] = repair_value
                flags[candidate] = 0
                good_since_loss.add(candidate)
                known = True
                last = candidate
                since = 0
                trace.append((slot, "found", candidate))
                break
        else:
            since += 1
            since_failed += 1
            trace.append((slot, "lost"))
    if not known:
        end_of_lost_pass()
    return ReloadResult(repairs, flags, used, trace)


# repair chain

def chain_stream(mems, repairs, row_repair=True):
    """Bits in the order the fuse controller sends them: last memory's bit 0 first."""
    stream = []
    for mem in reversed(mems):
        stream.extend(Repair.decode(repairs[mem.index]).chain_bits(mem, row_repair))
    return stream


# whole-system view: image, runs and fuses

class System:
    """Repair image, fuse array and physical faults of every memory."""

    def __init__(self, entries=None, row_repair=True):
        self.entries = list(entries or DEFAULT_MEM_LIST)
        self.mems = parse_mem_list(self.entries)
        self.row_repair = row_repair
        count = len(self.mems)
        self.repairs = [0] * count
        self.changed = [0] * count
        self.flags = [0] * count
        self.status = [UNTESTED] * count
        self.mem_fail = [0] * count
        self.array = 0
        self.full = False
        self.fuse_refused = 0
        self.mbist_refused = 0
        self.faults = [dict() for _ in range(count)]

    def run(self, elements, background, fast=True):
        """One START: every step, BIRA per memory, image updated at each step end."""
        fail_logs = {}
        self.mem_fail = [0] * len(self.mems)
        for step in range(num_steps(self.mems)):
            rows, cols = step_range(self.mems, step)
            for mem in step_mems(self.mems, step):
                memory = FaultyMemory(mem, self.faults[mem.index])
                repair = Repair.decode(self.repairs[mem.index])
                if fast:
                    records = memory.fast_fail_log(elements, background, rows, cols, repair)
                else:
                    records = memory.run_step(elements, background, rows, cols, repair)
                fail_logs[mem.index] = records
                self.mem_fail[mem.index] = int(bool(records))
                status, new = bira_reference(mem, repair, records, self.row_repair)
                self.status[mem.index] = status
                if status == REPAIRED:
                    self.repairs[mem.index] = new.encode()
                    self.changed[mem.index] = 1
        return fail_logs

    def program(self):
        self.array, self.full = program_pass(self.array, self.repairs, self.changed)
        if not self.full:
            self.changed = [0] * len(self.mems)
        return self.full

    def fuse_update(self, action, changes, busy):
        """A fuse segment update as it reaches clk. One with no action bit that changes no field is ignored and
        keeps REFUSED. One that meets a busy fuse controller or MBIST is refused whole and sets REFUSED, and any
        other is accepted and clears it. Returns True when it is accepted."""
        if not action and not changes:
            return False
        self.fuse_refused = int(busy)
        return not busy

    def mbist_update(self, action, changes, refused):
        """An MBIST segment update as it reaches clk, with the same rules as fuse_update. refused is True while
        MBIST runs, or for a START before REPAIR_DONE."""
        if not action and not changes:
            return False
        self.mbist_refused = int(refused)
        return not refused

    @property
    def top_refused(self):
        """The top segment's REFUSED: MBIST or fuse REFUSED."""
        return self.mbist_refused | self.fuse_refused

    def clk_reset(self):
        """rst_n clears both REFUSED bits and FULL."""
        self.full = False
        self.fuse_refused = 0
        self.mbist_refused = 0

    def reload(self, array=None):
        result = reload(self.array if array is None else array, len(self.mems))
        self.repairs = list(result.repairs)
        self.flags = list(result.flags)
        self.changed = [0] * len(self.mems)
        self.status = [UNTESTED] * len(self.mems)
        return result

    def chain(self):
        return chain_stream(self.mems, self.repairs, self.row_repair)
