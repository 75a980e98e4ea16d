#!/usr/bin/env python3
"""Check that sw/fr_regs.h defines exactly the localparams of rtl/include/fr_seg.vh and fr_axi.vh.

Usage: check_regs.py [VH_FILE ... HEADER_FILE]
"""
import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]
VHS = [ROOT / "rtl/include/fr_seg.vh", ROOT / "rtl/include/fr_axi.vh"]
HEADER = ROOT / "sw/fr_regs.h"

LOCALPARAM = re.compile(r"localparam\s+(?:\[\s*\d+\s*:\s*\d+\s*\]\s*)?(\w+)\s*=\s*([^;]+?)\s*;$")
SIZED = re.compile(r"(\d+)?'([bBdDhH])([0-9a-fA-F_]+)$")
DEFINE = re.compile(r"#define\s+(\w+)(?:\s+(.+?))?$")


def verilog_value(text):
    text = text.replace("_", "") if "'" in text else text
    sized = SIZED.match(text)
    if sized:
        base = {"b": 2, "d": 10, "h": 16}[sized.group(2).lower()]
        return int(sized.group(3).replace("_", ""), base)
    if re.fullmatch(r"\d+", text):
        return int(text)
    raise ValueError(text)


def c_value(text):
    text = text.strip()
    while text.startswith("(") and text.endswith(")"):
        text = text[1:-1].strip()
    text = re.sub(r"[uU][lL]{0,2}$|[lL]{1,2}[uU]?$", "", text)
    if re.fullmatch(r"0[xX][0-9a-fA-F]+|[1-9]\d*|0", text):
        return int(text, 0)
    raise ValueError(text)


def strip_c_comment(line, in_block):
    out = ""
    while line:
        if in_block:
            end = line.find("*/")
            if end < 0:
                return out, True
            line = line[end + 2:]
            in_block = False
        else:
            start = line.find("/*")
            slash = line.find("//")
            if slash >= 0 and (start < 0 or slash < start):
                return out + line[:slash], False
            if start < 0:
                return out + line, False
            out += line[:start]
            line = line[start + 2:]
            in_block = True
    return out, in_block


def parse_vh(path, errors):
    names = {}
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line = raw.split("//", 1)[0].strip()
        if not line:
            continue
        match = LOCALPARAM.match(line)
        try:
            if not match:
                raise ValueError(line)
            names[match.group(1)] = verilog_value(match.group(2).strip())
        except ValueError:
            errors.append(f"{path.name}:{number}: cannot parse: {raw.strip()}")
    return names


def parse_header(path, errors):
    names = {}
    guard = None
    in_block = False
    for number, raw in enumerate(path.read_text().splitlines(), 1):
        line, in_block = strip_c_comment(raw, in_block)
        line = line.strip()
        if not line:
            continue
        ifndef = re.fullmatch(r"#ifndef\s+(\w+)", line)
        if ifndef and guard is None:
            guard = ifndef.group(1)
            continue
        if line == "#endif":
            continue
        match = DEFINE.match(line)
        try:
            if not match:
                raise ValueError(line)
            if match.group(2) is None:
                if match.group(1) != guard:
                    raise ValueError(line)
                continue
            names[match.group(1)] = c_value(match.group(2))
        except ValueError:
            errors.append(f"{path.name}:{number}: cannot parse: {raw.strip()}")
    return names


def main(argv):
    vhs, header = ([Path(a) for a in argv[:-1]], Path(argv[-1])) if len(argv) >= 2 else (VHS, HEADER)
    errors = []
    for path in (*vhs, header):
        if not path.is_file():
            errors.append(f"missing: {path}")
    if errors:
        print("\n".join(errors))
        return 1
    verilog = {}
    for vh in vhs:
        for name, value in parse_vh(vh, errors).items():
            if name in verilog:
                errors.append(f"{vh.name}: {name} is defined twice")
            verilog[name] = value
    c_names = parse_header(header, errors)
    vh_names = ", ".join(vh.name for vh in vhs)
    for name in sorted(set(verilog) - set(c_names)):
        errors.append(f"only in {vh_names}: {name} = {verilog[name]}")
    for name in sorted(set(c_names) - set(verilog)):
        errors.append(f"only in {header.name}: {name} = {c_names[name]}")
    for name in sorted(set(verilog) & set(c_names)):
        if verilog[name] != c_names[name]:
            errors.append(f"{name}: {vh_names} has {verilog[name]}, {header.name} has {c_names[name]}")
    if errors:
        print("\n".join(errors))
        return 1
    print(f"{len(verilog)} constants match")
    return 0


if __name__ == "__main__":
    sys.exit(main(sys.argv[1:]))
