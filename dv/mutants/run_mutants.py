#!/usr/bin/env python3
"""Planted-fault run"""

import argparse
import os
import re
import shutil
import signal
import subprocess
import sys
import threading
import time
from concurrent.futures import ThreadPoolExecutor, as_completed

HERE = os.path.dirname(os.path.abspath(__file__))
ROOT = os.path.dirname(os.path.dirname(HERE))
sys.path.insert(0, HERE)
sys.path.insert(0, os.path.dirname(HERE))
import draw_mutants  # noqa: E402
import regress  # noqa: E402

VERDICT = re.compile(r"^(PASS|FAIL|KNOWN)\s+(\S+)\s+([\d.]+) s  (.*)$", re.M)
WALL_CLOCK = "wall-clock limit of"
BUILDS = ("GX_BUILD_LARGE", "GX_BUILD_SMALL")
MAX_WAIVERS = 2
SCALE = 20
FLOOR_SECONDS = 120
KILL_GRACE = 30
PROOF_DEPTH = 5
RESULTS = ["id", "unit", "class", "operator", "test", "result", "seconds", "detail"]
print_lock = threading.Lock()


def shown(path):
    return os.path.relpath(path, ROOT)


def say(text):
    with print_lock:
        print(text, flush=True)


def read_list(path, what):
    if not os.path.exists(path):
        sys.exit(f"mutants: {what} {os.path.relpath(path)} is missing")
    with open(path) as handle:
        return [line.rstrip("\n") for line in handle]


def load_units(path):
    units = []
    for number, line in enumerate(read_list(path, "unit list"), start=1):
        if not line.strip():
            continue
        if line != line.strip() or line not in draw_mutants.UNITS:
            sys.exit(f"mutants: {os.path.relpath(path)}:{number}: not a unit name: {line!r}")
        units.append(line)
    return units


def load_waivers(path, ids):
    waivers = {}
    for number, line in enumerate(read_list(path, "waiver list"), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        mutant, _, reason = line.partition("\t")
        if mutant not in ids:
            sys.exit(f"mutants: {os.path.relpath(path)}:{number}: no mutant {mutant} in the table")
        if not reason.strip():
            sys.exit(f"mutants: {os.path.relpath(path)}:{number}: waiver of {mutant} has no reason")
        waivers[mutant] = reason.strip()
    if len(waivers) > MAX_WAIVERS:
        sys.exit(f"mutants: {len(waivers)} waivers, at most {MAX_WAIVERS} are allowed")
    return waivers


def load_equivalent(path, ids):
    """Survivors to prove equivalent, each with the nets left out of the matching."""
    entries = {}
    for number, line in enumerate(read_list(path, "equivalence list"), start=1):
        if not line.strip() or line.startswith("#"):
            continue
        fields = line.split("\t")
        if len(fields) != 3 or fields[0] not in ids or not fields[2].strip():
            sys.exit(f"mutants: {os.path.relpath(path)}:{number}: expected a mutant id, nets "
                     f"(or -) and a reason, separated by tabs")
        entries[fields[0]] = [] if fields[1].strip() == "-" else fields[1].split()
    return entries


# Copies

def named_paths(root, test):
    """Paths outside rtl/ and dv/ that the test's file lists or arguments name."""
    found = set()
    for word in draw_mutants.list_words(root, test):
        path = word.split("+incdir+", 1)[-1]
        if path.split("/")[0] not in ("rtl", "dv", "") and os.path.exists(os.path.join(root, path)):
            found.add(path)
    return sorted(found)


def make_copy(root, destination, test):
    if os.path.exists(destination):
        shutil.rmtree(destination)
    os.makedirs(destination)
    shutil.copytree(os.path.join(root, "rtl"), os.path.join(destination, "rtl"))
    dv_folder = os.path.join(root, "dv")
    shutil.copytree(dv_folder, os.path.join(destination, "dv"),
                    ignore=lambda folder, names: ["mutants"] if folder == dv_folder else [])
    for path in named_paths(root, test):
        source = os.path.join(root, path)
        target = os.path.join(destination, path)
        os.makedirs(os.path.dirname(target), exist_ok=True)
        if os.path.isdir(source):
            shutil.copytree(source, target)
        else:
            shutil.copy2(source, target)


def apply_fault(copy, row):
    path = os.path.join(copy, row["file"])
    with open(path) as handle:
        lines = handle.read().split("\n")
    number = int(row["line"])
    if lines[number - 1] != row["old"]:
        raise RuntimeError(f"{row['file']}:{number} in the copy does not hold the old text")
    lines[number - 1] = row["new"]
    with open(path, "w") as handle:
        handle.write("\n".join(lines))


# Build check

def build_command(root, test, scope):
    """Compile the test's sources, or only its design files, without simulating."""
    options = []
    files = []
    words = draw_mutants.list_words(root, test)
    for word in words:
        if word.startswith("+define+"):
            options += ["-D" + item for item in word[len("+define+"):].split("+") if item]
        elif word.startswith("+incdir+"):
            options += ["-I" + item for item in word[len("+incdir+"):].split("+") if item]
        elif word.startswith(("+", "-")):
            continue
        elif word.endswith((".v", ".sv")) and (scope == "test" or word.startswith("rtl/")):
            files.append(word)
    command = ["slang", "--quiet", "--timescale", "1ns/1ps"] + options
    if scope == "test":
        command += ["--top", test["top"]]
    else:
        command += ["--ignore-unknown-modules"]
    return command + files


def build_errors(tree, test, scope):
    """The first error of the build check, or an empty string."""
    result = subprocess.run(build_command(tree, test, scope), cwd=tree, capture_output=True,
                            text=True, check=False)
    if result.returncode == 0:
        return ""
    errors = [line for line in (result.stdout + result.stderr).split("\n") if "error" in line]
    return errors[0].strip() if errors else f"exit code {result.returncode}"


# Equivalence proof

def module_name(path):
    with open(path) as handle:
        match = re.search(r"^\s*module\s+(\w+)", handle.read(), re.M)
    return match.group(1) if match else None


def proof_job(tree, target, define):
    """Yosys commands that read one side of the proof."""
    include = os.path.join(tree, "rtl", "include")
    others = sorted(
        os.path.join(folder, name)
        for folder in (os.path.join(tree, "rtl"), os.path.join(tree, "rtl", "ram"))
        for name in os.listdir(folder)
        if name.endswith(".v") and os.path.join(folder, name) != os.path.join(tree, target))
    return [
        f"read_verilog -lib -D{define} -I{include} " + " ".join(others),
        f"read_verilog -D{define} -I{include} {os.path.join(tree, target)}",
    ]


def prove(root, copy, row, nets, limit):
    """Prove the mutated module equal to the original in both builds."""
    module = module_name(os.path.join(root, row["file"]))
    if module is None:
        return False, f"no module in {row['file']}"
    for define in BUILDS:
        folder = os.path.join(copy, f"proof_{define.lower()}")
        os.makedirs(folder, exist_ok=True)
        lines = ["[gold]"] + proof_job(root, row["file"], define) + [f"prep -top {module}", ""]
        lines += ["[gate]"] + proof_job(copy, row["file"], define) + [f"prep -top {module}", ""]
        if nets:
            lines += [f"[match {module}]"]
            lines += [f"gold-nomatch {net}" for net in nets]
            lines += [f"gate-nomatch {net}" for net in nets]
            lines += [""]
        lines += ["[strategy sby]", "use sby", f"depth {PROOF_DEPTH}", "engine smtbmc bitwuzla"]
        job = os.path.join(folder, "equivalence.eqy")
        with open(job, "w") as handle:
            handle.write("\n".join(lines) + "\n")
        log = os.path.join(folder, "equivalence.log")
        with open(log, "w") as output:
            process = subprocess.Popen(["eqy", "-f", job], cwd=folder, stdout=output,
                                       stderr=subprocess.STDOUT, start_new_session=True)
            try:
                code = process.wait(timeout=limit)
            except subprocess.TimeoutExpired:
                stop_group(process.pid)
                process.wait()
                return False, f"{define} proof undecided after {limit} s, log {shown(log)}"
        if code != 0:
            return False, f"{define} proof failed (exit code {code}), log {shown(log)}"
    unmatched = " ".join(nets) if nets else "none"
    return True, f"proved equal in both builds, nets left unmatched: {unmatched}"


# Test runs

def stop_group(group):
    try:
        os.killpg(group, signal.SIGKILL)
    except ProcessLookupError:
        pass


def run_test(copy, test, list_path, limit):
    """Run one test of the list in a copy through the regression runner."""
    command = [
        sys.executable, os.path.join(HERE, "regress_at.py"), "--root", copy,
        "--list", list_path, "--known", os.devnull, "--jobs", "1",
        "--timeout", str(limit), "--only", f"^{re.escape(test['name'])}$",
    ]
    start = time.time()
    process = subprocess.Popen(command, cwd=copy, stdout=subprocess.PIPE,
                               stderr=subprocess.STDOUT, text=True, start_new_session=True)
    try:
        output, _ = process.communicate(timeout=limit + KILL_GRACE)
    except subprocess.TimeoutExpired:
        stop_group(process.pid)
        output, _ = process.communicate()
        return "timed out", time.time() - start, f"no answer within {limit + KILL_GRACE} s"
    elapsed = time.time() - start

    # End any simulator left behind by a time-out of the regression runner
    stop_group(process.pid)
    with open(os.path.join(copy, "regress.out"), "w") as handle:
        handle.write(output)
    found = [m for m in VERDICT.finditer(output) if m.group(2) == test["name"]]
    if not found:
        last = output.strip().split("\n")[-1] if output.strip() else "no output"
        return "cannot run", elapsed, f"runner gave no verdict: {last}"
    verdict, why = found[-1].group(1), found[-1].group(4)
    log = os.path.join(copy, "build", "regress", f"{test['name']}.log")
    if verdict == "PASS":
        return "passed", elapsed, why
    if os.path.exists(log):
        with open(log, errors="replace") as handle:
            if WALL_CLOCK in handle.read():
                return "timed out", elapsed, f"wall-clock limit of {limit} s"
    return "failed", elapsed, f"{why}, log {os.path.relpath(log, ROOT)}"


def run_baseline(root, build_dir, test, list_path, limit):
    """Check and run one test on an unmutated copy, and pick the scope of its build check."""
    copy = os.path.join(build_dir, f"base_{test['name']}")
    make_copy(root, copy, test)
    scope = None
    notes = []
    for candidate in ("test", "design"):
        error = build_errors(copy, test, candidate)
        if not error:
            scope = candidate
            break
        notes.append(f"{candidate} build check fails unmutated: {error}")
    outcome, elapsed, detail = run_test(copy, test, list_path, limit)
    return scope, outcome, elapsed, "; ".join([detail] + notes)


def run_mutant(root, build_dir, row, test, list_path, limit, scope, proofs):
    """Return the result of one mutant and a detail."""
    if draw_mutants.current_text(root, row) != row["old"]:
        return "line gone", 0.0, f"{row['file']}:{row['line']} no longer holds the old text"
    copy = os.path.join(build_dir, row["id"])
    make_copy(root, copy, test)
    apply_fault(copy, row)
    error = build_errors(copy, test, scope)
    if error:
        return "does not build", 0.0, error
    outcome, elapsed, detail = run_test(copy, test, list_path, limit)
    if outcome == "failed":
        return "killed", elapsed, detail
    if outcome != "passed":
        return outcome, elapsed, detail
    if row["id"] not in proofs:
        return "survived", elapsed, detail
    if shutil.which("eqy") is None:
        return "survived", elapsed, "eqy, which proves equivalence, is not on PATH"
    began = time.time()
    nets, proof_limit = proofs[row["id"]]
    proved, why = prove(root, copy, row, nets, proof_limit)
    return ("equivalent" if proved else "survived"), elapsed + time.time() - began, why


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--root", default=ROOT, help="repository whose rtl/ and dv/ are copied")
    parser.add_argument("--table", default=os.path.join(HERE, "mutants.tsv"))
    parser.add_argument("--units", default=os.path.join(HERE, "units.list"))
    parser.add_argument("--waivers", default=os.path.join(HERE, "waivers.tsv"))
    parser.add_argument("--tests", default=os.path.join(ROOT, "dv", "tests.list"))
    parser.add_argument("--build-dir", default=os.path.join(ROOT, "build", "mutants"))
    parser.add_argument("--jobs", type=int, default=os.cpu_count() or 2)
    parser.add_argument("--timeout", type=int, default=1200,
                        help="longest wall-clock time of one test run, in seconds")
    parser.add_argument("--equivalent", default=os.path.join(HERE, "equivalent.tsv"))
    parser.add_argument("--proof-timeout", type=int, default=1800,
                        help="longest wall-clock time of one equivalence proof, in seconds")
    parser.add_argument("--only", default="", help="regular expression on mutant ids")
    parser.add_argument("--record", action="store_true",
                        help="write each result into the result column of the table")
    args = parser.parse_args()

    if not os.environ.get("SIM_TEMPLATE"):
        sys.exit("mutants: no simulator command (SIM_TEMPLATE) given")
    if shutil.which("slang") is None:
        sys.exit("mutants: slang, which checks that a mutant builds, is not on PATH")
    root = os.path.abspath(args.root)
    header, rows = draw_mutants.read_table(args.table)
    if not rows:
        sys.exit(f"mutants: {os.path.relpath(args.table)} has no rows, draw them first")
    units = load_units(args.units)
    waivers = load_waivers(args.waivers, {r["id"] for r in rows})
    proofs = {mutant: (nets, args.proof_timeout)
              for mutant, nets in load_equivalent(args.equivalent, {r["id"] for r in rows}).items()}
    list_path = os.path.abspath(args.tests)
    tests = {t["name"]: t for t in regress.load_tests(list_path)}
    build_dir = os.path.abspath(args.build_dir)
    os.makedirs(build_dir, exist_ok=True)

    # Pick the rows to run
    selected = [r for r in rows if r["unit"] in units and re.search(args.only, r["id"])]
    retired = [r for r in selected if r["result"] in draw_mutants.RETIRED]
    active = [r for r in selected if r["result"] not in draw_mutants.RETIRED]
    say(f"mutants: {len(rows)} rows, units {' '.join(units) or 'none'} enabled, "
        f"{len(active)} to run, {len(retired)} retired, {args.jobs} at a time")
    for row in retired:
        say(f"retired   {row['id']} {row['unit']:4} {row['file']}:{row['line']}  {row['result']}")
    if not units:
        say("mutants: no unit is enabled in the unit list, so no mutant runs")

    results = {}
    for row in active:
        if row["test"] not in tests:
            results[row["id"]] = ("cannot run", 0.0, f"test {row['test']} is not in the test list")
    runnable = [r for r in active if r["id"] not in results]

    # Check and run every named test once on an unmutated copy
    baseline = {}
    names = sorted({r["test"] for r in runnable})
    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = {pool.submit(run_baseline, root, build_dir, tests[n], list_path, args.timeout): n
                   for n in names}
        for future in as_completed(futures):
            name = futures[future]
            scope, outcome, elapsed, detail = future.result()
            baseline[name] = (scope, outcome, elapsed)
            check = f"{scope} build check" if scope else "no build check passes"
            say(f"baseline  {name:24} {elapsed:7.1f} s  {outcome}, {check}, {detail}")

    # Run the mutants
    def job(row):
        try:
            return guarded_job(row)
        except (OSError, RuntimeError, subprocess.SubprocessError) as error:
            return row, ("cannot run", 0.0, f"runner error: {error}")

    def guarded_job(row):
        scope, outcome, seconds = baseline[row["test"]]
        if outcome != "passed":
            return row, ("cannot run", 0.0, f"test {row['test']} {outcome} without the fault")
        if scope is None:
            return row, ("cannot run", 0.0,
                         f"the build check of {row['test']} fails without the fault")
        limit = min(args.timeout, max(FLOOR_SECONDS, int(SCALE * seconds)))
        return row, run_mutant(root, build_dir, row, tests[row["test"]], list_path, limit, scope,
                               proofs)

    with ThreadPoolExecutor(max_workers=max(1, args.jobs)) as pool:
        futures = [pool.submit(job, row) for row in runnable]
        for row in active:
            if row["id"] in results:
                report(row, results[row["id"]])
        for future in as_completed(futures):
            row, result = future.result()
            if result[0] == "survived" and row["id"] in waivers:
                result = ("waived", result[1], waivers[row["id"]])
            results[row["id"]] = result
            report(row, result)

    # Write and print the results
    order = [r for r in rows if r["id"] in results]
    with open(os.path.join(build_dir, "results.tsv"), "w") as handle:
        handle.write("\t".join(RESULTS) + "\n")
        for row in order:
            outcome, seconds, detail = results[row["id"]]
            handle.write("\t".join([row["id"], row["unit"], row["class"], row["operator"],
                                    row["test"], outcome, f"{seconds:.1f}", detail]) + "\n")
    if args.record:
        for row in order:
            row["result"] = results[row["id"]][0]
        draw_mutants.write_table(args.table, header, rows)
        say(f"mutants: results recorded in {os.path.relpath(args.table)}")

    say("mutants: results by id")
    for row in order:
        report(row, results[row["id"]])
    counts = {}
    for outcome, _, _ in results.values():
        counts[outcome] = counts.get(outcome, 0) + 1
    killed = counts.get("killed", 0)
    failed = sum(n for outcome, n in counts.items()
                 if outcome not in ("killed", "waived", "equivalent"))
    say("mutants: " + ", ".join(f"{n} {outcome}" for outcome, n in sorted(counts.items()))
        if counts else "mutants: nothing ran")
    for row in order:
        outcome, _, detail = results[row["id"]]
        if outcome not in ("killed", "waived", "equivalent"):
            say(f"mutants: {row['id']} {outcome}: {detail}")
    for mutant, reason in sorted(waivers.items()):
        if mutant in results and results[mutant][0] != "waived":
            say(f"mutants: waiver of {mutant} is not used, the mutant is {results[mutant][0]}")
        elif mutant in results:
            say(f"mutants: {mutant} waived: {reason}")
    say(f"results in {os.path.relpath(os.path.join(build_dir, 'results.tsv'))}")
    print(f"{killed} passed, {failed} failed", flush=True)
    sys.exit(1 if failed else 0)


def report(row, result):
    outcome, seconds, detail = result
    say(f"{outcome:14} {row['id']} {row['unit']:4} {row['class']:7} {row['operator']:16} "
        f"{row['test']:20} {seconds:7.1f} s  {detail}")


if __name__ == "__main__":
    main()
