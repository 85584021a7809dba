#!/usr/bin/env python3
"""Synthesis figures of the whole block and of each unit synthesized alone"""

import re
import sys
from pathlib import Path

BLOCKS = ["gx_xpf", "gx_ing", "gx_lex", "gx_sym", "gx_prd", "gx_nfa", "gx_stk", "gx_res", "gx_csr"]
RESULT = re.compile(r"(cells|registers|area|worst slack|total negative slack|cpu|peak memory) (-?[\d.]+)( s| MB)?")
ESTIMATE = re.compile(r"Path from \S+ to \S+: starts at -?[\d.]+, arrives at -?[\d.]+, "
                      r"is needed at -?[\d.]+, slack (-?[\d.]+)")


def read(path):
    if not path.is_file() or path.stat().st_size == 0:
        raise ValueError(f"{path}: report missing or empty")
    return path.read_text().splitlines()


def figures(stem):
    """Read one block's results, estimate paths and cell usage"""
    found = {}
    for line in read(Path(f"{stem}.results.rpt")):
        if line.startswith("#") or line.startswith("slacks are"):
            continue
        match = RESULT.fullmatch(line)
        if not match:
            raise ValueError(f"{stem}.results.rpt: unparsed line '{line}'")
        found[match.group(1)] = float(match.group(2))
    for name in ("cells", "registers", "area", "worst slack"):
        if name not in found:
            raise ValueError(f"{stem}.results.rpt: no '{name}' line")
    slacks = [float(m.group(1)) for m in map(ESTIMATE.match, read(Path(f"{stem}.estimate.rpt"))) if m]
    if not slacks:
        raise ValueError(f"{stem}.estimate.rpt: no estimated path")
    found["estimate"] = min(slacks)
    usage = read(Path(f"{stem}.cells.rpt"))
    total = [line for line in usage if re.fullmatch(r"\s*\d+\s+[\d.]+ cells", line)]
    if not total:
        raise ValueError(f"{stem}.cells.rpt: no cell total")
    found["macros"] = sum(int(line.split()[0]) for line in usage
                          if re.fullmatch(r"\s*\d+\s+[\d.]+\s+fake\w+", line))
    return found


def main():
    folder, build = sys.argv[1], sys.argv[2]
    print(f"synthesis of the {build} build at the slow corner, slack in ps "
          "(estimate of layout; ideal clocks and fan-out wires before repair)")
    print(f"{'block':8} {'cells':>8} {'registers':>9} {'macros':>6} {'area um2':>10} {'estimate':>9} {'ideal':>9}")
    failed = False
    for block in BLOCKS:
        try:
            row = figures(f"{folder}/{block}_{build}")
        except ValueError as error:
            print(f"report_synth: FAIL {error}")
            failed = True
            continue
        print(f"{block:8} {row['cells']:8.0f} {row['registers']:9.0f} {row['macros']:6d} {row['area']:10.1f} "
              f"{row['estimate']:9.1f} {row['worst slack']:9.1f}")
        if row["estimate"] < 0:
            print(f"report_synth: FAIL {block} misses the clock by {-row['estimate']:.1f} ps by the estimate")
            failed = True
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
