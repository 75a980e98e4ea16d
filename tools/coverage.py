#!/usr/bin/env python3
"""Merge the test runs' Verilator coverage and check it against the test plan."""
import fnmatch
import os
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
BUILD = Path(os.environ.get("FR_BUILD_DIR", ROOT / "build" / "sim"))
DATA = BUILD / "coverage"
OUT = Path(os.environ.get("FR_COVERAGE_OUT", ROOT / "build" / "coverage"))
WAIVERS = ROOT / "dv" / "coverage_waivers.txt"
PLAN = ROOT / "doc" / "verification.rst"
FILELIST = ROOT / "rtl" / "fr_top.f"
CHECKERS = ROOT / "rtl" / "chk"

LINE_MIN = 90.0
BRANCH_MIN = 90.0
KINDS = ("line", "branch", "all", "file")


def fail(errors, text):
    errors.append(text)
    print("FAIL: " + text)


def merge(dats, merged):
    """Merge the per-run files with verilator_coverage."""
    cmd = ["verilator_coverage", "--write", str(merged)] + [str(d) for d in dats]
    result = subprocess.run(cmd, capture_output=True, text=True)
    if result.returncode != 0 or not merged.exists():
        raise RuntimeError("verilator_coverage failed: " + result.stderr.strip())


def read_points(path):
    """Yield (fields, count) for every point of a coverage data file."""
    with open(path, encoding="latin-1") as handle:
        for raw in handle:
            if not raw.startswith("C '"):
                continue
            key, _, count = raw[3:].rstrip("\n").rpartition("' ")
            fields = {}
            for item in key.split("\x01"):
                if "\x02" in item:
                    name, _, value = item.partition("\x02")
                    fields[name] = value
            yield fields, int(count)


def rtl_files():
    """Design sources of the default build, relative to the repository."""
    files = []
    for raw in FILELIST.read_text().splitlines():
        line = raw.strip()
        if line and not line.startswith(("+", "-", "//")):
            files.append(line)
    return files


def relative(path):
    try:
        return str(Path(path).resolve().relative_to(ROOT))
    except ValueError:
        return str(path)


def counted(rel):
    return rel.startswith("rtl/") and not rel.startswith("rtl/chk/")


def read_waivers(errors):
    """Each line: kind | file glob | source regex | reason."""
    waivers = []
    if not WAIVERS.exists():
        fail(errors, f"waiver file {relative(WAIVERS)} is missing")
        return waivers
    for number, raw in enumerate(WAIVERS.read_text().splitlines(), 1):
        line = raw.strip()
        if not line or line.startswith("#"):
            continue
        parts = [p.strip() for p in line.split("|")]
        if len(parts) != 4 or parts[0] not in KINDS or not parts[1] or not parts[3]:
            fail(errors, f"{relative(WAIVERS)}:{number}: needs kind | file | source regex | reason")
            continue
        try:
            pattern = re.compile(parts[2]) if parts[2] else None
        except re.error as exc:
            fail(errors, f"{relative(WAIVERS)}:{number}: bad regex: {exc}")
            continue
        waivers.append({"line": number, "kind": parts[0], "glob": parts[1], "regex": pattern,
                        "reason": parts[3], "used": 0})
    return waivers


def plan_points(errors):
    """Cover point names from the test plan's cover point table."""
    if not PLAN.exists():
        fail(errors, f"test plan {relative(PLAN)} is missing")
        return []
    text = PLAN.read_text()
    start = text.find("Cover points")
    if start < 0:
        fail(errors, "test plan has no Cover points section")
        return []
    names = []
    section = text[start:]
    # a range such as ``cov_slot_width_01`` to ``cov_slot_width_16``
    for prefix, first, last in re.findall(r"``(cov_[a-z0-9_]*?)(\d+)`` to ``\1(\d+)``", section):
        for number in range(int(first), int(last) + 1):
            names.append(f"{prefix}{number:0{len(first)}d}")
    for name in re.findall(r"``(cov_[a-z0-9_]+)``", section):
        if name not in names:
            names.append(name)
    if not names:
        fail(errors, "test plan lists no cover points")
    return names


def main():
    errors = []
    OUT.mkdir(parents=True, exist_ok=True)
    dats = sorted(DATA.glob("*.dat")) if DATA.is_dir() else []
    if not dats:
        fail(errors, f"no coverage data in {DATA}; run make test first")
        return 1
    merged = OUT / "merged.dat"
    try:
        merge(dats, merged)
    except (OSError, RuntimeError) as exc:
        fail(errors, str(exc))
        return 1

    # points by kind, summed over instances
    lines = defaultdict(int)
    branches = defaultdict(int)
    covers = defaultdict(int)
    seen_files = set()
    for fields, count in read_points(merged):
        kind = fields.get("t")
        rel = relative(fields.get("f", ""))
        if kind == "user":
            covers[fields.get("o", "")] += count
            continue
        if not counted(rel):
            continue
        seen_files.add(rel)
        point = (rel, int(fields.get("l", 0)), fields.get("n", ""), fields.get("o", ""))
        if kind == "line":
            lines[point] += count
        elif kind == "branch":
            branches[point] += count

    # exclusions
    waivers = read_waivers(errors)
    sources = {}

    def source_line(rel, number):
        if rel not in sources:
            path = ROOT / rel
            sources[rel] = path.read_text().splitlines() if path.exists() else []
        text = sources[rel]
        return text[number - 1] if 0 < number <= len(text) else ""

    def waived(kind, point):
        rel, number = point[0], point[1]
        for waiver in waivers:
            if waiver["kind"] not in (kind, "all") or not fnmatch.fnmatch(rel, waiver["glob"]):
                continue
            if waiver["regex"] is None or waiver["regex"].search(source_line(rel, number)):
                waiver["used"] += 1
                return waiver
        return None

    report = []
    excluded = []
    per_file = defaultdict(lambda: [0, 0, 0, 0])
    for kind, points, slot in (("line", lines, 0), ("branch", branches, 2)):
        for point, count in sorted(points.items()):
            waiver = waived(kind, point)
            if waiver:
                excluded.append(f"{kind} {point[0]}:{point[1]} ({waiver['reason']})")
                continue
            per_file[point[0]][slot] += 1
            if count > 0:
                per_file[point[0]][slot + 1] += 1
            elif kind == "line":
                report.append(f"  uncovered line   {point[0]}:{point[1]}")
            else:
                report.append(f"  uncovered branch {point[0]}:{point[1]} {point[3]}")

    # every design file must be in the data unless waived whole
    for rel in rtl_files():
        if rel in seen_files:
            continue
        file_waiver = next((w for w in waivers if w["kind"] == "file" and fnmatch.fnmatch(rel, w["glob"])), None)
        if file_waiver:
            file_waiver["used"] += 1
            excluded.append(f"file {rel} ({file_waiver['reason']})")
        else:
            fail(errors, f"{rel} has no coverage data")

    for waiver in waivers:
        if waiver["used"] == 0:
            fail(errors, f"{relative(WAIVERS)}:{waiver['line']}: exclusion matches nothing")

    line_total = sum(v[0] for v in per_file.values())
    line_hit = sum(v[1] for v in per_file.values())
    branch_total = sum(v[2] for v in per_file.values())
    branch_hit = sum(v[3] for v in per_file.values())
    line_pct = 100.0 * line_hit / line_total if line_total else 0.0
    branch_pct = 100.0 * branch_hit / branch_total if branch_total else 0.0

    # test plan cover points
    implemented = set()
    for path in CHECKERS.glob("*.sv"):
        implemented.update(re.findall(r"\b(cov_[a-z0-9_]+)\s*:", path.read_text()))
    cover_lines = []
    for name in plan_points(errors):
        if name not in implemented:
            fail(errors, f"cover point {name} is in the test plan but in no checker")
        elif name not in covers:
            fail(errors, f"cover point {name} is not in the coverage data")
        elif covers[name] == 0:
            fail(errors, f"cover point {name} was never hit")
        cover_lines.append(f"  {name:32s} {covers.get(name, 0)}")

    summary = [
        f"coverage data: {len(dats)} files from {DATA}",
        f"lines:    {line_hit}/{line_total} = {line_pct:.2f} percent (minimum {LINE_MIN})",
        f"branches: {branch_hit}/{branch_total} = {branch_pct:.2f} percent (minimum {BRANCH_MIN})",
        f"exclusions applied: {len(excluded)}",
    ]
    if line_total == 0 or line_pct < LINE_MIN:
        fail(errors, f"line coverage {line_pct:.2f} percent is below {LINE_MIN}")
    if branch_total == 0 or branch_pct < BRANCH_MIN:
        fail(errors, f"branch coverage {branch_pct:.2f} percent is below {BRANCH_MIN}")

    files = ["per file (lines hit/total, branches hit/total):"]
    for rel, (lt, lh, bt, bh) in sorted(per_file.items()):
        files.append(f"  {rel:36s} {lh:5d}/{lt:<5d} {bh:5d}/{bt:<5d}")
    text = "\n".join(summary + files + ["cover points (hits):"] + cover_lines
                     + ["exclusions:"] + ["  " + e for e in excluded] + report
                     + ["errors:"] + ["  " + e for e in errors]) + "\n"
    (OUT / "coverage_report.txt").write_text(text)
    print("\n".join(summary))
    print(f"report: {OUT / 'coverage_report.txt'}")
    return 1 if errors else 0


if __name__ == "__main__":
    sys.exit(main())
