#!/usr/bin/env python3
"""Layout of one build, whole or unit by unit, with its checks and table"""

import argparse
import fcntl
import os
import re
import shutil
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
CONFIG = os.path.join(ROOT, "syn", "pnr", "config.mk")
SDC = os.path.join(ROOT, "syn", "gx_xpf.sdc")
UNITS = ["gx_sym", "gx_nfa", "gx_prd", "gx_res", "gx_stk", "gx_csr", "gx_lex", "gx_ing"]
SLACKS = ["setup WC", "hold WC", "setup BC", "hold BC"]
FIGURES = ["cells", "macros", "nets", "unrouted", *SLACKS]
START = time.time()


def say(text):
    print(f"pnr [{time.time() - START:6.0f} s] {text}", flush=True)


def run(command, log, timeout, env=None):
    """Run a command into a log and end its process group on a time-out"""
    with open(log, "w") as out:
        process = subprocess.Popen(command, cwd=ROOT, stdout=out, stderr=subprocess.STDOUT,
                                   env=env, start_new_session=True)
        try:
            return process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, 9)
            process.wait()
            out.write(f"\npnr: stopped after {timeout} s\n")
            return f"time-out after {timeout} s"


def text(path):
    with open(path, errors="replace") as handle:
        return handle.read()


def text_or_none(path):
    return text(path) if os.path.exists(path) else None


def synthesize(build, top, folder, args):
    say(f"{top}: synthesis")
    code = run([os.environ["PNR_SYNTH_HOOK"], build, top, folder, SDC],
               f"{folder}.synth.log", args.timeout)
    netlist = os.path.join(folder, f"{top}.v")
    if code != 0 or not os.path.exists(netlist):
        return None, [f"synthesis ended with {code}, log {folder}.synth.log"]
    cells = re.findall(r"^\s*(\w+)\s+\\?\S+\s*\(", text(netlist), re.M)
    cells = [name for name in cells if name != "module"]
    say(f"{top}: {len(cells)} cells, {sum(n.startswith('fake') for n in cells)} macros")
    return len(cells), []


def layout(build, top, work, args):
    """Run the flow, then read its DRC count, figures and final constraints"""
    folder = os.path.join(work, top)
    if top != "gx_xpf":
        cells, failures = synthesize(build, top, folder, args)
        if cells is None:
            return {}, failures
        if args.stop_after == "synthesis":
            return {"cells": cells}, []
    failures = []
    flow = os.path.join(work, "flow")
    variant = ["DESIGN_NAME=" + top, "DESIGN_NICKNAME=gx_xpf_" + build, "FLOW_VARIANT=" + top]
    for kind in ("results", "logs", "reports", "objects"):
        shutil.rmtree(os.path.join(flow, kind, "asap7", f"gx_xpf_{build}", top), ignore_errors=True)
    say(f"{top}: layout on {args.cores} cores")
    code = run(["make", "-C", os.environ["FLOW_HOME"], f"DESIGN_CONFIG={CONFIG}", *variant,
                f"WORK_HOME={flow}", f"SYNTH_NETLIST_FILES={folder}/{top}.v",
                f"OPENROAD_EXE={os.environ['PNR_OPENROAD_EXE']}", f"NUM_CORES={args.cores}", "finish"],
               f"{folder}.flow.log", args.timeout)
    where = lambda kind, name: os.path.join(flow, kind, "asap7", f"gx_xpf_{build}", top, name)
    figures = {}
    route_log = text_or_none(where("logs", "5_2_route.log")) or ""
    counts = re.findall(r"Number of violations = (\d+)", route_log)
    if counts:
        figures["drc"] = int(counts[-1])
        if figures["drc"]:
            failures.append(f"{figures['drc']} router DRC violations, {where('reports', '5_route_drc.rpt')}")
    else:
        failures.append("the router gave no violation count")
    if code != 0:
        return figures, failures + [f"the flow ended with {code}, log {folder}.flow.log"]
    report = text_or_none(where("reports", "6_figures.rpt"))
    if report is None:
        failures.append("the flow wrote no 6_figures.rpt")
    for line in (report or "").splitlines():
        match = re.fullmatch(r"(cells|macros|nets|unrouted|(?:setup|hold) (?:WC|BC)) (-?\d+(?:\.\d+)?)", line)
        if not match:
            failures.append(f"unparsed line in 6_figures.rpt: '{line}'")
            continue
        figures[match.group(1)] = float(match.group(2))
    for name in FIGURES:
        if name not in figures:
            failures.append(f"6_figures.rpt gives no {name}")
    if figures.get("unrouted", 1):
        failures.append(f"{figures.get('unrouted')} nets without wires")
    for name in SLACKS:
        if name in figures and figures[name] < 0:
            failures.append(f"{name} slack {figures[name]:.2f} ps")
    if os.path.exists(where("results", "6_final.sdc")):
        failures += check_delays(where("results", "6_final.sdc"), folder + "/" + top + ".v")
    else:
        failures.append("the flow wrote no 6_final.sdc, so the port delays are unchecked")
    say(f"{top}: equivalence of the routed netlist with the RTL")
    code = run([os.environ["PNR_EQUIV_HOOK"], build, top, where("results", "6_final.v"),
                f"{folder}/stages", f"{folder}/libs.txt", f"{folder}.equiv", str(args.timeout)],
               f"{folder}.equiv.log", args.timeout + 600)
    equiv_log = text(f"{folder}.equiv.log")
    unknowns = re.findall(r"^equivalence: unknown in the reference: (.*)$", equiv_log, re.M)
    verdicts = re.findall(r"^equivalence: verdict (\w+)", equiv_log, re.M)
    figures["equivalence"] = verdicts[-1] if verdicts else "no verdict"
    if "pulse guard on clocks and clears is off" in equiv_log:
        figures["equivalence"] += ", no pulse guard"
    if code != 0 or verdicts[-1:] != ["equal"]:
        failures.append(f"equivalence ended with {code} and verdict {figures['equivalence']}, "
                        f"log {folder}.equiv.log")
    failures += [f"unknown value in the reference: {finding}" for finding in unknowns]
    return figures, failures


def check_delays(sdc, netlist):
    """Every port bit but the clock needs a minimum and a maximum delay"""
    bits = []
    for kind, high, low, name in re.findall(r"^\s*(input|output)\s+(?:\[(\d+):(\d+)\]\s*)?(\w+);", text(netlist), re.M):
        indexes = range(int(low), int(high) + 1) if high else [None]
        bits += [(kind, name if i is None else f"{name}[{i}]") for i in indexes if name != "clk"]
    delays = set()
    for kind, bound, names in re.findall(
            r"^set_(input|output)_delay\s.*-(min|max)\b.*\[get_ports \{?(.*?)\}?\]$", text(sdc), re.M):
        delays.update((kind, bound, name.strip("\\")) for name in names.split())
    missing = [name for kind, name in bits if not {(kind, "min", name), (kind, "max", name)} <= delays]
    if not bits:
        return ["no ports found in the netlist"]
    return [f"{len(missing)} of {len(bits)} port bits lack a minimum or maximum delay, such as {missing[:3]}"] if missing else []


def reset_reach(work, args):
    """List the reset registers at the memory inputs of the synthesized top"""
    say("gx_xpf: reset registers at the memory address, data and select pins")
    log = f"{work}/gx_xpf.reset_reach.log"
    code = run([sys.executable, os.path.join(ROOT, "syn", "reset_reach.py"), f"{work}/gx_xpf/gx_xpf.v"],
               log, args.timeout)
    if code == 0:
        return []
    if code == 1:
        return [f"a table register with asynchronous reset reaches a memory's address, data or select, "
                f"log {log}"]
    return [f"the reset reach check ended with {code}, log {log}"]


def netlist_test(build, work, args):
    """Run the smoke test on the synthesized top from unknown state"""
    cells = os.path.join(os.environ["FLOW_HOME"], "platforms", "asap7", "verilog", "stdcell")
    models = [os.path.join(cells, name) for name in sorted(os.listdir(cells)) if "RVT" in name]
    bench = [word for word in text(os.path.join(ROOT, "dv", "tb", "tb.f")).split() if word != "dv/tb/tb_top.sv"]
    files = ["-f", f"rtl/build_{build}.f", f"{work}/gx_xpf/gx_xpf.v", "-f", "rtl/ram/models.f",
             *models, os.path.join(cells, "empty.v"), *bench, "syn/pnr/tb_netlist.sv"]
    command = os.environ["SIM_TEMPLATE"].format(
        files=" ".join(files), top="gx_netlist_tb", seed=args.seed,
        args=f"{os.environ['SIM_NETLIST_OPTS']} +GX_TEST=smoke +GX_SEED={args.seed}")
    say("gx_xpf: smoke test on the synthesized netlist, from unknown state")
    log = f"{work}/gx_xpf.netlist_sim.log"
    code = run(["sh", "-c", command], log, args.timeout)
    summary = re.findall(r"(\d+) passed, (\d+) failed", text(log))
    known = re.findall(r"control outputs known on (\d+) edges after reset, unknown on (\d+)", text(log))
    result = f"{summary[-1][0]} passed, {summary[-1][1]} failed" if summary else "no summary"
    ok = code == 0 and summary and known and summary[-1][1] == "0" and known[-1][1] == "0" and known[-1][0] != "0"
    return result, [] if ok else [f"netlist smoke test: {result}, exit {code}, {known}, log {log}"]


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", required=True, help="small, large or large_pnr")
    parser.add_argument("--units", default="", help="units to lay out, comma-separated, in place of the top")
    parser.add_argument("--split-above", type=int, default=0, help="lay out unit by unit past this many cells")
    parser.add_argument("--stop-after", choices=["", "synthesis"], default=os.environ.get("PNR_STOP_AFTER", ""),
                        help="end after synthesis of the blocks, with no layout, timing or equivalence")
    parser.add_argument("--cores", type=int, default=4)
    parser.add_argument("--seed", type=int, default=2)
    parser.add_argument("--timeout", type=int, default=4 * 3600, help="seconds for each step")
    args = parser.parse_args()
    work = os.path.join(ROOT, "build", "pnr", args.build)
    os.makedirs(work, exist_ok=True)

    # Refuse a second run on the same folder, whose flow would overwrite this one
    lock = open(os.path.join(work, ".lock"), "w")
    try:
        fcntl.flock(lock, fcntl.LOCK_EX | fcntl.LOCK_NB)
    except OSError:
        sys.exit(f"pnr: FAIL another layout run holds {work}")

    # Synthesize the top, test its netlist, and pick the blocks
    cells, failures = synthesize(args.build, "gx_xpf", os.path.join(work, "gx_xpf"), args)
    if cells is None:
        sys.exit(f"pnr: FAIL {failures[0]}")
    pool = ThreadPoolExecutor(max_workers=1)
    smoke_run = pool.submit(netlist_test, args.build, work, args) if not args.stop_after else None
    failures = [("gx_xpf", f) for f in reset_reach(work, args)]
    for _, failure in failures:
        say(f"gx_xpf: FAIL {failure}")
    blocks = ["gx_xpf"]
    if args.split_above and cells > args.split_above:
        say(f"gx_xpf has {cells} cells, over {args.split_above}, so it is laid out unit by unit")
        blocks = UNITS
    if args.units:
        blocks = args.units.split(",")

    # Lay out each block and print the table
    rows = []
    for top in blocks:
        started = time.time()
        try:
            if args.stop_after and top == "gx_xpf":
                figures, block_failures = {"cells": cells}, []
            else:
                figures, block_failures = layout(args.build, top, work, args)
        except (OSError, KeyError, ValueError) as error:
            figures, block_failures = {}, [f"the layout run stopped: {error!r}"]
        figures["minutes"] = (time.time() - started) / 60
        say(f"{top}: done in {figures['minutes']:.1f} min, {len(block_failures)} failures")
        rows.append((top, figures))
        failures += [(top, f) for f in block_failures]
        for failure in block_failures:
            say(f"{top}: FAIL {failure}")
    smoke, smoke_failures = smoke_run.result() if smoke_run else ("not run", [])
    failures += [("gx_xpf", f) for f in smoke_failures]
    print(f"\n{'block':8} {'cells':>7} {'macros':>6} {'unrouted':>8} {'drc':>5} "
          + " ".join(f"{name:>9}" for name in SLACKS) + f" {'minutes':>7}  equivalence (slack in ps)")
    for top, figures in rows:
        show = lambda key, form="{:.0f}": form.format(figures[key]) if key in figures else "-"
        print(f"{top:8} {show('cells'):>7} {show('macros'):>6} {show('unrouted'):>8} {show('drc'):>5} "
              + " ".join(f"{show(name, '{:.1f}'):>9}" for name in SLACKS)
              + f" {show('minutes', '{:.1f}'):>7}  {figures.get('equivalence', '-')}")
    print(f"gx_xpf synthesized netlist: {cells} cells, smoke test from unknown state: {smoke}")
    for top, failure in failures:
        print(f"pnr: FAIL {top}: {failure}")
    if args.stop_after:
        print(f"pnr: INCOMPLETE, stopped after {args.stop_after} of {len(rows)} blocks; no layout, timing, "
              f"equivalence or netlist test was run")
        sys.exit(1 if failures else 2)
    print(f"pnr: {len(blocks)} blocks, {len(failures)} failures")
    sys.exit(1 if failures else 0)


if __name__ == "__main__":
    main()
