#!/usr/bin/env python3
"""One-line RTL mutants: draw them into the table, or run each against its test on a copy."""
import argparse
import os
import random
import re
import shutil
import subprocess
import sys
import threading
import time
import xml.etree.ElementTree as ET
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
TABLE = ROOT / "dv/mutants.tsv"
WORK = ROOT / "build/mutants"
UNIT_DIRS = ["rtl/scan", "rtl/mem", "rtl/tap", "rtl/top", "rtl/wrap", "rtl/axi"]
SKIP_FILES = {"fr_cg.v", "fr_ram.v", "fr_ram_array.v"}
COLUMNS = ["id", "kind", "file", "line", "old", "new", "test", "waiver", "known"]
RUN_TIMEOUT = 1500

# test times of the last make test, to start the longest mutant runs first
TEST_TIMES = Path(os.environ.get("FR_TEST_TIMES", ROOT / "build/pytest.xml"))
UNKNOWN_TEST_SECONDS = 60.0

# Fixed operator list, tried in a seeded order; the first that applies is used.
OPERATORS = [
    ("eq-ne", r"==", "!="),
    ("ne-eq", r"!=", "=="),
    ("and-or", r"&&", "||"),
    ("or-and", r"\|\|", "&&"),
    ("band-bor", r"(?<=[\w)\]}] )&(?= [\w({~!])", "|"),
    ("bor-band", r"(?<=[\w)\]}] )\|(?= [\w({~!])", "&"),
    ("xor-or", r"(?<=[\w)\]}] )\^(?= [\w({~!])", "|"),
    ("add-sub", r"(?<=[\w)\]}] )\+(?= [\w({'])", "-"),
    ("sub-add", r"(?<=[\w)\]}] )-(?= [\w({'])", "+"),
    ("lt-le", r"(?<=[\w)\]}] )<(?= [\w({'])", "<="),
    ("gt-ge", r"(?<=[\w)\]}] )>(?= [\w({'])", ">="),
    ("one-zero", r"1'b1", "1'b0"),
    ("zero-one", r"1'b0", "1'b1"),
    ("drop-not", r"!(?=[\w(])", ""),
    ("drop-inv", r"~(?=[\w(])", ""),
]

# A line is control when it is a condition, sets a one-bit flag, or drives a state,
# handshake, enable, count or mode signal; everything else is data path.
CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|<= 1'b|= 1'b|state|valid|start|done|busy|enable|_en\b|go\b|live|phase|ready|req|"
    r"ack|hold|commit|count|pending|refuse|update|config|resync|last|first|fail|flag|mode|sel\b"
)
SKIP_LINE = re.compile(
    r"^\s*(//|input|output|inout|reg\b|wire\s+[^=]*;|integer|localparam|parameter|module|endmodule|"
    r"function|endfunction|task|`|\.|\)|end\b|begin|generate|endgenerate|genvar|always|initial|else\s*begin|"
    r"for\s*\(|.*rst_n)"
)


def expression_start(text):
    """Index where the expression part of a statement begins (after its assignment)."""
    match = re.search(r"(<=|(?<![=!<>])=(?!=))", text)
    if re.match(r"\s*(if|else if|case)\b", text) or not match:
        return 0
    return match.end()


def apply_operator(text, order):
    start = expression_start(text)
    for name, pattern, replacement in order:
        match = re.compile(pattern).search(text, start)
        if match:
            return name, text[:match.start()] + replacement + text[match.end():]
    return None, None


def candidates():
    lines = []
    for folder in UNIT_DIRS:
        for path in sorted((ROOT / folder).glob("*.v")):
            if path.name in SKIP_FILES:
                continue
            for number, text in enumerate(path.read_text().splitlines(), 1):
                code = text.split("//")[0].rstrip()
                if not code.strip() or SKIP_LINE.match(code):
                    continue
                if apply_operator(code, OPERATORS)[0] is None:
                    continue
                kind = "control" if CONTROL_WORDS.search(code) else "data"
                lines.append((kind, path.relative_to(ROOT).as_posix(), number, code.strip()))
    return lines


def read_table():
    if not TABLE.exists():
        return []
    rows = []
    for text in TABLE.read_text().splitlines():
        if text.startswith("#") or not text.strip():
            continue
        fields = text.split("\t")
        if fields[0] == "id":
            continue
        rows.append(dict(zip(COLUMNS, fields + [""] * (len(COLUMNS) - len(fields)))))
    return rows


def write_table(rows):
    header = [
        "# Deliberate test bugs: one-line RTL faults, each applied by tools/mutants.py to a copy of the",
        "# tree and run against its test. They are never a switch in the product. Rows are only added",
        "# by later draws, and a row leaves only if it does not build or its line is gone. waiver: at",
        "# most two survivors, with the reason they cannot be killed; known: a survivor still waiting",
        "# for its new test, listed in the README known issues.",
        "\t".join(COLUMNS),
    ]
    body = ["\t".join(str(row.get(c, "")) for c in COLUMNS) for row in rows]
    TABLE.write_text("\n".join(header + body) + "\n")


def shuffled(items, seed, count):
    """shuf with a fixed random source, so a draw can be repeated."""
    WORK.mkdir(parents=True, exist_ok=True)
    source = WORK / f"random_{seed}.bin"
    source.write_bytes(random.Random(seed).randbytes(1 << 16))
    text = "\n".join("\t".join(str(f) for f in item) for item in items) + "\n"
    out = subprocess.run(["shuf", "-n", str(count), f"--random-source={source}"], input=text,
                         capture_output=True, text=True, check=True).stdout
    return [line.split("\t", 3) for line in out.splitlines()]


def changed_lines(revision):
    """(file, line) of every RTL line added or changed since a revision, for a draw over new work."""
    diff = subprocess.run(["git", "diff", "-U0", revision, "--"] + UNIT_DIRS, cwd=ROOT,
                          capture_output=True, text=True, check=True).stdout
    lines = set()
    path = None
    for text in diff.splitlines():
        if text.startswith("+++ "):
            path = text[6:] if text.startswith("+++ b/") else None
        hunk = re.match(r"@@ -\S+ \+(\d+)(?:,(\d+))? @@", text)
        if hunk and path:
            first, length = int(hunk.group(1)), int(hunk.group(2) or 1)
            lines.update((path, number) for number in range(first, first + length))
    return lines


def draw(count, seed, since=None):
    rows = read_table()
    taken = {(row["file"], row["old"]) for row in rows}
    pool = [c for c in candidates() if (c[1], c[3]) not in taken]
    if since:
        changed = changed_lines(since)
        pool = [c for c in pool if (c[1], c[2]) in changed]
    picked = []
    for kind in ("control", "data"):
        share = count // 2 if kind == "control" else count - count // 2
        picked += shuffled([c for c in pool if c[0] == kind], seed, share)
    rng = random.Random(seed)
    next_id = max([int(row["id"][1:]) for row in rows] + [0]) + 1
    for kind, path, number, old in picked:
        order = OPERATORS[:]
        rng.shuffle(order)
        _, new = apply_operator(old, order)
        rows.append({"id": f"M{next_id:02d}", "kind": kind, "file": path, "line": number, "old": old,
                     "new": new.strip(), "test": "", "waiver": ""})
        next_id += 1
    write_table(rows)
    print(f"drew {len(picked)} mutants into {TABLE.relative_to(ROOT)}")


def make_copy(row, slot):
    """The mutated copy, made in the worker's slot folder.

    Verilator writes source paths into the C++ it generates (assertion messages), so every copy of one
    worker sits at the same path and an unchanged module compiles to a cache hit.
    """
    copy = WORK / f"slot{slot}"
    if copy.exists():
        shutil.rmtree(copy)
    ignore = shutil.ignore_patterns("__pycache__", "*.pyc", "sim_build*")
    for folder in ("rtl", "dv"):
        shutil.copytree(ROOT / folder, copy / folder, ignore=ignore)
    target = copy / row["file"]
    lines = target.read_text().splitlines(keepends=True)
    hits = [i for i, text in enumerate(lines) if text.split("//")[0].strip() == row["old"]]
    if not hits:
        return None
    index = min(hits, key=lambda i: abs(i + 1 - int(row["line"])))
    lines[index] = lines[index].replace(row["old"], row["new"], 1)
    target.write_text("".join(lines))
    return copy


def builds(copy, top):
    """Lint the mutated tree from one module down (a unit alone takes seconds, the whole top a minute)."""
    return subprocess.run(["verilator", "--lint-only", "-Wno-fatal", "-Wno-lint", "-Wno-style",
                           "-f", "rtl/fr_top.f", "--top-module", top],
                          cwd=copy, capture_output=True, text=True)


ENVIRONMENT_ERROR = re.compile(r"\s*(OSError|FileNotFoundError|PermissionError|IsADirectoryError|ImportError|"
                               r"ModuleNotFoundError|SyntaxError|NameError)\b")


def prove_equivalent(row):
    """A row whose test column reads "equivalent: COMMAND" is settled by that proof, run in the tree."""
    command = row["test"].split(":", 1)[1].split()
    try:
        result = subprocess.run(command, cwd=ROOT, capture_output=True, text=True, timeout=RUN_TIMEOUT)
    except subprocess.TimeoutExpired:
        return row, "proof time-out", ""
    if result.returncode == 0:
        return row, "proved equivalent", ""
    return row, "proof failed", (result.stdout + result.stderr)[-400:]


def run_one(row, slot=0):
    copy = make_copy(row, slot)
    if copy is None:
        return row, "line gone", ""
    if not row["test"]:
        return row, "no test", ""
    if row["test"].startswith("equivalent:"):
        return prove_equivalent(row)
    lint = builds(copy, Path(row["file"]).stem)
    if lint.returncode != 0:
        # a unit may not elaborate alone on its default parameters, so only the whole top decides
        lint = builds(copy, "fr_top")
    if lint.returncode != 0:
        return row, "no build", lint.stderr[-400:]
    tests, cocotb_names = split_test(row["test"])
    if cocotb_names and len(tests) != 1:
        return row, "error", "a cocotb test name needs exactly one pytest test"
    # The copy builds like the test stage, with coverage and from the tree's paths but for its mutated file,
    # so that every object its mutation leaves unchanged is a compiler cache hit from the test stage.
    env = dict(os.environ, FR_BUILD_DIR=str(copy / "build" / "sim"), FR_COVERAGE="1", FR_SOURCE_ROOT=str(ROOT),
               FR_MUTATED_FILE=row["file"])
    env.pop("COCOTB_TEST_FILTER", None)
    if cocotb_names:
        # the runner lets the environment override its own filter, so only the named cocotb tests run
        env["COCOTB_TEST_FILTER"] = r"\.(" + "|".join(re.escape(name) for name in cocotb_names) + ")$"
    report = copy / "result.xml"
    command = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", "-p", "no:xdist",
               f"--junitxml={report}"] + tests
    try:
        result = subprocess.run(command, cwd=copy, env=env, capture_output=True, text=True,
                                timeout=RUN_TIMEOUT)
    except subprocess.TimeoutExpired:
        return row, "time-out", ""
    if result.returncode == 0:
        return row, "survived", ""
    try:
        root = ET.parse(report).getroot()
    except (ET.ParseError, FileNotFoundError):
        return row, "no result", result.stdout[-400:]
    # A failure of the test environment itself (a file, an import, a name) is no kill.
    killers = []
    for case in root.iter("testcase"):
        failure = case.find("failure")
        if failure is not None and not ENVIRONMENT_ERROR.match(failure.get("message", "")):
            killers.append(case.get("name"))
    failed_cocotb = cocotb_failures(copy / "build")
    if cocotb_names and not set(cocotb_names) & set(failed_cocotb):
        # a filter that ran none of its tests also fails the pytest item, and that is no kill
        return row, "error", f"none of {' '.join(cocotb_names)} failed\n" + result.stdout[-400:]
    if killers:
        detail = "by " + " ".join(killers)
        if failed_cocotb:
            detail += " (cocotb: " + " ".join(failed_cocotb) + ")"
        return row, "killed", detail
    return row, "error", result.stdout[-400:]


def split_test(text):
    """pytest arguments and the cocotb test names (cocotb:NAME) of a row's test column."""
    tests, names = [], []
    for word in text.split():
        if word.startswith("cocotb:"):
            names.append(word[len("cocotb:"):])
        else:
            tests.append(word)
    return tests, names


def cocotb_failures(build_dir):
    """Names of the cocotb tests that failed in a copy's simulator runs."""
    names = []
    for path in sorted(Path(build_dir).rglob("results_*.xml")):
        try:
            root = ET.parse(path).getroot()
        except ET.ParseError:
            continue
        for case in root.iter("testcase"):
            if case.find("failure") is not None or case.find("error") is not None:
                names.append(case.get("name"))
    return names


def cocotb_times(build_dir):
    """Seconds of every cocotb test in a copy's simulator runs, failed ones marked."""
    lines = []
    for path in sorted(Path(build_dir).rglob("results_*.xml")):
        try:
            root = ET.parse(path).getroot()
        except ET.ParseError:
            continue
        for case in root.iter("testcase"):
            failed = case.find("failure") is not None or case.find("error") is not None
            lines.append(f"{case.get('name')} {float(case.get('time', 0)):.1f}{' failed' if failed else ''}")
    return lines


def test_seconds():
    """Seconds of each test in the last junit report, named as the table names tests."""
    try:
        root = ET.parse(TEST_TIMES).getroot()
    except (OSError, ET.ParseError):
        return {}
    times = {}
    for case in root.iter("testcase"):
        path = case.get("classname", "").replace(".", "/") + ".py"
        times[f"{path}::{case.get('name')}"] = float(case.get("time", 0))
    return times


def row_seconds(row, times):
    return sum(times.get(test, UNKNOWN_TEST_SECONDS) for test in split_test(row["test"])[0])


def build_key(row):
    """Name of the simulator build that a row's tests compile, for the compiler cache."""
    if row["test"].startswith("equivalent:"):
        return None
    tests = split_test(row["test"])[0]
    if not tests:
        return row["id"]
    module, _, name = tests[0].partition("::")
    module = Path(module).stem
    nodes = re.search(r"\[n?(\d+)(-s\d+)?\]$", name)
    if module == "test_scan_nocmp":
        return "tb_nocmp_n2"
    if module.startswith("test_scan_") or module in ("test_review_corners", "test_design_review", "test_tap_stress"):
        return f"tb_n{nodes.group(1)}" if nodes and module != "test_tap_stress" else "tb_n2"
    if module == "test_bira_unit":
        return "bira_unit_norow" if "norow" in name else "bira_unit_default"
    if module in ("test_mem_top", "test_mem_stress", "test_tap_top"):
        # the memory top builds, by build option and memory list
        if module == "test_tap_top" or name == "test_mem_default_list":
            return "mem_top_default"
        if name == "test_mem_norow":
            return "mem_top_norow_small"
        if name == "test_mem_reload_only":
            return "mem_top_reload_small"
        return "mem_top_default_small"
    return module


def run_all(rows, jobs):
    """Run the rows on jobs threads, longest first.

    The first run of each simulator build compiles it alone; the other rows on that build wait until it
    has finished, so that they take nearly every object from the compiler cache instead of compiling
    the same model side by side. Each worker keeps to the builds it has made where it can, because its
    copies sit at its own path and another worker's first build of them misses every object whose code
    holds a source path.
    """
    times = test_seconds()
    pending = sorted(rows, key=lambda row: -row_seconds(row, times))
    warm, building, results = set(), set(), []
    slot_keys = {}
    ready = threading.Condition()
    started = time.monotonic()

    def take(slot):
        """The next row for a worker: first one on a build this worker has made, whose objects it finds
        under the same paths, then one on a build no worker has made, then any."""
        with ready:
            while pending:
                allowed = [row for row in pending if build_key(row) is None or build_key(row) in warm
                           or build_key(row) not in building]
                ours = slot_keys.setdefault(slot, set())
                others = set().union(*[keys for other, keys in slot_keys.items() if other != slot])
                own = [row for row in allowed if build_key(row) in ours]
                fresh = [row for row in allowed if build_key(row) not in ours | others]
                if allowed:
                    row = (own or fresh or allowed)[0]
                    pending.remove(row)
                    key = build_key(row)
                    if key is not None:
                        building.add(key)
                        ours.add(key)
                    return row, key
                ready.wait()
            return None, None

    def worker(slot):
        while True:
            row, key = take(slot)
            if row is None:
                return
            begin = time.monotonic()
            try:
                result = run_one(row, slot)
            except Exception as error:  # noqa: BLE001
                # a crash is the row's outcome, so that no thread dies and leaves the others waiting
                result = (row, "error", repr(error))
            # the copy's sources and its cocotb test times stay under the row's id for a look at a
            # survivor; its simulator builds go, to spare the disk
            copy = WORK / f"slot{slot}"
            if (copy / "build").is_dir():
                (copy / "cocotb_times.txt").write_text(
                    "".join(line + "\n" for line in cocotb_times(copy / "build")))
            shutil.rmtree(copy / "build", ignore_errors=True)
            shutil.rmtree(WORK / row["id"], ignore_errors=True)
            if copy.exists():
                copy.rename(WORK / row["id"])
            with ready:
                building.discard(key)
                if result[1] in ("killed", "survived", "time-out"):
                    warm.add(key)
                results.append(result)
                print(f"{row['id']} {result[1]} in {time.monotonic() - begin:.0f} s "
                      f"({time.monotonic() - started:.0f} s)", flush=True)
                ready.notify_all()

    threads = [threading.Thread(target=worker, args=(slot,)) for slot in range(max(1, jobs))]
    for thread in threads:
        thread.start()
    for thread in threads:
        thread.join()
    order = {row["id"]: index for index, row in enumerate(rows)}
    return sorted(results, key=lambda result: order[result[0]["id"]])


def run(jobs, only):
    rows = [row for row in read_table() if not only or row["id"] in only]
    if not rows:
        print("no mutants in the table")
        return 1
    results = run_all(rows, jobs)
    counts = {}
    bad = 0
    waived = 0
    known = 0
    for row, outcome, detail in results:
        counts[outcome] = counts.get(outcome, 0) + 1
        note = ""
        if outcome == "survived" and row["waiver"]:
            waived += 1
            note = f" (waived: {row['waiver']})"
        elif outcome == "survived" and row["known"]:
            # A survivor still waiting for its new test is a listed known issue, like a
            # failing test marked as an expected failure; it is never counted as killed.
            known += 1
            note = f" (known issue: {row['known']})"
        elif outcome not in ("killed", "proved equivalent"):
            bad += 1
        elif row["known"] or row["waiver"]:
            note = " (killed, so its waiver or known-issue note must go)"
            bad += 1
        print(f"{row['id']} {row['file']}:{row['line']} {outcome}{note}  [{row['test']}]")
        if detail:
            print("   " + detail.replace("\n", "\n   "))
    print("mutants: " + ", ".join(f"{n} {k}" for k, n in sorted(counts.items()))
          + f"; {waived} survivors waived, {known} survivors listed as known issues")
    if waived > 2:
        print(f"{waived} survivors waived, more than 2")
        bad += 1
    return 1 if bad else 0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("action", choices=["draw", "run", "list"])
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--jobs", type=int, default=int(os.environ.get("JOBS", os.cpu_count() or 2)))
    parser.add_argument("--only", nargs="*")
    parser.add_argument("--since", help="draw only from RTL lines added or changed since this revision")
    args = parser.parse_args()
    if args.action == "draw":
        draw(args.count, args.seed, args.since)
        return 0
    if args.action == "list":
        counts = {}
        for kind, *_ in candidates():
            counts[kind] = counts.get(kind, 0) + 1
        print(counts)
        return 0
    return run(args.jobs, args.only)


if __name__ == "__main__":
    sys.exit(main())
