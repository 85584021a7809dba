#!/usr/bin/env python3
"""Place and route of gaur-xpf"""

import argparse
import os
import re
import shlex
import shutil
import signal
import subprocess
import sys
import time
from concurrent.futures import ThreadPoolExecutor

ROOT = os.path.dirname(os.path.dirname(os.path.dirname(os.path.abspath(__file__))))
HERE = os.path.join(ROOT, "syn", "pnr")
CONFIG = os.path.join(HERE, "config.mk")
UNITS = ["gx_sym", "gx_nfa", "gx_prd", "gx_res", "gx_stk", "gx_csr", "gx_lex", "gx_ing"]
TOP = "gx_xpf"
WHOLE_LIMIT = 40000
CORNERS = ["WC", "BC"]
CONTROL_PORTS = ["clk"]
START = time.time()


def say(text):
    print(f"pnr [{time.time() - START:7.0f} s] {text}", flush=True)


def need_env(name):
    value = os.environ.get(name, "")
    if not value:
        sys.exit(f"pnr: {name} is not set (tools/pnr.mk gives it)")
    return value


def run(command, log_path, cwd, timeout, env=None):
    """Run a command into a log, ending its whole process group on a time-out"""
    started = time.time()
    with open(log_path, "w") as log:
        log.write(f"# {' '.join(shlex.quote(w) for w in command)}\n")
        log.flush()
        process = subprocess.Popen(command, cwd=cwd, stdout=log, stderr=subprocess.STDOUT,
                                   env=env, start_new_session=True)
        try:
            code = process.wait(timeout=timeout)
        except subprocess.TimeoutExpired:
            os.killpg(process.pid, signal.SIGKILL)
            process.wait()
            log.write(f"\npnr: time limit of {timeout} s reached\n")
            code = -1
    return code, time.time() - started


def read(path):
    with open(path, errors="replace") as handle:
        return handle.read()


class Block:
    def __init__(self, build, name, work):
        self.build = build
        self.name = name
        self.dir = os.path.join(work, name)
        self.synth_dir = os.path.join(self.dir, "synth")
        self.netlist = os.path.join(self.synth_dir, f"{name}.v")
        self.flow_home = os.path.join(work, "flow")
        nickname = f"gx_xpf_{build}"
        self.results = os.path.join(self.flow_home, "results", "asap7", nickname, name)
        self.logs = os.path.join(self.flow_home, "logs", "asap7", nickname, name)
        self.reports = os.path.join(self.flow_home, "reports", "asap7", nickname, name)
        self.failures = []
        self.figures = {}
        self.times = {}
        self.paths = ""

    def fail(self, text):
        self.failures.append(text)
        say(f"{self.name}: FAIL {text}")


def snapshot(work):
    """Copy the sources, so that every step of one run reads the same text"""
    source = os.path.join(work, "src")
    shutil.rmtree(source, ignore_errors=True)
    shutil.copytree(os.path.join(ROOT, "rtl"), os.path.join(source, "rtl"))
    shutil.copytree(os.path.join(ROOT, "dv", "tb"), os.path.join(source, "dv", "tb"))
    os.makedirs(os.path.join(source, "syn", "pnr"))
    for name in ("tb_netlist.sv",):
        shutil.copy(os.path.join(HERE, name), os.path.join(source, "syn", "pnr", name))
    status = subprocess.run(["git", "status", "--short", "rtl", "dv/tb", "syn/pnr"], cwd=ROOT,
                            capture_output=True, text=True).stdout.rstrip()
    commit = subprocess.run(["git", "rev-parse", "--short", "HEAD"], cwd=ROOT,
                            capture_output=True, text=True).stdout.strip()
    say(f"sources taken from commit {commit or 'unknown'}"
        + (", with these working-tree changes:" if status else ", clean"))
    for line in status.splitlines():
        say(f"  {line}")
    return source


def count_cells(netlist):
    text = read(netlist)
    instances = re.findall(r"^\s*([A-Za-z_][\w$]*)\s+(?:\\\S+|[A-Za-z_][\w$]*)\s*\(", text, re.M)
    cells = [m for m in instances if m != "module"]
    if not cells:
        raise ValueError(f"no cell found in {netlist}")
    macros = sum(1 for m in cells if m.startswith("fake"))
    return len(cells), macros


def synthesize(block, source, timeout):
    hook = need_env("PNR_SYNTH_HOOK")
    os.makedirs(block.synth_dir, exist_ok=True)
    say(f"{block.name}: synthesis")
    code, elapsed = run([os.path.join(ROOT, hook), block.build, block.name, block.synth_dir,
                         os.path.join(HERE, "constraints.sdc")],
                        os.path.join(block.dir, "synth.log"), source, timeout)
    block.times["synthesis"] = elapsed
    if code != 0 or not os.path.exists(block.netlist):
        block.fail(f"synthesis ended with code {code}, log {block.dir}/synth.log")
        return False
    try:
        block.figures["synth cells"], block.figures["synth macros"] = count_cells(block.netlist)
    except ValueError as error:
        block.fail(str(error))
        return False
    say(f"{block.name}: synthesis done in {elapsed:.0f} s, {block.figures['synth cells']} cells, "
        f"{block.figures['synth macros']} macros")
    return True


def make_words(block, cores):
    return ["make", "-C", need_env("FLOW_HOME"), f"DESIGN_CONFIG={CONFIG}",
            f"DESIGN_NAME={block.name}", f"DESIGN_NICKNAME=gx_xpf_{block.build}",
            f"FLOW_VARIANT={block.name}", f"WORK_HOME={block.flow_home}",
            f"SYNTH_NETLIST_FILES={block.netlist}",
            f"OPENROAD_EXE={need_env('PNR_OPENROAD_EXE')}", f"NUM_CORES={cores}"]


def layout(block, cores, timeout):
    for folder in (block.results, block.logs, block.reports,
                   block.results.replace("/results/", "/objects/")):
        shutil.rmtree(folder, ignore_errors=True)
    say(f"{block.name}: layout on {cores} cores")
    code, elapsed = run(make_words(block, cores) + ["finish"], os.path.join(block.dir, "flow.log"),
                        ROOT, timeout)
    block.times["layout"] = elapsed
    if code != 0:
        block.fail(f"layout flow ended with code {code}, log {block.dir}/flow.log")
        return False
    say(f"{block.name}: layout done in {elapsed:.0f} s")
    return True


def flow_variable(block, name):
    output = subprocess.run(make_words(block, 1) + [f"print-{name}"], cwd=ROOT,
                            capture_output=True, text=True).stdout
    match = re.search(rf"^{name}\s*[:=]\s*(.*)$", output, re.M)
    if not match or not match.group(1).split():
        raise ValueError(f"the flow gives no {name}")
    return match.group(1).split()


def check_ports(block, ports):
    sdc = read(os.path.join(block.results, "6_final.sdc"))
    delays = {}
    pattern = re.compile(r"^set_(input|output)_delay\s+\S+\s+.*-(min|max)\b.*\[get_ports \{([^}]*)\}\]",
                         re.M)
    for kind, bound, names in pattern.findall(sdc):
        for name in names.split():
            delays.setdefault(name, set()).add(f"{kind} {bound}")
    missing = []
    for name, direction in ports:
        if name in CONTROL_PORTS:
            continue
        kind = "input" if direction == "INPUT" else "output"
        want = {f"{kind} min", f"{kind} max"}
        if not want <= delays.get(name, set()):
            missing.append(name)
    if missing:
        block.fail(f"{len(missing)} ports lack a minimum or maximum delay, such as {missing[:4]}")
    say(f"{block.name}: {len(ports) - len(missing)} of {len(ports)} ports have both delays "
        f"(clock excepted)")


def check_drc(block):
    route_log = os.path.join(block.logs, "5_2_route.log")
    drc_report = os.path.join(block.reports, "5_route_drc.rpt")
    if not os.path.exists(route_log) or not os.path.exists(drc_report):
        block.fail("the detailed route log or its DRC report is missing")
        return
    counts = re.findall(r"Number of violations = (\d+)", read(route_log))
    if not counts:
        block.fail("the detailed route log gives no violation count")
        return
    block.figures["drc"] = int(counts[-1])
    markers = len(re.findall(r"violation type", read(drc_report), re.I))
    if block.figures["drc"] != 0 or markers != 0:
        block.fail(f"{block.figures['drc']} router DRC violations ({markers} in the report)")


def check_layout(block, timeout):
    """Time both corners on extracted wires and count cells and unrouted nets"""
    try:
        env = dict(os.environ,
                   CHECK_WC_LIBS=" ".join(flow_variable(block, "WC_LIB_FILES")),
                   CHECK_BC_LIBS=" ".join(flow_variable(block, "BC_LIB_FILES")),
                   CHECK_ODB=os.path.join(block.results, "6_final.odb"),
                   CHECK_SDC=os.path.join(block.results, "6_final.sdc"),
                   CHECK_SPEF=os.path.join(block.results, "6_final.spef"))
    except ValueError as error:
        block.fail(str(error))
        return
    for key in ("CHECK_ODB", "CHECK_SDC", "CHECK_SPEF"):
        if not os.path.exists(env[key]):
            block.fail(f"the flow wrote no {env[key]}")
            return
    log_path = os.path.join(block.dir, "check.log")
    say(f"{block.name}: timing at {' and '.join(CORNERS)}, routing and port checks")
    code, _ = run([need_env("PNR_OPENROAD_EXE"), "-exit", os.path.join(HERE, "check_layout.tcl")],
                  log_path, block.dir, timeout, env)
    text = read(log_path)
    if code != 0:
        block.fail(f"the layout check ended with code {code}, log {log_path}")
        return
    for key in ("cells", "macros", "nets", "unrouted"):
        match = re.search(rf"^check: {key} (\d+)$", text, re.M)
        if not match:
            block.fail(f"the layout check gives no {key} count")
            return
        block.figures[key] = int(match.group(1))
    if block.figures["unrouted"]:
        block.fail(f"{block.figures['unrouted']} of {block.figures['nets']} nets are not routed")
    for check in ("setup", "hold"):
        for corner in CORNERS:
            match = re.search(rf"^check: {check} {corner} (-?\d+\.\d+)$", text, re.M)
            if not match:
                block.fail(f"the layout check gives no {check} slack at {corner}")
                continue
            slack = float(match.group(1))
            block.figures[f"{check} {corner}"] = slack
            if slack < 0:
                block.fail(f"{check} slack {slack:.2f} ps at {corner}")
    ports = re.findall(r"^check: port (\S+) (\S+)$", text, re.M)
    if not ports:
        block.fail("the layout check lists no port")
    else:
        check_ports(block, ports)
    if any(block.figures.get(f"{c} {k}", 0) < 0 for c in ("setup", "hold") for k in CORNERS):
        start = text.find("check: paths")
        if start < 0:
            block.fail("the layout check lists no worst paths")
        else:
            block.paths = text[start:]
    check_drc(block)


def equivalence(block, source, budget):
    hook = need_env("PNR_EQUIV_HOOK")
    netlist = os.path.join(block.results, "6_final.v")
    if not os.path.exists(netlist):
        block.fail("the flow wrote no routed netlist")
        return
    say(f"{block.name}: equivalence of the routed netlist with the RTL")
    log_path = os.path.join(block.dir, "equiv.log")
    code, elapsed = run([os.path.join(ROOT, hook), block.build, block.name, netlist,
                         os.path.join(block.synth_dir, "stages"),
                         os.path.join(block.synth_dir, "libs.txt"),
                         os.path.join(block.dir, "equiv"), str(budget)],
                        log_path, source, budget + 600)
    block.times["equivalence"] = elapsed
    block.figures["equivalence"] = "equal" if code == 0 else f"code {code}"
    verdict = re.findall(r"Verdict: (.*)$", read(log_path), re.M)
    block.figures["equivalence note"] = verdict[-1] if verdict else "no verdict line"
    if code != 0:
        block.fail(f"equivalence ended with code {code}: {block.figures['equivalence note']}")
    else:
        say(f"{block.name}: equivalence passed in {elapsed:.0f} s")


def netlist_simulation(top_block, source, seed, timeout):
    """Run one top-level test on the synthesized netlist, from unknown state"""
    template = need_env("SIM_TEMPLATE")
    netlist_options = need_env("SIM_NETLIST_OPTS")
    models = os.path.join(need_env("FLOW_HOME"), "platforms", "asap7", "verilog", "stdcell")
    cells = sorted(os.path.join(models, n) for n in os.listdir(models) if "RVT" in n and n.endswith(".v"))
    tb_files = [w for w in read(os.path.join(source, "dv", "tb", "tb.f")).split() if w.strip()]
    if "dv/tb/tb_top.sv" not in tb_files:
        top_block.fail("dv/tb/tb.f no longer lists tb_top.sv, so the netlist testbench cannot stand in")
        return
    tb_files.remove("dv/tb/tb_top.sv")
    files = (["-f", f"rtl/build_{top_block.build}.f", top_block.netlist, "-f", "rtl/ram/models.f"]
             + cells + [os.path.join(models, "empty.v")] + tb_files + ["syn/pnr/tb_netlist.sv"])
    command = template.format(files=" ".join(shlex.quote(f) for f in files), top="gx_netlist_tb",
                              seed=seed, args=f"{netlist_options} +GX_TEST=smoke +GX_SEED={seed}")
    say(f"{top_block.name}: smoke test on the synthesized netlist, from unknown state")
    log_path = os.path.join(top_block.dir, "netlist_sim.log")
    code, elapsed = run(["sh", "-c", command], log_path, source, timeout)
    top_block.times["netlist simulation"] = elapsed
    text = read(log_path)
    summary = re.findall(r"^\s*(?:\w+:\s*)?(\d+) passed, (\d+) failed\b", text, re.M)
    known = re.findall(r"^netlist: control outputs known on (\d+) edges after reset, unknown on (\d+)$",
                       text, re.M)
    if code != 0 or not summary or not known:
        top_block.fail(f"netlist simulation ended with code {code}"
                       + ("" if summary else ", no summary line")
                       + ("" if known else ", no control-output line") + f", log {log_path}")
    else:
        passed, failed = (int(x) for x in summary[-1])
        if failed or not passed:
            top_block.fail(f"netlist simulation: {passed} passed, {failed} failed")
        if int(known[-1][1]) or not int(known[-1][0]):
            top_block.fail(f"control outputs unknown on {known[-1][1]} edges after reset")
    top_block.figures["netlist simulation"] = (f"{summary[-1][0]} passed, {summary[-1][1]} failed"
                                               if summary else "no summary")
    say(f"{top_block.name}: netlist simulation done in {elapsed:.0f} s, "
        f"{top_block.figures['netlist simulation']}")


def layout_block(block, source, args, cores):
    if not synthesize(block, source, args.synth_timeout):
        return block
    if layout(block, cores, args.flow_timeout):
        check_layout(block, args.check_timeout)
        equivalence(block, source, args.equiv_budget)
    elif os.path.exists(os.path.join(block.logs, "5_2_route.log")):
        check_drc(block)
    return block


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--build", choices=["small", "large"], required=True)
    parser.add_argument("--units", default="", help="comma-separated units in place of the rule")
    parser.add_argument("--jobs", type=int, default=4, help="blocks laid out at a time")
    parser.add_argument("--seed", type=int, default=2)
    parser.add_argument("--synth-timeout", type=int, default=3600)
    parser.add_argument("--flow-timeout", type=int, default=4 * 3600)
    parser.add_argument("--check-timeout", type=int, default=1800)
    parser.add_argument("--equiv-budget", type=int, default=3600)
    parser.add_argument("--sim-timeout", type=int, default=3600)
    parser.add_argument("--work", default="", help="build folder, build/pnr/BUILD by default")
    args = parser.parse_args()

    work = os.path.abspath(args.work or os.path.join(ROOT, "build", "pnr", args.build))
    os.makedirs(work, exist_ok=True)
    source = snapshot(work)

    # Synthesize the whole top, for the netlist test and the size rule
    top_block = Block(args.build, TOP, work)
    if not synthesize(top_block, source, args.synth_timeout):
        sys.exit("pnr: synthesis of the top failed, nothing laid out")
    if args.units:
        names = args.units.split(",")
        say(f"blocks named on the command line: {' '.join(names)}")
    elif top_block.figures["synth cells"] > WHOLE_LIMIT:
        names = UNITS
        say(f"{TOP} has {top_block.figures['synth cells']} cells, over {WHOLE_LIMIT}, "
            f"so it is laid out unit by unit")
    else:
        names = [TOP]
        say(f"{TOP} has {top_block.figures['synth cells']} cells, laid out whole")

    # Lay out the blocks, the largest ones first
    blocks = [top_block if n == TOP else Block(args.build, n, work) for n in names]
    cores = max(1, (os.cpu_count() or 2) // max(1, min(args.jobs, len(blocks))))
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        futures = [pool.submit(layout_block, b, source, args, cores) for b in blocks]
        simulation = pool.submit(netlist_simulation, top_block, source, args.seed, args.sim_timeout)
        for future in futures + [simulation]:
            future.result()

    # Summarize
    say("summary (slack in ps)")
    print(f"{'block':8} {'cells':>7} {'macros':>6} {'nets':>7} {'unrouted':>8} {'drc':>4} "
          f"{'setup WC':>9} {'setup BC':>9} {'hold WC':>8} {'hold BC':>8} {'layout s':>8}  equivalence")
    for block in blocks:
        f = block.figures

        def show(key, width, form="{}"):
            return (form.format(f[key]) if key in f else "-").rjust(width)
        print(f"{block.name:8} {show('cells', 7)} {show('macros', 6)} {show('nets', 7)} "
              f"{show('unrouted', 8)} {show('drc', 4)} {show('setup WC', 9, '{:.2f}')} "
              f"{show('setup BC', 9, '{:.2f}')} {show('hold WC', 8, '{:.2f}')} "
              f"{show('hold BC', 8, '{:.2f}')} {show_time(block, 'layout'):>8}  "
              f"{f.get('equivalence note', '-').split(':')[0]}")
    if top_block not in blocks:
        print(f"{TOP}: synthesized netlist {top_block.figures.get('synth cells')} cells, "
              f"{top_block.figures.get('synth macros')} macros, netlist simulation "
              f"{top_block.figures.get('netlist simulation', '-')}")
    for block in blocks:
        if block.paths:
            print(f"\n{block.name}: worst paths (start, end, slack)\n{block.paths}")
    failures = [(b.name, text) for b in blocks + [top_block] for text in b.failures]
    failures = list(dict.fromkeys(failures))
    for name, text in failures:
        print(f"pnr: FAIL {name}: {text}")
    print(f"pnr: {len(blocks)} blocks, {len(failures)} failures")
    sys.exit(1 if failures else 0)


def show_time(block, key):
    return f"{block.times[key]:.0f}" if key in block.times else "-"


if __name__ == "__main__":
    main()
