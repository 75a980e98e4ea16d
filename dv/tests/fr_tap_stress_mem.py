# Memory model glue for the TAP stress: March runs on faulty memories, fuse passes and reloads
import sys
from functools import lru_cache
from pathlib import Path

sys.path.insert(0, str(Path(__file__).resolve().parents[1] / "model"))

import fr_mem_model as mm  # noqa: E402
from fr_mem_stress import pass_faults  # noqa: E402
from fr_pads import SCAN_MEM_LIST  # noqa: E402

MEMS = mm.parse_mem_list(SCAN_MEM_LIST)
NUM_MEMS = len(MEMS)
FAULT_SLOTS = 16
PULSE_BURNS = range(10, 41)


def program_reads_written(store):
    """Every read of the program expects the data its address holds from the last write, so a stuck-at
    cell is the only thing that can fail and the model's fail log is exact."""
    written = None
    for address in range(16):
        word = store[address]
        if word >> 15 & 1:
            return False
        kind = word >> 12 & 3
        for op in range((word & 3) + 1):
            read, inverted = word >> (2 + 2 * op) & 1, word >> (3 + 2 * op) & 1
            if read:
                if written != (kind, inverted):
                    return False
            else:
                written = (kind, inverted)
        if word >> 14 & 1:
            break
    return True


def background_value(words):
    value = 0
    for index, word in enumerate(words):
        value |= (word & (0xFFFF if index == 4 else 0xFFFFFFFF)) << (32 * index)
    return value


def freeze(faults):
    return tuple(tuple(sorted(per_mem.items())) for per_mem in faults)


@lru_cache(maxsize=256)
def run_result(store, background, repairs, changed, faults):
    """(status, repairs, changed, mem_fail) after one START on the scan build's memories, all in step 0."""
    elements = mm.program_elements(list(store))
    value = background_value(background)
    status, new_repairs, new_changed, mem_fail = [], list(repairs), list(changed), []
    rows, cols = mm.step_range(MEMS, 0)
    for mem in MEMS:
        memory = mm.FaultyMemory(mem, dict(faults[mem.index]))
        repair = mm.Repair.decode(repairs[mem.index])
        records = memory.fast_fail_log(elements, value, rows, cols, repair)
        result, new = mm.bira_reference(mem, repair, records)
        status.append(result)
        mem_fail.append(int(bool(records)))
        if result == mm.REPAIRED:
            new_repairs[mem.index] = new.encode()
            new_changed[mem.index] = 1
    return tuple(status), tuple(new_repairs), tuple(new_changed), tuple(mem_fail)


@lru_cache(maxsize=256)
def reload_result(array):
    result = mm.reload(array, NUM_MEMS)
    return tuple(result.repairs), tuple(result.flags)


def program_result(array, repairs, changed):
    """(array, full, members) of a PROGRAM accepted with this image."""
    members = tuple(m for m in range(NUM_MEMS) if changed[m])
    new, full = mm.program_pass(array, list(repairs), list(changed))
    return (array if full else new), int(full), members


def used_slots(array):
    return mm.used_slots(array)


def new_faults(rng, faults, repairs, unrepairable=False, fresh=()):
    """Stuck-at cells added to a few memories, placed through their current repairs; a memory whose table
    would overflow starts again from a fresh set. With unrepairable, one memory gets five cells in five
    rows and five bits, more than two spare rows and two spare columns can cover. The memories in fresh
    lose their old cells first."""
    faults = [{} if m in fresh else dict(per_mem) for m, per_mem in enumerate(faults)]
    chosen = rng.sample(MEMS, rng.randint(1, NUM_MEMS))
    for mem in chosen:
        cells, _ = pass_faults(rng, mem, repairs[mem.index], first=not faults[mem.index])
        if unrepairable and mem is chosen[0]:
            repair = mm.Repair.decode(repairs[mem.index])
            places = zip(rng.sample(range(mem.rows), 5), rng.sample(range(mem.width), 5))
            cells = {(repair.row_map(row, mem.rows)[0], rng.randrange(mem.cols), repair.phys_col(bit)):
                     rng.getrandbits(1) for row, bit in places}
        merged = {**faults[mem.index], **cells}
        faults[mem.index] = merged if len(merged) <= FAULT_SLOTS else cells
    return faults
