#!/usr/bin/env python3
"""Synthesis summary per unit"""

import argparse
import re
import sys
from pathlib import Path

UNIT_PREFIX = re.compile(r"^u_(gx_[a-z0-9_]+?)\.")
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[0-9.]+)$")
STARTPOINT = re.compile(r"^Startpoint (\S+), (rising|falling) edge of (\S+)$")
ARC = re.compile(r"^\s*-?[0-9.]+\s+-?[0-9.]+\s+[v^]\s+\d+\s+[0-9.]+\s+[0-9.]+\s+(\S+)/(\S+) -> (\S+) \((\S+)\) \S+$")
PORT_LINE = re.compile(r"^\s*-?[0-9.]+\s+-?[0-9.]+\s+[v^]\s+\d+\s+[0-9.]+\s+[0-9.]+\s+\S+ \(port\) \S+$")
ESTIMATE_PATH = re.compile(
    r"^Path from (\S+) to (\S+): starts at (-?[0-9.]+), arrives at (-?[0-9.]+), "
    r"is needed at (-?[0-9.]+), slack (-?[0-9.]+)$")
CLOCK_PINS = {"CLK", "clk", "CK"}


class ReportError(Exception):
    pass


def read_lines(path):
    if not path.is_file():
        raise ReportError(f"{path}: report missing")
    lines = path.read_text().splitlines()
    if not lines:
        raise ReportError(f"{path}: report empty")
    return lines


def number(path, field, text):
    try:
        return float(text)
    except ValueError as error:
        raise ReportError(f"{path}: {field} '{text}' is not a number") from error


def unit_of(point, top, units):
    match = UNIT_PREFIX.match(point)
    if match and match.group(1) in units:
        return match.group(1)
    return top


def parse_results(path):
    fields = {}
    for line in read_lines(path):
        if line.startswith("#") or line.startswith("slacks are") or not line.strip():
            continue
        match = re.match(r"^(cells|registers|area|worst slack|total negative slack|cpu|peak memory) (\S+)", line)
        if not match:
            raise ReportError(f"{path}: cannot parse '{line}'")
        fields[match.group(1)] = match.group(2)
    for needed in ("cells", "registers", "area", "worst slack"):
        if needed not in fields:
            raise ReportError(f"{path}: no '{needed}' line")
        fields[needed] = number(path, needed, fields[needed])
    return fields


def parse_units(path):
    lines = read_lines(path)
    if lines[0].split() != ["unit", "cells", "registers", "macros", "area"]:
        raise ReportError(f"{path}: unexpected header '{lines[0]}'")
    units = {}
    for line in lines[1:]:
        words = line.split()
        if len(words) != 5:
            raise ReportError(f"{path}: cannot parse '{line}'")
        try:
            units[words[0]] = {
                "cells": int(words[1]),
                "registers": int(words[2]),
                "macros": int(words[3]),
                "area": float(words[4]),
            }
        except ValueError as error:
            raise ReportError(f"{path}: cannot parse '{line}' ({error})") from error
    if not units:
        raise ReportError(f"{path}: no unit rows")
    return units


def parse_paths(path, top, units):
    paths = []
    current = None
    for line in read_lines(path):
        match = ENDPOINT.match(line)
        if match:
            current = {"end": match.group(1), "slack": float(match.group(2)), "start": None, "levels": 0}
            paths.append(current)
            continue
        if current is None:
            if line.strip():
                raise ReportError(f"{path}: text before the first endpoint: '{line}'")
            continue
        match = STARTPOINT.match(line)
        if match:
            current["start"] = match.group(1)
            continue
        match = ARC.match(line)
        if match:
            if match.group(2) not in CLOCK_PINS:
                current["levels"] += 1
            continue
        stripped = line.strip()
        if (not stripped or stripped.startswith("delay ") or PORT_LINE.match(line)
                or re.match(r"^-?[0-9.]+\s+-?[0-9.]+\s+(input delay|clock|output delay)", stripped)
                or re.match(r"^-?[0-9.]+\s+(arrival at|required|slack)", stripped)
                or re.match(r"^-?[0-9.]+\s+-?[0-9.]+\s+(output external delay|data check|setup|recovery|clock uncertainty)",
                            stripped)):
            continue
        raise ReportError(f"{path}: cannot parse '{line}'")
    if not paths:
        raise ReportError(f"{path}: no timed path")
    for entry in paths:
        if entry["start"] is None:
            raise ReportError(f"{path}: endpoint {entry['end']} has no startpoint")
        entry["start_unit"] = unit_of(entry["start"], top, units)
        entry["end_unit"] = unit_of(entry["end"], top, units)
    return paths


def parse_estimate(path, top, units):
    paths = []
    for line in read_lines(path):
        if line.startswith("Path from"):
            match = ESTIMATE_PATH.match(line)
            if not match:
                raise ReportError(f"{path}: cannot parse '{line}'")
            start, end = match.group(1), match.group(2)
            paths.append({
                "start": start,
                "end": end,
                "slack": float(match.group(6)),
                "start_unit": unit_of(start, top, units),
                "end_unit": unit_of(end, top, units),
            })
    if not paths:
        raise ReportError(f"{path}: no 'Path from' section")
    return paths


def count_macros(path):
    in_top = False
    count = 0
    seen_total = False
    for line in read_lines(path):
        if line.startswith("==="):
            in_top = True
            continue
        words = line.split()
        if in_top and len(words) == 3 and words[2] == "cells":
            seen_total = True
        if in_top and len(words) == 3 and words[2].startswith(("fakeram", "fakeregfile")):
            count += int(words[0])
    if not seen_total:
        raise ReportError(f"{path}: no cell total line")
    return count


def worst(paths, keep):
    chosen = [entry for entry in paths if keep(entry)]
    return min(chosen, key=lambda entry: entry["slack"]) if chosen else None


def slack_text(entry):
    return f"{entry['slack']:9.1f}" if entry else f"{'-':>9}"


def summarize(folder, stem):
    top = stem.rsplit("_", 1)[0]
    results = parse_results(folder / f"{stem}.results.rpt")
    units = parse_units(folder / f"{stem}.units.rpt")
    paths = parse_paths(folder / f"{stem}.paths.rpt", top, units)
    estimate = parse_estimate(folder / f"{stem}.estimate.rpt", top, units)
    macros = count_macros(folder / f"{stem}.cells.rpt")

    # Check that the units add up to the whole
    for field in ("cells", "registers"):
        total = sum(row[field] for row in units.values())
        if total != results[field]:
            raise ReportError(f"{stem}: unit {field} add up to {total}, results say {results[field]}")
    total_macros = sum(row["macros"] for row in units.values())
    if total_macros != macros:
        raise ReportError(f"{stem}: unit macros add up to {total_macros}, cell usage says {macros}")

    print(f"== {stem}: {results['cells']:.0f} cells, {results['registers']:.0f} registers, "
          f"{macros} macros, area {results['area']:.1f} um2")
    print(f"   worst slack by the layout estimate: {min(entry['slack'] for entry in estimate):.1f} ps")
    print(f"   worst slack by ideal clocks and fan-out wires: {results['worst slack']:.1f} ps")
    print("   per unit, ideal slack of paths ending in it (into) and of paths leaving it (out),")
    print("   estimate slack of the listed estimate paths that touch it (- where none is listed)")
    print(f"   {'unit':<12} {'into ps':>9} {'out ps':>9} {'estim ps':>9} {'cells':>8} {'regs':>7} "
          f"{'macros':>6} {'area um2':>10}  levels  worst path into the unit")
    for unit, row in units.items():
        into = worst(paths, lambda entry: entry["end_unit"] == unit)
        out = worst(paths, lambda entry: entry["start_unit"] == unit and entry["end_unit"] != unit)
        guess = worst(estimate, lambda entry: unit in (entry["start_unit"], entry["end_unit"]))
        route = f"{into['levels']:6d}  {into['start']} -> {into['end']}" if into else "     -"
        print(f"   {unit:<12} {slack_text(into)} {slack_text(out)} {slack_text(guess)} {row['cells']:8d} "
              f"{row['registers']:7d} {row['macros']:6d} {row['area']:10.1f}  {route}")
    missing = [unit for unit, row in units.items()
               if row["registers"] + row["macros"] > 0
               and not any(unit in (entry["start_unit"], entry["end_unit"]) for entry in paths)]
    if missing:
        raise ReportError(f"{stem}: no path listed for units with registers: {', '.join(missing)}")


def main():
    parser = argparse.ArgumentParser(
        description="Print the slack, cells, macros and area of each unit from the synthesis reports. "
        "A missing report or section, or a line that cannot be parsed, is an error.")
    parser.add_argument("--dir", default="build/synth", type=Path, help="folder of the reports")
    parser.add_argument("stems", nargs="*", default=["gx_xpf_large", "gx_lex_large"],
                        help="reports to read, as TOP_BUILD (default: gx_xpf_large gx_lex_large)")
    args = parser.parse_args()
    try:
        for stem in args.stems:
            summarize(args.dir, stem)
    except ReportError as error:
        print(f"report_synth: error: {error}", file=sys.stderr)
        return 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
