#!/usr/bin/env python3
"""Synthesis figures of the whole block and of each unit synthesized alone"""

import re
import sys
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
ORDER = ["gx_xpf", "gx_ing", "gx_lex", "gx_sym", "gx_prd", "gx_nfa", "gx_stk", "gx_res", "gx_csr"]
REPORTS = ["results.rpt", "estimate.rpt", "cells.rpt"]
NUMBER = r"-?\d+(?:\.\d+)?"

RESULT = re.compile(rf"(cells|registers|area|worst slack|total negative slack|cpu|peak memory) ({NUMBER})( s| MB)?")
MODULE = re.compile(rf"Module (\w+): period ({NUMBER}), of which the aim leaves ({NUMBER}) unused")
ESTIMATE = re.compile(rf"Path from (\S+) to (\S+): starts at {NUMBER}, arrives at {NUMBER}, "
                      rf"is needed at {NUMBER}, slack ({NUMBER})")
PATH_HEADER = re.compile(r"\s*arrival\s+load\s+slew\s+pins\s+cell")
PATH_ROW = re.compile(rf"\s*{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+\d+\s+\w+ \(.*\)")
OPERATOR_ROW = re.compile(rf"\s*{NUMBER}\s+{NUMBER}\s+{NUMBER}\s+\d+ bits, .+")
PROSE = ("Figures (", "Times count from", "Cells have no names")


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file() or path.stat().st_size == 0:
        raise ReportError(f"{path}: report missing or empty")
    return path.read_text().splitlines()


def clock_period():
    """Take the period that synthesis was given from the SDC"""
    sdc = ROOT / "syn" / "gx_xpf.sdc"
    found = re.findall(rf"^set gx_clock_period ({NUMBER})\s*$", sdc.read_text(), re.M)
    if len(found) != 1:
        raise ReportError(f"{sdc}: no single 'set gx_clock_period' line")
    return float(found[0])


def results(path):
    """Read cells, registers, area and the ideal slack, one figure a line"""
    found = {}
    for number, line in enumerate(read(path), 1):
        if line.startswith("#") or line.startswith("slacks are"):
            continue
        match = RESULT.fullmatch(line)
        if not match:
            raise ReportError(f"{path}:{number}: unparsed line '{line}'")
        if match.group(1) in found:
            raise ReportError(f"{path}:{number}: second '{match.group(1)}' line")
        found[match.group(1)] = float(match.group(2))
    for name in ("cells", "registers", "area", "worst slack"):
        if name not in found:
            raise ReportError(f"{path}: no '{name}' line")
    return found


def estimate(path, period):
    """Read the worst path of each module, at the period of the SDC"""
    modules = {}
    module = None
    section = None
    for number, line in enumerate(read(path), 1):
        where = f"{path}:{number}"

        # Open a module and check that its clock was not relaxed
        match = MODULE.fullmatch(line)
        if match:
            module = match.group(1)
            if module in modules:
                raise ReportError(f"{where}: module {module} appears twice")
            if float(match.group(2)) != period:
                raise ReportError(f"{where}: {module} was timed at {match.group(2)} ps, not at the "
                                  f"SDC's period of {period:g} ps")
            modules[module] = []
            section = "module"
            continue
        if not line.strip():
            continue
        if module is None:
            raise ReportError(f"{where}: unparsed line before the first module '{line}'")

        # Take each path's slack and skip its cell rows
        if line.startswith("Path "):
            match = ESTIMATE.fullmatch(line)
            if not match:
                raise ReportError(f"{where}: unparsed path line '{line}'")
            modules[module].append((float(match.group(3)), match.group(1), match.group(2)))
            section = "path"
            continue
        if section == "path" and (PATH_HEADER.fullmatch(line) or PATH_ROW.fullmatch(line)):
            continue

        # Skip the module's figures and its list of operators
        if section == "module" and line.startswith(PROSE):
            continue
        if line.startswith("Operators that were built whole"):
            section = "operators"
            continue
        if section == "operators" and OPERATOR_ROW.fullmatch(line):
            continue
        raise ReportError(f"{where}: unparsed line '{line}'")

    if not modules:
        raise ReportError(f"{path}: no module")
    for name, paths in modules.items():
        if not paths:
            raise ReportError(f"{path}: module {name} lists no path")
    return min(path for paths in modules.values() for path in paths)


def cell_usage(path, block):
    """Count the cells and macros, and check the rows against the total"""
    total = None
    rows = {}
    for number, line in enumerate(read(path), 1):
        where = f"{path}:{number}"
        if not line.strip() or re.fullmatch(r"\s*\d+\s+- port(?: bit)?s", line):
            continue
        if re.fullmatch(r"\s*of which used for sequential elements: [\d.]+ \([\d.]+%\)", line):
            continue
        match = re.fullmatch(r"=== (\w+) ===", line)
        if match:
            if match.group(1) != block:
                raise ReportError(f"{where}: usage of {match.group(1)}, not of {block}")
            continue
        match = re.fullmatch(r"\s*Chip area for module '\\?(\w+)': [\d.]+", line)
        if match and match.group(1) == block:
            continue
        match = re.fullmatch(r"\s*(\d+)\s+[\d.]+ cells", line)
        if match and total is None:
            total = int(match.group(1))
            continue
        match = re.fullmatch(r"\s*(\d+)\s+[\d.]+\s+(\w+)", line)
        if match and total is not None and match.group(2) not in rows:
            rows[match.group(2)] = int(match.group(1))
            continue
        raise ReportError(f"{where}: unparsed line '{line}'")
    if total is None:
        raise ReportError(f"{path}: no cell total")
    if sum(rows.values()) != total:
        raise ReportError(f"{path}: the rows add up to {sum(rows.values())} cells, the total is {total}")
    return total, sum(count for name, count in rows.items() if name.startswith("fake"))


def figures(folder, block, build, period):
    """Read one block's three reports and check that they agree"""
    stem = folder / f"{block}_{build}"
    found = results(Path(f"{stem}.results.rpt"))
    found["estimate"], found["start"], found["end"] = estimate(Path(f"{stem}.estimate.rpt"), period)
    cells, found["macros"] = cell_usage(Path(f"{stem}.cells.rpt"), block)
    if cells != found["cells"]:
        raise ReportError(f"{stem}: {found['cells']:.0f} cells in the results, {cells} in the cell usage")
    return found


def blocks_run(folder, build):
    """Name every block that left a report or a netlist, in unit order"""
    pattern = re.compile(rf"(\w+)_{re.escape(build)}\.(?:results\.rpt|estimate\.rpt|cells\.rpt|v)")
    names = {match.group(1) for match in map(pattern.fullmatch, (path.name for path in folder.iterdir())) if match}
    return [name for name in ORDER if name in names] + sorted(names - set(ORDER))


def main():
    if len(sys.argv) != 3:
        sys.exit("usage: report_synth.py SYNTH_DIR BUILD")
    folder, build = Path(sys.argv[1]), sys.argv[2]
    if not folder.is_dir():
        sys.exit(f"report_synth: FAIL no folder {folder}")
    blocks = blocks_run(folder, build)
    if not blocks:
        sys.exit(f"report_synth: FAIL no synthesis report of the {build} build in {folder}")
    try:
        period = clock_period()
    except ReportError as error:
        sys.exit(f"report_synth: FAIL {error}")

    print(f"report_synth: {len(blocks)} blocks of the {build} build in {folder}: {', '.join(blocks)}")
    print(f"synthesis at the slow corner and {period:g} ps, slack in ps "
          "(estimate of layout; ideal clocks and fan-out wires before repair)")
    print(f"{'block':8} {'cells':>8} {'registers':>9} {'macros':>6} {'area um2':>10} {'estimate':>9} {'ideal':>9}")
    failures = 0
    for block in blocks:
        try:
            row = figures(folder, block, build, period)
        except ReportError as error:
            print(f"report_synth: FAIL {block}: {error}")
            failures += 1
            continue
        print(f"{block:8} {row['cells']:8.0f} {row['registers']:9.0f} {row['macros']:6d} {row['area']:10.1f} "
              f"{row['estimate']:9.1f} {row['worst slack']:9.1f}")
        if row["estimate"] < 0:
            print(f"report_synth: FAIL {block} misses the clock by {-row['estimate']:.1f} ps by the estimate, "
                  f"from {row['start']} to {row['end']}")
            failures += 1
    print(f"report_synth: {len(blocks)} blocks read, {failures} failures")
    return 1 if failures else 0


if __name__ == "__main__":
    sys.exit(main())
